// ============================================================================
// tb_mdt_pil_cases.svh : mdt_pil test cases
// ============================================================================

// ----------------------------------------------------------------------------
// Random descent: every bin tests one (h, D) pair of the chain
// ----------------------------------------------------------------------------
function automatic void make_descent(input int n, input int d0);
  int d;
  d = d0;
  hq.delete();
  for (int b = 0; b < n; b++) begin
    int r, h;
    r = $urandom_range(99);
    if (d <= 2) h = 0;
    else if (r < 5) h = 0;
    else if (r < 50) h = 1 + $urandom_range((d - 3 < 15) ? d - 3 : 15);
    else if (r < 75) h = 1 + $urandom_range((d / 16 > 1) ? d / 16 - 1 : 0);
    else if (r < 90) h = 1 + $urandom_range((d / 4 > 1) ? d / 4 - 1 : 0);
    else if (r < 97) h = 1 + $urandom_range(d - 3);
    else h = d - 1 - $urandom_range(2);
    hq.push_back(h);
    d -= h;
  end
endfunction

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
task automatic case_sweep();
  real model_worst;
  int  early;
  int  shots;
  watchdog = 8000000;
  set_slot(0, MDT_SIZE_256, 1'b1, 4095);

  // D - h = 1 for every h at the largest shot count, one pair per channel
  for (int h = 1; h <= 4094; h++) begin
    hq.delete();
    hq.push_back(h);
    for (int b = 1; b < 256; b++) hq.push_back(0);
    send_channel(hq, 0, h % 16, 4095 - (h + 1));
  end
  $display("pil: D - h = 1 sweep done, worst error so far %f LSB", worst_error);

  // descents at the largest and at random shot counts
  for (int k = 0; k < 16000; k++) begin
    shots = (k < 8000) ? 4095 : 1 + $urandom_range(4094);
    set_slot(k % 2, MDT_SIZE_256, 1'b1, shots);
    early = (k % 4 == 0) ? $urandom_range(shots - 1) : 0;
    make_descent(256, shots - early);
    send_channel(hq, k % 2, k % 16, early);
  end
  $display("pil: descents done, worst error so far %f LSB", worst_error);

  // the model alone over every h and e with h + e <= 4,095 at S = 4,095
  model_worst = 0.0;
  for (int h = 1; h < 4095; h++)
    for (int e = 1; h + e <= 4095; e++) begin
      longint c;
      real err;
      c = coates_model(h, e, 4095);
      if (c > 65535) c = 65535;
      err = real'(c) - coates_float(h, h + e, 4095);
      if (err < 0.0) err = -err;
      if (err > model_worst) model_worst = err;
    end
  $display("pil: model over every pair at S = 4095, worst error %f LSB", model_worst);
  if (model_worst > ERROR_LIMIT) fail("model arithmetic exceeds the error limit");
endtask

task automatic case_dr8();
  set_slot(0, MDT_SIZE_256, 1'b1, 620);
  hq.delete();
  hq.push_back(619);
  for (int b = 1; b < 256; b++) hq.push_back(0);
  send_channel(hq, 0, 3, 0);
  // the same pair after empty bins, with gaps
  gap_percent = 30;
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back(0);
  hq[30] = 619;
  send_channel(hq, 0, 4, 0);
  if (m_out[30] < 63781 || m_out[30] > 63785) fail($sformatf("model gives %0d", m_out[30]));
endtask

task automatic case_clamp();
  // high ambient uses up the shots in mid-channel
  set_slot(0, MDT_SIZE_512, 1'b1, 400);
  make_ambient(512, 400, 10, 30, 1'b1);
  send_channel(hq, 0, 1, 10);
  if (!m_info[MDT_PINFO_CLAMP]) fail("ambient stimulus did not clamp");

  // clamp on bin 0
  set_slot(1, MDT_SIZE_256, 1'b1, 300);
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back(b % 5);
  hq[0] = 250;
  send_channel(hq, 1, 2, 50);

  // clamp on the last bin, so no dead bin follows
  set_slot(0, MDT_SIZE_256, 1'b1, 1000);
  hq.delete();
  for (int b = 0; b < 255; b++) hq.push_back(3);
  hq.push_back(1000 - 3 * 255);
  send_channel(hq, 0, 5, 0);
  if (m_info[MDT_PINFO_DEAD] || !m_info[MDT_PINFO_CLAMP]) fail("last-bin clamp stimulus");

  // more counts than armed shots (inconsistent input) also clamps
  set_slot(1, MDT_SIZE_1024, 1'b1, 100);
  hq.delete();
  for (int b = 0; b < 1024; b++) hq.push_back(0);
  hq[700] = 150;
  hq[701] = 7;
  send_channel(hq, 1, 6, 0);

  // clamp on the last bin of a segment, then dead segments
  set_slot(0, MDT_SIZE_2048, 1'b1, 2000);
  hq.delete();
  for (int b = 0; b < 2048; b++) hq.push_back(b % 2);
  hq[1023] = 2000 - 512;
  send_channel(hq, 0, 7, 0);
endtask

task automatic case_dead();
  // every shot early: D = 0 from bin 0, dead without clamp
  set_slot(0, MDT_SIZE_256, 1'b1, 500);
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back(0);
  send_channel(hq, 0, 8, 500);
  if (m_info[MDT_PINFO_CLAMP] || !m_info[MDT_PINFO_DEAD] || !m_info[MDT_PINFO_NOBG])
    fail("all-early stimulus");

  // more early shots than shots
  set_slot(1, MDT_SIZE_512, 1'b1, 20);
  hq.delete();
  for (int b = 0; b < 512; b++) hq.push_back(0);
  send_channel(hq, 1, 9, 4000);

  // a live channel follows a dead one directly
  set_slot(0, MDT_SIZE_256, 1'b1, 3000);
  make_ambient(256, 3000, 100, 5, 1'b1);
  send_channel(hq, 0, 10, 100);

  // dead in the middle of the sweep of sizes
  for (int size = 0; size < 4; size++) begin
    int n;
    n = 256 << size;
    set_slot(size % 2, size, 1'b1, 1500);
    make_ambient(n, 1500, 0, 4, 1'b1);
    hq[n/3] = 1500;
    send_channel(hq, size % 2, size, 0);
  end
endtask

task automatic case_bg();
  gap_percent = 20;
  for (int k = 0; k < 64; k++) begin
    int size, n, shots;
    bit fp;
    size = k % 4;
    n = 256 << size;
    fp = (k % 3) != 0;
    shots = fp ? 3000 + $urandom_range(1095) : 100 + $urandom_range(3000);
    set_slot(k % 2, size, fp, shots);
    make_ambient(n, shots, fp ? $urandom_range(50) : 0, fp ? 1 : $urandom_range(40), fp);
    add_returns(n, k % 8, fp ? 4 + $urandom_range(8) : 50 + $urandom_range(400));
    send_channel(hq, k % 2, k % 16, 0);
  end
endtask

task automatic case_nobg();
  // clamp in segment 0 excludes every segment
  set_slot(0, MDT_SIZE_256, 1'b1, 200);
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back(0);
  hq[5] = 200;
  send_channel(hq, 0, 11, 0);
  if (!m_info[MDT_PINFO_NOBG]) fail("nobg stimulus");
  // one clean segment left: m = 1
  set_slot(1, MDT_SIZE_512, 1'b1, 300);
  hq.delete();
  for (int b = 0; b < 512; b++) hq.push_back(b < 32 ? 1 : 0);
  hq[40] = 268;
  send_channel(hq, 1, 12, 0);
  // two clean segments: the lower one is the median
  set_slot(0, MDT_SIZE_256, 1'b1, 500);
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back(b < 16 ? 2 : b < 32 ? 1 : 0);
  hq[33] = 500 - 48;
  send_channel(hq, 0, 13, 0);
endtask

task automatic case_hsat();
  set_slot(0, MDT_SIZE_256, 1'b0, 400);
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back($urandom_range(100));
  hq[77] = 4095;
  send_channel(hq, 0, 14, 0);
  if (!m_info[MDT_PINFO_HSAT]) fail("hsat stimulus");
  hq[77] = 4094;
  send_channel(hq, 0, 15, 0);
  // FIRST_PHOTON: 4,095 in bin 0 with every shot armed clamps there
  set_slot(1, MDT_SIZE_256, 1'b1, 4095);
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back(0);
  hq[0] = 4095;
  send_channel(hq, 1, 0, 0);
endtask

task automatic case_multi();
  gap_percent = 10;
  for (int k = 0; k < 24; k++) begin
    int size, n;
    size = k % 4;
    n = 256 << size;
    set_slot(k % 2, size, 1'b0, 1 + $urandom_range(4094));
    hq.delete();
    for (int b = 0; b < n; b++)
    hq.push_back((k % 3 == 0) ? $urandom_range(4095) : $urandom_range(20));
    send_channel(hq, k % 2, k % 16, $urandom_range(4095));
  end
endtask

task automatic case_pass();
  gap_percent = 30;
  set_slot(0, MDT_SIZE_256, 1'b1, 2000);
  set_slot(1, MDT_SIZE_256, 1'b1, 2000);
  send_pass(MDT_JOB_TPL, 256, 1);
  make_ambient(256, 2000, 0, 3, 1'b1);
  send_channel(hq, 0, 1, 0);
  in_asat = 1'b1;
  make_ambient(256, 2000, 5, 3, 1'b1);
  send_channel(hq, 0, 3, 5);
  send_pass(MDT_JOB_FLUSH, 2 * 255 + 16, 0);
  send_pass(MDT_JOB_TPL, 256, 1);
  in_asat = 1'b0;
  send_pass(MDT_JOB_FLUSH, 2 * 255 + 16, 1);
  // template job of a larger frame: template then zeros
  set_slot(0, MDT_SIZE_1024, 1'b0, 100);
  send_pass(MDT_JOB_TPL, 1024, 0);
  make_ambient(1024, 100, 0, 7, 1'b0);
  send_channel(hq, 0, 2, 0);
  send_pass(MDT_JOB_FLUSH, 2 * 1023 + 16, 0);
endtask

task automatic case_b2b();
  for (int pass = 0; pass < 2; pass++) begin
    gap_percent = pass ? 15 : 0;
    for (int frame = 0; frame < 6; frame++) begin
      int slot, size, n, shots;
      bit fp;
      slot = frame % 2;
      size = $urandom_range(3);
      n = 256 << size;
      fp = $urandom_range(1);
      shots = 50 + $urandom_range(4045);
      set_slot(slot, size, fp, shots);
      if (frame % 3 == 2) send_pass(MDT_JOB_TPL, n, slot);
      for (int c = 0; c < 8; c++) begin
        int early;
        early = fp ? $urandom_range(shots / 4) : $urandom_range(4095);
        make_ambient(n, shots, early, fp ? $urandom_range(3) : $urandom_range(30), fp);
        add_returns(n, $urandom_range(7), fp ? 10 : 300);
        send_channel(hq, slot, 2 * c + (frame % 2), early);
      end
      send_pass(MDT_JOB_FLUSH, 2 * (n - 1) + 16, slot);
    end
  end
endtask

// The unit leaves reset on the edge after rst_n rises and must drop a sample
// taken on that edge. A stray job start is driven there, so a unit released
// one edge early passes it to the output and one released late loses the
// first sample of the next channel.
task automatic wait_unit_release();
  @(negedge clk);
  if (dut.pil_rst_n) fail("unit left reset with rst_n, not on the next edge");
  lane_valid = 1'b1;
  lane_data  = 16'($urandom);
  lane_sb    = make_sb(1'b1, 1'b0, $urandom_range(15), MDT_JOB_DATA, $urandom_range(1), 1'b0);
  lane_early = 12'($urandom);
  lane_info  = {$urandom, $urandom};
  @(posedge clk);
  #1 lane_valid = 1'b0;
  if (!dut.pil_rst_n) fail("unit still in reset after the edge that follows rst_n");
endtask

task automatic case_reset();
  set_slot(0, MDT_SIZE_256, 1'b1, 1000);
  make_ambient(256, 1000, 0, 8, 1'b1);
  fork
    send_channel(hq, 0, 1, 0);
    begin
      repeat (100) @(posedge clk);
      rst_n <= 1'b0;
      @(negedge clk);
      quiet = 1'b1;
    end
  join
  repeat (3) @(posedge clk);
  exp_out.delete();
  exp_info.delete();
  rst_n <= 1'b1;
  repeat (40) @(posedge clk);
  @(negedge clk);
  quiet = 1'b0;
  // an access in the first cycle after the unit's own release
  rst_n <= 1'b0;
  repeat (2) @(posedge clk);
  rst_n <= 1'b1;
  wait_unit_release();
  make_ambient(256, 1000, 20, 8, 1'b1);
  send_channel(hq, 0, 2, 20);
  make_ambient(256, 1000, 0, 2, 1'b1);
  send_channel(hq, 0, 3, 0);
endtask

// ----------------------------------------------------------------------------
// Reset in mid-traffic
// ----------------------------------------------------------------------------
// Reset is asserted cut input cycles after a channel starts (past the end of
// the channel when cut >= n, up to the summary) and held for hold cycles
// with junk on the lane. The next channel starts in the first cycle after
// the unit's own release and is compared with the model.
task automatic reset_in_channel(input int cut, input int hold, input int size, input bit fp,
                                input int chan);
  int n, shots, early;
  n = 256 << size;
  shots = fp ? 200 + $urandom_range(3800) : 1 + $urandom_range(4094);
  early = fp ? $urandom_range(shots / 8) : $urandom_range(4095);
  set_slot(chan % 2, size, fp, shots);
  make_ambient(n, shots, early, fp ? 1 + $urandom_range(4) : $urandom_range(30), fp);
  add_returns(n, $urandom_range(4), fp ? 8 : 200);
  fork
    send_channel(hq, chan % 2, chan, early);
    begin
      int start;
      start = cycle;
      while (cycle - start < cut) @(posedge clk);
      @(negedge clk);
      drive_stop = 1'b1;
      rst_n = 1'b0;
      exp_out.delete();
      exp_info.delete();
    end
  join
  for (int k = 0; k < hold; k++) begin
    @(negedge clk);
    if (rst_n) fail("reset released early");
    lane_valid = 1'b1;
    lane_data  = 16'($urandom);
    lane_sb    = make_sb(k == 0, 1'b0, $urandom_range(15), MDT_JOB_DATA, chan % 2, 1'b0);
    lane_early = 12'($urandom);
    lane_info  = {$urandom, $urandom};
  end
  @(negedge clk);
  lane_valid = 1'b0;
  drive_stop = 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  wait_unit_release();

  // clean channel right behind the release, then one more and a flush
  gap_percent = 0;
  shots = fp ? 500 + $urandom_range(3500) : 1 + $urandom_range(4094);
  set_slot(chan % 2, size, fp, shots);
  make_ambient(n, shots, 0, fp ? 2 : 10, fp);
  add_returns(n, 2, fp ? 10 : 300);
  send_channel(hq, chan % 2, (chan + 1) % 16, 0);
  gap_percent = 20;
  make_ambient(n, shots, 3, fp ? 1 : 5, fp);
  send_channel(hq, chan % 2, (chan + 2) % 16, fp ? 3 : 0);
  send_pass(MDT_JOB_FLUSH, 2 * (n - 1) + 16, chan % 2);
  wait_drain();
endtask

task automatic case_reset_mid();
  int cuts[] = '{1, 2, 15, 16, 17, 100, 255, 256, 260, 272, 274, 276, 280};
  foreach (cuts[k]) begin
    gap_percent = 0;
    reset_in_channel(cuts[k], 1 + (k % 3), MDT_SIZE_256, (k % 4) != 3, k);
  end
  for (int k = 0; k < 12; k++) begin
    int size;
    size = k % 2;
    gap_percent = (k % 3 == 0) ? 0 : 25;
    reset_in_channel($urandom_range((256 << size) + 40), 1 + $urandom_range(4), size, k % 3 != 2,
                     k + 3);
  end
endtask

// ----------------------------------------------------------------------------
// Job bounds of every job type
// ----------------------------------------------------------------------------
// template samples with largest magnitude tmax, sent as one template job
task automatic send_template(input int tmax, input int length, input int n, input int slot);
  longint tsum;
  int top;
  tpl_values.delete();
  tsum = 0;
  top  = (length > 0) ? $urandom_range(length - 1) : 0;
  for (int b = 0; b < n; b++) begin
    int magnitude, value;
    magnitude = (b >= length) ? 0 : (b == top) ? tmax : $urandom_range(tmax);
    if (magnitude == 32768 || $urandom_range(1)) value = (65536 - magnitude) & 'hFFFF;
    else value = magnitude;
    tsum += magnitude;
    tpl_values.push_back(value);
  end
  send_values(MDT_JOB_TPL, slot, template_info(tmax, tsum), scale_model(
              MDT_JOB_TPL, 0, 0, 0, 0, 0, tmax, tsum));
endtask

task automatic case_scale();
  int tmaxes[] = '{0, 1, 32767, 32768, 2, 255, 256, 511, 16384, 16383};
  int size, n, shots, early;
  gap_percent = 10;

  // MULTI_EVENT, accepted counts up to the largest
  for (int k = 0; k < 12; k++) begin
    size = k % 4;
    n = 256 << size;
    set_slot(k % 2, size, 1'b0, 1 + $urandom_range(4094));
    hq.delete();
    for (int b = 0; b < n; b++) hq.push_back($urandom_range(k % 3 == 0 ? 4095 : 20));
    acc_extra = (k == 0) ? 0 : (k == 1) ? (longint'(1) << 23) : longint'($urandom_range(1 << 22));
    send_channel(hq, k % 2, k, $urandom_range(4095));
  end

  // FIRST_PHOTON, random D1 and A, D2 = 0 included
  for (int k = 0; k < 40; k++) begin
    size = $urandom_range(3);
    n = 256 << size;
    shots = 1 + $urandom_range(4094);
    early = $urandom_range(shots);
    set_slot(k % 2, size, 1'b1, shots);
    make_descent(n, shots - early);
    acc_extra = (k % 4 == 0) ? longint'($urandom_range(shots)) : 0;
    send_channel(hq, k % 2, k % 16, early);
  end

  // every table entry: D1 = 1 to 600 with D2 = D1 - D1/2, and D2 = 256 to 511
  // at D1 = 4,095; dark histograms, since only A enters the bound
  gap_percent = 0;
  set_slot(0, MDT_SIZE_256, 1'b1, 4095);
  hq.delete();
  for (int b = 0; b < 256; b++) hq.push_back(0);
  for (int d1 = 1; d1 <= 600; d1++) begin
    acc_extra = d1 / 2;
    send_channel(hq, 0, d1 % 16, 4095 - d1);
  end
  for (int d2 = 256; d2 < 512; d2++) begin
    acc_extra = 4095 - d2;
    send_channel(hq, 0, d2 % 16, 0);
  end
  gap_percent = 10;

  // D1 = 0 and D1 = 1, dark and with one photon
  for (int k = 0; k < 4; k++) begin
    shots = (k < 2) ? 4095 : 1 + $urandom_range(4094);
    set_slot(k % 2, MDT_SIZE_256, 1'b1, shots);
    hq.delete();
    for (int b = 0; b < 256; b++) hq.push_back(0);
    acc_extra = 0;
    send_channel(hq, k % 2, 1, shots);
    send_channel(hq, k % 2, 2, shots - 1);
    hq[17+k] = 1;
    send_channel(hq, k % 2, 3, shots - 1);
  end

  // every one of 4,095 shots used in the first segment
  for (size = 0; size < 4; size++) begin
    int left;
    n = 256 << size;
    set_slot(size % 2, size, 1'b1, 4095);
    hq.delete();
    left = 4095;
    for (int b = 0; b < n; b++) begin
      int h;
      h = 0;
      if (b < 16 << size && left > 0)
        h = (b == (16 << size) - 1) ? left : $urandom_range((left / 4 < 1) ? 1 : left / 4);
      if (h > left) h = left;
      hq.push_back(h);
      left -= h;
    end
    send_channel(hq, size % 2, 4 + size, 0);
    // all shots armed, no photon
    hq.delete();
    for (int b = 0; b < n; b++) hq.push_back(0);
    send_channel(hq, size % 2, 8 + size, 0);
  end

  // template jobs, then flush jobs with junk job information
  foreach (tmaxes[k]) begin
    size = k % 4;
    n = 256 << size;
    set_slot(k % 2, size, 1'b0, 100);
    send_template(tmaxes[k], (k == 5) ? 1 : 256, n, k % 2);
  end
  for (int k = 0; k < 20; k++) begin
    int tmax;
    tmax = 1 + $urandom_range(32767);
    send_template(tmax, 1 + $urandom_range(255), 256, k % 2);
  end
  tpl_values.delete();
  for (int b = 0; b < 256; b++) tpl_values.push_back(b & 7);
  // statistics past any template of 256 samples: TSUM above 256 TMAX
  send_values(MDT_JOB_TPL, 0, template_info(1, (1 << 24) - 1), scale_model(
              MDT_JOB_TPL, 0, 0, 0, 0, 0, 1, (1 << 24) - 1));
  send_values(MDT_JOB_TPL, 1, template_info(32768, (1 << 24) - 1), scale_model(
              MDT_JOB_TPL, 0, 0, 0, 0, 0, 32768, (1 << 24) - 1));
  send_pass(MDT_JOB_FLUSH, 2 * 255 + 16, 0);
  send_pass(MDT_JOB_FLUSH, 2 * 255 + 16, 1);
  acc_extra = 0;
endtask

// ----------------------------------------------------------------------------
// The FIRST_PHOTON bound against the sum of the outputs
// ----------------------------------------------------------------------------
// Styles: 0 one count a bin (rounding of small outputs), 1 up to three counts,
// 2 D - h = 1 in bin 0 then a clamp, 3 saturating bins, 4 random descent,
// 5 high ambient up to a clamp.
task automatic case_bound();
  watchdog = 8000000;
  for (int k = 0; k < 3000; k++) begin
    int size, n, shots, early, style, d;
    size = (k % 8 == 7) ? $urandom_range(3) : 0;
    n = 256 << size;
    shots = (k % 3 == 0) ? 4095 : 1 + $urandom_range(4094);
    early = (k % 4 == 0) ? $urandom_range(shots / 2) : 0;
    style = k % 6;
    set_slot(k % 2, size, 1'b1, shots);
    d = shots - early;
    if (style == 4) begin
      make_descent(n, d);
    end else begin
      hq.delete();
      for (int b = 0; b < n; b++) begin
        int h;
        h = 0;
        if (d > 0) begin
          case (style)
            0: h = (d > 1) ? 1 : 0;
            1: h = (d > 4) ? $urandom_range(3) : 0;
            2: h = (b == 0) ? d - 1 : ($urandom_range(15) == 0) ? 1 : 0;
            3:
            h = ($urandom_range(19) == 0) ? (3 * d) / 4 + $urandom_range(d / 4) : $urandom_range(1);
            default: h = 1 + $urandom_range(d / 20 + 1);
          endcase
        end
        if (h > d) h = (d > 0) ? d : 0;
        hq.push_back(h);
        d -= h;
      end
    end
    acc_extra = ($urandom_range(3) == 0) ? longint'($urandom_range(64)) : 0;
    send_channel(hq, k % 2, k % 16, early);
  end
  acc_extra = 0;
endtask

task automatic run_case(input string name);
  case (name)
    "sweep": case_sweep();
    "dr8": case_dr8();
    "clamp": case_clamp();
    "dead": case_dead();
    "bg": case_bg();
    "nobg": case_nobg();
    "hsat": case_hsat();
    "multi": case_multi();
    "pass": case_pass();
    "b2b": case_b2b();
    "reset": case_reset();
    "reset_mid": case_reset_mid();
    "scale": case_scale();
    "bound": case_bound();
    default: fail($sformatf("unknown case %s", name));
  endcase
endtask
