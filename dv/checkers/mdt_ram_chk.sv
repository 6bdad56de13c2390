// ============================================================================
// mdt_ram_chk.sv : RAM wrapper access checks
// ============================================================================

module mdt_ram_2p_chk #(
    parameter int DEPTH = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ram_wr_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] ram_wr_addr,
    input logic ram_rd_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] ram_rd_addr
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // A macro gives undefined read data on a same-address collision
  a_no_collision :
  assert property (@(posedge clk) !(ram_wr_en && ram_rd_en && ram_wr_addr == ram_rd_addr))
  else $error("TEST FAILED: read and write of one address in one cycle (%m)");

  // The macro's bit masks come from a register that leaves reset one edge
  // after the rest, so a write in reset or in the first cycle after it is
  // lost. The first edge is skipped and the previous reset is kept in a flag
  // instead of $past, because flops hold their random initial value up to
  // that edge.
  logic chk_started = 1'b0;
  logic chk_rst_low_q = 1'b0;

  always @(posedge clk) begin
    chk_started   <= 1'b1;
    chk_rst_low_q <= !rst_n;
  end

  a_no_write_masked :
  assert property (@(posedge clk) (chk_started && (!rst_n || chk_rst_low_q)) |-> !ram_wr_en)
  else $error("TEST FAILED: write while the macro bit masks are low (%m)");

  // An address of ADDR_W bits cannot pass a depth of 2^ADDR_W, so the range
  // checks exist only for other depths
  if ((1 << ADDR_W) != DEPTH) begin : g_range
    a_wr_addr_range :
    assert property (@(posedge clk) ram_wr_en |-> ram_wr_addr < DEPTH)
    else $error("TEST FAILED: write address out of range (%m)");

    a_rd_addr_range :
    assert property (@(posedge clk) ram_rd_en |-> ram_rd_addr < DEPTH)
    else $error("TEST FAILED: read address out of range (%m)");
  end

endmodule

module mdt_ram_sp_chk #(
    parameter int DEPTH = 1024
) (
    input logic clk,
    input logic ram_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] ram_addr
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // As in mdt_ram_2p_chk, only a depth that is not a power of two can be
  // passed
  if ((1 << ADDR_W) != DEPTH) begin : g_range
    a_addr_range :
    assert property (@(posedge clk) ram_en |-> ram_addr < DEPTH)
    else $error("TEST FAILED: address out of range (%m)");
  end

endmodule

bind mdt_ram_2p mdt_ram_2p_chk #(
    .DEPTH(DEPTH)
) u_mdt_ram_2p_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr)
);

bind mdt_ram_sp mdt_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_mdt_ram_sp_chk (
    .clk     (clk),
    .ram_en  (ram_en),
    .ram_addr(ram_addr)
);
