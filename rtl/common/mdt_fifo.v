// ============================================================================
// mdt_fifo.v : synchronous flop FIFO, first word falls through
// ============================================================================

module mdt_fifo (
    clk,
    rst_n,
    fifo_push,
    fifo_wdata,
    fifo_pop,
    fifo_rdata,
    fifo_empty,
    fifo_full,
    fifo_count
);

  parameter WIDTH = 8;
  parameter DEPTH = 16;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH;
  /* verilator lint_off WIDTHTRUNC */
  // Integer parameter arithmetic narrowed to the pointer width on purpose
  localparam [PTR_W-1:0] LAST_PTR = DEPTH - 1;
  /* verilator lint_on WIDTHTRUNC */

  input wire clk;
  input wire rst_n;
  input wire fifo_push;
  input wire [WIDTH-1:0] fifo_wdata;
  input wire fifo_pop;
  output wire [WIDTH-1:0] fifo_rdata;
  output wire fifo_empty;
  output wire fifo_full;
  output wire [CNT_W-1:0] fifo_count;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [CNT_W-1:0] fifo_used;

  wire fifo_do_push = fifo_push && !fifo_full;
  wire fifo_do_pop = fifo_pop && !fifo_empty;

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_used   <= {CNT_W{1'b0}};
    end else begin
      if (fifo_do_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_PTR) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_do_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_PTR) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_do_push && !fifo_do_pop) begin
        fifo_used <= fifo_used + 1'b1;
      end else if (fifo_do_pop && !fifo_do_push) begin
        fifo_used <= fifo_used - 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (fifo_do_push) begin
      fifo_mem[fifo_wr_ptr] <= fifo_wdata;
    end
  end

  assign fifo_rdata = fifo_mem[fifo_rd_ptr];
  assign fifo_empty = (fifo_used == {CNT_W{1'b0}});
  assign fifo_full  = (fifo_used == FULL_COUNT);
  assign fifo_count = fifo_used;

endmodule
