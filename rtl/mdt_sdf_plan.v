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
  wire [3:0] plan_start_log = 4'd8 + {2'b00, plan_size};
  wire [NW-1:0] plan_active_bits = ~({NW{1'b1}} << plan_start_log);
  wire plan_start_data = (plan_job == MDT_JOB_DATA);
  wire plan_start_tpl = (plan_job == MDT_JOB_TPL);
  wire plan_start_scaled = plan_coded & (plan_start_data | plan_start_tpl);
  wire [NW-1:0] plan_off_fwd = plan_fwd_cfg & plan_active_bits;
  wire [NW-1:0] plan_off_inv = plan_inv_cfg & plan_active_bits;
  wire [SUM_W-1:0] plan_start_sum = plan_scale[MDT_XS_SUM_LSB+:SUM_W];
  wire [MAX_W-1:0] plan_start_max = plan_scale[MDT_XS_MAX_LSB+:MAX_W];

  function [EXP_W-1:0] count_bits;
    input [NW-1:0] mask;
    integer b;
    begin
      count_bits = {EXP_W{1'b0}};
      for (b = 0; b < NW; b = b + 1) count_bits = count_bits + {{(EXP_W - 1) {1'b0}}, mask[b]};
    end
  endfunction

  wire [EXP_W-1:0] plan_off_fwd_count = count_bits(plan_off_fwd);
  wire [EXP_W-1:0] plan_off_inv_count = count_bits(plan_off_inv);

  // AUTO clear: g = n - 2 F - CFG_SCALE_XSP - I, a two's complement difference
  wire [MDT_GAIN_W-1:0] plan_off_gain = {4'd0, plan_start_log} - {1'd0, plan_off_fwd_count, 1'b0} -
      {3'd0, plan_xshift_cfg} - {2'd0, plan_off_inv_count};
  wire [SHIFT_W-1:0] plan_off_shift = {1'b0, plan_xshift_cfg} + 6'd2;

  // --------------------------------------------------------------------------
  // Engine registers
  // --------------------------------------------------------------------------
  reg [2:0] plan_state_q;
  reg [TAG_W-1:0] plan_tag_q;
  reg plan_is_data_q;
  reg [3:0] plan_log_q;
  reg [SUM_W-1:0] plan_sum_q;
  reg [MAX_W-1:0] plan_max_q;
  reg [SH_W-1:0] plan_tshift_q;

  // stored template values
  reg [SUM_W-1:0] plan_tpl_sum_q;
  reg [MAX_W-1:0] plan_tpl_max_q;
  reg [EXP_W-1:0] plan_tpl_shift_q;
  reg [EXP_W-1:0] plan_tpl_exp_q;

  reg [WIDE_W-1:0] plan_lim_q;
  reg [WIDE_W-1:0] plan_lhs_q;
  reg [WIDE_W-1:0] plan_alt_q;
  reg [EXP_W-1:0] plan_exp_q;
  reg [EXP_W-1:0] plan_fwd_exp_q;
  reg [3:0] plan_step_q;
  reg plan_raised_q;
  reg [NW-1:0] plan_fwd_mask_q;
  reg plan_late_q;

  // least T with x <= LIM 2^T, counted from -17 on x 2^17
  reg [1:0] plan_find_q;
  reg signed [LOG_W-1:0] plan_log_run_q;
  reg signed [LOG_W-1:0] plan_log_prod_q;
  reg signed [LOG_W-1:0] plan_log_cross_q;
  reg signed [LOG_W-1:0] plan_log_sum_q;

  // floor(LIM 2^(Ts + 19) / S), one quotient bit a cycle
  reg [REM_W-1:0] plan_rem_q;
  reg [REM_W-1:0] plan_div_q;
  reg [RATIO_W-1:0] plan_ratio_q;
  reg [4:0] plan_div_left_q;

  // P1 = S S_t, S M_t and M S_t by shift and add
  reg [PROD_W-1:0] plan_prod_q;
  reg [CROSS_W-1:0] plan_cross_a_q;
  reg [CROSS_W-1:0] plan_cross_b_q;
  reg [PROD_W-1:0] plan_sum_sh_q;
  reg [CROSS_W-1:0] plan_max_sh_q;
  reg [SUM_W-1:0] plan_tsum_bits_q;
  reg [MAX_W-1:0] plan_tmax_bits_q;
  reg [4:0] plan_mul_left_q;

  wire plan_mul_busy = (plan_mul_left_q != 5'd0);
  wire [CROSS_W-1:0] plan_cross_min = (plan_cross_a_q < plan_cross_b_q) ? plan_cross_a_q : plan_cross_b_q;
  wire plan_fits = (plan_lhs_q <= plan_lim_q) | (plan_alt_q <= plan_lim_q);
  wire plan_search_fits = (plan_lhs_q <= plan_lim_q);
  wire [REM_W-1:0] plan_rem_left = plan_rem_q - plan_div_q;
  wire plan_rem_take = (plan_rem_q >= plan_div_q);

  // early record of a data job with AUTO set, completed when its first
  // sample leaves mdt_ffw
  reg [REC_W-1:0] plan_rec_q[0:1];
  reg [1:0] plan_rec_count_q;
  reg plan_rec_head_q;
  wire [REC_W-1:0] plan_rec_push = {
    plan_fwd_exp_q,
    plan_tpl_exp_q,
    plan_tpl_shift_q,
    plan_log_q,
    plan_log_prod_q,
    plan_log_cross_q,
    plan_log_sum_q,
    plan_ratio_q,
    (plan_prod_q == {PROD_W{1'b0}}),
    (plan_cross_min == {CROSS_W{1'b0}}),
    (plan_sum_q == {SUM_W{1'b0}})
  };
  wire plan_rec_pop = plan_fin_start;
  wire plan_rec_tail = plan_rec_head_q ^ plan_rec_count_q[0];

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state_q     <= ST_IDLE;
      plan_tag_q       <= {TAG_W{1'b0}};
      plan_is_data_q   <= 1'b0;
      plan_log_q       <= 4'd8;
      plan_sum_q       <= {SUM_W{1'b0}};
      plan_max_q       <= {MAX_W{1'b0}};
      plan_tshift_q    <= {SH_W{1'b0}};
      plan_tpl_sum_q   <= {SUM_W{1'b0}};
      plan_tpl_max_q   <= {MAX_W{1'b0}};
      plan_tpl_shift_q <= {EXP_W{1'b0}};
      plan_tpl_exp_q   <= {EXP_W{1'b0}};
      plan_lim_q       <= {WIDE_W{1'b0}};
      plan_lhs_q       <= {WIDE_W{1'b0}};
      plan_alt_q       <= {WIDE_W{1'b0}};
      plan_exp_q       <= {EXP_W{1'b0}};
      plan_fwd_exp_q   <= {EXP_W{1'b0}};
      plan_step_q      <= 4'd0;
      plan_raised_q    <= 1'b0;
      plan_fwd_mask_q  <= {NW{1'b0}};
      plan_late_q      <= 1'b0;
      plan_find_q      <= FIND_PROD;
      plan_log_run_q   <= {LOG_W{1'b0}};
      plan_log_prod_q  <= {LOG_W{1'b0}};
      plan_log_cross_q <= {LOG_W{1'b0}};
      plan_log_sum_q   <= {LOG_W{1'b0}};
      plan_rem_q       <= {REM_W{1'b0}};
      plan_div_q       <= {REM_W{1'b0}};
      plan_ratio_q     <= {RATIO_W{1'b0}};
      plan_div_left_q  <= 5'd0;
      plan_prod_q      <= {PROD_W{1'b0}};
      plan_cross_a_q   <= {CROSS_W{1'b0}};
      plan_cross_b_q   <= {CROSS_W{1'b0}};
      plan_sum_sh_q    <= {PROD_W{1'b0}};
      plan_max_sh_q    <= {CROSS_W{1'b0}};
      plan_tsum_bits_q <= {SUM_W{1'b0}};
      plan_tmax_bits_q <= {MAX_W{1'b0}};
      plan_mul_left_q  <= 5'd0;
      plan_fwd_wr      <= 1'b0;
    end else begin
      plan_fwd_wr <= 1'b0;

      // products
      if (plan_mul_busy) begin
        if (plan_tsum_bits_q[0]) begin
          plan_prod_q    <= plan_prod_q + plan_sum_sh_q;
          plan_cross_b_q <= plan_cross_b_q + plan_max_sh_q;
        end
        if (plan_tmax_bits_q[0]) plan_cross_a_q <= plan_cross_a_q + plan_sum_sh_q[CROSS_W-1:0];
        plan_sum_sh_q    <= plan_sum_sh_q << 1;
        plan_max_sh_q    <= plan_max_sh_q << 1;
        plan_tsum_bits_q <= plan_tsum_bits_q >> 1;
        plan_tmax_bits_q <= plan_tmax_bits_q >> 1;
        plan_mul_left_q  <= plan_mul_left_q - 5'd1;
      end

      case (plan_state_q)
        ST_IDLE: begin
          if (plan_start) begin
            plan_tag_q     <= plan_tag;
            plan_is_data_q <= plan_start_data;
            plan_log_q     <= plan_start_log;
            plan_sum_q     <= plan_start_sum;
            plan_max_q     <= plan_start_max;
            plan_tshift_q  <= plan_scale[MDT_XS_TSHIFT_LSB+:SH_W];
            plan_late_q    <= 1'b0;
            if (!plan_start_scaled) begin
              plan_fwd_mask_q <= {NW{1'b0}};
              plan_fwd_wr <= 1'b1;
            end else if (!plan_auto) begin
              plan_fwd_mask_q <= plan_off_fwd;
              plan_fwd_wr <= 1'b1;
              if (plan_start_tpl) begin
                plan_tpl_sum_q   <= plan_start_sum;
                plan_tpl_max_q   <= plan_start_max;
                plan_tpl_shift_q <= AUTO_OFF_TSHIFT;
                plan_tpl_exp_q   <= plan_off_fwd_count;
              end
            end else begin
              plan_state_q    <= ST_FWD;
              plan_lim_q      <= LIM_WIDE;
              plan_lhs_q      <= {{(WIDE_W - SUM_W) {1'b0}}, plan_start_sum};
              plan_alt_q      <= {{(WIDE_W - MAX_W - 1) {1'b0}}, plan_start_max, 1'b0};
              plan_exp_q      <= {EXP_W{1'b0}};
              plan_step_q     <= 4'd1;
              plan_raised_q   <= 1'b0;
              plan_fwd_mask_q <= {NW{1'b0}};
              if (plan_start_data) begin
                plan_prod_q      <= {PROD_W{1'b0}};
                plan_cross_a_q   <= {CROSS_W{1'b0}};
                plan_cross_b_q   <= {CROSS_W{1'b0}};
                plan_sum_sh_q    <= {{(PROD_W - SUM_W) {1'b0}}, plan_start_sum};
                plan_max_sh_q    <= {{(CROSS_W - MAX_W) {1'b0}}, plan_start_max};
                plan_tsum_bits_q <= plan_tpl_sum_q;
                plan_tmax_bits_q <= plan_tpl_max_q;
                plan_mul_left_q  <= MUL_STEPS[4:0];
              end
            end
          end
        end

        // H_i: least H with min(S, M 2^i) <= LIM 2^H
        ST_FWD: begin
          if (plan_fits) begin
            plan_fwd_mask_q <= {plan_fwd_mask_q[NW-2:0], plan_raised_q};
            plan_raised_q   <= 1'b0;
            if (plan_step_q == plan_log_q) begin
              plan_fwd_exp_q <= plan_exp_q;
              plan_late_q    <= plan_is_data_q;
              plan_fwd_wr    <= 1'b1;
              plan_state_q   <= plan_is_data_q ? ST_WAIT : ST_TPL;
            end else begin
              plan_step_q <= plan_step_q + 4'd1;
              plan_alt_q  <= plan_alt_q << 1;
            end
          end else begin
            plan_exp_q    <= plan_exp_q + 1'b1;
            plan_lim_q    <= plan_lim_q << 1;
            plan_raised_q <= 1'b1;
          end
        end

        ST_TPL: begin
          plan_tpl_sum_q   <= plan_sum_q;
          plan_tpl_max_q   <= plan_max_q;
          plan_tpl_shift_q <= {{(EXP_W - SH_W) {1'b0}}, plan_tshift_q};
          plan_tpl_exp_q   <= plan_fwd_exp_q;
          plan_state_q     <= ST_IDLE;
        end

        // once the products are in, the three exponents one after another
        ST_WAIT: begin
          if (!plan_mul_busy) begin
            plan_state_q <= ST_SEARCH;
            plan_find_q <= FIND_PROD;
            plan_lim_q <= LIM_WIDE;
            plan_lhs_q <= {{(WIDE_W - PROD_W - EXP_BASE) {1'b0}}, plan_prod_q, {EXP_BASE{1'b0}}};
            plan_log_run_q <= -$signed(EXP_BASE[LOG_W-1:0]);
          end
        end

        ST_SEARCH: begin
          if (plan_search_fits) begin
            plan_lim_q     <= LIM_WIDE;
            plan_log_run_q <= -$signed(EXP_BASE[LOG_W-1:0]);
            case (plan_find_q)
              FIND_PROD: begin
                plan_log_prod_q <= plan_log_run_q;
                plan_find_q <= FIND_CROSS;
                plan_lhs_q <= {
                  {(WIDE_W - CROSS_W - EXP_BASE) {1'b0}}, plan_cross_min, {EXP_BASE{1'b0}}
                };
              end
              FIND_CROSS: begin
                plan_log_cross_q <= plan_log_run_q;
                plan_find_q <= FIND_SUM;
                plan_lhs_q <= {{(WIDE_W - SUM_W - EXP_BASE) {1'b0}}, plan_sum_q, {EXP_BASE{1'b0}}};
              end
              default: begin
                // LIM 2^(Ts + 17) is in plan_lim_q; the dividend is LIM 2^(Ts + 19)
                plan_log_sum_q <= plan_log_run_q;
                plan_state_q <= ST_RATIO;
                plan_rem_q <= {plan_lim_q[REM_W-3:0], 2'b00};
                plan_div_q <= {
                  {(REM_W - SUM_W - RATIO_W + 1) {1'b0}}, plan_sum_q, {(RATIO_W - 1) {1'b0}}
                };
                plan_ratio_q <= {RATIO_W{1'b0}};
                plan_div_left_q <= RATIO_W[4:0];
              end
            endcase
          end else begin
            plan_lim_q     <= plan_lim_q << 1;
            plan_log_run_q <= plan_log_run_q + 1'b1;
          end
        end

        ST_RATIO: begin
          if (plan_div_left_q == 5'd0) plan_state_q <= ST_PUSH;
          else begin
            if (plan_rem_take) plan_rem_q <= plan_rem_left;
            plan_ratio_q    <= {plan_ratio_q[RATIO_W-2:0], plan_rem_take};
            plan_div_q      <= plan_div_q >> 1;
            plan_div_left_q <= plan_div_left_q - 5'd1;
          end
        end

        ST_PUSH: plan_state_q <= ST_IDLE;

        default: plan_state_q <= ST_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Early records, two deep, in job order
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_rec_count_q <= 2'd0;
      plan_rec_head_q  <= 1'b0;
    end else begin
      if (plan_rec_pop) plan_rec_head_q <= ~plan_rec_head_q;
      plan_rec_count_q <= plan_rec_count_q + {1'b0, plan_state_q == ST_PUSH} - {1'b0, plan_rec_pop};
    end
  end

  always @(posedge clk) begin
    if (plan_state_q == ST_PUSH) plan_rec_q[plan_rec_tail] <= plan_rec_push;
  end

  // --------------------------------------------------------------------------
  // Completion when the first sample leaves mdt_ffw
  // --------------------------------------------------------------------------
  // c1: the head record and the bit length of T_pk
  reg plan_valid_c1;
  reg [TAG_W-1:0] plan_tag_c1;
  reg [REC_W-1:0] plan_rec_c1;
  reg [PEAK_W-1:0] plan_peak_c1;
  reg [4:0] plan_peak_len_c1;

  function [4:0] bit_length;
    input [PEAK_W-1:0] value;
    integer b;
    begin
      bit_length = 5'd0;
      for (b = 0; b < PEAK_W; b = b + 1) if (value[b]) bit_length = b[4:0] + 5'd1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) plan_valid_c1 <= 1'b0;
    else plan_valid_c1 <= plan_fin_start;
  end

  always @(posedge clk) begin
    if (plan_fin_start) begin
      plan_tag_c1      <= plan_fin_tag;
      plan_rec_c1      <= plan_rec_q[plan_rec_head_q];
      plan_peak_c1     <= plan_fin_peak;
      plan_peak_len_c1 <= bit_length(plan_fin_peak);
    end
  end

  wire [EXP_W-1:0] plan_hx_c1 = plan_rec_c1[REC_W-1-:EXP_W];
  wire [EXP_W-1:0] plan_ht_c1 = plan_rec_c1[REC_W-EXP_W-1-:EXP_W];
  wire [EXP_W-1:0] plan_et_c1 = plan_rec_c1[REC_W-2*EXP_W-1-:EXP_W];
  wire [3:0] plan_log_c1 = plan_rec_c1[REC_W-3*EXP_W-1-:4];
  wire signed [LOG_W-1:0] plan_log_prod_c1 = plan_rec_c1[3+RATIO_W+3*LOG_W-1-:LOG_W];
  wire signed [LOG_W-1:0] plan_log_cross_c1 = plan_rec_c1[3+RATIO_W+2*LOG_W-1-:LOG_W];
  wire signed [LOG_W-1:0] plan_log_sum_c1 = plan_rec_c1[3+RATIO_W+LOG_W-1-:LOG_W];
  wire [RATIO_W-1:0] plan_ratio_c1 = plan_rec_c1[3+RATIO_W-1-:RATIO_W];
  wire plan_prod_zero_c1 = plan_rec_c1[2];
  wire plan_cross_zero_c1 = plan_rec_c1[1];
  wire plan_sum_zero_c1 = plan_rec_c1[0];

  // T'(S T_pk) is Ts + len - 1 when T_pk <= floor(LIM 2^(Ts + len - 1) / S)
  wire [RATIO_W-1:0] plan_limit_c1 = plan_ratio_c1 >> (5'd20 - plan_peak_len_c1);
  wire plan_low_c1 = ({{(RATIO_W - PEAK_W) {1'b0}}, plan_peak_c1} <= plan_limit_c1);
  wire signed [LOG_W-1:0] plan_log_peak_c1 = plan_log_sum_c1 + $signed(
      {3'd0, plan_peak_len_c1}
  ) - (plan_low_c1 ? 8'sd1 : 8'sd0);
  wire signed [LOG_W-1:0] plan_log_scaled_c1 = plan_log_peak_c1 + $signed({2'd0, plan_ht_c1});
  wire plan_zero_c1 = plan_prod_zero_c1 | plan_sum_zero_c1 | (plan_peak_c1 == {PEAK_W{1'b0}});

  // c2: T'(P), s and the base exponent
  reg plan_valid_c2;
  reg [TAG_W-1:0] plan_tag_c2;
  reg plan_zero_c2, plan_cross_zero_c2;
  reg signed [LOG_W-1:0] plan_log_p_c2, plan_log_nc_c2;
  reg [EXP_W-1:0] plan_hx_c2, plan_ht_c2, plan_et_c2;
  reg [3:0] plan_log_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) plan_valid_c2 <= 1'b0;
    else plan_valid_c2 <= plan_valid_c1;
  end

  always @(posedge clk) begin
    if (plan_valid_c1) begin
      plan_tag_c2 <= plan_tag_c1;
      plan_zero_c2 <= plan_zero_c1;
      plan_cross_zero_c2 <= plan_cross_zero_c1;
      plan_log_p_c2      <= (plan_log_scaled_c1 < plan_log_prod_c1) ? plan_log_scaled_c1 : plan_log_prod_c1;
      plan_log_nc_c2 <= plan_log_cross_c1 + $signed({4'd0, plan_log_c1});
      plan_hx_c2 <= plan_hx_c1;
      plan_ht_c2 <= plan_ht_c1;
      plan_et_c2 <= plan_et_c1;
      plan_log_c2 <= plan_log_c1;
    end
  end

  wire signed [LOG_W-1:0] plan_fwd_c2 = $signed({2'd0, plan_hx_c2}) + $signed({2'd0, plan_ht_c2});
  wire signed [LOG_W-1:0] plan_over_c2 = plan_log_p_c2 - plan_fwd_c2;
  wire [SHIFT_W-1:0] plan_shift_c2 = (plan_zero_c2 | plan_over_c2[LOG_W-1]) ? {SHIFT_W{1'b0}} :
      plan_over_c2[SHIFT_W-1:0];

  // c3: HI_i = max(0, min(T'(NC), T'(P) + i) - T) for every i
  reg plan_valid_c3;
  reg [TAG_W-1:0] plan_tag_c3;
  reg [NW-1:0] plan_mask_c3;
  reg [EXP_W-1:0] plan_top_c3;
  reg [MDT_GAIN_W-1:0] plan_gain_part_c3;

  reg [NW-1:0] plan_inv_mask_c2;
  reg [EXP_W-1:0] plan_inv_top_c2;
  reg signed [LOG_W-1:0] plan_inv_now, plan_inv_prev, plan_inv_bound;
  integer i;

  wire signed [LOG_W-1:0] plan_base_c2 = plan_fwd_c2 + $signed({2'd0, plan_shift_c2});

  always @(*) begin
    plan_inv_mask_c2 = {NW{1'b0}};
    plan_inv_prev = {LOG_W{1'b0}};
    plan_inv_top_c2 = {EXP_W{1'b0}};
    for (i = 1; i <= NW; i = i + 1) begin
      plan_inv_bound = plan_log_p_c2 + i[LOG_W-1:0];
      if (plan_log_nc_c2 < plan_inv_bound) plan_inv_bound = plan_log_nc_c2;
      plan_inv_now = plan_inv_bound - plan_base_c2;
      if (plan_inv_now[LOG_W-1] | plan_zero_c2 | plan_cross_zero_c2) plan_inv_now = {LOG_W{1'b0}};
      if (i <= plan_log_c2) begin
        if (plan_inv_now > plan_inv_prev) plan_inv_mask_c2[i-1] = 1'b1;
        plan_inv_prev   = plan_inv_now;
        plan_inv_top_c2 = plan_inv_now[EXP_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) plan_valid_c3 <= 1'b0;
    else plan_valid_c3 <= plan_valid_c2;
  end

  // g = n + e_t - H_t - H_x - s - HI_n
  always @(posedge clk) begin
    if (plan_valid_c2) begin
      plan_tag_c3 <= plan_tag_c2;
      plan_mask_c3 <= plan_inv_mask_c2;
      plan_top_c3 <= plan_inv_top_c2;
      plan_gain_part_c3 <= {4'd0, plan_log_c2} + {2'd0, plan_et_c2} - {2'd0, plan_ht_c2} - {2'd0, plan_hx_c2} -
          {2'd0, plan_shift_c2};
    end
  end

  // --------------------------------------------------------------------------
  // Plan writes and the gain
  // --------------------------------------------------------------------------
  // Every job but a data job with AUTO writes its shift and inverse mask at
  // the start; a data job with AUTO writes its shift from c2 and its inverse
  // mask and gain from c3. A start gain that meets a completion gain, which
  // belongs to an older job, follows it one cycle later.
  wire plan_start_now = (plan_state_q == ST_IDLE) & plan_start & ~(plan_start_scaled & plan_auto & plan_start_data);
  reg plan_gain_hold_q;
  reg [MDT_GAIN_W-1:0] plan_gain_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_rest_wr     <= 1'b0;
      plan_rest_tag    <= {TAG_W{1'b0}};
      plan_rest_shift  <= {SHIFT_W{1'b0}};
      plan_rest_mask   <= {NW{1'b0}};
      plan_shift_wr    <= 1'b0;
      plan_shift_tag   <= {TAG_W{1'b0}};
      plan_shift       <= {SHIFT_W{1'b0}};
      plan_inv_wr      <= 1'b0;
      plan_inv_tag     <= {TAG_W{1'b0}};
      plan_inv_mask    <= {NW{1'b0}};
      plan_gain_valid  <= 1'b0;
      plan_gain        <= {MDT_GAIN_W{1'b0}};
      plan_gain_hold_q <= 1'b0;
      plan_gain_held_q <= {MDT_GAIN_W{1'b0}};
    end else begin
      plan_rest_wr    <= plan_start_now;
      plan_shift_wr   <= plan_valid_c2;
      plan_inv_wr     <= plan_valid_c3;
      plan_gain_valid <= plan_valid_c3 | plan_gain_hold_q | (plan_start_now & plan_start_data);
      if (plan_start_now) begin
        plan_rest_tag <= plan_tag;
        plan_rest_shift <= (plan_start_scaled & plan_start_data) ? plan_off_shift : {SHIFT_W{1'b0}};
        plan_rest_mask <= (plan_start_scaled & plan_start_data) ? plan_off_inv : {NW{1'b0}};
      end
      if (plan_valid_c2) begin
        plan_shift_tag <= plan_tag_c2;
        plan_shift     <= plan_shift_c2;
      end
      if (plan_valid_c3) begin
        plan_inv_tag  <= plan_tag_c3;
        plan_inv_mask <= plan_mask_c3;
      end

      if (plan_valid_c3) plan_gain <= plan_gain_part_c3 - {2'd0, plan_top_c3};
      else if (plan_gain_hold_q) plan_gain <= plan_gain_held_q;
      else plan_gain <= plan_start_scaled ? plan_off_gain : {MDT_GAIN_W{1'b0}};
      plan_gain_hold_q <= plan_start_now & plan_start_data & (plan_valid_c3 | plan_gain_hold_q);
      if (plan_start_now)
        plan_gain_held_q <= plan_start_scaled ? plan_off_gain : {MDT_GAIN_W{1'b0}};
    end
  end

  assign plan_fwd_tag  = plan_tag_q;
  assign plan_fwd_mask = plan_fwd_mask_q;
  assign plan_fwd_late = plan_late_q;

endmodule
