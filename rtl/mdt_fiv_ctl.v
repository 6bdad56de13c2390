// ============================================================================
// mdt_fiv_ctl.v : inverse transform tags, plan table and rounding
// ============================================================================

module mdt_fiv_ctl (
    clk,
    rst_n,
    xsp_valid,
    xsp_sb,
    xsp_plan,
    core_out_valid,
    core_out_re,
    core_out_sb,
    ctl_tag,
    ctl_plan_mask,
    ctl_valid,
    ctl_data,
    ctl_sb
);

  `include "mdt_defs.vh"

  parameter STAGES = MDT_STAGES;

  localparam DW = MDT_DATA_W;
  localparam IW = MDT_IDATA_W;
  localparam FW = MDT_IFRAC_W;
  localparam SW = MDT_SB_W;
  localparam NW = STAGES;
  localparam TAG_W = 3;
  localparam TAGS = 1 << TAG_W;
  localparam CSW = SW + TAG_W;
  localparam SHIFT_W = 6;
  localparam PLAN_W = MDT_STAGES + SHIFT_W;

  input wire clk;
  input wire rst_n;
  input wire xsp_valid;
  input wire [SW-1:0] xsp_sb;
  input wire [PLAN_W-1:0] xsp_plan;
  input wire core_out_valid;
  input wire [IW-1:0] core_out_re;
  input wire [CSW-1:0] core_out_sb;
  output wire [TAG_W-1:0] ctl_tag;
  output wire [TAGS*NW-1:0] ctl_plan_mask;
  output wire ctl_valid;
  output wire [DW-1:0] ctl_data;
  output wire [SW-1:0] ctl_sb;

  // --------------------------------------------------------------------------
  // Job tag and plan table
  // --------------------------------------------------------------------------
  // the product shift of the plan word was used by mdt_xsp
  wire [SHIFT_W-1:0] ctl_unused_shift = xsp_plan[PLAN_W-1:MDT_STAGES];
  generate
    if (NW < MDT_STAGES) begin : g_plan_pad
      wire [MDT_STAGES-NW-1:0] ctl_unused_pad = xsp_plan[MDT_STAGES-1:NW];
    end
  endgenerate

  wire ctl_start = xsp_valid & xsp_sb[MDT_SB_FIRST];

  reg [TAG_W-1:0] ctl_tag_q;
  wire [TAG_W-1:0] ctl_cur_tag = ctl_start ? ctl_tag_q + 1'b1 : ctl_tag_q;
  reg [NW-1:0] ctl_inv_tab[0:TAGS-1];
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_tag_q <= {TAG_W{1'b0}};
      for (t = 0; t < TAGS; t = t + 1) ctl_inv_tab[t] <= {NW{1'b0}};
    end else if (ctl_start) begin
      ctl_tag_q <= ctl_cur_tag;
      ctl_inv_tab[ctl_cur_tag] <= xsp_plan[NW-1:0];
    end
  end

  genvar g;
  generate
    for (g = 0; g < TAGS; g = g + 1) begin : g_tab
      assign ctl_plan_mask[g*NW+:NW] = ctl_inv_tab[g];
    end
  endgenerate

  assign ctl_tag = ctl_cur_tag;

  // --------------------------------------------------------------------------
  // Output: fraction bits rounded off, ties to even, saturated to 18 bits
  // --------------------------------------------------------------------------
  localparam [IW-1:0] ROUND_BIAS = (1 << (FW - 1)) - 1;

  wire [IW:0] ctl_out_total = {core_out_re[IW-1], core_out_re} + {1'b0, ROUND_BIAS} +
      {{IW{1'b0}}, core_out_re[FW]};
  wire [IW:DW+FW-1] ctl_out_top = ctl_out_total[IW:DW+FW-1];
  wire ctl_out_over = ~((&ctl_out_top) | ~(|ctl_out_top));
  wire [DW-1:0] ctl_out_data = ctl_out_over ? {ctl_out_total[IW], {(DW - 1) {~ctl_out_total[IW]}}} :
                                              ctl_out_total[DW+FW-1:FW];

  reg ctl_out_valid_q;
  reg [DW-1:0] ctl_out_data_q;
  reg [SW-1:0] ctl_out_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_out_valid_q <= 1'b0;
    else ctl_out_valid_q <= core_out_valid;
  end

  always @(posedge clk) begin
    if (core_out_valid) begin
      ctl_out_data_q <= ctl_out_data;
      ctl_out_sb_q <= core_out_sb[SW-1:0];
      ctl_out_sb_q[MDT_SB_ASAT] <= core_out_sb[MDT_SB_ASAT] | ctl_out_over;
    end
  end

  // the tag ends with the transform
  wire [TAG_W-1:0] ctl_unused_out_tag = core_out_sb[CSW-1:SW];

  assign ctl_valid = ctl_out_valid_q;
  assign ctl_data  = ctl_out_data_q;
  assign ctl_sb    = ctl_out_sb_q;

endmodule
