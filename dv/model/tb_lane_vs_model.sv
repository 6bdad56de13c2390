// ============================================================================
// tb_lane_vs_model.sv : mdt_lane records against the lane model
// ============================================================================

`timescale 1ns / 1ps

module tb_lane_vs_model;

  import mdt_lane_model_pkg::*;

  localparam int WATCHDOG = 3_000_000;
  localparam int MAX_FRAMES = 16;

  // ==========================================================================
  // Clock, reset, lane
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  always #6.25 clk = ~clk;

  logic                    lane_valid = 1'b0;
  logic [   MDT_PIL_W-1:0] lane_data = '0;
  logic [    MDT_SB_W-1:0] lane_sb = '0;
  logic [   MDT_CNT_W-1:0] lane_early = '0;
  logic [ MDT_JINFO_W-1:0] lane_info = '0;
  logic [2*MDT_SNAP_W-1:0] sch_snap = '0;
  wire                     pk_rec_valid;
  wire  [   MDT_REC_W-1:0] pk_rec_data;
  wire                     pk_rec_last;

  mdt_lane u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_valid  (lane_valid),
      .lane_data   (lane_data),
      .lane_sb     (lane_sb),
      .lane_early  (lane_early),
      .lane_info   (lane_info),
      .sch_snap    (sch_snap),
      .pk_rec_valid(pk_rec_valid),
      .pk_rec_data (pk_rec_data),
      .pk_rec_last (pk_rec_last)
  );

  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog at %0d cycles", cycles);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Random numbers and stimulus knobs
  // ==========================================================================
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;
  int gap_percent = 0;

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic longint rnd_range(longint lo, longint hi);
    longint unsigned span;
    span = hi - lo + 1;
    return lo + longint'(rnd64() % span);
  endfunction

  function automatic real rnd_unit();
    return (real'(rnd64() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // ==========================================================================
  // Expected records and comparison
  // ==========================================================================
  typedef struct {
    bit [MDT_REC_W-1:0] rec;
    bit                 last;
    int                 frame;
  } expect_t;

  expect_t expected            [         $];
  int      frame_pending       [MAX_FRAMES];
  int      records_seen = 0;
  int      mismatches = 0;
  int      mismatch_limit = 20;
  int      notpl_saturated = 0;

  function automatic string rec_text(bit [MDT_REC_W-1:0] rec);
    return $sformatf(
        "type %0d ch %0d idx %0d flags %02h gain %0d frame %0d snr %0d range %0d amp %0d",
        rec[3:0],
        rec[7:4],
        rec[9:8],
        rec[19:12],
        int'(rec[27:20]) - (rec[27] ? 256 : 0),
        rec[47:32],
        rec[63:48],
        rec[82:64],
        $signed(
            rec[113:96]
        )
    );
  endfunction

  bit trace_jobs = 0;
  always @(posedge clk)
    if (trace_jobs && lane_valid && (lane_sb[MDT_SB_FIRST] || lane_sb[MDT_SB_LAST]))
      $display(
          "%0d lane sample first %0d last %0d job %0d",
          cycles,
          lane_sb[MDT_SB_FIRST],
          lane_sb[MDT_SB_LAST],
          lane_sb[MDT_SB_JOB_LSB+:2]
      );

  always @(posedge clk) begin
    if (rst_n && pk_rec_valid) begin
      expect_t e;
      records_seen++;
      if (expected.size() == 0) begin
        $display("MISMATCH unexpected record: %s", rec_text(pk_rec_data));
        mismatches++;
      end else begin
        e = expected.pop_front();
        if (pk_rec_data != e.rec || pk_rec_last != e.last) begin
          mismatches++;
          if (mismatches <= mismatch_limit) begin
            $display("MISMATCH frame %0d", e.frame);
            $display("  expected %s last %0d", rec_text(e.rec), e.last);
            $display("  seen     %s last %0d", rec_text(pk_rec_data), pk_rec_last);
          end
        end
        frame_pending[e.frame]--;
      end
    end
  end

  // ==========================================================================
  // Stream driving
  // ==========================================================================
  // One sample a cycle from a queue, so the stream never depends on the
  // scheduling of the feeding task.
  typedef struct {
    longint                 data;
    logic [MDT_SB_W-1:0]    sb;
    int                     early;
    logic [MDT_JINFO_W-1:0] info;
  } sample_t;

  sample_t feed_queue[$];

  always @(posedge clk) begin
    sample_t smp;
    if (feed_queue.size() > 0 && !(gap_percent > 0 && rnd_range(0, 99) < gap_percent)) begin
      smp = feed_queue.pop_front();
      lane_valid <= 1'b1;
      lane_data  <= MDT_PIL_W'(smp.data);
      lane_sb    <= smp.sb;
      lane_early <= smp.sb[MDT_SB_FIRST] ? MDT_CNT_W'(smp.early) : MDT_CNT_W'(rnd64());
      lane_info  <= smp.sb[MDT_SB_FIRST] ? smp.info : MDT_JINFO_W'(rnd64());
    end else begin
      lane_valid <= 1'b0;
      lane_data  <= MDT_PIL_W'(rnd64());
      lane_sb    <= MDT_SB_W'(rnd64());
      lane_info  <= MDT_JINFO_W'(rnd64());
    end
  end

  task automatic send_job(input longint samples[], input int chan, input int job, input bit slot,
                          input int early, input logic [MDT_JINFO_W-1:0] info = '0);
    sample_t smp;
    int count;
    count = samples.size();
    for (int i = 0; i < count; i++) begin
      smp.data = samples[i];
      smp.sb = '0;
      smp.sb[MDT_SB_FIRST] = (i == 0);
      smp.sb[MDT_SB_LAST] = (i == count - 1);
      smp.sb[MDT_SB_CHAN_LSB+:MDT_CHAN_W] = MDT_CHAN_W'(chan);
      smp.sb[MDT_SB_JOB_LSB+:2] = 2'(job);
      smp.sb[MDT_SB_SNAP] = slot;
      smp.early = early;
      smp.info = info;
      feed_queue.push_back(smp);
    end
  endtask

  task automatic wait_fed();
    while (feed_queue.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // ==========================================================================
  // Frame plan
  // ==========================================================================
  lm_template lane_tpl = null;
  longint     template_samples[256];

  // Prepared histograms, taken by run_frame ahead of drawn ones. A channel
  // with hand-derived echo lags is checked against them as well.
  typedef struct {
    longint h[];
    int     lags[$];
    bit     check_lags;
  } preset_t;

  preset_t presets[$];

  function automatic void add_spikes(int n, int at[$], int heights[$], int lags[$],
                                     bit check_lags = 1);
    preset_t p;
    p.h = new[n];
    foreach (p.h[k]) p.h[k] = 0;
    foreach (at[i]) p.h[at[i]] = heights[i];
    p.lags = lags;
    p.check_lags = check_lags;
    presets.push_back(p);
  endfunction

  task automatic set_slot(input bit slot, input lm_cfg cfg);
    sch_snap[slot*MDT_SNAP_W+:MDT_SNAP_W] <= cfg.to_snap();
    @(posedge clk);
  endtask

  task automatic wait_frame(input int frame);
    int limit;
    limit = 0;
    while (frame_pending[frame] > 0) begin
      @(posedge clk);
      limit++;
      if (limit > 200000) begin
        $display("TEST FAILED: frame %0d still owes %0d records", frame, frame_pending[frame]);
        $fatal(1);
      end
    end
  endtask

  // Histogram of one channel: ambient plus echoes, first-photon or counted
  function automatic void make_hist(lm_cfg cfg, int style, ref longint h[], output int early);
    int  n;
    real rate[];
    real cum;
    n = cfg.num_bins();
    rate = new[n];
    h = new[n];
    foreach (rate[k]) rate[k] = cfg.first_photon ? 0.0004 : 0.04;
    for (int echo = 0; echo < 1 + style % 4; echo++) begin
      int  at;
      real amp;
      at  = int'(rnd_range(8, n - 40));
      amp = (cfg.first_photon ? 0.01 : 0.2) * (0.2 + 3.0 * rnd_unit());
      for (int k = at - 5; k <= at + 5; k++)
      if (k >= 0 && k < n) rate[k] += amp * $exp(-real'((k - at) * (k - at)) / 3.0);
    end
    early = 0;
    foreach (h[k]) h[k] = 0;
    if (!cfg.first_photon) begin
      foreach (h[k]) begin
        real mean;
        mean = rate[k] * real'(cfg.shots);
        h[k] = longint'($floor(mean + $sqrt(mean) * 2.0 * (rnd_unit() - 0.5) * 1.7 + 0.5));
        if (h[k] < 0) h[k] = 0;
        if (h[k] > 4095) h[k] = 4095;
      end
      if (style == 7) h[n/3] = 4095;
      return;
    end
    for (int s = 0; s < cfg.shots; s++) begin
      real target;
      if (style == 5 && rnd_unit() < 0.1) begin
        early++;
        continue;
      end
      target = -$ln(rnd_unit());
      cum = 0.0;
      for (int k = 0; k < n; k++) begin
        cum += rate[k];
        if (cum > target) begin
          h[k]++;
          break;
        end
      end
    end
    // clamp: more counts than armed shots left in one bin
    if (style == 6) begin
      int at, left;
      at   = n / 2 + int'(rnd_range(0, n / 4));
      left = cfg.shots - early;
      for (int k = 0; k < at; k++) left -= int'(h[k]);
      if (left > 0) h[at] = left + 3;
      if (h[at] > 4095) h[at] = 4095;
    end
  endfunction

  task automatic run_frame(input int frame, input lm_cfg cfg, input int channels[$],
                           input bit new_template);
    bit slot;
    int n;
    longint zeros[];
    slot = frame % 2;
    n = cfg.num_bins();
    cfg.frame = frame;
    if (frame >= 2) wait_frame(frame - 2);
    set_slot(slot, cfg);

    if (cfg.coded && new_template && !cfg.notpl) begin
      longint tpl_job[];
      logic [MDT_JINFO_W-1:0] info;
      tpl_job = new[n];
      foreach (tpl_job[i]) tpl_job[i] = (i < 256) ? template_samples[i] : 0;
      lane_tpl = lm_template_job(cfg, template_samples);
      info = '0;
      info[MDT_JINFO_TMAX_LSB+:MDT_TMAX_W] = MDT_TMAX_W'(lane_tpl.tmax);
      info[MDT_JINFO_TSUM_LSB+:MDT_TSUM_W] = MDT_TSUM_W'(lane_tpl.tsum);
      send_job(tpl_job, 0, MDT_JOB_TPL, slot, 0, info);
      $display("frame %0d template job: TMAX %0d TSUM %0d shift %0d fwd %03h", frame,
               lane_tpl.tmax, lane_tpl.tsum, lane_tpl.tshift, lane_tpl.plan.fwd);
    end

    foreach (channels[c]) begin
      longint h[];
      longint accepted;
      int early, style;
      lm_peak_result res;
      logic [MDT_JINFO_W-1:0] info;
      preset_t preset;
      bit use_preset;
      style = int'(rnd_range(0, 7));
      if (presets.size() > 0) begin
        preset = presets.pop_front();
        h = preset.h;
        early = 0;
        use_preset = 1;
      end else begin
        make_hist(cfg, style, h, early);
        use_preset = 0;
      end
      // A counts accepted events, so a bin held at 4,095 may hide more
      accepted = 0;
      foreach (h[k]) accepted += h[k];
      if (style == 7 && !cfg.first_photon && !use_preset) accepted += rnd_range(0, 3000);
      res = lm_channel(cfg, h, early, channels[c], cfg.notpl ? null : lane_tpl, accepted);
      // prepared channels give four echoes
      if (use_preset && (res.lags.size() != 4 || (preset.check_lags && res.lags != preset.lags)))
      begin
        $display("MODEL frame %0d ch %0d: echoes at %p, expected four%s", frame, channels[c],
                 res.lags, preset.check_lags ? $sformatf(" at %p", preset.lags) : "");
        mismatches++;
      end
      foreach (res.records[i]) begin
        expect_t e;
        e.rec = res.records[i];
        e.last = (i == res.records.size() - 1);
        e.frame = frame;
        expected.push_back(e);
        frame_pending[frame]++;
      end
      if (res.plan != null)
        $display(
            "frame %0d %s %s N=%0d ch %0d early %0d A %0d: %0d records, S %0d fwd %03h inv %03h shift %0d gain %0d",
            frame,
            cfg.coded ? "CODED" : "PULSE",
            cfg.first_photon ? "FIRST" : "MULTI",
            n,
            channels[c],
            early,
            accepted,
            res.records.size(),
            res.plan.sum_bound,
            res.plan.fwd,
            res.plan.inv,
            res.plan.shift,
            res.plan.gain
        );
      else
        $display(
            "frame %0d %s %s N=%0d ch %0d early %0d A %0d: %0d records",
            frame,
            cfg.coded ? "CODED" : "PULSE",
            cfg.first_photon ? "FIRST" : "MULTI",
            n,
            channels[c],
            early,
            accepted,
            res.records.size()
        );
      // NOTPL channel whose data alone saturate the forward transform
      if (cfg.notpl) begin
        lm_pil_result pinfo;
        lm_plan fplan;
        lm_vec fwd;
        int fwd_mask;
        pinfo = lm_pil(cfg, h, early, channels[c], 0);
        fplan = lm_forward_plan(cfg.log2n(), lm_data_bound(cfg, accepted, early), MDT_DATA_FULL);
        fwd_mask = cfg.auto_scale ? fplan.fwd : cfg.sfwd;
        fwd = lm_ffw(cfg, pinfo.c, pinfo.asat, 0, fwd_mask);
        if (fwd.any_asat()) notpl_saturated++;
        $display("frame %0d NOTPL ch %0d: forward transform saturates %0d", frame, channels[c],
                 fwd.any_asat());
      end
      info = '0;
      info[MDT_JINFO_ACC_LSB+:MDT_ACC_W] = MDT_ACC_W'(accepted);
      send_job(h, channels[c], MDT_JOB_DATA, slot, early, info);
    end

    zeros = new[2 * (n - 1) + 16];
    foreach (zeros[i]) zeros[i] = 0;
    send_job(zeros, 0, MDT_JOB_FLUSH, slot, 0);
  endtask

  // New template samples, as firmware loads them: Gaussian pulses, a
  // binary code of either sign, or a short 0/1 code
  function automatic void new_template(int kind);
    foreach (template_samples[i]) template_samples[i] = 0;
    for (int i = 0; i < 256; i++) begin
      case (kind % 3)
        0: if (i < 200 && rnd_range(0, 9) == 0) template_samples[i] = rnd_range(4000, 32767);
        1: template_samples[i] = (rnd64() & 1) ? 32767 : -32768;
        default: template_samples[i] = (i < 31 && (rnd64() & 1)) ? 1 : 0;
      endcase
    end
  endfunction

  function automatic lm_cfg frame_cfg(int size_code, bit coded, bit first_photon);
    lm_cfg cfg;
    cfg = new();
    cfg.size_code = size_code;
    cfg.coded = coded;
    cfg.first_photon = first_photon;
    cfg.shots = first_photon ? 1500 : 400;
    cfg.pk_k = 8'h50;
    cfg.pk_sep = 5;
    cfg.fshift = 10;
    foreach (cfg.coef[j])
    cfg.coef[j] = int'($floor(1500.0 * $exp(-real'((2 * j - 15) * (2 * j - 15)) / 20.0) + 0.5));
    if (coded) begin
      cfg.sfwd   = 11'h0FF;
      cfg.sinv   = 11'h180;
      cfg.xshift = 4;
    end
    return cfg;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================
  initial begin
    string test;
    int channels[$];
    lm_cfg cfg;

    if (!$value$plusargs("test=%s", test)) test = "pulse";
    trace_jobs = $test$plusargs("trace");
    foreach (frame_pending[f]) frame_pending[f] = 0;
    foreach (template_samples[i]) template_samples[i] = 0;
    for (int p = 0; p < 6; p++) begin
      int at;
      at = (p == 0) ? 3 : int'(rnd_range(3, 200));
      for (int i = at - 3; i <= at + 3; i++)
      template_samples[i] = lm_sat(
          template_samples[i] + longint'(12000.0 * $exp(-real'((i - at) * (i - at)) / 2.0)), 16);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test)
      "pulse": begin
        channels = '{0, 2, 4};
        for (int f = 0; f < 8; f++) run_frame(f, frame_cfg(f % 4, 0, f / 4), channels, 0);
      end
      "coded": begin
        channels = '{1, 3};
        for (int f = 0; f < 8; f++) run_frame(f, frame_cfg(f % 4, 1, f / 4), channels, 1);
      end
      "auto": begin
        // AUTO toggled and the masks changed at one N, with a template job
        // wherever the stored spectrum is stale by the preparation rule
        gap_percent = 10;
        channels = '{7, 9};
        cfg = frame_cfg(2, 1, 0);
        run_frame(0, cfg, channels, 1);
        cfg = frame_cfg(2, 1, 0);
        cfg.sfwd = 11'h3F0;
        run_frame(1, cfg, channels, 0);
        cfg.auto_scale = 0;
        run_frame(2, cfg, channels, 1);
        cfg = frame_cfg(2, 1, 1);
        cfg.auto_scale = 0;
        cfg.sfwd = 11'h3F0;
        cfg.pk_min = 0;
        run_frame(3, cfg, channels, 0);
        cfg.sfwd = 11'h1F8;
        run_frame(4, cfg, channels, 1);
        cfg = frame_cfg(2, 1, 1);
        cfg.pk_min = 40;
        cfg.pk_sep = 63;
        run_frame(5, cfg, channels, 1);
        cfg = frame_cfg(2, 1, 0);
        cfg.pk_sep = 1;
        run_frame(6, cfg, channels, 0);
      end
      "random": begin
        // random settings; a template job whenever the stored spectrum is
        // stale by the preparation rule (N, AUTO and, with AUTO clear, the
        // forward mask) or new samples were loaded
        int stored_size, stored_fwd;
        bit stored_auto, stale;
        gap_percent = 15;
        stale = 1;
        stored_size = -1;
        stored_fwd = -1;
        stored_auto = 0;
        for (int f = 0; f < 16; f++) begin
          bit job;
          channels = '{int'(rnd_range(0, 15)), int'(rnd_range(0, 15)), int'(rnd_range(0, 15))};
          cfg = frame_cfg(int'(rnd_range(0, 3)), rnd_range(0, 3) != 0, rnd_range(0, 1) == 1);
          cfg.auto_scale = rnd_range(0, 4) != 0;
          cfg.pk_min = int'(rnd_range(0, 3) == 0 ? 0 : rnd_range(1, 12));
          cfg.pk_sep = int'(rnd_range(1, 63));
          cfg.pk_k = int'(rnd_range(0, 120));
          cfg.sfwd = (rnd_range(0, 1) == 1) ? 11'h0FF : 11'h5FF;
          cfg.xshift = (cfg.sfwd == 11'h0FF) ? 4 : 11;
          if (f % 5 == 0) begin
            new_template(f / 5);
            stale = 1;
          end
          job = cfg.coded && (stale || stored_size != cfg.size_code ||
                              stored_auto != cfg.auto_scale ||
                              (!cfg.auto_scale && stored_fwd != cfg.sfwd));
          if (job) begin
            stale = 0;
            stored_size = cfg.size_code;
            stored_auto = cfg.auto_scale;
            stored_fwd = cfg.sfwd;
          end
          $display(
              "frame %0d settings: N=%0d %s %s auto %0d sfwd %03h xshift %0d pk_min %0d sep %0d k %0d, template job %0d",
              f, cfg.num_bins(), cfg.coded ? "CODED" : "PULSE",
              cfg.first_photon ? "FIRST" : "MULTI", cfg.auto_scale, cfg.sfwd, cfg.xshift,
              cfg.pk_min, cfg.pk_sep, cfg.pk_k, job);
          run_frame(f, cfg, channels, job);
        end
      end
      "select": begin
        // More than four survivors: spikes on a dark background, so a PULSE
        // spike at bin b is a maximum at lag b - 7 of the FIR
        channels = '{0, 1, 2, 3};
        add_spikes(256, '{27, 67, 107, 147, 187, 227}, '{90, 30, 80, 40, 70, 200},
                   '{20, 100, 180, 220});
        add_spikes(256, '{27, 67, 107, 147, 187, 227}, '{100, 50, 50, 90, 50, 120},
                   '{20, 60, 140, 220});
        add_spikes(256, '{27, 67, 107, 147, 187, 255}, '{70, 70, 70, 70, 70, 300},
                   '{20, 60, 100, 248});
        add_spikes(256, '{27, 67, 107, 147, 187, 227}, '{50, 80, 50, 80, 50, 80},
                   '{20, 60, 140, 220});
        run_frame(0, frame_cfg(0, 0, 0), channels, 0);
        channels = '{4, 5};
        add_spikes(1024, '{107, 207, 307, 407, 507, 607, 707, 807},
                   '{20, 30, 40, 50, 60, 70, 80, 90}, '{500, 600, 700, 800});
        add_spikes(1024, '{107, 147, 307, 407, 507, 607}, '{150, 200, 30, 40, 50, 60},
                   '{140, 400, 500, 600});
        cfg = frame_cfg(2, 0, 0);
        cfg.pk_sep = 63;
        run_frame(1, cfg, channels, 0);
        // FIRST_PHOTON: equal counts correct to larger values further out
        channels = '{8, 9};
        add_spikes(256, '{27, 67, 107, 147, 187, 227}, '{70, 70, 70, 70, 70, 70},
                   '{100, 140, 180, 220});
        add_spikes(256, '{27, 67, 107, 147, 187, 227}, '{90, 30, 80, 40, 70, 200},
                   '{20, 100, 180, 220});
        run_frame(2, frame_cfg(0, 0, 1), channels, 0);
        // CODED: every spike gives one maximum per template pulse
        channels = '{6, 7};
        add_spikes(512, '{60, 150, 250}, '{40, 80, 160}, '{}, 0);
        add_spikes(512, '{30, 200, 280}, '{200, 60, 120}, '{}, 0);
        run_frame(3, frame_cfg(1, 1, 0), channels, 1);
      end
      "mixed": begin
        gap_percent = 20;
        channels = '{5, 6};
        run_frame(0, frame_cfg(1, 0, 1), channels, 0);
        cfg = frame_cfg(1, 1, 0);
        cfg.notpl = 1;
        run_frame(1, cfg, channels, 0);
        run_frame(2, frame_cfg(0, 1, 1), channels, 1);
        run_frame(3, frame_cfg(0, 1, 0), channels, 0);
        run_frame(4, frame_cfg(3, 0, 0), channels, 0);
        run_frame(5, frame_cfg(2, 1, 1), channels, 1);
        run_frame(6, frame_cfg(2, 0, 1), channels, 0);
        // NOTPL with no forward halving and full histograms, so that the
        // samples reach the peak unit with asat set
        cfg = frame_cfg(0, 1, 0);
        cfg.notpl = 1;
        cfg.auto_scale = 0;
        cfg.sfwd = 0;
        cfg.shots = 2000;
        run_frame(7, cfg, channels, 0);
        if (notpl_saturated == 0) begin
          $display("TEST FAILED: no NOTPL channel saturates the forward transform");
          $fatal(1);
        end
      end
      default: begin
        $display("TEST FAILED: unknown case %s", test);
        $fatal(1);
      end
    endcase

    wait_fed();
    for (int f = 0; f < MAX_FRAMES; f++) wait_frame(f);
    repeat (100) @(posedge clk);
    $display("records seen %0d, expected left %0d, mismatches %0d", records_seen, expected.size(),
             mismatches);
    if (mismatches != 0 || expected.size() != 0) begin
      $display("TEST FAILED: %0d record mismatches", mismatches);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
