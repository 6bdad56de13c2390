// ============================================================================
// mdt_seq_chk.sv : mdt_seq period, last-of-shot and pulse assertions
// ============================================================================

module mdt_seq_chk (
    clk,
    rst_n,
    tdc_last,
    sch_acq_snap,
    laser_fire,
    seq_fire,
    seq_frame_start,
    seq_acq,
    seq_last_shot,
    seq_shots_done,
    seq_shot_timeout,
    seq_stall,
    seq_owed,
    sch_seq_pending,
    seq_first_go,
    seq_held
);

  parameter NUM_CHANNELS = 16;

  `include "mdt_defs.vh"

  localparam int NC = NUM_CHANNELS;

  input logic clk;
  input logic rst_n;
  input logic [NC-1:0] tdc_last;
  input logic [MDT_SNAP_W-1:0] sch_acq_snap;
  input logic laser_fire;
  input logic seq_fire;
  input logic seq_frame_start;
  input logic seq_acq;
  input logic seq_last_shot;
  input logic seq_shots_done;
  input logic seq_shot_timeout;
  input logic seq_stall;
  input logic [NC-1:0] seq_owed;
  input logic sch_seq_pending;
  input logic seq_first_go;
  input logic seq_held;

  // --------------------------------------------------------------------------
  // Shadow of fire spacing, outstanding and owed last-of-shot
  // --------------------------------------------------------------------------
  logic                 fired;
  int unsigned          since_fire;
  logic        [NC-1:0] outstanding;
  logic        [NC-1:0] owed;
  logic        [NC-1:0] paid;

  wire         [  15:0] snap_period = sch_acq_snap[MDT_CFG_PERIOD_LSB+:16];
  wire         [NC-1:0] snap_chen = sch_acq_snap[MDT_CFG_CHEN_LSB+:NC];

  // The timeout pulse comes one cycle after the decision, so the debt is
  // formed here from the state before the pulse
  wire         [NC-1:0] owed_eff = seq_shot_timeout ? owed | (outstanding & ~paid) : owed;
  wire         [NC-1:0] last_owed = tdc_last & owed_eff;
  wire         [NC-1:0] last_own = tdc_last & ~owed_eff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired       <= 1'b0;
      since_fire  <= 0;
      outstanding <= '0;
      owed        <= '0;
      paid        <= '0;
    end else begin
      owed <= owed_eff & ~last_owed;
      if (laser_fire) begin
        fired       <= 1'b1;
        since_fire  <= 1;
        outstanding <= snap_chen & ~last_own;
        paid        <= last_owed;
      end else begin
        if (since_fire < 32'h7fff_ffff) since_fire <= since_fire + 1;
        outstanding <= seq_shot_timeout ? '0 : (outstanding & ~last_own);
        paid        <= paid | last_owed;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fire rules
  // --------------------------------------------------------------------------
  a_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      laser_fire && fired |-> since_fire >= snap_period)
  else
    $error(
        "TEST FAILED: fire %0d cycles after the previous one, CFG_PERIOD %0d",
        since_fire,
        snap_period
    );

  a_last_of_shot :
  assert property (@(posedge clk) disable iff (!rst_n) laser_fire |-> outstanding == '0)
  else $error("TEST FAILED: fire while last-of-shot outstanding on %h", outstanding);

  a_timeout_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_shot_timeout |-> fired && since_fire == MDT_SHOT_TIMEOUT && outstanding != '0)
  else $error("TEST FAILED: shot timeout %0d cycles after the fire", since_fire);

  a_timeout_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fired && !laser_fire && since_fire == MDT_SHOT_TIMEOUT && outstanding != '0 |->
      seq_shot_timeout)
  else $error("TEST FAILED: last-of-shot missing at the timeout and no seq_shot_timeout");

  a_owed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_owed == owed_eff)
  else $error("TEST FAILED: owed last-of-shot %h, expected %h", seq_owed, owed_eff);

  a_fire_alias :
  assert property (@(posedge clk) disable iff (!rst_n) laser_fire == seq_fire)
  else $error("TEST FAILED: laser_fire and seq_fire differ");

  a_start_fires :
  assert property (@(posedge clk) disable iff (!rst_n) seq_frame_start |-> laser_fire && seq_acq)
  else $error("TEST FAILED: seq_frame_start without a fire");

  a_fire_acq :
  assert property (@(posedge clk) disable iff (!rst_n) laser_fire |-> seq_acq)
  else $error("TEST FAILED: fire outside an acquiring frame");

  a_done_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_shots_done |-> !seq_acq && !seq_last_shot && $past(
      seq_last_shot
  ))
  else $error("TEST FAILED: seq_shots_done outside the last shot");

  // --------------------------------------------------------------------------
  // Admission hold of a cancelled frame
  // --------------------------------------------------------------------------
  a_first_pending :
  assert property (@(posedge clk) disable iff (!rst_n) seq_first_go |-> sch_seq_pending)
  else $error("TEST FAILED: first shot decided without a pending frame");

  a_hold_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !sch_seq_pending |=> !seq_held)
  else $error("TEST FAILED: admission hold kept after the pending frame left");

  a_stall_pending :
  assert property (@(posedge clk) disable iff (!rst_n) seq_stall |-> $past(sch_seq_pending))
  else $error("TEST FAILED: stall pulse without a pending frame");

  for (genvar p = 0; p < 4; p++) begin : g_pulse
    wire pulse = (p == 0) ? laser_fire : (p == 1) ? seq_shots_done :
                 (p == 2) ? seq_shot_timeout : seq_stall;
    a_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) pulse |=> !pulse)
    else $error("TEST FAILED: pulse %0d high for two cycles", p);
  end

endmodule

bind mdt_seq mdt_seq_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_mdt_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n && seq_rst_n),
    .tdc_last        (tdc_last),
    .sch_acq_snap    (sch_acq_snap),
    .laser_fire      (laser_fire),
    .seq_fire        (seq_fire),
    .seq_frame_start (seq_frame_start),
    .seq_acq         (seq_acq),
    .seq_last_shot   (seq_last_shot),
    .seq_shots_done  (seq_shots_done),
    .seq_shot_timeout(seq_shot_timeout),
    .seq_stall       (seq_stall),
    .seq_owed        (seq_owed),
    .sch_seq_pending (sch_seq_pending),
    .seq_first_go    (seq_first_go),
    .seq_held        (seq_held)
);
