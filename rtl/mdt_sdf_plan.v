// ============================================================================
// mdt_sdf_plan.v : per-job scaling plan and gain engine
// ============================================================================

module mdt_sdf_plan (
    clk,
    rst_n,
    plan_start,
    plan_tag,
    plan_job,
    plan_coded,
    plan_auto,
    plan_size,
    plan_scale,
    plan_fwd_cfg,
    plan_inv_cfg,
    plan_xshift_cfg,
    plan_fin_start,
    plan_fin_tag,
    plan_fin_peak,
    plan_fwd_wr,
    plan_fwd_tag,
    plan_fwd_mask,
    plan_fwd_late,
    plan_rest_wr,
    plan_rest_tag,
    plan_rest_shift,
    plan_rest_mask,
    plan_shift_wr,
    plan_shift_tag,
    plan_shift,
    plan_inv_wr,
    plan_inv_tag,
    plan_inv_mask,
    plan_gain_valid,
    plan_gain
);

  `include "mdt_defs.vh"

  parameter STAGES = MDT_STAGES;

  localparam NW = STAGES;
  localparam TAG_W = 3;
  localparam EXP_W = 6;
  localparam SHIFT_W = 6;
  localparam SUM_W = MDT_XS_SUM_W;
  localparam MAX_W = MDT_XS_MAX_W;
  localparam SH_W = MDT_XS_TSHIFT_W;
  localparam PROD_W = SUM_W + SUM_W;
  localparam CROSS_W = SUM_W + MAX_W;
  localparam WIDE_W = 76;
  localparam MUL_STEPS = SUM_W;
  localparam EXP_BASE = 17;
  localparam LOG_W = 8;
  localparam PEAK_W = MDT_DATA_W + 1;
  localparam RATIO_W = 20;
  localparam REM_W = 48;
  localparam REC_W = 3 * EXP_W + 4 + 3 * LOG_W + RATIO_W + 3;
  localparam [EXP_W-1:0] AUTO_OFF_TSHIFT = 2;
  localparam [WIDE_W-1:0] LIM_WIDE = MDT_SCALE_LIM;

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FWD = 3'd1;
  localparam [2:0] ST_TPL = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_SEARCH = 3'd4;
  localparam [2:0] ST_RATIO = 3'd5;
  localparam [2:0] ST_PUSH = 3'd6;

  localparam [1:0] FIND_PROD = 2'd0;
  localparam [1:0] FIND_CROSS = 2'd1;
  localparam [1:0] FIND_SUM = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire plan_start;
  input wire [TAG_W-1:0] plan_tag;
  input wire [1:0] plan_job;
  input wire plan_coded;
  input wire plan_auto;
  input wire [MDT_SIZE_W-1:0] plan_size;
  input wire [MDT_XS_W-1:0] plan_scale;
  input wire [NW-1:0] plan_fwd_cfg;
  input wire [NW-1:0] plan_inv_cfg;
  input wire [MDT_XSHIFT_W-1:0] plan_xshift_cfg;
  input wire plan_fin_start;
  input wire [TAG_W-1:0] plan_fin_tag;
  input wire [PEAK_W-1:0] plan_fin_peak;
  output reg plan_fwd_wr;
  output wire [TAG_W-1:0] plan_fwd_tag;
  output wire [NW-1:0] plan_fwd_mask;
  output wire plan_fwd_late;
  output reg plan_rest_wr;
  output reg [TAG_W-1:0] plan_rest_tag;
  output reg [SHIFT_W-1:0] plan_rest_shift;
  output reg [NW-1:0] plan_rest_mask;
  output reg plan_shift_wr;
  output reg [TAG_W-1:0] plan_shift_tag;
  output reg [SHIFT_W-1:0] plan_shift;
  output reg plan_inv_wr;
  output reg [TAG_W-1:0] plan_inv_tag;
  output reg [NW-1:0] plan_inv_mask;
  output reg plan_gain_valid;
  output reg [MDT_GAIN_W-1:0] plan_gain;

  // --------------------------------------------------------------------------
  // Job decode
  // --------------------------------------------------------------------------
  wire [3:0] start_log = 4'd8 + {2'b00, plan_size};
  wire [NW-1:0] active_bits = ~({NW{1'b1}} << start_log);
  wire start_data = (plan_job == MDT_JOB_DATA);
  wire start_tpl = (plan_job == MDT_JOB_TPL);
  wire start_scaled = plan_coded & (start_data | start_tpl);
  wire [NW-1:0] off_fwd = plan_fwd_cfg & active_bits;
  wire [NW-1:0] off_inv = plan_inv_cfg & active_bits;
  wire [SUM_W-1:0] start_sum = plan_scale[MDT_XS_SUM_LSB+:SUM_W];
  wire [MAX_W-1:0] start_max = plan_scale[MDT_XS_MAX_LSB+:MAX_W];

  function [EXP_W-1:0] count_bits;
    input [NW-1:0] mask;
    integer b;
    begin
      count_bits = {EXP_W{1'b0}};
      for (b = 0; b < NW; b = b + 1) count_bits = count_bits + {{(EXP_W - 1) {1'b0}}, mask[b]};
    end
  endfunction

  wire [EXP_W-1:0] off_fwd_count = count_bits(off_fwd);
  wire [EXP_W-1:0] off_inv_count = count_bits(off_inv);

  // AUTO clear: g = n - 2 F - CFG_SCALE_XSP - I, a two's complement difference
  wire [MDT_GAIN_W-1:0] off_gain = {4'd0, start_log} - {1'd0, off_fwd_count, 1'b0} -
      {3'd0, plan_xshift_cfg} - {2'd0, off_inv_count};
  wire [SHIFT_W-1:0] off_shift = {1'b0, plan_xshift_cfg} + 6'd2;

  // --------------------------------------------------------------------------
  // Engine registers
  // --------------------------------------------------------------------------
  reg [2:0] state_q;
  reg [TAG_W-1:0] tag_q;
  reg is_data_q;
  reg [3:0] log_q;
  reg [SUM_W-1:0] sum_q;
  reg [MAX_W-1:0] max_q;
  reg [SH_W-1:0] tshift_q;

  // stored template values
  reg [SUM_W-1:0] tpl_sum_q;
  reg [MAX_W-1:0] tpl_max_q;
  reg [EXP_W-1:0] tpl_shift_q;
  reg [EXP_W-1:0] tpl_exp_q;

  reg [WIDE_W-1:0] lim_q;
  reg [WIDE_W-1:0] lhs_q;
  reg [WIDE_W-1:0] alt_q;
  reg [EXP_W-1:0] exp_q;
  reg [EXP_W-1:0] fwd_exp_q;
  reg [3:0] step_q;
  reg raised_q;
  reg [NW-1:0] fwd_mask_q;
  reg late_q;

  // least T with x <= LIM 2^T, counted from -17 on x 2^17
  reg [1:0] find_q;
  reg signed [LOG_W-1:0] log_run_q;
  reg signed [LOG_W-1:0] log_prod_q;
  reg signed [LOG_W-1:0] log_cross_q;
  reg signed [LOG_W-1:0] log_sum_q;

  // floor(LIM 2^(Ts + 19) / S), one quotient bit a cycle
  reg [REM_W-1:0] rem_q;
  reg [REM_W-1:0] div_q;
  reg [RATIO_W-1:0] ratio_q;
  reg [4:0] div_left_q;

  // P1 = S S_t, S M_t and M S_t by shift and add
  reg [PROD_W-1:0] prod_q;
  reg [CROSS_W-1:0] cross_a_q;
  reg [CROSS_W-1:0] cross_b_q;
  reg [PROD_W-1:0] sum_sh_q;
  reg [CROSS_W-1:0] max_sh_q;
  reg [SUM_W-1:0] tsum_bits_q;
  reg [MAX_W-1:0] tmax_bits_q;
  reg [4:0] mul_left_q;

  wire mul_busy = (mul_left_q != 5'd0);
  wire [CROSS_W-1:0] cross_min = (cross_a_q < cross_b_q) ? cross_a_q : cross_b_q;
  wire fits = (lhs_q <= lim_q) | (alt_q <= lim_q);
  wire search_fits = (lhs_q <= lim_q);
  wire [REM_W-1:0] rem_left = rem_q - div_q;
  wire rem_take = (rem_q >= div_q);

  // early record of a data job with AUTO set, completed when its first
  // sample leaves mdt_ffw
  reg [REC_W-1:0] rec_q[0:1];
  reg [1:0] rec_count_q;
  reg rec_head_q;
  wire [REC_W-1:0] rec_push = {
    fwd_exp_q,
    tpl_exp_q,
    tpl_shift_q,
    log_q,
    log_prod_q,
    log_cross_q,
    log_sum_q,
    ratio_q,
    (prod_q == {PROD_W{1'b0}}),
    (cross_min == {CROSS_W{1'b0}}),
    (sum_q == {SUM_W{1'b0}})
  };
  wire rec_pop = plan_fin_start;
  wire rec_tail = rec_head_q ^ rec_count_q[0];

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      tag_q       <= {TAG_W{1'b0}};
      is_data_q   <= 1'b0;
      log_q       <= 4'd8;
      sum_q       <= {SUM_W{1'b0}};
      max_q       <= {MAX_W{1'b0}};
      tshift_q    <= {SH_W{1'b0}};
      tpl_sum_q   <= {SUM_W{1'b0}};
      tpl_max_q   <= {MAX_W{1'b0}};
      tpl_shift_q <= {EXP_W{1'b0}};
      tpl_exp_q   <= {EXP_W{1'b0}};
      lim_q       <= {WIDE_W{1'b0}};
      lhs_q       <= {WIDE_W{1'b0}};
      alt_q       <= {WIDE_W{1'b0}};
      exp_q       <= {EXP_W{1'b0}};
      fwd_exp_q   <= {EXP_W{1'b0}};
      step_q      <= 4'd0;
      raised_q    <= 1'b0;
      fwd_mask_q  <= {NW{1'b0}};
      late_q      <= 1'b0;
      find_q      <= FIND_PROD;
      log_run_q   <= {LOG_W{1'b0}};
      log_prod_q  <= {LOG_W{1'b0}};
      log_cross_q <= {LOG_W{1'b0}};
      log_sum_q   <= {LOG_W{1'b0}};
      rem_q       <= {REM_W{1'b0}};
      div_q       <= {REM_W{1'b0}};
      ratio_q     <= {RATIO_W{1'b0}};
      div_left_q  <= 5'd0;
      prod_q      <= {PROD_W{1'b0}};
      cross_a_q   <= {CROSS_W{1'b0}};
      cross_b_q   <= {CROSS_W{1'b0}};
      sum_sh_q    <= {PROD_W{1'b0}};
      max_sh_q    <= {CROSS_W{1'b0}};
      tsum_bits_q <= {SUM_W{1'b0}};
      tmax_bits_q <= {MAX_W{1'b0}};
      mul_left_q  <= 5'd0;
      plan_fwd_wr <= 1'b0;
    end else begin
      plan_fwd_wr <= 1'b0;

      // products
      if (mul_busy) begin
        if (tsum_bits_q[0]) begin
          prod_q    <= prod_q + sum_sh_q;
          cross_b_q <= cross_b_q + max_sh_q;
        end
        if (tmax_bits_q[0]) cross_a_q <= cross_a_q + sum_sh_q[CROSS_W-1:0];
        sum_sh_q    <= sum_sh_q << 1;
        max_sh_q    <= max_sh_q << 1;
        tsum_bits_q <= tsum_bits_q >> 1;
        tmax_bits_q <= tmax_bits_q >> 1;
        mul_left_q  <= mul_left_q - 5'd1;
      end

      case (state_q)
        ST_IDLE: begin
          if (plan_start) begin
            tag_q     <= plan_tag;
            is_data_q <= start_data;
            log_q     <= start_log;
            sum_q     <= start_sum;
            max_q     <= start_max;
            tshift_q  <= plan_scale[MDT_XS_TSHIFT_LSB+:SH_W];
            late_q    <= 1'b0;
            if (!start_scaled) begin
              fwd_mask_q  <= {NW{1'b0}};
              plan_fwd_wr <= 1'b1;
            end else if (!plan_auto) begin
              fwd_mask_q  <= off_fwd;
              plan_fwd_wr <= 1'b1;
              if (start_tpl) begin
                tpl_sum_q   <= start_sum;
                tpl_max_q   <= start_max;
                tpl_shift_q <= AUTO_OFF_TSHIFT;
                tpl_exp_q   <= off_fwd_count;
              end
            end else begin
              state_q    <= ST_FWD;
              lim_q      <= LIM_WIDE;
              lhs_q      <= {{(WIDE_W - SUM_W) {1'b0}}, start_sum};
              alt_q      <= {{(WIDE_W - MAX_W - 1) {1'b0}}, start_max, 1'b0};
              exp_q      <= {EXP_W{1'b0}};
              step_q     <= 4'd1;
              raised_q   <= 1'b0;
              fwd_mask_q <= {NW{1'b0}};
              if (start_data) begin
                prod_q      <= {PROD_W{1'b0}};
                cross_a_q   <= {CROSS_W{1'b0}};
                cross_b_q   <= {CROSS_W{1'b0}};
                sum_sh_q    <= {{(PROD_W - SUM_W) {1'b0}}, start_sum};
                max_sh_q    <= {{(CROSS_W - MAX_W) {1'b0}}, start_max};
                tsum_bits_q <= tpl_sum_q;
                tmax_bits_q <= tpl_max_q;
                mul_left_q  <= MUL_STEPS[4:0];
              end
            end
          end
        end

        // H_i: least H with min(S, M 2^i) <= LIM 2^H
        ST_FWD: begin
          if (fits) begin
            fwd_mask_q <= {fwd_mask_q[NW-2:0], raised_q};
            raised_q   <= 1'b0;
            if (step_q == log_q) begin
              fwd_exp_q   <= exp_q;
              late_q      <= is_data_q;
              plan_fwd_wr <= 1'b1;
              state_q     <= is_data_q ? ST_WAIT : ST_TPL;
            end else begin
              step_q <= step_q + 4'd1;
              alt_q  <= alt_q << 1;
            end
          end else begin
            exp_q    <= exp_q + 1'b1;
            lim_q    <= lim_q << 1;
            raised_q <= 1'b1;
          end
        end

        ST_TPL: begin
          tpl_sum_q   <= sum_q;
          tpl_max_q   <= max_q;
          tpl_shift_q <= {{(EXP_W - SH_W) {1'b0}}, tshift_q};
          tpl_exp_q   <= fwd_exp_q;
          state_q     <= ST_IDLE;
        end

        // once the products are in, the three exponents one after another
        ST_WAIT: begin
          if (!mul_busy) begin
            state_q   <= ST_SEARCH;
            find_q    <= FIND_PROD;
            lim_q     <= LIM_WIDE;
            lhs_q     <= {{(WIDE_W - PROD_W - EXP_BASE) {1'b0}}, prod_q, {EXP_BASE{1'b0}}};
            log_run_q <= -$signed(EXP_BASE[LOG_W-1:0]);
          end
        end

        ST_SEARCH: begin
          if (search_fits) begin
            lim_q     <= LIM_WIDE;
            log_run_q <= -$signed(EXP_BASE[LOG_W-1:0]);
            case (find_q)
              FIND_PROD: begin
                log_prod_q <= log_run_q;
                find_q     <= FIND_CROSS;
                lhs_q      <= {{(WIDE_W - CROSS_W - EXP_BASE) {1'b0}}, cross_min, {EXP_BASE{1'b0}}};
              end
              FIND_CROSS: begin
                log_cross_q <= log_run_q;
                find_q      <= FIND_SUM;
                lhs_q       <= {{(WIDE_W - SUM_W - EXP_BASE) {1'b0}}, sum_q, {EXP_BASE{1'b0}}};
              end
              default: begin
                // LIM 2^(Ts + 17) is in lim_q; the dividend is LIM 2^(Ts + 19)
                log_sum_q <= log_run_q;
                state_q <= ST_RATIO;
                rem_q <= {lim_q[REM_W-3:0], 2'b00};
                div_q <= {{(REM_W - SUM_W - RATIO_W + 1) {1'b0}}, sum_q, {(RATIO_W - 1) {1'b0}}};
                ratio_q <= {RATIO_W{1'b0}};
                div_left_q <= RATIO_W[4:0];
              end
            endcase
          end else begin
            lim_q     <= lim_q << 1;
            log_run_q <= log_run_q + 1'b1;
          end
        end

        ST_RATIO: begin
          if (div_left_q == 5'd0) state_q <= ST_PUSH;
          else begin
            if (rem_take) rem_q <= rem_left;
            ratio_q    <= {ratio_q[RATIO_W-2:0], rem_take};
            div_q      <= div_q >> 1;
            div_left_q <= div_left_q - 5'd1;
          end
        end

        ST_PUSH: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Early records, two deep, in job order
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_count_q <= 2'd0;
      rec_head_q  <= 1'b0;
    end else begin
      if (rec_pop) rec_head_q <= ~rec_head_q;
      rec_count_q <= rec_count_q + {1'b0, state_q == ST_PUSH} - {1'b0, rec_pop};
    end
  end

  always @(posedge clk) begin
    if (state_q == ST_PUSH) rec_q[rec_tail] <= rec_push;
  end

  // --------------------------------------------------------------------------
  // Completion when the first sample leaves mdt_ffw
  // --------------------------------------------------------------------------
  // c1: the head record and the bit length of T_pk
  reg c1_valid;
  reg [TAG_W-1:0] c1_tag;
  reg [REC_W-1:0] c1_rec;
  reg [PEAK_W-1:0] c1_peak;
  reg [4:0] c1_peak_len;

  function [4:0] bit_length;
    input [PEAK_W-1:0] value;
    integer b;
    begin
      bit_length = 5'd0;
      for (b = 0; b < PEAK_W; b = b + 1) if (value[b]) bit_length = b[4:0] + 5'd1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c1_valid <= 1'b0;
    else c1_valid <= plan_fin_start;
  end

  always @(posedge clk) begin
    if (plan_fin_start) begin
      c1_tag      <= plan_fin_tag;
      c1_rec      <= rec_q[rec_head_q];
      c1_peak     <= plan_fin_peak;
      c1_peak_len <= bit_length(plan_fin_peak);
    end
  end

  wire [EXP_W-1:0] c1_hx = c1_rec[REC_W-1-:EXP_W];
  wire [EXP_W-1:0] c1_ht = c1_rec[REC_W-EXP_W-1-:EXP_W];
  wire [EXP_W-1:0] c1_et = c1_rec[REC_W-2*EXP_W-1-:EXP_W];
  wire [3:0] c1_log = c1_rec[REC_W-3*EXP_W-1-:4];
  wire signed [LOG_W-1:0] c1_log_prod = c1_rec[3+RATIO_W+3*LOG_W-1-:LOG_W];
  wire signed [LOG_W-1:0] c1_log_cross = c1_rec[3+RATIO_W+2*LOG_W-1-:LOG_W];
  wire signed [LOG_W-1:0] c1_log_sum = c1_rec[3+RATIO_W+LOG_W-1-:LOG_W];
  wire [RATIO_W-1:0] c1_ratio = c1_rec[3+RATIO_W-1-:RATIO_W];
  wire c1_prod_zero = c1_rec[2];
  wire c1_cross_zero = c1_rec[1];
  wire c1_sum_zero = c1_rec[0];

  // T'(S T_pk) is Ts + len - 1 when T_pk <= floor(LIM 2^(Ts + len - 1) / S)
  wire [RATIO_W-1:0] c1_limit = c1_ratio >> (5'd20 - c1_peak_len);
  wire c1_low = ({{(RATIO_W - PEAK_W) {1'b0}}, c1_peak} <= c1_limit);
  wire signed [LOG_W-1:0] c1_log_peak = c1_log_sum + $signed(
      {3'd0, c1_peak_len}
  ) - (c1_low ? 8'sd1 : 8'sd0);
  wire signed [LOG_W-1:0] c1_log_scaled = c1_log_peak + $signed({2'd0, c1_ht});
  wire c1_zero = c1_prod_zero | c1_sum_zero | (c1_peak == {PEAK_W{1'b0}});

  // c2: T'(P), s and the base exponent
  reg c2_valid;
  reg [TAG_W-1:0] c2_tag;
  reg c2_zero, c2_cross_zero;
  reg signed [LOG_W-1:0] c2_log_p, c2_log_nc;
  reg [EXP_W-1:0] c2_hx, c2_ht, c2_et;
  reg [3:0] c2_log;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c2_valid <= 1'b0;
    else c2_valid <= c1_valid;
  end

  always @(posedge clk) begin
    if (c1_valid) begin
      c2_tag        <= c1_tag;
      c2_zero       <= c1_zero;
      c2_cross_zero <= c1_cross_zero;
      c2_log_p      <= (c1_log_scaled < c1_log_prod) ? c1_log_scaled : c1_log_prod;
      c2_log_nc     <= c1_log_cross + $signed({4'd0, c1_log});
      c2_hx         <= c1_hx;
      c2_ht         <= c1_ht;
      c2_et         <= c1_et;
      c2_log        <= c1_log;
    end
  end

  wire signed [LOG_W-1:0] c2_fwd = $signed({2'd0, c2_hx}) + $signed({2'd0, c2_ht});
  wire signed [LOG_W-1:0] c2_over = c2_log_p - c2_fwd;
  wire [SHIFT_W-1:0] c2_shift = (c2_zero | c2_over[LOG_W-1]) ? {SHIFT_W{1'b0}} :
      c2_over[SHIFT_W-1:0];

  // c3: HI_i = max(0, min(T'(NC), T'(P) + i) - T) for every i
  reg c3_valid;
  reg [TAG_W-1:0] c3_tag;
  reg [NW-1:0] c3_mask;
  reg [EXP_W-1:0] c3_top;
  reg [MDT_GAIN_W-1:0] c3_gain_part;

  reg [NW-1:0] inv_mask_c2;
  reg [EXP_W-1:0] inv_top_c2;
  reg signed [LOG_W-1:0] inv_now, inv_prev, inv_bound;
  integer i;

  wire signed [LOG_W-1:0] c2_base = c2_fwd + $signed({2'd0, c2_shift});

  always @(*) begin
    inv_mask_c2 = {NW{1'b0}};
    inv_prev = {LOG_W{1'b0}};
    inv_top_c2 = {EXP_W{1'b0}};
    for (i = 1; i <= NW; i = i + 1) begin
      inv_bound = c2_log_p + i[LOG_W-1:0];
      if (c2_log_nc < inv_bound) inv_bound = c2_log_nc;
      inv_now = inv_bound - c2_base;
      if (inv_now[LOG_W-1] | c2_zero | c2_cross_zero) inv_now = {LOG_W{1'b0}};
      if (i <= c2_log) begin
        if (inv_now > inv_prev) inv_mask_c2[i-1] = 1'b1;
        inv_prev   = inv_now;
        inv_top_c2 = inv_now[EXP_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c3_valid <= 1'b0;
    else c3_valid <= c2_valid;
  end

  // g = n + e_t - H_t - H_x - s - HI_n
  always @(posedge clk) begin
    if (c2_valid) begin
      c3_tag <= c2_tag;
      c3_mask <= inv_mask_c2;
      c3_top <= inv_top_c2;
      c3_gain_part <= {4'd0, c2_log} + {2'd0, c2_et} - {2'd0, c2_ht} - {2'd0, c2_hx} -
          {2'd0, c2_shift};
    end
  end

  // --------------------------------------------------------------------------
  // Plan writes and the gain
  // --------------------------------------------------------------------------
  // Every job but a data job with AUTO writes its shift and inverse mask at
  // the start; a data job with AUTO writes its shift from c2 and its inverse
  // mask and gain from c3. A start gain that meets a completion gain, which
  // belongs to an older job, follows it one cycle later.
  wire start_now = (state_q == ST_IDLE) & plan_start & ~(start_scaled & plan_auto & start_data);
  reg gain_hold_q;
  reg [MDT_GAIN_W-1:0] gain_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_rest_wr    <= 1'b0;
      plan_rest_tag   <= {TAG_W{1'b0}};
      plan_rest_shift <= {SHIFT_W{1'b0}};
      plan_rest_mask  <= {NW{1'b0}};
      plan_shift_wr   <= 1'b0;
      plan_shift_tag  <= {TAG_W{1'b0}};
      plan_shift      <= {SHIFT_W{1'b0}};
      plan_inv_wr     <= 1'b0;
      plan_inv_tag    <= {TAG_W{1'b0}};
      plan_inv_mask   <= {NW{1'b0}};
      plan_gain_valid <= 1'b0;
      plan_gain       <= {MDT_GAIN_W{1'b0}};
      gain_hold_q     <= 1'b0;
      gain_held_q     <= {MDT_GAIN_W{1'b0}};
    end else begin
      plan_rest_wr    <= start_now;
      plan_shift_wr   <= c2_valid;
      plan_inv_wr     <= c3_valid;
      plan_gain_valid <= c3_valid | gain_hold_q | (start_now & start_data);
      if (start_now) begin
        plan_rest_tag   <= plan_tag;
        plan_rest_shift <= (start_scaled & start_data) ? off_shift : {SHIFT_W{1'b0}};
        plan_rest_mask  <= (start_scaled & start_data) ? off_inv : {NW{1'b0}};
      end
      if (c2_valid) begin
        plan_shift_tag <= c2_tag;
        plan_shift     <= c2_shift;
      end
      if (c3_valid) begin
        plan_inv_tag  <= c3_tag;
        plan_inv_mask <= c3_mask;
      end

      if (c3_valid) plan_gain <= c3_gain_part - {2'd0, c3_top};
      else if (gain_hold_q) plan_gain <= gain_held_q;
      else plan_gain <= start_scaled ? off_gain : {MDT_GAIN_W{1'b0}};
      gain_hold_q <= start_now & start_data & (c3_valid | gain_hold_q);
      if (start_now) gain_held_q <= start_scaled ? off_gain : {MDT_GAIN_W{1'b0}};
    end
  end

  assign plan_fwd_tag  = tag_q;
  assign plan_fwd_mask = fwd_mask_q;
  assign plan_fwd_late = late_q;

endmodule
