// ============================================================================
// mdt_fiv.v : inverse radix-2^2 SDF transform, DIT
// ============================================================================

module mdt_fiv (
    clk,
    rst_n,
    xsp_valid,
    xsp_re,
    xsp_im,
    xsp_sb,
    xsp_plan,
    sch_snap,
    fiv_valid,
    fiv_data,
    fiv_sb
);

  `include "mdt_defs.vh"

  parameter MAX_BINS = 2048;

  localparam DW = MDT_DATA_W;
  localparam IW = MDT_IDATA_W;
  localparam SW = MDT_SB_W;
  localparam NW = $clog2(MAX_BINS);
  localparam TAG_W = 3;
  localparam TAGS = 1 << TAG_W;
  localparam CSW = SW + TAG_W;
  localparam SHIFT_W = 6;
  localparam PLAN_W = MDT_STAGES + SHIFT_W;

  input wire clk;
  input wire rst_n;
  input wire xsp_valid;
  input wire [IW-1:0] xsp_re;
  input wire [IW-1:0] xsp_im;
  input wire [SW-1:0] xsp_sb;
  input wire [PLAN_W-1:0] xsp_plan;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire fiv_valid;
  output wire [DW-1:0] fiv_data;
  output wire [SW-1:0] fiv_sb;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire fiv_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(fiv_rst_n)
  );

  // --------------------------------------------------------------------------
  // Job tags, plan table and output rounding
  // --------------------------------------------------------------------------
  wire [TAG_W-1:0] fiv_cur_tag;
  wire [TAGS*NW-1:0] fiv_plan_masks;
  wire core_valid;
  wire [IW-1:0] core_re;
  wire [CSW-1:0] fiv_out_sb;

  mdt_fiv_ctl #(
      .STAGES(NW)
  ) u_ctl (
      .clk           (clk),
      .rst_n         (fiv_rst_n),
      .xsp_valid     (xsp_valid),
      .xsp_sb        (xsp_sb),
      .xsp_plan      (xsp_plan),
      .core_out_valid(core_valid),
      .core_out_re   (core_re),
      .core_out_sb   (fiv_out_sb),
      .ctl_tag       (fiv_cur_tag),
      .ctl_plan_mask (fiv_plan_masks),
      .ctl_valid     (fiv_valid),
      .ctl_data      (fiv_data),
      .ctl_sb        (fiv_sb)
  );

  // --------------------------------------------------------------------------
  // Stages on 21-bit samples, the input taken from the registers of mdt_xsp
  // --------------------------------------------------------------------------
  // the imaginary part of the inverse transform is dropped
  wire [IW-1:0] fiv_unused_out_im;

  mdt_sdf_core #(
      .INVERSE(1),
      .DW     (IW),
      .SW     (CSW),
      .TAG_W  (TAG_W),
      .STAGES (NW)
  ) u_core (
      .clk           (clk),
      .rst_n         (fiv_rst_n),
      .sch_snap      (sch_snap),
      .core_plan_mask(fiv_plan_masks),
      .core_in_valid (xsp_valid),
      .core_in_re    (xsp_re),
      .core_in_im    (xsp_im),
      .core_in_sb    ({fiv_cur_tag, xsp_sb}),
      .core_out_valid(core_valid),
      .core_out_re   (core_re),
      .core_out_im   (fiv_unused_out_im),
      .core_out_sb   (fiv_out_sb)
  );

endmodule
