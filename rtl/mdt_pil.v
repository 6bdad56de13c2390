// ============================================================================
// mdt_pil.v : Coates pile-up correction with background summary
// ============================================================================

module mdt_pil (
    clk,
    rst_n,
    lane_valid,
    lane_data,
    lane_sb,
    lane_early,
    lane_info,
    sch_snap,
    pil_valid,
    pil_data,
    pil_sb,
    pil_scale,
    pil_info_valid,
    pil_info
);

  `include "mdt_defs.vh"

  localparam D_W = 14;
  localparam RECIP_W = 21;
  localparam RSTEP_W = 13;
  localparam RW_W = 25;
  localparam Z_W = 36;
  localparam Z_FRAC = 24;
  localparam LIDX_W = 7;
  localparam LOG_W = 22;
  localparam LSTEP_W = 15;
  localparam LFRAC_W = 14;
  localparam Z_DROP = Z_FRAC - LIDX_W - LFRAC_W;
  localparam ZR_W = Z_W - Z_DROP;
  localparam ZR_IDX_W = 6;
  localparam LN2_W = 25;
  localparam LNV_W = 26;
  localparam OUT_SHIFT = 18;
  localparam OUT_MAX = 16'hFFFF;

  // scaling bound
  localparam LG_W = 12;
  localparam LG_FRAC_W = 8;
  localparam SPAN_W = 2 * (MDT_SHOTS_W + 1);
  localparam LN2_OP_W = 17;
  localparam BOUND_W = SPAN_W + LN2_OP_W;
  localparam BOUND_SHIFT = 20;
  localparam TSHIFT_MAX = 17;
  localparam TSUM_EXT_W = MDT_TSUM_W + TSHIFT_MAX;
  localparam XS_INFO_FIRST = 2;
  localparam XS_INFO_LAST = 11;
  localparam JOB_TAG_W = 1;
  localparam JOB_SLOTS = 1 << JOB_TAG_W;

  // carried fields, stages 2 to 15
  localparam C_SB_LSB = 0;
  localparam C_RAW_LSB = C_SB_LSB + MDT_SB_W;
  localparam C_DATA = C_RAW_LSB + MDT_PIL_W;
  localparam C_MODE_FP = C_DATA + 1;
  localparam C_CLAMP = C_MODE_FP + 1;
  localparam C_DEAD = C_CLAMP + 1;
  localparam C_HSAT = C_DEAD + 1;
  localparam C_DSEG_LSB = C_HSAT + 1;
  localparam C_W = C_DSEG_LSB + MDT_SHOTS_W;
  localparam C_FIRST_STAGE = 2;
  localparam C_LAST_STAGE = 15;

  input wire clk;
  input wire rst_n;
  input wire lane_valid;
  input wire [MDT_PIL_W-1:0] lane_data;
  input wire [MDT_SB_W-1:0] lane_sb;
  input wire [MDT_CNT_W-1:0] lane_early;
  input wire [MDT_JINFO_W-1:0] lane_info;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output reg pil_valid;
  output reg [MDT_PIL_W-1:0] pil_data;
  output reg [MDT_SB_W-1:0] pil_sb;
  output reg [MDT_XS_W-1:0] pil_scale;
  output wire pil_info_valid;
  output wire [MDT_PINFO_W-1:0] pil_info;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire pil_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(pil_rst_n)
  );

  integer stage;
  integer shift;

  // --------------------------------------------------------------------------
  // Leading-one position
  // --------------------------------------------------------------------------
  function [3:0] msb_index;
    input [MDT_CNT_W-1:0] value;
    integer b;
    begin
      msb_index = 4'd0;
      for (b = 0; b < MDT_CNT_W; b = b + 1) if (value[b]) msb_index = b[3:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: input register
  // --------------------------------------------------------------------------
  reg                 pil_valid_s1;
  reg [MDT_PIL_W-1:0] pil_raw_s1;
  reg [ MDT_SB_W-1:0] pil_sb_s1;
  reg [MDT_CNT_W-1:0] pil_early_s1;

  always @(posedge clk or negedge pil_rst_n) begin
    if (!pil_rst_n) pil_valid_s1 <= 1'b0;
    else pil_valid_s1 <= lane_valid;
  end

  always @(posedge clk) begin
    pil_raw_s1   <= lane_data;
    pil_sb_s1    <= lane_sb;
    pil_early_s1 <= lane_early;
  end

  // --------------------------------------------------------------------------
  // Stage 2: armed shots, clamp and dead bins
  // --------------------------------------------------------------------------
  wire [MDT_SHOTS_W-1:0] pil_shots_s1 = pil_sb_s1[MDT_SB_SNAP] ?
      sch_snap[MDT_SNAP_W+MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W] :
      sch_snap[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
  wire pil_mode_first_s1 = pil_sb_s1[MDT_SB_SNAP] ?
      sch_snap[MDT_SNAP_W+MDT_CFG_MODE_LSB+MDT_MODE_FIRST] :
      sch_snap[MDT_CFG_MODE_LSB+MDT_MODE_FIRST];
  wire pil_is_data_s1 = pil_sb_s1[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA;
  wire pil_job_first_s1 = pil_sb_s1[MDT_SB_FIRST];
  wire pil_fp_s1 = pil_is_data_s1 && pil_mode_first_s1;
  wire [MDT_CNT_W-1:0] pil_h_s1 = pil_raw_s1[MDT_CNT_W-1:0];

  reg signed [D_W-1:0] pil_d_run;
  reg pil_dead_run;

  wire signed [D_W-1:0] pil_d_cur_s1 = pil_job_first_s1 ? $signed(
      {2'b00, pil_shots_s1}
  ) - $signed(
      {2'b00, pil_early_s1}
  ) : pil_d_run;
  wire signed [D_W-1:0] pil_e_s1 = pil_d_cur_s1 - $signed({2'b00, pil_h_s1});
  wire pil_dead_before_s1 = !pil_job_first_s1 && pil_dead_run;
  wire pil_h_zero_s1 = pil_h_s1 == {MDT_CNT_W{1'b0}};
  wire pil_clamp_s1 = pil_fp_s1 && !pil_dead_before_s1 && !pil_h_zero_s1 && (pil_e_s1 <= 0);
  wire pil_dead_s1 = pil_fp_s1 && (pil_dead_before_s1 || (pil_h_zero_s1 && (pil_d_cur_s1 <= 0)));
  wire pil_live_s1 = pil_fp_s1 && !pil_clamp_s1 && !pil_dead_s1;

  always @(posedge clk or negedge pil_rst_n) begin
    if (!pil_rst_n) begin
      pil_d_run    <= {D_W{1'b0}};
      pil_dead_run <= 1'b0;
    end else if (pil_valid_s1 && pil_fp_s1) begin
      if (pil_live_s1) pil_d_run <= pil_e_s1;
      pil_dead_run <= pil_dead_s1 || pil_clamp_s1;
    end
  end

  reg [C_W-1:0] pil_carry[C_FIRST_STAGE:C_LAST_STAGE];
  reg [C_LAST_STAGE:C_FIRST_STAGE] pil_valid_pipe;
  reg [MDT_CNT_W-1:0] pil_h_s2;
  reg [MDT_CNT_W-1:0] pil_e_s2;

  always @(posedge clk or negedge pil_rst_n) begin
    if (!pil_rst_n) pil_valid_pipe <= {(C_LAST_STAGE - C_FIRST_STAGE + 1) {1'b0}};
    else pil_valid_pipe <= {pil_valid_pipe[C_LAST_STAGE-1:C_FIRST_STAGE], pil_valid_s1};
  end

  always @(posedge clk) begin
    pil_carry[C_FIRST_STAGE][C_SB_LSB+:MDT_SB_W] <= pil_sb_s1;
    pil_carry[C_FIRST_STAGE][C_RAW_LSB+:MDT_PIL_W] <= pil_raw_s1;
    pil_carry[C_FIRST_STAGE][C_DATA] <= pil_is_data_s1;
    pil_carry[C_FIRST_STAGE][C_MODE_FP] <= pil_mode_first_s1;
    pil_carry[C_FIRST_STAGE][C_CLAMP] <= pil_clamp_s1;
    pil_carry[C_FIRST_STAGE][C_DEAD] <= pil_dead_s1;
    pil_carry[C_FIRST_STAGE][C_HSAT] <= pil_is_data_s1 && (pil_h_s1 == MDT_CNT_MAX);
    pil_carry[C_FIRST_STAGE][C_DSEG_LSB+:MDT_SHOTS_W] <= !pil_mode_first_s1 ? pil_shots_s1 :
        pil_live_s1 ? pil_e_s1[MDT_SHOTS_W-1:0] : {MDT_SHOTS_W{1'b0}};
    for (stage = C_FIRST_STAGE + 1; stage <= C_LAST_STAGE; stage = stage + 1)
    pil_carry[stage] <= pil_carry[stage-1];

    // dead and clamp bins run the datapath on e = 1 to keep it defined
    pil_h_s2 <= pil_live_s1 ? pil_h_s1 : {MDT_CNT_W{1'b0}};
    pil_e_s2 <= pil_live_s1 ? pil_e_s1[MDT_CNT_W-1:0] : {{(MDT_CNT_W - 1) {1'b0}}, 1'b1};
  end

  // --------------------------------------------------------------------------
  // Stage 3: normalize e
  // --------------------------------------------------------------------------
  wire [3:0] pil_ke_s2 = msb_index(pil_e_s2);
  wire [MDT_CNT_W-2:0] pil_me_s2 = pil_e_s2[MDT_CNT_W-2:0] << (4'd11 - pil_ke_s2);

  reg [MDT_CNT_W-1:0] pil_h_s3;
  reg [3:0] pil_ke_s3;
  reg [6:0] pil_ridx_s3;
  reg [3:0] pil_rfrac_s3;

  always @(posedge clk) begin
    pil_h_s3     <= pil_h_s2;
    pil_ke_s3    <= pil_ke_s2;
    pil_ridx_s3  <= pil_me_s2[10:4];
    pil_rfrac_s3 <= pil_me_s2[3:0];
  end

  // --------------------------------------------------------------------------
  // Stage 4: reciprocal table
  // --------------------------------------------------------------------------
  wire [RECIP_W-1:0] pil_recip_value;
  wire [RSTEP_W-1:0] pil_recip_step;
  wire [LOG_W-1:0] pil_log_value;
  wire [LSTEP_W-1:0] pil_log_step;
  wire [LN2_W-1:0] pil_ln2_value;
  reg [6:0] pil_lidx_s9;
  reg [3:0] pil_kz_s9;
  wire [LG_FRAC_W-1:0] pil_lgd_frac;
  wire [LG_FRAC_W:0] pil_lgu_frac;
  reg [LG_FRAC_W-1:0] pil_xs_m1_s4;
  reg [LG_FRAC_W-1:0] pil_xs_m2_s4;

  mdt_pil_tab u_tab (
      .pil_recip_index(pil_ridx_s3),
      .pil_recip_value(pil_recip_value),
      .pil_recip_step (pil_recip_step),
      .pil_log_index  (pil_lidx_s9),
      .pil_log_value  (pil_log_value),
      .pil_log_step   (pil_log_step),
      .pil_ln2_index  (pil_kz_s9),
      .pil_ln2_value  (pil_ln2_value),
      .pil_lgd_index  (pil_xs_m2_s4),
      .pil_lgd_frac   (pil_lgd_frac),
      .pil_lgu_index  (pil_xs_m1_s4),
      .pil_lgu_frac   (pil_lgu_frac)
  );

  reg [MDT_CNT_W-1:0] pil_h_s4;
  reg [3:0] pil_ke_s4;
  reg [RECIP_W-1:0] pil_rval_s4;
  reg [RSTEP_W-1:0] pil_rstep_s4;
  reg [3:0] pil_rfrac_s4;

  always @(posedge clk) begin
    pil_h_s4     <= pil_h_s3;
    pil_ke_s4    <= pil_ke_s3;
    pil_rval_s4  <= pil_recip_value;
    pil_rstep_s4 <= pil_recip_step;
    pil_rfrac_s4 <= pil_rfrac_s3;
  end

  // --------------------------------------------------------------------------
  // Stage 5: reciprocal interpolation
  // --------------------------------------------------------------------------
  wire [RW_W-1:0] pil_rw_s4 = {pil_rval_s4, 4'b0000} - pil_rstep_s4 * pil_rfrac_s4;

  reg [MDT_CNT_W-1:0] pil_h_s5;
  reg [RW_W-1:0] pil_rw_s5;
  reg [3:0] pil_ke_s5;
  reg [3:0] pil_ke_s6;
  reg [3:0] pil_ke_s7;

  always @(posedge clk) begin
    pil_h_s5  <= pil_h_s4;
    pil_rw_s5 <= pil_rw_s4;
    pil_ke_s5 <= pil_ke_s4;
    pil_ke_s6 <= pil_ke_s5;
    pil_ke_s7 <= pil_ke_s6;
  end

  // --------------------------------------------------------------------------
  // Stages 6 and 7: ratio y = h / e
  // --------------------------------------------------------------------------
  wire signed [MDT_CNT_W+RW_W+1:0] pil_ratio_s7;

  mdt_mul2 #(
      .A_W(MDT_CNT_W + 1),
      .B_W(RW_W + 1)
  ) u_mul_ratio (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, pil_h_s5}),
      .mul_b ({1'b0, pil_rw_s5}),
      .mul_p (pil_ratio_s7)
  );

  // --------------------------------------------------------------------------
  // Stage 8: z = 1 + y in U12.24
  // --------------------------------------------------------------------------
  // z is kept from bit Z_DROP up, because lower bits never reach the
  // logarithm window.
  wire [ZR_W-1:0] pil_y_s7 = pil_ratio_s7[Z_W-1:Z_DROP] >> pil_ke_s7;

  reg  [ZR_W-1:0] pil_z_s8;

  always @(posedge clk) pil_z_s8 <= pil_y_s7 + ({{(ZR_W - 1) {1'b0}}, 1'b1} << (Z_FRAC - Z_DROP));

  // --------------------------------------------------------------------------
  // Stage 9: normalize z
  // --------------------------------------------------------------------------
  // h + e <= 4,095 keeps y + 1 from wrapping, so z >= 1 and the leading one
  // is searched in the integer part only.
  wire [3:0] pil_kz_s8 = msb_index(pil_z_s8[ZR_W-1:Z_FRAC-Z_DROP]);
  wire [ZR_IDX_W-1:0] pil_zn_lsb_s8 = {{(ZR_IDX_W - 4) {1'b0}}, pil_kz_s8};
  wire [LIDX_W+LFRAC_W-1:0] pil_zn_s8 = pil_z_s8[pil_zn_lsb_s8+:LIDX_W+LFRAC_W];

  reg [LFRAC_W-1:0] pil_lfrac_s9;

  always @(posedge clk) begin
    pil_kz_s9    <= pil_kz_s8;
    pil_lidx_s9  <= pil_zn_s8[LIDX_W+LFRAC_W-1:LFRAC_W];
    pil_lfrac_s9 <= pil_zn_s8[LFRAC_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Stage 10: logarithm table
  // --------------------------------------------------------------------------
  reg [  LOG_W-1:0] pil_lval_s10;
  reg [LSTEP_W-1:0] pil_lstep_s10;
  reg [LFRAC_W-1:0] pil_lfrac_s10;
  reg [  LN2_W-1:0] pil_oct_s10;
  reg [  LOG_W-1:0] pil_lval_s11;
  reg [  LN2_W-1:0] pil_oct_s11;
  reg [  LOG_W-1:0] pil_lval_s12;
  reg [  LN2_W-1:0] pil_oct_s12;

  always @(posedge clk) begin
    pil_lval_s10  <= pil_log_value;
    pil_lstep_s10 <= pil_log_step;
    pil_lfrac_s10 <= pil_lfrac_s9;
    pil_oct_s10   <= pil_ln2_value;
    pil_lval_s11  <= pil_lval_s10;
    pil_oct_s11   <= pil_oct_s10;
    pil_lval_s12  <= pil_lval_s11;
    pil_oct_s12   <= pil_oct_s11;
  end

  // --------------------------------------------------------------------------
  // Stages 11 and 12: logarithm interpolation
  // --------------------------------------------------------------------------
  wire signed [LSTEP_W+LFRAC_W+1:0] pil_lprod_s12;

  mdt_mul2 #(
      .A_W(LSTEP_W + 1),
      .B_W(LFRAC_W + 1)
  ) u_mul_log (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, pil_lstep_s10}),
      .mul_b ({1'b0, pil_lfrac_s10}),
      .mul_p (pil_lprod_s12)
  );

  // --------------------------------------------------------------------------
  // Stage 13: ln(1 + y) in 2^-22 units
  // --------------------------------------------------------------------------
  wire [LSTEP_W-1:0] pil_linterp_s12 = pil_lprod_s12[LSTEP_W+LFRAC_W-1:LFRAC_W];

  reg  [  LNV_W-1:0] pil_lnv_s13;

  always @(posedge clk)
    pil_lnv_s13 <= {1'b0, pil_oct_s12} + {{(LNV_W - LOG_W) {1'b0}}, pil_lval_s12} +
        {{(LNV_W - LSTEP_W) {1'b0}}, pil_linterp_s12};

  // --------------------------------------------------------------------------
  // Stages 14 and 15: scale by the shot count
  // --------------------------------------------------------------------------
  wire pil_snap_s13 = pil_carry[13][C_SB_LSB+MDT_SB_SNAP];
  wire [MDT_SHOTS_W-1:0] pil_shots_s13 = pil_snap_s13 ?
      sch_snap[MDT_SNAP_W+MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W] :
      sch_snap[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
  wire signed [MDT_SHOTS_W+LNV_W+1:0] pil_cprod_s15;

  mdt_mul2 #(
      .A_W(MDT_SHOTS_W + 1),
      .B_W(LNV_W + 1)
  ) u_mul_shots (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, pil_shots_s13}),
      .mul_b ({1'b0, pil_lnv_s13}),
      .mul_p (pil_cprod_s15)
  );

  // --------------------------------------------------------------------------
  // Stage 16: round, saturate and select
  // --------------------------------------------------------------------------
  wire [C_W-1:0] pil_carry_s15 = pil_carry[15];
  wire [MDT_SHOTS_W+LNV_W-OUT_SHIFT-1:0] pil_cround_s15 =
      pil_cprod_s15[MDT_SHOTS_W+LNV_W-1:OUT_SHIFT] +
      {{(MDT_SHOTS_W + LNV_W - OUT_SHIFT - 1) {1'b0}}, pil_cprod_s15[OUT_SHIFT-1]};
  wire pil_csat_s15 = |pil_cround_s15[MDT_SHOTS_W+LNV_W-OUT_SHIFT-1:MDT_PIL_W];
  wire [MDT_PIL_W-1:0] pil_raw_s15 = pil_carry_s15[C_RAW_LSB+:MDT_PIL_W];
  wire pil_fp_s15 = pil_carry_s15[C_DATA] && pil_carry_s15[C_MODE_FP];
  wire pil_live_s15 = pil_fp_s15 && !pil_carry_s15[C_CLAMP] && !pil_carry_s15[C_DEAD];

  reg [MDT_PIL_W-1:0] pil_out_s15;
  reg [MDT_SB_W-1:0] pil_sb_out_s15;

  always @(*) begin
    if (!pil_carry_s15[C_DATA]) pil_out_s15 = pil_raw_s15;
    else if (!pil_carry_s15[C_MODE_FP]) pil_out_s15 = {pil_raw_s15[MDT_CNT_W-1:0], 4'b0000};
    else if (pil_carry_s15[C_CLAMP]) pil_out_s15 = OUT_MAX;
    else if (pil_carry_s15[C_DEAD]) pil_out_s15 = {MDT_PIL_W{1'b0}};
    else if (pil_csat_s15) pil_out_s15 = OUT_MAX;
    else pil_out_s15 = pil_cround_s15[MDT_PIL_W-1:0];

    pil_sb_out_s15 = pil_carry_s15[C_SB_LSB+:MDT_SB_W];
    if (pil_live_s15 && pil_csat_s15) pil_sb_out_s15[MDT_SB_ASAT] = 1'b1;
  end

  reg pil_clamp_s16;
  reg pil_dead_s16;
  reg pil_hsat_s16;
  reg [MDT_SHOTS_W-1:0] pil_dseg_s16;

  always @(posedge clk or negedge pil_rst_n) begin
    if (!pil_rst_n) pil_valid <= 1'b0;
    else pil_valid <= pil_valid_pipe[C_LAST_STAGE];
  end

  always @(posedge clk) begin
    pil_data <= pil_out_s15;
    pil_sb <= pil_sb_out_s15;
    pil_clamp_s16 <= pil_carry_s15[C_CLAMP];
    pil_dead_s16 <= pil_carry_s15[C_DEAD];
    pil_hsat_s16 <= pil_carry_s15[C_HSAT];
    pil_dseg_s16 <= pil_carry_s15[C_DSEG_LSB+:MDT_SHOTS_W];
  end

  // --------------------------------------------------------------------------
  // Scaling bounds of the job
  // --------------------------------------------------------------------------
  // One value per job, worked out on every sample alongside the datapath and
  // taken at stage 16 from the first sample only.

  // Job information table and slot tags
  // Every lane job has at least 256 samples, so stages 1 to 11 never hold
  // samples of more than two jobs and two slots are enough.
  reg [JOB_TAG_W-1:0] pil_job_slot;
  reg [MDT_JINFO_W-1:0] pil_job_info[0:JOB_SLOTS-1];
  reg [JOB_TAG_W-1:0] pil_xs_tag_s1;
  reg [JOB_TAG_W-1:0] pil_xs_tag[XS_INFO_FIRST:XS_INFO_LAST];

  wire pil_job_start = lane_valid && lane_sb[MDT_SB_FIRST];
  wire [JOB_TAG_W-1:0] pil_job_tag = pil_job_start ? pil_job_slot + 1'b1 : pil_job_slot;

  always @(posedge clk or negedge pil_rst_n) begin
    if (!pil_rst_n) pil_job_slot <= {JOB_TAG_W{1'b0}};
    else pil_job_slot <= pil_job_tag;
  end

  always @(posedge clk) begin
    if (pil_job_start) pil_job_info[pil_job_tag] <= lane_info;
    pil_xs_tag_s1 <= pil_job_tag;
    pil_xs_tag[XS_INFO_FIRST] <= pil_xs_tag_s1;
    for (stage = XS_INFO_FIRST + 1; stage <= XS_INFO_LAST; stage = stage + 1)
    pil_xs_tag[stage] <= pil_xs_tag[stage-1];
  end

  // Stage 2: armed shots at the frame start, D1, from the first sample's D
  reg [MDT_SHOTS_W-1:0] pil_xs_d1_s2;

  always @(posedge clk)
    pil_xs_d1_s2 <= (pil_d_cur_s1 < 0) ? {MDT_SHOTS_W{1'b0}} : pil_d_cur_s1[MDT_SHOTS_W-1:0];

  // Stage 3: armed shots at the channel end, D2
  wire [MDT_ACC_W-1:0] pil_xs_acc_s2 = pil_job_info[pil_xs_tag[2]][MDT_JINFO_ACC_LSB+:MDT_ACC_W];
  wire pil_xs_used_s2 = pil_xs_acc_s2 >= {{(MDT_ACC_W - MDT_SHOTS_W) {1'b0}}, pil_xs_d1_s2};
  wire [MDT_SHOTS_W-1:0] pil_xs_left_s2 = pil_xs_d1_s2 - pil_xs_acc_s2[MDT_SHOTS_W-1:0];

  reg [MDT_SHOTS_W-1:0] pil_xs_d1_s3;
  reg [MDT_SHOTS_W-1:0] pil_xs_d2_s3;
  reg [XS_INFO_LAST-1:3] pil_xs_d2z_pipe;

  always @(posedge clk) begin
    pil_xs_d1_s3 <= pil_xs_d1_s2;
    pil_xs_d2_s3 <= pil_xs_used_s2 ? {{(MDT_SHOTS_W - 1) {1'b0}}, 1'b1} : pil_xs_left_s2;
    pil_xs_d2z_pipe <= {pil_xs_d2z_pipe[XS_INFO_LAST-2:3], pil_xs_used_s2};
  end

  // Stage 4: leading one and mantissa of D1 and max(D2, 1)
  wire [3:0] pil_xs_p1_s3 = msb_index(pil_xs_d1_s3);
  wire [3:0] pil_xs_p2_s3 = msb_index(pil_xs_d2_s3);
  // the 8 bits below the leading one sit at [p+7:p] of {x[10:0], 8'b0}
  wire [MDT_SHOTS_W+LG_FRAC_W-2:0] pil_xs_n1_s3 = {
    pil_xs_d1_s3[MDT_SHOTS_W-2:0], {LG_FRAC_W{1'b0}}
  };
  wire [MDT_SHOTS_W+LG_FRAC_W-2:0] pil_xs_n2_s3 = {
    pil_xs_d2_s3[MDT_SHOTS_W-2:0], {LG_FRAC_W{1'b0}}
  };

  reg [3:0] pil_xs_p1_s4;
  reg [3:0] pil_xs_p2_s4;
  reg pil_xs_d1z_s4;

  always @(posedge clk) begin
    pil_xs_p1_s4  <= pil_xs_p1_s3;
    pil_xs_m1_s4  <= pil_xs_n1_s3[{1'b0, pil_xs_p1_s3}+:LG_FRAC_W];
    pil_xs_d1z_s4 <= pil_xs_d1_s3 == {MDT_SHOTS_W{1'b0}};
    pil_xs_p2_s4  <= pil_xs_p2_s3;
    pil_xs_m2_s4  <= pil_xs_n2_s3[{1'b0, pil_xs_p2_s3}+:LG_FRAC_W];
  end

  // Stage 5: lgu(D1) and lgd(max(D2, 1)) from the mantissa tables
  reg [LG_W-1:0] pil_xs_lgu_s5;
  reg [LG_W-1:0] pil_xs_lgd_s5;

  always @(posedge clk) begin
    pil_xs_lgu_s5 <= pil_xs_d1z_s4 ? {LG_W{1'b0}} :
        {pil_xs_p1_s4, {LG_FRAC_W{1'b0}}} + {{(LG_W - LG_FRAC_W - 1) {1'b0}}, pil_lgu_frac};
    pil_xs_lgd_s5 <= {pil_xs_p2_s4, pil_lgd_frac};
  end

  // Stage 6: octave span in 1/256 octaves
  reg [LG_W-1:0] pil_xs_span_s6;

  always @(posedge clk) pil_xs_span_s6 <= pil_xs_lgu_s5 - pil_xs_lgd_s5;

  // Stages 7 and 8: times the shot count
  wire pil_snap_s6 = pil_carry[6][C_SB_LSB+MDT_SB_SNAP];
  wire [MDT_SHOTS_W-1:0] pil_shots_s6 = pil_snap_s6 ?
      sch_snap[MDT_SNAP_W+MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W] :
      sch_snap[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
  wire signed [SPAN_W-1:0] pil_xs_shots_span_s8;

  mdt_mul2 #(
      .A_W(MDT_SHOTS_W + 1),
      .B_W(LG_W + 1)
  ) u_mul_span (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, pil_shots_s6}),
      .mul_b ({1'b0, pil_xs_span_s6}),
      .mul_p (pil_xs_shots_span_s8)
  );

  // Stages 9 and 10: times 2^16 ln 2, rounded up
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below BOUND_SHIFT are cut by the floor of the bound
  wire signed [BOUND_W-1:0] pil_xs_prod_s10;
  /* verilator lint_on UNUSEDSIGNAL */

  mdt_mul2 #(
      .A_W(SPAN_W),
      .B_W(LN2_OP_W)
  ) u_mul_ln2 (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (pil_xs_shots_span_s8),
      .mul_b ({1'b0, MDT_LN2_Q16[LN2_OP_W-2:0]}),
      .mul_p (pil_xs_prod_s10)
  );

  // Stage 11: FIRST_PHOTON sum bound and template shift
  wire pil_snap_s10 = pil_carry[10][C_SB_LSB+MDT_SB_SNAP];
  wire [MDT_SIZE_W-1:0] pil_size_s10 = pil_snap_s10 ?
      sch_snap[MDT_SNAP_W+MDT_CFG_SIZE_LSB+:MDT_SIZE_W] :
      sch_snap[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  // 2N = 512 << size
  wire [MDT_XS_SUM_W-1:0] pil_xs_bins2_s10 = {{(MDT_XS_SUM_W - 10) {1'b0}}, 10'd512} << pil_size_s10;
  wire [MDT_XS_SUM_W-1:0] pil_xs_clamp_s10 = pil_xs_d2z_pipe[XS_INFO_LAST-1] ?
      MDT_DATA_FULL[MDT_XS_SUM_W-1:0] : {MDT_XS_SUM_W{1'b0}};
  wire [MDT_TMAX_W-1:0] pil_xs_tmax_s10 =
      pil_job_info[pil_xs_tag[10]][MDT_JINFO_TMAX_LSB+:MDT_TMAX_W];
  wire [MDT_TMAX_W+TSHIFT_MAX-1:0] pil_xs_tmax_ext_s10 = {{TSHIFT_MAX{1'b0}}, pil_xs_tmax_s10};

  reg [MDT_XS_TSHIFT_W-1:0] pil_xs_tshift_s10;

  always @(*) begin
    pil_xs_tshift_s10 = {MDT_XS_TSHIFT_W{1'b0}};
    for (shift = 0; shift <= TSHIFT_MAX; shift = shift + 1)
    if (pil_xs_tmax_s10 != {MDT_TMAX_W{1'b0}} && (pil_xs_tmax_ext_s10 << shift) <= MDT_SCALE_LIM)
      pil_xs_tshift_s10 = shift[MDT_XS_TSHIFT_W-1:0];
  end

  reg [MDT_XS_SUM_W-1:0] pil_xs_fp_sum_s11;
  reg [MDT_XS_TSHIFT_W-1:0] pil_xs_tshift_s11;

  always @(posedge clk) begin
    pil_xs_fp_sum_s11 <= {{(MDT_XS_SUM_W - BOUND_W + BOUND_SHIFT) {1'b0}},
                          pil_xs_prod_s10[BOUND_W-1:BOUND_SHIFT]} +
        {{(MDT_XS_SUM_W - 1) {1'b0}}, 1'b1} + pil_xs_bins2_s10 + pil_xs_clamp_s10;
    pil_xs_tshift_s11 <= pil_xs_tshift_s10;
  end

  // Stage 12: bounds of the job type
  wire [C_W-1:0] pil_carry_s11 = pil_carry[11];
  wire [MDT_JINFO_W-1:0] pil_xs_info_s11 = pil_job_info[pil_xs_tag[XS_INFO_LAST]];
  wire [MDT_ACC_W-1:0] pil_xs_acc_s11 = pil_xs_info_s11[MDT_JINFO_ACC_LSB+:MDT_ACC_W];
  wire [MDT_TMAX_W-1:0] pil_xs_tmax_s11 = pil_xs_info_s11[MDT_JINFO_TMAX_LSB+:MDT_TMAX_W];
  wire [MDT_TSUM_W-1:0] pil_xs_tsum_s11 = pil_xs_info_s11[MDT_JINFO_TSUM_LSB+:MDT_TSUM_W];
  wire [1:0] pil_job_s11 = pil_carry_s11[C_SB_LSB+MDT_SB_JOB_LSB+:2];
  wire [TSUM_EXT_W-1:0] pil_xs_tsum_ext_s11 = {
    {TSHIFT_MAX{1'b0}}, pil_xs_tsum_s11
  } << pil_xs_tshift_s11;
  // every consistent template stays below the limit, TSUM <= 256 TMAX
  wire pil_xs_tsum_over_s11 = |pil_xs_tsum_ext_s11[TSUM_EXT_W-1:MDT_XS_SUM_W];
  wire [MDT_XS_MAX_W-1:0] pil_xs_tmax_shl_s11 = {
    {(MDT_XS_MAX_W - MDT_TMAX_W) {1'b0}}, pil_xs_tmax_s11
  } << pil_xs_tshift_s11;

  reg [MDT_XS_W-1:0] pil_xs_word_s11;

  always @(*) begin
    pil_xs_word_s11 = {MDT_XS_W{1'b0}};
    if (pil_carry_s11[C_DATA]) begin
      pil_xs_word_s11[MDT_XS_MAX_LSB+:MDT_XS_MAX_W] = MDT_DATA_FULL[MDT_XS_MAX_W-1:0];
      if (pil_carry_s11[C_MODE_FP])
        pil_xs_word_s11[MDT_XS_SUM_LSB+:MDT_XS_SUM_W] = pil_xs_fp_sum_s11;
      else
        pil_xs_word_s11[MDT_XS_SUM_LSB+:MDT_XS_SUM_W] = {
          {(MDT_XS_SUM_W - MDT_ACC_W - 4) {1'b0}}, pil_xs_acc_s11, 4'b0000
        };
    end else if (pil_job_s11 == MDT_JOB_TPL) begin
      pil_xs_word_s11[MDT_XS_SUM_LSB+:MDT_XS_SUM_W] = pil_xs_tsum_over_s11 ?
          {MDT_XS_SUM_W{1'b1}} : pil_xs_tsum_ext_s11[MDT_XS_SUM_W-1:0];
      pil_xs_word_s11[MDT_XS_MAX_LSB+:MDT_XS_MAX_W] = pil_xs_tmax_shl_s11;
      pil_xs_word_s11[MDT_XS_TSHIFT_LSB+:MDT_XS_TSHIFT_W] = pil_xs_tshift_s11;
    end
  end

  // Stages 12 to 16: held from the first sample until it leaves
  wire pil_xs_take_s11 = pil_valid_pipe[11] && pil_carry_s11[C_SB_LSB+MDT_SB_FIRST];

  reg [MDT_XS_W-1:0] pil_xs_word_job;

  always @(posedge clk) if (pil_xs_take_s11) pil_xs_word_job <= pil_xs_word_s11;

  always @(posedge clk or negedge pil_rst_n) begin
    if (!pil_rst_n) pil_scale <= {MDT_XS_W{1'b0}};
    else if (pil_valid_pipe[C_LAST_STAGE] && pil_carry[C_LAST_STAGE][C_SB_LSB+MDT_SB_FIRST])
      pil_scale <= pil_xs_word_job;
  end

  // --------------------------------------------------------------------------
  // Background and channel summary
  // --------------------------------------------------------------------------
  wire [2*MDT_SIZE_W-1:0] pil_slot_size = {
    sch_snap[MDT_SNAP_W+MDT_CFG_SIZE_LSB+:MDT_SIZE_W], sch_snap[MDT_CFG_SIZE_LSB+:MDT_SIZE_W]
  };

  mdt_pil_bg u_bg (
      .clk           (clk),
      .rst_n         (pil_rst_n),
      .pil_valid     (pil_valid),
      .pil_data      (pil_data),
      .pil_sb        (pil_sb),
      .pil_clamp     (pil_clamp_s16),
      .pil_dead      (pil_dead_s16),
      .pil_hsat      (pil_hsat_s16),
      .pil_dseg      (pil_dseg_s16),
      .pil_slot_size (pil_slot_size),
      .pil_info_valid(pil_info_valid),
      .pil_info      (pil_info)
  );

endmodule
