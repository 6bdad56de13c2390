// ============================================================================
// mdt_top_chk.sv : checks between units of mdt_top
// ============================================================================

module mdt_top_chk (
    input logic clk,
    input logic rst_n,
    input logic sch_busy,
    input logic wr_busy,
    input logic reg_ring_cfg_wr
);

  // --------------------------------------------------------------------------
  // Ring writes against the busy flags
  // --------------------------------------------------------------------------
  // mdt_reg takes wr_busy from the cycle before the access phase, so a ring
  // write in the first busy cycle of the writer would be taken. It is safe
  // only while the writer turns busy under a busy scheduler.
  a_wr_busy_under_sch :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(wr_busy) |-> sch_busy)
  else $error("TEST FAILED: wr_busy rose while sch_busy was low");

  // reg_ring_cfg_wr follows the edge that ends the access phase
  a_ring_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ring_cfg_wr |-> !$past(wr_busy)
      && !$past(sch_busy))
  else $error("TEST FAILED: ring write taken while the writer or the scheduler was busy");

  c_wr_busy_rise :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(wr_busy));

  // cycles since both busy flags fell, held at 255
  logic [7:0] idle_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_cycles <= 8'hFF;
    else if (sch_busy || wr_busy) idle_cycles <= 8'd0;
    else if (idle_cycles != 8'hFF) idle_cycles <= idle_cycles + 8'd1;
  end

  c_ring_write_after_busy :
  cover property (@(posedge clk) disable iff (!rst_n) reg_ring_cfg_wr && idle_cycles <= 8'd32);

endmodule

bind mdt_top mdt_top_chk u_mdt_top_chk (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .sch_busy       (u_sch.sch_busy),
    .wr_busy        (u_wr.wr_busy),
    .reg_ring_cfg_wr(u_reg.reg_ring_cfg_wr)
);
