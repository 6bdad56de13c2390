// ============================================================================
// mdt_fir.v : 16-tap matched filter and filter weights
// ============================================================================

module mdt_fir (
    clk,
    rst_n,
    pil_valid,
    pil_data,
    pil_sb,
    pil_scale,
    sch_snap,
    fir_valid,
    fir_data,
    fir_sb,
    fir_scale,
    fir_info_valid,
    fir_info
);

  `include "mdt_defs.vh"

  localparam X_W = MDT_PIL_W + 1;
  localparam PROD_W = MDT_COEF_W + X_W;
  localparam SUM_W = 34;
  localparam SHIFT_W = MDT_FSHIFT_W;
  localparam SQ_W = 2 * MDT_TPL_W;
  localparam IDX_W = MDT_BIN_W;
  localparam [3:0] LAST_TAP = 4'd15;
  localparam OUT_MAX = (1 << (MDT_DATA_W - 1)) - 1;
  localparam OUT_MIN = -(1 << (MDT_DATA_W - 1));
  localparam CMAX_W = MDT_TPL_W;
  localparam SCALE_DEPTH = 2;

  input wire clk;
  input wire rst_n;
  input wire pil_valid;
  input wire [MDT_PIL_W-1:0] pil_data;
  input wire [MDT_SB_W-1:0] pil_sb;
  input wire [MDT_XS_W-1:0] pil_scale;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output reg fir_valid;
  output reg signed [MDT_DATA_W-1:0] fir_data;
  output reg [MDT_SB_W-1:0] fir_sb;
  output reg [MDT_XS_W-1:0] fir_scale;
  output reg fir_info_valid;
  output reg [MDT_FINFO_W-1:0] fir_info;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire fir_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(fir_rst_n)
  );

  integer win_slot;
  integer same_slot;
  integer tap_slot;
  integer tree_node;
  integer delay_stage;

  // --------------------------------------------------------------------------
  // Input extension
  // --------------------------------------------------------------------------
  wire fir_in_tpl = pil_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL;
  wire fir_in_data = pil_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA;
  wire signed [X_W-1:0] fir_in_x = fir_in_tpl ? {pil_data[MDT_PIL_W-1], pil_data} :
      {1'b0, pil_data};

  // --------------------------------------------------------------------------
  // Sample window, oldest in slot 0
  // --------------------------------------------------------------------------
  reg signed [X_W-1:0] fir_win_x[0:MDT_TAPS-1];
  reg [MDT_SB_W-1:0] fir_win_sb[0:MDT_TAPS-1];
  reg [MDT_TAPS-1:1] fir_win_valid;
  reg fir_fire_w;

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) begin
      fir_win_valid <= {(MDT_TAPS - 1) {1'b0}};
      fir_fire_w    <= 1'b0;
    end else begin
      fir_fire_w <= pil_valid && fir_win_valid[1];
      if (pil_valid) fir_win_valid <= {1'b1, fir_win_valid[MDT_TAPS-1:2]};
    end
  end

  always @(posedge clk) begin
    if (pil_valid) begin
      for (win_slot = 0; win_slot < MDT_TAPS - 1; win_slot = win_slot + 1) begin
        fir_win_x[win_slot]  <= fir_win_x[win_slot+1];
        fir_win_sb[win_slot] <= fir_win_sb[win_slot+1];
      end
      fir_win_x[MDT_TAPS-1]  <= fir_in_x;
      fir_win_sb[MDT_TAPS-1] <= pil_sb;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: same-job taps and coefficients
  // --------------------------------------------------------------------------
  wire [MDT_SNAP_W-1:0] fir_cfg_w = fir_win_sb[0][MDT_SB_SNAP] ?
      sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] : sch_snap[MDT_SNAP_W-1:0];
  reg [MDT_TAPS-1:0] fir_same_w;

  always @(*) begin
    fir_same_w[0] = 1'b1;
    for (same_slot = 1; same_slot < MDT_TAPS; same_slot = same_slot + 1)
    fir_same_w[same_slot] = fir_same_w[same_slot-1] && !fir_win_sb[same_slot-1][MDT_SB_LAST];
  end

  reg fir_valid_s1;
  reg signed [X_W-1:0] fir_tap_s1[0:MDT_TAPS-1];
  reg signed [MDT_COEF_W-1:0] fir_coef_s1[0:MDT_TAPS-1];
  reg signed [X_W-1:0] fir_x0_s1;
  reg [MDT_SB_W-1:0] fir_sb_s1;
  reg fir_coded_s1;
  reg [SHIFT_W-1:0] fir_shift_s1;

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) fir_valid_s1 <= 1'b0;
    else fir_valid_s1 <= fir_fire_w;
  end

  always @(posedge clk) begin
    for (tap_slot = 0; tap_slot < MDT_TAPS; tap_slot = tap_slot + 1) begin
      fir_tap_s1[tap_slot]  <= fir_same_w[tap_slot] ? fir_win_x[tap_slot] : {X_W{1'b0}};
      fir_coef_s1[tap_slot] <= fir_cfg_w[MDT_CFG_COEF_LSB+tap_slot*MDT_COEF_W+:MDT_COEF_W];
    end
    fir_x0_s1    <= fir_win_x[0];
    fir_sb_s1    <= fir_win_sb[0];
    fir_coded_s1 <= fir_cfg_w[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
    fir_shift_s1 <= fir_cfg_w[MDT_CFG_FSHIFT_LSB+:SHIFT_W];
  end

  // --------------------------------------------------------------------------
  // Stages 2 and 3: products
  // --------------------------------------------------------------------------
  wire signed [PROD_W-1:0] fir_prod_s3[0:MDT_TAPS-1];

  genvar tap;
  generate
    for (tap = 0; tap < MDT_TAPS; tap = tap + 1) begin : g_tap
      mdt_mul2 #(
          .A_W(MDT_COEF_W),
          .B_W(X_W)
      ) u_mul (
          .clk   (clk),
          .mul_en(1'b1),
          .mul_a (fir_coef_s1[tap]),
          .mul_b (fir_tap_s1[tap]),
          .mul_p (fir_prod_s3[tap])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stages 4 to 7: adder tree, one level a stage
  // --------------------------------------------------------------------------
  reg signed [SUM_W-1:0] fir_sum8_s4[0:7];
  reg signed [SUM_W-1:0] fir_sum4_s5[0:3];
  reg signed [SUM_W-1:0] fir_sum2_s6[0:1];
  reg signed [SUM_W-1:0] fir_sum_s7;

  always @(posedge clk) begin
    for (tree_node = 0; tree_node < 8; tree_node = tree_node + 1)
    fir_sum8_s4[tree_node] <= {{(SUM_W - PROD_W) {fir_prod_s3[2*tree_node][PROD_W-1]}}, fir_prod_s3[2*tree_node]} +
          {{(SUM_W - PROD_W) {fir_prod_s3[2*tree_node+1][PROD_W-1]}}, fir_prod_s3[2*tree_node+1]};
    for (tree_node = 0; tree_node < 4; tree_node = tree_node + 1)
    fir_sum4_s5[tree_node] <= fir_sum8_s4[2*tree_node] + fir_sum8_s4[2*tree_node+1];
    for (tree_node = 0; tree_node < 2; tree_node = tree_node + 1)
    fir_sum2_s6[tree_node] <= fir_sum4_s5[2*tree_node] + fir_sum4_s5[2*tree_node+1];
    fir_sum_s7 <= fir_sum2_s6[0] + fir_sum2_s6[1];
  end

  // side-band and pass-through alongside the tree
  localparam DLY_FIRST = 2;
  localparam DLY_LAST = 7;
  localparam D_SB_LSB = 0;
  localparam D_X_LSB = D_SB_LSB + MDT_SB_W;
  localparam D_CODED = D_X_LSB + X_W;
  localparam D_SHIFT_LSB = D_CODED + 1;
  localparam D_W = D_SHIFT_LSB + SHIFT_W;

  reg [D_W-1:0] fir_dly[DLY_FIRST:DLY_LAST];
  reg [DLY_LAST:DLY_FIRST] fir_valid_dly;

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) fir_valid_dly <= {(DLY_LAST - DLY_FIRST + 1) {1'b0}};
    else fir_valid_dly <= {fir_valid_dly[DLY_LAST-1:DLY_FIRST], fir_valid_s1};
  end

  always @(posedge clk) begin
    fir_dly[DLY_FIRST] <= {fir_shift_s1, fir_coded_s1, fir_x0_s1, fir_sb_s1};
    for (delay_stage = DLY_FIRST + 1; delay_stage <= DLY_LAST; delay_stage = delay_stage + 1)
    fir_dly[delay_stage] <= fir_dly[delay_stage-1];
  end

  // --------------------------------------------------------------------------
  // Stage 8: rounding constant
  // --------------------------------------------------------------------------
  wire [D_W-1:0] fir_dly_s7 = fir_dly[DLY_LAST];
  wire [SHIFT_W-1:0] fir_shift_s7 = fir_dly_s7[D_SHIFT_LSB+:SHIFT_W];
  wire signed [SUM_W-1:0] fir_half_s7 = (fir_shift_s7 == {SHIFT_W{1'b0}}) ? {SUM_W{1'b0}} : $signed(
      {{(SUM_W - 1) {1'b0}}, 1'b1} << (fir_shift_s7 - 1'b1)
  );

  reg fir_valid_s8;
  reg [D_W-1:0] fir_dly_s8;
  reg signed [SUM_W-1:0] fir_round_s8;

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) fir_valid_s8 <= 1'b0;
    else fir_valid_s8 <= fir_valid_dly[DLY_LAST];
  end

  always @(posedge clk) begin
    fir_dly_s8   <= fir_dly_s7;
    fir_round_s8 <= fir_sum_s7 + fir_half_s7;
  end

  // --------------------------------------------------------------------------
  // Stage 9: shift, saturate, select
  // --------------------------------------------------------------------------
  wire signed [SUM_W-1:0] fir_shifted_s8 = fir_round_s8 >>> fir_dly_s8[D_SHIFT_LSB+:SHIFT_W];
  wire fir_over_s8 = fir_shifted_s8 > OUT_MAX;
  wire fir_under_s8 = fir_shifted_s8 < OUT_MIN;
  wire fir_coded_s8 = fir_dly_s8[D_CODED];
  wire signed [X_W-1:0] fir_x0_s8 = fir_dly_s8[D_X_LSB+:X_W];
  wire [MDT_SB_W-1:0] fir_sb_s8 = fir_dly_s8[D_SB_LSB+:MDT_SB_W];
  wire fir_sat_s8 = !fir_coded_s8 && (fir_over_s8 || fir_under_s8);
  wire fir_job_first_s8 = fir_sb_s8[MDT_SB_FIRST];

  reg fir_asat_run;
  wire fir_asat_s8 = fir_sb_s8[MDT_SB_ASAT] || fir_sat_s8 || (!fir_job_first_s8 && fir_asat_run);

  reg signed [MDT_DATA_W-1:0] fir_out_s8;
  reg [MDT_SB_W-1:0] fir_sb_out_s8;

  always @(*) begin
    fir_sb_out_s8 = fir_sb_s8;
    fir_sb_out_s8[MDT_SB_ASAT] = fir_asat_s8;

    if (fir_coded_s8) fir_out_s8 = {{(MDT_DATA_W - X_W) {fir_x0_s8[X_W-1]}}, fir_x0_s8};
    else if (fir_over_s8) fir_out_s8 = OUT_MAX;
    else if (fir_under_s8) fir_out_s8 = OUT_MIN;
    else fir_out_s8 = fir_shifted_s8[MDT_DATA_W-1:0];
  end

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) begin
      fir_valid    <= 1'b0;
      fir_asat_run <= 1'b0;
    end else begin
      fir_valid <= fir_valid_s8;
      if (fir_valid_s8) fir_asat_run <= fir_asat_s8;
    end
  end

  always @(posedge clk) begin
    fir_data <= fir_out_s8;
    fir_sb   <= fir_sb_out_s8;
  end

  // --------------------------------------------------------------------------
  // Weight engine: template sums and coefficient sums
  // --------------------------------------------------------------------------
  // One squarer serves both: coefficients are stepped for 16 cycles after
  // the first sample of a data job, never during a template job.
  reg fir_coef_busy;
  reg [3:0] fir_coef_index;
  reg fir_coef_snap;
  reg [IDX_W-1:0] fir_tpl_index;

  wire [MDT_SNAP_W-1:0] fir_coef_cfg = fir_coef_snap ?
      sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] : sch_snap[MDT_SNAP_W-1:0];
  wire signed [MDT_COEF_W-1:0] fir_coef_pick =
      fir_coef_cfg[MDT_CFG_COEF_LSB+fir_coef_index*MDT_COEF_W+:MDT_COEF_W];
  wire fir_tpl_take = pil_valid && fir_in_tpl;
  wire [IDX_W-1:0] fir_tpl_index_cur = pil_sb[MDT_SB_FIRST] ? {IDX_W{1'b0}} : fir_tpl_index;
  wire signed [MDT_TPL_W-1:0] fir_sq_in = fir_tpl_take ? pil_data :
      {{(MDT_TPL_W - MDT_COEF_W) {fir_coef_pick[MDT_COEF_W-1]}}, fir_coef_pick};

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) begin
      fir_coef_busy  <= 1'b0;
      fir_coef_index <= 4'd0;
      fir_coef_snap  <= 1'b0;
      fir_tpl_index  <= {IDX_W{1'b0}};
    end else begin
      if (pil_valid && fir_in_data && pil_sb[MDT_SB_FIRST]) begin
        fir_coef_busy  <= 1'b1;
        fir_coef_index <= 4'd0;
        fir_coef_snap  <= pil_sb[MDT_SB_SNAP];
      end else if (fir_coef_busy) begin
        fir_coef_index <= fir_coef_index + 1'b1;
        if (fir_coef_index == LAST_TAP) fir_coef_busy <= 1'b0;
      end
      if (fir_tpl_take) fir_tpl_index <= fir_tpl_index_cur + 1'b1;
    end
  end

  wire signed [SQ_W-1:0] fir_sq_w2;

  mdt_mul2 #(
      .A_W(MDT_TPL_W),
      .B_W(MDT_TPL_W)
  ) u_mul_square (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (fir_sq_in),
      .mul_b (fir_sq_in),
      .mul_p (fir_sq_w2)
  );

  // tags aligned with the squarer
  reg fir_wt_tpl_w1;
  reg fir_wt_coef_w1;
  reg fir_wt_first_w1;
  reg fir_wt_last_w1;
  reg signed [MDT_TPL_W-1:0] fir_wt_x_w1;
  reg [IDX_W-1:0] fir_wt_index_w1;
  reg fir_wt_tpl_w2;
  reg fir_wt_coef_w2;
  reg fir_wt_first_w2;
  reg fir_wt_last_w2;
  reg signed [MDT_TPL_W-1:0] fir_wt_x_w2;
  reg [IDX_W-1:0] fir_wt_index_w2;

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) begin
      fir_wt_tpl_w1  <= 1'b0;
      fir_wt_coef_w1 <= 1'b0;
      fir_wt_tpl_w2  <= 1'b0;
      fir_wt_coef_w2 <= 1'b0;
    end else begin
      fir_wt_tpl_w1  <= fir_tpl_take;
      fir_wt_coef_w1 <= fir_coef_busy && !fir_tpl_take;
      fir_wt_tpl_w2  <= fir_wt_tpl_w1;
      fir_wt_coef_w2 <= fir_wt_coef_w1;
    end
  end

  always @(posedge clk) begin
    fir_wt_first_w1 <= fir_tpl_take ? pil_sb[MDT_SB_FIRST] : (fir_coef_index == 4'd0);
    fir_wt_last_w1  <= pil_sb[MDT_SB_LAST];
    fir_wt_x_w1     <= fir_sq_in;
    fir_wt_index_w1 <= fir_tpl_index_cur;
    fir_wt_first_w2 <= fir_wt_first_w1;
    fir_wt_last_w2  <= fir_wt_last_w1;
    fir_wt_x_w2     <= fir_wt_x_w1;
    fir_wt_index_w2 <= fir_wt_index_w1;
  end

  // accumulators
  localparam LEN_MAX = (1 << MDT_TLEN_W) - 1;

  reg signed [MDT_W1_W-1:0] fir_tw1_acc;
  reg [MDT_W2_W-1:0] fir_tw2_acc;
  reg [MDT_TLEN_W-1:0] fir_tlen_acc;
  reg signed [MDT_W1_W-1:0] fir_tw1;
  reg [MDT_W2_W-1:0] fir_tw2;
  reg [MDT_TLEN_W-1:0] fir_tlen;
  reg signed [MDT_W1_W-1:0] fir_cw1;
  reg [MDT_W2_W-1:0] fir_cw2;
  reg [CMAX_W-1:0] fir_tcmax_acc;
  reg [CMAX_W-1:0] fir_tcmax;
  reg [CMAX_W-1:0] fir_ccmax;

  wire signed [MDT_W1_W-1:0] fir_x_ext_w2 = {
    {(MDT_W1_W - MDT_TPL_W) {fir_wt_x_w2[MDT_TPL_W-1]}}, fir_wt_x_w2
  };
  wire [MDT_W2_W-1:0] fir_sq_ext_w2 = {{(MDT_W2_W - SQ_W) {1'b0}}, fir_sq_w2};
  wire signed [MDT_W1_W-1:0] fir_tw1_new = (fir_wt_first_w2 ? {MDT_W1_W{1'b0}} : fir_tw1_acc) +
      fir_x_ext_w2;
  wire [MDT_W2_W-1:0] fir_tw2_new = (fir_wt_first_w2 ? {MDT_W2_W{1'b0}} : fir_tw2_acc) +
      fir_sq_ext_w2;
  wire [IDX_W:0] fir_tlen_here = {1'b0, fir_wt_index_w2} + 1'b1;
  wire [MDT_TLEN_W-1:0] fir_tlen_clip = (fir_tlen_here > LEN_MAX) ? LEN_MAX[MDT_TLEN_W-1:0] :
      fir_tlen_here[MDT_TLEN_W-1:0];
  wire [MDT_TLEN_W-1:0] fir_tlen_new = (fir_wt_x_w2 != {MDT_TPL_W{1'b0}}) ? fir_tlen_clip :
      (fir_wt_first_w2 ? {MDT_TLEN_W{1'b0}} : fir_tlen_acc);

  // |x| as unsigned, so -32,768 gives 32,768
  wire [CMAX_W-1:0] fir_abs_w2 = fir_wt_x_w2[MDT_TPL_W-1] ? -fir_wt_x_w2 : fir_wt_x_w2;
  wire [CMAX_W-1:0] fir_tcmax_base = fir_wt_first_w2 ? {CMAX_W{1'b0}} : fir_tcmax_acc;
  wire [CMAX_W-1:0] fir_ccmax_base = fir_wt_first_w2 ? {CMAX_W{1'b0}} : fir_ccmax;
  wire [CMAX_W-1:0] fir_tcmax_new = (fir_abs_w2 > fir_tcmax_base) ? fir_abs_w2 : fir_tcmax_base;
  wire [CMAX_W-1:0] fir_ccmax_new = (fir_abs_w2 > fir_ccmax_base) ? fir_abs_w2 : fir_ccmax_base;

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) begin
      fir_tw1_acc  <= {MDT_W1_W{1'b0}};
      fir_tw2_acc  <= {MDT_W2_W{1'b0}};
      fir_tlen_acc <= {MDT_TLEN_W{1'b0}};
      fir_tw1      <= {MDT_W1_W{1'b0}};
      fir_tw2      <= {MDT_W2_W{1'b0}};
      fir_tlen     <= {MDT_TLEN_W{1'b0}};
      fir_cw1      <= {MDT_W1_W{1'b0}};
      fir_cw2      <= {MDT_W2_W{1'b0}};
    end else begin
      if (fir_wt_tpl_w2) begin
        fir_tw1_acc  <= fir_tw1_new;
        fir_tw2_acc  <= fir_tw2_new;
        fir_tlen_acc <= fir_tlen_new;
        if (fir_wt_last_w2) begin
          fir_tw1  <= fir_tw1_new;
          fir_tw2  <= fir_tw2_new;
          fir_tlen <= fir_tlen_new;
        end
      end
      if (fir_wt_coef_w2) begin
        fir_cw1 <= (fir_wt_first_w2 ? {MDT_W1_W{1'b0}} : fir_cw1) + fir_x_ext_w2;
        fir_cw2 <= (fir_wt_first_w2 ? {MDT_W2_W{1'b0}} : fir_cw2) + fir_sq_ext_w2;
      end
    end
  end

  // largest absolute weight
  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) begin
      fir_tcmax_acc <= {CMAX_W{1'b0}};
      fir_tcmax     <= {CMAX_W{1'b0}};
      fir_ccmax     <= {CMAX_W{1'b0}};
    end else begin
      if (fir_wt_tpl_w2) begin
        fir_tcmax_acc <= fir_tcmax_new;
        if (fir_wt_last_w2) fir_tcmax <= fir_tcmax_new;
      end
      if (fir_wt_coef_w2) fir_ccmax <= fir_ccmax_new;
    end
  end

  // --------------------------------------------------------------------------
  // Weights with the first output of a data job
  // --------------------------------------------------------------------------
  wire fir_info_now = fir_valid_s8 && fir_job_first_s8 &&
      (fir_sb_s8[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA);

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) fir_info_valid <= 1'b0;
    else fir_info_valid <= fir_info_now;
  end

  always @(posedge clk) begin
    if (fir_info_now) begin
      if (fir_coded_s8) begin
        fir_info[MDT_FINFO_W1_LSB+:MDT_W1_W]    <= fir_tw1;
        fir_info[MDT_FINFO_W2_LSB+:MDT_W2_W]    <= fir_tw2;
        fir_info[MDT_FINFO_LEN_LSB+:MDT_TLEN_W] <= fir_tlen;
        fir_info[MDT_FINFO_CMAX_LSB+:CMAX_W]    <= fir_tcmax;
      end else begin
        fir_info[MDT_FINFO_W1_LSB+:MDT_W1_W]    <= fir_cw1;
        fir_info[MDT_FINFO_W2_LSB+:MDT_W2_W]    <= fir_cw2;
        fir_info[MDT_FINFO_LEN_LSB+:MDT_TLEN_W] <= MDT_TAPS[MDT_TLEN_W-1:0];
        fir_info[MDT_FINFO_CMAX_LSB+:CMAX_W]    <= fir_ccmax;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scaling bounds, from the first input to the first output of a job
  // --------------------------------------------------------------------------
  // An output waits for 15 later samples, so the next job's bounds can
  // arrive before this job's first output leaves. Every lane job is longer
  // than the window, so two entries are enough.
  wire fir_scale_push = pil_valid && pil_sb[MDT_SB_FIRST];
  wire fir_scale_pop = fir_valid_s8 && fir_job_first_s8;
  wire [MDT_XS_W-1:0] fir_scale_head;

  mdt_fifo #(
      .WIDTH(MDT_XS_W),
      .DEPTH(SCALE_DEPTH)
  ) u_scale_queue (
      .clk       (clk),
      .rst_n     (fir_rst_n),
      .fifo_push (fir_scale_push),
      .fifo_wdata(pil_scale),
      .fifo_pop  (fir_scale_pop),
      .fifo_rdata(fir_scale_head),
      .fifo_empty(),
      .fifo_full (),
      .fifo_count()
  );

  always @(posedge clk or negedge fir_rst_n) begin
    if (!fir_rst_n) fir_scale <= {MDT_XS_W{1'b0}};
    else if (fir_scale_pop) fir_scale <= fir_scale_head;
  end

endmodule
