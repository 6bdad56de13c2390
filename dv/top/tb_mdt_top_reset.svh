// ============================================================================
// tb_mdt_top_reset.svh : port timing around the reset release
// ============================================================================

// Edges after rst_n rises
localparam RP_LEAVE = 3;
localparam RP_READY = 5;
localparam RP_SWEEP_LAST = 1027;
localparam RP_SWEEP_READ_HIGH = 1028;
localparam RP_FIRE_EARLIEST = 1028;
localparam RP_RUN_FIRE = 8;
localparam RP_FIRE_WAIT = 4000;
localparam RP_HOLD = 6;
localparam RP_RUN_EDGE = 400;

// ============================================================================
// Port monitor
// ============================================================================
// rp_edge is the index of the rising edge since rst_n rose, 0 in reset.
// Each *_first holds the first edge of its event after the last release,
// -1 while none has been seen.
int          rp_edge = 0;
int          rp_reset_edges = 0;
int          rp_pready_first = -1;
int          rp_bready_first = -1;
int          rp_done_first = -1;
int          rp_done_waits = 0;
int          rp_access_first = -1;
int          rp_aw_first = -1;
logic [31:0] rp_aw_addr = '0;
int          rp_w_first = -1;
int          rp_b_first = -1;
int          rp_fire_first = -1;
logic [ 7:0] rp_fire_dither = '0;
logic [15:0] rp_fire_id = '0;
int          rp_irq_first = -1;
int          rp_held_bad = -1;
int          rp_slverr_bad = -1;
bit          rp_w_mid = 0;
bit          rp_watch = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    rp_edge = 0;
    rp_reset_edges++;
    if (rp_watch && rp_reset_edges > 1 && rp_held_bad < 0 &&
        (laser_dither !== 8'h00 || laser_shot_id !== 16'h0000))
      rp_held_bad = 0;
    rp_pready_first = -1;
    rp_bready_first = -1;
    rp_done_first   = -1;
    rp_done_waits   = 0;
    rp_access_first = -1;
    rp_aw_first     = -1;
    rp_w_first      = -1;
    rp_b_first      = -1;
    rp_fire_first   = -1;
    rp_irq_first    = -1;
    rp_w_mid        = 0;
  end else begin
    rp_edge++;
    rp_reset_edges = 0;
    if (pready === 1'b1 && rp_pready_first < 0) rp_pready_first = rp_edge;
    if (bready === 1'b1 && rp_bready_first < 0) rp_bready_first = rp_edge;
    if (psel && penable && rp_done_first < 0) begin
      if (rp_access_first < 0) rp_access_first = rp_edge;
      if (pready === 1'b1) rp_done_first = rp_edge;
      else rp_done_waits++;
    end
    if (awvalid === 1'b1 && rp_aw_first < 0) begin
      rp_aw_first = rp_edge;
      rp_aw_addr  = awaddr;
    end
    if (wvalid === 1'b1 && rp_w_first < 0) rp_w_first = rp_edge;
    if (wvalid === 1'b1 && wready === 1'b1) rp_w_mid = (wlast !== 1'b1);
    if (bvalid === 1'b1 && bready === 1'b1 && rp_b_first < 0) rp_b_first = rp_edge;
    if (irq === 1'b1 && rp_irq_first < 0) rp_irq_first = rp_edge;
    if (laser_fire === 1'b1 && rp_fire_first < 0) begin
      rp_fire_first  = rp_edge;
      rp_fire_dither = laser_dither;
      rp_fire_id     = laser_shot_id;
    end
    if (rp_watch && rp_fire_first < 0 && rp_held_bad < 0 &&
        (laser_dither !== 8'h00 || laser_shot_id !== 16'h0000))
      rp_held_bad = rp_edge;
    if (rp_watch && rp_slverr_bad < 0 && pslverr === 1'b1 && !(psel && penable && pready === 1'b1))
      rp_slverr_bad = rp_edge;
  end
end

// ============================================================================
// Reset helpers
// ============================================================================
// Edge index of the meet monitor for edge k after the release
function automatic int rp_at(input int k);
  return meet_release + k - 1;
endfunction

task automatic rp_forget();
  forget_history();
  frames_checked = 0;
  sat_total      = 0;
  stall_frames   = 0;
  rec_offered    = 0;
  ring_total     = 0;
endtask

// Asserts reset at once, holds it, and releases rst_n 1 ns after a rising
// edge, so that the next rising edge is edge 1. Returns after edge 1, once
// the meet monitor has its release edge.
task automatic rp_reset_now(input int hold);
  reset_assert_async();
  repeat (hold) @(negedge clk);
  @(posedge clk);
  #1 rst_n = 1'b1;
  rp_forget();
  @(posedge clk);
  #1;
endtask

task automatic rp_reset(input int hold);
  @(negedge clk);
  rp_reset_now(hold);
endtask

// Returns 1 ns after edge k
task automatic rp_wait_edge(input int k);
  while (!(rst_n && rp_edge >= k)) begin
    @(posedge clk);
    #1;
  end
endtask

// pready and bready low up to edge 4 and high from edge 5
task automatic rp_check_ready(input string where);
  rp_wait_edge(RP_READY + 1);
  if (rp_pready_first != RP_READY || rp_bready_first != RP_READY)
    dv_fail_late($sformatf(
                 "%s: pready first high on edge %0d, bready on %0d, both %0d expected",
                 where,
                 rp_pready_first,
                 rp_bready_first,
                 RP_READY
                 ));
endtask

// Outputs that must stay quiet after the release
task automatic rp_check_quiet(input string where);
  if (rp_held_bad >= 0)
    dv_fail_late($sformatf(
                 "%s: laser_dither or laser_shot_id nonzero before the first fire (edge %0d, 0 in reset)",
                 where,
                 rp_held_bad
                 ));
  if (rp_slverr_bad >= 0)
    dv_fail_late($sformatf(
                 "%s: pslverr high outside a completing access on edge %0d", where, rp_slverr_bad));
endtask

// Every counter and per-channel count at its reset value
task automatic rp_check_counts(input string where);
  logic [31:0] v;
  for (int a = MDT_ADDR_STAT_DROP; a <= MDT_ADDR_STAT_TMO; a += 4) begin
    u_apb.rd(a[11:0], v);
    if (v != 0) dv_fail_late($sformatf("%s: register %03h reads %0d, 0 expected", where, a, v));
  end
  for (int c = 0; c < NC; c++) begin
    u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
    if (v != 0) dv_fail_late($sformatf("%s: CH_RATE[%0d] %08h, 0 expected", where, c, v));
    u_apb.rd(MDT_ADDR_CH_OOG + 4 * c, v);
    if (v != 0) dv_fail_late($sformatf("%s: CH_OOG[%0d] %08h, 0 expected", where, c, v));
  end
  u_apb.rd(MDT_ADDR_RING_HEAD, v);
  if (v != 0) dv_fail_late($sformatf("%s: RING_HEAD %0d, 0 expected", where, v));
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v != 0) dv_fail_late($sformatf("%s: IRQ_STATUS %02h, 0 expected", where, v));
endtask

// RUN whose access phase ends on edge k after the release
task automatic rp_run_at(input int k, input logic [15:0] seed, output int ended);
  logic [31:0] v;
  bit err;
  u_laser.seed_lfsr(seed);
  u_laser.restart();
  meet_transfer_at(rp_at(k), 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN, v, err, ended);
  if (ended < 0 || err) dv_fail($sformatf("RUN on edge %0d after the release not made", k));
  ended = ended - meet_release + 1;
endtask

task automatic rp_wait_fire(input string where);
  int waited;
  waited = 0;
  while (rp_fire_first < 0) begin
    @(negedge clk);
    waited++;
    if (waited > RP_FIRE_WAIT) dv_fail($sformatf("%s: no fire in %0d cycles", where, RP_FIRE_WAIT));
  end
endtask

// Small PULSE setting with a dark last shot
function automatic mdt_cfg_t rp_cfg();
  mdt_cfg_t cfg;
  cfg        = meet_cfg();
  cfg.gate   = 0;
  cfg.binw   = MDT_BINW_1;
  cfg.lat    = 16;
  cfg.period = 300;
  return cfg;
endfunction

// ============================================================================
// APB
// ============================================================================
// One access with its setup phase on edge `setup`. CFG_GATE is written
// before the reset, so a read that returns 0 shows the reset value.
task automatic rp_apb_point(input bit write, input int setup, input logic [11:0] addr,
                            input logic [31:0] value);
  logic [31:0] v;
  bit err;
  int done_expected;
  string where;
  where = $sformatf("%s of %03h with setup on edge %0d", write ? "write" : "read", addr, setup);
  u_apb.wr(MDT_ADDR_CFG_GATE, 32'h1234);
  rp_reset(RP_HOLD);
  if (setup > 1) rp_wait_edge(setup - 1);
  if (write) u_apb.write(addr, value, 4'hF, err);
  else u_apb.read(addr, v, err);
  done_expected = (setup + 1 > RP_READY) ? setup + 1 : RP_READY;
  $display(
      "RESET-APB %s: access from edge %0d, done on edge %0d after %0d wait states, data %08h, error %0d",
      where, rp_access_first, rp_done_first, rp_done_waits, write ? value : v, err);
  if (rp_access_first != setup + 1)
    dv_fail($sformatf("%s: access phase on edge %0d, planned %0d", where, rp_access_first, setup + 1
            ));
  if (rp_done_first != done_expected || rp_done_waits != done_expected - setup - 1)
    dv_fail_late($sformatf(
                 "%s: done on edge %0d with %0d wait states, edge %0d expected",
                 where,
                 rp_done_first,
                 rp_done_waits,
                 done_expected
                 ));
  if (err) dv_fail_late($sformatf("%s: PSLVERR", where));
  if (write) begin
    u_apb.rd(addr, v);
    if (v != value) dv_fail_late($sformatf("%s: reads back %08h", where, v));
  end else if (v != value) begin
    dv_fail_late($sformatf("%s: returned %08h, %08h expected", where, v, value));
  end
  rp_check_ready(where);
endtask

// STATUS read ending on edge k: SWEEP high and RUNNING low up to the end
// of the sweep plus the read lag, SWEEP low after it. With a RUN written
// in the sweep RUNNING rises as SWEEP falls, and the STOP that follows the
// read cancels the first frame before its fire.
task automatic rp_sweep_point(input int k, input bit with_run);
  logic [31:0] v;
  bit err;
  mdt_cfg_t cfg;
  int op, run, ticket, stop_edge;
  logic [31:0] expected;
  rp_reset(RP_HOLD);
  if (with_run) begin
    cfg = rp_cfg();
    rp_wait_edge(RP_READY - 1);
    meet_setup(cfg);
    rp_run_at(RP_RUN_EDGE, cfg.seed, run);
  end
  meet_transfer_at(rp_at(k), 0, MDT_ADDR_STATUS, 0, v, err, op);
  if (op != rp_at(k) || err) dv_fail($sformatf("STATUS read on edge %0d not made", k));
  ticket = meet_transfers;
  if (with_run) u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  $display("RESET-SWEEP STATUS read ending on edge %0d%s: %08h", k,
           with_run ? " after a RUN in the sweep" : "", v);
  expected = (k <= RP_SWEEP_READ_HIGH) ? 32'h1 << MDT_STATUS_SWEEP :
      with_run ? 32'h1 << MDT_STATUS_RUNNING : 32'h0;
  if ((v & 32'((1 << MDT_STATUS_SWEEP) | (1 << MDT_STATUS_RUNNING))) != expected ||
      (!with_run && v != expected))
    dv_fail_late($sformatf(
                 "STATUS on edge %0d: %08h, %08h expected%s",
                 k,
                 v,
                 expected,
                 with_run ? " in SWEEP and RUNNING" : ""
                 ));
  if (with_run) begin
    stop_edge = meet_access[ticket] - meet_release + 1;
    stop_and_drain();
    $display("RESET-SWEEP STOP on edge %0d, first fire on edge %0d", stop_edge, rp_fire_first);
    if (rp_fire_first > stop_edge + 1)
      dv_fail_late($sformatf("fire on edge %0d after a STOP on edge %0d", rp_fire_first, stop_edge
                   ));
    final_checks(frames_checked);
  end
endtask

// Reset inside the access phase of a read or a write of CFG_GATE: the
// transfer completes on edge 5, a read with the reset value
task automatic rp_apb_in_flight(input bit write);
  logic [31:0] v;
  bit err;
  string where;
  where = write ? "write in flight" : "read in flight";
  u_apb.wr(MDT_ADDR_CFG_GATE, 32'h1234);
  @(negedge clk);
  fork
    if (write) u_apb.write(MDT_ADDR_CFG_GATE, 32'h0777, 4'hF, err);
    else u_apb.read(MDT_ADDR_CFG_GATE, v, err);
    begin
      @(posedge clk);
      while (!(psel && !penable)) @(posedge clk);
      @(negedge clk);
      #1;
      if (!(psel && penable)) dv_fail("APB access phase not reached");
      rp_reset_now(RP_HOLD);
    end
  join
  $display("RESET-APB %s: done on edge %0d, data %08h, error %0d", where, rp_done_first,
           write ? 32'h0777 : v, err);
  if (rp_done_first != RP_READY)
    dv_fail_late($sformatf("%s: done on edge %0d, %0d expected", where, rp_done_first, RP_READY));
  if (err) dv_fail_late($sformatf("%s: PSLVERR", where));
  if (!write && v != 32'(MDT_RST_GATE))
    dv_fail_late($sformatf(
                 "%s: returned %08h, the reset value %08h expected", where, v, 32'(MDT_RST_GATE)));
  if (write) begin
    u_apb.rd(MDT_ADDR_CFG_GATE, v);
    if (v != 32'h0777) dv_fail_late($sformatf("%s: CFG_GATE reads %08h after reset", where, v));
  end
  rp_check_ready(where);
endtask

task automatic case_reset_port_apb();
  rp_watch = 1;
  rp_apb_point(0, RP_READY - 2, MDT_ADDR_CFG_GATE, 32'(MDT_RST_GATE));
  rp_apb_point(0, RP_READY - 1, MDT_ADDR_CFG_GATE, 32'(MDT_RST_GATE));
  rp_apb_point(0, RP_READY, MDT_ADDR_CFG_GATE, 32'(MDT_RST_GATE));
  rp_apb_point(1, RP_READY - 2, MDT_ADDR_CFG_GATE, 32'h0000_0ABC);
  rp_apb_point(1, RP_READY - 1, MDT_ADDR_CFG_GATE, 32'h0000_0ABD);
  rp_apb_point(0, RP_READY - 1, MDT_ADDR_STATUS, 32'h1 << MDT_STATUS_SWEEP);
  rp_apb_point(0, RP_READY - 1, MDT_ADDR_ID, MDT_ID_VALUE);
  rp_sweep_point(RP_SWEEP_READ_HIGH, 0);
  rp_sweep_point(RP_SWEEP_READ_HIGH + 1, 0);
  rp_sweep_point(RP_SWEEP_READ_HIGH, 1);
  rp_sweep_point(RP_SWEEP_READ_HIGH + 1, 1);
  rp_apb_in_flight(0);
  rp_apb_in_flight(1);
  rp_check_quiet("APB");
  rp_check_counts("APB after the last reset");
  wait_sweep_done();
endtask

// ============================================================================
// TDC
// ============================================================================
// Forced events on the channels of `mask`, seen on edges k to
// k + count - 1. force_time replaces every channel's timestamp, so it is
// used only where the TDC model drives no event.
task automatic rp_force_events(input int k, input int count, input logic [NC-1:0] mask,
                               input int ts);
  rp_wait_edge(k - 1);
  @(negedge clk);
  force_valid = mask;
  for (int c = 0; c < NC; c++) force_time[16*c+:16] = 16'(ts);
  repeat (count) @(negedge clk);
  force_valid = '0;
endtask

// First shot after reset. Channel 1 gets one event seen on F + 1, the
// first edge on which an event can be taken, and channel 0 one forced
// event on F, where it still belongs to no shot. Forced events on every
// channel on edges 3 and 4 and in the last cycle of the sweep fall before
// the first shot. The frame has one shot, and the STOP after it leaves
// CH_RATE of that frame to be read.
task automatic rp_tdc_run(input bit scout, input int fire_planned, output int fire);
  mdt_cfg_t cfg;
  int run;
  logic [31:0] rate0, rate1, oog0, oog1;
  cfg       = rp_cfg();
  cfg.shots = 1;
  cfg.chen  = 16'h0003;
  rp_reset(RP_HOLD);
  fork
    rp_force_events(RP_LEAVE, 2, '1, 10);
    begin
      rp_wait_edge(RP_READY - 1);
      configure(cfg);
      ring_setup(RING_BASE, 256);
    end
  join
  u_mem.aw_stall_pct = 0;
  u_mem.w_stall_pct  = 0;
  u_mem.b_delay_min  = 4;
  u_mem.b_delay_max  = 0;
  u_tdc.clear_photons();
  u_tdc.clear_directed();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 1;
  u_tdc.range_lsb       = 3000;
  u_contract.check_rate = 0;
  u_tdc.add_directed(0, 1, 10, 1);
  rp_run_at(RP_RUN_EDGE, cfg.seed, run);
  fork
    rp_force_events(RP_SWEEP_LAST, 1, '1, 10);
    if (!scout) rp_force_events(fire_planned, 1, 16'h0001, 10);
  join
  rp_wait_fire("first shot for the TDC");
  fire = rp_fire_first;
  $display("RESET-TDC %s: RUN on edge %0d, first fire on edge %0d", scout ? "scout" : "point", run,
           fire);
  if (!scout && fire != fire_planned)
    dv_fail($sformatf("first fire on edge %0d, the scout gave %0d", fire, fire_planned));
  rp_wait_edge(fire + 60);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  final_checks(frames_checked);
  if (scout) return;
  u_apb.rd(MDT_ADDR_CH_RATE, rate0);
  u_apb.rd(MDT_ADDR_CH_RATE + 4, rate1);
  u_apb.rd(MDT_ADDR_CH_OOG, oog0);
  u_apb.rd(MDT_ADDR_CH_OOG + 4, oog1);
  $display(
      "RESET-TDC event on F: CH_RATE[0] %08h CH_OOG[0] %0d; event on F + 1: CH_RATE[1] %08h CH_OOG[1] %0d",
      rate0, oog0, rate1, oog1);
  if (rate0 != 0 || oog0 != 0)
    dv_fail_late($sformatf(
                 "event on the fire edge counted: CH_RATE[0] %08h CH_OOG[0] %0d", rate0, oog0));
  if (rate1 != 32'h1 || oog1 != 0)
    dv_fail_late($sformatf(
                 "event on F + 1: CH_RATE[1] %08h CH_OOG[1] %0d, 1 accepted expected", rate1, oog1
                 ));
  if (frames_checked != 1)
    dv_fail_late($sformatf("%0d frames after reset, 1 expected", frames_checked));
endtask

// Reset during a burst of events that runs on across the release
task automatic rp_tdc_in_flight();
  mdt_cfg_t cfg;
  int tries;
  cfg = rp_cfg();
  cfg.chen = 16'hFFFF;
  meet_setup(cfg);
  u_tdc.directed = 0;
  photons_default(cfg, 4.0, 30.0);
  u_tdc.range_lsb = 2500;
  start_run();
  run_frames(1);
  tries = 0;
  while (u_tdc.idle()) begin
    @(negedge clk);
    tries++;
    if (tries > 100000) dv_fail("no events in flight for the TDC reset");
  end
  @(negedge clk);
  force_valid = '1;
  for (int c = 0; c < NC; c++) force_time[16*c+:16] = 16'(20 + c);
  repeat (2) @(negedge clk);
  rp_reset_now(RP_HOLD);
  rp_wait_edge(RP_READY - 1);
  @(negedge clk);
  force_valid = '0;
  $display("RESET-TDC burst on every channel from 2 edges before the reset up to edge %0d",
           RP_READY);
  rp_check_counts("TDC after a reset in a burst");
  wait_sweep_done();
  configure(cfg);
  ring_setup(RING_BASE, 1024);
  start_run();
  run_frames(2);
  stop_and_drain();
  final_checks(frames_checked);
endtask

task automatic case_reset_port_tdc();
  int fire, fire_scout;
  rp_watch = 1;
  rp_tdc_run(1, 0, fire_scout);
  rp_tdc_run(0, fire_scout, fire);
  rp_tdc_in_flight();
  rp_check_quiet("TDC");
endtask

// ============================================================================
// AXI
// ============================================================================
// A SLVERR response offered from reset on is refused while bready is low
// and taken on edge 5. It is ignored, and the first burst of the next run
// starts at RING_BASE.
task automatic rp_axi_after(input string where, input int stale_before);
  mdt_cfg_t cfg;
  rp_check_ready(where);
  rp_wait_edge(300);
  $display("RESET-AXI %s: bready from edge %0d, stale response taken on edge %0d (%0d taken)",
           where, rp_bready_first, rp_b_first, u_mem.stale_taken - stale_before);
  if (rp_b_first != RP_READY || u_mem.stale_taken != stale_before + 1)
    dv_fail_late($sformatf(
                 "%s: stale response taken on edge %0d, %0d expected", where, rp_b_first, RP_READY
                 ));
  if (rp_aw_first >= 0 || rp_w_first >= 0 || rp_irq_first >= 0)
    dv_fail_late($sformatf(
                 "%s: awvalid on edge %0d, wvalid on %0d, irq on %0d before any RUN",
                 where,
                 rp_aw_first,
                 rp_w_first,
                 rp_irq_first
                 ));
  rp_check_counts(where);

  wait_sweep_done();
  cfg = rp_cfg();
  meet_setup(cfg);
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h3F);
  start_run();
  run_frames(2);
  stop_and_drain();
  final_checks(frames_checked);
  $display(
      "RESET-AXI %s: first fire on edge %0d, first AWVALID on edge %0d at %08h, first WVALID on %0d",
      where, rp_fire_first, rp_aw_first, rp_aw_addr, rp_w_first);
  if (rp_aw_first <= rp_fire_first || rp_w_first <= rp_fire_first)
    dv_fail_late($sformatf(
                 "%s: AWVALID on edge %0d, WVALID on %0d, first fire on %0d",
                 where,
                 rp_aw_first,
                 rp_w_first,
                 rp_fire_first
                 ));
  if (rp_aw_addr != RING_BASE)
    dv_fail_late($sformatf(
                 "%s: first burst at %08h, RING_BASE %08h expected", where, rp_aw_addr, RING_BASE));
endtask

// Reset with bursts outstanding and one burst partly written
task automatic rp_axi_in_flight();
  mdt_cfg_t cfg;
  int tries, stale_before;
  cfg      = rp_cfg();
  cfg.chen = 16'hFFFF;
  meet_setup(cfg);
  u_mem.w_stall_pct = 60;
  u_mem.b_delay_min = 200;
  u_mem.b_delay_max = 0;
  start_run();
  tries = 0;
  while (!(u_mem.outstanding >= 2 && rp_w_mid)) begin
    @(negedge clk);
    tries++;
    if (tries > 200000) dv_fail("never found bursts outstanding with a burst partly written");
  end
  $display("RESET-AXI reset with %0d bursts outstanding and a burst partly written",
           u_mem.outstanding);
  stale_before = u_mem.stale_taken;
  fork
    rp_reset_now(RP_HOLD);
    begin
      #4;
      u_mem.offer_stale(2'b10, 400);
    end
  join
  u_mem.w_stall_pct = 0;
  u_mem.b_delay_min = MEET_DELAY;
  rp_axi_after("bursts outstanding", stale_before);
endtask

task automatic case_reset_port_axi();
  int stale_before;
  rp_watch = 1;
  stale_before = u_mem.stale_taken;
  @(negedge clk);
  fork
    rp_reset_now(RP_HOLD);
    begin
      #4;
      u_mem.offer_stale(2'b10, 400);
    end
  join
  rp_axi_after("idle", stale_before);
  rp_axi_in_flight();
  rp_check_quiet("AXI");
endtask

// ============================================================================
// Laser
// ============================================================================
// RUN on edge `run_edge` with the setting written before it, DITHER on and
// a seed of its own. The first fire keeps F >= 1,028 and F >= R + 8, with
// shot ID 0 and the dither of the new seed.
task automatic rp_laser_point(input int run_edge, input logic [15:0] seed);
  mdt_cfg_t cfg;
  int run;
  string where;
  cfg      = rp_cfg();
  cfg.mode = 3'b1 << MDT_MODE_DITHER;
  cfg.seed = seed;
  rp_reset(RP_HOLD);
  rp_wait_edge(RP_READY - 1);
  meet_setup(cfg);
  rp_run_at(run_edge, seed, run);
  where = $sformatf("RUN on edge %0d", run);
  rp_wait_fire(where);
  $display("RESET-LASER %s: first fire on edge %0d, shot ID %0d, dither %02h", where,
           rp_fire_first, rp_fire_id, rp_fire_dither);
  if (rp_fire_first < RP_FIRE_EARLIEST || rp_fire_first < run + RP_RUN_FIRE)
    dv_fail_late($sformatf(
                 "%s: first fire on edge %0d, not before %0d allowed",
                 where,
                 rp_fire_first,
                 (run + RP_RUN_FIRE > RP_FIRE_EARLIEST) ? run + RP_RUN_FIRE : RP_FIRE_EARLIEST
                 ));
  if (rp_fire_id != 0 || rp_fire_dither != seed[7:0])
    dv_fail_late($sformatf(
                 "%s: first fire with shot ID %0d and dither %02h, 0 and %02h expected",
                 where,
                 rp_fire_id,
                 rp_fire_dither,
                 seed[7:0]
                 ));
  run_frames(1);
  stop_and_drain();
  final_checks(frames_checked);
endtask

// RUN in the first access after reset with the reset settings, then reset
// while the laser runs. No fire may follow until a new RUN, whose first
// fire has shot ID 0 and the dither of the new seed.
task automatic rp_laser_in_flight();
  mdt_cfg_t cfg;
  int run, quiet_until;
  cfg = cfg_default();
  bfm_follow(cfg);
  cfg_now = cfg;
  u_tdc.clear_photons();
  u_tdc.directed = 0;
  u_tdc.dark_all = 1;
  rp_reset(RP_HOLD);
  rp_run_at(RP_READY, MDT_RST_SEED, run);
  rp_wait_fire("RUN in the first access");
  $display(
      "RESET-LASER RUN on edge %0d with the reset settings: first fire on edge %0d, shot ID %0d, dither %02h",
      run, rp_fire_first, rp_fire_id, rp_fire_dither);
  if (rp_fire_first < RP_FIRE_EARLIEST || rp_fire_first < run + RP_RUN_FIRE)
    dv_fail_late($sformatf("RUN on edge %0d: first fire on edge %0d", run, rp_fire_first));
  if (rp_fire_id != 0 || rp_fire_dither != 0)
    dv_fail_late($sformatf(
                 "RUN on edge %0d: first fire with shot ID %0d and dither %02h",
                 run,
                 rp_fire_id,
                 rp_fire_dither
                 ));
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h3F);
  rp_wait_edge(rp_fire_first + 200);

  // reset in the first shot of a running frame
  rp_reset(RP_HOLD);
  u_tdc.dark_all = 0;
  quiet_until = RP_SWEEP_LAST + 1000;
  rp_wait_edge(quiet_until);
  if (rp_fire_first >= 0 || rp_irq_first >= 0)
    dv_fail_late(
        $sformatf(
        "laser reset: fire on edge %0d, irq on %0d without a RUN", rp_fire_first, rp_irq_first));
  rp_check_counts("laser after a reset in a run");
  cfg      = rp_cfg();
  cfg.mode = 3'b1 << MDT_MODE_DITHER;
  cfg.seed = 16'h5A3C;
  meet_setup(cfg);
  start_run();
  rp_wait_fire("RUN after the reset in a run");
  $display("RESET-LASER after the reset in a run: first fire on edge %0d, shot ID %0d, dither %02h",
           rp_fire_first, rp_fire_id, rp_fire_dither);
  if (rp_fire_id != 0 || rp_fire_dither != cfg.seed[7:0])
    dv_fail_late(
        $sformatf(
        "first fire after the reset with shot ID %0d and dither %02h", rp_fire_id, rp_fire_dither));
  run_frames(2);
  stop_and_drain();
  final_checks(frames_checked);
endtask

task automatic case_reset_port_laser();
  rp_watch = 1;
  rp_laser_point(RP_RUN_EDGE, 16'h1D2B);
  rp_laser_point(RP_SWEEP_LAST, 16'h0F0F);
  rp_laser_point(RP_SWEEP_LAST + 1, 16'hBEEF);
  rp_laser_in_flight();
  rp_check_quiet("laser");
endtask

// ============================================================================
// Dispatch
// ============================================================================
function automatic bit reset_port_case_known(input string name);
  return name inside {"reset_port_apb", "reset_port_tdc", "reset_port_axi", "reset_port_laser"};
endfunction

task automatic reset_port_case_run(input string name);
  case (name)
    "reset_port_apb": case_reset_port_apb();
    "reset_port_tdc": case_reset_port_tdc();
    "reset_port_axi": case_reset_port_axi();
    "reset_port_laser": case_reset_port_laser();
    default: dv_fail({"no reset port case ", name});
  endcase
endtask
