// ============================================================================
// mdt_ffw.v : forward radix-2^2 SDF transform, DIF
// ============================================================================

module mdt_ffw (
    clk,
    rst_n,
    fir_valid,
    fir_data,
    fir_sb,
    fir_scale,
    sch_snap,
    ffw_valid,
    ffw_re,
    ffw_im,
    ffw_sb,
    ffw_plan,
    ffw_gain_valid,
    ffw_gain
);

  `include "mdt_defs.vh"

  parameter MAX_BINS = 2048;

  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;
  localparam NW = $clog2(MAX_BINS);
  localparam TAG_W = 3;
  localparam CSW = SW + TAG_W;
  localparam SHIFT_W = 6;
  localparam PLAN_W = MDT_STAGES + SHIFT_W;
  localparam PEAK_W = DW + 1;
  localparam TAGS = 1 << TAG_W;

  input wire clk;
  input wire rst_n;
  input wire fir_valid;
  input wire [DW-1:0] fir_data;
  input wire [SW-1:0] fir_sb;
  input wire [MDT_XS_W-1:0] fir_scale;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire ffw_valid;
  output wire [DW-1:0] ffw_re;
  output wire [DW-1:0] ffw_im;
  output wire [SW-1:0] ffw_sb;
  output wire [PLAN_W-1:0] ffw_plan;
  output wire ffw_gain_valid;
  output wire [MDT_GAIN_W-1:0] ffw_gain;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire ffw_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(ffw_rst_n)
  );

  // --------------------------------------------------------------------------
  // Input register, plan table and template peak
  // --------------------------------------------------------------------------
  wire ffw_start;
  wire [TAG_W-1:0] ffw_cur_tag;
  wire ffw_snap_coded;
  wire ffw_snap_auto;
  wire [MDT_SIZE_W-1:0] ffw_snap_size;
  wire [NW-1:0] ffw_snap_fwd_cfg;
  wire [NW-1:0] ffw_snap_inv_cfg;
  wire [MDT_XSHIFT_W-1:0] ffw_snap_xshift_cfg;
  wire ffw_fin_start;
  wire [PEAK_W-1:0] ffw_peak;
  wire [TAGS*NW-1:0] ffw_plan_masks;
  wire ffw_in_valid;
  wire [DW-1:0] ffw_in_re;
  wire [CSW-1:0] ffw_in_sb;
  wire [CSW-1:0] ffw_out_sb;

  wire plan_fwd_wr, plan_fwd_late;
  wire plan_rest_wr, plan_shift_wr, plan_inv_wr;
  wire [TAG_W-1:0] plan_fwd_tag, plan_rest_tag, plan_shift_tag, plan_inv_tag;
  wire [NW-1:0] plan_fwd_mask, plan_rest_mask, plan_inv_mask;
  wire [SHIFT_W-1:0] plan_rest_shift, plan_shift;

  mdt_ffw_ctl #(
      .STAGES(NW)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (ffw_rst_n),
      .fir_valid      (fir_valid),
      .fir_data       (fir_data),
      .fir_sb         (fir_sb),
      .fir_tshift     (fir_scale[MDT_XS_TSHIFT_LSB+:MDT_XS_TSHIFT_W]),
      .sch_snap       (sch_snap),
      .plan_fwd_wr    (plan_fwd_wr),
      .plan_fwd_tag   (plan_fwd_tag),
      .plan_fwd_mask  (plan_fwd_mask),
      .plan_fwd_late  (plan_fwd_late),
      .plan_rest_wr   (plan_rest_wr),
      .plan_rest_tag  (plan_rest_tag),
      .plan_rest_shift(plan_rest_shift),
      .plan_rest_mask (plan_rest_mask),
      .plan_shift_wr  (plan_shift_wr),
      .plan_shift_tag (plan_shift_tag),
      .plan_shift     (plan_shift),
      .plan_inv_wr    (plan_inv_wr),
      .plan_inv_tag   (plan_inv_tag),
      .plan_inv_mask  (plan_inv_mask),
      .core_out_valid (ffw_valid),
      .core_out_re    (ffw_re),
      .core_out_im    (ffw_im),
      .core_out_sb    (ffw_out_sb),
      .ctl_start      (ffw_start),
      .ctl_tag        (ffw_cur_tag),
      .ctl_coded      (ffw_snap_coded),
      .ctl_auto       (ffw_snap_auto),
      .ctl_size       (ffw_snap_size),
      .ctl_fwd_cfg    (ffw_snap_fwd_cfg),
      .ctl_inv_cfg    (ffw_snap_inv_cfg),
      .ctl_xshift_cfg (ffw_snap_xshift_cfg),
      .ctl_fin_start  (ffw_fin_start),
      .ctl_fin_peak   (ffw_peak),
      .ctl_plan_mask  (ffw_plan_masks),
      .ctl_in_valid   (ffw_in_valid),
      .ctl_in_re      (ffw_in_re),
      .ctl_in_sb      (ffw_in_sb),
      .ctl_plan       (ffw_plan)
  );

  // --------------------------------------------------------------------------
  // Plan engine
  // --------------------------------------------------------------------------
  mdt_sdf_plan #(
      .STAGES(NW)
  ) u_plan (
      .clk            (clk),
      .rst_n          (ffw_rst_n),
      .plan_start     (ffw_start),
      .plan_tag       (ffw_cur_tag),
      .plan_job       (fir_sb[MDT_SB_JOB_LSB+:2]),
      .plan_coded     (ffw_snap_coded),
      .plan_auto      (ffw_snap_auto),
      .plan_size      (ffw_snap_size),
      .plan_scale     (fir_scale),
      .plan_fwd_cfg   (ffw_snap_fwd_cfg),
      .plan_inv_cfg   (ffw_snap_inv_cfg),
      .plan_xshift_cfg(ffw_snap_xshift_cfg),
      .plan_fin_start (ffw_fin_start),
      .plan_fin_tag   (ffw_out_sb[CSW-1:SW]),
      .plan_fin_peak  (ffw_peak),
      .plan_fwd_wr    (plan_fwd_wr),
      .plan_fwd_tag   (plan_fwd_tag),
      .plan_fwd_mask  (plan_fwd_mask),
      .plan_fwd_late  (plan_fwd_late),
      .plan_rest_wr   (plan_rest_wr),
      .plan_rest_tag  (plan_rest_tag),
      .plan_rest_shift(plan_rest_shift),
      .plan_rest_mask (plan_rest_mask),
      .plan_shift_wr  (plan_shift_wr),
      .plan_shift_tag (plan_shift_tag),
      .plan_shift     (plan_shift),
      .plan_inv_wr    (plan_inv_wr),
      .plan_inv_tag   (plan_inv_tag),
      .plan_inv_mask  (plan_inv_mask),
      .plan_gain_valid(ffw_gain_valid),
      .plan_gain      (ffw_gain)
  );

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  mdt_sdf_core #(
      .INVERSE(0),
      .SW     (CSW),
      .TAG_W  (TAG_W),
      .STAGES (NW)
  ) u_core (
      .clk           (clk),
      .rst_n         (ffw_rst_n),
      .sch_snap      (sch_snap),
      .core_plan_mask(ffw_plan_masks),
      .core_in_valid (ffw_in_valid),
      .core_in_re    (ffw_in_re),
      .core_in_im    ({DW{1'b0}}),
      .core_in_sb    (ffw_in_sb),
      .core_out_valid(ffw_valid),
      .core_out_re   (ffw_re),
      .core_out_im   (ffw_im),
      .core_out_sb   (ffw_out_sb)
  );

  assign ffw_sb = ffw_out_sb[SW-1:0];

endmodule
