// ============================================================================
// mdt_pk_thr.v : per-channel segment thresholds for peak detection
// ============================================================================

module mdt_pk_thr (
    clk,
    rst_n,
    pil_info_valid,
    pil_info,
    fir_info_valid,
    fir_info,
    ffw_gain_valid,
    ffw_gain,
    sch_snap,
    pk_div_grant,
    pk_div_out_valid,
    pk_div_out_ratio,
    pk_div_quotient,
    thr_div_req,
    thr_div_dividend,
    thr_div_divisor,
    pk_thr_release,
    pk_thr_release_bank,
    pk_thr_rd_en,
    pk_thr_rd_addr,
    thr_rd_data,
    thr_ready,
    thr_mean,
    thr_root,
    thr_shift,
    thr_floor,
    thr_gain,
    thr_win,
    thr_len,
    thr_first_dead,
    thr_flags,
    thr_chan,
    thr_pil_overflow,
    thr_fir_overflow,
    thr_gain_overflow
);

  `include "mdt_defs.vh"

  localparam MEAN_W = 28;
  localparam ROOT_W = 14;
  localparam SHIFT_W = 6;
  localparam SIGMA_W = 28;
  localparam FLOOR_W = 28;
  localparam PROD_M_W = 45;
  localparam PROD_P_W = 60;
  localparam PROD_F_W = MDT_PKMIN_W + 16;
  localparam RATIO_W = 28;
  localparam QUOTIENT_W = 28;
  localparam SEG_W = 4;
  localparam SEGMENTS = 16;
  localparam [SEG_W-1:0] LAST_SEG = {SEG_W{1'b1}};
  localparam THR_W = MDT_DATA_W;
  localparam ENTRY_W = THR_W + ROOT_W;
  localparam WIN_W = MDT_TLEN_W;

  // Channel flags per bank
  localparam FLAG_DEAD = 0;
  localparam FLAG_CLAMP = 1;
  localparam FLAG_NOBG = 2;
  localparam FLAG_HSAT = 3;
  localparam FLAGS_W = 4;

  // x for a leading one at bit RATIO_W + i is (i + 2) / 2
  function [5*32-1:0] norm_table;
    input integer unused;
    integer i;
    reg [31:0] norm;
    begin
      norm_table = {5 * 32{1'b0}};
      for (i = 0; i < 32; i = i + 1) begin
        norm = (i + 2) / 2;
        norm_table[5*i+:5] = norm[4:0];
      end
    end
  endfunction
  localparam [5*32-1:0] NORM_OF_BIT = norm_table(0);

  // Square root tag: segment number, or the channel root
  localparam TAG_ROOT = 4;
  localparam SQRT_TAG_W = 5;

  localparam [MEAN_W-1:0] MEAN_MAX = {1'b0, {(MEAN_W - 1) {1'b1}}};
  localparam [MEAN_W-1:0] MEAN_MIN = {1'b1, {(MEAN_W - 1) {1'b0}}};
  localparam [THR_W-1:0] THR_MAX = {1'b0, {(THR_W - 1) {1'b1}}};
  localparam [THR_W-1:0] THR_MIN = {1'b1, {(THR_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire pil_info_valid;
  input wire [MDT_PINFO_W-1:0] pil_info;
  input wire fir_info_valid;
  input wire [MDT_FINFO_W-1:0] fir_info;
  input wire ffw_gain_valid;
  input wire [MDT_GAIN_W-1:0] ffw_gain;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  input wire pk_div_grant;
  input wire pk_div_out_valid;
  input wire pk_div_out_ratio;
  input wire [QUOTIENT_W-1:0] pk_div_quotient;
  output wire thr_div_req;
  output wire [RATIO_W-1:0] thr_div_dividend;
  output wire [MDT_CNT_W-1:0] thr_div_divisor;
  input wire pk_thr_release;
  input wire pk_thr_release_bank;
  input wire pk_thr_rd_en;
  input wire [SEG_W:0] pk_thr_rd_addr;
  output wire [ENTRY_W-1:0] thr_rd_data;
  output reg [1:0] thr_ready;
  output reg [2*MEAN_W-1:0] thr_mean;
  output reg [2*ROOT_W-1:0] thr_root;
  output reg [2*SHIFT_W-1:0] thr_shift;
  output reg [2*FLOOR_W-1:0] thr_floor;
  output reg [2*MDT_GAIN_W-1:0] thr_gain;
  output reg [2*WIN_W-1:0] thr_win;
  output reg [2*WIN_W-1:0] thr_len;
  output reg [2*MDT_BIN_W-1:0] thr_first_dead;
  output reg [2*FLAGS_W-1:0] thr_flags;
  output reg [2*MDT_CHAN_W-1:0] thr_chan;
  output wire thr_pil_overflow;
  output wire thr_fir_overflow;
  output wire thr_gain_overflow;

  // ==========================================================================
  // Summary and weight queues
  // ==========================================================================
  wire [MDT_PINFO_W-1:0] thr_pil_head;
  wire [MDT_FINFO_W-1:0] thr_fir_head;
  wire thr_pil_empty;
  wire thr_fir_empty;
  wire thr_pil_full;
  wire thr_fir_full;
  wire thr_pop;

  mdt_fifo #(
      .WIDTH(MDT_PINFO_W),
      .DEPTH(2)
  ) u_pil_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pil_info_valid),
      .fifo_wdata(pil_info),
      .fifo_pop  (thr_pop),
      .fifo_rdata(thr_pil_head),
      .fifo_empty(thr_pil_empty),
      .fifo_full (thr_pil_full),
      .fifo_count()
  );

  mdt_fifo #(
      .WIDTH(MDT_FINFO_W),
      .DEPTH(2)
  ) u_fir_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (fir_info_valid),
      .fifo_wdata(fir_info),
      .fifo_pop  (thr_pop),
      .fifo_rdata(thr_fir_head),
      .fifo_empty(thr_fir_empty),
      .fifo_full (thr_fir_full),
      .fifo_count()
  );

  // The gain of a job arrives long before its summary, so up to three wait
  wire [MDT_GAIN_W-1:0] thr_gain_head;
  wire thr_gain_empty;
  wire thr_gain_full;

  mdt_fifo #(
      .WIDTH(MDT_GAIN_W),
      .DEPTH(3)
  ) u_gain_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (ffw_gain_valid),
      .fifo_wdata(ffw_gain),
      .fifo_pop  (thr_pop),
      .fifo_rdata(thr_gain_head),
      .fifo_empty(thr_gain_empty),
      .fifo_full (thr_gain_full),
      .fifo_count()
  );

  assign thr_gain_overflow = ffw_gain_valid && thr_gain_full;
  assign thr_pil_overflow  = pil_info_valid && thr_pil_full;
  assign thr_fir_overflow  = fir_info_valid && thr_fir_full;

  // ==========================================================================
  // Operands at the queue heads
  // ==========================================================================
  // The heads stay in place until the channel is done, so the summary needs
  // no second copy.
  wire thr_snap_slot = thr_pil_head[MDT_PINFO_SNAP];
  wire [MDT_SNAP_W-1:0] thr_snap = thr_snap_slot ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                                 : sch_snap[0+:MDT_SNAP_W];

  wire thr_coded = thr_snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
  wire [MDT_SHOTS_W-1:0] thr_shots = thr_snap[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
  wire [MDT_PKK_W-1:0] thr_k = thr_snap[MDT_CFG_PKK_LSB+:MDT_PKK_W];
  wire [MDT_FSHIFT_W-1:0] thr_fshift = thr_snap[MDT_CFG_FSHIFT_LSB+:MDT_FSHIFT_W];
  wire [MDT_PKMIN_W-1:0] thr_pmin = thr_snap[MDT_CFG_PKMIN_LSB+:MDT_PKMIN_W];

  wire [MDT_BG_W-1:0] thr_bg = thr_pil_head[MDT_PINFO_BG_LSB+:MDT_BG_W];
  wire signed [MDT_W1_W-1:0] thr_w1 = thr_fir_head[MDT_FINFO_W1_LSB+:MDT_W1_W];
  wire [MDT_W2_W-1:0] thr_w2 = thr_fir_head[MDT_FINFO_W2_LSB+:MDT_W2_W];
  wire [MDT_TLEN_W-1:0] thr_tlen = thr_fir_head[MDT_FINFO_LEN_LSB+:MDT_TLEN_W];
  wire [15:0] thr_cmax = thr_fir_head[MDT_FINFO_CMAX_LSB+:16];

  // ==========================================================================
  // Control
  // ==========================================================================
  reg thr_busy;
  reg thr_bank;
  reg [4:0] thr_step;
  reg thr_feed;
  reg [SEG_W-1:0] thr_feed_seg;
  reg [SEG_W-1:0] thr_result_seg;
  reg thr_write_q;
  reg [SEG_W-1:0] thr_write_seg_q;

  wire thr_start = !thr_busy && !thr_pil_empty && !thr_fir_empty && !thr_gain_empty &&
                   !thr_ready[thr_bank];
  wire thr_done = thr_write_q && (thr_write_seg_q == LAST_SEG);
  wire thr_ratio_out = pk_div_out_valid && pk_div_out_ratio;

  assign thr_pop = thr_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_busy       <= 1'b0;
      thr_bank       <= 1'b0;
      thr_step       <= 5'd0;
      thr_feed       <= 1'b0;
      thr_feed_seg   <= {SEG_W{1'b0}};
      thr_result_seg <= {SEG_W{1'b0}};
      thr_ready      <= 2'b00;
    end else begin
      if (thr_start) begin
        thr_busy       <= 1'b1;
        thr_step       <= 5'd0;
        thr_feed       <= 1'b1;
        thr_feed_seg   <= {SEG_W{1'b0}};
        thr_result_seg <= {SEG_W{1'b0}};
      end else if (thr_busy) begin
        if (thr_step != 5'd31) begin
          thr_step <= thr_step + 5'd1;
        end
        if (thr_feed && pk_div_grant) begin
          thr_feed_seg <= thr_feed_seg + 1'b1;
          if (thr_feed_seg == LAST_SEG) begin
            thr_feed <= 1'b0;
          end
        end
        if (thr_ratio_out) begin
          thr_result_seg <= thr_result_seg + 1'b1;
        end
        if (thr_done) begin
          thr_busy <= 1'b0;
          thr_bank <= !thr_bank;
        end
      end

      // Bank hand-over
      if (thr_done) begin
        thr_ready[thr_bank] <= 1'b1;
      end
      if (pk_thr_release) begin
        thr_ready[pk_thr_release_bank] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Gain exponent
  // ==========================================================================
  // CODED jobs bring their own exponent. A PULSE job's gain word is popped
  // like any other and its value ignored.
  wire signed [MDT_GAIN_W-1:0] thr_exp_pulse = -$signed({3'd0, thr_fshift});
  reg signed  [MDT_GAIN_W-1:0] thr_exp_q;

  always @(posedge clk) begin
    if (thr_start) begin
      thr_exp_q <= thr_coded ? thr_gain_head : thr_exp_pulse;
    end
  end

  // ==========================================================================
  // Background and floor products, one multiplier bit a cycle
  // ==========================================================================
  reg signed [PROD_M_W-1:0] thr_acc_m;
  reg [PROD_P_W-1:0] thr_acc_p;
  reg [PROD_F_W-1:0] thr_acc_f;
  wire thr_mul_run = thr_busy && (thr_step < MDT_BG_W);
  wire [4:0] thr_bg_index = (MDT_BG_W - 1) - thr_step;
  wire thr_bg_bit = thr_bg[thr_bg_index];
  wire thr_floor_run = thr_busy && (thr_step < MDT_PKMIN_W);
  wire [2:0] thr_pmin_index = 3'd7 - thr_step[2:0];
  wire thr_pmin_bit = thr_pmin[thr_pmin_index];

  always @(posedge clk) begin
    if (thr_start) begin
      thr_acc_m <= {PROD_M_W{1'b0}};
      thr_acc_p <= {PROD_P_W{1'b0}};
      thr_acc_f <= {PROD_F_W{1'b0}};
    end else begin
      if (thr_mul_run) begin
        thr_acc_m <= (thr_acc_m <<< 1) + (thr_bg_bit ? {{(PROD_M_W - MDT_W1_W) {thr_w1[MDT_W1_W-1]}}, thr_w1}
                                                     : {PROD_M_W{1'b0}});
        thr_acc_p <= (thr_acc_p << 1) + (thr_bg_bit ? {{(PROD_P_W - MDT_W2_W) {1'b0}}, thr_w2}
                                                    : {PROD_P_W{1'b0}});
      end
      if (thr_floor_run) begin
        thr_acc_f <= (thr_acc_f << 1) + (thr_pmin_bit ? {{(PROD_F_W - 16) {1'b0}}, thr_cmax}
                                                      : {PROD_F_W{1'b0}});
      end
    end
  end

  // ==========================================================================
  // Mean term, floor and root normalization
  // ==========================================================================
  localparam [4:0] STEP_PRODUCTS = MDT_BG_W;
  localparam [4:0] STEP_ROOT = MDT_BG_W + 1;

  // Shifts are clamped where the result no longer changes: a nonzero value
  // saturates above the clamp, and every bit has left below it.
  localparam EXP_W = 9;
  localparam AMOUNT_W = 7;
  localparam [AMOUNT_W-1:0] MEAN_UP = MEAN_W;
  localparam [AMOUNT_W-1:0] MEAN_DOWN = PROD_M_W;
  localparam [AMOUNT_W-1:0] FLOOR_UP = FLOOR_W;
  localparam [AMOUNT_W-1:0] FLOOR_DOWN = PROD_F_W;
  localparam signed [EXP_W-1:0] SIGMA_UP = SIGMA_W;
  localparam signed [EXP_W-1:0] SIGMA_DOWN = -SIGMA_W;
  localparam MEAN_EXT_W = PROD_M_W + MEAN_W;
  localparam FLOOR_EXT_W = PROD_F_W + FLOOR_W;

  reg [4:0] thr_norm_q;
  reg signed [MEAN_W-1:0] thr_mean_q;
  reg [FLOOR_W-1:0] thr_floor_q;
  reg signed [SHIFT_W-1:0] thr_shift_q;

  wire signed [EXP_W-1:0] thr_exp_ext = {thr_exp_q[MDT_GAIN_W-1], thr_exp_q};
  wire signed [EXP_W-1:0] thr_mean_exp = thr_exp_ext + 9'sd4;
  wire signed [EXP_W-1:0] thr_floor_exp = thr_exp_ext + 9'sd12;

  wire [EXP_W-1:0] thr_mean_down = -thr_mean_exp;
  wire [EXP_W-1:0] thr_floor_down = -thr_floor_exp;
  wire [AMOUNT_W-1:0] thr_mean_shr = (thr_mean_down > {2'b00, MEAN_DOWN}) ? MEAN_DOWN
                                                                           : thr_mean_down[AMOUNT_W-1:0];
  wire [AMOUNT_W-1:0] thr_mean_shl = (thr_mean_exp > $signed(
      {2'b00, MEAN_UP}
  )) ? MEAN_UP : thr_mean_exp[AMOUNT_W-1:0];
  wire [AMOUNT_W-1:0] thr_floor_shr = (thr_floor_down > {2'b00, FLOOR_DOWN}) ? FLOOR_DOWN
                                                                             : thr_floor_down[AMOUNT_W-1:0];
  wire [AMOUNT_W-1:0] thr_floor_shl = (thr_floor_exp > $signed(
      {2'b00, FLOOR_UP}
  )) ? FLOOR_UP : thr_floor_exp[AMOUNT_W-1:0];

  wire signed [MEAN_EXT_W-1:0] thr_m_ext = {
    {(MEAN_EXT_W - PROD_M_W) {thr_acc_m[PROD_M_W-1]}}, thr_acc_m
  };
  wire signed [MEAN_EXT_W-1:0] thr_m_scaled = thr_mean_exp[EXP_W-1] ? (thr_m_ext >>> thr_mean_shr)
                                                                     : (thr_m_ext <<< thr_mean_shl);
  wire thr_m_high = (thr_m_scaled[MEAN_EXT_W-1:MEAN_W-1] != {(MEAN_EXT_W - MEAN_W + 1) {1'b0}});
  wire thr_m_low = (thr_m_scaled[MEAN_EXT_W-1:MEAN_W-1] != {(MEAN_EXT_W - MEAN_W + 1) {1'b1}});
  wire [MEAN_W-1:0] thr_mean_sat = !thr_m_scaled[MEAN_EXT_W-1] && thr_m_high ? MEAN_MAX
                                 : thr_m_scaled[MEAN_EXT_W-1] && thr_m_low ? MEAN_MIN
                                 : thr_m_scaled[MEAN_W-1:0];

  wire [FLOOR_EXT_W-1:0] thr_f_ext = {{(FLOOR_EXT_W - PROD_F_W) {1'b0}}, thr_acc_f};
  wire [FLOOR_EXT_W-1:0] thr_f_scaled = thr_floor_exp[EXP_W-1] ? (thr_f_ext >> thr_floor_shr)
                                                                : (thr_f_ext << thr_floor_shl);
  wire [FLOOR_W-1:0] thr_floor_sat = (|thr_f_scaled[FLOOR_EXT_W-1:FLOOR_W]) ? {FLOOR_W{1'b1}}
                                                                            : thr_f_scaled[FLOOR_W-1:0];

  // Smallest x with P below 2^(28 + 2x)
  reg [4:0] thr_norm;
  integer bit_index;
  always @(*) begin
    thr_norm = 5'd0;
    for (bit_index = RATIO_W; bit_index < PROD_P_W; bit_index = bit_index + 1) begin
      if (thr_acc_p[bit_index]) begin
        thr_norm = NORM_OF_BIT[5*(bit_index-RATIO_W)+:5];
      end
    end
  end

  // y = x + e, clamped to the sigma shift range
  wire signed [EXP_W-1:0] thr_y = $signed({4'd0, thr_norm_q}) + thr_exp_ext;
  wire signed [EXP_W-1:0] thr_y_clamp = (thr_y > SIGMA_UP) ? SIGMA_UP
                                      : (thr_y < SIGMA_DOWN) ? SIGMA_DOWN
                                      : thr_y;

  always @(posedge clk) begin
    if (thr_busy && thr_step == STEP_PRODUCTS) begin
      thr_norm_q  <= thr_norm;
      thr_mean_q  <= thr_mean_sat;
      thr_floor_q <= thr_floor_sat;
    end
    if (thr_busy && thr_step == STEP_ROOT) begin
      thr_shift_q <= thr_y_clamp[SHIFT_W-1:0];
    end
  end

  wire [PROD_P_W-1:0] thr_p_norm = thr_acc_p >> {thr_norm_q, 1'b0};
  wire thr_root_feed = thr_busy && (thr_step == STEP_ROOT);

  // ==========================================================================
  // Ratios through the shared divider, then the square root
  // ==========================================================================
  wire [MDT_CNT_W-1:0] thr_dseg = thr_pil_head[MDT_PINFO_DSEG_LSB+thr_feed_seg*MDT_CNT_W+:MDT_CNT_W];
  wire [MDT_CNT_W-1:0] thr_dseg_out = thr_pil_head[MDT_PINFO_DSEG_LSB+thr_result_seg*MDT_CNT_W+:MDT_CNT_W];

  assign thr_div_req      = thr_feed;
  assign thr_div_dividend = {thr_shots, 16'd0};
  assign thr_div_divisor  = thr_dseg;

  // A zero D_s is forced to the all-ones ratio of the specification
  wire thr_dseg_zero = (thr_dseg_out == {MDT_CNT_W{1'b0}});
  wire [RATIO_W-1:0] thr_ratio = thr_dseg_zero ? {RATIO_W{1'b1}} : pk_div_quotient;
  wire thr_sqrt_in_valid = thr_ratio_out || thr_root_feed;
  wire [RATIO_W-1:0] thr_radicand = thr_ratio_out ? thr_ratio : thr_p_norm[RATIO_W-1:0];
  wire [SQRT_TAG_W-1:0] thr_sqrt_in_tag = thr_ratio_out ? {1'b0, thr_result_seg}
                                                        : {1'b1, {SEG_W{1'b0}}};
  wire thr_sqrt_valid;
  wire [ROOT_W-1:0] thr_sqrt_root;
  wire [SQRT_TAG_W-1:0] thr_sqrt_tag;

  mdt_sqrt #(
      .RADICAND_W(RATIO_W),
      .TAG_W     (SQRT_TAG_W)
  ) u_sqrt (
      .clk           (clk),
      .rst_n         (rst_n),
      .sqrt_in_valid (thr_sqrt_in_valid),
      .sqrt_radicand (thr_radicand),
      .sqrt_in_tag   (thr_sqrt_in_tag),
      .sqrt_out_valid(thr_sqrt_valid),
      .sqrt_root     (thr_sqrt_root),
      .sqrt_out_tag  (thr_sqrt_tag)
  );

  wire thr_root_out = thr_sqrt_valid && thr_sqrt_tag[TAG_ROOT];
  wire thr_seg_out = thr_sqrt_valid && !thr_sqrt_tag[TAG_ROOT];

  reg [ROOT_W-1:0] thr_r0_q;

  always @(posedge clk) begin
    if (thr_root_out) begin
      thr_r0_q <= thr_sqrt_root;
    end
  end

  // ==========================================================================
  // Segment sigma and threshold
  // ==========================================================================
  // The root of P enters the square root seven cycles before the first ratio
  // can leave the divider, so r0 is in place before any segment needs it.
  wire [2*ROOT_W+1:0] thr_sig_prod;

  mdt_mul2 #(
      .A_W(ROOT_W + 1),
      .B_W(ROOT_W + 1)
  ) u_sig_mul (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, thr_r0_q}),
      .mul_b ({1'b0, thr_sqrt_root}),
      .mul_p (thr_sig_prod)
  );

  // Valid, segment and factor along the two multiplier stages
  reg [1:0] thr_m1_valid;
  reg [SEG_W-1:0] thr_m1_seg[0:1];
  reg [ROOT_W-1:0] thr_m1_f[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_m1_valid <= 2'b00;
    end else begin
      thr_m1_valid <= {thr_m1_valid[0], thr_seg_out};
    end
  end

  always @(posedge clk) begin
    thr_m1_seg[0] <= thr_sqrt_tag[SEG_W-1:0];
    thr_m1_f[0]   <= thr_sqrt_root;
    thr_m1_seg[1] <= thr_m1_seg[0];
    thr_m1_f[1]   <= thr_m1_f[0];
  end

  // sigma = sat28u(prod * 2^y)
  localparam SIG_EXT_W = 2 * ROOT_W + SIGMA_UP;
  wire [SIG_EXT_W-1:0] thr_prod_ext = {
    {(SIG_EXT_W - 2 * ROOT_W) {1'b0}}, thr_sig_prod[2*ROOT_W-1:0]
  };
  wire [SHIFT_W-1:0] thr_shift_neg = -thr_shift_q;
  wire [SIG_EXT_W-1:0] thr_sig_scaled = thr_shift_q[SHIFT_W-1] ? (thr_prod_ext >> thr_shift_neg)
                                                               : (thr_prod_ext << thr_shift_q);
  wire thr_sig_over = |thr_sig_scaled[SIG_EXT_W-1:SIGMA_W];
  wire [SIGMA_W-1:0] thr_sigma = thr_sig_over ? {SIGMA_W{1'b1}} : thr_sig_scaled[SIGMA_W-1:0];

  reg thr_s2_valid;
  reg [SEG_W-1:0] thr_s2_seg;
  reg [ROOT_W-1:0] thr_s2_f;
  reg [SIGMA_W-1:0] thr_s2_sigma;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_s2_valid <= 1'b0;
    end else begin
      thr_s2_valid <= thr_m1_valid[1];
    end
  end

  always @(posedge clk) begin
    thr_s2_seg   <= thr_m1_seg[1];
    thr_s2_f     <= thr_m1_f[1];
    thr_s2_sigma <= thr_sigma;
  end

  // k sigma
  wire [MDT_PKK_W+SIGMA_W+1:0] thr_ksig_prod;

  mdt_mul2 #(
      .A_W(MDT_PKK_W + 1),
      .B_W(SIGMA_W + 1)
  ) u_k_mul (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, thr_k}),
      .mul_b ({1'b0, thr_s2_sigma}),
      .mul_p (thr_ksig_prod)
  );

  reg [1:0] thr_m2_valid;
  reg [SEG_W-1:0] thr_m2_seg[0:1];
  reg [ROOT_W-1:0] thr_m2_f[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_m2_valid <= 2'b00;
    end else begin
      thr_m2_valid <= {thr_m2_valid[0], thr_s2_valid};
    end
  end

  always @(posedge clk) begin
    thr_m2_seg[0] <= thr_s2_seg;
    thr_m2_f[0]   <= thr_s2_f;
    thr_m2_seg[1] <= thr_m2_seg[0];
    thr_m2_f[1]   <= thr_m2_f[0];
  end

  // T' = sat18((mean + (K sigma >> 4)) >> 8), then the floor
  localparam KSIG_W = MDT_PKK_W + SIGMA_W - 4;
  localparam SUM_W = KSIG_W + 2;
  wire signed [SUM_W-1:0] thr_ksig = {2'b00, thr_ksig_prod[MDT_PKK_W+SIGMA_W-1:4]};
  wire signed [SUM_W-1:0] thr_sum = {{(SUM_W - MEAN_W) {thr_mean_q[MEAN_W-1]}}, thr_mean_q} + thr_ksig;
  wire signed [SUM_W-9:0] thr_sum_int = thr_sum[SUM_W-1:8];
  wire thr_t_high = (thr_sum_int[SUM_W-9:THR_W-1] != {(SUM_W - 8 - THR_W + 1) {1'b0}});
  wire thr_t_low = (thr_sum_int[SUM_W-9:THR_W-1] != {(SUM_W - 8 - THR_W + 1) {1'b1}});
  wire signed [THR_W-1:0] thr_t_sigma = !thr_sum_int[SUM_W-9] && thr_t_high ? THR_MAX
                                      : thr_sum_int[SUM_W-9] && thr_t_low ? THR_MIN
                                      : thr_sum_int[THR_W-1:0];

  wire [FLOOR_W-9:0] thr_floor_int = thr_floor_q[FLOOR_W-1:8];
  wire signed [THR_W-1:0] thr_floor_thr = (|thr_floor_int[FLOOR_W-9:THR_W-1]) ? THR_MAX
                                        : {1'b0, thr_floor_int[THR_W-2:0]};
  wire thr_floor_on = (thr_pmin != {MDT_PKMIN_W{1'b0}});
  wire [THR_W-1:0] thr_t = (thr_floor_on && (thr_floor_thr > thr_t_sigma)) ? thr_floor_thr
                                                                            : thr_t_sigma;

  reg [ENTRY_W-1:0] thr_write_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_write_q <= 1'b0;
    end else begin
      thr_write_q <= thr_m2_valid[1];
    end
  end

  always @(posedge clk) begin
    thr_write_seg_q  <= thr_m2_seg[1];
    thr_write_data_q <= {thr_t, thr_m2_f[1]};
  end

  // ==========================================================================
  // Table, two banks of 16 segments
  // ==========================================================================
  mdt_ram_2p #(
      .DEPTH(2 * SEGMENTS),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .ram_wr_en  (thr_write_q),
      .ram_wr_addr({thr_bank, thr_write_seg_q}),
      .ram_wr_data(thr_write_data_q),
      .ram_rd_en  (pk_thr_rd_en),
      .ram_rd_addr(pk_thr_rd_addr),
      .ram_rd_data(thr_rd_data)
  );

  // ==========================================================================
  // Channel terms per bank
  // ==========================================================================
  wire [MDT_TLEN_W-1:0] thr_win_len = thr_coded ? thr_tlen : MDT_TAPS;
  wire [MDT_TLEN_W-1:0] thr_win_eff = (thr_win_len == {MDT_TLEN_W{1'b0}}) ? {{(MDT_TLEN_W - 1) {1'b0}}, 1'b1}
                                                                          : thr_win_len;
  wire [FLAGS_W-1:0] thr_head_flags;

  assign thr_head_flags[FLAG_DEAD]  = thr_pil_head[MDT_PINFO_DEAD];
  assign thr_head_flags[FLAG_CLAMP] = thr_pil_head[MDT_PINFO_CLAMP];
  assign thr_head_flags[FLAG_NOBG]  = thr_pil_head[MDT_PINFO_NOBG];
  assign thr_head_flags[FLAG_HSAT]  = thr_pil_head[MDT_PINFO_HSAT];

  always @(posedge clk) begin
    if (thr_start) begin
      thr_win[thr_bank*WIN_W+:WIN_W] <= thr_win_eff;
      thr_len[thr_bank*WIN_W+:WIN_W] <= thr_tlen;
      thr_first_dead[thr_bank*MDT_BIN_W+:MDT_BIN_W] <= thr_pil_head[MDT_PINFO_DEAD_LSB+:MDT_BIN_W];
      thr_flags[thr_bank*FLAGS_W+:FLAGS_W] <= thr_head_flags;
      thr_chan[thr_bank*MDT_CHAN_W+:MDT_CHAN_W] <= thr_pil_head[MDT_PINFO_CHAN_LSB+:MDT_CHAN_W];
    end
    if (thr_busy && thr_step == STEP_PRODUCTS) begin
      thr_gain[thr_bank*MDT_GAIN_W+:MDT_GAIN_W] <= thr_exp_q;
    end
    if (thr_busy && thr_step == STEP_ROOT) begin
      thr_mean[thr_bank*MEAN_W+:MEAN_W]    <= thr_mean_q;
      thr_floor[thr_bank*FLOOR_W+:FLOOR_W] <= thr_floor_q;
    end
    if (thr_busy && thr_step == STEP_ROOT + 1) begin
      thr_shift[thr_bank*SHIFT_W+:SHIFT_W] <= thr_shift_q;
    end
    if (thr_root_out) begin
      thr_root[thr_bank*ROOT_W+:ROOT_W] <= thr_sqrt_root;
    end
  end

endmodule
