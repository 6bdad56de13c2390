// ============================================================================
// tb_mdt_top.sv : top-level testbench with firmware-style cases
// ============================================================================

`timescale 1ns / 1ps

module tb_mdt_top;

  import mdt_dv_pkg::*;

  // repository root, set by the build
  localparam string DV_ROOT = `MDT_DV_ROOT;
  import mdt_ref_pkg::*;

  localparam NC = 16;
  localparam RING_BASE = 32'h8000_0000;
  localparam TDC_LAT_MAX = 184;
  localparam BURST_EVENTS = 48;
  localparam logic [11:0] SFWD_RESET = {MDT_RST_AUTO, MDT_RST_SFWD};

  // ==========================================================================
  // Clock, reset, DUT ports
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #6.25 clk = ~clk;

  wire  [   NC-1:0] bfm_valid;
  wire  [NC*16-1:0] bfm_time;
  wire  [   NC-1:0] bfm_last;
  logic [   NC-1:0] force_valid = '0;
  logic [NC*16-1:0] force_time = '0;
  wire  [   NC-1:0] tdc_valid = bfm_valid | force_valid;
  wire  [NC*16-1:0] tdc_time = force_valid != '0 ? force_time : bfm_time;
  wire  [   NC-1:0] tdc_last = bfm_last;

  wire              laser_fire;
  wire  [      7:0] laser_dither;
  wire  [     15:0] laser_shot_id;
  wire              shot_go;
  wire  [     31:0] shot_cycle;
  wire  [      7:0] shot_dither;
  wire  [     15:0] shot_id;

  wire  [     11:0] paddr;
  wire psel, penable, pwrite;
  wire [31:0] pwdata;
  wire [ 3:0] pstrb;
  wire [ 2:0] pprot;
  wire [31:0] prdata;
  wire pready, pslverr;

  wire awvalid, awready, awlock;
  wire [3:0] awid, awcache, awqos, awregion;
  wire [31:0] awaddr;
  wire [ 7:0] awlen;
  wire [2:0] awsize, awprot;
  wire [1:0] awburst;
  wire wvalid, wready, wlast;
  wire [63:0] wdata;
  wire [ 7:0] wstrb;
  wire bvalid, bready;
  wire [3:0] bid;
  wire [1:0] bresp;
  wire       irq;

  // Reset as the block sees it: rst_n, the two synchronizer edges and the
  // unit reset stage
  int        release_edges = 0;
  wire       block_in_reset = !rst_n || release_edges < 3;

  mdt_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tdc_valid     (tdc_valid),
      .tdc_time      (tdc_time),
      .tdc_last      (tdc_last),
      .laser_fire    (laser_fire),
      .laser_dither  (laser_dither),
      .laser_shot_id (laser_shot_id),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awlock  (awlock),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_awqos   (awqos),
      .m_axi_awregion(awregion),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .m_axi_bid     (bid),
      .m_axi_bresp   (bresp),
      .irq           (irq)
  );

  // ==========================================================================
  // Bus-functional models, monitors
  // ==========================================================================
  mdt_laser_bfm #(
      .NC(NC)
  ) u_laser (
      .clk          (clk),
      .rst_n        (rst_n),
      .laser_fire   (laser_fire),
      .laser_dither (laser_dither),
      .laser_shot_id(laser_shot_id),
      .tdc_last     (tdc_last),
      .shot_go      (shot_go),
      .shot_cycle   (shot_cycle),
      .shot_dither  (shot_dither),
      .shot_id      (shot_id)
  );

  mdt_tdc_bfm #(
      .NC(NC)
  ) u_tdc (
      .clk        (clk),
      .shot_go    (shot_go),
      .shot_cycle (shot_cycle),
      .shot_dither(shot_dither),
      .shot_id    (shot_id),
      .tdc_valid  (bfm_valid),
      .tdc_time   (bfm_time),
      .tdc_last   (bfm_last)
  );

  mdt_tdc_contract_chk #(
      .NC(NC)
  ) u_contract (
      .clk         (clk),
      .laser_fire  (laser_fire && !block_in_reset),
      .laser_dither(laser_dither),
      .tdc_valid   (bfm_valid),
      .tdc_time    (bfm_time),
      .tdc_last    (bfm_last)
  );

  mdt_apb_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  mdt_axi_mem u_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .awvalid (awvalid),
      .awready (awready),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awlock  (awlock),
      .awcache (awcache),
      .awprot  (awprot),
      .awqos   (awqos),
      .awregion(awregion),
      .wvalid  (wvalid),
      .wready  (wready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .bvalid  (bvalid),
      .bready  (bready),
      .bid     (bid),
      .bresp   (bresp)
  );

  mdt_watchdog u_wd (.clk(clk));
  mdt_latency_mon u_lat ();

  mdt_ref_model model = new();

  `include "mdt_ring_reader.svh"

  // Reset: laser and AXI write outputs quiet, bready low. Checked from the
  // second edge in reset, because flops start from random values and the
  // first rising edge is what clears them if rst_n never fell.
  int reset_edges = 0;

  always @(posedge clk) begin
    if (rst_n) reset_edges <= 0;
    else reset_edges <= reset_edges + 1;
    if (!rst_n && reset_edges > 0 && (laser_fire !== 1'b0 || bready !== 1'b0 || pready !== 1'b0))
      dv_fail($sformatf(
              "in reset: laser_fire %b, m_axi_bready %b, pready %b", laser_fire, bready, pready));
    if (!rst_n && reset_edges == 0 && laser_fire !== 1'b0)
      $display("RESET-FIRE laser_fire %b on the first edge in reset, ignored", laser_fire);
  end

  // No fire from the release of rst_n until a RUN write has completed and
  // the sweep after reset is over. Edges in reset belong to the check above.
  localparam SWEEP_END = MDT_SWEEP_WORDS + 3;
  bit run_written = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_edges <= 0;
      run_written   <= 0;
    end else begin
      if (release_edges < SWEEP_END) release_edges <= release_edges + 1;
      if (psel && penable && pready === 1'b1 && pslverr !== 1'b1 && pwrite &&
          paddr == MDT_ADDR_CMD && pstrb != 4'h0 && pwdata[MDT_CMD_RUN])
        run_written <= 1;
      if (laser_fire !== 1'b0 && !run_written)
        dv_fail($sformatf(
                "laser_fire %b on edge %0d after rst_n rose, before any RUN",
                laser_fire,
                release_edges + 1
                ));
      else if (laser_fire !== 1'b0 && release_edges < SWEEP_END)
        dv_fail($sformatf(
                "laser_fire %b on edge %0d after rst_n rose, inside the sweep",
                laser_fire,
                release_edges + 1
                ));
    end
  end

  // AXI constant outputs
  always @(posedge clk) begin
    if (rst_n && awvalid === 1'b1 &&
        (awlock !== 1'b0 || awcache !== 4'b0011 || awprot !== 3'b000 || awqos !== 4'h0 ||
         awregion !== 4'h0))
      dv_fail("AXI constant address outputs differ from the specification");
    if (rst_n && wvalid === 1'b1 && wstrb !== 8'hFF) dv_fail("WSTRB not all ones");
  end

  // ==========================================================================
  // Test state
  // ==========================================================================
  string             test_name;
  mdt_cfg_t          cfg_now;
  mdt_cfg_t          cfg_old;
  bit                cfg_changing = 0;
  bit                cfg_new_seen = 0;
  int                frames_checked = 0;
  int                frames_dropped = 0;
  int                next_frame = 0;
  int                sat_total = 0;
  int                stall_frames = 0;
  int                rec_dropped = 0;
  int                rec_offered = 0;
  bit                expect_tmo = 0;
  bit                drops_free = 1;
  bit                allow_rec_drop = 0;
  int                poll_cycles = 400;
  int                float_fd = 0;
  string             float_path;
  string             stim_path;
  logic      [127:0] pending_recs              [ $];
  mdt_evt_t          ev_store                  [ $];
  mdt_shot_t         shot_by_id                [int];
  int                fire_cycle_of             [int];
  int                last_oog                  [NC];
  int                last_accepted             [NC];
  int                history_start = 0;
  int                clamp_records = 0;
  int                nobg_records = 0;
  int                asat_records = 0;
  int                hsat_records = 0;
  logic      [ 11:0] reg_sfwd = SFWD_RESET;
  logic      [  7:0] reg_pkmin = MDT_RST_PKMIN;
  int                tpl_from_q                [ $];
  int                tpl_data_q                [ $];
  int                tpl_loads = 0;
  int                frame_first               [int];
  bit                shots_vary = 0;
  bit                period_exact = 0;
  int                drop_chan = -1;
  int                drop_ts = 0;
  int                drops_total = 0;
  int                drops_last = 0;
  bit                unsure_on = 0;
  int                unsure_from               [NC];
  int                unsure_last               [NC];
  int                drops_min = 0;
  int                clr_moved                 [7] = '{default: 0};
  int                frame_stall_of            [int];

  // Signed edge offset, "-1", "+0", "+1"
  function automatic string edge_image(input int at);
    return (at < 0) ? $sformatf("%0d", at) : $sformatf("+%0d", at);
  endfunction

  // ==========================================================================
  // Register access helpers
  // ==========================================================================
  task automatic configure_now(input mdt_cfg_t cfg);
    u_apb.wr(MDT_ADDR_CFG_MODE, cfg.mode);
    u_apb.wr(MDT_ADDR_CFG_BINS, cfg_bins(cfg));
    u_apb.wr(MDT_ADDR_CFG_BINW, cfg_binw_lsb(cfg));
    u_apb.wr(MDT_ADDR_CFG_GATE, cfg.gate);
    u_apb.wr(MDT_ADDR_CFG_SHOTS, cfg.shots);
    u_apb.wr(MDT_ADDR_CFG_PERIOD, cfg.period);
    u_apb.wr(MDT_ADDR_CFG_TDC_LAT, cfg.lat);
    u_apb.wr(MDT_ADDR_CFG_CH_EN, cfg.chen);
    u_apb.wr(MDT_ADDR_CFG_SEED, cfg.seed);
    if ({cfg.scale_auto, cfg.sfwd} != reg_sfwd)
      u_apb.wr(MDT_ADDR_CFG_SFWD, {cfg.scale_auto, cfg.sfwd});
    reg_sfwd = {cfg.scale_auto, cfg.sfwd};
    u_apb.wr(MDT_ADDR_CFG_SINV, cfg.sinv);
    u_apb.wr(MDT_ADDR_CFG_XSHIFT, cfg.xshift);
    u_apb.wr(MDT_ADDR_CFG_FSHIFT, cfg.fshift);
    u_apb.wr(MDT_ADDR_CFG_PK_K, cfg.pkk);
    u_apb.wr(MDT_ADDR_CFG_PK_SEP, cfg.pksep);
    if (cfg.pkmin != reg_pkmin) u_apb.wr(MDT_ADDR_CFG_PK_MIN, cfg.pkmin);
    reg_pkmin = cfg.pkmin;
    for (int j = 0; j < MDT_TAPS; j++) u_apb.wr(MDT_ADDR_FIR_COEF + 4 * j, cfg_coef(cfg, j));
    cfg_now = cfg;
    bfm_follow(cfg);
  endtask

  task automatic bfm_follow(input mdt_cfg_t cfg);
    u_laser.period       = cfg.period;
    u_laser.chen         = cfg.chen;
    u_laser.dither_check = cfg.mode[MDT_MODE_DITHER] ? 2 : 1;
    u_tdc.lat_max        = (cfg.lat == 0) ? 1 : cfg.lat;
    u_tdc.lat_min        = 1;
    u_contract.lat_max   = u_tdc.lat_max;
  endtask

  // Template staging, written from TPL_INDEX on
  task automatic tpl_stage(input int samples[MDT_TPL_LEN], input int from, input int upto);
    if (from == 0) u_apb.wr(MDT_ADDR_TPL_INDEX, 0);
    for (int i = from; i < upto; i++) u_apb.wr(MDT_ADDR_TPL_DATA, samples[i] & 32'hFFFF);
  endtask

  // An accepted LOAD_TPL. The model takes the new template when checking
  // reaches the first frame prepared after it, because frames are modelled
  // only when their frame record arrives.
  task automatic tpl_commit(input int samples[MDT_TPL_LEN], input int first_frame);
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    tpl_from_q.push_back(first_frame);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl_data_q.push_back(samples[i]);
  endtask

  task automatic load_template(input int samples[MDT_TPL_LEN]);
    tpl_stage(samples, 0, MDT_TPL_LEN);
    tpl_commit(samples, next_frame);
  endtask

  function automatic void tpl_apply(input int frame);
    while (tpl_from_q.size() > 0 && tpl_from_q[0] <= frame) begin
      string line;
      void'(tpl_from_q.pop_front());
      line = "TPL";
      for (int i = 0; i < MDT_TPL_LEN; i++) begin
        int sample;
        sample = tpl_data_q.pop_front();
        model.tpl_write(i, sample);
        line = {line, $sformatf(" %0d", sample)};
      end
      model.tpl_load();
      tpl_loads++;
      if (float_fd != 0) $fdisplay(float_fd, "%s", line);
    end
  endfunction

  function automatic void tpl_make(output int tpl[MDT_TPL_LEN], input int chips, input int high,
                                   input int low, input longint seed);
    mdt_rng gen;
    gen = new(seed);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = 0;
    for (int i = 0; i < chips; i++) tpl[i] = (gen.below(2) == 1) ? high : low;
    tpl[0] = high;
    tpl[chips-1] = high;
  endfunction

  // Chips of random height, so that no two lags of the float correlation tie
  function automatic void tpl_graded(output int tpl[MDT_TPL_LEN], input int chips,
                                     input longint seed);
    mdt_rng gen;
    gen = new(seed);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = 0;
    for (int i = 0; i < chips; i++) tpl[i] = (gen.below(2) == 1) ? 1000 + gen.below(31768) : 0;
    tpl[0] = 32767;
    tpl[chips-1] = 20000;
  endfunction

  // Balanced code of +amp and -amp chips in random order, so that the
  // template sums to exactly zero
  function automatic void tpl_balanced(output int tpl[MDT_TPL_LEN], input int chips, input int amp,
                                       input longint seed);
    mdt_rng gen;
    gen = new(seed);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = 0;
    for (int i = 0; i < chips; i++) tpl[i] = (i < chips / 2) ? amp : -amp;
    for (int i = chips - 1; i > 0; i--) begin
      int j, keep;
      j      = gen.below(i + 1);
      keep   = tpl[i];
      tpl[i] = tpl[j];
      tpl[j] = keep;
    end
  endfunction

  // Photons follow the chips of the template that are above zero
  task automatic code_follow(input int tpl[MDT_TPL_LEN], input int chips, input int chip_lsb);
    u_tdc.code_len      = chips;
    u_tdc.code_chip_lsb = chip_lsb;
    for (int i = 0; i < chips; i++) u_tdc.code_chip[i] = (tpl[i] > 0);
  endtask

  task automatic wait_sweep_done();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      u_apb.rd(MDT_ADDR_STATUS, status);
      polls++;
      if (polls > 200) dv_fail("STATUS.SWEEP stays high");
      repeat (16) @(negedge clk);
    end while (status[MDT_STATUS_SWEEP]);
  endtask

  task automatic start_run();
    u_laser.seed_lfsr(cfg_now.seed);
    u_laser.restart();
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    forget_history();
  endtask

  task automatic forget_history();
    history_start = u_wd.cycle;
    u_tdc.driven_q.delete();
    u_tdc.shots_q.delete();
    ev_store.delete();
    shot_by_id.delete();
    fire_cycle_of.delete();
    pending_recs.delete();
    model.reset();
    tpl_from_q.delete();
    tpl_data_q.delete();
    reg_sfwd   = SFWD_RESET;
    reg_pkmin  = MDT_RST_PKMIN;
    next_frame = 0;
    ring_tail  = 0;
    frame_first.delete();
    u_mem.slot_unread.delete();
  endtask

  // ==========================================================================
  // Frame checking
  // ==========================================================================
  // Shots fired before the last reset and their events belong to no frame
  task automatic collect_stimulus();
    while (u_tdc.shots_q.size() > 0) begin
      mdt_shot_t shot;
      shot = u_tdc.shots_q.pop_front();
      if (int'(shot.cycle) >= history_start) shot_by_id[int'(shot.id)] = shot;
    end
    while (u_tdc.driven_q.size() > 0) begin
      mdt_evt_t ev;
      ev = u_tdc.driven_q.pop_front();
      if (int'(ev.cycle) - int'(ev.rel) >= history_start) ev_store.push_back(ev);
    end
  endtask

  // Runs the model for one frame under one setting candidate
  task automatic model_frame(input mdt_cfg_t cfg, input int frame);
    int first, shots;
    shots = int'(cfg.shots);
    first = frame_first.exists(frame) ? frame_first[frame] : frame * shots;
    model.frame_begin(cfg, frame, first);
    for (int s = first; s < first + shots; s++) begin
      if (!shot_by_id.exists(s))
        dv_fail($sformatf("frame %0d: shot %0d was never fired", frame, s));
      model.add_shot(shot_by_id[s]);
    end
    foreach (ev_store[i])
      if (int'(ev_store[i].shot) >= first && int'(ev_store[i].shot) < first + shots)
        model.add_event(ev_store[i]);
    model.frame_end();
  endtask

  function automatic bit model_matches(logic [127:0] recs[$]);
    int got[NC];
    for (int c = 0; c < NC; c++) got[c] = 0;
    foreach (recs[i]) begin
      int c;
      c = rec_chan(recs[i]);
      if (got[c] >= model.expect_recs[c].size()) return 0;
      if (model.expect_recs[c][got[c]] != recs[i]) return 0;
      got[c]++;
    end
    for (int c = 0; c < NC; c++) if (got[c] != model.expect_recs[c].size()) return 0;
    return 1;
  endfunction

  function automatic int frame_first_of(input int frame);
    return frame_first.exists(frame) ? frame_first[frame] : frame * int'(cfg_now.shots);
  endfunction

  // Fires of a frame under one setting candidate: every shot fired and, with
  // period_exact, CFG_PERIOD between them. The next frame's first shot may
  // follow at the same spacing, so the fires do not mark frame boundaries.
  function automatic bit frame_shots_ok(input mdt_cfg_t cfg, input int frame);
    int first, last;
    first = frame_first_of(frame);
    last  = first + int'(cfg.shots) - 1;
    for (int s = first; s <= last; s++) if (!shot_by_id.exists(s)) return 0;
    if (!period_exact) return 1;
    for (int s = first + 1; s <= last; s++)
    if (int'(shot_by_id[s].cycle) - int'(shot_by_id[s-1].cycle) != int'(cfg.period)) return 0;
    return 1;
  endfunction

  function automatic string fire_image(input int first, input int count);
    string text;
    text = "";
    for (int s = first; s < first + count; s++)
    if (shot_by_id.exists(s)) text = {text, $sformatf(" %0d", shot_by_id[s].cycle)};
    return text;
  endfunction

  // Lost events of the one overflowing channel. The case makes every lost
  // event one of timestamp drop_ts, so the frame record's drop count is all
  // the model needs: that many of those events are marked invalid.
  task automatic drop_burst(input int frame, input int count);
    int first, last, left;
    first = frame_first_of(frame);
    last  = first + int'(cfg_now.shots);
    left  = count;
    for (int i = ev_store.size() - 1; i >= 0 && left > 0; i--)
      if (ev_store[i].valid && int'(ev_store[i].chan) == drop_chan &&
          int'(ev_store[i].ts) == drop_ts && int'(ev_store[i].shot) >= first &&
          int'(ev_store[i].shot) < last) begin
        ev_store[i].valid = 1'b0;
        left--;
      end
    if (left != 0)
      dv_fail($sformatf(
              "frame %0d: %0d drops, only %0d burst events on channel %0d",
              frame,
              count,
              count - left,
              drop_chan
              ));
    if (count == 0) dv_fail($sformatf("frame %0d: no TDC drop on channel %0d", frame, drop_chan));
    drops_total += count;
    drops_last = count;
  endtask

  // Lost events whose identity the drain rule leaves open. Every event of a
  // channel from timestamp unsure_from[c] on may be lost, none before it. The
  // model takes all of them off, so the case must place them where they
  // cannot change a record, and the accepted ones are only counted.
  task automatic drop_unsure(input int frame, input int count);
    int first, last, total;
    first = frame_first_of(frame);
    last  = first + int'(cfg_now.shots);
    total = 0;
    for (int c = 0; c < NC; c++) unsure_last[c] = 0;
    foreach (ev_store[i])
      if (ev_store[i].valid && int'(ev_store[i].shot) >= first && int'(ev_store[i].shot) < last &&
          int'(ev_store[i].ts) >= unsure_from[ev_store[i].chan]) begin
        ev_store[i].valid = 1'b0;
        unsure_last[ev_store[i].chan]++;
        total++;
      end
    if (count > total)
      dv_fail($sformatf("frame %0d: %0d drops, only %0d events may be lost", frame, count, total));
    if (count < drops_min)
      dv_fail($sformatf("frame %0d: %0d drops, at least %0d expected", frame, count, drops_min));
    $display("frame %0d: %0d of %0d events lost, at least %0d expected", frame, count, total,
             drops_min);
    drops_total += count;
    drops_last = count;
  endtask

  // A frame whose frame record was dropped: its remaining records in order
  task automatic skipped_frame(input int frame);
    logic [127:0] recs[$];
    logic [127:0] keep[$];
    collect_stimulus();
    foreach (pending_recs[i]) begin
      if (rec_frame(pending_recs[i]) == frame) recs.push_back(pending_recs[i]);
      else keep.push_back(pending_recs[i]);
    end
    pending_recs = keep;
    tpl_apply(frame);
    model_frame(cfg_now, frame);
    frame_first[frame+1] = frame_first_of(frame) + int'(cfg_now.shots);
    model.check_channel_records(recs, 1);
    rec_offered += model.total_records + 1;
    frames_dropped++;
    $display("frame %0d: frame record dropped, %0d of %0d records in the ring", frame, recs.size(),
             model.total_records);
  endtask

  task automatic check_frame(input logic [127:0] frame_rec, input int bcycle);
    int frame, first_drop;
    logic [127:0] recs[$];
    logic [127:0] keep[$];
    mdt_cfg_t use_cfg;
    frame = int'(frame_rec[MDT_FREC_FRAME_LSB+:16]);
    if (frame != next_frame && !allow_rec_drop)
      dv_fail($sformatf("frame record %0d, expected frame %0d", frame, next_frame));
    while (next_frame < frame) skipped_frame(next_frame++);
    next_frame = frame + 1;
    collect_stimulus();
    if (drops_free && frame_rec[MDT_FREC_DROP_LSB+:16] != 0)
      dv_fail($sformatf(
              "frame %0d: %0d TDC events lost where none may be",
              frame,
              frame_rec[MDT_FREC_DROP_LSB+:16]
              ));
    if (drop_chan >= 0) drop_burst(frame, int'(frame_rec[MDT_FREC_DROP_LSB+:16]));
    if (unsure_on) drop_unsure(frame, int'(frame_rec[MDT_FREC_DROP_LSB+:16]));

    foreach (pending_recs[i]) begin
      if (rec_frame(pending_recs[i]) == frame) recs.push_back(pending_recs[i]);
      else if (rec_frame(pending_recs[i]) > frame) keep.push_back(pending_recs[i]);
      else if (!allow_rec_drop)
        dv_fail($sformatf(
                "record of frame %0d after frame record %0d", rec_frame(pending_recs[i]), frame));
    end
    pending_recs = keep;

    // settings: the current ones, or during a change either set whole
    tpl_apply(frame);
    use_cfg = cfg_now;
    if (cfg_changing) begin
      if (!cfg_new_seen && frame_shots_ok(cfg_old, frame)) begin
        model_frame(cfg_old, frame);
        if (model_matches(
                recs
            ) && frame_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_FIRST] == cfg_first(
                cfg_old
            ) && frame_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_CODED] == cfg_coded(
                cfg_old
            )) begin
          use_cfg = cfg_old;
        end
      end
      if (use_cfg != cfg_old) cfg_new_seen = 1;
      $display("frame %0d uses the %s settings", frame, (use_cfg == cfg_old) ? "old" : "new");
    end
    count_spec_job(use_cfg);
    model_frame(use_cfg, frame);
    if (!frame_shots_ok(use_cfg, frame))
      dv_fail($sformatf(
              "frame %0d: fires do not match %0d shots at CFG_PERIOD %0d: %s",
              frame,
              use_cfg.shots,
              use_cfg.period,
              fire_image(
                  frame_first_of(frame), int'(use_cfg.shots)
              )
              ));
    frame_first[frame+1] = frame_first_of(frame) + int'(use_cfg.shots);
    model.check_records(recs, frame_rec, model.total_records - recs.size(), expect_tmo, drops_free);
    if (!allow_rec_drop && recs.size() != model.total_records)
      dv_fail($sformatf(
              "frame %0d: %0d of %0d records in the ring", frame, recs.size(), model.total_records
              ));
    rec_offered += model.total_records + 1;

    // latency from the last accepted event to the frame record response
    if (model.last_accept >= 0) begin
      u_lat.accepted(frame, cfg_bins(use_cfg), model.last_accept);
      u_lat.frame_done(frame, bcycle);
    end

    foreach (recs[i]) begin
      clamp_records += recs[i][MDT_REC_FLAGS_LSB+MDT_RFLAG_CLAMP];
      nobg_records += recs[i][MDT_REC_FLAGS_LSB+MDT_RFLAG_NOBG];
      asat_records += recs[i][MDT_REC_FLAGS_LSB+MDT_RFLAG_ASAT];
      hsat_records += recs[i][MDT_REC_FLAGS_LSB+MDT_RFLAG_HSAT];
    end
    sat_total += model.sat_bins;
    if (frame_rec[MDT_FREC_STALL_LSB+:16] != 0) stall_frames++;
    frame_stall_of[frame] = int'(frame_rec[MDT_FREC_STALL_LSB+:16]);
    for (int c = 0; c < NC; c++) begin
      last_accepted[c] = model.accepted[c];
      last_oog[c]      = model.oog[c];
    end
    frames_checked++;

    if (float_fd != 0) begin
      $fdisplay(float_fd, "FRAME %0d %0d %s", frame, frame_first_of(frame), cfg_image(use_cfg));
      foreach (recs[i]) $fdisplay(float_fd, "REC %032h", recs[i]);
    end
    $display("frame %0d checked: %0d records, %0d echoes, %0d accepted events, stall %0d", frame,
             recs.size(), model.echoes_total, model.total_accepted(),
             frame_rec[MDT_FREC_STALL_LSB+:16]);
  endtask

  task automatic poll_ring();
    int count;
    ring_poll(count);
    while (ring_recs.size() > 0) begin
      logic [127:0] r;
      int bcycle;
      r      = ring_recs.pop_front();
      bcycle = ring_bcycle.pop_front();
      if (rec_type(r) == MDT_REC_TYPE_FRAME) check_frame(r, bcycle);
      else pending_recs.push_back(r);
    end
  endtask

  // ==========================================================================
  // Firmware services
  // ==========================================================================
  // Polling and programming run in one process each and callers wait for
  // them, so their code is generated once and not at every call site.
  int       poll_req = 0;
  int       poll_ack = 0;
  int       cfg_req = 0;
  int       cfg_ack = 0;
  mdt_cfg_t cfg_arg;

  initial
    forever begin
      wait (poll_req != poll_ack || cfg_req != cfg_ack);
      if (cfg_req != cfg_ack) begin
        configure_now(cfg_arg);
        cfg_ack = cfg_req;
      end
      if (poll_req != poll_ack) begin
        poll_ring();
        poll_ack = poll_req;
      end
    end

  task automatic fw_poll();
    poll_req++;
    wait (poll_ack == poll_req);
  endtask

  task automatic configure(input mdt_cfg_t cfg);
    cfg_arg = cfg;
    cfg_req++;
    wait (cfg_ack == cfg_req);
  endtask

  // Only checked frame records count, since a frame whose frame record is
  // dropped goes unchecked. With record drops allowed, the wait fails once
  // RUN_SPARE_FRAMES frames more than asked for have fired. Fires are
  // counted rather than drops because a dropped frame record is only seen
  // when a later one arrives.
  localparam RUN_SPARE_FRAMES = 8;

  task automatic run_frames(input int frames);
    int checked_from, dropped_from, fires_from, fired;
    checked_from = frames_checked;
    dropped_from = frames_dropped;
    fires_from   = u_laser.fires;
    while (frames_checked < checked_from + frames) begin
      fired = (u_laser.fires - fires_from) / ((cfg_now.shots == 0) ? 1 : int'(cfg_now.shots));
      if (allow_rec_drop && fired > frames + RUN_SPARE_FRAMES)
        dv_fail($sformatf(
                "run_frames: %0d frames fired, %0d of %0d frame records checked, %0d dropped",
                fired,
                frames_checked - checked_from,
                frames,
                frames_dropped - dropped_from
                ));
      repeat (poll_cycles) @(negedge clk);
      fw_poll();
    end
    $display("run_frames: %0d frame records checked for %0d, %0d dropped",
             frames_checked - checked_from, frames, frames_dropped - dropped_from);
  endtask

  task automatic stop_and_drain();
    logic [31:0] status;
    int polls;
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    polls = 0;
    do begin
      repeat (poll_cycles) @(negedge clk);
      fw_poll();
      u_apb.rd(MDT_ADDR_STATUS, status);
      polls++;
      if (polls > 2000) dv_fail("block stays busy after STOP");
    end while (status[MDT_STATUS_RUNNING] || status[MDT_STATUS_BUSY]);
    fw_poll();
    if (status[MDT_STATUS_BUF0_LSB+:3] != MDT_BUF_FREE || status[MDT_STATUS_BUF1_LSB+:3] != MDT_BUF_FREE)
      dv_fail($sformatf("buffers not free when idle, STATUS %08h", status));
  endtask

  // Every fire belongs to a frame with its frame record, and the counters
  // agree. The fires must end exactly at the first shot of the next frame,
  // so a frame cut short without its frame record or a stray fire fails.
  // STOP commands taken, each of which may cancel a frame held at admission
  int stop_writes = 0;
  always @(posedge clk)
    if (psel && penable && pready && pwrite && !pslverr && paddr[11:0] == MDT_ADDR_CMD &&
        pwdata[MDT_CMD_STOP])
      stop_writes++;

  task automatic final_checks(input int stat_frames_expected);
    logic [31:0] v;
    int fires;
    collect_stimulus();
    fires = shot_by_id.size();
    if (allow_rec_drop) while (frame_first_of(next_frame) < fires) skipped_frame(next_frame++);
    if (fires != frame_first_of(next_frame))
      dv_fail($sformatf(
              "%0d fires, the %0d frames with a frame record end at shot %0d",
              fires,
              next_frame,
              frame_first_of(next_frame)
              ));
    if (next_frame != frames_checked + frames_dropped)
      dv_fail($sformatf(
              "%0d frames fired, %0d frame records seen, %0d dropped",
              next_frame,
              frames_checked,
              frames_dropped
              ));
    if (pending_recs.size() != 0 && !allow_rec_drop)
      dv_fail($sformatf("%0d records without a frame record", pending_recs.size()));
    u_apb.rd(MDT_ADDR_STAT_FRAMES, v);
    if (int'(v) + clr_moved[3] != stat_frames_expected)
      dv_fail($sformatf("STAT_FRAMES %0d and snapshots %0d, expected %0d", v, clr_moved[3],
                        stat_frames_expected));
    u_apb.rd(MDT_ADDR_STAT_SAT, v);
    if (!allow_rec_drop && int'(v) + clr_moved[2] != sat_total)
      dv_fail($sformatf("STAT_SAT %0d and snapshots %0d, expected %0d", v, clr_moved[2], sat_total));
    // A held frame that a STOP cancels has counted without a frame record
    // (Interface Specification, section 6.3)
    u_apb.rd(MDT_ADDR_STAT_STALL, v);
    if (!allow_rec_drop && (int'(v) + clr_moved[1] < stall_frames ||
                            int'(v) + clr_moved[1] > stall_frames + stop_writes))
      dv_fail($sformatf("STAT_STALL %0d and snapshots %0d, %0d frame records with stall cycles, %0d STOP commands",
                        v, clr_moved[1], stall_frames, stop_writes));
    if (drops_free) begin
      u_apb.rd(MDT_ADDR_STAT_DROP, v);
      if (int'(v) + clr_moved[0] != 0)
        dv_fail($sformatf("STAT_DROP %0d and snapshots %0d where no event may be lost", v, clr_moved[0]));
    end
    if (!expect_tmo) begin
      u_apb.rd(MDT_ADDR_STAT_TMO, v);
      if (int'(v) + clr_moved[6] != 0)
        dv_fail($sformatf("STAT_SHOT_TMO %0d and snapshots %0d without a missing last-of-shot", v,
                          clr_moved[6]));
    end
    u_apb.rd(MDT_ADDR_STAT_RDROP, v);
    if (int'(v) + clr_moved[4] != rec_offered - ring_total)
      dv_fail($sformatf("STAT_REC_DROP %0d and snapshots %0d, %0d records offered and %0d read", v,
                        clr_moved[4], rec_offered, ring_total));

    // rate counters hold the last closed frame, which is the last checked one
    if (!allow_rec_drop && frames_checked > 0)
      for (int c = 0; c < NC; c++) begin
        u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
        if (unsure_on) begin
          if (int'(v[15:0]) < last_accepted[c] ||
              int'(v[15:0]) + int'(v[31:16]) != last_accepted[c] + unsure_last[c])
            dv_fail($sformatf(
                    "CH_RATE[%0d] %08h, expected at least %0d accepted and %0d events in all",
                    c,
                    v,
                    last_accepted[c],
                    last_accepted[c] + unsure_last[c]
                    ));
        end else if (int'(v[15:0]) != sat16(last_accepted[c]) || (drops_free && v[31:16] != 0))
          dv_fail($sformatf("CH_RATE[%0d] %08h, expected %0d accepted", c, v, last_accepted[c]));
        u_apb.rd(MDT_ADDR_CH_OOG + 4 * c, v);
        if (int'(v[15:0]) != sat16(last_oog[c]))
          dv_fail($sformatf("CH_OOG[%0d] %0d, expected %0d", c, v[15:0], last_oog[c]));
      end
    u_lat.report();
    $display("checked %0d frames, %0d records compared", frames_checked, model.checked_records);
  endtask

  // irq high with an enabled cause, then the causes cleared and irq low.
  // irq may follow IRQ_STATUS a cycle late, so the low level is sampled
  // IRQ_SETTLE cycles after the W1C write and judged by the read after it.
  // A cause stays set until it is written, also one raised in the cycle of
  // the W1C write, so a read without an enabled cause means that none was
  // pending since the write.
  localparam IRQ_SETTLE = 4;

  task automatic check_irq(input logic [31:0] enable);
    logic [31:0] status, again;
    logic level;
    u_apb.rd(MDT_ADDR_IRQ_STATUS, status);
    if ((status & enable) != 0 && irq !== 1'b1)
      dv_fail($sformatf("IRQ_STATUS %02h enabled %02h, irq low", status, enable));

    if ((status & enable) != 0) u_apb.wr(MDT_ADDR_IRQ_STATUS, status & enable);
    repeat (IRQ_SETTLE) @(negedge clk);
    level = irq;
    u_apb.rd(MDT_ADDR_IRQ_STATUS, again);
    if ((again & enable) == 0 && level !== 1'b0)
      dv_fail($sformatf(
              "IRQ_STATUS %02h enabled %02h after clearing %02h, irq %b",
              again,
              enable,
              status & enable,
              level
              ));
    if ((again & enable) != 0 && irq !== 1'b1)
      dv_fail($sformatf("IRQ_STATUS %02h enabled %02h, irq low", again, enable));
    $display("irq: %02h pending and cleared, then %02h and irq %b", status & enable,
             again & enable, level);
  endtask

  // ==========================================================================
  // Float comparison of the ranges
  // ==========================================================================
  task automatic float_open();
    float_path = $sformatf("float_%s.txt", test_name);
    stim_path  = $sformatf("stim_%s.txt", test_name);
    float_fd   = $fopen(float_path, "w");
    if (float_fd == 0) dv_fail("cannot open the float comparison file");
    u_tdc.open_stim(stim_path);
  endtask

  task automatic float_check();
    int rc;
    string cmd;
    $fclose(float_fd);
    float_fd = 0;
    u_tdc.close_stim();
    cmd = $sformatf(
        "python3 %s/dv/model/mdt_float_model.py --stim %s --frames %s",
        DV_ROOT,
        stim_path,
        float_path
    );
    rc = $system(cmd);
    if (rc != 0) dv_fail_late($sformatf("float model comparison failed (exit %0d)", rc));
  endtask

  // ==========================================================================
  // Settings of the cases
  // ==========================================================================
  function automatic mdt_cfg_t pulse_cfg(int size, bit first);
    mdt_cfg_t cfg;
    int taps[16] = '{200, 600, 1000, 1400, 1600, 1400, 1000, 600, 200, 0, 0, 0, 0, 0, 0, 0};
    cfg        = cfg_default();
    cfg.size   = size[1:0];
    cfg.binw   = MDT_BINW_2;
    cfg.gate   = 1000;
    cfg.mode   = first ? 3'b110 : 3'b100;
    cfg.shots  = first ? 64 : 40;
    cfg.period = 600;
    cfg.lat    = 16;
    cfg.chen   = 16'hFFFF;
    cfg.seed   = 16'hACE1;
    cfg.fshift = 8;
    cfg.pkk    = 8'h50;
    cfg.pksep  = 4;
    for (int j = 0; j < 16; j++) cfg = cfg_with_coef(cfg, j, taps[j]);
    return cfg;
  endfunction

  function automatic mdt_cfg_t coded_cfg(int size);
    mdt_cfg_t cfg;
    cfg        = pulse_cfg(size, 0);
    // 64-chip template: only the last six forward stages grow it
    cfg.mode   = 3'b101;
    cfg.sfwd   = 11'h03C;
    cfg.sinv   = 11'h180;
    cfg.xshift = 9;
    return cfg;
  endfunction

  // echoes at fixed ranges per channel, ambient light, dead time, foreign lidar
  task automatic photons_default(input mdt_cfg_t cfg, input real echo_mean, input real ambient);
    int span;
    span = cfg_bins(cfg) * cfg_binw_lsb(cfg);
    u_tdc.clear_photons();
    u_tdc.directed     = 0;
    u_tdc.range_lsb    = 50000;
    u_tdc.dead_lsb     = 40;
    u_tdc.rate_limit   = 1;
    u_tdc.last_mode    = 0;
    u_tdc.foreign_prob = 0.2;
    u_tdc.foreign_mean = 1.5;
    u_tdc.foreign_pos  = -1;
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c]       = ambient;
      u_tdc.echo_mean[c][0]  = echo_mean;
      u_tdc.echo_pos[c][0]   = int'(cfg.gate) + (span / 8) + (span / 40) * c;
      u_tdc.echo_sigma[c][0] = 2.0;
      u_tdc.echo_mean[c][1]  = echo_mean / 2.0;
      u_tdc.echo_pos[c][1]   = int'(cfg.gate) + (span / 2) + (span / 64) * c;
      u_tdc.echo_sigma[c][1] = 3.0;
    end
  endtask

  // The latency bound holds for a memory that answers without stalls, so it
  // is enforced only with the quiet memory and printed otherwise.
  task automatic ring_default(input int size);
    ring_setup(RING_BASE, size);
    u_mem.aw_stall_pct = 30;
    u_mem.w_stall_pct  = 30;
    u_mem.b_delay_max  = 20;
    u_lat.enforce      = 0;
  endtask

  task automatic ring_quiet(input int size);
    ring_setup(RING_BASE, size);
    u_mem.aw_stall_pct = 0;
    u_mem.w_stall_pct  = 0;
    u_mem.b_delay_max  = 0;
    u_lat.enforce      = 1;
  endtask

  task automatic enable_irqs();
    u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h3F);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Random photon frames compared bit-exactly and against the float model
  task automatic case_random(input int size, input bit first, input bit coded, input int frames,
                             input int pkmin, input bit float_on);
    mdt_cfg_t cfg;
    int tpl[MDT_TPL_LEN];
    cfg = coded ? coded_cfg(size) : pulse_cfg(size, first);
    cfg.pkmin = pkmin[7:0];
    if (float_on) float_open();
    configure(cfg);
    ring_default(1024);
    enable_irqs();
    if (coded) begin
      mdt_rng gen;
      gen = new(64'd77);
      for (int i = 0; i < MDT_TPL_LEN; i++)
      tpl[i] = (i < 64) ? ((gen.below(2) == 1) ? 8000 : 0) : 0;
      load_template(tpl);
    end
    // Echoes strong enough to reach SNR 10 against the detection floor
    photons_default(cfg, first ? 1.0 : 6.0, first ? 5.0 : 200.0);
    if (coded) code_follow(tpl, 64, cfg_binw_lsb(cfg));
    start_run();
    run_frames(frames);
    stop_and_drain();
    final_checks(frames_checked);
    check_irq(32'h3F);
    if (float_on) float_check();
  endtask

  // One event per 4 cycles per channel in bursts of 4, all on one bin, as
  // many as the largest CFG_TDC_LAT lets the TDC hold back (48 a shot).
  // Photons are placed for five frames, so that a frame still in flight at
  // STOP sees the same load.
  task automatic case_rate();
    mdt_cfg_t cfg;
    cfg        = pulse_cfg(MDT_SIZE_512, 0);
    cfg.lat    = TDC_LAT_MAX;
    cfg.period = 400;
    cfg.shots  = 40;
    cfg.mode   = 3'b000;
    configure(cfg);
    ring_default(1024);
    u_tdc.clear_photons();
    u_tdc.directed = 1;
    u_tdc.last_mode = 2;
    u_contract.check_rate = 1;
    for (int s = 0; s < 5 * 40; s++)
      for (int c = 0; c < NC; c++)
        for (int k = 0; k < BURST_EVENTS; k++)
          u_tdc.add_directed(s, c, int'(cfg.gate) + 2 * (100 + 7 * c), 16 * (k / 4) + (k % 4) + 1);
    start_run();
    run_frames(3);
    stop_and_drain();
    final_checks(frames_checked);
    for (int c = 0; c < NC; c++)
      if (last_accepted[c] != 40 * BURST_EVENTS)
        dv_fail($sformatf(
                "rate case ch%0d: %0d accepted, %0d sent", c, last_accepted[c], 40 * BURST_EVENTS));
  endtask

  // Acquisition shorter than processing, last shot of every frame dark
  task automatic case_dark_last(input int size);
    mdt_cfg_t cfg;
    cfg        = pulse_cfg(size, 0);
    cfg.shots  = 8;
    cfg.period = 400;
    configure(cfg);
    ring_quiet(1024);
    photons_default(cfg, 3.0, 10.0);
    u_tdc.range_lsb = 30000;
    u_tdc.dark_shot_mod = 8;
    u_tdc.dark_shot_phase = 7;
    start_run();
    run_frames(4);
    stop_and_drain();
    final_checks(frames_checked);
    if (stall_frames == 0) dv_fail("acquisition shorter than processing caused no stall");
  endtask

  // Three dark shots at the end of every frame. The latency counts from the
  // last accepted event, so it includes the dark shots' periods.
  task automatic case_dark_tail();
    mdt_cfg_t cfg;
    cfg        = pulse_cfg(MDT_SIZE_512, 0);
    cfg.shots  = 16;
    cfg.period = 600;
    configure(cfg);
    ring_quiet(1024);
    photons_default(cfg, 3.0, 10.0);
    u_tdc.range_lsb       = 30000;
    u_tdc.dark_shot_mod   = 16;
    u_tdc.dark_shot_phase = 13;
    start_run();
    run_frames(3);
    stop_and_drain();
    final_checks(frames_checked);
  endtask

  // A foreign photon at the end of the TDC range on every last shot
  task automatic case_foreign_late(input int size);
    mdt_cfg_t cfg;
    cfg        = pulse_cfg(size, 0);
    cfg.shots  = 20;
    cfg.period = 700;
    configure(cfg);
    ring_quiet(1024);
    photons_default(cfg, 2.0, 5.0);
    u_tdc.range_lsb     = 65535;
    u_tdc.foreign_prob  = 0.0;
    u_tdc.late_shot_mod = 20;
    u_tdc.late_ts       = 65500;
    u_tdc.last_mode     = 2;
    start_run();
    run_frames(3);
    stop_and_drain();
    final_checks(frames_checked);
  endtask

  // Mode write mid-frame, then a locked multi-register change
  task automatic case_mode_switch();
    mdt_cfg_t cfg, next;
    cfg = pulse_cfg(MDT_SIZE_512, 0);
    configure(cfg);
    ring_default(1024);
    photons_default(cfg, 2.0, 10.0);
    start_run();
    run_frames(1);

    // single register, in the middle of an acquisition
    while (!laser_fire) @(negedge clk);
    repeat (int'(cfg.period) * 3) @(negedge clk);
    cfg_old      = cfg_now;
    cfg_changing = 1;
    cfg_new_seen = 0;
    next         = cfg_now;
    next.mode    = 3'b110;
    u_apb.wr(MDT_ADDR_CFG_MODE, next.mode);
    cfg_now = next;
    run_frames(3);
    if (!cfg_new_seen) dv_fail("mode write never took effect");

    // FIR taps and shift under CFG_LOCK, a frame boundary inside the sequence
    cfg_old      = cfg_now;
    cfg_new_seen = 0;
    next         = cfg_now;
    next.mode    = 3'b100;
    next.fshift  = 9;
    for (int j = 0; j < MDT_TAPS; j++)
      next = cfg_with_coef(next, j, (j < 12) ? 300 + 50 * j : -100);
    u_apb.wr(MDT_ADDR_CFG_LOCK, 1);
    u_apb.wr(MDT_ADDR_CFG_MODE, next.mode);
    for (int j = 0; j < 8; j++) u_apb.wr(MDT_ADDR_FIR_COEF + 4 * j, cfg_coef(next, j));
    repeat (int'(cfg.period) * int'(cfg.shots)) @(negedge clk);
    for (int j = 8; j < MDT_TAPS; j++) u_apb.wr(MDT_ADDR_FIR_COEF + 4 * j, cfg_coef(next, j));
    u_apb.wr(MDT_ADDR_CFG_FSHIFT, next.fshift);
    u_apb.wr(MDT_ADDR_CFG_LOCK, 0);
    cfg_now = next;
    bfm_follow(next);
    run_frames(4);
    if (!cfg_new_seen) dv_fail("locked change never took effect");
    stop_and_drain();
    final_checks(frames_checked);
  endtask

  // PULSE frame then STOP: frame record and FRAME_DONE arrive
  task automatic case_stop();
    mdt_cfg_t cfg;
    logic [31:0] v;
    cfg = pulse_cfg(MDT_SIZE_2048, 0);
    cfg.shots = 10;
    configure(cfg);
    ring_quiet(256);
    u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_FRAME_DONE);
    photons_default(cfg, 3.0, 10.0);
    start_run();
    while (!laser_fire) @(negedge clk);
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    stop_and_drain();
    if (frames_checked < 1) dv_fail("no frame record after STOP");
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (!v[MDT_IRQ_FRAME_DONE] || irq !== 1'b1) dv_fail("FRAME_DONE not raised after STOP");
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_FRAME_DONE);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) dv_fail("irq stays high after the W1C write");
    final_checks(frames_checked);
  endtask

  // Reset in mid-traffic, then an APB access and a TDC event in the first
  // cycle after it
  task automatic case_reset_mid();
    mdt_cfg_t cfg;
    logic [31:0] v;
    cfg = pulse_cfg(MDT_SIZE_512, 0);
    configure(cfg);
    ring_default(1024);
    photons_default(cfg, 2.0, 20.0);
    start_run();
    run_frames(1);
    repeat (1234) @(negedge clk);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    fork
      begin
        rst_n = 1'b1;
        force_valid = '1;
        for (int c = 0; c < NC; c++) force_time[16*c+:16] = cfg.gate;
        @(negedge clk);
        force_valid = '0;
      end
      u_apb.rd_check(MDT_ADDR_ID, MDT_ID_VALUE, 32'hFFFF_FFFF);
    join
    forget_history();
    frames_checked = 0;
    sat_total      = 0;
    stall_frames   = 0;

    u_apb.rd_check(MDT_ADDR_CFG_BINS, 2048, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_RING_HEAD, 0, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_STAT_FRAMES, 0, 32'hFFFF_FFFF);
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (v[MDT_STATUS_RUNNING] || v[MDT_STATUS_TPL_VALID])
      dv_fail($sformatf("STATUS %08h after reset", v));
    wait_sweep_done();
    configure(cfg);
    ring_default(1024);
    start_run();
    run_frames(2);
    stop_and_drain();
    final_checks(frames_checked);
  endtask

  // Every channel on bin 0, on the last bin and just outside the gate
  task automatic case_corners(input bit first);
    mdt_cfg_t cfg;
    int n, w, g;
    cfg        = pulse_cfg(MDT_SIZE_512, first);
    cfg.shots  = 8;
    cfg.period = 800;
    cfg.binw   = MDT_BINW_4;
    configure(cfg);
    ring_default(1024);
    u_tdc.clear_photons();
    u_tdc.directed = 1;
    u_tdc.range_lsb = 65535;
    u_tdc.last_mode = 1;
    n = 512;
    w = 4;
    g = int'(cfg.gate);
    for (int f = 0; f < 3; f++)
      for (int s = 0; s < 8; s++)
        for (int c = 0; c < NC; c++) begin
          int id;
          id = 8 * f + s;
          case (s % 4)
            0: u_tdc.add_directed(id, c, g, 2);
            1: u_tdc.add_directed(id, c, g + n * w - 1, 2);
            2: begin
              u_tdc.add_directed(id, c, g - 1, 2);
              u_tdc.add_directed(id, c, g + n * w, 4);
            end
            default: begin
              u_tdc.add_directed(id, c, g + 4 * c, 2);
              u_tdc.add_directed(id, c, g + 4 * c + 1, 3);
            end
          endcase
        end
    start_run();
    run_frames(3);
    stop_and_drain();
    final_checks(frames_checked);
  endtask

  // Firmware late: the ring fills, one slot stays free, records drop
  task automatic case_ring_full();
    mdt_cfg_t cfg;
    logic [31:0] v;
    int count;
    cfg = pulse_cfg(MDT_SIZE_256, 0);
    cfg.shots = 10;
    configure(cfg);
    ring_default(24);
    allow_rec_drop = 1;
    photons_default(cfg, 3.0, 10.0);
    start_run();
    // no polling for three frames
    repeat (3 * 10 * int'(cfg.period) + 20000) @(negedge clk);
    u_apb.rd(MDT_ADDR_RING_HEAD, v);
    if (v != 23) dv_fail($sformatf("full ring of 24 shows RING_HEAD %0d", v));
    count = ring_total;
    fw_poll();
    if (ring_total - count != 23)
      dv_fail($sformatf("full ring of 24 gave %0d records", ring_total - count));
    u_apb.rd(MDT_ADDR_STAT_RDROP, v);
    if (v == 0) dv_fail("no record dropped on a full ring");
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (!v[MDT_IRQ_REC_DROP]) dv_fail("REC_DROP not raised");
    poll_cycles = 100;
    run_frames(2);
    stop_and_drain();
    final_checks(frames_checked);
    if (frames_dropped == 0 && rec_offered == ring_total) dv_fail("ring_full case dropped nothing");
  endtask

  // High ambient light and a strong near echo in FIRST_PHOTON: the armed
  // shots run out at the echo, so the clamp, dead bins and NOBG appear
  task automatic case_pileup();
    mdt_cfg_t cfg;
    cfg       = pulse_cfg(MDT_SIZE_512, 1);
    cfg.shots = 64;
    configure(cfg);
    ring_default(1024);
    photons_default(cfg, 1.0, 10.0);
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c]      = 40.0 + 10.0 * c;
      u_tdc.echo_mean[c][0] = 1.0 + 0.5 * c;
      u_tdc.echo_pos[c][0]  = int'(cfg.gate) + 100 + 8 * c;
      u_tdc.echo_mean[c][1] = 0.5;
    end
    start_run();
    run_frames(3);
    stop_and_drain();
    final_checks(frames_checked);
    if (clamp_records == 0 || nobg_records == 0)
      dv_fail($sformatf(
              "pile-up case gave %0d CLAMP and %0d NOBG records", clamp_records, nobg_records));
  endtask

  // Bins at 4,095 in CODED mode: HSAT, STAT_SAT and the transform saturates
  task automatic case_saturate_coded();
    mdt_cfg_t cfg;
    int tpl[MDT_TPL_LEN];
    cfg            = coded_cfg(MDT_SIZE_512);
    cfg.lat        = TDC_LAT_MAX;
    cfg.period     = 400;
    cfg.shots      = 90;
    cfg.mode       = 3'b001;
    cfg.scale_auto = 0;
    configure(cfg);
    ring_default(1024);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = (i < 32) ? 6000 : 0;
    load_template(tpl);
    u_tdc.clear_photons();
    u_tdc.directed  = 1;
    u_tdc.last_mode = 2;
    for (int s = 0; s < 4 * 90; s++)
      for (int c = 0; c < NC; c++)
        for (int k = 0; k < BURST_EVENTS; k++)
          u_tdc.add_directed(s, c, int'(cfg.gate) + 2 * (50 + 9 * c), 16 * (k / 4) + (k % 4) + 1);
    start_run();
    run_frames(2);
    stop_and_drain();
    final_checks(frames_checked);
    if (sat_total < 16 * frames_checked || asat_records == 0)
      dv_fail($sformatf(
              "saturation case: %0d saturated bins, %0d ASAT records", sat_total, asat_records));
  endtask

  // Short CODED frames must not hang. Frame 0 carries the template job, and
  // the quiet memory holds every frame to the latency bound.
  task automatic case_coded_short();
    mdt_cfg_t cfg;
    int tpl[MDT_TPL_LEN];
    cfg = coded_cfg(MDT_SIZE_512);
    cfg.shots = 10;
    cfg.period = 64;
    configure(cfg);
    ring_quiet(1024);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = (i < 32) ? 4000 : 0;
    load_template(tpl);
    photons_default(cfg, 2.0, 5.0);
    u_tdc.range_lsb = 3000;
    u_tdc.code_len = 32;
    u_tdc.code_chip_lsb = 2;
    for (int i = 0; i < 32; i++) u_tdc.code_chip[i] = 1;
    start_run();
    run_frames(4);
    stop_and_drain();
    final_checks(frames_checked);
    if (spec_jobs != 1)
      dv_fail($sformatf("%0d template jobs required by the checked frames, 1 planned", spec_jobs));
  endtask

  // CODED frame before any template: NOTPL, no echoes, NO_TPL cause
  task automatic case_no_template();
    mdt_cfg_t cfg;
    logic [31:0] v;
    cfg = coded_cfg(MDT_SIZE_256);
    cfg.shots = 10;
    configure(cfg);
    ring_default(256);
    photons_default(cfg, 2.0, 5.0);
    start_run();
    run_frames(2);
    stop_and_drain();
    final_checks(frames_checked);
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (!v[MDT_IRQ_NO_TPL]) dv_fail("NO_TPL not raised");
  endtask

  // Non-OKAY responses: AXI_ERR, counted, the ring still advances
  task automatic case_axi_error();
    mdt_cfg_t cfg;
    logic [31:0] v;
    cfg = pulse_cfg(MDT_SIZE_256, 0);
    cfg.shots = 10;
    configure(cfg);
    ring_default(256);
    u_mem.err_next = 3;
    photons_default(cfg, 2.0, 5.0);
    start_run();
    run_frames(2);
    stop_and_drain();
    final_checks(frames_checked);
    u_apb.rd(MDT_ADDR_STAT_AXIERR, v);
    if (int'(v) != u_mem.errors_sent)
      dv_fail($sformatf("STAT_AXI_ERR %0d, %0d sent", v, u_mem.errors_sent));
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (!v[MDT_IRQ_AXI_ERR]) dv_fail("AXI_ERR not raised");
  endtask

  // Missing last-of-shot on one channel: timeouts
  task automatic case_shot_timeout();
    mdt_cfg_t cfg;
    logic [31:0] v;
    cfg = pulse_cfg(MDT_SIZE_256, 0);
    cfg.shots = 4;
    configure(cfg);
    ring_default(256);
    photons_default(cfg, 2.0, 5.0);
    u_tdc.silent          = 16'h0100;
    u_laser.no_last_ok    = 16'h0100;
    u_contract.silent_ok  = 16'h0100;
    u_laser.spacing_check = 1;
    expect_tmo            = 1;
    start_run();
    run_frames(2);
    stop_and_drain();
    final_checks(frames_checked);
    u_apb.rd(MDT_ADDR_STAT_TMO, v);
    if (int'(v) != 4 * frames_checked)
      dv_fail($sformatf("STAT_SHOT_TMO %0d, expected %0d", v, 4 * frames_checked));
  endtask

  // ==========================================================================
  // Transform scaling, detection floor and template buffer
  // ==========================================================================
  // Short shots at 1 LSB bins, so that 400-shot frames stay short
  function automatic mdt_cfg_t coded_low_cfg(int size, bit first, bit auto_scale, int shots);
    mdt_cfg_t cfg;
    cfg            = coded_cfg(size);
    cfg.binw       = MDT_BINW_1;
    cfg.gate       = 200;
    cfg.mode       = first ? 3'b111 : 3'b101;
    cfg.shots      = shots[11:0];
    cfg.period     = 64;
    cfg.scale_auto = auto_scale;
    return cfg;
  endfunction

  task automatic photons_coded(input mdt_cfg_t cfg, input int tpl[MDT_TPL_LEN], input int chips,
                               input real echo_mean, input real ambient);
    photons_default(cfg, echo_mean, ambient);
    u_tdc.range_lsb    = int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg) + 200;
    u_tdc.dead_lsb     = 4;
    u_tdc.foreign_prob = 0.05;
    code_follow(tpl, chips, cfg_binw_lsb(cfg));
  endtask

  task automatic wait_tpl_job(input bit level);
    logic [31:0] v;
    int polls;
    polls = 0;
    do begin
      u_apb.rd(MDT_ADDR_STATUS, v);
      polls++;
      if (polls > 20000) dv_fail($sformatf("STATUS.TPL_JOB never reads %0d", level));
    end while (v[MDT_STATUS_TPL_JOB] != level);
  endtask

  // CODED frames with the automatic or the register schedule. The float
  // ranges are compared with the automatic schedule only. A negative high
  // selects chips of random height.
  task automatic case_coded_low(input int size, input bit first, input bit auto_scale,
                                input int shots, input int frames, input int chips, input int high,
                                input int low);
    int tpl[MDT_TPL_LEN];
    if (high < 0) tpl_graded(tpl, chips, 64'd2000 + 64'(size));
    else tpl_make(tpl, chips, high, low, 64'd1000 + 64'(size));
    if (shots >= 400)
      coded_low_run(size, first, auto_scale, shots, frames, chips, tpl, first ? 0.6 : 1.0,
                    first ? 0.5 : 2.0);
    else coded_low_run(size, first, auto_scale, shots, frames, chips, tpl, 1.0, 3.0);
  endtask

  // Zero-sum template: +amp on the chips that carry photons, -amp on the
  // others, with the automatic schedule and the float ranges. The echoes are
  // two (FIRST_PHOTON) and three times those of the 0/1 cases, because with
  // the 2 LSB echo spread over 1 LSB chips only about a fifth of the photons
  // add to the main return, and the strongest lag of a channel stays near
  // SNR 9 with the weaker echoes.
  task automatic case_coded_zs(input int size, input bit first, input int frames, input int chips,
                               input int amp);
    int tpl[MDT_TPL_LEN];
    int sum, ones;
    tpl_balanced(tpl, chips, amp, 64'd3000 + 64'(size) + 64'(first));
    sum  = 0;
    ones = 0;
    for (int i = 0; i < MDT_TPL_LEN; i++) begin
      sum += tpl[i];
      ones += (tpl[i] > 0);
    end
    if (sum != 0 || ones != chips / 2 || tpl[chips-1] == 0)
      dv_fail($sformatf("template of %0d chips: sum %0d, %0d chips at +%0d", chips, sum, ones, amp));
    $display("zero-sum template: %0d chips of +-%0d, %0d at +%0d", chips, amp, ones, amp);
    coded_low_run(size, first, 1, 400, frames, chips, tpl, first ? 1.2 : 3.0, first ? 0.5 : 2.0);
  endtask

  task automatic coded_low_run(input int size, input bit first, input bit auto_scale,
                               input int shots, input int frames, input int chips,
                               input int tpl[MDT_TPL_LEN], input real echo_mean,
                               input real ambient);
    mdt_cfg_t cfg;
    cfg = coded_low_cfg(size, first, auto_scale, shots);
    if (auto_scale) float_open();
    configure(cfg);
    // the register schedule cases hold their frames to the latency bound
    if (auto_scale) ring_default(1024);
    else ring_quiet(1024);
    enable_irqs();
    load_template(tpl);
    photons_coded(cfg, tpl, chips, echo_mean, ambient);
    start_run();
    run_frames(frames);
    stop_and_drain();
    final_checks(frames_checked);
    if (spec_jobs != 1)
      dv_fail($sformatf("%0d template jobs required by the checked frames, 1 planned", spec_jobs));
    check_irq(32'h3F);
    if (auto_scale && asat_records != 0)
      dv_fail($sformatf("%0d ASAT records with the automatic schedule", asat_records));
    if (auto_scale) float_check();
  endtask

  // One channel with every event on bin 0 (saturating) and fifteen random
  // channels at the TDC rate limit, with a 4-sample and a 256-sample template
  task automatic case_coded_mixed();
    mdt_cfg_t cfg;
    int tpl[MDT_TPL_LEN];
    mdt_rng gen;
    cfg        = coded_cfg(MDT_SIZE_2048);
    cfg.binw   = MDT_BINW_8;
    cfg.gate   = 100;
    cfg.mode   = 3'b001;
    cfg.shots  = 100;
    cfg.period = 400;
    cfg.lat    = TDC_LAT_MAX;
    configure(cfg);
    ring_default(1024);
    u_tdc.clear_photons();
    u_tdc.directed         = 0;
    u_tdc.range_lsb        = int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg);
    u_tdc.dead_lsb         = 0;
    u_tdc.rate_limit       = 1;
    u_tdc.last_mode        = 0;
    u_tdc.code_chip_lsb    = 1;
    u_tdc.echo_mean[0][0]  = 80.0;
    u_tdc.echo_pos[0][0]   = int'(cfg.gate);
    u_tdc.echo_sigma[0][0] = 0.0;
    for (int c = 1; c < NC; c++) u_tdc.ambient[c] = 60.0;

    for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = 0;
    tpl[0] = 30000;
    tpl[1] = -20000;
    tpl[2] = 12000;
    tpl[3] = 32767;
    load_template(tpl);
    start_run();
    run_frames(2);
    stop_and_drain();

    gen = new(64'd4242);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = gen.below(65536) - 32768;
    load_template(tpl);
    start_run();
    run_frames(2);
    stop_and_drain();
    final_checks(frames_checked);
    if (asat_records != 0)
      dv_fail($sformatf("%0d ASAT records with the automatic schedule", asat_records));
    if (hsat_records == 0) dv_fail("the bin-0 channel never saturated");
  endtask

  // Template jobs seen on STATUS.TPL_JOB, and those the stale-spectrum rule
  // asks for in the frames checked so far
  bit    job_watch = 0;
  int    job_edges = 0;
  int    spec_jobs = 0;
  string spec_key = "";

  initial
    forever begin
      logic [31:0] v;
      bit was_high;
      wait (job_watch);
      was_high = 0;
      while (job_watch) begin
        u_apb.rd(MDT_ADDR_STATUS, v);
        if (v[MDT_STATUS_TPL_JOB] && !was_high) job_edges++;
        was_high = v[MDT_STATUS_TPL_JOB];
        @(negedge clk);
      end
    end

  function automatic void count_spec_job(input mdt_cfg_t cfg);
    string key;
    int mask;
    if (!cfg_coded(cfg) || tpl_loads == 0) return;
    mask = cfg.scale_auto ? 0 : int'(cfg.sfwd);
    key  = $sformatf("%0d %0d %0d %0d", tpl_loads, cfg.size, cfg.scale_auto, mask);
    if (key != spec_key) spec_jobs++;
    spec_key = key;
  endfunction

  // CFG_SCALE_FWD written while running, one write per change
  task automatic switch_scale(input bit auto_scale, input int mask, input bit visible);
    mdt_cfg_t next;
    cfg_old         = cfg_now;
    cfg_changing    = 1;
    cfg_new_seen    = 0;
    next            = cfg_now;
    next.scale_auto = auto_scale;
    next.sfwd       = mask[10:0];
    u_apb.wr(MDT_ADDR_CFG_SFWD, {next.scale_auto, next.sfwd});
    reg_sfwd = {next.scale_auto, next.sfwd};
    cfg_now  = next;
    run_frames(2);
    if (visible && !cfg_new_seen)
      dv_fail($sformatf("CFG_SCALE_FWD %03h never took effect", {next.scale_auto, next.sfwd}));
  endtask

  // AUTO toggled and the mask changed between CODED frames at one N
  task automatic case_coded_switch();
    mdt_cfg_t cfg;
    int tpl[MDT_TPL_LEN];
    cfg = coded_low_cfg(MDT_SIZE_512, 0, 1, 100);
    configure(cfg);
    ring_default(1024);
    tpl_make(tpl, 32, 8000, 0, 64'd512);
    load_template(tpl);
    photons_coded(cfg, tpl, 32, 1.0, 3.0);
    wait_tpl_job(0);
    job_watch = 1;
    start_run();
    run_frames(2);
    switch_scale(0, 11'h1FF, 1);
    switch_scale(0, 11'h0F0, 1);
    switch_scale(1, 11'h0F0, 1);
    switch_scale(1, 11'h00F, 0);
    stop_and_drain();
    final_checks(frames_checked);
    job_watch = 0;
    repeat (8) @(negedge clk);
    $display("template jobs: %0d seen on STATUS.TPL_JOB, %0d by the stale-spectrum rule",
             job_edges, spec_jobs);
    if (spec_jobs != 4)
      dv_fail($sformatf("%0d settings for the template spectrum, 4 planned", spec_jobs));
    if (job_edges != spec_jobs)
      dv_fail($sformatf("%0d template jobs seen, %0d expected", job_edges, spec_jobs));
  endtask

  // FIRST_PHOTON CODED: every armed shot of the even channels used in the
  // first segment, a coded echo on the odd channels
  task automatic case_coded_first_used();
    mdt_cfg_t cfg;
    int tpl[MDT_TPL_LEN];
    cfg      = coded_low_cfg(MDT_SIZE_512, 1, 1, 100);
    cfg.mode = 3'b011;
    configure(cfg);
    ring_default(1024);
    tpl_make(tpl, 32, 8000, 0, 64'd77);
    load_template(tpl);
    photons_coded(cfg, tpl, 32, 0.5, 1.0);
    u_tdc.foreign_prob = 0.0;
    for (int c = 0; c < NC; c += 2) begin
      u_tdc.ambient[c]       = 0.0;
      u_tdc.echo_mean[c][0]  = 20.0;
      u_tdc.echo_pos[c][0]   = int'(cfg.gate);
      u_tdc.echo_sigma[c][0] = 0.0;
      u_tdc.echo_mean[c][1]  = 0.0;
    end
    start_run();
    run_frames(3);
    stop_and_drain();
    final_checks(frames_checked);
    if (asat_records != 0)
      dv_fail($sformatf("%0d ASAT records with every armed shot used", asat_records));
    if (clamp_records < 8 * frames_checked)
      dv_fail($sformatf("%0d CLAMP records, the even channels should clamp", clamp_records));
  endtask

  // TPL_DATA and LOAD_TPL during the statistics scan and during a template
  // job, then a LOAD_TPL that the next frame takes
  task automatic case_tpl_busy();
    mdt_cfg_t cfg;
    logic [31:0] v;
    int tpl_a[MDT_TPL_LEN];
    int tpl_b[MDT_TPL_LEN];
    int first_new;
    cfg = coded_low_cfg(MDT_SIZE_1024, 0, 1, 200);
    configure(cfg);
    ring_default(1024);
    tpl_make(tpl_a, 64, 8000, 0, 64'd21);
    tpl_make(tpl_b, 48, 6000, -6000, 64'd22);
    photons_coded(cfg, tpl_a, 64, 1.0, 3.0);

    load_template(tpl_a);
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (!v[MDT_STATUS_TPL_JOB]) dv_fail("STATUS.TPL_JOB low right after LOAD_TPL");
    tpl_stage(tpl_b, 0, 5);
    u_apb.wr_err(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    u_apb.rd_check(MDT_ADDR_TPL_INDEX, 5, 32'hFFFF_FFFF);
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (!v[MDT_STATUS_TPL_JOB]) dv_fail("statistics scan over before the LOAD_TPL attempt");
    wait_tpl_job(0);

    start_run();
    wait_tpl_job(1);
    tpl_stage(tpl_b, 5, 10);
    u_apb.wr_err(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    u_apb.rd_check(MDT_ADDR_TPL_INDEX, 10, 32'hFFFF_FFFF);
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (!v[MDT_STATUS_TPL_JOB]) dv_fail("template job over before the LOAD_TPL attempt");
    wait_tpl_job(0);

    tpl_stage(tpl_b, 10, MDT_TPL_LEN);
    first_new = (u_laser.fires - 1) / int'(cfg.shots) + 1;
    tpl_commit(tpl_b, first_new);
    if (u_laser.fires > int'(cfg.shots) - 2)
      dv_fail($sformatf("first frame at shot %0d when the template was loaded", u_laser.fires));
    wait_tpl_job(1);
    wait_tpl_job(0);
    u_apb.rd_check(MDT_ADDR_TPL_INDEX, 0, 32'hFFFF_FFFF);
    run_frames(3);
    stop_and_drain();
    final_checks(frames_checked);
    if (tpl_loads != 2) dv_fail($sformatf("%0d templates reached the model, 2 loaded", tpl_loads));
  endtask

  // STOP while the first CODED frame acquires and its template job runs.
  // The frame completes with the new spectrum, a RUN with the same settings
  // queues no job, and a STOP right after the job of a new size still lets
  // the prepared frame run.
  task automatic stop_on_job(input mdt_cfg_t cfg, input bit after_fire);
    logic [31:0] v;
    int frames_before, fires_before, fires_at_stop;
    frames_before = frames_checked;
    fires_before  = u_laser.fires;
    start_run();
    wait_tpl_job(1);
    if (after_fire) while (u_laser.fires == fires_before) @(negedge clk);
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    fires_at_stop = u_laser.fires - fires_before;
    u_apb.rd(MDT_ADDR_STATUS, v);
    $display("STOP after %0d fires of the frame, STATUS %08h", fires_at_stop, v);
    if (!v[MDT_STATUS_TPL_JOB]) dv_fail("template job over before the STOP completed");
    if (fires_at_stop >= int'(cfg.shots)) dv_fail("frame fully acquired before the STOP");
    stop_and_drain();
    if (frames_checked - frames_before != 1)
      dv_fail($sformatf(
              "%0d frames after a STOP during the first one", frames_checked - frames_before));
    if (u_laser.fires - fires_before != int'(cfg.shots))
      dv_fail(
          $sformatf(
          "%0d fires after a STOP in a frame of %0d shots", u_laser.fires - fires_before, cfg.shots
          ));
  endtask

  task automatic case_coded_stop();
    mdt_cfg_t cfg;
    int tpl[MDT_TPL_LEN];
    int jobs_before;
    cfg = coded_cfg(MDT_SIZE_2048);
    configure(cfg);
    ring_default(1024);
    enable_irqs();
    tpl_make(tpl, 64, 8000, 0, 64'd31);
    load_template(tpl);
    photons_default(cfg, 6.0, 200.0);
    code_follow(tpl, 64, cfg_binw_lsb(cfg));
    wait_tpl_job(0);
    job_watch = 1;

    // job and acquisition both in flight at the STOP
    stop_on_job(cfg, 1);

    // same settings: the spectrum is current
    jobs_before = job_edges;
    start_run();
    run_frames(2);
    stop_and_drain();
    if (job_edges != jobs_before)
      dv_fail($sformatf("%0d template jobs with a current spectrum", job_edges - jobs_before));

    // new size: STOP as soon as its job starts
    cfg.size = MDT_SIZE_512;
    configure(cfg);
    stop_on_job(cfg, 0);
    final_checks(frames_checked);
    check_irq(32'h3F);
    job_watch = 0;
    repeat (8) @(negedge clk);
    $display("template jobs: %0d seen on STATUS.TPL_JOB, %0d by the stale-spectrum rule",
             job_edges, spec_jobs);
    if (spec_jobs != 2 || job_edges != spec_jobs)
      dv_fail($sformatf("%0d template jobs seen, %0d required, 2 planned", job_edges, spec_jobs));
  endtask

  // Register limits and reset values of the new fields
  task automatic case_regs();
    bit err;
    u_apb.rd_check(MDT_ADDR_CFG_SFWD, SFWD_RESET, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_CFG_PK_MIN, MDT_RST_PKMIN, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_CFG_PK_SEP, MDT_RST_PKSEP, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_CFG_TDC_LAT, MDT_RST_LAT, 32'hFFFF_FFFF);

    u_apb.wr(MDT_ADDR_CFG_PK_SEP, 63);
    u_apb.rd_check(MDT_ADDR_CFG_PK_SEP, 63, 32'hFFFF_FFFF);
    u_apb.wr_err(MDT_ADDR_CFG_PK_SEP, 64);
    u_apb.wr_err(MDT_ADDR_CFG_PK_SEP, 0);
    u_apb.rd_check(MDT_ADDR_CFG_PK_SEP, 63, 32'hFFFF_FFFF);
    u_apb.wr(MDT_ADDR_CFG_PK_SEP, 1);
    u_apb.rd_check(MDT_ADDR_CFG_PK_SEP, 1, 32'hFFFF_FFFF);

    u_apb.wr(MDT_ADDR_CFG_TDC_LAT, TDC_LAT_MAX);
    u_apb.rd_check(MDT_ADDR_CFG_TDC_LAT, TDC_LAT_MAX, 32'hFFFF_FFFF);
    u_apb.wr_err(MDT_ADDR_CFG_TDC_LAT, TDC_LAT_MAX + 1);
    u_apb.wr_err(MDT_ADDR_CFG_TDC_LAT, 255);
    u_apb.rd_check(MDT_ADDR_CFG_TDC_LAT, TDC_LAT_MAX, 32'hFFFF_FFFF);
    u_apb.wr(MDT_ADDR_CFG_TDC_LAT, 0);
    u_apb.rd_check(MDT_ADDR_CFG_TDC_LAT, 0, 32'hFFFF_FFFF);

    u_apb.wr(MDT_ADDR_CFG_PK_MIN, 0);
    u_apb.rd_check(MDT_ADDR_CFG_PK_MIN, 0, 32'hFFFF_FFFF);
    u_apb.wr(MDT_ADDR_CFG_PK_MIN, 255);
    u_apb.rd_check(MDT_ADDR_CFG_PK_MIN, 255, 32'hFFFF_FFFF);
    u_apb.wr_err(MDT_ADDR_CFG_PK_MIN, 256);
    u_apb.rd_check(MDT_ADDR_CFG_PK_MIN, 255, 32'hFFFF_FFFF);
    u_apb.write(MDT_ADDR_CFG_PK_MIN, 32'h0000_1207, 4'b0001, err);
    if (err) dv_fail("PSLVERR on a byte write of CFG_PK_MIN");
    u_apb.rd_check(MDT_ADDR_CFG_PK_MIN, 7, 32'hFFFF_FFFF);

    u_apb.wr(MDT_ADDR_CFG_SFWD, 32'h5FF);
    u_apb.rd_check(MDT_ADDR_CFG_SFWD, 32'h5FF, 32'hFFFF_FFFF);
    u_apb.wr(MDT_ADDR_CFG_SFWD, 32'hFFF);
    u_apb.rd_check(MDT_ADDR_CFG_SFWD, 32'hFFF, 32'hFFFF_FFFF);
    u_apb.wr_err(MDT_ADDR_CFG_SFWD, 32'h1000);
    u_apb.rd_check(MDT_ADDR_CFG_SFWD, 32'hFFF, 32'hFFFF_FFFF);
    u_apb.write(MDT_ADDR_CFG_SFWD, 32'h0, 4'b0010, err);
    if (err) dv_fail("PSLVERR on a byte write of CFG_SCALE_FWD");
    u_apb.rd_check(MDT_ADDR_CFG_SFWD, 32'h0FF, 32'hFFFF_FFFF);

    // Requests queued together go out back to back, each access phase
    // followed directly by the next setup phase
    fork
      u_apb.rd_check(MDT_ADDR_ID, MDT_ID_VALUE, 32'hFFFF_FFFF);
      u_apb.rd_check(MDT_ADDR_CFG_PK_SEP, 1, 32'hFFFF_FFFF);
      u_apb.rd_check(MDT_ADDR_CFG_TDC_LAT, 0, 32'hFFFF_FFFF);
      u_apb.rd_check(MDT_ADDR_CFG_PK_MIN, 7, 32'hFFFF_FFFF);
      u_apb.rd_check(MDT_ADDR_CFG_SFWD, 32'h0FF, 32'hFFFF_FFFF);
    join

    do_reset(5);
    u_apb.rd_check(MDT_ADDR_CFG_SFWD, SFWD_RESET, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_CFG_PK_MIN, MDT_RST_PKMIN, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_CFG_PK_SEP, MDT_RST_PKSEP, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_CFG_TDC_LAT, MDT_RST_LAT, 32'hFFFF_FFFF);
    wait_sweep_done();
  endtask

  // ==========================================================================
  // Counter preload
  // ==========================================================================
  // A limit that no case can reach by counting (a shot ID or frame number
  // past 65,535, a statistic at 2^32 - 1) is approached by forcing the counter register
  // to a start value for one cycle. Real events then carry it across. The
  // hierarchical names are the only RTL detail the bench relies on.
  typedef enum int {
    PRELOAD_SHOT_ID,
    PRELOAD_FRAME,
    PRELOAD_STAT,
    PRELOAD_ACCEPTED,
    PRELOAD_DROPPED,
    PRELOAD_OOG,
    PRELOAD_STALL,
    PRELOAD_SAT
  } preload_t;

  logic [15:0] preload_shot_id = '0;
  logic [15:0] preload_frame = '0;
  logic [15:0] preload_stall = '0;
  logic [15:0] preload_sat          [2];
  logic [31:0] preload_stat         [7];
  logic [15:0] preload_accepted     [NC];
  logic [15:0] preload_dropped      [NC];
  logic [15:0] preload_oog          [NC];
  logic [NC-1:0] preload_accepted_on = '0;
  logic [NC-1:0] preload_dropped_on = '0;
  logic [NC-1:0] preload_oog_on = '0;
  preload_t    preload_armed        [$];
  int          preload_index        [$];

  for (genvar c = 0; c < NC; c++) begin : g_preload
    always @(preload_accepted_on[c])
      if (preload_accepted_on[c])
        force u_dut.u_tdc.g_chan[c].u_chan.tdc_accepted = preload_accepted[c];
      else release u_dut.u_tdc.g_chan[c].u_chan.tdc_accepted;
    always @(preload_dropped_on[c])
      if (preload_dropped_on[c]) force u_dut.u_tdc.g_chan[c].u_chan.tdc_dropped = preload_dropped[c];
      else release u_dut.u_tdc.g_chan[c].u_chan.tdc_dropped;
    always @(preload_oog_on[c])
      if (preload_oog_on[c]) force u_dut.u_tdc.g_chan[c].u_chan.tdc_out_of_gate = preload_oog[c];
      else release u_dut.u_tdc.g_chan[c].u_chan.tdc_out_of_gate;
  end

  task automatic preload_arm(input preload_t target, input int index, input logic [31:0] value);
    case (target)
      PRELOAD_SHOT_ID: preload_shot_id = value[15:0];
      PRELOAD_FRAME: preload_frame = value[15:0];
      PRELOAD_STALL: preload_stall = value[15:0];
      PRELOAD_SAT: preload_sat[index] = value[15:0];
      PRELOAD_STAT: preload_stat[index] = value;
      PRELOAD_ACCEPTED: preload_accepted[index] = value[15:0];
      PRELOAD_DROPPED: preload_dropped[index] = value[15:0];
      PRELOAD_OOG: preload_oog[index] = value[15:0];
      default: ;
    endcase
    preload_armed.push_back(target);
    preload_index.push_back(index);
  endtask

  task automatic preload_hold(input preload_t target, input int index, input bit on);
    case (target)
      PRELOAD_SHOT_ID:
      if (on) force u_dut.u_seq.seq_next_id = preload_shot_id;
      else release u_dut.u_seq.seq_next_id;
      PRELOAD_FRAME:
      if (on) force u_dut.u_sch.sch_frame_r = preload_frame;
      else release u_dut.u_sch.sch_frame_r;
      PRELOAD_STALL:
      if (on) force u_dut.u_seq.seq_stall_count = preload_stall;
      else release u_dut.u_seq.seq_stall_count;
      PRELOAD_SAT:
      case (index)
        0: if (on) force u_dut.u_sch.sch_sat_r[0] = preload_sat[0]; else release u_dut.u_sch.sch_sat_r[0];
        1: if (on) force u_dut.u_sch.sch_sat_r[1] = preload_sat[1]; else release u_dut.u_sch.sch_sat_r[1];
        default: dv_fail($sformatf("no histogram buffer %0d", index));
      endcase
      PRELOAD_STAT:
      case (index)
        0: if (on) force u_dut.u_reg.u_stat.g_stat[0].stat_count = preload_stat[0];
           else release u_dut.u_reg.u_stat.g_stat[0].stat_count;
        1: if (on) force u_dut.u_reg.u_stat.g_stat[1].stat_count = preload_stat[1];
           else release u_dut.u_reg.u_stat.g_stat[1].stat_count;
        2: if (on) force u_dut.u_reg.u_stat.g_stat[2].stat_count = preload_stat[2];
           else release u_dut.u_reg.u_stat.g_stat[2].stat_count;
        3: if (on) force u_dut.u_reg.u_stat.g_stat[3].stat_count = preload_stat[3];
           else release u_dut.u_reg.u_stat.g_stat[3].stat_count;
        4: if (on) force u_dut.u_reg.u_stat.g_stat[4].stat_count = preload_stat[4];
           else release u_dut.u_reg.u_stat.g_stat[4].stat_count;
        5: if (on) force u_dut.u_reg.u_stat.g_stat[5].stat_count = preload_stat[5];
           else release u_dut.u_reg.u_stat.g_stat[5].stat_count;
        6: if (on) force u_dut.u_reg.u_stat.g_stat[6].stat_count = preload_stat[6];
           else release u_dut.u_reg.u_stat.g_stat[6].stat_count;
        default: dv_fail($sformatf("no statistic %0d", index));
      endcase
      PRELOAD_ACCEPTED: preload_accepted_on[index] = on;
      PRELOAD_DROPPED: preload_dropped_on[index] = on;
      PRELOAD_OOG: preload_oog_on[index] = on;
      default: ;
    endcase
  endtask

  // Every armed register is forced from one falling edge to the next, so it
  // holds its start value over exactly one rising edge and keeps it after the
  // release until the design next writes it
  task automatic preload_apply();
    @(negedge clk);
    foreach (preload_armed[i]) preload_hold(preload_armed[i], preload_index[i], 1);
    @(negedge clk);
    foreach (preload_armed[i]) preload_hold(preload_armed[i], preload_index[i], 0);
    preload_armed.delete();
    preload_index.delete();
  endtask

  `include "tb_mdt_top_regress.svh"
  `include "tb_mdt_top_ports.svh"
  `include "tb_mdt_top_ports_ext.svh"
  `include "tb_mdt_top_reset.svh"

  // ==========================================================================
  // Main
  // ==========================================================================
  event case_go;
  bit   case_done = 0;
  int   rand_size;
  bit   rand_first;
  bit   rand_coded;
  int   rand_frames;

  // Assertions from the second edge in reset. A synchronizer output that
  // starts low gives the reset stages of the units no falling edge, so the
  // units clear their random start values only on the first rising edge.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    #1 $asserton;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pulse_multi_2048";
    u_wd.set_limit(3000000, {"case ", test_name});

    // reset asserted by an edge, as the asynchronous reset expects
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    u_apb.rd_check(MDT_ADDR_ID, MDT_ID_VALUE, 32'hFFFF_FFFF);
    wait_sweep_done();
    rand_size   = dv_contains(test_name, "2048") ? MDT_SIZE_2048 : MDT_SIZE_512;
    rand_first  = dv_contains(test_name, "first");
    rand_coded  = dv_contains(test_name, "coded");
    rand_frames = (rand_size == MDT_SIZE_2048) ? (rand_coded ? 3 : 4) : (rand_coded ? 4 : 6);
    ->case_go;
    wait (case_done);
    dv_case_end();
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    @(case_go);
    if (test_name == "pulse_multi_2048" || test_name == "pulse_multi_512" || test_name == "pulse_first_2048" || test_name == "pulse_first_512" || test_name == "coded_2048" || test_name == "coded_512") begin
      case_random(rand_size, rand_first, rand_coded, rand_frames, MDT_RST_PKMIN, 1);
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "pulse_first_2048_floor_off") begin
      case_random(MDT_SIZE_2048, 1, 0, 3, 0, 0);
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    case (test_name)
      "coded_auto_2048_first": case_coded_low(MDT_SIZE_2048, 1, 1, 400, 2, 64, 12000, -12000);
      "coded_auto_1024_multi": case_coded_low(MDT_SIZE_1024, 0, 1, 400, 2, 64, 20000, 0);
      "coded_auto_512_first": case_coded_low(MDT_SIZE_512, 1, 1, 400, 3, 32, 1, 0);
      "coded_auto_256_multi": case_coded_low(MDT_SIZE_256, 0, 1, 400, 3, 32, 32767, -32768);
      "coded_auto_1024_graded": case_coded_low(MDT_SIZE_1024, 0, 1, 400, 2, 64, -1, 0);
      "coded_mask_2048_multi": case_coded_low(MDT_SIZE_2048, 0, 0, 100, 2, 64, 8000, 0);
      "coded_mask_1024_first": case_coded_low(MDT_SIZE_1024, 1, 0, 100, 2, 64, 8000, 0);
      "coded_mask_512_multi": case_coded_low(MDT_SIZE_512, 0, 0, 100, 3, 32, 8000, 0);
      "coded_mask_256_first": case_coded_low(MDT_SIZE_256, 1, 0, 100, 3, 32, 8000, 0);
      "coded_zs_256_multi": case_coded_zs(MDT_SIZE_256, 0, 3, 32, 32767);
      "coded_zs_256_first": case_coded_zs(MDT_SIZE_256, 1, 3, 32, 1);
      "coded_zs_512_multi": case_coded_zs(MDT_SIZE_512, 0, 3, 32, 8000);
      "coded_zs_512_first": case_coded_zs(MDT_SIZE_512, 1, 3, 64, 20000);
      "coded_zs_1024_multi": case_coded_zs(MDT_SIZE_1024, 0, 2, 64, 12000);
      "coded_zs_1024_first": case_coded_zs(MDT_SIZE_1024, 1, 2, 32, 100);
      "coded_zs_2048_multi": case_coded_zs(MDT_SIZE_2048, 0, 2, 64, 16384);
      "coded_zs_2048_first": case_coded_zs(MDT_SIZE_2048, 1, 2, 64, 32767);
      default: ;
    endcase
    if (dv_contains(test_name, "coded_auto_") || dv_contains(test_name, "coded_mask_") ||
        dv_contains(test_name, "coded_zs_"))
      case_done = 1;
  end

  initial begin
    @(case_go);
    case (test_name)
      "coded_mixed_2048": case_coded_mixed();
      "coded_switch_512": case_coded_switch();
      "coded_first_used_512": case_coded_first_used();
      "tpl_busy_1024": case_tpl_busy();
      "coded_stop_2048": case_coded_stop();
      "regs_limits": case_regs();
      default: ;
    endcase
    if (test_name inside {"coded_mixed_2048", "coded_switch_512", "coded_first_used_512",
                          "tpl_busy_1024", "coded_stop_2048", "regs_limits"})
      case_done = 1;
  end

  initial begin
    @(case_go);
    case (test_name)
      "long_random": case_long_random();
      "regs_map": case_regs_map();
      "reset_alone": case_reset_alone();
      "reset_traffic": case_reset_traffic();
      "reset_first_cycle": case_reset_first_cycle();
      "tdc_overflow": case_tdc_overflow();
      "tdc_distinct_rate": case_tdc_distinct_rate();
      "regs_back_to_back": case_regs_back_to_back();
      "ring_write_frame_end": case_ring_write_frame_end();
      default: ;
    endcase
    if (test_name inside {"long_random", "regs_map", "reset_alone", "reset_traffic",
                          "reset_first_cycle", "tdc_overflow", "tdc_distinct_rate",
                          "regs_back_to_back", "ring_write_frame_end"})
      case_done = 1;
  end

  initial begin
    @(case_go);
    if (test_name == "rate_burst") begin
      case_rate();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "dark_last_2048" || test_name == "dark_last_512") begin
      case_dark_last(test_name == "dark_last_2048" ? MDT_SIZE_2048 : MDT_SIZE_512);
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "foreign_late_2048" || test_name == "foreign_late_512") begin
      case_foreign_late(test_name == "foreign_late_2048" ? MDT_SIZE_2048 : MDT_SIZE_512);
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "mode_switch") begin
      case_mode_switch();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "stop") begin
      case_stop();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "reset_mid") begin
      case_reset_mid();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "corners_multi" || test_name == "corners_first") begin
      case_corners(test_name == "corners_first");
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "ring_full") begin
      case_ring_full();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "coded_short") begin
      case_coded_short();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "no_template") begin
      case_no_template();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "axi_error") begin
      case_axi_error();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "dark_tail_512") begin
      case_dark_tail();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "pileup") begin
      case_pileup();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "saturate_coded") begin
      case_saturate_coded();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "shot_timeout") begin
      case_shot_timeout();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (spec_case_known(test_name)) begin
      spec_case_run(test_name);
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (wrap_case_known(test_name)) begin
      wrap_case_run(test_name);
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (port_case_known(test_name)) begin
      port_case_run(test_name);
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (!(test_name inside {
                            "pulse_multi_2048",
                            "pulse_multi_512",
                            "pulse_first_2048",
                            "pulse_first_512",
                            "coded_2048",
                            "coded_512",
                            "rate_burst",
                            "dark_last_2048",
                            "dark_last_512",
                            "foreign_late_2048",
                            "foreign_late_512",
                            "mode_switch",
                            "stop",
                            "reset_mid",
                            "corners_multi",
                            "corners_first",
                            "ring_full",
                            "coded_short",
                            "no_template",
                            "axi_error",
                            "shot_timeout",
                            "pileup",
                            "saturate_coded",
                            "dark_tail_512",
                            "pulse_first_2048_floor_off",
                            "coded_auto_2048_first",
                            "coded_auto_1024_multi",
                            "coded_auto_512_first",
                            "coded_auto_256_multi",
                            "coded_auto_1024_graded",
                            "coded_mask_2048_multi",
                            "coded_mask_1024_first",
                            "coded_mask_512_multi",
                            "coded_mask_256_first",
                            "coded_zs_256_multi",
                            "coded_zs_256_first",
                            "coded_zs_512_multi",
                            "coded_zs_512_first",
                            "coded_zs_1024_multi",
                            "coded_zs_1024_first",
                            "coded_zs_2048_multi",
                            "coded_zs_2048_first",
                            "coded_mixed_2048",
                            "coded_switch_512",
                            "coded_first_used_512",
                            "tpl_busy_1024",
                            "coded_stop_2048",
                            "regs_limits",
                            "long_random",
                            "regs_map",
                            "reset_alone",
                            "reset_traffic",
                            "reset_first_cycle",
                            "tdc_overflow",
                            "tdc_distinct_rate",
                            "regs_back_to_back",
                            "ring_write_frame_end"}) && !spec_case_known(test_name) &&
        !wrap_case_known(test_name) && !port_case_known(test_name))
      dv_fail({"unknown case ", test_name});
  end

endmodule
