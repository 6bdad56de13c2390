// ============================================================================
// mdt_pk_rec.v : echo interpolation, SNR and record queue
// ============================================================================

module mdt_pk_rec (
    clk,
    rst_n,
    pk_emit_valid,
    pk_emit_echo,
    pk_emit_last,
    pk_emit_end,
    pk_emit_index,
    pk_emit_lag,
    pk_emit_a,
    pk_emit_c,
    pk_emit_b,
    pk_emit_edge,
    pk_emit_factor,
    pk_emit_bank,
    pk_emit_chan,
    pk_emit_snap,
    pk_emit_asat,
    thr_mean,
    thr_root,
    thr_shift,
    thr_floor,
    thr_gain,
    thr_flags,
    sch_snap,
    pk_div_out_valid,
    pk_div_out_tag,
    pk_div_quotient,
    rec_div_req,
    rec_div_snr,
    rec_div_dividend,
    rec_div_divisor,
    pk_release,
    pk_release_bank,
    pk_rec_valid,
    pk_rec_data,
    pk_rec_last
);

  `include "mdt_defs.vh"

  localparam DW = MDT_DATA_W;
  localparam LAG_W = MDT_BIN_W;
  localparam MEAN_W = 28;
  localparam ROOT_W = 14;
  localparam SHIFT_W = 6;
  localparam SIGMA_W = 28;
  localparam FLOOR_W = 28;
  localparam NUM_W = MEAN_W + 1;
  localparam SNR_W = 16;
  localparam RANGE_W = LAG_W + 8;
  localparam FRAC_W = 8;
  localparam DIFF_W = DW + 3;
  localparam U_W = DW;
  localparam V_W = DW + 2;
  localparam IDIVIDEND_W = U_W + FRAC_W + 1;
  localparam IDIVISOR_W = V_W + 1;
  localparam SDIVIDEND_W = NUM_W - 1 + FRAC_W;
  localparam DIVIDEND_W = SDIVIDEND_W;
  localparam DIVISOR_W = SIGMA_W;
  localparam QUOTIENT_W = 28;
  localparam SNR_OP_W = SDIVIDEND_W + SIGMA_W;
  localparam DIV_TAG_W = 2;

  // Divider tags
  localparam [DIV_TAG_W-1:0] TAG_INTERP = 2'b10;
  localparam [DIV_TAG_W-1:0] TAG_SNR = 2'b11;

  // Threshold flags per bank
  localparam FLAG_CLAMP = 1;
  localparam FLAG_NOBG = 2;
  localparam FLAG_HSAT = 3;
  localparam FLAGS_W = 4;

  // SNR outcome
  localparam [1:0] SNR_DIVIDE = 2'd0;
  localparam [1:0] SNR_ZERO = 2'd1;
  localparam [1:0] SNR_FULL = 2'd2;

  // Channel word: {gain, NOTPL, NOBG, CLAMP, HSAT, ASAT, snap, chan}
  localparam INFO_CHAN = 0;
  localparam INFO_SNAP = MDT_CHAN_W;
  localparam INFO_ASAT = MDT_CHAN_W + 1;
  localparam INFO_FLAGS = MDT_CHAN_W + 2;
  localparam INFO_GAIN = MDT_CHAN_W + 6;
  localparam INFO_W = MDT_CHAN_W + 6 + MDT_GAIN_W;

  // Record queue
  localparam QUEUE = 8;
  localparam QUEUE_AW = 3;

  input wire clk;
  input wire rst_n;
  input wire pk_emit_valid;
  input wire pk_emit_echo;
  input wire pk_emit_last;
  input wire pk_emit_end;
  input wire [1:0] pk_emit_index;
  input wire [LAG_W-1:0] pk_emit_lag;
  input wire [DW-1:0] pk_emit_a;
  input wire [DW-1:0] pk_emit_c;
  input wire [DW-1:0] pk_emit_b;
  input wire pk_emit_edge;
  input wire [ROOT_W-1:0] pk_emit_factor;
  input wire pk_emit_bank;
  input wire [MDT_CHAN_W-1:0] pk_emit_chan;
  input wire pk_emit_snap;
  input wire pk_emit_asat;
  input wire [2*MEAN_W-1:0] thr_mean;
  input wire [2*ROOT_W-1:0] thr_root;
  input wire [2*SHIFT_W-1:0] thr_shift;
  input wire [2*FLOOR_W-1:0] thr_floor;
  input wire [2*MDT_GAIN_W-1:0] thr_gain;
  input wire [2*FLAGS_W-1:0] thr_flags;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  input wire pk_div_out_valid;
  input wire [DIV_TAG_W-1:0] pk_div_out_tag;
  input wire [QUOTIENT_W-1:0] pk_div_quotient;
  output wire rec_div_req;
  output wire rec_div_snr;
  output wire [DIVIDEND_W-1:0] rec_div_dividend;
  output wire [DIVISOR_W-1:0] rec_div_divisor;
  output wire pk_release;
  output wire pk_release_bank;
  output reg pk_rec_valid;
  output reg [MDT_REC_W-1:0] pk_rec_data;
  output reg pk_rec_last;

  // ==========================================================================
  // Interpolation operands
  // ==========================================================================
  // Each channel term is read from its bank in the stage that uses it. The
  // bank is released once the end of the channel has passed r3.
  wire [ROOT_W-1:0] rec_root_r0 = thr_root[pk_emit_bank*ROOT_W+:ROOT_W];

  wire signed [DIFF_W-1:0] rec_a_r0 = {{(DIFF_W - DW) {pk_emit_a[DW-1]}}, pk_emit_a};
  wire signed [DIFF_W-1:0] rec_b_r0 = {{(DIFF_W - DW) {pk_emit_b[DW-1]}}, pk_emit_b};
  wire signed [DIFF_W-1:0] rec_c_r0 = {{(DIFF_W - DW) {pk_emit_c[DW-1]}}, pk_emit_c};
  wire signed [DIFF_W-1:0] rec_diff_r0 = rec_b_r0 - rec_a_r0;
  wire signed [DIFF_W-1:0] rec_curv_r0 = (rec_c_r0 <<< 1) - rec_a_r0 - rec_b_r0;
  wire [DIFF_W-1:0] rec_absdiff_r0 = rec_diff_r0[DIFF_W-1] ? -rec_diff_r0 : rec_diff_r0;
  wire rec_interp_r0 = pk_emit_echo && !pk_emit_edge;
  wire [U_W-1:0] rec_u_r0 = rec_absdiff_r0[U_W-1:0];
  wire [V_W-1:0] rec_v_r0 = rec_curv_r0[V_W-1:0];

  wire [2*ROOT_W+1:0] rec_sig_prod;

  mdt_mul2 #(
      .A_W(ROOT_W + 1),
      .B_W(ROOT_W + 1)
  ) u_sig_mul (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, rec_root_r0}),
      .mul_b ({1'b0, pk_emit_factor}),
      .mul_p (rec_sig_prod)
  );

  // ==========================================================================
  // Stage r1: interpolation issued to the divider from here
  // ==========================================================================
  reg rec_valid_r1;
  reg rec_end_r1;
  reg rec_echo_r1;
  reg rec_last_r1;
  reg [1:0] rec_index_r1;
  reg [LAG_W-1:0] rec_lag_r1;
  reg [DW-1:0] rec_amp_r1;
  reg rec_edge_r1;
  reg rec_neg_r1;
  reg rec_bank_r1;
  reg [IDIVIDEND_W-1:0] rec_idividend_r1;
  reg [IDIVISOR_W-1:0] rec_idivisor_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_r1 <= 1'b0;
      rec_end_r1   <= 1'b0;
    end else begin
      rec_valid_r1 <= pk_emit_valid;
      rec_end_r1   <= pk_emit_end;
    end
  end

  always @(posedge clk) begin
    rec_echo_r1  <= pk_emit_echo;
    rec_last_r1  <= pk_emit_last;
    rec_index_r1 <= pk_emit_index;
    rec_lag_r1   <= pk_emit_lag;
    rec_amp_r1   <= pk_emit_c;
    rec_edge_r1  <= pk_emit_edge;
    rec_neg_r1   <= rec_diff_r0[DIFF_W-1];
    rec_bank_r1  <= pk_emit_bank;
    if (rec_interp_r0) begin
      rec_idividend_r1 <= {1'b0, rec_u_r0, {FRAC_W{1'b0}}} + {{(IDIVIDEND_W - V_W) {1'b0}}, rec_v_r0};
      rec_idivisor_r1 <= {rec_v_r0, 1'b0};
    end else begin
      rec_idividend_r1 <= {IDIVIDEND_W{1'b0}};
      rec_idivisor_r1  <= {{(IDIVISOR_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Stage r2: sigma, the SNR denominator and numerator
  // ==========================================================================
  reg rec_valid_r2;
  reg rec_end_r2;
  reg rec_echo_r2;
  reg rec_last_r2;
  reg [1:0] rec_index_r2;
  reg [LAG_W-1:0] rec_lag_r2;
  reg [DW-1:0] rec_amp_r2;
  reg rec_edge_r2;
  reg rec_neg_r2;
  reg rec_bank_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_r2 <= 1'b0;
      rec_end_r2   <= 1'b0;
    end else begin
      rec_valid_r2 <= rec_valid_r1;
      rec_end_r2   <= rec_end_r1;
    end
  end

  always @(posedge clk) begin
    rec_echo_r2  <= rec_echo_r1;
    rec_last_r2  <= rec_last_r1;
    rec_index_r2 <= rec_index_r1;
    rec_lag_r2   <= rec_lag_r1;
    rec_amp_r2   <= rec_amp_r1;
    rec_edge_r2  <= rec_edge_r1;
    rec_neg_r2   <= rec_neg_r1;
    rec_bank_r2  <= rec_bank_r1;
  end

  wire signed [MEAN_W-1:0] rec_mean_r2 = thr_mean[rec_bank_r2*MEAN_W+:MEAN_W];
  wire signed [SHIFT_W-1:0] rec_shift_r2 = thr_shift[rec_bank_r2*SHIFT_W+:SHIFT_W];
  wire [FLOOR_W-1:0] rec_floor_r2 = thr_floor[rec_bank_r2*FLOOR_W+:FLOOR_W];
  wire signed [NUM_W-1:0] rec_num_r2 = ({{(NUM_W - DW) {rec_amp_r2[DW-1]}}, rec_amp_r2} <<< FRAC_W)
                                     - {rec_mean_r2[MEAN_W-1], rec_mean_r2};

  // sigma = sat28u(r0 f 2^y), the product is ready in this stage
  localparam SIG_EXT_W = 2 * ROOT_W + SIGMA_W;
  wire [SIG_EXT_W-1:0] rec_prod_ext = {
    {(SIG_EXT_W - 2 * ROOT_W) {1'b0}}, rec_sig_prod[2*ROOT_W-1:0]
  };
  wire [SHIFT_W-1:0] rec_shift_neg = -rec_shift_r2;
  wire [SIG_EXT_W-1:0] rec_sig_scaled = rec_shift_r2[SHIFT_W-1] ? (rec_prod_ext >> rec_shift_neg)
                                                               : (rec_prod_ext << rec_shift_r2);
  wire rec_sig_over = |rec_sig_scaled[SIG_EXT_W-1:SIGMA_W];
  wire [SIGMA_W-1:0] rec_sigma_r2 = rec_sig_over ? {SIGMA_W{1'b1}} : rec_sig_scaled[SIGMA_W-1:0];
  wire [SIGMA_W-1:0] rec_den_r2 = (rec_floor_r2 > rec_sigma_r2) ? rec_floor_r2 : rec_sigma_r2;

  // ==========================================================================
  // Stage r3: SNR range check, SNR queue, record slot and channel word
  // ==========================================================================
  reg rec_valid_r3;
  reg rec_end_r3;
  reg rec_echo_r3;
  reg rec_last_r3;
  reg [1:0] rec_index_r3;
  reg [LAG_W-1:0] rec_lag_r3;
  reg [DW-1:0] rec_amp_r3;
  reg rec_edge_r3;
  reg rec_neg_r3;
  reg rec_bank_r3;
  reg signed [NUM_W-1:0] rec_num_r3;
  reg [SIGMA_W-1:0] rec_den_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_r3 <= 1'b0;
      rec_end_r3   <= 1'b0;
    end else begin
      rec_valid_r3 <= rec_valid_r2;
      rec_end_r3   <= rec_end_r2;
    end
  end

  always @(posedge clk) begin
    rec_echo_r3  <= rec_echo_r2;
    rec_last_r3  <= rec_last_r2;
    rec_index_r3 <= rec_index_r2;
    rec_lag_r3   <= rec_lag_r2;
    rec_amp_r3   <= rec_amp_r2;
    rec_edge_r3  <= rec_edge_r2;
    rec_neg_r3   <= rec_neg_r2;
    rec_bank_r3  <= rec_bank_r2;
    rec_num_r3   <= rec_num_r2;
    rec_den_r3   <= rec_den_r2;
  end

  // The channel word of the end. The candidate stage holds chan, snap and
  // ASAT of the ended channel until the next channel ends.
  wire [FLAGS_W-1:0] rec_flags_r3 = thr_flags[rec_bank_r3*FLAGS_W+:FLAGS_W];
  wire [MDT_SNAP_W-1:0] rec_snap_r3 = pk_emit_snap ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                                   : sch_snap[0+:MDT_SNAP_W];
  wire rec_notpl_r3 = rec_snap_r3[MDT_SNAP_NOTPL];
  wire [INFO_W-1:0] rec_info_r3 = {
    thr_gain[rec_bank_r3*MDT_GAIN_W+:MDT_GAIN_W],
    rec_notpl_r3,
    rec_flags_r3[FLAG_NOBG],
    rec_flags_r3[FLAG_CLAMP] || rec_flags_r3[FLAG_NOBG],
    rec_flags_r3[FLAG_HSAT],
    pk_emit_asat && !rec_notpl_r3,
    pk_emit_snap,
    pk_emit_chan
  };

  assign pk_release      = rec_end_r3;
  assign pk_release_bank = rec_bank_r3;

  localparam CMP_W = SIGMA_W + FRAC_W + 1;
  wire rec_num_pos_r3 = !rec_num_r3[NUM_W-1] && (rec_num_r3 != {NUM_W{1'b0}});
  wire signed [CMP_W-1:0] rec_num_cmp_r3 = {{(CMP_W - NUM_W) {rec_num_r3[NUM_W-1]}}, rec_num_r3};
  wire signed [CMP_W-1:0] rec_den256_r3 = {1'b0, rec_den_r3, {FRAC_W{1'b0}}};
  wire rec_num_full_r3 = rec_num_cmp_r3 >= rec_den256_r3;
  wire [1:0] rec_mode_r3 = (!rec_echo_r3 || !rec_num_pos_r3) ? SNR_ZERO
                         : rec_num_full_r3 ? SNR_FULL : SNR_DIVIDE;
  wire rec_divide_r3 = (rec_mode_r3 == SNR_DIVIDE);

  wire [SDIVIDEND_W-1:0] rec_sdividend_r3 = rec_divide_r3 ? {rec_num_r3[NUM_W-2:0], {FRAC_W{1'b0}}}
                                                          : {SDIVIDEND_W{1'b0}};
  wire [SIGMA_W-1:0] rec_sdivisor_r3 = rec_divide_r3 ? rec_den_r3 : {{(SIGMA_W - 1) {1'b0}}, 1'b1};

  // Every record takes two divider slots. The interpolation goes from r1
  // and has the divider first; the SNR waits here for a free slot. Each kind
  // returns in record order.
  wire [SNR_OP_W-1:0] rec_snr_head;
  wire rec_snr_empty;
  wire rec_snr_issue = !rec_valid_r1 && !rec_snr_empty;

  mdt_fifo #(
      .WIDTH(SNR_OP_W),
      .DEPTH(3)
  ) u_snr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (rec_valid_r3),
      .fifo_wdata({rec_sdividend_r3, rec_sdivisor_r3}),
      .fifo_pop  (rec_snr_issue),
      .fifo_rdata(rec_snr_head),
      .fifo_empty(rec_snr_empty),
      .fifo_full (),
      .fifo_count()
  );

  // The divider serves this unit first, so a request is always taken
  assign rec_div_req = rec_valid_r1 || !rec_snr_empty;
  assign rec_div_snr = !rec_valid_r1;
  assign rec_div_dividend = rec_valid_r1 ? {{(DIVIDEND_W - IDIVIDEND_W) {1'b0}}, rec_idividend_r1}
                                         : rec_snr_head[SIGMA_W+:SDIVIDEND_W];
  assign rec_div_divisor = rec_valid_r1 ? {{(DIVISOR_W - IDIVISOR_W) {1'b0}}, rec_idivisor_r1}
                                        : rec_snr_head[0+:SIGMA_W];

  // ==========================================================================
  // Record queue
  // ==========================================================================
  // A slot is taken in r3 and filled as its two quotients return, which is
  // after r3 because the divider has 28 stages. Records
  // leave once complete and once their channel's end word is queued, because
  // ASAT covers the whole channel.
  reg [QUEUE-1:0] rec_q_echo;
  reg [QUEUE-1:0] rec_q_last;
  reg [QUEUE-1:0] rec_q_edge;
  reg [QUEUE-1:0] rec_q_neg;
  reg [QUEUE-1:0] rec_q_done;
  reg [1:0] rec_q_index[0:QUEUE-1];
  reg [1:0] rec_q_mode[0:QUEUE-1];
  reg [LAG_W-1:0] rec_q_lag[0:QUEUE-1];
  reg [DW-1:0] rec_q_amp[0:QUEUE-1];
  reg [FRAC_W-1:0] rec_q_offset[0:QUEUE-1];
  reg [SNR_W-1:0] rec_q_snr[0:QUEUE-1];

  reg [QUEUE_AW-1:0] rec_alloc_ptr;
  reg [QUEUE_AW-1:0] rec_offset_ptr;
  reg [QUEUE_AW-1:0] rec_result_ptr;
  reg [QUEUE_AW-1:0] rec_read_ptr;
  reg [QUEUE_AW:0] rec_used;

  wire rec_result = pk_div_out_valid && pk_div_out_tag[1];
  wire rec_result_interp = rec_result && (pk_div_out_tag == TAG_INTERP);
  wire rec_result_snr = rec_result && (pk_div_out_tag == TAG_SNR);

  wire [INFO_W-1:0] rec_info_head;
  wire rec_info_empty;
  wire rec_pop;

  mdt_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(2)
  ) u_info_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (rec_end_r3),
      .fifo_wdata(rec_info_r3),
      .fifo_pop  (rec_pop && rec_q_last[rec_read_ptr]),
      .fifo_rdata(rec_info_head),
      .fifo_empty(rec_info_empty),
      .fifo_full (),
      .fifo_count()
  );

  assign rec_pop = (rec_used != {(QUEUE_AW + 1) {1'b0}}) && rec_q_done[rec_read_ptr] &&
                   !rec_info_empty;

  wire [1:0] rec_result_mode = rec_q_mode[rec_result_ptr];
  wire [SNR_W-1:0] rec_result_value = (rec_result_mode == SNR_ZERO) ? {SNR_W{1'b0}}
                                    : (rec_result_mode == SNR_FULL) ? {SNR_W{1'b1}}
                                    : pk_div_quotient[SNR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_alloc_ptr  <= {QUEUE_AW{1'b0}};
      rec_offset_ptr <= {QUEUE_AW{1'b0}};
      rec_result_ptr <= {QUEUE_AW{1'b0}};
      rec_read_ptr   <= {QUEUE_AW{1'b0}};
      rec_used       <= {(QUEUE_AW + 1) {1'b0}};
      rec_q_done     <= {QUEUE{1'b0}};
    end else begin
      if (rec_valid_r3) begin
        rec_alloc_ptr <= rec_alloc_ptr + 1'b1;
        rec_q_done[rec_alloc_ptr] <= 1'b0;
      end
      if (rec_result_interp) begin
        rec_offset_ptr <= rec_offset_ptr + 1'b1;
      end
      if (rec_result_snr) begin
        rec_result_ptr <= rec_result_ptr + 1'b1;
        rec_q_done[rec_result_ptr] <= 1'b1;
      end
      if (rec_pop) begin
        rec_read_ptr <= rec_read_ptr + 1'b1;
      end
      rec_used <= rec_used + {{QUEUE_AW{1'b0}}, rec_valid_r3} - {{QUEUE_AW{1'b0}}, rec_pop};
    end
  end

  always @(posedge clk) begin
    if (rec_valid_r3) begin
      rec_q_echo[rec_alloc_ptr]  <= rec_echo_r3;
      rec_q_last[rec_alloc_ptr]  <= rec_last_r3;
      rec_q_edge[rec_alloc_ptr]  <= rec_edge_r3;
      rec_q_neg[rec_alloc_ptr]   <= rec_neg_r3;
      rec_q_index[rec_alloc_ptr] <= rec_index_r3;
      rec_q_mode[rec_alloc_ptr]  <= rec_mode_r3;
      rec_q_lag[rec_alloc_ptr]   <= rec_lag_r3;
      rec_q_amp[rec_alloc_ptr]   <= rec_amp_r3;
    end
    if (rec_result_interp) begin
      rec_q_offset[rec_offset_ptr] <= pk_div_quotient[FRAC_W-1:0];
    end
    if (rec_result_snr) begin
      rec_q_snr[rec_result_ptr] <= rec_result_value;
    end
  end

  // ==========================================================================
  // Record assembly
  // ==========================================================================
  wire rec_h_echo = rec_q_echo[rec_read_ptr];
  wire rec_h_last = rec_q_last[rec_read_ptr];
  wire [LAG_W-1:0] rec_h_lag = rec_q_lag[rec_read_ptr];
  wire [FRAC_W:0] rec_h_q = {1'b0, rec_q_offset[rec_read_ptr]};
  wire [RANGE_W-1:0] rec_h_base = {rec_h_lag, {FRAC_W{1'b0}}};
  wire [RANGE_W-1:0] rec_h_range = rec_q_neg[rec_read_ptr] ? rec_h_base - {{(RANGE_W - FRAC_W - 1) {1'b0}}, rec_h_q}
                                                           : rec_h_base + {{(RANGE_W - FRAC_W - 1) {1'b0}}, rec_h_q};

  wire rec_h_snap = rec_info_head[INFO_SNAP];
  wire [MDT_SNAP_W-1:0] rec_h_snapshot = rec_h_snap ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                                    : sch_snap[0+:MDT_SNAP_W];

  reg [MDT_REC_W-1:0] rec_record;

  always @(*) begin
    rec_record = {MDT_REC_W{1'b0}};
    rec_record[MDT_REC_TYPE_LSB+:4] = rec_h_echo ? MDT_REC_TYPE_ECHO : MDT_REC_TYPE_NONE;
    rec_record[MDT_REC_CHAN_LSB+:MDT_CHAN_W] = rec_info_head[INFO_CHAN+:MDT_CHAN_W];
    rec_record[MDT_REC_INDEX_LSB+:2] = rec_q_index[rec_read_ptr];
    rec_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_EDGE] = rec_h_echo && rec_q_edge[rec_read_ptr];
    rec_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_ASAT] = rec_info_head[INFO_ASAT];
    rec_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_HSAT] = rec_info_head[INFO_FLAGS];
    rec_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_CLAMP] = rec_info_head[INFO_FLAGS+1];
    rec_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_NOBG] = rec_info_head[INFO_FLAGS+2];
    rec_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_NOTPL] = rec_info_head[INFO_FLAGS+3];
    rec_record[MDT_REC_FRAME_LSB+:MDT_FRAME_W] = rec_h_snapshot[MDT_SNAP_FRAME_LSB+:MDT_FRAME_W];
    if (rec_h_echo) begin
      rec_record[MDT_REC_GAIN_LSB+:MDT_GAIN_W] = rec_info_head[INFO_GAIN+:MDT_GAIN_W];
      rec_record[MDT_REC_SNR_LSB+:SNR_W] = rec_q_snr[rec_read_ptr];
      rec_record[MDT_REC_RANGE_LSB+:RANGE_W] = rec_h_range;
      rec_record[MDT_REC_AMP_LSB+:DW] = rec_q_amp[rec_read_ptr];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_rec_valid <= 1'b0;
      pk_rec_last  <= 1'b0;
    end else begin
      pk_rec_valid <= rec_pop;
      pk_rec_last  <= rec_pop && rec_h_last;
    end
  end

  always @(posedge clk) begin
    if (rec_pop) begin
      pk_rec_data <= rec_record;
    end
  end

endmodule
