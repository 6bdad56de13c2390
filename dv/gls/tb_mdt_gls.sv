// ============================================================================
// tb_mdt_gls.sv : reset and frame testbench for RTL and netlist
// ============================================================================

`timescale 1ns / 1ps

`include "mdt_gls_stim.svh"
`include "mdt_gls_tdc.svh"
`ifndef MDT_GLS_MODEL
`include "mdt_gls_apb.svh"
`include "mdt_gls_mem.svh"
`endif

module tb_mdt_gls;

`ifdef MDT_GLS_MODEL
  import mdt_dv_pkg::*;
  import mdt_ref_pkg::*;
`else
  `include "mdt_defs.vh"
`endif
  import mdt_gls_stim_pkg::*;

  localparam NC = 16;
  localparam RING_BASE = 32'h8000_0000;
  localparam RING_SIZE = 256;
  localparam RESET_EDGES = 8;
  localparam FRAMES_MAX = 2;
  localparam POLL_CYCLES = 256;
  localparam FRAME_LIMIT = 20000;
  localparam ID_VALUE = 32'h4D44_5401;

  // ==========================================================================
  // Clock, reset, ports
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #6.25 clk = ~clk;

  wire [   NC-1:0] tdc_valid;
  wire [NC*16-1:0] tdc_time;
  wire [   NC-1:0] tdc_last;
  wire [   NC-1:0] replay_valid;
  wire [NC*16-1:0] replay_time;
  wire [   NC-1:0] replay_last;

  wire             laser_fire;
  wire [      7:0] laser_dither;
  wire [     15:0] laser_shot_id;

  wire [     11:0] paddr;
  wire             psel;
  wire             penable;
  wire             pwrite;
  wire [     31:0] pwdata;
  wire [      3:0] pstrb;
  wire [      2:0] pprot;
  wire [     31:0] prdata;
  wire             pready;
  wire             pslverr;

  wire             awvalid;
  wire             awready;
  wire [      3:0] awid;
  wire [     31:0] awaddr;
  wire [      7:0] awlen;
  wire [      2:0] awsize;
  wire [      1:0] awburst;
  wire             awlock;
  wire [      3:0] awcache;
  wire [      2:0] awprot;
  wire [      3:0] awqos;
  wire [      3:0] awregion;
  wire             wvalid;
  wire             wready;
  wire [     63:0] wdata;
  wire [      7:0] wstrb;
  wire             wlast;
  wire             bvalid;
  wire             bready;
  wire [      3:0] bid;
  wire [      1:0] bresp;
  wire             irq;

  // top with fewer bins
`ifdef MDT_GLS_MAX_BINS
  localparam GLS_MAX_BINS = `MDT_GLS_MAX_BINS;
  defparam u_dut.MAX_BINS = GLS_MAX_BINS;
`else
  localparam GLS_MAX_BINS = 0;
`endif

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
  // Verdict
  // ==========================================================================
  bit    verdict_done = 0;
  string check_sel = "all";
  int    edge_count = 0;
  int    release_edge = -1;
  int    cycle_limit = 40000;

  task automatic gls_fail(input string why);
    if (!verdict_done) begin
      verdict_done = 1;
      $display("GLS FAIL %s", why);
    end
    $fatal(1, "%s", why);
  endtask

  final if (!verdict_done) $display("GLS FAIL simulation ended without a verdict");

  always @(posedge clk) begin
    edge_count = edge_count + 1;
    if (edge_count >= cycle_limit)
      gls_fail($sformatf("watchdog at cycle %0d (check %s)", edge_count, check_sel));
  end

  // ==========================================================================
  // Directed TDC driver; bus models
  // ==========================================================================
  mdt_gls_tdc #(
      .NC(NC)
  ) u_replay (
      .clk          (clk),
      .laser_fire   (laser_fire),
      .laser_dither (laser_dither),
      .laser_shot_id(laser_shot_id),
      .tdc_valid    (replay_valid),
      .tdc_time     (replay_time),
      .tdc_last     (replay_last)
  );

`ifdef MDT_GLS_MODEL
  wire        shot_go;
  wire [31:0] shot_cycle;
  wire [ 7:0] shot_dither;
  wire [15:0] shot_id;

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

  // Fires are ignored while rst_n is low. With random start values the
  // units can show a random fire at the first edge, before the reset takes.
  mdt_tdc_contract_chk #(
      .NC(NC)
  ) u_contract (
      .clk         (clk),
      .laser_fire  (laser_fire && rst_n),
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

  mdt_ref_model model = new();

  // The directed driver must place every event where the TDC model does,
  // so that Icarus replays this run exactly.
  always @(posedge clk) begin
    if (replay_valid !== tdc_valid || replay_last !== tdc_last || replay_time !== tdc_time)
      gls_fail($sformatf(
               "directed driver differs from the TDC model at cycle %0d: valid %h/%h last %h/%h",
               edge_count,
               replay_valid,
               tdc_valid,
               replay_last,
               tdc_last
               ));
  end
`else
  assign tdc_valid = replay_valid;
  assign tdc_time  = replay_time;
  assign tdc_last  = replay_last;

  mdt_gls_apb u_apb (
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

  mdt_gls_mem #(
      .WORDS(2 * RING_SIZE)
  ) u_mem (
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
`endif

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Sampled on the falling edge: what the next rising edge sees, and clear
  // of any race with a netlist that has no delays.
  function automatic [6:0] control_now();
    return {laser_fire, awvalid, wvalid, bready, pready, pslverr, irq};
  endfunction

  function automatic string control_text(input [6:0] v);
    return $sformatf(
        "laser_fire=%b m_axi_awvalid=%b m_axi_wvalid=%b m_axi_bready=%b pready=%b pslverr=%b irq=%b",
        v[6],
        v[5],
        v[4],
        v[3],
        v[2],
        v[1],
        v[0]
    );
  endfunction

  function automatic bit known(input [127:0] v, input int width);
    for (int i = 0; i < width; i++) if (v[i] !== 1'b0 && v[i] !== 1'b1) return 0;
    return 1;
  endfunction

  // every control output known on every edge from the block's first cycle on
  bit x_watch = 0;
  int fires_seen = 0;
  int last_fire_edge = 0;
  bit sweep_quiet = 0;

  always @(negedge clk) begin
    if (x_watch && rst_n === 1'b1) begin
      if (!known(control_now(), 7))
        gls_fail($sformatf(
                 "control output unknown at cycle %0d: %s", edge_count, control_text(control_now())
                 ));
      if (sweep_quiet && (laser_fire || awvalid || wvalid))
        gls_fail($sformatf(
                 "fire or write during the sweep at cycle %0d: %s",
                 edge_count,
                 control_text(
                     control_now()
                 )
                 ));
    end
    if (laser_fire === 1'b1) begin
      if (laser_shot_id !== fires_seen[15:0])
        gls_fail($sformatf("shot ID %0h on fire %0d after reset", laser_shot_id, fires_seen));
      if (fires_seen > 0 && edge_count - last_fire_edge < GLS_PERIOD)
        gls_fail($sformatf(
                 "fires %0d cycles apart, CFG_PERIOD %0d", edge_count - last_fire_edge, GLS_PERIOD
                 ));
      fires_seen     = fires_seen + 1;
      last_fire_edge = edge_count;
    end
  end

  // ==========================================================================
  // Reset check
  // ==========================================================================
  int reset_errors = 0;

  task automatic reset_line(input string port, input [127:0] seen, input int width,
                            input [127:0] expected, input bit any_value, input string when);
    bit ok;
    ok = known(seen, width) && (any_value || seen == expected);
    if (!ok) reset_errors++;
    if (any_value)
      $display(
          "RESET %-5s %-16s %-34s = %0h (known expected)", ok ? "PASS" : "FAIL", port, when, seen
      );
    else
      $display(
          "RESET %-5s %-16s %-34s = %0h (expected %0h)",
          ok ? "PASS" : "FAIL",
          port,
          when,
          seen,
          expected
      );
  endtask

  task automatic reset_check();
    reg [6:0] pre_reset;
    reg [6:0] in_reset;
    reg [6:0] released[4];
    bit in_reset_ok;

    // outputs before the first reset: unknown in a four-state simulator
    #0.5;
    pre_reset = control_now();
    $display("RESET before reset: %s", control_text(pre_reset));
    #0.5;
    rst_n = 1'b0;

    // in reset, from the first edge on
    in_reset_ok = 1;
    for (int i = 1; i <= RESET_EDGES; i++) begin
      @(negedge clk);
      in_reset = control_now();
      if (in_reset !== 7'b0) begin
        in_reset_ok = 0;
        $display("RESET in reset after edge %0d: %s", i, control_text(in_reset));
      end
    end
    rst_n = 1'b1;

    // seen on edges 2 to 5 after the release; the units leave reset on
    // edge 3, and APB and the write response answer from edge 5
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (i == 0) release_edge = edge_count - 1;
      released[i] = control_now();
    end
    x_watch = 1;
    sweep_quiet = 1;

    reset_line("laser_fire", in_reset[6], 1, 0, 0, "in reset");
    reset_line("m_axi_awvalid", in_reset[5], 1, 0, 0, "in reset");
    reset_line("m_axi_wvalid", in_reset[4], 1, 0, 0, "in reset");
    reset_line("m_axi_bready", in_reset[3], 1, 0, 0, "in reset");
    reset_line("pready", in_reset[2], 1, 0, 0, "in reset");
    reset_line("pslverr", in_reset[1], 1, 0, 0, "in reset");
    reset_line("irq", in_reset[0], 1, 0, 0, "in reset");
    if (!in_reset_ok) begin
      reset_errors++;
      $display("RESET FAIL a control output was not low on every edge in reset");
    end
    for (int i = 0; i < 4; i++) begin
      string when;
      when = $sformatf("seen on edge %0d after release", i + 2);
      reset_line("laser_fire", released[i][6], 1, 0, 0, when);
      reset_line("m_axi_awvalid", released[i][5], 1, 0, 0, when);
      reset_line("m_axi_wvalid", released[i][4], 1, 0, 0, when);
      reset_line("m_axi_bready", released[i][3], 1, (i == 3) ? 1 : 0, 0, when);
      reset_line("pready", released[i][2], 1, (i == 3) ? 1 : 0, 0, when);
      reset_line("pslverr", released[i][1], 1, 0, 0, when);
      reset_line("irq", released[i][0], 1, 0, 0, when);
    end
    reset_line("laser_dither", laser_dither, 8, 0, 0, "seen on edge 5 after release");
    reset_line("laser_shot_id", laser_shot_id, 16, 0, 0, "seen on edge 5 after release");
    reset_line("m_axi_awid", awid, 4, 0, 0, "constant");
    reset_line("m_axi_awsize", awsize, 3, 3, 0, "constant");
    reset_line("m_axi_awburst", awburst, 2, 1, 0, "constant");
    reset_line("m_axi_awlock", awlock, 1, 0, 0, "constant");
    reset_line("m_axi_awcache", awcache, 4, 4'b0011, 0, "constant");
    reset_line("m_axi_awprot", awprot, 3, 0, 0, "constant");
    reset_line("m_axi_awqos", awqos, 4, 0, 0, "constant");
    reset_line("m_axi_awregion", awregion, 4, 0, 0, "constant");
    reset_line("m_axi_wstrb", wstrb, 8, 8'hFF, 0, "constant");
    if (reset_errors != 0) gls_fail($sformatf("reset check, %0d outputs wrong", reset_errors));
    $display("RESET CHECK PASS");
  endtask

  // Registers after reset, then the end of the 1,024-cycle sweep. The
  // specification gives the sweep of the shipped top only, so a top built
  // with fewer bins gets its sweep measured and printed, not checked.
  task automatic sweep_check();
    reg [31:0] v;
    int last_high, first_low;
    u_apb.rd(MDT_ADDR_ID, v);
    if (v !== ID_VALUE) gls_fail($sformatf("ID %08h after reset, expected %08h", v, ID_VALUE));
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (v !== (32'h1 << MDT_STATUS_SWEEP))
      gls_fail($sformatf("STATUS %08h after reset, expected only SWEEP", v));
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (v !== 32'h0) gls_fail($sformatf("IRQ_STATUS %08h after reset", v));
    last_high = -1;
    first_low = -1;
    while (first_low < 0) begin
      u_apb.rd(MDT_ADDR_STATUS, v);
      if (v[MDT_STATUS_SWEEP]) last_high = edge_count - release_edge;
      else first_low = edge_count - release_edge;
      if (edge_count - release_edge > 1200) gls_fail("STATUS.SWEEP high 1,200 edges after reset");
    end
    $display("SWEEP high on edge %0d, low on edge %0d after release", last_high, first_low);
    if (last_high < 0) gls_fail("STATUS.SWEEP never seen high after reset");
    if (GLS_MAX_BINS != 0 && GLS_MAX_BINS != 2048)
      $display(
          "SWEEP LENGTH NOT CHECKED: MAX_BINS %0d, 1,024 cycles hold for the shipped top",
          GLS_MAX_BINS
      );
    else if (last_high < 1020 || last_high > 1028 || first_low < 1029 || first_low > 1040)
      gls_fail($sformatf(
               "SWEEP high on edge %0d and low on edge %0d, high up to 1,028 and low from 1,029 expected",
               last_high,
               first_low
               ));
    else $display("SWEEP CHECK PASS");
    sweep_quiet = 0;
  endtask

  // ==========================================================================
  // Expected records, from the model or from a file of a model run
  // ==========================================================================
  logic [127:0] exp_rec        [     0:FRAMES_MAX*NC*4-1];
  int           exp_cnt        [       0:FRAMES_MAX*NC-1];
  int           exp_acc        [       0:FRAMES_MAX*NC-1];
  int           exp_oog        [       0:FRAMES_MAX*NC-1];
  logic [127:0] exp_frec       [          0:FRAMES_MAX-1];
  logic [127:0] exp_fmask      [          0:FRAMES_MAX-1];
  int           exp_kind       [          0:FRAMES_MAX-1];
  bit           exp_have       [          0:FRAMES_MAX-1];
  int           sat_total = 0;
  int           frames_run = 0;
  int           dither_of      [0:FRAMES_MAX*GLS_SHOTS-1];
  int           exp_dither     [0:FRAMES_MAX*GLS_SHOTS-1];

  // stall cycles are not predicted
  function automatic [127:0] frame_mask();
    logic [127:0] m;
    m = '1;
    m[MDT_FREC_STALL_LSB+:16] = 16'h0;
    return m;
  endfunction

  task automatic read_expect(input string path);
    int fd, code, frame, chan, index, acc, oog, kind;
    reg [7:0] tag;
    logic [127:0] rec, mask;
    fd = $fopen(path, "r");
    if (fd == 0) gls_fail($sformatf("cannot open the expected records file %s", path));
    for (int i = 0; i < FRAMES_MAX * NC; i++) exp_cnt[i] = 0;
    forever begin
      code = $fscanf(fd, " %c", tag);
      if (code != 1) break;
      case (tag)
        "R": begin
          code = $fscanf(fd, "%d %d %d %h", frame, chan, index, rec);
          if (code != 4 || frame >= FRAMES_MAX || chan >= NC || index > 3)
            gls_fail($sformatf("unparsed record line in %s", path));
          exp_rec[(frame*NC+chan)*4+index] = rec;
          if (index + 1 > exp_cnt[frame*NC+chan]) exp_cnt[frame*NC+chan] = index + 1;
        end
        "C": begin
          code = $fscanf(fd, "%d %d %d %d", frame, chan, acc, oog);
          if (code != 4 || frame >= FRAMES_MAX || chan >= NC)
            gls_fail($sformatf("unparsed count line in %s", path));
          exp_acc[frame*NC+chan] = acc;
          exp_oog[frame*NC+chan] = oog;
        end
        "D": begin
          code = $fscanf(fd, "%d %d %d", frame, index, acc);
          if (code != 3 || frame >= FRAMES_MAX || index >= GLS_SHOTS)
            gls_fail($sformatf("unparsed dither line in %s", path));
          exp_dither[frame*GLS_SHOTS+index] = acc;
        end
        "F": begin
          code = $fscanf(fd, "%d %d %h %h", frame, kind, rec, mask);
          if (code != 4 || frame >= FRAMES_MAX)
            gls_fail($sformatf("unparsed frame line in %s", path));
          exp_frec[frame]  = rec;
          exp_fmask[frame] = mask;
          exp_kind[frame]  = kind;
          exp_have[frame]  = 1;
        end
        default: gls_fail($sformatf("unparsed line in %s", path));
      endcase
    end
    $fclose(fd);
  endtask

  int expect_fd = 0;

`ifdef MDT_GLS_MODEL
  // --------------------------------------------------------------------------
  // Model side: settings, stimulus and expected records of one frame
  // --------------------------------------------------------------------------
  function automatic mdt_cfg_t model_cfg(input int kind);
    mdt_cfg_t cfg;
    cfg        = cfg_default();
    cfg.size   = MDT_SIZE_256;
    cfg.binw   = MDT_BINW_1;
    cfg.gate   = GLS_GATE;
    cfg.mode   = (kind == GLS_CODED) ? 3'b101 : 3'b100;
    cfg.shots  = GLS_SHOTS;
    cfg.period = GLS_PERIOD;
    cfg.lat    = GLS_LAT;
    cfg.chen   = 16'hFFFF;
    cfg.seed   = MDT_RST_SEED;
    for (int j = 0; j < MDT_TAPS; j++) cfg = cfg_with_coef(cfg, j, fir_tap(j));
    return cfg;
  endfunction

  task automatic model_arm(input int kind, input int first_id);
    u_laser.period       = GLS_PERIOD;
    u_laser.chen         = 16'hFFFF;
    u_laser.dither_check = 2;
    u_laser.seed_lfsr(MDT_RST_SEED);
    u_laser.restart();
    u_tdc.directed     = 1;
    u_tdc.lat_max      = GLS_LAT;
    u_tdc.lat_min      = GLS_LAT_MIN;
    u_tdc.range_lsb    = GLS_RANGE_LSB;
    u_tdc.last_mode    = stim_lone_last(kind) ? 1 : 2;
    u_contract.lat_max = GLS_LAT;
    u_mem.aw_stall_pct = 0;
    u_mem.w_stall_pct  = 0;
    u_mem.b_delay_max  = 0;
    u_tdc.clear_directed();
    for (int s = 0; s < GLS_SHOTS; s++)
      for (int c = 0; c < NC; c++)
        for (int k = 0; k < GLS_EVENTS; k++)
          if (stim_ts(kind, s, c, k) >= 0)
            u_tdc.add_directed(first_id + s, c, stim_ts(kind, s, c, k), stim_lat(kind, k));
  endtask

  task automatic model_expect(input int kind, input int frame, input int first_id);
    mdt_cfg_t cfg;
    logic [127:0] frec;
    logic [15:0] lfsr;
    cfg = model_cfg(kind);
    if (kind == GLS_CODED) begin
      for (int i = 0; i < MDT_TPL_LEN; i++) model.tpl_write(i, tpl_sample(i));
      model.tpl_load();
    end
    model.frame_begin(cfg, frame, first_id);
    foreach (u_tdc.shots_q[i]) begin
      int id;
      id = int'(u_tdc.shots_q[i].id);
      if (id >= first_id && id < first_id + GLS_SHOTS) model.add_shot(u_tdc.shots_q[i]);
    end
    foreach (u_tdc.driven_q[i]) begin
      int id;
      id = int'(u_tdc.driven_q[i].shot);
      if (id >= first_id && id < first_id + GLS_SHOTS) model.add_event(u_tdc.driven_q[i]);
    end
    model.frame_end();

    for (int c = 0; c < NC; c++) begin
      if (model.expect_recs[c].size() > 4)
        gls_fail($sformatf("model gives %0d records on channel %0d", model.expect_recs[c].size(), c
                 ));
      exp_cnt[frame*NC+c] = model.expect_recs[c].size();
      for (int i = 0; i < model.expect_recs[c].size(); i++)
      exp_rec[(frame*NC+c)*4+i] = model.expect_recs[c][i];
      exp_acc[frame*NC+c] = model.accepted[c];
      exp_oog[frame*NC+c] = model.oog[c];
    end
    frec = '0;
    frec[MDT_REC_TYPE_LSB+:4] = MDT_REC_TYPE_FRAME;
    frec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_CODED] = (kind == GLS_CODED);
    frec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_NOTPL] = model.notpl;
    frec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_BUF] = frame[0];
    frec[MDT_FREC_COUNT_LSB+:7] = model.total_records;
    frec[MDT_FREC_FRAME_LSB+:16] = frame;
    frec[MDT_FREC_SAT_LSB+:16] = sat16(model.sat_bins);
    exp_frec[frame] = frec;
    exp_fmask[frame] = frame_mask();
    exp_kind[frame] = kind;
    exp_have[frame] = 1;
    // dither LFSR, seeded by RUN, one step a fire
    lfsr = MDT_RST_SEED;
    for (int s = 0; s < GLS_SHOTS; s++) begin
      exp_dither[frame*GLS_SHOTS+s] = lfsr[7:0];
      lfsr = lfsr_next(lfsr);
    end
    $display("frame %0d model: %0d records, %0d echoes, %0d accepted events", frame,
             model.total_records, model.echoes_total, model.total_accepted());

    if (expect_fd != 0) begin
      for (int c = 0; c < NC; c++) begin
        for (int i = 0; i < exp_cnt[frame*NC+c]; i++)
        $fdisplay(expect_fd, "R %0d %0d %0d %032h", frame, c, i, exp_rec[(frame*NC+c)*4+i]);
        $fdisplay(expect_fd, "C %0d %0d %0d %0d", frame, c, exp_acc[frame*NC+c],
                  exp_oog[frame*NC+c]);
      end
      for (int s = 0; s < GLS_SHOTS; s++)
      $fdisplay(expect_fd, "D %0d %0d %0d", frame, s, exp_dither[frame*GLS_SHOTS+s]);
      $fdisplay(expect_fd, "F %0d %0d %032h %032h", frame, kind, exp_frec[frame], exp_fmask[frame]);
    end
  endtask
`endif

  // ==========================================================================
  // Firmware side
  // ==========================================================================
  function automatic string rec_text(input [127:0] r);
    if (r[3:0] == 4'hF)
      return $sformatf(
          "frame-record frame=%0d flags=%02h count=%0d drops=%0d stall=%0d sat=%0d [%032h]",
          r[MDT_FREC_FRAME_LSB+:16],
          r[MDT_FREC_FLAGS_LSB+:8],
          r[MDT_FREC_COUNT_LSB+:7],
          r[MDT_FREC_DROP_LSB+:16],
          r[MDT_FREC_STALL_LSB+:16],
          r[MDT_FREC_SAT_LSB+:16],
          r
      );
    return $sformatf(
        "type=%0d chan=%0d index=%0d flags=%02h gain=%0d frame=%0d snr=%0d range=%0d amp=%0d [%032h]",
        r[3:0],
        r[7:4],
        r[9:8],
        r[19:12],
        $signed(
            r[27:20]
        ),
        r[47:32],
        r[63:48],
        r[82:64],
        $signed(
            r[113:96]
        ),
        r
    );
  endfunction

  function automatic string kind_text(input int kind);
    return (kind == GLS_CODED) ? "CODED" : "PULSE";
  endfunction

  // Photons of a channel and the dithers of the frame, for a failure report
  function automatic string stim_text(input int kind, input int frame, input int chan);
    string s;
    s = $sformatf(
        "%s frame, N 256, gate %0d, %0d shots, channel %0d timestamps (latency):",
        kind_text(
            kind
        ),
        GLS_GATE,
        GLS_SHOTS,
        chan
    );
    for (int shot = 0; shot < GLS_SHOTS; shot++) begin
      s = {s, $sformatf(" shot %0d dither %0d:", shot, dither_of[frame*GLS_SHOTS+shot])};
      for (int k = 0; k < GLS_EVENTS; k++)
      if (stim_ts(kind, shot, chan, k) >= 0)
        s = {s, $sformatf(" %0d(%0d)", stim_ts(kind, shot, chan, k), stim_lat(kind, k))};
    end
    return s;
  endfunction

  task automatic configure(input int kind);
    u_apb.wr(MDT_ADDR_CFG_MODE, (kind == GLS_CODED) ? 32'h5 : 32'h4);
    u_apb.wr(MDT_ADDR_CFG_BINS, 256);
    u_apb.wr(MDT_ADDR_CFG_BINW, 1);
    u_apb.wr(MDT_ADDR_CFG_GATE, GLS_GATE);
    u_apb.wr(MDT_ADDR_CFG_SHOTS, GLS_SHOTS);
    u_apb.wr(MDT_ADDR_CFG_PERIOD, GLS_PERIOD);
    u_apb.wr(MDT_ADDR_CFG_TDC_LAT, GLS_LAT);
    u_apb.wr(MDT_ADDR_CFG_CH_EN, 32'hFFFF);
    u_apb.wr(MDT_ADDR_CFG_SEED, MDT_RST_SEED);
    for (int j = 0; j < MDT_TAPS; j++) u_apb.wr(MDT_ADDR_FIR_COEF + 4 * j, fir_tap(j));
  endtask

  // Every sample is written, because the staging buffer is undefined after reset
  task automatic load_template();
    reg [31:0] v;
    int polls;
    u_apb.wr(MDT_ADDR_TPL_INDEX, 0);
    for (int i = 0; i < MDT_TPL_LEN; i++) u_apb.wr(MDT_ADDR_TPL_DATA, tpl_sample(i) & 32'hFFFF);
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    polls = 0;
    do begin
      u_apb.rd(MDT_ADDR_STATUS, v);
      polls++;
      if (polls > 400) gls_fail("STATUS.TPL_JOB stays high after LOAD_TPL");
    end while (v[MDT_STATUS_TPL_JOB]);
    if (!v[MDT_STATUS_TPL_VALID]) gls_fail("STATUS.TPL_VALID low after LOAD_TPL");
  endtask

  // --------------------------------------------------------------------------
  // Ring reading
  // --------------------------------------------------------------------------
  logic [127:0] ring_got[$];
  int ring_tail = 0;

  task automatic ring_init();
    u_apb.wr(MDT_ADDR_RING_BASE, RING_BASE);
    u_apb.wr(MDT_ADDR_RING_SIZE, RING_SIZE);
`ifdef MDT_GLS_MODEL
    u_mem.ring_base = RING_BASE;
    u_mem.ring_size = RING_SIZE;
`else
    u_mem.base = RING_BASE;
`endif
    ring_tail = 0;
  endtask

  task automatic ring_read();
    reg [31:0] head;
    int count;
    u_apb.rd(MDT_ADDR_RING_HEAD, head);
    if (head >= RING_SIZE)
      gls_fail($sformatf("RING_HEAD %0d outside a ring of %0d", head, RING_SIZE));
    count = 0;
    while (ring_tail != int'(head)) begin
      logic [ 31:0] addr;
      logic [127:0] rec;
      addr        = RING_BASE + 16 * ring_tail;
      rec[63:0]   = u_mem.peek(addr);
      rec[127:64] = u_mem.peek(addr + 8);
`ifdef MDT_GLS_MODEL
      if (!u_mem.slot_unread.exists(ring_tail) || !u_mem.slot_unread[ring_tail])
        gls_fail($sformatf(
                 "RING_HEAD %0d passed slot %0d before its write response", head, ring_tail));
      u_mem.release_slot(ring_tail);
`endif
      ring_got.push_back(rec);
      ring_tail = (ring_tail + 1) % RING_SIZE;
      count++;
    end
    if (count > 0) u_apb.wr(MDT_ADDR_RING_TAIL, ring_tail);
  endtask

  // --------------------------------------------------------------------------
  // Comparison of one frame
  // --------------------------------------------------------------------------
  task automatic compare_frame(input int kind, input int frame, input logic [127:0] frec);
    int got[NC];
    if (!exp_have[frame]) gls_fail($sformatf("no expected records for frame %0d", frame));
    if (exp_kind[frame] != kind)
      gls_fail($sformatf(
               "expected records of frame %0d are of a %s frame", frame, kind_text(exp_kind[frame])
               ));
    for (int s = 0; s < GLS_SHOTS; s++)
      if (dither_of[frame*GLS_SHOTS+s] != exp_dither[frame*GLS_SHOTS+s])
        gls_fail($sformatf(
                 "frame %0d shot %0d: dither %0d, expected %0d",
                 frame,
                 s,
                 dither_of[frame*GLS_SHOTS+s],
                 exp_dither[frame*GLS_SHOTS+s]
                 ));
    for (int c = 0; c < NC; c++) got[c] = 0;
    foreach (ring_got[i]) begin
      logic [127:0] r;
      int c;
      r = ring_got[i];
      c = r[7:4];
      if (r[3:0] != MDT_REC_TYPE_ECHO && r[3:0] != MDT_REC_TYPE_NONE)
        gls_fail($sformatf("frame %0d: unexpected record %s", frame, rec_text(r)));
      if (r[47:32] != frame)
        gls_fail($sformatf("frame %0d: record of another frame %s", frame, rec_text(r)));
      if (got[c] >= exp_cnt[frame*NC+c])
        gls_fail($sformatf(
                 "frame %0d channel %0d: extra record %s; stimulus: %s",
                 frame,
                 c,
                 rec_text(
                     r
                 ),
                 stim_text(
                     kind, frame, c
                 )
                 ));
      if (r !== exp_rec[(frame*NC+c)*4+got[c]])
        gls_fail($sformatf(
                 "frame %0d channel %0d record %0d: expected %s, seen %s; stimulus: %s",
                 frame,
                 c,
                 got[c],
                 rec_text(
                     exp_rec[(frame*NC+c)*4+got[c]]
                 ),
                 rec_text(
                     r
                 ),
                 stim_text(
                     kind, frame, c
                 )
                 ));
      got[c]++;
    end
    for (int c = 0; c < NC; c++)
      if (got[c] != exp_cnt[frame*NC+c])
        gls_fail($sformatf(
                 "frame %0d channel %0d: %0d records, expected %0d; stimulus: %s",
                 frame,
                 c,
                 got[c],
                 exp_cnt[frame*NC+c],
                 stim_text(
                     kind, frame, c
                 )
                 ));
    if ((frec & exp_fmask[frame]) !== (exp_frec[frame] & exp_fmask[frame]))
      gls_fail($sformatf(
               "frame %0d: expected %s, seen %s", frame, rec_text(exp_frec[frame]), rec_text(frec)
               ));
    sat_total += exp_frec[frame][MDT_FREC_SAT_LSB+:16];
    $display("frame %0d %s: %0d records and the frame record bit-exact, stall %0d", frame,
             kind_text(kind), ring_got.size(), frec[MDT_FREC_STALL_LSB+:16]);
  endtask

  // --------------------------------------------------------------------------
  // One frame: RUN, STOP after the first fire, records, interrupt
  // --------------------------------------------------------------------------
  task automatic run_frame(input int kind);
    reg   [ 31:0] v;
    logic [127:0] frec;
    int frame, first_id, start, polls;
    bit found;
    frame    = frames_run;
    first_id = fires_seen;
    configure(kind);
    if (kind == GLS_CODED) load_template();
    u_replay.kind     = kind;
    u_replay.first_id = first_id;
`ifdef MDT_GLS_MODEL
    model_arm(kind, first_id);
`endif
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
    start = edge_count;
    while (fires_seen == first_id) begin
      @(negedge clk);
      if (edge_count - start > 200) gls_fail($sformatf("no fire within 200 cycles of RUN"));
    end
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);

    // dithers of the shots, in the order they fire
    for (int s = 0; s < GLS_SHOTS; s++) begin
      while (fires_seen == first_id + s) @(negedge clk);
      dither_of[frame*GLS_SHOTS+s] = laser_dither;
    end

    ring_got.delete();
    found = 0;
    start = edge_count;
    while (!found) begin
      repeat (POLL_CYCLES) @(negedge clk);
      ring_read();
      if (ring_got.size() > 0) begin
        frec = ring_got[ring_got.size()-1];
        if (frec[3:0] == MDT_REC_TYPE_FRAME) begin
          void'(ring_got.pop_back());
          found = 1;
        end
      end
      if (edge_count - start > FRAME_LIMIT)
        gls_fail($sformatf("no frame record %0d cycles after RUN", FRAME_LIMIT));
    end
    polls = 0;
    do begin
      u_apb.rd(MDT_ADDR_STATUS, v);
      polls++;
      if (polls > 200) gls_fail($sformatf("block busy after frame %0d, STATUS %08h", frame, v));
    end while (v[MDT_STATUS_RUNNING] || v[MDT_STATUS_BUSY]);
    if (v[MDT_STATUS_BUF0_LSB+:3] != MDT_BUF_FREE || v[MDT_STATUS_BUF1_LSB+:3] != MDT_BUF_FREE)
      gls_fail($sformatf("buffers not free after frame %0d, STATUS %08h", frame, v));
    if (fires_seen != first_id + GLS_SHOTS)
      gls_fail($sformatf(
               "frame %0d fired %0d shots, expected %0d", frame, fires_seen - first_id, GLS_SHOTS));

`ifdef MDT_GLS_MODEL
    model_expect(kind, frame, first_id);
`endif
    compare_frame(kind, frame, frec);

    // FRAME_DONE alone, level interrupt, write one to clear
    if (irq !== 1'b1)
      gls_fail($sformatf("irq %b after frame %0d with FRAME_DONE enabled", irq, frame));
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (v !== 32'h1)
      gls_fail($sformatf("IRQ_STATUS %08h after frame %0d, FRAME_DONE alone expected", v, frame));
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1);
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (v !== 32'h0 || irq !== 1'b0)
      gls_fail($sformatf("IRQ_STATUS %08h, irq %b after the clear", v, irq));
    frames_run++;
  endtask

  // Statistics and channel counters of the last frame
  task automatic final_checks();
    reg [31:0] v;
    int last;
    last = frames_run - 1;
    u_apb.rd(MDT_ADDR_STAT_FRAMES, v);
    if (v !== frames_run) gls_fail($sformatf("STAT_FRAMES %0d, expected %0d", v, frames_run));
    u_apb.rd(MDT_ADDR_STAT_SAT, v);
    if (v !== sat_total) gls_fail($sformatf("STAT_SAT %0d, expected %0d", v, sat_total));
    u_apb.rd(MDT_ADDR_STAT_DROP, v);
    if (v !== 0) gls_fail($sformatf("STAT_DROP %0d", v));
    u_apb.rd(MDT_ADDR_STAT_RDROP, v);
    if (v !== 0) gls_fail($sformatf("STAT_REC_DROP %0d", v));
    u_apb.rd(MDT_ADDR_STAT_AXIERR, v);
    if (v !== 0) gls_fail($sformatf("STAT_AXI_ERR %0d", v));
    u_apb.rd(MDT_ADDR_STAT_TMO, v);
    if (v !== 0) gls_fail($sformatf("STAT_SHOT_TMO %0d", v));
    for (int c = 0; c < NC; c++) begin
      u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
      if (v !== exp_acc[last*NC+c])
        gls_fail($sformatf("CH_RATE[%0d] %08h, expected %0d accepted", c, v, exp_acc[last*NC+c]));
      u_apb.rd(MDT_ADDR_CH_OOG + 4 * c, v);
      if (v !== exp_oog[last*NC+c])
        gls_fail($sformatf("CH_OOG[%0d] %08h, expected %0d", c, v, exp_oog[last*NC+c]));
    end
  endtask

  // ==========================================================================
  // Start values of the netlist run
  // ==========================================================================
  // The frames run starts every flop without reset and every SRAM word from
  // a random 0/1 value, as the RTL run does. Icarus would otherwise keep the
  // X of unwritten pil_sorted slots in mdt_pil_bg, which the mapped compare
  // no longer masks. The reset check keeps its all-X start.
`ifdef MDT_GLS_INIT
`include "gls_init.svh"
`endif

  initial begin : start_values
    string  check;
    integer seed;
    reg     [31:0] draw;
    if ($value$plusargs("gls_seed=%d", seed)) begin
      check = "all";
      void'($value$plusargs("gls_check=%s", check));
      if (check == "reset") gls_fail("the reset check starts from X and takes no +gls_seed");
`ifdef MDT_GLS_INIT
      $display("GLS random start values for %0d flip-flops without reset, seed %0d",
               GLS_INIT_FLOPS, seed);
      $display("GLS random start values for %0d words in %0d SRAM macros", GLS_INIT_WORDS,
               GLS_INIT_MACROS);
      // middle bit, because the low bits of a congruential generator repeat
      // after a short period
      for (int i = 0; i < GLS_INIT_FLOPS; i++) begin
        draw = $random(seed);
        gls_init_bits[i] = draw[16];
      end
      gls_init_macros(seed);
      // Icarus merges delayed_D with the net on D, so the force reaches that
      // net and every flop on it. Release 1 ns after the edge, before any
      // output is sampled on the falling edge.
      gls_init_force();
      @(posedge clk);
      #1;
      gls_init_release();
`else
      gls_fail("+gls_seed given to a bench built without the start-value list");
`endif
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // +gls_check=reset|pulse|coded|all, +gls_limit=<cycles>, and the expected
  // records file: +gls_expect_out=<file> with the model, +gls_expect=<file>
  // without it
  initial begin
    string path;
    bit pulse_on, coded_on;
    void'($value$plusargs("gls_check=%s", check_sel));
    void'($value$plusargs("gls_limit=%d", cycle_limit));
    pulse_on = (check_sel == "all" || check_sel == "pulse");
    coded_on = (check_sel == "all" || check_sel == "coded");
    if (!pulse_on && !coded_on && check_sel != "reset")
      gls_fail($sformatf("unknown check %s (reset, pulse, coded or all)", check_sel));
    for (int f = 0; f < FRAMES_MAX; f++) exp_have[f] = 0;
`ifdef MDT_GLS_MODEL
    if ($value$plusargs("gls_expect_out=%s", path)) begin
      expect_fd = $fopen(path, "w");
      if (expect_fd == 0) gls_fail($sformatf("cannot write %s", path));
    end
`else
    if (pulse_on || coded_on) begin
      if (!$value$plusargs("gls_expect=%s", path))
        gls_fail("frames need +gls_expect=<file> from a run with the reference model");
      read_expect(path);
    end
`endif
    if (GLS_MAX_BINS != 0) $display("GLS mdt_top MAX_BINS %0d, check %s", GLS_MAX_BINS, check_sel);
    else $display("GLS mdt_top default MAX_BINS, check %s", check_sel);

    reset_check();
    sweep_check();
    if (pulse_on || coded_on) begin
      u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << 0);
      ring_init();
      if (pulse_on) run_frame(GLS_PULSE);
      if (coded_on) run_frame(GLS_CODED);
      final_checks();
    end
    if (expect_fd != 0) $fclose(expect_fd);

    verdict_done = 1;
    $display("GLS cycles %0d", edge_count);
    $display("GLS PASS");
    $finish(0);
  end

endmodule
