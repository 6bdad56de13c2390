// ============================================================================
// mdt_pk_cand.v : lag tests, separation and echo issue
// ============================================================================

module mdt_pk_cand (
    clk,
    rst_n,
    fiv_valid,
    fiv_data,
    fiv_sb,
    sch_snap,
    thr_rd_data,
    thr_win,
    thr_len,
    thr_first_dead,
    thr_flags,
    pk_thr_rd_en,
    pk_thr_rd_addr,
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
    pk_emit_asat
);

  `include "mdt_defs.vh"

  localparam DW = MDT_DATA_W;
  localparam LAG_W = MDT_BIN_W;
  localparam ROOT_W = 14;
  localparam SEG_W = 4;
  localparam WIN_W = MDT_TLEN_W;
  localparam ENTRY_W = DW + ROOT_W;
  localparam ECHOES = 4;
  localparam COUNT_W = 3;

  // Kept survivor: {factor, edge, b, c, a, lag}
  localparam FIELD_LAG = 0;
  localparam FIELD_A = LAG_W;
  localparam FIELD_C = LAG_W + DW;
  localparam FIELD_B = LAG_W + 2 * DW;
  localparam FIELD_EDGE = LAG_W + 3 * DW;
  localparam FIELD_FACTOR = LAG_W + 3 * DW + 1;
  localparam KEEP_W = LAG_W + 3 * DW + 1 + ROOT_W;

  // Separation ring: 32 entries cover 63 lags, candidates being two apart
  localparam RING = 32;
  localparam RING_AW = 5;
  localparam DIST_W = 6;

  // Threshold flags per bank
  localparam FLAG_DEAD = 0;
  localparam FLAG_NOBG = 2;
  localparam FLAGS_W = 4;

  input wire clk;
  input wire rst_n;
  input wire fiv_valid;
  input wire [DW-1:0] fiv_data;
  input wire [MDT_SB_W-1:0] fiv_sb;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  input wire [ENTRY_W-1:0] thr_rd_data;
  input wire [2*WIN_W-1:0] thr_win;
  input wire [2*WIN_W-1:0] thr_len;
  input wire [2*MDT_BIN_W-1:0] thr_first_dead;
  input wire [2*FLAGS_W-1:0] thr_flags;
  output wire pk_thr_rd_en;
  output wire [SEG_W:0] pk_thr_rd_addr;
  output wire pk_emit_valid;
  output wire pk_emit_echo;
  output wire pk_emit_last;
  output wire pk_emit_end;
  output wire [1:0] pk_emit_index;
  output wire [LAG_W-1:0] pk_emit_lag;
  output wire [DW-1:0] pk_emit_a;
  output wire [DW-1:0] pk_emit_c;
  output wire [DW-1:0] pk_emit_b;
  output wire pk_emit_edge;
  output wire [ROOT_W-1:0] pk_emit_factor;
  output wire pk_emit_bank;
  output wire [MDT_CHAN_W-1:0] pk_emit_chan;
  output wire pk_emit_snap;
  output wire pk_emit_asat;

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

  assign pk_thr_rd_en   = pk_eval;
  assign pk_thr_rd_addr = {pk_bank_q, pk_reach_seg[SEG_W-1:0]};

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
  wire [LAG_W+1:0] pk_coded_end_2 = pk_lag_ext_2 + {{(LAG_W - WIN_W + 2) {1'b0}}, pk_len_2};
  wire [LAG_W+1:0] pk_pulse_top_2 = pk_n_2 - MDT_TAPS;
  wire [LAG_W+1:0] pk_window_end_2 = pk_lag_ext_2 + {{(LAG_W - WIN_W + 2) {1'b0}}, pk_win_2};

  wire pk_above_2 = pk_c_s2 > pk_thr_2;
  wire pk_left_ok_2 = !pk_left_s2 || (pk_c_s2 >= pk_a_s2);
  wire pk_right_ok_2 = !pk_right_s2 || (pk_c_s2 > pk_b_s2);
  wire pk_lag_ok_2 = !pk_coded_2 || (pk_coded_end_2 <= pk_n_2);
  wire pk_dead_ok_2 = !pk_flags_2[FLAG_DEAD] || (pk_window_end_2 < {2'b00, pk_dead_bin_2});
  wire pk_skip_2 = pk_notpl_2 || pk_flags_2[FLAG_NOBG];
  wire pk_edge_2 = !pk_left_s2 || !pk_right_s2 || (!pk_coded_2 && (pk_lag_ext_2 > pk_pulse_top_2));

  wire pk_cand_2 = pk_eval_s2 && pk_above_2 && pk_left_ok_2 && pk_right_ok_2 &&
                   pk_lag_ok_2 && pk_dead_ok_2 && !pk_skip_2;

  reg pk_eval_s3;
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
      pk_eval_s3 <= 1'b0;
      pk_cand_s3 <= 1'b0;
      pk_tail_s3 <= 1'b0;
    end else begin
      pk_eval_s3 <= pk_eval_s2;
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
  // Separation
  // ==========================================================================
  // The ring keeps every candidate of the last SEP - 1 lags in lag order. A
  // candidate survives the earlier ones when no ring entry in its window is
  // as large. At most one survivor is pending: a later survivor within SEP is
  // larger and removes it, and the pending one is an echo once SEP lags have
  // passed without one.
  wire [MDT_SNAP_W-1:0] pk_snap_3 = pk_snap_s3 ? sch_snap[MDT_SNAP_W+:MDT_SNAP_W]
                                               : sch_snap[0+:MDT_SNAP_W];
  wire [DIST_W-1:0] pk_sep_3 = pk_snap_3[MDT_CFG_PKSEP_LSB+:DIST_W];

  reg [RING-1:0] pk_ring_valid_q;
  reg signed [DW-1:0] pk_ring_value_q[0:RING-1];
  reg [DIST_W-1:0] pk_ring_lag_q[0:RING-1];
  reg [RING_AW-1:0] pk_ring_head_q;
  reg [RING_AW-1:0] pk_ring_tail_q;

  wire [DIST_W-1:0] pk_head_dist_3 = pk_lag_s3[DIST_W-1:0] - pk_ring_lag_q[pk_ring_head_q];
  wire pk_head_expire_3 = pk_eval_s3 && pk_ring_valid_q[pk_ring_head_q] &&
                          (pk_head_dist_3 >= pk_sep_3);
  wire [RING-1:0] pk_head_mask_3 = {{(RING - 1) {1'b0}}, pk_head_expire_3} << pk_ring_head_q;

  reg [RING-1:0] pk_ring_ge_3;
  integer ring_index;

  always @(*) begin
    for (ring_index = 0; ring_index < RING; ring_index = ring_index + 1) begin
      pk_ring_ge_3[ring_index] = (pk_ring_value_q[ring_index] >= pk_c_s3);
    end
  end

  wire pk_blocked_3 = |(pk_ring_valid_q & ~pk_head_mask_3 & pk_ring_ge_3);
  wire pk_insert_3 = pk_cand_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_ring_valid_q <= {RING{1'b0}};
      pk_ring_head_q  <= {RING_AW{1'b0}};
      pk_ring_tail_q  <= {RING_AW{1'b0}};
    end else if (pk_tail_s3) begin
      pk_ring_valid_q <= {RING{1'b0}};
      pk_ring_head_q  <= {RING_AW{1'b0}};
      pk_ring_tail_q  <= {RING_AW{1'b0}};
    end else begin
      if (pk_head_expire_3) begin
        pk_ring_valid_q[pk_ring_head_q] <= 1'b0;
        pk_ring_head_q <= pk_ring_head_q + 1'b1;
      end
      if (pk_insert_3) begin
        pk_ring_valid_q[pk_ring_tail_q] <= 1'b1;
        pk_ring_tail_q <= pk_ring_tail_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pk_insert_3) begin
      pk_ring_value_q[pk_ring_tail_q] <= pk_c_s3;
      pk_ring_lag_q[pk_ring_tail_q]   <= pk_lag_s3[DIST_W-1:0];
    end
  end

  // Pending survivor
  reg pk_pend_valid_q;
  reg [LAG_W-1:0] pk_pend_lag_q;
  reg signed [DW-1:0] pk_pend_a_q;
  reg signed [DW-1:0] pk_pend_c_q;
  reg signed [DW-1:0] pk_pend_b_q;
  reg pk_pend_edge_q;
  reg [ROOT_W-1:0] pk_pend_factor_q;

  wire [LAG_W-1:0] pk_pend_dist_3 = pk_lag_s3 - pk_pend_lag_q;
  wire pk_pend_expire_3 = pk_eval_s3 && pk_pend_valid_q &&
                          ({1'b0, pk_pend_dist_3} >= {{(LAG_W - DIST_W + 1) {1'b0}}, pk_sep_3});
  wire pk_issue_3 = pk_pend_expire_3;
  wire pk_survive_3 = pk_cand_s3 && !pk_blocked_3;
  wire pk_after_valid_3 = pk_survive_3 || (pk_pend_valid_q && !pk_pend_expire_3);

  always @(posedge clk) begin
    if (pk_survive_3) begin
      pk_pend_lag_q    <= pk_lag_s3;
      pk_pend_a_q      <= pk_a_s3;
      pk_pend_c_q      <= pk_c_s3;
      pk_pend_b_q      <= pk_b_s3;
      pk_pend_edge_q   <= pk_edge_s3;
      pk_pend_factor_q <= pk_factor_s3;
    end
  end

  // Channel end. The pending survivor keeps its registers for one more cycle,
  // when the next channel's lag 0 may be tested but cannot issue.
  reg pk_final_q;
  reg pk_final_pend_q;
  reg pk_final_bank_q;
  reg [MDT_CHAN_W-1:0] pk_final_chan_q;
  reg pk_final_snap_q;
  reg pk_final_asat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_pend_valid_q <= 1'b0;
      pk_final_q      <= 1'b0;
      pk_final_pend_q <= 1'b0;
    end else begin
      pk_final_q <= pk_tail_s3;
      if (pk_tail_s3) begin
        pk_final_pend_q <= pk_after_valid_3;
        pk_pend_valid_q <= 1'b0;
      end else begin
        pk_pend_valid_q <= pk_after_valid_3;
      end
    end
  end

  always @(posedge clk) begin
    if (pk_tail_s3) begin
      pk_final_bank_q <= pk_bank_s3;
      pk_final_chan_q <= pk_chan_s3;
      pk_final_snap_q <= pk_snap_s3;
      pk_final_asat_q <= pk_asat_s3;
    end
  end

  // ==========================================================================
  // Stage s4: four largest survivors
  // ==========================================================================
  // Survivors arrive in lag order and the table is kept in lag order. A full
  // table gives up its smallest entry, the farthest of equal ones, to a
  // strictly larger survivor, and the entries above it move down one place.
  reg pk_keep_valid_s4;
  reg pk_keep_end_s4;
  reg [KEEP_W-1:0] pk_keep_entry_s4;

  wire pk_keep_3 = pk_issue_3 || (pk_final_q && pk_final_pend_q);
  wire [KEEP_W-1:0] pk_pend_entry = {
    pk_pend_factor_q, pk_pend_edge_q, pk_pend_b_q, pk_pend_c_q, pk_pend_a_q, pk_pend_lag_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_keep_valid_s4 <= 1'b0;
      pk_keep_end_s4   <= 1'b0;
    end else begin
      pk_keep_valid_s4 <= pk_keep_3;
      pk_keep_end_s4   <= pk_final_q;
    end
  end

  always @(posedge clk) begin
    if (pk_keep_3) begin
      pk_keep_entry_s4 <= pk_pend_entry;
    end
  end

  reg [KEEP_W-1:0] pk_top_q[0:ECHOES-1];
  reg [COUNT_W-1:0] pk_top_count_q;

  wire signed [DW-1:0] pk_keep_c_4 = pk_keep_entry_s4[FIELD_C+:DW];
  wire pk_top_full_4 = (pk_top_count_q == ECHOES);

  reg signed [DW-1:0] pk_top_c_4[0:ECHOES-1];
  reg [ECHOES-1:0] pk_victim_4;
  reg [ECHOES-1:0] pk_larger_4;
  reg [ECHOES-1:0] pk_move_4;
  integer top_index;
  integer other_index;

  always @(*) begin
    for (top_index = 0; top_index < ECHOES; top_index = top_index + 1) begin
      pk_top_c_4[top_index] = pk_top_q[top_index][FIELD_C+:DW];
    end
    for (top_index = 0; top_index < ECHOES; top_index = top_index + 1) begin
      pk_victim_4[top_index] = 1'b1;
      for (other_index = 0; other_index < ECHOES; other_index = other_index + 1) begin
        if (other_index < top_index && pk_top_c_4[top_index] > pk_top_c_4[other_index]) begin
          pk_victim_4[top_index] = 1'b0;
        end
        if (other_index > top_index && pk_top_c_4[top_index] >= pk_top_c_4[other_index]) begin
          pk_victim_4[top_index] = 1'b0;
        end
      end
      pk_larger_4[top_index] = pk_keep_c_4 > pk_top_c_4[top_index];
    end
    pk_move_4[0] = pk_victim_4[0];
    for (top_index = 1; top_index < ECHOES; top_index = top_index + 1) begin
      pk_move_4[top_index] = pk_move_4[top_index-1] || pk_victim_4[top_index];
    end
  end

  wire pk_replace_4 = pk_keep_valid_s4 && pk_top_full_4 && |(pk_victim_4 & pk_larger_4);
  wire pk_append_4 = pk_keep_valid_s4 && !pk_top_full_4;

  reg [KEEP_W-1:0] pk_top_next_4[0:ECHOES-1];
  reg [COUNT_W-1:0] pk_top_count_next_4;

  always @(*) begin
    for (top_index = 0; top_index < ECHOES; top_index = top_index + 1) begin
      pk_top_next_4[top_index] = pk_top_q[top_index];
      if (pk_append_4 && pk_top_count_q == top_index[COUNT_W-1:0]) begin
        pk_top_next_4[top_index] = pk_keep_entry_s4;
      end
      if (pk_replace_4 && pk_move_4[top_index]) begin
        pk_top_next_4[top_index] = (top_index == ECHOES - 1) ? pk_keep_entry_s4
                                                             : pk_top_q[(top_index+1)%ECHOES];
      end
    end
    pk_top_count_next_4 = pk_top_count_q + {{(COUNT_W - 1) {1'b0}}, pk_append_4};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_top_count_q <= {COUNT_W{1'b0}};
    end else if (pk_keep_end_s4) begin
      pk_top_count_q <= {COUNT_W{1'b0}};
    end else begin
      pk_top_count_q <= pk_top_count_next_4;
    end
  end

  always @(posedge clk) begin
    for (top_index = 0; top_index < ECHOES; top_index = top_index + 1) begin
      pk_top_q[top_index] <= pk_top_next_4[top_index];
    end
  end

  // ==========================================================================
  // Echo issue
  // ==========================================================================
  // The table moves to the issue buffer at the channel end and leaves in lag
  // order, one echo a cycle. A channel without echoes gives the no-echo
  // record. The next channel's end is at least 256 cycles away.
  reg [KEEP_W-1:0] pk_out_q[0:ECHOES-1];
  reg pk_out_active_q;
  reg [COUNT_W-1:0] pk_out_left_q;
  reg [1:0] pk_out_index_q;

  wire pk_out_final = (pk_out_left_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_out_active_q <= 1'b0;
      pk_out_left_q   <= {COUNT_W{1'b0}};
      pk_out_index_q  <= 2'd0;
    end else if (pk_keep_end_s4) begin
      pk_out_active_q <= 1'b1;
      pk_out_left_q   <= pk_top_count_next_4;
      pk_out_index_q  <= 2'd0;
    end else if (pk_out_active_q) begin
      pk_out_active_q <= !pk_out_final;
      pk_out_left_q   <= pk_out_left_q - 1'b1;
      pk_out_index_q  <= pk_out_index_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (top_index = 0; top_index < ECHOES; top_index = top_index + 1) begin
      if (pk_keep_end_s4) begin
        pk_out_q[top_index] <= pk_top_next_4[top_index];
      end else if (pk_out_active_q) begin
        pk_out_q[top_index] <= pk_out_q[(top_index+1)%ECHOES];
      end
    end
  end

  wire [KEEP_W-1:0] pk_out_head = pk_out_q[0];

  assign pk_emit_valid = pk_out_active_q;
  assign pk_emit_end = pk_out_active_q && pk_out_final;
  assign pk_emit_echo = (pk_out_left_q != {COUNT_W{1'b0}});
  assign pk_emit_last = pk_out_final;
  assign pk_emit_index = pk_out_index_q;
  assign pk_emit_bank = pk_final_bank_q;
  assign pk_emit_lag = pk_out_head[FIELD_LAG+:LAG_W];
  assign pk_emit_a = pk_out_head[FIELD_A+:DW];
  assign pk_emit_c = pk_out_head[FIELD_C+:DW];
  assign pk_emit_b = pk_out_head[FIELD_B+:DW];
  assign pk_emit_edge = pk_out_head[FIELD_EDGE];
  assign pk_emit_factor = pk_out_head[FIELD_FACTOR+:ROOT_W];
  assign pk_emit_chan = pk_final_chan_q;
  assign pk_emit_snap = pk_final_snap_q;
  assign pk_emit_asat = pk_final_asat_q;

endmodule
