// ============================================================================
// mdt_lane.v : one correlation lane, pile-up to peak records
// ============================================================================

module mdt_lane (
    clk,
    rst_n,
    lane_valid,
    lane_data,
    lane_sb,
    lane_early,
    lane_info,
    sch_snap,
    pk_rec_valid,
    pk_rec_data,
    pk_rec_last
);

  `include "mdt_defs.vh"

  parameter MAX_BINS = 2048;

  input wire clk;
  input wire rst_n;
  input wire lane_valid;
  input wire [MDT_PIL_W-1:0] lane_data;
  input wire [MDT_SB_W-1:0] lane_sb;
  input wire [MDT_CNT_W-1:0] lane_early;
  input wire [MDT_JINFO_W-1:0] lane_info;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire pk_rec_valid;
  output wire [MDT_REC_W-1:0] pk_rec_data;
  output wire pk_rec_last;

  // --------------------------------------------------------------------------
  // Stage interconnect
  // --------------------------------------------------------------------------
  wire pil_valid;
  wire [MDT_PIL_W-1:0] pil_data;
  wire [MDT_SB_W-1:0] pil_sb;
  wire [MDT_XS_W-1:0] pil_scale;
  wire pil_info_valid;
  wire [MDT_PINFO_W-1:0] pil_info;

  wire fir_valid;
  wire [MDT_DATA_W-1:0] fir_data;
  wire [MDT_SB_W-1:0] fir_sb;
  wire [MDT_XS_W-1:0] fir_scale;
  wire fir_info_valid;
  wire [MDT_FINFO_W-1:0] fir_info;

  wire ffw_valid;
  wire [MDT_DATA_W-1:0] ffw_re;
  wire [MDT_DATA_W-1:0] ffw_im;
  wire [MDT_SB_W-1:0] ffw_sb;
  wire [MDT_PLAN_W-1:0] ffw_plan;
  wire ffw_gain_valid;
  wire [MDT_GAIN_W-1:0] ffw_gain;

  wire xsp_valid;
  wire [MDT_IDATA_W-1:0] xsp_re;
  wire [MDT_IDATA_W-1:0] xsp_im;
  wire [MDT_SB_W-1:0] xsp_sb;
  wire [MDT_PLAN_W-1:0] xsp_plan;

  wire fiv_valid;
  wire [MDT_DATA_W-1:0] fiv_data;
  wire [MDT_SB_W-1:0] fiv_sb;

  // --------------------------------------------------------------------------
  // Pile-up correction and background
  // --------------------------------------------------------------------------
  mdt_pil u_pil (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_valid    (lane_valid),
      .lane_data     (lane_data),
      .lane_sb       (lane_sb),
      .lane_early    (lane_early),
      .lane_info     (lane_info),
      .sch_snap      (sch_snap),
      .pil_valid     (pil_valid),
      .pil_data      (pil_data),
      .pil_sb        (pil_sb),
      .pil_scale     (pil_scale),
      .pil_info_valid(pil_info_valid),
      .pil_info      (pil_info)
  );

  // --------------------------------------------------------------------------
  // Matched filter
  // --------------------------------------------------------------------------
  mdt_fir u_fir (
      .clk           (clk),
      .rst_n         (rst_n),
      .pil_valid     (pil_valid),
      .pil_data      (pil_data),
      .pil_sb        (pil_sb),
      .pil_scale     (pil_scale),
      .sch_snap      (sch_snap),
      .fir_valid     (fir_valid),
      .fir_data      (fir_data),
      .fir_sb        (fir_sb),
      .fir_scale     (fir_scale),
      .fir_info_valid(fir_info_valid),
      .fir_info      (fir_info)
  );

  // --------------------------------------------------------------------------
  // Forward transform, template product, inverse transform
  // --------------------------------------------------------------------------
  mdt_ffw #(
      .MAX_BINS(MAX_BINS)
  ) u_ffw (
      .clk           (clk),
      .rst_n         (rst_n),
      .fir_valid     (fir_valid),
      .fir_data      (fir_data),
      .fir_sb        (fir_sb),
      .fir_scale     (fir_scale),
      .sch_snap      (sch_snap),
      .ffw_valid     (ffw_valid),
      .ffw_re        (ffw_re),
      .ffw_im        (ffw_im),
      .ffw_sb        (ffw_sb),
      .ffw_plan      (ffw_plan),
      .ffw_gain_valid(ffw_gain_valid),
      .ffw_gain      (ffw_gain)
  );

  mdt_xsp #(
      .MAX_BINS(MAX_BINS)
  ) u_xsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .ffw_valid(ffw_valid),
      .ffw_re   (ffw_re),
      .ffw_im   (ffw_im),
      .ffw_sb   (ffw_sb),
      .ffw_plan (ffw_plan),
      .sch_snap (sch_snap),
      .xsp_valid(xsp_valid),
      .xsp_re   (xsp_re),
      .xsp_im   (xsp_im),
      .xsp_sb   (xsp_sb),
      .xsp_plan (xsp_plan)
  );

  mdt_fiv #(
      .MAX_BINS(MAX_BINS)
  ) u_fiv (
      .clk      (clk),
      .rst_n    (rst_n),
      .xsp_valid(xsp_valid),
      .xsp_re   (xsp_re),
      .xsp_im   (xsp_im),
      .xsp_sb   (xsp_sb),
      .xsp_plan (xsp_plan),
      .sch_snap (sch_snap),
      .fiv_valid(fiv_valid),
      .fiv_data (fiv_data),
      .fiv_sb   (fiv_sb)
  );

  // --------------------------------------------------------------------------
  // Peaks and records
  // --------------------------------------------------------------------------
  mdt_pk #(
      .MAX_BINS(MAX_BINS)
  ) u_pk (
      .clk           (clk),
      .rst_n         (rst_n),
      .fiv_valid     (fiv_valid),
      .fiv_data      (fiv_data),
      .fiv_sb        (fiv_sb),
      .pil_info_valid(pil_info_valid),
      .pil_info      (pil_info),
      .fir_info_valid(fir_info_valid),
      .fir_info      (fir_info),
      .ffw_gain_valid(ffw_gain_valid),
      .ffw_gain      (ffw_gain),
      .sch_snap      (sch_snap),
      .pk_rec_valid  (pk_rec_valid),
      .pk_rec_data   (pk_rec_data),
      .pk_rec_last   (pk_rec_last)
  );

endmodule
