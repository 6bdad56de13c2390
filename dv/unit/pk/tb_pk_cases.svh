// ============================================================================
// tb_pk_cases.svh : mdt_pk directed, random and float cases
// ============================================================================

// ----------------------------------------------------------------------------
// Random settings and data
// ----------------------------------------------------------------------------
function automatic longint rand_bits(int max_bits);
  int bits = $urandom_range(0, max_bits);
  longint value = {$urandom(), $urandom()};
  if (bits == 0) return 0;
  return value & ((64'd1 << bits) - 1);
endfunction

function automatic pk_snap_t snap_random(int size);
  pk_snap_t snap = snap_default(size);
  snap.coded = $urandom_range(0, 1);
  snap.shots = $urandom_range(1, 4095);
  snap.pkk   = $urandom_range(0, 255);
  snap.pksep = ($urandom_range(0, 9) == 0) ? $urandom_range(25, 63) : $urandom_range(1, 24);
  case ($urandom_range(
      0, 5
  ))
    0, 1: snap.pkmin = 0;
    2, 3, 4: snap.pkmin = $urandom_range(1, 8);
    default: snap.pkmin = $urandom_range(9, 255);
  endcase
  if ($urandom_range(0, 1)) begin
    snap.sfwd   = $urandom_range(0, 2047);
    snap.sinv   = $urandom_range(0, 2047);
    snap.xshift = $urandom_range(0, 31);
    snap.fshift = $urandom_range(0, 31);
  end else begin
    snap.sfwd   = 'h7FF;
    snap.sinv   = $urandom_range(0, 3);
    snap.xshift = $urandom_range(8, 20);
    snap.fshift = $urandom_range(2, 12);
  end
  return snap;
endfunction

function automatic pk_job job_random(int chan);
  pk_job job = job_default(chan);
  pk_snap_t snap = frames[frames.size()-1];
  int nbins = job.data.size();
  int n = 8 + snap.size;
  int d = snap.shots;
  int noise = $urandom_range(1, 3000);
  pk_thr_t thr;
  job.bg = rand_bits(20);
  job.w1 = rand_bits(23);
  if ($urandom_range(0, 3) == 0) job.w1 = -job.w1;
  job.w2 = rand_bits(40);
  job.len = ($urandom_range(0, 19) == 0) ? 0 : $urandom_range(1, 256);
  job.cmax = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 65535) : $urandom_range(0, 4096);
  job.gain = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 255) - 128 :
      $urandom_range(0, 50) - 40;
  job.hsat = ($urandom_range(0, 7) == 0);
  job.clamp = ($urandom_range(0, 7) == 0);
  job.clamp_bin = $urandom_range(0, nbins - 1);
  job.dead = ($urandom_range(0, 5) == 0);
  job.first_dead = $urandom_range(0, nbins - 1);
  job.nobg = ($urandom_range(0, 19) == 0);
  for (int s = 0; s < 16; s++) begin
    if ($urandom_range(0, 2) == 0) d = d - $urandom_range(0, d);
    job.dseg[s] = d;
  end
  thr = m_thresholds(snap, job);
  for (int k = 0; k < nbins; k++) begin
    int reach = k + ((snap.coded ? ((job.len == 0) ? 1 : job.len) : 16)) - 1;
    int base;
    if (reach > nbins - 1) reach = nbins - 1;
    base = thr.thr[reach>>(n-4)];
    if (base >= DATA_MAX - 10 || base <= DATA_MIN + 10) base = $urandom_range(0, 20000) - 10000;
    job.data[k] = clamp_data(longint'(base) + $urandom_range(0, 2 * noise) - noise);
    job.asat[k] = ($urandom_range(0, 999) == 0);
  end
  // full-scale samples now and then
  if ($urandom_range(0, 4) == 0) begin
    repeat (4) job.data[$urandom_range(0, nbins-1)] = ($urandom_range(0, 1)) ? DATA_MAX : DATA_MIN;
  end
  return job;
endfunction

// Samples a few steps around the threshold, so that ties and equality with
// the threshold are common
function automatic void coarsen(pk_job job);
  pk_snap_t snap = frames[job.frame_index];
  pk_thr_t thr = m_thresholds(snap, job);
  int n = 8 + snap.size;
  int nbins = job.data.size();
  int win = snap.coded ? ((job.len == 0) ? 1 : job.len) : 16;
  for (int k = 0; k < nbins; k++) begin
    int reach = k + win - 1;
    if (reach > nbins - 1) reach = nbins - 1;
    job.data[k] = clamp_data(longint'(thr.thr[reach>>(n-4)]) + $urandom_range(0, 5) - 2);
  end
endfunction

task automatic random_frames(int size, int frame_count, int chans_min, int chans_max);
  for (int f = 0; f < frame_count; f++) begin
    int chans = $urandom_range(chans_min, chans_max);
    pk_snap_t snap = snap_random(size);
    snap.notpl = snap.coded && ($urandom_range(0, 7) == 0);
    new_frame(snap);
    for (int c = 0; c < chans; c++) add_job(job_random(c));
  end
endtask

// ----------------------------------------------------------------------------
// Float range accuracy
// ----------------------------------------------------------------------------
function automatic real gauss();
  real u1 = ($urandom_range(1, 1000000)) / 1000001.0;
  real u2 = ($urandom_range(0, 1000000)) / 1000001.0;
  return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
endfunction

task automatic float_case();
  real samples[$];
  int base[$];
  real truth[$];
  int detections = 0;
  int misses = 0;
  int lost = 0;
  int rec_index = 0;
  real worst = 0.0;
  for (int f = 0; f < 24; f++) begin
    pk_snap_t snap = snap_default(f % 4);
    snap.pksep = 8;
    new_frame(snap);
    for (int c = 0; c < 16; c++) begin
      pk_job job = job_default(c);
      int nbins = job.data.size();
      int index = jobs.size();
      real amp = 2000.0 + $urandom_range(0, 58000);
      real snr = 10.0 + $urandom_range(0, 300) / 10.0;
      real width = 1.0 + $urandom_range(0, 300) / 100.0;
      real centre = 20.0 + $urandom_range(0, (nbins - 60) * 100) / 100.0;
      bit triangle = (c % 4 == 3);
      real noise = amp / snr;
      int thr = $rtoi(amp / 2.0);
      job.w1 = thr * 256;
      base.push_back(samples.size());
      foreach (job.data[i]) begin
        real shape;
        real value;
        real x = (i - centre) / width;
        if (triangle) shape = (x < 0 ? -x : x) < 1.0 ? 1.0 - (x < 0 ? -x : x) : 0.0;
        else shape = $exp(-0.5 * x * x);
        value = amp * shape + noise * gauss();
        samples.push_back(value);
        job.data[i] = clamp_data($rtoi(value + (value >= 0 ? 0.5 : -0.5)));
      end
      truth.push_back(centre);
      add_job(job);
    end
  end
  run_and_check();

  // Float model: strongest local maximum above the threshold, parabolic vertex
  foreach (jobs[j]) begin
    int nbins = jobs[j].data.size();
    real thr_real = jobs[j].w1 / 256;
    int best = -1;
    real rtl_range = -1.0;
    real best_err = 1.0e9;
    real float_pos;
    pk_rec_t recs[$];
    for (int k = 1; k < nbins - 1; k++) begin
      real a = samples[base[j]+k-1];
      real c = samples[base[j]+k];
      real b = samples[base[j]+k+1];
      if (c > thr_real && c >= a && c > b && (best < 0 || c > samples[base[j]+best])) best = k;
    end
    if (best < 0) continue;
    begin
      real a = samples[base[j]+best-1];
      real c = samples[base[j]+best];
      real b = samples[base[j]+best+1];
      float_pos = best + (a - b) / (2.0 * (a - 2.0 * c + b));
    end
    detections++;
    m_channel(frames[jobs[j].frame_index], jobs[j], recs);
    foreach (recs[i]) begin
      if (recs[i].data[3:0] == 4'h1) begin
        real r = recs[i].data[82:64] / 256.0;
        real err = r - float_pos;
        if (err < 0) err = -err;
        if (err < best_err) begin
          best_err  = err;
          rtl_range = r;
        end
      end
    end
    if (best_err > worst) worst = best_err;
    if (rtl_range < 0) begin
      lost++;
      misses++;
      $display("  miss: job %0d no echo, float peak %0.4f (true %0.3f)", j, float_pos, truth[j]);
    end else if (best_err > 1.0 / 16.0) begin
      misses++;
      $display("  miss: job %0d range %0.4f float %0.4f error %0.4f bin (true %0.3f)", j,
               rtl_range, float_pos, best_err, truth[j]);
    end
  end
  $display(
      "  float: %0d detections at peak SNR >= 10, %0d within 1/16 bin (%0.2f %%), %0d misses, worst %0.5f bin",
      detections, detections - misses, 100.0 * (detections - misses) / detections, misses, worst);
  if (detections < 100) fail("too few float detections");
  if ((detections - misses) * 100 < 99 * detections) fail("range accuracy below 99 %");
endtask

// ----------------------------------------------------------------------------
// SNR and threshold against the formula in real arithmetic
// ----------------------------------------------------------------------------
task automatic formula_case();
  int checked = 0;
  for (int t = 0; t < 400; t++) begin
    pk_snap_t snap = snap_random($urandom_range(0, 3));
    pk_job job;
    pk_thr_t thr;
    real g;
    real sigma_real;
    real mean_real;
    int e;
    snap.pkmin = 0;
    new_frame(snap);
    job = job_random(0);
    job.bg = $urandom_range(256, 1 << 20);
    job.w1 = $urandom_range(1, 1 << 22);
    job.w2 = longint'($urandom_range(1, 1 << 30)) << $urandom_range(0, 9);
    thr = m_thresholds(snap, job);
    e = m_gain_exp(snap, job);
    g = 2.0 ** e;
    mean_real = 16.0 * g * (job.bg / 256.0) * job.w1;
    for (int s = 0; s < 16; s++) begin
      real want;
      real got;
      if (job.dseg[s] == 0) continue;
      sigma_real = 16.0 * g * $sqrt((job.bg / 256.0) * job.w2 * snap.shots / job.dseg[s]);
      if (sigma_real < 64.0 || sigma_real > 1.0e6 || mean_real > 1.0e6) continue;
      got = thr.sigma[s] / 256.0;
      if (got < sigma_real * 0.99 || got > sigma_real * 1.001 + 0.01) begin
        fail($sformatf("sigma %0.3f against %0.3f, segment %0d", got, sigma_real, s));
      end
      want = mean_real + snap.pkk / 16.0 * sigma_real;
      if (want < 100000.0 && (thr.thr[s] > want + 1.0 + want * 0.01 || thr.thr[s] < want - 2.0 - want * 0.01)) begin
        fail($sformatf("threshold %0d against %0.3f, segment %0d", thr.thr[s], want, s));
      end
      checked++;
    end
  end
  $display("  %0d segment thresholds within 1 %% of the formula", checked);
  if (checked < 200) fail("too few formula checks");
  frames.delete();
  jobs.delete();
  frame_first_job.delete();
endtask

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
task automatic case_single();
  pk_job job;
  new_frame(snap_default(0));
  job = job_default(3);
  add_triangle(job, 100.3, 5000.0, 4.0);
  add_job(job);
  expect_lags(0, '{100});
  run_and_check();
endtask

task automatic case_double();
  pk_snap_t snap;
  pk_job job;
  snap = snap_default(0);
  snap.pksep = 8;
  new_frame(snap);
  job = job_default(1);
  add_triangle(job, 60.0, 4000.0, 3.0);
  add_triangle(job, 65.2, 5000.0, 3.0);
  add_triangle(job, 120.0, 5000.0, 3.0);
  add_triangle(job, 140.4, 4000.0, 3.0);
  add_job(job);
  expect_lags(0, '{65, 120, 140});
  job = job_default(2);
  add_triangle(job, 60.0, 6000.0, 3.0);
  add_triangle(job, 65.0, 5000.0, 3.0);
  add_triangle(job, 70.0, 4000.0, 3.0);
  add_triangle(job, 75.0, 7000.0, 3.0);
  add_job(job);
  expect_lags(1, '{60, 75});
  run_and_check();
endtask

task automatic case_tie();
  pk_snap_t snap;
  pk_job job;
  snap = snap_default(0);
  snap.pksep = 8;
  new_frame(snap);
  job = job_default(4);
  add_triangle(job, 50.0, 5000.0, 2.0);
  add_triangle(job, 54.0, 5000.0, 2.0);
  job.data[80] = 5000;
  job.data[81] = 5000;
  job.data[82] = 100;
  add_job(job);
  expect_lags(0, '{50, 81});
  run_and_check();
endtask

task automatic case_many();
  pk_job job;
  new_frame(snap_default(0));
  job = job_default(5);
  for (int p = 0; p < 6; p++) add_triangle(job, 30.0 + 30 * p + 0.25 * p, 3000.0 + 500 * p, 4.0);
  add_job(job);
  expect_lags(0, '{91, 121, 151, 181});
  job = job_default(6);
  for (int p = 0; p < 127; p++) job.data[2*p+1] = 5000 - p;
  add_job(job);
  expect_lags(1, '{1});
  run_and_check();
endtask

task automatic case_edges();
  pk_snap_t snap;
  pk_job job;
  new_frame(snap_default(0));
  job = job_default(7);
  job.data[0] = 5000;
  job.data[1] = 3000;
  job.data[239] = 3000;
  job.data[240] = 4800;
  job.data[241] = 3000;
  job.data[249] = 3000;
  job.data[250] = 5000;
  job.data[251] = 3000;
  job.data[254] = 3000;
  job.data[255] = 5000;
  add_job(job);
  expect_lags(0, '{0, 240, 250, 255});
  snap = snap_default(0);
  snap.coded = 1;
  snap.sfwd = 'h0F;
  snap.xshift = 8;
  snap.sinv = 0;
  new_frame(snap);
  job = job_default(8);
  job.len = 1;
  job.data[0] = 5000;
  job.data[1] = 3000;
  job.data[254] = 3000;
  job.data[255] = 5000;
  add_job(job);
  expect_lags(1, '{0, 255});
  run_and_check();
endtask

task automatic case_coded_lag();
  pk_snap_t snap;
  pk_job job;
  snap = snap_default(0);
  snap.coded = 1;
  snap.sfwd = 'h0F;
  snap.xshift = 8;
  snap.sinv = 0;
  new_frame(snap);
  job = job_default(9);
  job.len = 40;
  add_triangle(job, 100.0, 5000.0, 3.0);
  add_triangle(job, 216.0, 5000.0, 3.0);
  add_triangle(job, 230.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(0, '{100, 216});
  job = job_default(10);
  job.len = 0;
  add_triangle(job, 230.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(1, '{230});
  run_and_check();
endtask

// Plateaus at the CODED lag limit N - L, a larger maximum above the limit
// inside SEP of a smaller one, and L = N
task automatic case_coded_plateau();
  pk_snap_t snap;
  pk_job job;
  int no_lags[$];
  snap = snap_default(0);
  snap.coded = 1;
  snap.pksep = 6;
  new_frame(snap);

  // last sample of a plateau at N - L and in mid channel
  job = job_default(1);
  job.len = 40;
  job.data[99] = 3000;
  job.data[100] = 5000;
  job.data[101] = 5000;
  job.data[102] = 5000;
  job.data[103] = 3000;
  job.data[214] = 3000;
  job.data[215] = 5000;
  job.data[216] = 5000;
  job.data[217] = 3000;
  add_job(job);
  expect_lags(0, '{102, 216});

  // plateau ending above N - L, which removes nothing
  job = job_default(2);
  job.len = 40;
  job.data[212] = 2000;
  job.data[213] = 4000;
  job.data[214] = 2000;
  job.data[215] = 3000;
  job.data[216] = 5000;
  job.data[217] = 5000;
  job.data[218] = 3000;
  add_job(job);
  expect_lags(1, '{213});

  // L = N leaves lag 0 only
  job = job_default(3);
  job.len = 256;
  job.data[0] = 5000;
  job.data[1] = 3000;
  add_triangle(job, 100.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(2, '{0});
  job = job_default(4);
  job.len = 256;
  job.data[0] = 3000;
  job.data[1] = 3000;
  add_triangle(job, 100.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(3, no_lags);
  run_and_check();
endtask

task automatic case_dead();
  pk_job job;
  new_frame(snap_default(0));
  job = job_default(11);
  job.dead = 1;
  job.first_dead = 200;
  job.clamp = 1;
  job.clamp_bin = 199;
  add_triangle(job, 100.0, 5000.0, 3.0);
  add_triangle(job, 183.0, 5000.0, 3.0);
  add_triangle(job, 195.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(0, '{100, 183});
  expect_flags(0, 'h04);
  run_and_check();
endtask

task automatic case_nobg();
  pk_job job;
  int no_lags[$];
  new_frame(snap_default(0));
  job = job_default(12);
  job.nobg = 1;
  add_triangle(job, 100.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(0, no_lags);
  expect_flags(0, 'h24);
  run_and_check();
endtask

task automatic case_notpl();
  pk_snap_t snap;
  pk_job job;
  int no_lags[$];
  snap = snap_default(1);
  snap.coded = 1;
  snap.notpl = 1;
  new_frame(snap);
  job = job_default(13);
  add_triangle(job, 100.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(0, no_lags);
  expect_flags(0, 'h10);
  run_and_check();
endtask

// ASAT driven as an unwritten template spectrum could drive it, in NOTPL
// frames on either snapshot slot and in a CODED frame with a template between
task automatic case_notpl_asat();
  pk_snap_t snap;
  pk_job job;
  int no_lags[$];
  snap = snap_default(0);
  snap.coded = 1;
  snap.notpl = 1;
  new_frame(snap);

  // every sample, then the last, then the first with HSAT
  job = job_default(3);
  add_triangle(job, 100.0, 5000.0, 3.0);
  foreach (job.asat[i]) job.asat[i] = 1;
  add_job(job);
  expect_lags(0, no_lags);
  expect_flags(0, 'h10);
  job = job_default(4);
  foreach (job.data[i]) job.data[i] = clamp_data(longint'($urandom_range(0, 262143)) - 131072);
  job.asat[255] = 1;
  add_job(job);
  expect_lags(1, no_lags);
  expect_flags(1, 'h10);
  job = job_default(5);
  job.hsat = 1;
  add_triangle(job, 40.0, 5000.0, 3.0);
  job.asat[0] = 1;
  add_job(job);
  expect_lags(2, no_lags);
  expect_flags(2, 'h12);
  job = job_default(6);
  job.clamp = 1;
  job.nobg = 1;
  job.asat[128] = 1;
  add_job(job);
  expect_lags(3, no_lags);
  expect_flags(3, 'h34);

  // template present: ASAT kept
  snap.notpl = 0;
  new_frame(snap);
  job = job_default(3);
  add_triangle(job, 100.0, 5000.0, 3.0);
  job.asat[100] = 1;
  add_job(job);
  expect_lags(4, '{100});
  expect_flags(4, 'h08);

  snap.notpl = 1;
  new_frame(snap);
  job = job_default(3);
  add_triangle(job, 100.0, 5000.0, 3.0);
  foreach (job.asat[i]) job.asat[i] = 1;
  add_job(job);
  expect_lags(5, no_lags);
  expect_flags(5, 'h10);
  run_and_check();
endtask

task automatic case_flags();
  pk_job job;
  new_frame(snap_default(0));
  job = job_default(14);
  job.hsat = 1;
  job.clamp = 1;
  job.asat[77] = 1;
  add_triangle(job, 40.0, 5000.0, 3.0);
  add_triangle(job, 90.0, 5000.0, 3.0);
  add_job(job);
  expect_flags(0, 'h0E);
  job = job_default(15);
  job.asat[255] = 1;
  add_triangle(job, 40.0, 5000.0, 3.0);
  add_job(job);
  expect_flags(1, 'h08);
  job = job_default(0);
  job.asat[0] = 1;
  add_job(job);
  expect_flags(2, 'h08);
  job = job_default(1);
  add_job(job);
  expect_flags(3, 'h00);
  job = job_default(2);
  for (int p = 0; p < 6; p++) add_triangle(job, 10.0 + 12 * p, 5000.0, 3.0);
  job.asat[254] = 1;
  add_job(job);
  expect_lags(4, '{10, 22, 34, 46});
  expect_flags(4, 'h08);
  run_and_check();
endtask

task automatic case_snr();
  pk_snap_t snap;
  pk_job job;
  snap = snap_default(0);
  snap.pkk = 'h30;
  new_frame(snap);
  for (int c = 0; c < 4; c++) begin
    job = job_default(c);
    job.w2 = 15625 + 11719 * c;
    for (int s = 0; s < 16; s++) job.dseg[s] = 400 - 20 * s;
    for (int p = 0; p < 4; p++)
    add_triangle(job, 20.0 + 60 * p + 0.3 * c, 1010.0 + 20 * p + 7 * c, 3.0);
    add_job(job);
  end
  run_and_check();
  if (snr_mid == 0) fail("no SNR inside the U8.8 range");
endtask

task automatic case_random_256();

  random_frames(0, 4, 2, 8);
  gap_percent = 10;
  run_and_check();
endtask

task automatic case_random_512();

  random_frames(1, 3, 2, 6);
  gap_percent = 20;
  tpl_between = 1;
  run_and_check();
endtask

task automatic case_random_1024();

  random_frames(2, 3, 1, 4);
  gap_percent = 5;
  run_and_check();
endtask

task automatic case_random_2048();

  random_frames(3, 2, 1, 3);
  gap_percent = 5;
  tpl_between = 1;
  run_and_check();
endtask

task automatic case_random_gaps();

  random_frames(0, 3, 2, 5);
  gap_percent = 60;
  run_and_check();
endtask

task automatic case_random_mixed();

  for (int f = 0; f < 6; f++) random_frames($urandom_range(0, 2), 1, 1, 4);
  gap_percent = 15;
  fir_early   = 1;
  run_and_check();
endtask

task automatic case_b2b_256();

  random_frames(0, 2, 16, 16);
  gap_percent = 0;
  run_and_check();
endtask

task automatic case_b2b_fir_early();

  random_frames(0, 2, 16, 16);
  gap_percent = 0;
  fir_early   = 1;
  gain_early  = 1;
  run_and_check();
endtask

task automatic case_reset_mid();
  random_frames(0, 2, 3, 3);
  monitor_on = 0;
  build_expected();
  fork
    drive_all();
    begin
      repeat (700) @(posedge clk);
      drive_stop = 1;
    end
  join
  repeat (100) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  fiv_valid = 1'b0;
  pil_info_valid = 1'b0;
  fir_info_valid = 1'b0;
  repeat (5) @(posedge clk);
  #1;
  if (pk_rec_valid !== 1'b0) fail("record valid in reset");
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  #1;
  if (pk_rec_valid !== 1'b0) fail("record valid after reset");
  clear_run();
  drive_stop = 0;
  monitor_on = 1;
  random_frames(0, 2, 3, 5);
  run_and_check();
endtask

task automatic case_random_coarse();
  random_frames(0, 3, 3, 6);
  foreach (jobs[j]) coarsen(jobs[j]);
  gap_percent = 10;
  run_and_check();
endtask

task automatic case_late_info();
  random_frames(0, 2, 16, 16);
  gap_percent = 0;
  info_delay  = 256 - LEAD - 10;
  run_and_check();
  if (lead_min > LEAD + 2)
    fail($sformatf("summary lead %0d, wanted the %0d limit", lead_min, LEAD));
endtask

// ----------------------------------------------------------------------------
// Separation chains
// ----------------------------------------------------------------------------
// Expected survivors of a chain of spikes spaced so that only neighbours are
// closer than SEP, written from the chain shape rather than from the model
function automatic void chain_expect(int lags[$], int heights[$], int sep, ref int want[$]);
  int kept[$];
  want.delete();
  foreach (lags[i]) begin
    bit removed = 0;
    if (i > 0 && lags[i] - lags[i-1] < sep && heights[i-1] >= heights[i]) removed = 1;
    if (i + 1 < lags.size() && lags[i+1] - lags[i] < sep && heights[i+1] > heights[i]) removed = 1;
    if (!removed) kept.push_back(i);
  end
  keep_largest(kept, heights);
  foreach (kept[i]) want.push_back(lags[kept[i]]);
endfunction

// Drops the smallest entry, the last of equal ones, until four are left.
// The entries are positions in ascending lag order.
function automatic void keep_largest(ref int kept[$], input int heights[$]);
  while (kept.size() > 4) begin
    int drop = 0;
    foreach (kept[i]) if (heights[kept[i]] <= heights[kept[drop]]) drop = i;
    kept.delete(drop);
  end
endfunction

task automatic case_chains();
  int sep_list[3] = '{3, 4, 9};
  int chains = 0;
  foreach (sep_list[si]) begin
    pk_snap_t snap = snap_default(0);
    snap.pksep = sep_list[si];
    new_frame(snap);
    for (int spacing = sep_list[si] - 1; spacing <= sep_list[si] + 1; spacing++) begin
      for (int shape = 0; shape < 4; shape++) begin
        pk_job job = job_default(jobs.size() % 16);
        int lags[$];
        int heights[$];
        int want[$];
        int count = 2 + (shape + spacing) % 5;
        int start = 40;
        // rising, falling, equal, rising then falling
        for (int i = 0; i < count; i++) begin
          int height;
          case (shape)
            0: height = 3000 + 100 * i;
            1: height = 3000 - 100 * i;
            2: height = 3000;
            default: height = 3000 + 100 * ((i < count / 2) ? i : count - i);
          endcase
          lags.push_back(start + spacing * i);
          heights.push_back(height);
          job.data[start+spacing*i] = height;
        end
        // a second chain of the same shape ends at the last lag
        add_job(job);
        chain_expect(lags, heights, snap.pksep, want);
        expect_lags(jobs.size() - 1, want);
        chains++;
      end
    end
  end

  // Maxima at lag 0 and at the last lag, each with a neighbour inside SEP
  begin
    pk_snap_t snap = snap_default(0);
    pk_job job;
    snap.pksep = 4;
    new_frame(snap);
    job = job_default(1);
    job.data[0] = 4000;
    job.data[2] = 3000;
    job.data[251] = 3000;
    job.data[253] = 3500;
    job.data[255] = 3600;
    add_job(job);
    expect_lags(jobs.size() - 1, '{0, 255});
    job = job_default(2);
    job.data[0] = 3000;
    job.data[2] = 4000;
    job.data[253] = 3700;
    job.data[255] = 3600;
    add_job(job);
    expect_lags(jobs.size() - 1, '{2, 253});
    chains += 2;
  end

  // The specification's example: 13 is removed by 10, and removes 16
  begin
    pk_snap_t snap = snap_default(0);
    pk_job job;
    snap.pksep = 4;
    new_frame(snap);
    job = job_default(3);
    job.data[10] = 1900;
    job.data[13] = 1800;
    job.data[16] = 1700;
    add_job(job);
    expect_lags(jobs.size() - 1, '{10});
    chains++;
  end
  $display("  %0d chains", chains);
  run_and_check();
endtask

// ----------------------------------------------------------------------------
// Random separation, many short channels
// ----------------------------------------------------------------------------
task automatic case_random_sep();
  int channels = 10000;
  int frames_needed = (channels + 15) / 16;
  int echo_hist[5] = '{0, 0, 0, 0, 0};
  int removed_by_removed = 0;
  int past_first_four = 0;
  watchdog_limit = 40_000_000;
  for (int f = 0; f < frames_needed; f++) begin
    pk_snap_t snap = snap_default(0);
    snap.pksep = $urandom_range(1, 9);
    snap.pkmin = $urandom_range(0, 3);
    new_frame(snap);
    for (int c = 0; c < 16 && jobs.size() < channels; c++) begin
      pk_job job = job_default(c);
      int clusters = $urandom_range(0, 3);
      for (int k = 0; k < 256; k++) job.data[k] = $urandom_range(0, 900);
      // clusters of maxima spaced around SEP, now and then at either end
      for (int q = 0; q < clusters; q++) begin
        int count = $urandom_range(1, 6);
        int lag = $urandom_range(0, 255);
        int pick = $urandom_range(0, 7);
        if (pick == 0) lag = $urandom_range(0, 1);
        if (pick == 1) lag = 255 - $urandom_range(0, 1) - (count - 1) * (snap.pksep + 1);
        for (int i = 0; i < count && lag >= 0 && lag < 256; i++) begin
          job.data[lag] = 1000 + 50 * $urandom_range(0, 6);
          lag += $urandom_range(2, snap.pksep + 1);
        end
      end
      job.asat[$urandom_range(0, 255)] = ($urandom_range(0, 31) == 0);
      add_job(job);
    end
  end

  // A few statistics on how often the rule differs from a pending maximum
  foreach (jobs[j]) begin
    pk_rec_t recs[$];
    int echoes = 0;
    m_channel(frames[jobs[j].frame_index], jobs[j], recs);
    foreach (recs[i]) if (recs[i].data[3:0] == 4'h1) echoes++;
    echo_hist[echoes]++;
    removed_by_removed += chain_count(frames[jobs[j].frame_index], jobs[j], past_first_four);
  end
  $display("  channels with 0..4 echoes: %0d %0d %0d %0d %0d", echo_hist[0], echo_hist[1],
           echo_hist[2], echo_hist[3], echo_hist[4]);
  $display("  %0d candidates removed only by a removed candidate", removed_by_removed);
  $display("  %0d channels with an echo beyond the first four survivors", past_first_four);
  if (removed_by_removed < 500) fail("too few chains in the random separation case");
  if (past_first_four < 200) fail("too few channels with more than four survivors");
  gap_percent = 0;
  run_and_check();
endtask

// Candidates whose only larger neighbours inside SEP are themselves removed.
// Also counts the channel in reordered when its four largest survivors are
// not its first four.
function automatic int chain_count(pk_snap_t snap, pk_job job, ref int reordered);
  pk_thr_t thr = m_thresholds(snap, job);
  int cand[$];
  bit removed[$];
  int count = 0;
  for (int k = 0; k < 256; k++) begin
    bit ok = job.data[k] > thr.thr[(k+15>255?255 : k+15)>>4];
    if (k > 0) ok &= job.data[k] >= job.data[k-1];
    if (k < 255) ok &= job.data[k] > job.data[k+1];
    if (ok) cand.push_back(k);
  end
  foreach (cand[i]) begin
    bit r = 0;
    foreach (cand[j]) begin
      int d = (cand[i] > cand[j]) ? cand[i] - cand[j] : cand[j] - cand[i];
      if (i == j || d >= snap.pksep) continue;
      if (job.data[cand[j]] > job.data[cand[i]] ||
          (job.data[cand[j]] == job.data[cand[i]] && cand[j] < cand[i]))
        r = 1;
    end
    removed.push_back(r);
  end
  foreach (cand[i]) begin
    bit by_survivor = 0;
    if (!removed[i]) continue;
    foreach (cand[j]) begin
      int d = (cand[i] > cand[j]) ? cand[i] - cand[j] : cand[j] - cand[i];
      if (i == j || d >= snap.pksep || removed[j]) continue;
      if (job.data[cand[j]] > job.data[cand[i]] ||
          (job.data[cand[j]] == job.data[cand[i]] && cand[j] < cand[i]))
        by_survivor = 1;
    end
    if (!by_survivor) count++;
  end
  begin
    int kept[$];
    int heights[$];
    foreach (cand[i]) begin
      heights.push_back(job.data[cand[i]]);
      if (!removed[i]) kept.push_back(i);
    end
    if (kept.size() > 4) begin
      keep_largest(kept, heights);
      if (!first_four_kept(removed, kept)) reordered++;
    end
  end
  return count;
endfunction

// True when kept holds exactly the first four survivors
function automatic bit first_four_kept(bit removed[$], int kept[$]);
  int seen = 0;
  foreach (removed[i]) begin
    if (removed[i]) continue;
    if (seen < 4 && kept[seen] != i) return 0;
    seen++;
  end
  return 1;
endfunction

// ----------------------------------------------------------------------------
// Four largest survivors
// ----------------------------------------------------------------------------
// Spikes on a zero background, threshold 1000, one job per height list, the
// spikes 20 lags apart from lag 20 unless a lag list is given
task automatic spike_job(int heights[$], int lags[$], int want[$]);
  pk_job job = job_default(jobs.size() % 16);
  foreach (heights[i]) begin
    int lag = (lags.size() > 0) ? lags[i] : 20 + 20 * i;
    job.data[lag] = heights[i];
  end
  add_job(job);
  expect_lags(jobs.size() - 1, want);
endtask

task automatic case_largest();
  int none[$];
  new_frame(snap_default(0));
  spike_job('{3000, 3100, 3200, 3050, 3300, 5000}, none, '{40, 60, 100, 120});
  spike_job('{3000, 3100, 3200, 3300, 3400, 6000}, '{20, 40, 60, 80, 100, 255},
            '{60, 80, 100, 255});
  // nearer sidelobes ahead of the main return and behind it
  spike_job('{2000, 2000, 2000, 2000, 2000, 8000, 2000, 2000}, '{10, 20, 30, 40, 50, 200, 210, 220},
            '{10, 20, 30, 200});
  // the largest removes a nearer neighbour inside SEP
  spike_job('{3000, 3100, 3200, 3300, 2900, 5000}, '{20, 40, 60, 80, 150, 152}, '{40, 60, 80, 152});
  run_and_check();
endtask

task automatic case_tie_small();
  int none[$];
  new_frame(snap_default(0));
  spike_job('{3000, 2000, 2000, 4000, 2000, 3500}, none, '{20, 40, 80, 120});
  spike_job('{2000, 2000, 2000, 2000, 2500}, none, '{20, 40, 60, 100});
  spike_job('{2000, 2000, 2000, 2000, 2000, 2000}, none, '{20, 40, 60, 80});
  spike_job('{2000, 3000, 2000, 3000, 2000, 2500}, none, '{20, 40, 80, 120});
  spike_job('{3000, 2000, 3000, 2000, 3000, 2000, 3000}, none, '{20, 60, 100, 140});
  spike_job('{2000, 3000, 3000, 3000, 2000, 3000}, none, '{40, 60, 80, 120});
  run_and_check();
endtask

// A maximum every other lag at SEP 1 and 2, so every one survives, on back
// to back channels with the summaries at the 120-cycle limit
task automatic case_sep_dense();
  for (int f = 0; f < 4; f++) begin
    pk_snap_t snap = snap_default(0);
    snap.pksep = 1 + f % 2;
    new_frame(snap);
    for (int c = 0; c < 16; c++) begin
      pk_job job = job_default(c);
      for (int k = 0; k < 256; k++) begin
        job.data[k] = (k % 2 == 1) ? 1500 + 100 * $urandom_range(0, 7) : $urandom_range(0, 900);
      end
      add_job(job);
    end
  end
  gap_percent = 0;
  info_delay  = 256 - LEAD - 10;
  run_and_check();
  if (echo_count != 64 * 4) fail($sformatf("%0d echoes, wanted 256", echo_count));
  if (ratio_wait_max > 8) fail($sformatf("a ratio waited %0d cycles", ratio_wait_max));
endtask

// ----------------------------------------------------------------------------
// Detection floor
// ----------------------------------------------------------------------------
// Zero background, PULSE with e = -8 and C_max = 2048: one photon on the
// largest coefficient gives 16 * 2048 / 256 = 128, and the floor is 128
// per CFG_PK_MIN photon.
task automatic case_floor();
  int pmin_list[3] = '{2, 3, 0};
  foreach (pmin_list[f]) begin
    pk_snap_t snap = snap_default(0);
    pk_job job;
    snap.pkmin = pmin_list[f];
    new_frame(snap);
    job = job_default(f);
    job.bg = 0;
    job.w1 = 0;
    job.w2 = 0;
    job.data[30] = 128;
    job.data[60] = 128;
    job.data[61] = 64;
    job.data[100] = 384;
    job.data[99] = 128;
    job.data[101] = 256;
    job.data[150] = 512;
    job.data[200] = 128;
    add_job(job);
  end
  expect_lags(0, '{100, 150});
  expect_lags(1, '{150});
  expect_lags(2, '{30, 60, 100, 150});
  run_and_check();
endtask

// ----------------------------------------------------------------------------
// Gain exponents
// ----------------------------------------------------------------------------
// One channel at three exponents, its samples scaled by 2^g. Every term is
// exact at these exponents, so the records may differ only in gain and
// amplitude.
task automatic case_exponents();
  int gains[3] = '{-2, 0, 3};
  int base[256];
  pk_snap_t snap = snap_default(0);
  pk_rec_t recs[3][$];
  snap.coded = 1;
  snap.pkk   = 1;
  snap.pkmin = 2;
  snap.pksep = 6;
  new_frame(snap);
  foreach (base[k]) base[k] = 0;
  for (int p = 0; p < 12; p++) begin
    int centre = 15 + 19 * p;
    int height = 600 + 150 * (p % 5);
    base[centre-1] = height / 2;
    base[centre]   = height;
    base[centre+1] = height / 3 + 7 * p;
  end
  foreach (gains[i]) begin
    pk_job job = job_default(i);
    job.gain = gains[i];
    job.len  = 40;
    job.bg   = 4096;
    job.w1   = 6;
    job.w2   = 1 << 18;
    job.cmax = 100;
    for (int s = 0; s < 16; s++) job.dseg[s] = 400 - 10 * s;
    foreach (base[k]) job.data[k] = base[k] * (1 << (gains[i] + 2));
    add_job(job);
    m_channel(snap, job, recs[i]);
  end
  if (recs[0].size() < 4) fail("too few echoes in the exponent case");
  for (int i = 1; i < 3; i++) begin
    if (recs[i].size() != recs[0].size()) fail("echo count depends on the exponent");
    foreach (recs[0][r]) begin
      bit [127:0] a = recs[0][r].data;
      bit [127:0] b = recs[i][r].data;
      if (a[3:0] !== b[3:0] || a[19:8] !== b[19:8] || a[63:48] !== b[63:48] ||
          a[82:64] !== b[82:64])
        fail($sformatf("record %0d differs at gain %0d", r, gains[i]));
      if ($signed(b[113:96]) != $signed(a[113:96]) * (1 << (gains[i] - gains[0])))
        fail($sformatf("amplitude of record %0d not scaled at gain %0d", r, gains[i]));
      if ($signed(b[27:20]) != gains[i] || $signed(a[27:20]) != gains[0])
        fail($sformatf("gain field of record %0d", r));
    end
  end
  $display("  %0d echoes equal in range, SNR and flags at gains -2, 0 and 3", recs[0].size());
  gain_early = 1;
  run_and_check();
endtask

// CODED lag limit, L above N and k + L near N
task automatic case_long_len();
  pk_snap_t snap;
  pk_job job;
  int none[$];
  snap = snap_default(0);
  snap.coded = 1;
  snap.sfwd = 'h0F;
  snap.xshift = 8;
  snap.sinv = 0;
  new_frame(snap);
  job = job_default(3);
  job.len = 300;
  add_triangle(job, 100.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(0, none);
  job = job_default(4);
  job.len = 511;
  add_triangle(job, 10.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(1, none);
  job = job_default(5);
  job.len = 257;
  add_triangle(job, 3.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(2, none);
  snap = snap_default(1);
  snap.coded = 1;
  snap.sfwd = 'h0F;
  snap.xshift = 8;
  snap.sinv = 0;
  new_frame(snap);
  job = job_default(6);
  job.len = 300;
  add_triangle(job, 150.0, 5000.0, 3.0);
  add_triangle(job, 240.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(3, '{150});
  job = job_default(7);
  job.len = 300;
  add_triangle(job, 212.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(4, '{212});
  job = job_default(8);
  job.len = 300;
  add_triangle(job, 213.0, 5000.0, 3.0);
  add_job(job);
  expect_lags(5, none);
  run_and_check();
endtask

// Three candidates 2 bins apart inside SEP 8 with heights 6 LSB apart: of
// every pair the larger wins, so the largest survives whatever the order
task automatic case_chain3();
  pk_snap_t snap;
  int none[$];
  snap = snap_default(1);
  snap.pksep = 8;
  new_frame(snap);
  spike_job('{3000, 3006, 3012}, '{300, 302, 304}, '{304});
  spike_job('{3012, 3006, 3000}, '{300, 302, 304}, '{300});
  spike_job('{3006, 3012, 3000}, '{300, 302, 304}, '{302});
  spike_job('{3000, 3012, 3012}, '{300, 302, 304}, '{302});
  spike_job('{3012, 3012, 3012}, '{300, 302, 304}, '{300});
  run_and_check();
endtask

// A flat top is reported at its last sample, so a sidelobe exactly SEP
// before that sample stays, and one step less apart it is removed
task automatic case_plateau_sep();
  pk_snap_t snap;
  pk_job job;
  snap = snap_default(0);
  snap.coded = 1;
  snap.pksep = 4;
  new_frame(snap);

  // equal top at 100 and 101, sidelobe at 97
  job = job_default(0);
  job.len = 40;
  job.data[97]  = 3000;
  job.data[99]  = 2500;
  job.data[100] = 5000;
  job.data[101] = 5000;
  job.data[102] = 2501;
  add_job(job);
  expect_lags(0, '{97, 101});

  // the first sample one LSB higher moves the candidate to 100, which
  // removes the sidelobe; the vertex still rounds to bin 101
  job = job_default(1);
  job.len = 40;
  job.data[97]  = 3000;
  job.data[99]  = 2500;
  job.data[100] = 5002;
  job.data[101] = 4999;
  job.data[102] = 2501;
  add_job(job);
  expect_lags(1, '{101});

  // equal top again, sidelobe 3 bins behind its last sample
  job = job_default(2);
  job.len = 40;
  job.data[99]  = 2500;
  job.data[100] = 5000;
  job.data[101] = 5000;
  job.data[102] = 2501;
  job.data[104] = 3000;
  add_job(job);
  expect_lags(2, '{101});
  run_and_check();
endtask

task automatic run_case(string name);
  case (name)
    "long_len": case_long_len();
    "single": case_single();
    "double": case_double();
    "tie": case_tie();
    "many": case_many();
    "edges": case_edges();
    "coded_lag": case_coded_lag();
    "coded_plateau": case_coded_plateau();
    "dead": case_dead();
    "nobg": case_nobg();
    "notpl": case_notpl();
    "notpl_asat": case_notpl_asat();
    "flags": case_flags();
    "snr": case_snr();
    "formula": formula_case();
    "random_256": case_random_256();
    "random_512": case_random_512();
    "random_1024": case_random_1024();
    "random_2048": case_random_2048();
    "random_gaps": case_random_gaps();
    "random_mixed": case_random_mixed();
    "b2b_256": case_b2b_256();
    "b2b_fir_early": case_b2b_fir_early();
    "reset_mid": case_reset_mid();
    "float": float_case();
    "random_coarse": case_random_coarse();
    "late_info": case_late_info();
    "chains": case_chains();
    "random_sep": case_random_sep();
    "floor": case_floor();
    "exponents": case_exponents();
    "largest": case_largest();
    "tie_small": case_tie_small();
    "sep_dense": case_sep_dense();
    "chain3": case_chain3();
    "plateau_sep": case_plateau_sep();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
