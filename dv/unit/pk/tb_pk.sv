// ============================================================================
// tb_pk.sv : mdt_pk unit testbench
// ============================================================================

module tb_pk;

  `include "mdt_defs.vh"
  `include "pk_model.svh"

  localparam DW = MDT_DATA_W;
  localparam LEAD = 120;
  localparam RECORD_LATENCY_MAX = 80;
  localparam DATA_MAX = (1 << (DW - 1)) - 1;
  localparam DATA_MIN = -(1 << (DW - 1));

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_limit = 3_000_000;
  string  test_name;

  always #5 clk = ~clk;

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) fail("cycle watchdog expired");
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic fiv_valid = 1'b0;
  logic [DW-1:0] fiv_data = '0;
  logic [MDT_SB_W-1:0] fiv_sb = '0;
  logic pil_info_valid = 1'b0;
  logic [MDT_PINFO_W-1:0] pil_info = '0;
  logic fir_info_valid = 1'b0;
  logic [MDT_FINFO_W-1:0] fir_info = '0;
  logic ffw_gain_valid = 1'b0;
  logic [MDT_GAIN_W-1:0] ffw_gain = '0;
  logic [2*MDT_SNAP_W-1:0] sch_snap = '0;
  wire pk_rec_valid;
  wire [MDT_REC_W-1:0] pk_rec_data;
  wire pk_rec_last;

  mdt_pk #(
      .MAX_BINS(2048)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fiv_valid     (fiv_valid),
      .fiv_data      (fiv_data),
      .fiv_sb        (fiv_sb),
      .pil_info_valid(pil_info_valid),
      .pil_info      (pil_info),
      .fir_info_valid(fir_info_valid),
      .fir_info      (fir_info),
      .ffw_gain_valid(ffw_gain_valid),
      .ffw_gain      (ffw_gain),
      .sch_snap      (sch_snap),
      .pk_rec_valid  (pk_rec_valid),
      .pk_rec_data   (pk_rec_data),
      .pk_rec_last   (pk_rec_last)
  );

  // ==========================================================================
  // Stimulus state
  // ==========================================================================
  pk_snap_t frames[$];
  pk_job jobs[$];
  int frame_first_job[$];
  longint info_cycle[int];
  longint last_sample_cycle[int];
  int frame_lasts[int];
  int gap_percent = 0;
  int info_delay = -1;
  longint lead_min = 0;
  bit fir_early = 0;
  bit gain_early = 0;
  int gain_sent = 0;
  bit tpl_between = 0;
  bit drive_stop = 0;

  pk_rec_t expected[$];
  int expected_job[$];
  int got_count = 0;
  int lasts_seen = 0;
  int echo_count = 0;
  int echo_interp = 0;
  int snr_sat = 0;
  int snr_mid = 0;
  longint record_latency_max = 0;
  longint thr_busy_max = 0;
  longint thr_start_cycle = 0;

  function automatic bit [MDT_SNAP_W-1:0] snap_bits(pk_snap_t snap);
    bit [MDT_SNAP_W-1:0] bits;
    for (int i = 0; i < MDT_SNAP_W; i++) bits[i] = $urandom_range(0, 1);
    bits[MDT_CFG_SIZE_LSB+:2] = snap.size[1:0];
    bits[MDT_CFG_MODE_LSB+MDT_MODE_CODED] = snap.coded;
    bits[MDT_CFG_SHOTS_LSB+:12] = snap.shots[11:0];
    bits[MDT_CFG_PKK_LSB+:8] = snap.pkk[7:0];
    bits[MDT_CFG_PKSEP_LSB+:8] = snap.pksep[7:0];
    bits[MDT_CFG_PKMIN_LSB+:8] = snap.pkmin[7:0];
    bits[MDT_CFG_SFWD_LSB+:11] = snap.sfwd[10:0];
    bits[MDT_CFG_SINV_LSB+:11] = snap.sinv[10:0];
    bits[MDT_CFG_XSHIFT_LSB+:5] = snap.xshift[4:0];
    bits[MDT_CFG_FSHIFT_LSB+:5] = snap.fshift[4:0];
    bits[MDT_SNAP_NOTPL] = snap.notpl;
    bits[MDT_SNAP_FRAME_LSB+:16] = snap.frame[15:0];
    return bits;
  endfunction

  function automatic bit [MDT_PINFO_W-1:0] pil_bits(pk_job job);
    bit [MDT_PINFO_W-1:0] bits = '0;
    bits[MDT_PINFO_CHAN_LSB+:4] = job.chan[3:0];
    bits[MDT_PINFO_SNAP] = job.slot[0];
    bits[MDT_PINFO_BG_LSB+:MDT_BG_W] = job.bg[MDT_BG_W-1:0];
    bits[MDT_PINFO_DEAD] = job.dead;
    bits[MDT_PINFO_DEAD_LSB+:11] = job.first_dead[10:0];
    bits[MDT_PINFO_CLAMP] = job.clamp;
    bits[MDT_PINFO_CLAMP_LSB+:11] = job.clamp_bin[10:0];
    bits[MDT_PINFO_NOBG] = job.nobg;
    bits[MDT_PINFO_HSAT] = job.hsat;
    for (int s = 0; s < 16; s++) bits[MDT_PINFO_DSEG_LSB+12*s+:12] = job.dseg[s][11:0];
    return bits;
  endfunction

  function automatic bit [MDT_FINFO_W-1:0] fir_bits(pk_job job);
    bit [MDT_FINFO_W-1:0] bits = '0;
    bits[MDT_FINFO_W1_LSB+:MDT_W1_W] = job.w1[MDT_W1_W-1:0];
    bits[MDT_FINFO_W2_LSB+:MDT_W2_W] = job.w2[MDT_W2_W-1:0];
    bits[MDT_FINFO_LEN_LSB+:MDT_TLEN_W] = job.len[MDT_TLEN_W-1:0];
    bits[MDT_FINFO_CMAX_LSB+:16] = job.cmax[15:0];
    return bits;
  endfunction

  // ==========================================================================
  // Job builders
  // ==========================================================================
  function automatic pk_snap_t snap_default(int size);
    pk_snap_t snap;
    snap.size   = size;
    snap.coded  = 0;
    snap.shots  = 400;
    snap.pkk    = 'h50;
    snap.pksep  = 4;
    snap.pkmin  = 3;
    snap.sfwd   = 'h7FF;
    snap.sinv   = 0;
    snap.xshift = 17;
    snap.fshift = 8;
    snap.notpl  = 0;
    snap.frame  = frames.size();
    return snap;
  endfunction

  // Threshold 1000 with zero sigma: bg 1.0, W1 = 1000 * 256, G = 2^-8 in
  // both modes
  function automatic pk_job job_default(int chan);
    pk_job job = new();
    pk_snap_t snap = frames[frames.size()-1];
    int nbins = 256 << snap.size;
    job.chan = chan;
    job.slot = (frames.size() - 1) % 2;
    job.frame_index = frames.size() - 1;
    job.bg = 16;
    job.dead = 0;
    job.first_dead = 0;
    job.clamp = 0;
    job.clamp_bin = 0;
    job.nobg = 0;
    job.hsat = 0;
    for (int s = 0; s < 16; s++) job.dseg[s] = snap.shots;
    job.w1   = 1000 * 256;
    job.w2   = 0;
    job.len  = 16;
    job.cmax = 2048;
    job.gain = snap.coded ? -8 : 0;
    job.data = new[nbins];
    job.asat = new[nbins];
    foreach (job.data[i]) begin
      job.data[i] = 0;
      job.asat[i] = 0;
    end
    return job;
  endfunction

  function automatic void new_frame(pk_snap_t snap);
    snap.frame = frames.size();
    frames.push_back(snap);
    frame_first_job.push_back(jobs.size());
  endfunction

  function automatic void add_job(pk_job job);
    jobs.push_back(job);
  endfunction

  // Triangle of the given height centred at a real position
  function automatic void add_triangle(pk_job job, real centre, real height, real half_width);
    foreach (job.data[i]) begin
      real d = (i - centre) / half_width;
      if (d < 0) d = -d;
      if (d < 1.0) job.data[i] = clamp_data(job.data[i] + $rtoi(height * (1.0 - d)));
    end
  endfunction

  function automatic int clamp_data(longint value);
    if (value > DATA_MAX) return DATA_MAX;
    if (value < DATA_MIN) return DATA_MIN;
    return int'(value);
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  // A PULSE job's gain word is ignored by the unit, so it carries noise here
  task automatic send_gain(int index);
    pk_job job = jobs[index];
    @(negedge clk);
    ffw_gain_valid = 1'b1;
    ffw_gain = frames[job.frame_index].coded ? job.gain[7:0] : 8'($urandom());
    @(negedge clk);
    ffw_gain_valid = 1'b0;
    ffw_gain = '1;
    gain_sent = index + 1;
  endtask

  task automatic send_gains_upto(int index);
    if (index >= jobs.size()) index = jobs.size() - 1;
    while (gain_sent <= index) send_gain(gain_sent);
  endtask

  task automatic send_info(int index, bit send_fir);
    pk_job job = jobs[index];
    int frame = job.frame_index;
    send_gains_upto(gain_early ? index + 2 : index);
    // a slot is rewritten only after the frame two back has left the unit
    if (index == frame_first_job[frame]) begin
      if (frame >= 2) begin
        int older = frame - 2;
        int older_jobs = frame_first_job[older+1] - frame_first_job[older];
        while (frame_lasts[older] < older_jobs) @(posedge clk);
      end
      @(negedge clk);
      sch_snap[job.slot*MDT_SNAP_W+:MDT_SNAP_W] = snap_bits(frames[frame]);
    end
    if (send_fir) begin
      @(negedge clk);
      fir_info_valid = 1'b1;
      fir_info = fir_bits(job);
      @(negedge clk);
      fir_info_valid = 1'b0;
      fir_info = '1;
      repeat ($urandom_range(0, 5)) @(negedge clk);
    end
    @(negedge clk);
    pil_info_valid = 1'b1;
    pil_info = pil_bits(job);
    info_cycle[index] = cycle;
    @(negedge clk);
    pil_info_valid = 1'b0;
    pil_info = '1;
  endtask

  task automatic send_fir_only(int index);
    @(negedge clk);
    fir_info_valid = 1'b1;
    fir_info = fir_bits(jobs[index]);
    @(negedge clk);
    fir_info_valid = 1'b0;
  endtask

  task automatic gap();
    fiv_valid = 1'b0;
    fiv_data = $urandom();
    fiv_sb = $urandom();
    @(negedge clk);
  endtask

  task automatic send_sample(int value, bit first, bit last, int chan, int slot, int job_type,
                             bit asat);
    while ($urandom_range(0, 99) < gap_percent) gap();
    fiv_valid = 1'b1;
    fiv_data = value[DW-1:0];
    fiv_sb = '0;
    fiv_sb[MDT_SB_FIRST] = first;
    fiv_sb[MDT_SB_LAST] = last;
    fiv_sb[MDT_SB_CHAN_LSB+:4] = chan[3:0];
    fiv_sb[MDT_SB_JOB_LSB+:2] = job_type[1:0];
    fiv_sb[MDT_SB_SNAP] = slot[0];
    fiv_sb[MDT_SB_ASAT] = asat;
    @(negedge clk);
    fiv_valid = 1'b0;
  endtask

  task automatic send_filler(int count, int job_type, int slot);
    for (int i = 0; i < count; i++) begin
      send_sample($urandom(), i == 0, i == count - 1, 0, slot, job_type, $urandom_range(0, 1));
    end
  endtask

  task automatic drive_all();
    int fir_sent_upto;
    @(negedge clk);
    fir_sent_upto = 0;
    if (fir_early && jobs.size() > 1) begin
      send_fir_only(0);
      send_fir_only(1);
      fir_sent_upto = 2;
    end
    send_info(0, !fir_early);
    for (int j = 0; j < jobs.size(); j++) begin
      pk_job job = jobs[j];
      int nbins = job.data.size();
      if (drive_stop) break;
      if (j > 0 && j == frame_first_job[job.frame_index]) begin
        int prev_nbins = jobs[j-1].data.size();
        send_filler(2 * (prev_nbins - 1) + 16, MDT_JOB_FLUSH, jobs[j-1].slot);
        if (tpl_between) send_filler(nbins, MDT_JOB_TPL, job.slot);
      end
      while (!info_cycle.exists(j) || cycle < info_cycle[j] + LEAD) @(negedge clk);
      if (j > 0 && (lead_min == 0 || cycle - info_cycle[j] < lead_min)) begin
        lead_min = cycle - info_cycle[j];
      end
      for (int i = 0; i < nbins; i++) begin
        if (i == 0 && j + 1 < jobs.size()) begin
          automatic int next = j + 1;
          automatic bit early = fir_early;
          fork
            begin
              repeat ((info_delay >= 0) ? info_delay : $urandom_range(2, 60)) @(negedge clk);
              if (early && next + 1 < jobs.size()) send_fir_only(next + 1);
              send_info(next, !early);
            end
          join_none
        end
        if (drive_stop) break;
        send_sample(job.data[i], i == 0, i == nbins - 1, job.chan, job.slot, MDT_JOB_DATA,
                    job.asat[i]);
        if (i == nbins - 1) last_sample_cycle[j] = cycle;
      end
    end
    if (!drive_stop && jobs.size() > 0) begin
      send_filler(2 * (jobs[jobs.size()-1].data.size() - 1) + 16, MDT_JOB_FLUSH,
                  jobs[jobs.size()-1].slot);
    end
  endtask

  // ==========================================================================
  // Record monitor
  // ==========================================================================
  int record_job = 0;
  bit monitor_on = 1;

  always @(posedge clk) begin
    if (rst_n && monitor_on && pk_rec_valid) begin
      pk_rec_t want;
      int job_index;
      int nbins;
      if (got_count >= expected.size()) begin
        fail($sformatf("unexpected record %032h", pk_rec_data));
      end
      want = expected[got_count];
      job_index = expected_job[got_count];
      if (pk_rec_data !== want.data || pk_rec_last !== want.last) begin
        $display("  job %0d chan %0d record %0d", job_index, jobs[job_index].chan, got_count);
        $display("  got      %032h last %0b", pk_rec_data, pk_rec_last);
        $display("  expected %032h last %0b", want.data, want.last);
        print_fields("got     ", pk_rec_data);
        print_fields("expected", want.data);
        fail("record mismatch");
      end
      if (want.data[3:0] == 4'h1) begin
        echo_count++;
        if (!want.data[12]) echo_interp++;
        if (want.data[63:48] == 16'hFFFF) snr_sat++;
        else if (want.data[63:48] != 0) snr_mid++;
      end
      if (pk_rec_last) begin
        nbins = jobs[job_index].data.size();
        if (last_sample_cycle.exists(
                job_index
            ) && cycle - last_sample_cycle[job_index] > record_latency_max) begin
          record_latency_max = cycle - last_sample_cycle[job_index];
        end
        if (!last_sample_cycle.exists(job_index)) fail("last record before the last sample");
        if (cycle - last_sample_cycle[job_index] > nbins) begin
          fail($sformatf(
               "job %0d records took %0d cycles after the last sample",
               job_index,
               cycle - last_sample_cycle[job_index]
               ));
        end
        if (!frame_lasts.exists(jobs[job_index].frame_index))
          frame_lasts[jobs[job_index].frame_index] = 0;
        frame_lasts[jobs[job_index].frame_index]++;
        lasts_seen++;
      end
      got_count++;
    end
  end

  // Longest wait of a ratio for the shared divider
  longint ratio_wait = 0;
  longint ratio_wait_max = 0;

  always @(posedge clk) begin
    if (!rst_n || !u_dut.thr_div_req || u_dut.pk_thr_grant) begin
      ratio_wait = 0;
    end else begin
      ratio_wait++;
      if (ratio_wait > ratio_wait_max) ratio_wait_max = ratio_wait;
    end
  end

  // Threshold engine occupancy, from start to the last table write
  always @(posedge clk) begin
    if (rst_n && u_dut.u_thr.thr_start) thr_start_cycle = cycle;
    if (rst_n && u_dut.u_thr.thr_done && cycle - thr_start_cycle > thr_busy_max) begin
      thr_busy_max = cycle - thr_start_cycle;
    end
  end

  function automatic void print_fields(string label, bit [127:0] rec);
    $display(
        "  %s type %0d chan %0d index %0d flags %02h frame %0d snr %0d range %0d (%0.3f) amp %0d",
        label, rec[3:0], rec[7:4], rec[9:8], rec[19:12], rec[47:32], rec[63:48], rec[82:64],
        rec[82:64] / 256.0, $signed(rec[113:96]));
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  task automatic build_expected();
    expected.delete();
    expected_job.delete();
    foreach (jobs[j]) begin
      pk_rec_t recs[$];
      m_channel(frames[jobs[j].frame_index], jobs[j], recs);
      foreach (recs[i]) begin
        expected.push_back(recs[i]);
        expected_job.push_back(j);
      end
    end
  endtask

  task automatic run_and_check();
    build_expected();
    foreach (frames[f]) frame_lasts[f] = 0;
    drive_all();
    fork
      begin
        while (got_count < expected.size()) @(posedge clk);
        repeat (200) @(posedge clk);
      end
      begin
        repeat (20000) @(posedge clk);
        fail($sformatf("%0d of %0d records after the stream", got_count, expected.size()));
      end
    join_any
    disable fork;
    if (got_count != expected.size()) fail("record count");
    if (lasts_seen != jobs.size())
      fail($sformatf("%0d last flags for %0d jobs", lasts_seen, jobs.size()));
    $display(
        "  %0d jobs, %0d records, %0d echoes (%0d interpolated, snr %0d saturated, %0d in range)",
        jobs.size(), got_count, echo_count, echo_interp, snr_sat, snr_mid);
    $display("  last record at most %0d cycles after the last sample, threshold engine %0d cycles",
             record_latency_max, thr_busy_max);
    $display("  summary at least %0d cycles ahead of its channel", lead_min);
    $display("  a ratio waited at most %0d cycles for the divider", ratio_wait_max);
    if (record_latency_max > RECORD_LATENCY_MAX)
      fail($sformatf(
           "last record %0d cycles after the last sample, limit %0d",
           record_latency_max,
           RECORD_LATENCY_MAX
           ));
  endtask

  function automatic void clear_run();
    frames.delete();
    jobs.delete();
    frame_first_job.delete();
    info_cycle.delete();
    last_sample_cycle.delete();
    gain_sent = 0;
    frame_lasts.delete();
    expected.delete();
    expected_job.delete();
    got_count  = 0;
    lasts_seen = 0;
  endfunction

  // Finds the echo lags the model gives for one job, for directed checks
  function automatic void model_lags(int index, ref int lags[$], ref int flags[$]);
    pk_rec_t recs[$];
    m_channel(frames[jobs[index].frame_index], jobs[index], recs);
    lags.delete();
    flags.delete();
    foreach (recs[i]) begin
      if (recs[i].data[3:0] == 4'h1) lags.push_back(int'(recs[i].data[82:64] + 128) >> 8);
      flags.push_back(int'(recs[i].data[19:12]));
    end
  endfunction

  function automatic void expect_lags(int index, int want[$]);
    int lags[$];
    int flags[$];
    string text = "";
    model_lags(index, lags, flags);
    foreach (lags[i]) text = {text, $sformatf(" %0d", lags[i])};
    if (lags.size() != want.size()) fail($sformatf("job %0d: model lags%s", index, text));
    foreach (want[i]) if (lags[i] != want[i]) fail($sformatf("job %0d: model lags%s", index, text));
  endfunction

  function automatic void expect_flags(int index, int want);
    int lags [$];
    int flags[$];
    model_lags(index, lags, flags);
    foreach (flags[i]) begin
      if ((flags[i] & ~1) != want) fail($sformatf("job %0d: model flags %02h", index, flags[i]));
    end
  endfunction

  `include "tb_pk_cases.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "single";
    $display("tb_pk: test %s", test_name);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    run_case(test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
