// ============================================================================
// mdt_fifo_chk.sv : FIFO overflow and underflow checks
// ============================================================================

module mdt_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic fifo_pop,
    input logic fifo_empty,
    input logic fifo_full,
    input logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $error("TEST FAILED: push into a full FIFO (%m)");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
  else $error("TEST FAILED: pop from an empty FIFO (%m)");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= DEPTH)
  else $error("TEST FAILED: FIFO count out of range (%m)");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_push && !fifo_pop) |=> fifo_count == $past(
      fifo_count
  ) + 1)
  else $error("TEST FAILED: FIFO count did not follow a push (%m)");

endmodule

bind mdt_fifo mdt_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mdt_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_push (fifo_push),
    .fifo_pop  (fifo_pop),
    .fifo_empty(fifo_empty),
    .fifo_full (fifo_full),
    .fifo_count(fifo_count)
);
