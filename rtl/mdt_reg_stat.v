// ============================================================================
// mdt_reg_stat.v : saturating statistics counters and snapshots
// ============================================================================

module mdt_reg_stat (
    clk,
    rst_n,
    stat_clear,
    tdc_drop,
    seq_stall,
    hst_sat_inc,
    wr_frame_done,
    wr_rec_drop,
    wr_axi_err,
    seq_shot_timeout,
    stat_value,
    stat_snap
);

  `include "mdt_defs.vh"

  parameter NUM_CHANNELS = 16;
  parameter NUM_LANES = 2;

  localparam NC = NUM_CHANNELS;
  localparam NL = NUM_LANES;

  // Counter order follows the register offsets from STAT_DROP up
  localparam STAT_NUM = 7;
  localparam STAT_W = 32;
  localparam INC_W = $clog2(NC + 1);

  localparam IDX_DROP = 0;
  localparam IDX_STALL = 1;
  localparam IDX_SAT = 2;
  localparam IDX_FRAMES = 3;
  localparam IDX_RDROP = 4;
  localparam IDX_AXIERR = 5;
  localparam IDX_TMO = 6;

  input wire clk;
  input wire rst_n;
  input wire stat_clear;
  input wire [NC-1:0] tdc_drop;
  input wire seq_stall;
  input wire [NL-1:0] hst_sat_inc;
  input wire wr_frame_done;
  input wire wr_rec_drop;
  input wire wr_axi_err;
  input wire seq_shot_timeout;
  output wire [STAT_NUM*STAT_W-1:0] stat_value;
  output wire [STAT_NUM*STAT_W-1:0] stat_snap;

  // --------------------------------------------------------------------------
  // Increments
  // --------------------------------------------------------------------------
  function [INC_W-1:0] popcount_drop;
    input [NC-1:0] bits;
    integer i;
    begin
      popcount_drop = {INC_W{1'b0}};
      for (i = 0; i < NC; i = i + 1) popcount_drop = popcount_drop + bits[i];
    end
  endfunction

  function [INC_W-1:0] popcount_sat;
    input [NL-1:0] bits;
    integer i;
    begin
      popcount_sat = {INC_W{1'b0}};
      for (i = 0; i < NL; i = i + 1) popcount_sat = popcount_sat + bits[i];
    end
  endfunction

  wire [STAT_NUM*INC_W-1:0] stat_inc;
  assign stat_inc[IDX_DROP*INC_W+:INC_W]   = popcount_drop(tdc_drop);
  assign stat_inc[IDX_STALL*INC_W+:INC_W]  = {{(INC_W - 1) {1'b0}}, seq_stall};
  assign stat_inc[IDX_SAT*INC_W+:INC_W]    = popcount_sat(hst_sat_inc);
  assign stat_inc[IDX_FRAMES*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, wr_frame_done};
  assign stat_inc[IDX_RDROP*INC_W+:INC_W]  = {{(INC_W - 1) {1'b0}}, wr_rec_drop};
  assign stat_inc[IDX_AXIERR*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, wr_axi_err};
  assign stat_inc[IDX_TMO*INC_W+:INC_W]    = {{(INC_W - 1) {1'b0}}, seq_shot_timeout};

  // --------------------------------------------------------------------------
  // Counters and snapshots
  // --------------------------------------------------------------------------
  // The increment is registered before the add to keep the popcount out of
  // the 32-bit carry path. A clear takes the snapshot from the saturated sum
  // that the counter would have loaded and leaves the increment stage
  // running, so an event in flight lands on one side of the clear only.
  genvar idx;
  generate
    for (idx = 0; idx < STAT_NUM; idx = idx + 1) begin : g_stat
      reg [INC_W-1:0] stat_inc_s1;
      reg [STAT_W-1:0] stat_count;
      reg [STAT_W-1:0] stat_copy;
      wire [STAT_W:0] stat_sum = {1'b0, stat_count} + {{(STAT_W + 1 - INC_W) {1'b0}}, stat_inc_s1};
      wire [STAT_W-1:0] stat_next = stat_sum[STAT_W] ? {STAT_W{1'b1}} : stat_sum[STAT_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stat_inc_s1 <= {INC_W{1'b0}};
        end else begin
          stat_inc_s1 <= stat_inc[idx*INC_W+:INC_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stat_count <= {STAT_W{1'b0}};
          stat_copy  <= {STAT_W{1'b0}};
        end else if (stat_clear) begin
          stat_count <= {STAT_W{1'b0}};
          stat_copy  <= stat_next;
        end else begin
          stat_count <= stat_next;
        end
      end

      assign stat_value[idx*STAT_W+:STAT_W] = stat_count;
      assign stat_snap[idx*STAT_W+:STAT_W]  = stat_copy;
    end
  endgenerate

endmodule
