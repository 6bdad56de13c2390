// ============================================================================
// mdt_pk.v : peak detection, interpolation and echo records
// ============================================================================

module mdt_pk (
    clk,
    rst_n,
    fiv_valid,
    fiv_data,
    fiv_sb,
    pil_info_valid,
    pil_info,
    fir_info_valid,
    fir_info,
    sch_snap,
    pk_rec_valid,
    pk_rec_data,
    pk_rec_last
);

  /* verilator lint_off UNUSEDPARAM */
  // Lane interface parameter; the widths here cover 2,048 bins
  parameter MAX_BINS = 2048;
  /* verilator lint_on UNUSEDPARAM */

  `include "mdt_defs.vh"

  // Snapshot slices, top product bits and status read only by the bound
  // checker are partly unused on purpose.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam DW = MDT_DATA_W;
  localparam LAG_W = MDT_BIN_W;
  localparam MEAN_W = 36;
  localparam ROOT_W = 14;
  localparam SHIFT_W = 8;
  localparam SIGMA_W = 32;
  localparam SEG_W = 4;
  localparam WIN_W = MDT_TLEN_W;
  localparam ENTRY_W = DW + ROOT_W;
  localparam NUM_W = MEAN_W + 2;
  localparam SNR_W = 16;
  localparam RANGE_W = LAG_W + 8;
  localparam FRAC_W = 8;
  localparam ECHOES = 4;

  // Threshold flags per bank
  localparam FLAG_DEAD = 0;
  localparam FLAG_CLAMP = 1;
  localparam FLAG_NOBG = 2;
  localparam FLAG_HSAT = 3;
  localparam FLAGS_W = 4;

  // SNR outcome
  localparam SNR_DIVIDE = 2'd0;
  localparam SNR_ZERO = 2'd1;
  localparam SNR_FULL = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire fiv_valid;
  input wire [DW-1:0] fiv_data;
  input wire [MDT_SB_W-1:0] fiv_sb;
  input wire pil_info_valid;
  input wire [MDT_PINFO_W-1:0] pil_info;
  input wire fir_info_valid;
  input wire [MDT_FINFO_W-1:0] fir_info;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output reg pk_rec_valid;
  output reg [MDT_REC_W-1:0] pk_rec_data;
  output reg pk_rec_last;

  // ==========================================================================
  // Threshold engine
  // ==========================================================================
  reg pk_release_q;
  reg pk_release_bank_q;
  wire pk_rd_en;
  wire [SEG_W:0] pk_rd_addr;
  wire [ENTRY_W-1:0] thr_rd_data;
  wire [1:0] thr_ready;
  wire [2*MEAN_W-1:0] thr_mean;
  wire [2*ROOT_W-1:0] thr_root;
  wire [2*SHIFT_W-1:0] thr_shift;
  wire [2*WIN_W-1:0] thr_win;
  wire [2*WIN_W-1:0] thr_len;
  wire [2*MDT_BIN_W-1:0] thr_first_dead;
  wire [2*FLAGS_W-1:0] thr_flags;
  wire [2*MDT_CHAN_W-1:0] thr_chan;
  wire thr_pil_overflow;
  wire thr_fir_overflow;

  mdt_pk_thr u_thr (
      .clk                (clk),
      .rst_n              (rst_n),
      .pil_info_valid     (pil_info_valid),
      .pil_info           (pil_info),
      .fir_info_valid     (fir_info_valid),
      .fir_info           (fir_info),
      .sch_snap           (sch_snap),
      .pk_thr_release     (pk_release_q),
      .pk_thr_release_bank(pk_release_bank_q),
      .pk_thr_rd_en       (pk_rd_en),
      .pk_thr_rd_addr     (pk_rd_addr),
      .thr_rd_data        (thr_rd_data),
      .thr_ready          (thr_ready),
      .thr_mean           (thr_mean),
      .thr_root           (thr_root),
      .thr_shift          (thr_shift),
      .thr_win            (thr_win),
      .thr_len            (thr_len),
      .thr_first_dead     (thr_first_dead),
      .thr_flags          (thr_flags),
      .thr_chan           (thr_chan),
      .thr_pil_overflow   (thr_pil_overflow),
      .thr_fir_overflow   (thr_fir_overflow)
  );

  // ==========================================================================
  // Input register
  // ==========================================================================
  wire pk_take = fiv_valid && (fiv_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA);

  reg pk_valid_s1;
  reg signed [DW-1:0] pk_data_s1;
  reg pk_first_s1;
  reg pk_last_s1;
  reg [MDT_CHAN_W-1:0] pk_chan_s1;
  reg pk_snap_s1;
  reg pk_asat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_s1 <= 1'b0;
    end else begin
      pk_valid_s1 <= pk_take;
    end
  end

  always @(posedge clk) begin
    pk_data_s1  <= fiv_data;
    pk_first_s1 <= fiv_sb[MDT_SB_FIRST];
    pk_last_s1  <= fiv_sb[MDT_SB_LAST];
    pk_chan_s1  <= fiv_sb[MDT_SB_CHAN_LSB+:MDT_CHAN_W];
    pk_snap_s1  <= fiv_sb[MDT_SB_SNAP];
    pk_asat_s1  <= fiv_sb[MDT_SB_ASAT];
  end

  // ==========================================================================
  // Sample window and channel state
  // ==========================================================================
  reg [LAG_W-1:0] pk_lag_q;
  reg signed [DW-1:0] pk_win1_q;
  reg signed [DW-1:0] pk_win2_q;
  reg pk_bank_q;
  reg pk_bank_next_q;
  reg [MDT_CHAN_W-1:0] pk_chan_q;
  reg pk_snap_q;
  reg pk_asat_q;
  reg pk_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_lag_q       <= {LAG_W{1'b0}};
      pk_bank_q      <= 1'b0;
      pk_bank_next_q <= 1'b0;
      pk_chan_q      <= {MDT_CHAN_W{1'b0}};
      pk_snap_q      <= 1'b0;
      pk_asat_q      <= 1'b0;
      pk_tail_q      <= 1'b0;
    end else begin
      pk_tail_q <= pk_valid_s1 && pk_last_s1;
      if (pk_valid_s1) begin
        if (pk_first_s1) begin
          pk_lag_q       <= {LAG_W{1'b0}};
          pk_bank_q      <= pk_bank_next_q;
          pk_bank_next_q <= !pk_bank_next_q;
          pk_chan_q      <= pk_chan_s1;
          pk_snap_q      <= pk_snap_s1;
          pk_asat_q      <= pk_asat_s1;
        end else begin
          pk_lag_q  <= pk_lag_q + 1'b1;
          pk_asat_q <= pk_asat_q || pk_asat_s1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pk_valid_s1) begin
      pk_win1_q <= pk_data_s1;
      pk_win2_q <= pk_win1_q;
    end
  end

  // ==========================================================================
  // Lag evaluation and threshold read
  // ==========================================================================
  // Lag k is tested when sample k + 1 arrives. The last lag of a channel is
  // tested in the cycle after the last sample, which is free because the next
  // channel's first sample tests nothing.
  wire pk_eval_sample = pk_valid_s1 && !pk_first_s1;
  wire pk_eval = pk_eval_sample || pk_tail_q;

  wire [MDT_SNAP_W-1:0] pk_snap_ch = pk_snap_q ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                               : sch_snap[0+:MDT_SNAP_W];
  wire [MDT_SIZE_W-1:0] pk_size_ch = pk_snap_ch[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  wire [LAG_W:0] pk_n_ch = {{LAG_W{1'b0}}, 1'b1} << (4'd8 + {2'b00, pk_size_ch});
  wire [LAG_W-1:0] pk_last_lag_ch = pk_n_ch[LAG_W-1:0] - 1'b1;
  wire [WIN_W-1:0] pk_win_ch = thr_win[pk_bank_q*WIN_W+:WIN_W];

  wire [LAG_W:0] pk_reach = {1'b0, pk_lag_q} + {{(LAG_W - WIN_W + 1) {1'b0}}, pk_win_ch} - 1'b1;
  wire [LAG_W-1:0] pk_reach_clip = (pk_reach > {1'b0, pk_last_lag_ch}) ? pk_last_lag_ch
                                                                        : pk_reach[LAG_W-1:0];
  wire [LAG_W-1:0] pk_reach_seg = pk_reach_clip >> (3'd4 + {1'b0, pk_size_ch});

  assign pk_rd_en   = pk_eval;
  assign pk_rd_addr = {pk_bank_q, pk_reach_seg[SEG_W-1:0]};

  reg pk_eval_s2;
  reg pk_tail_s2;
  reg [LAG_W-1:0] pk_lag_s2;
  reg signed [DW-1:0] pk_a_s2;
  reg signed [DW-1:0] pk_c_s2;
  reg signed [DW-1:0] pk_b_s2;
  reg pk_left_s2;
  reg pk_right_s2;
  reg pk_bank_s2;
  reg [MDT_CHAN_W-1:0] pk_chan_s2;
  reg pk_snap_s2;
  reg pk_asat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_eval_s2 <= 1'b0;
      pk_tail_s2 <= 1'b0;
    end else begin
      pk_eval_s2 <= pk_eval;
      pk_tail_s2 <= pk_tail_q;
    end
  end

  always @(posedge clk) begin
    pk_lag_s2   <= pk_lag_q;
    pk_a_s2     <= pk_win2_q;
    pk_c_s2     <= pk_win1_q;
    pk_b_s2     <= pk_data_s1;
    pk_left_s2  <= (pk_lag_q != {LAG_W{1'b0}});
    pk_right_s2 <= !pk_tail_q;
    pk_bank_s2  <= pk_bank_q;
    pk_chan_s2  <= pk_chan_q;
    pk_snap_s2  <= pk_snap_q;
    pk_asat_s2  <= pk_asat_q || (pk_eval_sample && pk_asat_s1);
  end

  // ==========================================================================
  // Candidate test
  // ==========================================================================
  wire [MDT_SNAP_W-1:0] pk_snap_2 = pk_snap_s2 ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                               : sch_snap[0+:MDT_SNAP_W];
  wire [MDT_SIZE_W-1:0] pk_size_2 = pk_snap_2[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  wire pk_coded_2 = pk_snap_2[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
  wire pk_notpl_2 = pk_snap_2[MDT_SNAP_NOTPL];
  wire [LAG_W+1:0] pk_n_2 = {{(LAG_W + 1) {1'b0}}, 1'b1} << (4'd8 + {2'b00, pk_size_2});

  wire signed [DW-1:0] pk_thr_2 = thr_rd_data[ENTRY_W-1:ROOT_W];
  wire [ROOT_W-1:0] pk_factor_2 = thr_rd_data[ROOT_W-1:0];
  wire [WIN_W-1:0] pk_win_2 = thr_win[pk_bank_s2*WIN_W+:WIN_W];
  wire [WIN_W-1:0] pk_len_2 = thr_len[pk_bank_s2*WIN_W+:WIN_W];
  wire [MDT_BIN_W-1:0] pk_dead_bin_2 = thr_first_dead[pk_bank_s2*MDT_BIN_W+:MDT_BIN_W];
  wire [FLAGS_W-1:0] pk_flags_2 = thr_flags[pk_bank_s2*FLAGS_W+:FLAGS_W];

  wire [LAG_W+1:0] pk_lag_ext_2 = {2'b00, pk_lag_s2};
  wire [LAG_W+1:0] pk_coded_top_2 = pk_n_2 - {{(LAG_W - WIN_W + 2) {1'b0}}, pk_len_2};
  wire [LAG_W+1:0] pk_pulse_top_2 = pk_n_2 - MDT_TAPS;
  wire [LAG_W+1:0] pk_window_end_2 = pk_lag_ext_2 + {{(LAG_W - WIN_W + 2) {1'b0}}, pk_win_2};

  wire pk_above_2 = pk_c_s2 > pk_thr_2;
  wire pk_left_ok_2 = !pk_left_s2 || (pk_c_s2 >= pk_a_s2);
  wire pk_right_ok_2 = !pk_right_s2 || (pk_c_s2 > pk_b_s2);
  wire pk_lag_ok_2 = !pk_coded_2 || (pk_lag_ext_2 <= pk_coded_top_2);
  wire pk_dead_ok_2 = !pk_flags_2[FLAG_DEAD] || (pk_window_end_2 < {2'b00, pk_dead_bin_2});
  wire pk_skip_2 = pk_notpl_2 || pk_flags_2[FLAG_NOBG];
  wire pk_edge_2 = !pk_left_s2 || !pk_right_s2 || (!pk_coded_2 && (pk_lag_ext_2 > pk_pulse_top_2));

  wire pk_cand_2 = pk_eval_s2 && pk_above_2 && pk_left_ok_2 && pk_right_ok_2 &&
                   pk_lag_ok_2 && pk_dead_ok_2 && !pk_skip_2;

  reg pk_cand_s3;
  reg pk_tail_s3;
  reg [LAG_W-1:0] pk_lag_s3;
  reg signed [DW-1:0] pk_a_s3;
  reg signed [DW-1:0] pk_c_s3;
  reg signed [DW-1:0] pk_b_s3;
  reg pk_edge_s3;
  reg [ROOT_W-1:0] pk_factor_s3;
  reg pk_bank_s3;
  reg [MDT_CHAN_W-1:0] pk_chan_s3;
  reg pk_snap_s3;
  reg pk_asat_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_cand_s3 <= 1'b0;
      pk_tail_s3 <= 1'b0;
    end else begin
      pk_cand_s3 <= pk_cand_2;
      pk_tail_s3 <= pk_tail_s2;
    end
  end

  always @(posedge clk) begin
    pk_lag_s3    <= pk_lag_s2;
    pk_a_s3      <= pk_a_s2;
    pk_c_s3      <= pk_c_s2;
    pk_b_s3      <= pk_b_s2;
    pk_edge_s3   <= pk_edge_2;
    pk_factor_s3 <= pk_factor_2;
    pk_bank_s3   <= pk_bank_s2;
    pk_chan_s3   <= pk_chan_s2;
    pk_snap_s3   <= pk_snap_s2;
    pk_asat_s3   <= pk_asat_s2;
  end

  // ==========================================================================
  // Separation and echo count
  // ==========================================================================
  reg pk_pend_valid_q;
  reg [LAG_W-1:0] pk_pend_lag_q;
  reg signed [DW-1:0] pk_pend_a_q;
  reg signed [DW-1:0] pk_pend_c_q;
  reg signed [DW-1:0] pk_pend_b_q;
  reg pk_pend_edge_q;
  reg [ROOT_W-1:0] pk_pend_factor_q;
  reg [2:0] pk_count_q;

  wire [MDT_SNAP_W-1:0] pk_snap_3 = pk_snap_s3 ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                               : sch_snap[0+:MDT_SNAP_W];
  wire [MDT_PKSEP_W-1:0] pk_sep_3 = pk_snap_3[MDT_CFG_PKSEP_LSB+:MDT_PKSEP_W];

  wire [LAG_W-1:0] pk_distance_3 = pk_lag_s3 - pk_pend_lag_q;
  wire pk_near_3 = ({1'b0, pk_distance_3} < {{(LAG_W - MDT_PKSEP_W + 1) {1'b0}}, pk_sep_3});
  wire pk_open_3 = (pk_count_q < ECHOES);
  wire pk_take_3 = pk_cand_s3 && pk_open_3;
  wire pk_commit_3 = pk_take_3 && pk_pend_valid_q && !pk_near_3;
  wire pk_replace_3 = pk_take_3 && (!pk_pend_valid_q || (pk_near_3 && (pk_c_s3 > pk_pend_c_q)) ||
                                    (!pk_near_3 && (pk_count_q < ECHOES - 1)));

  // Pending state after this candidate, before the channel end
  wire pk_after_valid_3 = pk_replace_3 || (pk_pend_valid_q && !pk_commit_3);
  wire [2:0] pk_after_count_3 = pk_count_q + {2'b00, pk_commit_3};

  reg pk_final_q;
  reg pk_final_echo_q;
  reg [1:0] pk_final_index_q;
  reg [LAG_W-1:0] pk_final_lag_q;
  reg signed [DW-1:0] pk_final_a_q;
  reg signed [DW-1:0] pk_final_c_q;
  reg signed [DW-1:0] pk_final_b_q;
  reg pk_final_edge_q;
  reg [ROOT_W-1:0] pk_final_factor_q;
  reg pk_final_bank_q;
  reg [MDT_CHAN_W-1:0] pk_final_chan_q;
  reg pk_final_snap_q;
  reg pk_release_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_pend_valid_q   <= 1'b0;
      pk_count_q        <= 3'd0;
      pk_final_q        <= 1'b0;
      pk_release_wait_q <= 1'b0;
      pk_release_q      <= 1'b0;
      pk_release_bank_q <= 1'b0;
    end else begin
      // The bank goes back to the engine two cycles after the tail, once the
      // end record has read its channel terms.
      pk_final_q        <= 1'b0;
      pk_release_wait_q <= pk_tail_s3;
      pk_release_q      <= pk_release_wait_q;
      if (pk_tail_s3) begin
        pk_final_q        <= pk_after_count_3 < ECHOES;
        pk_pend_valid_q   <= 1'b0;
        pk_count_q        <= 3'd0;
        pk_release_bank_q <= pk_bank_s3;
      end else begin
        pk_pend_valid_q <= pk_after_valid_3;
        pk_count_q      <= pk_after_count_3;
      end
    end
  end

  always @(posedge clk) begin
    if (pk_replace_3) begin
      pk_pend_lag_q    <= pk_lag_s3;
      pk_pend_a_q      <= pk_a_s3;
      pk_pend_c_q      <= pk_c_s3;
      pk_pend_b_q      <= pk_b_s3;
      pk_pend_edge_q   <= pk_edge_s3;
      pk_pend_factor_q <= pk_factor_s3;
    end
    if (pk_tail_s3) begin
      pk_final_echo_q   <= pk_after_valid_3;
      pk_final_index_q  <= pk_after_count_3[1:0];
      pk_final_lag_q    <= pk_replace_3 ? pk_lag_s3 : pk_pend_lag_q;
      pk_final_a_q      <= pk_replace_3 ? pk_a_s3 : pk_pend_a_q;
      pk_final_c_q      <= pk_replace_3 ? pk_c_s3 : pk_pend_c_q;
      pk_final_b_q      <= pk_replace_3 ? pk_b_s3 : pk_pend_b_q;
      pk_final_edge_q   <= pk_replace_3 ? pk_edge_s3 : pk_pend_edge_q;
      pk_final_factor_q <= pk_replace_3 ? pk_factor_s3 : pk_pend_factor_q;
      pk_final_bank_q   <= pk_bank_s3;
      pk_final_chan_q   <= pk_chan_s3;
      pk_final_snap_q   <= pk_snap_s3;
    end
  end

  // ==========================================================================
  // Echo issue
  // ==========================================================================
  // A commit by distance and the channel-end record never meet: the end record
  // leaves one cycle after the tail, when the next channel has no pending
  // candidate yet.
  reg pk_iss_valid_r0;
  reg pk_iss_echo_r0;
  reg pk_iss_last_r0;
  reg [1:0] pk_iss_index_r0;
  reg [LAG_W-1:0] pk_iss_lag_r0;
  reg signed [DW-1:0] pk_iss_a_r0;
  reg signed [DW-1:0] pk_iss_c_r0;
  reg signed [DW-1:0] pk_iss_b_r0;
  reg pk_iss_edge_r0;
  reg [ROOT_W-1:0] pk_iss_factor_r0;
  reg pk_iss_bank_r0;
  reg [MDT_CHAN_W-1:0] pk_iss_chan_r0;
  reg pk_iss_snap_r0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_iss_valid_r0 <= 1'b0;
    end else begin
      pk_iss_valid_r0 <= pk_final_q || pk_commit_3;
    end
  end

  always @(posedge clk) begin
    if (pk_final_q) begin
      pk_iss_echo_r0   <= pk_final_echo_q;
      pk_iss_last_r0   <= 1'b1;
      pk_iss_index_r0  <= pk_final_echo_q ? pk_final_index_q : 2'd0;
      pk_iss_lag_r0    <= pk_final_lag_q;
      pk_iss_a_r0      <= pk_final_a_q;
      pk_iss_c_r0      <= pk_final_c_q;
      pk_iss_b_r0      <= pk_final_b_q;
      pk_iss_edge_r0   <= pk_final_edge_q;
      pk_iss_factor_r0 <= pk_final_factor_q;
      pk_iss_bank_r0   <= pk_final_bank_q;
      pk_iss_chan_r0   <= pk_final_chan_q;
      pk_iss_snap_r0   <= pk_final_snap_q;
    end else begin
      pk_iss_echo_r0   <= 1'b1;
      pk_iss_last_r0   <= (pk_count_q == ECHOES - 1);
      pk_iss_index_r0  <= pk_count_q[1:0];
      pk_iss_lag_r0    <= pk_pend_lag_q;
      pk_iss_a_r0      <= pk_pend_a_q;
      pk_iss_c_r0      <= pk_pend_c_q;
      pk_iss_b_r0      <= pk_pend_b_q;
      pk_iss_edge_r0   <= pk_pend_edge_q;
      pk_iss_factor_r0 <= pk_pend_factor_q;
      pk_iss_bank_r0   <= pk_bank_s3;
      pk_iss_chan_r0   <= pk_chan_s3;
      pk_iss_snap_r0   <= pk_snap_s3;
    end
  end

  // ==========================================================================
  // Record arithmetic, operands
  // ==========================================================================
  wire [MEAN_W-1:0] pk_mean_r0 = thr_mean[pk_iss_bank_r0*MEAN_W+:MEAN_W];
  wire [ROOT_W-1:0] pk_root_r0 = thr_root[pk_iss_bank_r0*ROOT_W+:ROOT_W];
  wire [FLAGS_W-1:0] pk_flags_r0 = thr_flags[pk_iss_bank_r0*FLAGS_W+:FLAGS_W];
  wire [MDT_SNAP_W-1:0] pk_snap_r0 = pk_iss_snap_r0 ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                                    : sch_snap[0+:MDT_SNAP_W];

  wire signed [DW+2:0] pk_a_ext_r0 = {{3{pk_iss_a_r0[DW-1]}}, pk_iss_a_r0};
  wire signed [DW+2:0] pk_b_ext_r0 = {{3{pk_iss_b_r0[DW-1]}}, pk_iss_b_r0};
  wire signed [DW+2:0] pk_c_ext_r0 = {{3{pk_iss_c_r0[DW-1]}}, pk_iss_c_r0};
  wire signed [DW+2:0] pk_diff_r0 = pk_b_ext_r0 - pk_a_ext_r0;
  wire signed [DW+2:0] pk_curv_r0 = (pk_c_ext_r0 <<< 1) - pk_a_ext_r0 - pk_b_ext_r0;
  wire [DW+2:0] pk_absdiff_r0 = pk_diff_r0[DW+2] ? -pk_diff_r0 : pk_diff_r0;
  wire signed [NUM_W-1:0] pk_num_r0 = ({{(NUM_W - DW) {pk_iss_c_r0[DW-1]}}, pk_iss_c_r0} <<< FRAC_W)
                                    - {{(NUM_W - MEAN_W) {pk_mean_r0[MEAN_W-1]}}, pk_mean_r0};

  wire signed [2*ROOT_W+1:0] pk_sig_prod;

  mdt_mul2 #(
      .A_W(ROOT_W + 1),
      .B_W(ROOT_W + 1)
  ) u_sig_mul (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, pk_root_r0}),
      .mul_b ({1'b0, pk_iss_factor_r0}),
      .mul_p (pk_sig_prod)
  );

  // Tag fields carried to the output queue
  localparam TAG_W = 1 + 1 + 2 + LAG_W + DW + 1 + 1 + MDT_CHAN_W + 1 + 4;

  reg pk_valid_r1;
  reg [TAG_W-1:0] pk_tag_r1;
  reg [DW+2:0] pk_u_r1;
  reg [DW+2:0] pk_v_r1;
  reg signed [NUM_W-1:0] pk_num_r1;
  reg signed [SHIFT_W-1:0] pk_shift_r1;
  reg pk_interp_r1;

  // A no-echo record rides the same pipeline so that records stay in order
  wire pk_interp_r0 = pk_iss_echo_r0 && !pk_iss_edge_r0;
  wire [3:0] pk_chan_flags_r0 = {
    pk_snap_r0[MDT_SNAP_NOTPL],
    pk_flags_r0[FLAG_NOBG],
    pk_flags_r0[FLAG_CLAMP] || pk_flags_r0[FLAG_NOBG],
    pk_flags_r0[FLAG_HSAT]
  };
  wire pk_neg_r0 = pk_diff_r0[DW+2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_r1 <= 1'b0;
    end else begin
      pk_valid_r1 <= pk_iss_valid_r0;
    end
  end

  always @(posedge clk) begin
    pk_tag_r1 <= {
      pk_iss_echo_r0,
      pk_iss_last_r0,
      pk_iss_index_r0,
      pk_iss_lag_r0,
      pk_iss_c_r0,
      pk_iss_edge_r0 || !pk_iss_echo_r0,
      pk_neg_r0,
      pk_iss_chan_r0,
      pk_iss_snap_r0,
      pk_chan_flags_r0
    };
    pk_u_r1 <= pk_absdiff_r0;
    pk_v_r1 <= pk_curv_r0;
    pk_num_r1 <= pk_num_r0;
    pk_shift_r1 <= thr_shift[pk_iss_bank_r0*SHIFT_W+:SHIFT_W];
    pk_interp_r1 <= pk_interp_r0;
  end

  // ==========================================================================
  // Record arithmetic, sigma and divider operands
  // ==========================================================================
  localparam IDIVIDEND_W = DW + 9;
  localparam IDIVISOR_W = DW + 3;
  localparam SDIVIDEND_W = NUM_W + FRAC_W;

  reg pk_valid_r2;
  reg [TAG_W-1:0] pk_tag_r2;
  reg signed [NUM_W-1:0] pk_num_r2;
  reg signed [SHIFT_W-1:0] pk_shift_r2;
  reg [IDIVIDEND_W-1:0] pk_idividend_r2;
  reg [IDIVISOR_W-1:0] pk_idivisor_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_r2 <= 1'b0;
    end else begin
      pk_valid_r2 <= pk_valid_r1;
    end
  end

  always @(posedge clk) begin
    pk_tag_r2   <= pk_tag_r1;
    pk_num_r2   <= pk_num_r1;
    pk_shift_r2 <= pk_shift_r1;
    if (pk_interp_r1) begin
      pk_idividend_r2 <= {pk_u_r1[DW-1:0], {FRAC_W{1'b0}}} + {{(IDIVIDEND_W - DW - 3) {1'b0}}, pk_v_r1};
      pk_idivisor_r2 <= {pk_v_r1[DW+1:0], 1'b0};
    end else begin
      pk_idividend_r2 <= {IDIVIDEND_W{1'b0}};
      pk_idivisor_r2  <= {{(IDIVISOR_W - 1) {1'b0}}, 1'b1};
    end
  end

  // sigma = sat32(r0 f 2^y), the product is ready in this stage
  localparam SIG_EXT_W = 2 * ROOT_W + 32;
  wire [SIG_EXT_W-1:0] pk_prod_ext = {{(SIG_EXT_W - 2 * ROOT_W) {1'b0}}, pk_sig_prod[2*ROOT_W-1:0]};
  wire [SHIFT_W-1:0] pk_shift_neg = -pk_shift_r2;
  wire [SIG_EXT_W-1:0] pk_sig_scaled = pk_shift_r2[SHIFT_W-1] ? (pk_prod_ext >> pk_shift_neg)
                                                             : (pk_prod_ext << pk_shift_r2);
  wire pk_sig_over = |pk_sig_scaled[SIG_EXT_W-1:SIGMA_W];
  wire [SIGMA_W-1:0] pk_sigma_r2 = pk_sig_over ? {SIGMA_W{1'b1}} : pk_sig_scaled[SIGMA_W-1:0];

  reg pk_valid_r3;
  reg [TAG_W-1:0] pk_tag_r3;
  reg signed [NUM_W-1:0] pk_num_r3;
  reg [SIGMA_W-1:0] pk_sigma_r3;
  reg [IDIVIDEND_W-1:0] pk_idividend_r3;
  reg [IDIVISOR_W-1:0] pk_idivisor_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_r3 <= 1'b0;
    end else begin
      pk_valid_r3 <= pk_valid_r2;
    end
  end

  always @(posedge clk) begin
    pk_tag_r3       <= pk_tag_r2;
    pk_num_r3       <= pk_num_r2;
    pk_sigma_r3     <= pk_sigma_r2;
    pk_idividend_r3 <= pk_idividend_r2;
    pk_idivisor_r3  <= pk_idivisor_r2;
  end

  // SNR range check before the divider
  wire pk_echo_r3 = pk_tag_r3[TAG_W-1];
  wire pk_num_pos_r3 = !pk_num_r3[NUM_W-1] && (pk_num_r3 != {NUM_W{1'b0}});
  localparam CMP_W = SIGMA_W + FRAC_W + 1;
  wire signed [CMP_W-1:0] pk_num_cmp_r3 = {{(CMP_W - NUM_W) {pk_num_r3[NUM_W-1]}}, pk_num_r3};
  wire signed [CMP_W-1:0] pk_sig256_r3 = {1'b0, pk_sigma_r3, {FRAC_W{1'b0}}};
  wire pk_num_full_r3 = pk_num_cmp_r3 >= pk_sig256_r3;
  wire [1:0] pk_snr_mode_r3 = (!pk_echo_r3 || !pk_num_pos_r3) ? SNR_ZERO
                            : pk_num_full_r3 ? SNR_FULL : SNR_DIVIDE;

  reg pk_valid_r4;
  reg [TAG_W+1:0] pk_tag_r4;
  reg [SDIVIDEND_W-1:0] pk_sdividend_r4;
  reg [SIGMA_W-1:0] pk_sdivisor_r4;
  reg [IDIVIDEND_W-1:0] pk_idividend_r4;
  reg [IDIVISOR_W-1:0] pk_idivisor_r4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_r4 <= 1'b0;
    end else begin
      pk_valid_r4 <= pk_valid_r3;
    end
  end

  always @(posedge clk) begin
    pk_tag_r4       <= {pk_snr_mode_r3, pk_tag_r3};
    pk_idividend_r4 <= pk_idividend_r3;
    pk_idivisor_r4  <= pk_idivisor_r3;
    if (pk_snr_mode_r3 == SNR_DIVIDE) begin
      pk_sdividend_r4 <= {pk_num_r3, {FRAC_W{1'b0}}};
      pk_sdivisor_r4  <= pk_sigma_r3;
    end else begin
      pk_sdividend_r4 <= {SDIVIDEND_W{1'b0}};
      pk_sdivisor_r4  <= {{(SIGMA_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Dividers
  // ==========================================================================
  wire [FRAC_W-1:0] pk_idiv_quotient;

  mdt_div #(
      .DIVIDEND_W(IDIVIDEND_W),
      .DIVISOR_W (IDIVISOR_W),
      .QUOTIENT_W(FRAC_W),
      .TAG_W     (1)
  ) u_interp_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_in_valid (pk_valid_r4),
      .div_dividend (pk_idividend_r4),
      .div_divisor  (pk_idivisor_r4),
      .div_in_tag   (1'b0),
      .div_out_valid(),
      .div_quotient (pk_idiv_quotient),
      .div_remainder(),
      .div_out_tag  ()
  );

  wire pk_sdiv_valid;
  wire [SNR_W-1:0] pk_sdiv_quotient;
  wire [TAG_W+1:0] pk_sdiv_tag;

  mdt_div #(
      .DIVIDEND_W(SDIVIDEND_W),
      .DIVISOR_W (SIGMA_W),
      .QUOTIENT_W(SNR_W),
      .TAG_W     (TAG_W + 2)
  ) u_snr_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_in_valid (pk_valid_r4),
      .div_dividend (pk_sdividend_r4),
      .div_divisor  (pk_sdivisor_r4),
      .div_in_tag   (pk_tag_r4),
      .div_out_valid(pk_sdiv_valid),
      .div_quotient (pk_sdiv_quotient),
      .div_remainder(),
      .div_out_tag  (pk_sdiv_tag)
  );

  // The interpolation divider is the shorter one, so its quotient waits
  localparam DELAY = SNR_W - FRAC_W;
  reg [FRAC_W-1:0] pk_offset_delay[0:DELAY-1];
  integer delay_index;

  always @(posedge clk) begin
    pk_offset_delay[0] <= pk_idiv_quotient;
    for (delay_index = 1; delay_index < DELAY; delay_index = delay_index + 1) begin
      pk_offset_delay[delay_index] <= pk_offset_delay[delay_index-1];
    end
  end

  // ==========================================================================
  // Record assembly
  // ==========================================================================
  wire [1:0] pk_snr_mode_o = pk_sdiv_tag[TAG_W+1:TAG_W];
  wire [TAG_W-1:0] pk_tag_o = pk_sdiv_tag[TAG_W-1:0];

  wire pk_echo_o;
  wire pk_last_o;
  wire [1:0] pk_index_o;
  wire [LAG_W-1:0] pk_lag_o;
  wire [DW-1:0] pk_amp_o;
  wire pk_edge_o;
  wire pk_neg_o;
  wire [MDT_CHAN_W-1:0] pk_chan_o;
  wire pk_snap_o;
  wire [3:0] pk_chan_flags_o;

  assign {pk_echo_o, pk_last_o, pk_index_o, pk_lag_o, pk_amp_o, pk_edge_o, pk_neg_o,
          pk_chan_o, pk_snap_o, pk_chan_flags_o} = pk_tag_o;

  wire [FRAC_W:0] pk_q_o = {1'b0, pk_offset_delay[DELAY-1]};
  wire [RANGE_W-1:0] pk_base_o = {pk_lag_o, {FRAC_W{1'b0}}};
  wire [RANGE_W-1:0] pk_range_o = pk_edge_o ? pk_base_o
                                : pk_neg_o ? pk_base_o - {{(RANGE_W - FRAC_W - 1) {1'b0}}, pk_q_o}
                                : pk_base_o + {{(RANGE_W - FRAC_W - 1) {1'b0}}, pk_q_o};
  wire [SNR_W-1:0] pk_snr_o = (pk_snr_mode_o == SNR_ZERO) ? {SNR_W{1'b0}}
                            : (pk_snr_mode_o == SNR_FULL) ? {SNR_W{1'b1}}
                            : pk_sdiv_quotient;

  // Queue entry
  localparam QE_W = 1 + 1 + 2 + 1 + 4 + MDT_CHAN_W + 1 + SNR_W + RANGE_W + DW;

  reg pk_push_q;
  reg [QE_W-1:0] pk_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_push_q <= 1'b0;
    end else begin
      pk_push_q <= pk_sdiv_valid;
    end
  end

  always @(posedge clk) begin
    pk_entry_q <= {
      pk_echo_o,
      pk_last_o,
      pk_index_o,
      pk_edge_o && pk_echo_o,
      pk_chan_flags_o,
      pk_chan_o,
      pk_snap_o,
      pk_echo_o ? pk_snr_o : {SNR_W{1'b0}},
      pk_echo_o ? pk_range_o : {RANGE_W{1'b0}},
      pk_echo_o ? pk_amp_o : {DW{1'b0}}
    };
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // A channel's records wait until its last sample has passed, because ASAT
  // covers the whole channel, and until its last record is queued.
  localparam QUEUE_DEPTH = 8;

  wire [QE_W-1:0] pk_head;
  wire pk_queue_empty;
  wire pk_asat_head;
  wire pk_asat_empty;
  reg [2:0] pk_lasts_q;
  wire pk_pop;

  mdt_fifo #(
      .WIDTH(QE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pk_push_q),
      .fifo_wdata(pk_entry_q),
      .fifo_pop  (pk_pop),
      .fifo_rdata(pk_head),
      .fifo_empty(pk_queue_empty),
      .fifo_full (),
      .fifo_count()
  );

  mdt_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_asat (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pk_tail_s3),
      .fifo_wdata(pk_asat_s3),
      .fifo_pop  (pk_pop && pk_head[QE_W-2]),
      .fifo_rdata(pk_asat_head),
      .fifo_empty(pk_asat_empty),
      .fifo_full (),
      .fifo_count()
  );

  wire pk_push_last = pk_push_q && pk_entry_q[QE_W-2];
  wire pk_pop_last = pk_pop && pk_head[QE_W-2];

  assign pk_pop = !pk_queue_empty && !pk_asat_empty && (pk_lasts_q != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_lasts_q <= 3'd0;
    end else begin
      pk_lasts_q <= pk_lasts_q + {2'b00, pk_push_last} - {2'b00, pk_pop_last};
    end
  end

  // Head fields
  wire pk_h_echo = pk_head[QE_W-1];
  wire pk_h_last = pk_head[QE_W-2];
  wire [1:0] pk_h_index = pk_head[QE_W-3-:2];
  wire pk_h_edge = pk_head[QE_W-5];
  wire [3:0] pk_h_flags = pk_head[QE_W-6-:4];
  wire [MDT_CHAN_W-1:0] pk_h_chan = pk_head[QE_W-10-:MDT_CHAN_W];
  wire pk_h_snap = pk_head[SNR_W+RANGE_W+DW];
  wire [SNR_W-1:0] pk_h_snr = pk_head[RANGE_W+DW+:SNR_W];
  wire [RANGE_W-1:0] pk_h_range = pk_head[DW+:RANGE_W];
  wire [DW-1:0] pk_h_amp = pk_head[0+:DW];

  wire [MDT_SNAP_W-1:0] pk_h_snapshot = pk_h_snap ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                                  : sch_snap[0+:MDT_SNAP_W];

  reg [MDT_REC_W-1:0] pk_record;

  always @(*) begin
    pk_record = {MDT_REC_W{1'b0}};
    pk_record[MDT_REC_TYPE_LSB+:4] = pk_h_echo ? MDT_REC_TYPE_ECHO : MDT_REC_TYPE_NONE;
    pk_record[MDT_REC_CHAN_LSB+:MDT_CHAN_W] = pk_h_chan;
    pk_record[MDT_REC_INDEX_LSB+:2] = pk_h_index;
    pk_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_EDGE] = pk_h_edge;
    pk_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_HSAT] = pk_h_flags[0];
    pk_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_CLAMP] = pk_h_flags[1];
    pk_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_ASAT] = pk_asat_head && !pk_h_flags[3];
    pk_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_NOTPL] = pk_h_flags[3];
    pk_record[MDT_REC_FLAGS_LSB+MDT_RFLAG_NOBG] = pk_h_flags[2];
    pk_record[MDT_REC_FRAME_LSB+:MDT_FRAME_W] = pk_h_snapshot[MDT_SNAP_FRAME_LSB+:MDT_FRAME_W];
    pk_record[MDT_REC_SNR_LSB+:SNR_W] = pk_h_snr;
    pk_record[MDT_REC_RANGE_LSB+:RANGE_W] = pk_h_range;
    pk_record[MDT_REC_AMP_LSB+:DW] = pk_h_amp;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_rec_valid <= 1'b0;
      pk_rec_last  <= 1'b0;
    end else begin
      pk_rec_valid <= pk_pop;
      pk_rec_last  <= pk_pop && pk_h_last;
    end
  end

  always @(posedge clk) begin
    if (pk_pop) begin
      pk_rec_data <= pk_record;
    end
  end

endmodule
