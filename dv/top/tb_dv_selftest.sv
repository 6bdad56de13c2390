// ============================================================================
// tb_dv_selftest.sv : self-test of the models, checkers and BFMs
// ============================================================================

`timescale 1ns / 1ps

module tb_dv_selftest;

  import mdt_dv_pkg::*;

  // repository root, set by the build
  localparam string DV_ROOT = `MDT_DV_ROOT;

  localparam NC = 16;

  // ==========================================================================
  // Clock, reset, ports
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  logic             laser_fire = 1'b0;
  logic [      7:0] laser_dither = 8'd0;
  logic [     15:0] laser_shot_id = 16'd0;
  wire  [   NC-1:0] tdc_valid;
  wire  [NC*16-1:0] tdc_time;
  wire  [   NC-1:0] tdc_last;
  wire              shot_go;
  wire  [     31:0] shot_cycle;
  wire  [      7:0] shot_dither;
  wire  [     15:0] shot_id;

  wire  [     11:0] paddr;
  wire psel, penable, pwrite;
  wire  [31:0] pwdata;
  wire  [ 3:0] pstrb;
  wire  [ 2:0] pprot;
  logic [31:0] prdata = 32'h0;
  logic        pready = 1'b0;
  logic        pslverr = 1'b0;

  logic        awvalid = 1'b0;
  wire         awready;
  logic [ 3:0] awid = 4'h0;
  logic [31:0] awaddr = 32'h0;
  logic [ 7:0] awlen = 8'h0;
  logic [ 2:0] awsize = 3'd3;
  logic [ 1:0] awburst = 2'b01;
  logic        wvalid = 1'b0;
  wire         wready;
  logic [63:0] wdata = 64'h0;
  logic [ 7:0] wstrb = 8'hFF;
  logic        wlast = 1'b0;
  wire         bvalid;
  logic        bready;
  wire  [ 3:0] bid;
  wire  [ 1:0] bresp;

  // ==========================================================================
  // Models under test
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
      .tdc_valid  (tdc_valid),
      .tdc_time   (tdc_time),
      .tdc_last   (tdc_last)
  );

  mdt_tdc_contract_chk #(
      .NC(NC)
  ) u_contract (
      .clk         (clk),
      .laser_fire  (laser_fire),
      .laser_dither(laser_dither),
      .tdc_valid   (tdc_valid),
      .tdc_time    (tdc_time),
      .tdc_last    (tdc_last)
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
      .awlock  (1'b0),
      .awcache (4'h0),
      .awprot  (3'h0),
      .awqos   (4'h0),
      .awregion(4'h0),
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

  mdt_ref_pkg::mdt_ref_model model = new();
  mdt_latency_mon u_lat ();
  mdt_watchdog u_wd (.clk(clk));

  `include "mdt_ring_reader.svh"

  // ==========================================================================
  // APB completer stand-in: plain registers, RING_HEAD from the test
  // ==========================================================================
  logic [31:0] regs               [0:1023];
  int          apb_waits = 0;
  int          apb_waited = 0;
  int          slave_head = 0;
  bit          ready_in_reset = 0;
  int          apb_joins = 0;
  logic        apb_done_before = 1'b0;

  // setup phases right after a completed access phase, seen on the wires
  always @(posedge clk) begin
    if (apb_done_before && psel && !penable) apb_joins++;
    apb_done_before <= psel && penable && pready;
  end

  always @(posedge clk) begin
    if (psel && penable && pready) begin
      if (pwrite) begin
        if (paddr == 12'hFFC) begin
        end else
          for (int k = 0; k < 4; k++) if (pstrb[k]) regs[paddr[11:2]][8*k+:8] <= pwdata[8*k+:8];
      end
    end
  end

  always @(negedge clk) begin
    pready  <= ready_in_reset ? 1'b1 : rst_n;
    pslverr <= 1'b0;
    if (psel && rst_n) begin
      prdata  <= (paddr == MDT_ADDR_RING_HEAD) ? slave_head : regs[paddr[11:2]];
      pslverr <= (paddr == 12'hFFC);
      if (!penable) apb_waited = 0;
      if (apb_waited < apb_waits) begin
        pready <= 1'b0;
        apb_waited++;
      end
    end
  end

  // ==========================================================================
  // Laser stand-in: fires on period once every channel gave last-of-shot
  // ==========================================================================
  logic [  15:0] stand_lfsr;
  logic [  15:0] stand_id = 16'd0;
  logic [NC-1:0] stand_last;

  always @(posedge clk) stand_last <= stand_last | tdc_last;

  task automatic fire_shots(input int count, input int period, input bit dither_on,
                            input logic [NC-1:0] wait_mask);
    int since;
    for (int s = 0; s < count; s++) begin
      since = 0;
      while (since < period || ((stand_last | tdc_last) & wait_mask) != wait_mask) begin
        @(negedge clk);
        since++;
      end
      laser_fire    <= 1'b1;
      laser_dither  <= dither_on ? stand_lfsr[7:0] : 8'd0;
      laser_shot_id <= stand_id;
      stand_lfsr = lfsr_next(stand_lfsr);
      stand_id   = stand_id + 16'd1;
      @(negedge clk);
      laser_fire <= 1'b0;
      stand_last = '0;
    end
    repeat (3) @(negedge clk);
    while (!u_tdc.idle()) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // ==========================================================================
  // AXI requester stand-in
  // ==========================================================================
  int b_seen = 0;
  int b_errors = 0;

  always @(posedge clk) begin
    if (bvalid && bready) begin
      b_seen++;
      if (bresp != 2'b00) b_errors++;
    end
  end

  mdt_rng ready_rng = new(64'd5);

  // Stand-in outputs change on the falling edge with blocking assignments,
  // as the BFMs do.
  int ready_pick;

  always @(negedge clk) begin
    ready_pick = ready_rng.below(4);
    bready     = (ready_pick != 0);
  end

  task automatic axi_write(input logic [31:0] addr, input int beats, input logic [63:0] seed,
                           input bit bad_last);
    @(negedge clk);
    awvalid <= 1'b1;
    awaddr  <= addr;
    awlen   <= beats - 1;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid <= 1'b0;
    for (int i = 0; i < beats; i++) begin
      wvalid <= 1'b1;
      wdata  <= seed + i;
      wlast  <= bad_last ? (i == 0) : (i == beats - 1);
      do @(posedge clk); while (!wready);
      @(negedge clk);
    end
    wvalid <= 1'b0;
    wlast  <= 1'b0;
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  string test_name;
  int    errors = 0;

  task automatic expect_fail_end(input string what);
    if (expect_hits == 0) dv_fail($sformatf("check '%s' did not fire", what));
    $display("check fired as expected: %s (%0d)", what, expect_hits);
    expect_fail = "";
    expect_hits = 0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Random photon model through the contract checker
  // --------------------------------------------------------------------------
  task automatic case_tdc_random();
    mdt_cfg_t cfg;
    int peak_bin, best;
    int lines;
    string path;
    path = "stim_tdc_random.txt";
    u_tdc.open_stim(path);
    u_tdc.rng.seed(64'd42);
    u_tdc.lat_max   = 16;
    u_tdc.range_lsb = 40000;
    u_tdc.dead_lsb  = 60;
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c] = 4.0;
      u_tdc.echo_mean[c][0] = 0.8;
      u_tdc.echo_pos[c][0] = 1500 + 60 * c;
      u_tdc.echo_sigma[c][0] = 3.0;
      u_tdc.echo_mean[c][1] = 0.3;
      u_tdc.echo_pos[c][1] = 2200 + 20 * c;
    end
    u_tdc.foreign_prob = 0.3;
    u_tdc.foreign_mean = 2.0;
    u_contract.lat_max = 16;
    u_laser.period = 480;
    u_laser.dither_check = 2;
    u_laser.seed_lfsr(16'hACE1);
    stand_lfsr = 16'hACE1;
    fire_shots(300, 480, 1, '1);
    u_tdc.close_stim();

    for (int c = 0; c < NC; c++) begin
      if (u_tdc.driven[c] < 300)
        dv_fail($sformatf("ch%0d drove only %0d events", c, u_tdc.driven[c]));
      if (u_tdc.aborted[c] != 0) dv_fail($sformatf("ch%0d aborted events", c));
    end
    if (u_contract.shots != 300 || u_contract.lasts != 300 * NC)
      dv_fail($sformatf("%0d shots, %0d last-of-shot", u_contract.shots, u_contract.lasts));
    if (u_laser.fires != 300) dv_fail("laser model missed fires");
    if (u_laser.min_gap < 480) dv_fail("stand-in fired below the period");

    // stimulus file holds every shot, event and lone last
    begin
      int fd, code, n_ev, n_last, n_shot, a, b, d, e, f;
      string kind;
      fd = $fopen(path, "r");
      if (fd == 0) dv_fail("stimulus file missing");
      n_ev   = 0;
      n_last = 0;
      n_shot = 0;
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%s", kind);
        if (code != 1) break;
        if (kind == "EV") begin
          code = $fscanf(fd, "%d %d %d %d %d", a, b, d, e, f);
          n_ev++;
        end else if (kind == "LAST") begin
          code = $fscanf(fd, "%d %d %d", a, b, d);
          n_last++;
        end else if (kind == "SHOT") begin
          code = $fscanf(fd, "%d %d %d", a, b, d);
          n_shot++;
        end else dv_fail($sformatf("unparsed stimulus line kind %s", kind));
      end
      $fclose(fd);
      lines = 0;
      for (int c = 0; c < NC; c++) lines += u_tdc.driven[c];
      if (n_ev != lines || n_shot != 300 || n_ev + n_last != u_tdc.driven_q.size())
        dv_fail($sformatf("stimulus file: %0d events, %0d lasts, %0d shots", n_ev, n_last, n_shot));
    end

    // the model's histogram peaks where the echo was placed
    cfg = cfg_default();
    cfg.size = MDT_SIZE_2048;
    cfg.binw = MDT_BINW_2;
    cfg.gate = 1000;
    cfg.shots = 300;
    cfg.lat = 16;
    cfg.mode = 3'b000;
    model.frame_begin(cfg, 0, 0);
    foreach (u_tdc.shots_q[i]) model.add_shot(u_tdc.shots_q[i]);
    foreach (u_tdc.driven_q[i]) model.add_event(u_tdc.driven_q[i]);
    model.frame_end();
    for (int c = 0; c < NC; c++) begin
      best = 0;
      peak_bin = 0;
      for (int b = 0; b < 2048; b++)
      if (model.hist[c][b] > best) begin
        best = model.hist[c][b];
        peak_bin = b;
      end
      if (peak_bin < (1500 + 60 * c - 1000) / 2 - 4 || peak_bin > (1500 + 60 * c - 1000) / 2 + 6)
        dv_fail($sformatf("ch%0d histogram peak at bin %0d", c, peak_bin));
      if (model.total_hist(c) != model.accepted[c]) dv_fail("model histogram total");
      if (model.oog[c] == 0) dv_fail("no out-of-gate events generated");
    end
    $display("tdc_random: %0d events driven, %0d lost in the TDC, accepted ch0 %0d", lines,
             u_tdc.lost[0], model.accepted[0]);
  endtask

  // --------------------------------------------------------------------------
  // Rate limit under heavy light
  // --------------------------------------------------------------------------
  task automatic case_tdc_rate();
    int total;
    u_tdc.rng.seed(64'd7);
    u_tdc.range_lsb = 20000;
    u_tdc.lat_max = 40;
    u_contract.lat_max = 40;
    u_contract.check_rate = 1;
    for (int c = 0; c < NC; c++) u_tdc.ambient[c] = 200.0;
    stand_lfsr = 16'h1;
    u_laser.period = 300;
    u_laser.dither_check = 0;
    fire_shots(20, 300, 1, '1);
    total = 0;
    for (int c = 0; c < NC; c++) total += u_tdc.driven[c];
    // about 230 cycles of photons per shot at one event per 4 cycles
    if (total < 20 * NC * 45) dv_fail($sformatf("rate case drove only %0d events", total));
    if (u_tdc.lost[0] == 0) dv_fail("rate case never limited the channel");

    // a stream above the rate must be caught
    u_tdc.rate_limit = 0;
    expect_fail = "above one event per 4 cycles";
    fire_shots(2, 300, 1, '1);
    expect_fail_end("rate");
    u_tdc.rate_limit = 1;
  endtask

  // --------------------------------------------------------------------------
  // Directed corner shots through the model
  // --------------------------------------------------------------------------
  task automatic case_tdc_directed();
    mdt_cfg_t cfg;
    int n, w, g, burst_ts, burst_bin;
    cfg = cfg_default();
    cfg.size = MDT_SIZE_512;
    cfg.binw = MDT_BINW_4;
    cfg.gate = 500;
    cfg.shots = 6;
    cfg.lat = 20;
    cfg.chen = 16'hFFFF;
    n = 512;
    w = 4;
    g = 500;
    burst_ts = g + 4 * 77 + 1;
    burst_bin = 77;
    u_tdc.directed = 1;
    u_tdc.lat_max = 20;
    u_tdc.range_lsb = 65535;
    u_tdc.last_mode = 1;
    u_contract.lat_max = 20;
    for (int c = 0; c < NC; c++) begin
      u_tdc.add_directed(0, c, g, 2);
      u_tdc.add_directed(1, c, g + n * w - 1, 2);
      u_tdc.add_directed(2, c, g - 1, 2);
      u_tdc.add_directed(2, c, g + n * w, 3);
      for (int k = 0; k < 4; k++) u_tdc.add_directed(3, c, burst_ts, 1);
      u_tdc.add_directed(4, c, g + 8, 2);
      u_tdc.add_directed(4, c, g + 9, 2);
    end
    u_tdc.add_directed(5, 3, 65000, 5);
    u_tdc.open_stim("stim_tdc_directed.txt");
    stand_lfsr = 16'h0;
    u_laser.period = 700;
    u_laser.dither_check = 1;
    u_tdc.driven_q.delete();
    u_tdc.shots_q.delete();
    fire_shots(6, 700, 0, '1);
    u_tdc.close_stim();

    // burst of 4 in back-to-back cycles
    begin
      int first, got;
      first = -1;
      got   = 0;
      foreach (u_tdc.driven_q[i]) begin
        if (u_tdc.driven_q[i].valid && u_tdc.driven_q[i].chan == 0 &&
            u_tdc.driven_q[i].ts == burst_ts) begin
          if (first < 0) first = u_tdc.driven_q[i].rel;
          if (u_tdc.driven_q[i].rel != first + got) dv_fail("burst not back to back");
          got++;
        end
      end
      if (got != 4 || first != (burst_ts / 100) + 1)
        dv_fail($sformatf("burst: %0d events at %0d", got, first));
    end

    for (int mode = 0; mode < 2; mode++) begin
      cfg.mode = (mode == 1) ? 3'b010 : 3'b000;
      model.frame_begin(cfg, 0, 0);
      foreach (u_tdc.shots_q[i]) model.add_shot(u_tdc.shots_q[i]);
      foreach (u_tdc.driven_q[i]) model.add_event(u_tdc.driven_q[i]);
      model.frame_end();
      for (int c = 0; c < NC; c++) begin
        int exp_burst;
        exp_burst = (mode == 1) ? 1 : 4;
        if (model.hist[c][0] != 1 || model.hist[c][n-1] != 1 ||
            model.hist[c][burst_bin] != exp_burst || model.hist[c][2] != ((mode == 1) ? 1 : 2))
          dv_fail($sformatf(
                  "mode %0d ch%0d: directed histogram %0d %0d %0d %0d",
                  mode,
                  c,
                  model.hist[c][0],
                  model.hist[c][n-1],
                  model.hist[c][burst_bin],
                  model.hist[c][2]
                  ));
        // the late photon on channel 3 comes after the close and never counts
        if (model.oog[c] != ((mode == 1) ? 0 : 1))
          dv_fail($sformatf("mode %0d ch%0d: out of gate %0d", mode, c, model.oog[c]));
        if (model.early[c] != ((mode == 1) ? 1 : 0))
          dv_fail($sformatf("mode %0d ch%0d: early %0d", mode, c, model.early[c]));
        if (model.accepted[c] != ((mode == 1) ? 4 : 8)) dv_fail("directed accepted count");
      end
    end
    u_tdc.directed = 0;
    u_tdc.clear_directed();
  endtask

  // --------------------------------------------------------------------------
  // Checker negatives: latency window, missing last-of-shot
  // --------------------------------------------------------------------------
  task automatic case_tdc_negative();
    u_tdc.rng.seed(64'd99);
    for (int c = 0; c < NC; c++) u_tdc.ambient[c] = 3.0;
    u_tdc.range_lsb = 10000;
    u_tdc.lat_max = 16;
    u_contract.lat_max = 16;
    stand_lfsr = 16'h5;
    u_laser.dither_check = 0;
    u_laser.period = 200;

    u_tdc.lat_max = 30;
    u_tdc.lat_min = 20;
    expect_fail = "latency limit";
    fire_shots(3, 200, 1, '1);
    expect_fail_end("event latency window");
    u_tdc.lat_max = 16;
    u_tdc.lat_min = 1;

    u_tdc.silent = 16'h0010;
    u_laser.no_last_ok = 16'h0010;
    expect_fail = "fire with shots still open";
    fire_shots(2, 200, 1, 16'hFFEF);
    expect_fail_end("missing last-of-shot");
    u_contract.silent_ok = 16'h0010;
    u_laser.no_last_ok = 16'h0000;
    expect_fail = "fire before last-of-shot";
    fire_shots(2, 200, 1, 16'hFFEF);
    expect_fail_end("laser model last-of-shot gate");
    u_tdc.silent = 16'h0;

    // channel 4 was silent in the shot before
    stand_last = '1;
    u_laser.no_last_ok = 16'h0010;
    expect_fail = "fire spacing";
    fire_shots(2, 100, 1, '1);
    expect_fail_end("laser spacing");
  endtask

  // --------------------------------------------------------------------------
  // APB tasks against the register stand-in
  // --------------------------------------------------------------------------
  task automatic case_apb();
    logic [31:0] data;
    bit err;
    u_apb.wr(12'h020, 32'h1234_5678);
    u_apb.rd_check(12'h020, 32'h1234_5678, 32'hFFFF_FFFF);
    u_apb.write(12'h020, 32'hAABB_CCDD, 4'b0101, err);
    if (err) dv_fail("unexpected PSLVERR");
    u_apb.rd_check(12'h020, 32'h12BB_56DD, 32'hFFFF_FFFF);
    u_apb.write(12'h020, 32'h0, 4'b0000, err);
    u_apb.rd_check(12'h020, 32'h12BB_56DD, 32'hFFFF_FFFF);
    u_apb.wr_err(12'hFFC, 32'h1);
    u_apb.read(12'hFFC, data, err);
    if (!err) dv_fail("PSLVERR not returned on read");
    if (u_apb.transfers != 8 || u_apb.waits != 0) dv_fail("APB transfer count");

    apb_waits   = 2;
    expect_fail = "wait state on zero-wait";
    u_apb.rd(12'h020, data);
    expect_fail_end("zero wait");
    u_apb.zero_wait = 0;
    u_apb.rd_check(12'h020, 32'h12BB_56DD, 32'hFFFF_FFFF);
    u_apb.zero_wait = 1;
    apb_waits = 0;

    // Back-to-back mode: each call's setup phase follows the previous access
    // phase, and a read sees the write before it
    begin
      int joins_before, joined_before, first;
      joins_before  = apb_joins;
      joined_before = u_apb.joined;
      first         = u_apb.issued;
      u_apb.wr(12'h024, 32'h0000_0001);
      u_apb.rd_check(12'h024, 32'h0000_0001, 32'hFFFF_FFFF);
      if (apb_joins != joins_before || u_apb.joined != joined_before ||
          u_apb.joined_run(first, 2))
        dv_fail("idle cycle missing between two calls in the default mode");
      first = u_apb.issued;
      u_apb.back_to_back = 1;
      u_apb.wr(12'h024, 32'h5555_AAAA);
      u_apb.rd_check(12'h024, 32'h5555_AAAA, 32'hFFFF_FFFF);
      u_apb.wr_err(12'hFFC, 32'h1);
      u_apb.write(12'h024, 32'hFFFF_FFFF, 4'b1000, err);
      u_apb.rd_check(12'h024, 32'hFF55_AAAA, 32'hFFFF_FFFF);
      u_apb.back_to_back = 0;
      if (err) dv_fail("unexpected PSLVERR back to back");
      if (apb_joins - joins_before != 4 || u_apb.joined - joined_before != 4 ||
          !u_apb.joined_run(first, 5))
        dv_fail($sformatf("%0d transfers joined on the wires and %0d by the model, 4 expected",
                          apb_joins - joins_before, u_apb.joined - joined_before));
    end

    ready_in_reset = 1;
    expect_fail = "PREADY high in reset";
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expect_fail_end("PREADY in reset");
    ready_in_reset = 0;
    repeat (2) @(negedge clk);

    // access in the first cycle after reset
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        @(negedge clk);
        u_apb.rd_check(12'h020, 32'h12BB_56DD, 32'hFFFF_FFFF);
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // AXI memory: bursts, stalls, errors, protocol negatives
  // --------------------------------------------------------------------------
  task automatic case_axi_mem();
    int sent;
    u_mem.aw_stall_pct = 40;
    u_mem.w_stall_pct = 40;
    u_mem.b_delay_max = 12;
    u_mem.ring_base = 32'h8000_0F00;
    u_mem.ring_size = 64;
    u_mem.err_next = 2;
    sent = 0;
    for (int slot = 0; slot < 64;) begin
      int recs;
      recs = ready_rng.below(8);
      recs = recs + 1;
      if (slot + recs > 64) recs = 64 - slot;
      // 4 KB boundary at slot 16 of this ring
      if (slot < 16 && slot + recs > 16) recs = 16 - slot;
      axi_write(32'h8000_0F00 + slot * 16, recs * 2, 64'h1000 * slot, 0);
      slot += recs;
      sent++;
    end
    repeat (40) @(negedge clk);
    if (b_seen != sent || b_errors != 2 || u_mem.outstanding != 0)
      dv_fail($sformatf("%0d bursts, %0d responses, %0d errors", sent, b_seen, b_errors));
    for (int slot = 0; slot < 64; slot++) begin
      if (!u_mem.slot_unread[slot]) dv_fail("slot not marked written");
    end
    begin
      logic [63:0] v;
      v = u_mem.peek(32'h8000_0F00 + 16 * 16);
      if (v != 64'h10000) dv_fail($sformatf("memory word %h", v));
    end

    expect_fail = "overwritten before firmware read";
    axi_write(32'h8000_0F00, 2, 64'h0, 0);
    expect_fail_end("ring overwrite");
    for (int slot = 0; slot < 64; slot++) u_mem.release_slot(slot);

    expect_fail = "crosses 4 KB";
    axi_write(32'h8000_0FF0, 4, 64'h0, 0);
    expect_fail_end("4 KB crossing");

    expect_fail = "WLAST";
    axi_write(32'h8000_1000, 4, 64'h0, 1);
    expect_fail_end("WLAST");

    expect_fail = "outside the ring";
    axi_write(32'h8000_0E00, 2, 64'h0, 0);
    expect_fail_end("ring bounds");
    repeat (40) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Ring extraction like firmware
  // --------------------------------------------------------------------------
  task automatic case_ring();
    int got, slot, total;
    logic [127:0] written[$];
    ring_base_q = 32'h0010_0000;
    ring_size_q = 8;
    ring_tail = 0;
    u_mem.ring_base = ring_base_q;
    u_mem.ring_size = 8;
    u_mem.b_delay_max = 5;
    slot = 0;
    total = 0;
    for (int round = 0; round < 6; round++) begin
      // writer keeps one slot free
      for (int k = 0; k < 5; k++) begin
        logic [127:0] rec;
        rec = {32'(round), 32'(k), 64'(slot) + 64'h0000_0001_0000_0000};
        axi_write(ring_base_q + slot * 16, 2, rec[63:0], 0);
        written.push_back({rec[63:0] + 64'd1, rec[63:0]});
        slot = (slot + 1) % 8;
      end
      repeat (30) @(negedge clk);
      slave_head = slot;
      ring_poll(got);
      total += got;
      if (got != 5) dv_fail($sformatf("ring poll got %0d records", got));
    end
    if (ring_recs.size() != 30 || total != 30) dv_fail("ring record count");
    foreach (ring_recs[i])
      if (ring_recs[i] != written[i])
        dv_fail($sformatf("ring record %0d is %h, wrote %h", i, ring_recs[i], written[i]));
    if (regs[MDT_ADDR_RING_TAIL>>2] != slot) dv_fail("RING_TAIL not written back");

    slave_head  = (slot + 1) % 8;
    expect_fail = "before its write response";
    ring_poll(got);
    expect_fail_end("head ahead of responses");
  endtask

  // --------------------------------------------------------------------------
  // Reference model on a handmade frame
  // --------------------------------------------------------------------------
  task automatic add_hand_event(input int chan, input int shot, input int ts, input int rel);
    mdt_evt_t ev;
    ev.valid = 1'b1;
    ev.last  = 1'b0;
    ev.chan  = chan[3:0];
    ev.shot  = shot[15:0];
    ev.ts    = ts[15:0];
    ev.rel   = rel;
    ev.cycle = 1000 * shot + rel;
    model.add_event(ev);
  endtask

  task automatic case_model_frame();
    mdt_cfg_t cfg;
    mdt_shot_t shot;
    logic [127:0] recs[$];
    logic [127:0] frame_rec;
    int close_cyc;

    // PULSE, MULTI_EVENT, 256 bins of 2 LSB from 300
    cfg = cfg_default();
    cfg.size = MDT_SIZE_256;
    cfg.binw = MDT_BINW_2;
    cfg.gate = 300;
    cfg.shots = 4;
    cfg.lat = 10;
    cfg.chen = 16'h0005;
    cfg.fshift = 2;
    cfg.pkmin = 0;
    for (int j = 0; j < 16; j++) cfg = cfg_with_coef(cfg, j, (j < 4) ? 100 : ((j == 15) ? -7 : 0));
    model.frame_begin(cfg, 6, 24);
    for (int s = 0; s < 4; s++) begin
      shot.id = 24 + s;
      shot.dither = 8'(s * 50);
      shot.cycle = 1000 * s;
      model.add_shot(shot);
    end
    // close at 10 + ceil((8d + 300 + 512) / 100): shot 0 -> 19, shot 3 -> 31
    close_cyc = cfg_close_cycles(cfg, 150);
    if (close_cyc != 31 || cfg_close_cycles(cfg, 0) != 19) dv_fail("close cycle arithmetic");
    add_hand_event(0, 24, 300, 4);  // bin 0
    add_hand_event(0, 24, 301, 5);  // bin 0
    add_hand_event(0, 25, 811, 9);  // bin 255
    add_hand_event(0, 25, 812, 12);  // out of gate
    add_hand_event(0, 26, 299, 3);  // before the gate
    add_hand_event(0, 27, 400, 7);  // bin 50
    add_hand_event(0, 27, 900, 31);  // last cycle of the shot, out of gate
    add_hand_event(0, 27, 400, 32);  // after the close
    add_hand_event(1, 24, 400, 7);  // disabled channel
    add_hand_event(2, 28, 400, 7);  // shot of the next frame
    for (int k = 0; k < 4100; k++) add_hand_event(2, 26, 340, 20);  // bin 20 saturates
    model.frame_end();
    if (model.hist[0][0] != 2 || model.hist[0][255] != 1 || model.hist[0][50] != 1 ||
        model.accepted[0] != 4 || model.oog[0] != 2 || model.early[0] != 0 ||
        model.accepted[1] != 0 || model.hist[2][20] != 4095 || model.accepted[2] != 4100 ||
        model.sat_bins != 1 || !model.hsat[2] || model.hsat[0])
      dv_fail("model acquisition on the handmade frame");

    // corrected stream is h in U12.4, taps 100 x4 and -7 at 15, shift 2
    if (model.pil[0][0] != 32 || model.pil[0][255] != 16) dv_fail("model MULTI_EVENT stream");
    // y[0] = (3200 + 2) >> 2, y[47] = (1600 + 2) >> 2, y[35] = (-112 + 2) >> 2
    if (model.corr[0][0] != 800 || model.corr[0][47] != 400 || model.corr[0][35] != -28 ||
        model.corr[0][1] != 0 || model.corr[0][252] != 400 || model.asat[0])
      dv_fail($sformatf(
              "model filter %0d %0d %0d %0d %0d",
              model.corr[0][0],
              model.corr[0][47],
              model.corr[0][35],
              model.corr[0][1],
              model.corr[0][252]
              ));
    // channel 2: 4095 x 16 x 400 >> 2 saturates the 18-bit output
    if (!model.asat[2] || model.corr[2][20] != 131071 || model.corr[2][5] != -114660)
      dv_fail("model filter saturation");
    if (model.bg[0] != 0 || model.nobg[0]) dv_fail("model background ch0");

    // Zero background and no floor give a zero threshold, and the records
    // carry the gain -CFG_FIR_SHIFT. Channel 0 peaks at lag 0
    // (edge), 50 (offset -128) and 255 (edge, last lag); channel 2 at 20.
    if (model.expect_recs[0].size() != 3 || model.expect_recs[2].size() != 1 ||
        model.total_records != 4)
      dv_fail("model echo count on the handmade frame");
    recs.push_back(hand_record(0, 1, 0, 8'h01, 65535, 0, 800, 6, -2));
    recs.push_back(hand_record(2, 1, 0, 8'h0A, 65535, 4992, 131071, 6, -2));
    recs.push_back(hand_record(0, 1, 1, 8'h00, 65535, 12672, 400, 6, -2));
    recs.push_back(hand_record(0, 1, 2, 8'h01, 65535, 65280, 400, 6, -2));
    frame_rec = '0;
    frame_rec[3:0] = MDT_REC_TYPE_FRAME;
    frame_rec[MDT_FREC_COUNT_LSB+:7] = 4;
    frame_rec[MDT_FREC_FRAME_LSB+:16] = 6;
    frame_rec[MDT_FREC_SAT_LSB+:16] = 1;
    model.check_records(recs, frame_rec, 0, 0, 1);

    // and each fault is caught
    expect_fail = "ch0: record";
    recs[0][MDT_REC_AMP_LSB+:18] = 799;
    model.check_records(recs, frame_rec, 0, 0, 1);
    expect_fail_end("echo amplitude");
    recs[0][MDT_REC_AMP_LSB+:18] = 800;

    expect_fail = "ch2: record";
    recs[1][MDT_REC_FLAGS_LSB+MDT_RFLAG_HSAT] = 1'b0;
    model.check_records(recs, frame_rec, 0, 0, 1);
    expect_fail_end("HSAT flag");
    recs[1][MDT_REC_FLAGS_LSB+MDT_RFLAG_HSAT] = 1'b1;

    expect_fail = "ch0: record";
    recs[2][MDT_REC_RANGE_LSB+:19] = 12673;
    model.check_records(recs, frame_rec, 0, 0, 1);
    expect_fail_end("interpolated range");
    recs[2][MDT_REC_RANGE_LSB+:19] = 12672;

    // with channel 1 enabled too, channels 0 and 2 share lane 0, so the
    // order 0, 2, 0 breaks the lane order
    expect_fail = "channel order broken";
    model.cfg.chen = 16'h0007;
    model.check_records(recs, frame_rec, 0, 0, 1);
    expect_fail_end("channel order within a lane");
    model.cfg.chen = 16'h0005;

    expect_fail = "saturated bins";
    frame_rec[MDT_FREC_SAT_LSB+:16] = 0;
    model.check_records(recs, frame_rec, 0, 0, 1);
    expect_fail_end("frame record sat count");
    frame_rec[MDT_FREC_SAT_LSB+:16] = 1;

    expect_fail = "frame record flags";
    frame_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_BUF] = 1'b1;
    model.check_records(recs, frame_rec, 0, 0, 1);
    expect_fail_end("frame record buffer flag");
    frame_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_BUF] = 1'b0;

    expect_fail = "records, expected";
    recs.pop_back();
    model.check_records(recs, frame_rec, 0, 0, 1);
    expect_fail_end("missing echo record");

    // FIRST_PHOTON: clamp where D - h reaches zero, later bins dead
    cfg.mode  = 3'b010;
    cfg.shots = 5;
    cfg.chen  = 16'h0001;
    model.frame_begin(cfg, 7, 0);
    for (int s = 0; s < 5; s++) begin
      shot.id = s;
      shot.dither = 0;
      shot.cycle = 1000 * s;
      model.add_shot(shot);
    end
    add_hand_event(0, 0, 200, 3);  // early
    add_hand_event(0, 0, 340, 5);  // used up by the early one
    add_hand_event(0, 1, 340, 5);  // bin 20
    add_hand_event(0, 2, 340, 5);  // bin 20
    add_hand_event(0, 2, 360, 6);  // discarded, shot used
    add_hand_event(0, 3, 500, 6);  // bin 100
    add_hand_event(0, 4, 500, 6);  // bin 100, D - h = 0 there
    model.frame_end();
    // bin 20: h 2, e 2, S 5 gives 55 (float 55.45)
    if (model.early[0] != 1 || model.hist[0][20] != 2 || model.hist[0][100] != 2 ||
        model.pil[0][20] != 55 || model.pil[0][19] != 0 || model.pil[0][100] != 65535 ||
        !model.clamp[0] || model.clamp_bin[0] != 100 || !model.dead[0] ||
        model.first_dead[0] != 101 || model.dseg[0][0] != 4 || model.dseg[0][1] != 2 ||
        model.dseg[0][6] != 0 || model.nobg[0])
      dv_fail($sformatf(
              "model FIRST_PHOTON clamp %0d at %0d, dead from %0d, c %0d",
              model.clamp[0],
              model.clamp_bin[0],
              model.first_dead[0],
              model.pil[0][20]
              ));
    // datasheet case: D - h = 1, h = 619, S = 620 gives 63,783
    if (model.coates(619, 1, 620) != 63783) dv_fail("model Coates arithmetic");

    // clamp at bin 0 with every shot used: no segment left for the background,
    // and the full-scale clamp bin saturates the filter (ASAT)
    model.frame_begin(cfg, 8, 0);
    for (int s = 0; s < 5; s++) begin
      shot.id = s;
      model.add_shot(shot);
      add_hand_event(0, s, 300, 4);
    end
    model.frame_end();
    if (!model.clamp[0] || model.clamp_bin[0] != 0 || model.first_dead[0] != 1 ||
        !model.nobg[0] || model.expect_recs[0].size() != 1 ||
        model.expect_recs[0][0] != hand_record(
            0, 2, 0, 8'h2C, 0, 0, 0, 8, 0
        ))
      dv_fail("model clamp on bin 0");
  endtask

  function automatic logic [127:0] hand_record(int c, int kind, int index, logic [7:0] flags,
                                               int snr, int range, int amp, int frame, int gain);
    logic [127:0] r;
    r = '0;
    r[3:0] = kind[3:0];
    r[7:4] = c[3:0];
    r[9:8] = index[1:0];
    r[MDT_REC_FLAGS_LSB+:8] = flags;
    if (kind == MDT_REC_TYPE_ECHO) r[MDT_REC_GAIN_LSB+:MDT_GAIN_W] = gain[MDT_GAIN_W-1:0];
    r[MDT_REC_FRAME_LSB+:16] = frame[15:0];
    r[MDT_REC_SNR_LSB+:16]   = snr[15:0];
    r[MDT_REC_RANGE_LSB+:19] = range[18:0];
    r[MDT_REC_AMP_LSB+:18]   = amp[17:0];
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Coded correlation of the model against a direct float correlation
  // --------------------------------------------------------------------------
  task automatic case_model_coded();
    mdt_cfg_t cfg;
    mdt_rng gen;
    int tpl[256];
    gen = new(64'd2024);
    for (int i = 0; i < 256; i++) begin
      tpl[i] = (gen.below(2) == 1) ? 32767 : -32767;
      model.tpl_write(i, tpl[i]);
    end
    model.tpl_load();
    for (int size = 0; size < 4; size++) begin
      int n, l, gexp;
      real sig, err, sqnr, scale;
      cfg = cfg_default();
      cfg.size = size[1:0];
      cfg.mode = 3'b001;
      cfg.chen = 16'h0001;
      cfg.shots = 1;
      cfg.scale_auto = 0;
      cfg.sfwd = 11'h5FF;
      cfg.sinv = 11'h180;
      cfg.xshift = 11;
      n = cfg_bins(cfg);
      l = cfg_log2_bins(cfg);
      model.frame_begin(cfg, size, 0);
      if (model.tpl_jobs != size + 1) dv_fail("model template job not run at a new size");
      model.frame_end();
      // replace the histogram by full-scale random counts and rerun the lane
      for (int b = 0; b < n; b++) model.hist[0][b] = gen.below(4096);
      model.front_end(0);
      model.correlate(0);
      gexp = l - 2 * mdt_ref_pkg::popcount(11'h5FF & ((1 << l) - 1), l) - 11 -
          mdt_ref_pkg::popcount(11'h180 & ((1 << l) - 1), l);
      scale = $pow(2.0, gexp);
      sig = 0.0;
      err = 0.0;
      for (int k = 0; k < n; k++) begin
        real ref_value;
        ref_value = 0.0;
        for (int i = 0; i < 256; i++)
        ref_value += real'(tpl[i]) * real'(16 * model.hist[0][(i+k)%n]);
        ref_value = ref_value * scale;
        sig += ref_value * ref_value;
        err += (real'(model.corr[0][k]) - ref_value) * (real'(model.corr[0][k]) - ref_value);
      end
      sqnr = 10.0 * $log10(sig / err);
      $display("model coded N=%0d gain 2^%0d SQNR %.1f dB asat %0d", n, gexp, sqnr, model.asat[0]);
      if (sqnr < 55.0) dv_fail($sformatf("model correlation SQNR %.1f dB at N=%0d", sqnr, n));
      if (model.asat[0]) dv_fail("model correlation saturated");
      if (model.gain_exp != gexp) dv_fail("model gain exponent");
    end
  endtask

  // --------------------------------------------------------------------------
  // Float model script against the bit-exact model's own records
  // --------------------------------------------------------------------------
  // Every line goes to the frames file and to two faulty copies: one with
  // every echo range 40/256 bin later, one with the gain of the first CODED
  // echo record raised by 8, which no plan of that channel can give. With a
  // filter centroid of 0 or more, each frame also lists the lag of every
  // planted PULSE echo.
  task automatic float_frames(input int fd, input int fd_shift, input int fd_gain,
                              input mdt_cfg_t cfg, input int frames, input int first_id,
                              inout int gain_faults, input real centroid = -1.0);
    for (int f = 0; f < frames; f++) begin
      int first;
      first = first_id + f * int'(cfg.shots);
      model.frame_begin(cfg, f, first);
      foreach (u_tdc.shots_q[i])
      if (int'(u_tdc.shots_q[i].id) >= first && int'(u_tdc.shots_q[i].id) < first + int'(cfg.shots))
        model.add_shot(u_tdc.shots_q[i]);
      foreach (u_tdc.driven_q[i]) model.add_event(u_tdc.driven_q[i]);
      model.frame_end();
      $fdisplay(fd, "FRAME %0d %0d %s", f, first, cfg_image(cfg));
      $fdisplay(fd_shift, "FRAME %0d %0d %s", f, first, cfg_image(cfg));
      $fdisplay(fd_gain, "FRAME %0d %0d %s", f, first, cfg_image(cfg));
      if (centroid >= 0.0) planted_echoes(fd, fd_shift, fd_gain, cfg, centroid);
      for (int c = 0; c < NC; c++)
      foreach (model.expect_recs[c][i]) begin
        logic [127:0] rec, shifted, gained;
        rec = model.expect_recs[c][i];
        shifted = rec;
        gained = rec;
        if (rec[MDT_REC_TYPE_LSB+:4] == MDT_REC_TYPE_ECHO) begin
          shifted[MDT_REC_RANGE_LSB+:19] = rec[MDT_REC_RANGE_LSB+:19] + 19'd40;
          if (cfg.mode[0] && gain_faults == 0) begin
            gained[MDT_REC_GAIN_LSB+:8] = rec[MDT_REC_GAIN_LSB+:8] + 8'd8;
            gain_faults++;
          end
        end
        $fdisplay(fd, "REC %032h", rec);
        $fdisplay(fd_shift, "REC %032h", shifted);
        $fdisplay(fd_gain, "REC %032h", gained);
      end
      $display("float_model: frame %0d mode %0d, %0d echoes", f, cfg.mode, model.echoes_total);
    end
  endtask

  // Planted echo lag: the mean photon time (chip start plus half the chip
  // spread) as a bin position, less the filter centroid. Half a chip either
  // side covers the photon spread and the early bias of the dead time.
  task automatic planted_echoes(input int fd, input int fd_shift, input int fd_gain,
                                input mdt_cfg_t cfg, input real centroid);
    real binw, lag, tol;
    binw = real'(cfg_binw_lsb(cfg));
    tol  = real'(u_tdc.code_chip_lsb) / 2.0 / binw;
    foreach (u_tdc.echo_mean[c, e]) begin
      if (u_tdc.echo_mean[c][e] <= 0.0) continue;
      lag = (real'(u_tdc.echo_pos[c][e] - int'(cfg.gate)) + real'(u_tdc.code_chip_lsb - 1) / 2.0
             + 0.5) / binw - 0.5 - centroid;
      $fdisplay(fd, "TRUE %0d %.3f %.3f", c, lag, tol);
      $fdisplay(fd_shift, "TRUE %0d %.3f %.3f", c, lag, tol);
      $fdisplay(fd_gain, "TRUE %0d %.3f %.3f", c, lag, tol);
    end
  endtask

  // The float check must reject a faulty frames file, and each marker (a
  // grep pattern) must be in its output, so that it fails for the reason
  // the case claims and not for a lack of detections
  task automatic float_reject(input string name, input string what, input string first_marker,
                              input string second_marker);
    int rc;
    string out;
    out = {name, ".out"};
    $fflush();
    rc = $system(
        $sformatf(
            "python3 %s/dv/model/mdt_float_model.py --stim stim_float_model.txt --frames %s.txt > %s 2>&1",
            DV_ROOT,
            name,
            out
        )
    );
    void'($system($sformatf("cat %s", out)));
    if (rc == 0) dv_fail($sformatf("float model accepted %s", what));
    if ($system($sformatf("grep -q '%s' %s", first_marker, out)) != 0)
      dv_fail($sformatf("float model output on %s lacks '%s'", what, first_marker));
    if ($system($sformatf("grep -q '%s' %s", second_marker, out)) != 0)
      dv_fail($sformatf("float model output on %s lacks '%s'", what, second_marker));
    $display("check fired as expected: float model rejected %s", what);
  endtask

  task automatic case_float_model();
    mdt_cfg_t cfg;
    int fd, fd_shift, fd_gain, rc, gain_faults, tpl[256];
    int tap_sum;
    real centroid;
    int taps[16] = '{200, 600, 1000, 1400, 1600, 1400, 1000, 600, 200, 0, 0, 0, 0, 0, 0, 0};
    mdt_rng gen;
    gen = new(64'd31);
    cfg = cfg_default();
    cfg.size = MDT_SIZE_2048;
    cfg.binw = MDT_BINW_2;
    cfg.gate = 1000;
    cfg.shots = 40;
    cfg.lat = 16;
    cfg.mode = 3'b100;
    for (int j = 0; j < 16; j++) cfg = cfg_with_coef(cfg, j, taps[j]);
    u_tdc.open_stim("stim_float_model.txt");
    fd = $fopen("float_float_model.txt", "w");
    fd_shift = $fopen("float_float_model_shift.txt", "w");
    fd_gain = $fopen("float_float_model_gain.txt", "w");
    gain_faults = 0;
    u_tdc.rng.seed(64'd5);
    u_tdc.range_lsb = 50000;
    u_tdc.dead_lsb = 40;
    u_contract.lat_max = 16;
    u_laser.period = 600;
    u_laser.dither_check = 0;
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c] = 200.0;
      u_tdc.echo_mean[c][0] = 2.0;
      u_tdc.echo_pos[c][0] = 1000 + 512 + 100 * c;
      u_tdc.echo_sigma[c][0] = 2.0;
      u_tdc.echo_mean[c][1] = 1.0;
      u_tdc.echo_pos[c][1] = 1000 + 2048 + 64 * c;
      u_tdc.echo_sigma[c][1] = 3.0;
    end
    u_tdc.foreign_prob = 0.2;
    u_tdc.foreign_mean = 1.5;

    // thresholds exactly as the Interface Specification gives them (section 9)
    model.mean_exp_offset = 0;
    model.sigma_exp_offset = 0;

    // PULSE, MULTI_EVENT
    fire_shots(80, 600, 1, '1);
    float_frames(fd, fd_shift, fd_gain, cfg, 2, 0, gain_faults);

    // PULSE, FIRST_PHOTON at 512 bins
    cfg.size  = MDT_SIZE_512;
    cfg.mode  = 3'b110;
    cfg.shots = 64;
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c] = 5.0;
      u_tdc.echo_mean[c][0] = 0.25;
      u_tdc.echo_pos[c][0] = 1000 + 200 + 20 * c;
      u_tdc.echo_mean[c][1] = 0.1;
      u_tdc.echo_pos[c][1] = 1000 + 700 + 10 * c;
    end
    fire_shots(128, 600, 1, '1);
    float_frames(fd, fd_shift, fd_gain, cfg, 2, 80, gain_faults);

    // CODED at 512 bins, 64-chip template
    for (int i = 0; i < 256; i++) begin
      tpl[i] = (i < 64 && gen.below(2) == 1) ? 8000 : 0;
      model.tpl_write(i, tpl[i]);
    end
    model.tpl_load();
    begin
      string line;
      line = "TPL";
      for (int i = 0; i < 256; i++) line = {line, $sformatf(" %0d", tpl[i])};
      $fdisplay(fd, "%s", line);
      $fdisplay(fd_shift, "%s", line);
      $fdisplay(fd_gain, "%s", line);
    end
    // the template is 64 samples long, so only the last six forward stages
    // grow it: those are the ones scaled
    cfg.mode = 3'b101;
    cfg.shots = 100;
    cfg.sfwd = 11'h03C;
    cfg.sinv = 11'h180;
    cfg.xshift = 9;
    u_tdc.code_len = 64;
    u_tdc.code_chip_lsb = 2;
    for (int i = 0; i < 64; i++) u_tdc.code_chip[i] = (tpl[i] != 0);
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c] = 200.0;
      u_tdc.echo_mean[c][0] = 3.0;
      u_tdc.echo_pos[c][0] = 1000 + 100 + 20 * c;
      u_tdc.echo_mean[c][1] = 1.5;
      u_tdc.echo_pos[c][1] = 1000 + 500 + 10 * c;
    end
    fire_shots(200, 600, 1, '1);
    float_frames(fd, fd_shift, fd_gain, cfg, 2, 208, gain_faults);

    // PULSE frames with echoes that reach SNR 10 over the detection floor,
    // each with the lags of its planted echoes
    centroid = 0.0;
    tap_sum = 0;
    for (int j = 0; j < 16; j++) begin
      centroid += real'(j * taps[j]);
      tap_sum += taps[j];
    end
    centroid /= real'(tap_sum);
    u_tdc.code_len = 1;
    u_tdc.code_chip_lsb = 8;
    u_tdc.code_chip[0] = 1'b1;
    cfg.size = MDT_SIZE_2048;
    cfg.mode = 3'b100;
    cfg.shots = 80;
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c] = 200.0;
      u_tdc.echo_mean[c][0] = 2.0;
      u_tdc.echo_pos[c][0] = 1000 + 512 + 100 * c;
      u_tdc.echo_sigma[c][0] = 2.0;
      u_tdc.echo_mean[c][1] = 1.0;
      u_tdc.echo_pos[c][1] = 1000 + 2048 + 64 * c;
      u_tdc.echo_sigma[c][1] = 3.0;
    end
    fire_shots(160, 600, 1, '1);
    float_frames(fd, fd_shift, fd_gain, cfg, 2, 408, gain_faults, centroid);

    cfg.size = MDT_SIZE_512;
    cfg.mode = 3'b110;
    cfg.shots = 128;
    for (int c = 0; c < NC; c++) begin
      u_tdc.ambient[c] = 5.0;
      u_tdc.echo_mean[c][0] = 0.5;
      u_tdc.echo_pos[c][0] = 1000 + 200 + 20 * c;
      u_tdc.echo_sigma[c][0] = 2.0;
      u_tdc.echo_mean[c][1] = 0.2;
      u_tdc.echo_pos[c][1] = 1000 + 700 + 10 * c;
      u_tdc.echo_sigma[c][1] = 3.0;
    end
    fire_shots(256, 600, 1, '1);
    float_frames(fd, fd_shift, fd_gain, cfg, 2, 568, gain_faults, centroid);

    $fclose(fd);
    $fclose(fd_shift);
    $fclose(fd_gain);
    u_tdc.close_stim();
    if (gain_faults != 1) dv_fail("no CODED echo record for the gain fault");
    $fflush();
    rc = $system(
        $sformatf(
            "python3 %s/dv/model/mdt_float_model.py --stim stim_float_model.txt --frames float_float_model.txt > float_float_model.out 2>&1",
            DV_ROOT
        )
    );
    void'($system("cat float_float_model.out"));
    if (rc != 0) dv_fail($sformatf("float model comparison failed (exit %0d)", rc));

    // Both modes must have compared at least one detection, and every PULSE
    // detection must have been matched with a planted echo
    if ($system("grep -q '^float ranges PULSE: [0-9]* of [1-9][0-9]*$' float_float_model.out") != 0)
      dv_fail("no PULSE detection at SNR 10 or more was compared");
    if ($system("grep -q '^float ranges CODED: [0-9]* of [1-9][0-9]*$' float_float_model.out") != 0)
      dv_fail("no CODED detection at SNR 10 or more was compared");
    if ($system({"grep -q '^planted echoes: [1-9][0-9]* of [1-9][0-9]* detections near one, ' ",
                 "float_float_model.out"}) != 0)
      dv_fail("no PULSE detection was compared with a planted echo");

    // Each faulty copy must be rejected for its own fault. The third copy
    // plants the PULSE echoes one filter centroid late, as a float model
    // that took the filter output index for the echo position would.
    void'($system($sformatf(
        "awk '$1 == \"TRUE\" { $3 = sprintf(\"%%.3f\", $3 + %.3f) } { print }' float_float_model.txt > float_float_model_true.txt",
        centroid)));
    float_reject("float_float_model_shift", "ranges shifted by 40/256 bin", "^MISS frame ",
                 "^FLOAT CHECK FAILED: [0-9.]* % below 99 %$");
    float_reject("float_float_model_true", "planted echoes one filter centroid late",
                 "^STRAY frame ",
                 "^FLOAT CHECK FAILED: [0-9]* float detections away from every planted echo$");
    float_reject("float_float_model_gain", "a gain outside the plan", "^GAIN frame 0 ch",
                 "^FLOAT CHECK FAILED: 1 echo records whose gain differs from the plan$");
  endtask

  // --------------------------------------------------------------------------
  // Latency monitor limits
  // --------------------------------------------------------------------------
  task automatic case_latency();
    u_lat.accepted(0, 2048, 1000);
    u_lat.frame_done(0, 1000 + 21500);
    u_lat.accepted(1, 512, 5000);
    u_lat.frame_done(1, 5000 + 6000);
    expect_fail = "latency";
    u_lat.accepted(2, 512, 5000);
    u_lat.frame_done(2, 5000 + 6001);
    expect_fail_end("latency bound");
    u_lat.report();

    // the watchdog ends a hung test
    expect_fail = "watchdog";
    u_wd.set_limit(u_wd.cycle + 20, "self-test hang");
    repeat (25) @(negedge clk);
    expect_fail_end("watchdog");
    u_wd.set_limit(u_wd.cycle + 1000, "self-test end");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  // Each case runs in its own process to keep the generated code small
  event case_go;
  bit   case_done = 0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tdc_random";
    u_wd.set_limit(2000000, {"case ", test_name});
    for (int i = 0; i < 1024; i++) regs[i] = 32'h0;
    stand_lfsr = 16'hACE1;
    stand_last = '1;
    reset_all();
    if (!(test_name inside {"tdc_random", "tdc_rate", "tdc_directed", "tdc_negative", "apb",
                            "axi_mem", "ring", "model_frame", "model_coded", "float_model",
                            "latency"}))
      dv_fail({"unknown case ", test_name});
    ->case_go;
    wait (case_done);
    dv_case_end();
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    @(case_go);
    if (test_name == "tdc_random") begin
      case_tdc_random();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "tdc_rate") begin
      case_tdc_rate();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "tdc_directed") begin
      case_tdc_directed();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "tdc_negative") begin
      case_tdc_negative();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "apb") begin
      case_apb();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "axi_mem") begin
      case_axi_mem();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "ring") begin
      case_ring();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "model_frame") begin
      case_model_frame();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "model_coded") begin
      case_model_coded();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "float_model") begin
      case_float_model();
      case_done = 1;
    end
  end

  initial begin
    @(case_go);
    if (test_name == "latency") begin
      case_latency();
      case_done = 1;
    end
  end

endmodule
