// ============================================================================
// mdt_sch.v : buffer ownership, frame snapshots and lane jobs
// ============================================================================

module mdt_sch (
    clk,
    rst_n,
    reg_cfg,
    reg_cfg_lock,
    reg_run,
    reg_stop,
    reg_tpl_load,
    reg_tpl_valid,
    reg_tpl_rd_data,
    hst_sweep_busy,
    hst_drained,
    hst_rd_valid,
    hst_rd_count,
    hst_rd_last,
    hst_rd_done,
    hst_sat_inc,
    seq_frame_start,
    seq_shots_done,
    seq_shot_timeout,
    seq_stall_cycles,
    tdc_frame_closed,
    tdc_frame_drops,
    tdc_early,
    tdc_accepted,
    reg_tpl_scan,
    reg_tpl_tmax,
    reg_tpl_tsum,
    pk_rec_valid,
    pk_rec_last,
    sch_acq_snap,
    sch_snap,
    sch_seq_pending,
    sch_seq_admit,
    sch_seq_buf,
    sch_rd_start,
    sch_rd_chan,
    sch_rd_buf,
    sch_rd_size,
    sch_tpl_rd_en,
    sch_tpl_rd_addr,
    sch_tpl_job,
    sch_lane_valid,
    sch_lane_data,
    sch_lane_sb,
    sch_lane_early,
    sch_lane_info,
    sch_wr_frame_valid,
    sch_wr_frame,
    sch_running,
    sch_busy,
    sch_buf_state,
    sch_no_template
);

  `include "mdt_defs.vh"

  parameter NUM_CHANNELS = 16;
  parameter NUM_LANES = 2;
  parameter MAX_BINS = 2048;

  localparam NC = NUM_CHANNELS;
  localparam NL = NUM_LANES;
  localparam LANE_W = (NL > 1) ? $clog2(NL) : 1;
  localparam NCH_W = $clog2(NC + 1);
  localparam BACKLOG_W = 17;
  localparam LIMIT_W = MDT_SHOTS_W + MDT_PERIOD_W + 2;
  localparam QUEUE_DEPTH = 4;
  localparam QPTR_W = 3;
  localparam TPL_CNT_W = $clog2(MAX_BINS);
  localparam [NCH_W-1:0] TWO_JOBS = 2;
  localparam [NCH_W-1:0] LANES_M1 = NL - 1;
  localparam [BACKLOG_W-1:0] FLUSH_TAIL = 14;
  localparam [BACKLOG_W-1:0] FLUSH_TAIL_M1 = 13;

  input wire clk;
  input wire rst_n;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire sch_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(sch_rst_n)
  );

  input wire [MDT_CFG_W-1:0] reg_cfg;
  input wire reg_cfg_lock;
  input wire reg_run;
  input wire reg_stop;
  input wire reg_tpl_load;
  input wire reg_tpl_valid;
  input wire [MDT_TPL_W-1:0] reg_tpl_rd_data;

  input wire hst_sweep_busy;
  input wire [1:0] hst_drained;
  input wire [NL-1:0] hst_rd_valid;
  input wire [NL*MDT_CNT_W-1:0] hst_rd_count;
  input wire [NL-1:0] hst_rd_last;
  input wire [NL-1:0] hst_rd_done;
  input wire [NL-1:0] hst_sat_inc;

  input wire seq_frame_start;
  input wire seq_shots_done;
  input wire seq_shot_timeout;
  input wire [MDT_STALL_W-1:0] seq_stall_cycles;

  input wire tdc_frame_closed;
  input wire [15:0] tdc_frame_drops;
  input wire [2*NC*MDT_CNT_W-1:0] tdc_early;
  input wire [2*NC*MDT_ACC_W-1:0] tdc_accepted;

  input wire reg_tpl_scan;
  input wire [MDT_TMAX_W-1:0] reg_tpl_tmax;
  input wire [MDT_TSUM_W-1:0] reg_tpl_tsum;

  input wire [NL-1:0] pk_rec_valid;
  input wire [NL-1:0] pk_rec_last;

  output wire [MDT_SNAP_W-1:0] sch_acq_snap;
  output wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire sch_seq_pending;
  output wire sch_seq_admit;
  output wire sch_seq_buf;
  output wire [NL-1:0] sch_rd_start;
  output wire [NL-1:0] sch_rd_buf;
  output wire [NL*MDT_CHAN_W-1:0] sch_rd_chan;
  output wire [NL*MDT_SIZE_W-1:0] sch_rd_size;
  output wire sch_tpl_rd_en;
  output wire [MDT_TPL_AW-1:0] sch_tpl_rd_addr;
  output wire sch_tpl_job;
  output wire [NL-1:0] sch_lane_valid;
  output wire [NL*MDT_PIL_W-1:0] sch_lane_data;
  output wire [NL*MDT_SB_W-1:0] sch_lane_sb;
  output wire [NL*MDT_CNT_W-1:0] sch_lane_early;
  output wire [NL*MDT_JINFO_W-1:0] sch_lane_info;
  output wire sch_wr_frame_valid;
  output wire [MDT_REC_W-1:0] sch_wr_frame;
  output wire sch_running;
  output wire sch_busy;
  output wire [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
  output wire sch_no_template;

  // ==========================================================================
  // Run control
  // ==========================================================================
  reg sch_run_r;
  reg sch_run_wait_r;

  always @(posedge clk or negedge sch_rst_n) begin : p_run
    if (!sch_rst_n) begin
      sch_run_r      <= 1'b0;
      sch_run_wait_r <= 1'b0;
    end else if (reg_stop) begin
      sch_run_r      <= 1'b0;
      sch_run_wait_r <= 1'b0;
    end else if (reg_run && !sch_run_r) begin
      if (hst_sweep_busy) sch_run_wait_r <= 1'b1;
      else sch_run_r <= 1'b1;
    end else if (sch_run_wait_r && !hst_sweep_busy) begin
      sch_run_r      <= 1'b1;
      sch_run_wait_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Buffer states and snapshot slots
  // ==========================================================================
  reg [MDT_BUF_STATE_W-1:0] sch_state_r[0:1];
  reg [MDT_SNAP_W-1:0] sch_slot_r[0:1];

  wire sch_state_free0 = (sch_state_r[0] == MDT_BUF_FREE);
  wire sch_state_free1 = (sch_state_r[1] == MDT_BUF_FREE);

  assign sch_snap = {sch_slot_r[1], sch_slot_r[0]};
  assign sch_buf_state = {sch_state_r[1], sch_state_r[0]};

  // ==========================================================================
  // Frame preparation
  // ==========================================================================
  reg sch_next_buf_r;
  reg sch_last_buf_r;
  reg sch_have_snap_r;
  reg [MDT_FRAME_W-1:0] sch_frame_r;
  reg sch_prepared_r;
  reg sch_admit_r;
  reg sch_admit_ready_r;
  reg sch_prep_s1;
  reg sch_prep_s2;
  reg sch_prep_s3;
  reg sch_limit_valid_r;
  reg sch_need_tpl_s1;
  reg sch_need_tpl_s2;
  reg sch_no_template_r;
  reg sch_had_snap_r;
  reg sch_prep_tpl_r;
  reg sch_ghost_r;

  reg sch_tpl_stale_r;
  reg [MDT_SIZE_W-1:0] sch_tpl_size_r;
  reg sch_tpl_auto_r;
  reg [MDT_SCALE_W-1:0] sch_tpl_sfwd_r;

  wire [MDT_BUF_STATE_W-1:0] sch_next_state = sch_next_buf_r ? sch_state_r[1] : sch_state_r[0];
  wire [MDT_BUF_STATE_W-1:0] sch_other_state = sch_next_buf_r ? sch_state_r[0] : sch_state_r[1];

  // No preparation in the cycle of a STOP, so the STOP cancels every frame
  // not yet started, and none while a cancelled frame's template job still
  // reads its slot
  wire sch_prep_go = sch_run_r && !reg_stop && !sch_ghost_r && !hst_sweep_busy && !sch_prepared_r &&
      (sch_next_state == MDT_BUF_FREE) &&
      ((sch_other_state == MDT_BUF_FREE) || (sch_other_state == MDT_BUF_PROC));

  // Cancel of a prepared frame whose first fire has not been decided
  wire sch_cancel = reg_stop && sch_prepared_r && !seq_frame_start;
  wire sch_tpl_withdraw;
  wire sch_tpl_keep;

  // Settings of the new frame: live, or the previous snapshot under lock
  wire [MDT_SNAP_W-1:0] sch_last_slot = sch_last_buf_r ? sch_slot_r[1] : sch_slot_r[0];
  wire sch_reuse = reg_cfg_lock && sch_have_snap_r;
  wire [MDT_CFG_W-1:0] sch_cfg_sel = sch_reuse ? sch_last_slot[MDT_CFG_W-1:0] : reg_cfg;

  wire sch_sel_coded = sch_cfg_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
  wire [MDT_SIZE_W-1:0] sch_sel_size = sch_cfg_sel[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  wire [MDT_SCALE_W-1:0] sch_sel_sfwd = sch_cfg_sel[MDT_CFG_SFWD_LSB+:MDT_SCALE_W];
  wire sch_sel_auto = sch_cfg_sel[MDT_CFG_AUTO];
  wire sch_sel_notpl = sch_sel_coded && !reg_tpl_valid;

  // With AUTO set the stored spectrum does not depend on the mask
  wire sch_spectrum_differs = (sch_sel_size != sch_tpl_size_r) || (sch_sel_auto != sch_tpl_auto_r) ||
      (!sch_sel_auto && (sch_sel_sfwd != sch_tpl_sfwd_r));
  wire sch_sel_need_tpl = sch_sel_coded && reg_tpl_valid && (sch_tpl_stale_r || sch_spectrum_differs);

  always @(posedge clk or negedge sch_rst_n) begin : p_prep
    integer b;

    if (!sch_rst_n) begin
      sch_next_buf_r    <= 1'b0;
      sch_last_buf_r    <= 1'b1;
      sch_have_snap_r   <= 1'b0;
      sch_frame_r       <= {MDT_FRAME_W{1'b0}};
      sch_prepared_r    <= 1'b0;
      sch_prep_s1       <= 1'b0;
      sch_prep_s2       <= 1'b0;
      sch_prep_s3       <= 1'b0;
      sch_need_tpl_s1   <= 1'b0;
      sch_need_tpl_s2   <= 1'b0;
      sch_no_template_r <= 1'b0;
      sch_had_snap_r    <= 1'b0;
      sch_tpl_stale_r   <= 1'b1;
      sch_tpl_size_r    <= {MDT_SIZE_W{1'b0}};
      sch_tpl_auto_r    <= 1'b0;
      sch_tpl_sfwd_r    <= {MDT_SCALE_W{1'b0}};
      for (b = 0; b < 2; b = b + 1) sch_slot_r[b] <= {MDT_SNAP_W{1'b0}};
    end else begin
      sch_prep_s1       <= sch_prep_go;
      sch_prep_s2       <= sch_prep_s1 && !sch_cancel;
      sch_prep_s3       <= sch_prep_s2 && !sch_cancel;
      sch_need_tpl_s1   <= sch_prep_go && sch_sel_need_tpl;
      sch_need_tpl_s2   <= sch_need_tpl_s1 && !sch_cancel;
      sch_no_template_r <= sch_prep_go && sch_sel_notpl;

      if (sch_prep_go) begin
        sch_slot_r[sch_next_buf_r] <= {sch_frame_r, sch_sel_notpl, sch_cfg_sel};
        sch_frame_r                <= sch_frame_r + 1'b1;
        sch_last_buf_r             <= sch_next_buf_r;
        sch_next_buf_r             <= ~sch_next_buf_r;
        sch_have_snap_r            <= 1'b1;
        sch_had_snap_r             <= sch_have_snap_r;
        sch_prepared_r             <= 1'b1;
      end else if (sch_cancel) begin
        // Undo the preparation: same buffer, number and lock source next time
        sch_frame_r     <= sch_frame_r - 1'b1;
        sch_last_buf_r  <= ~sch_last_buf_r;
        sch_next_buf_r  <= sch_last_buf_r;
        sch_have_snap_r <= sch_had_snap_r;
        sch_prepared_r  <= 1'b0;
      end else if (seq_frame_start) begin
        sch_prepared_r <= 1'b0;
      end

      // A load in the cycle of an attach keeps the spectra stale, and a
      // withdrawn job leaves them stale
      if (reg_tpl_load || sch_tpl_withdraw || (sch_cancel && sch_need_tpl_s1))
        sch_tpl_stale_r <= 1'b1;
      else if (sch_prep_go && sch_sel_need_tpl) sch_tpl_stale_r <= 1'b0;

      if (sch_prep_go && sch_sel_need_tpl) begin
        sch_tpl_size_r <= sch_sel_size;
        sch_tpl_auto_r <= sch_sel_auto;
        sch_tpl_sfwd_r <= sch_sel_sfwd;
      end
    end
  end

  assign sch_acq_snap = sch_last_slot;

  // Pending is shown once the admission result is valid, so the preparation
  // pipeline never counts as a held shot
  assign sch_seq_pending = sch_prepared_r && sch_admit_ready_r && !sch_cancel;
  assign sch_seq_buf = sch_last_buf_r;
  assign sch_no_template = sch_no_template_r;

  // Snapshot fields of the frame being prepared
  wire [MDT_SIZE_W-1:0] sch_prep_size = sch_last_slot[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  wire [MDT_SHOTS_W-1:0] sch_prep_shots = sch_last_slot[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
  wire [MDT_PERIOD_W-1:0] sch_prep_period = sch_last_slot[MDT_CFG_PERIOD_LSB+:MDT_PERIOD_W];
  wire [NC-1:0] sch_prep_chen = sch_last_slot[MDT_CFG_CHEN_LSB+:NC];

  // ==========================================================================
  // Channel dealing and lane amounts
  // ==========================================================================
  reg [NC-1:0] sch_chen_s2;
  reg [NC-1:0] sch_mask_r[0:1][0:NL-1];
  reg [NCH_W-1:0] sch_nch_r[0:1][0:NL-1];
  reg [BACKLOG_W-1:0] sch_amount_r[0:1][0:NL-1];
  reg [BACKLOG_W-1:0] sch_amount_m1_r[0:1][0:NL-1];

  reg [LANE_W-1:0] sch_rank;
  reg [NC-1:0] sch_deal[0:NL-1];

  // Lane of a channel: its rank among the enabled channels, modulo the lanes
  always @(*) begin : p_deal
    integer l;
    integer c;

    for (l = 0; l < NL; l = l + 1) sch_deal[l] = {NC{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      sch_rank = rank_lane(sch_prep_chen & ((1 << c) - 1));
      for (l = 0; l < NL; l = l + 1) begin
        if (sch_prep_chen[c] && (sch_rank == l[LANE_W-1:0])) sch_deal[l][c] = 1'b1;
      end
    end
  end

  // Channels per lane: the first lanes take the odd remainder
  reg [NCH_W-1:0] sch_pop_s2[0:NL-1];
  reg [BACKLOG_W-1:0] sch_amount_s2[0:NL-1];
  reg [BACKLOG_W-1:0] sch_amount_m1_s2[0:NL-1];
  reg [NCH_W-1:0] sch_pop_total;
  reg [NCH_W-1:0] sch_pop_sum;

  always @(*) begin : p_pop
    integer l;

    sch_pop_total = popcount(sch_chen_s2);
    for (l = 0; l < NL; l = l + 1) begin
      sch_pop_sum = sch_pop_total + (LANES_M1 - l[NCH_W-1:0]);
      sch_pop_s2[l] = sch_pop_sum >> LANE_W;
      sch_amount_s2[l] = lane_amount(sch_pop_s2[l], sch_prep_size, sch_need_tpl_s2, 1'b0);
      sch_amount_m1_s2[l] = lane_amount(sch_pop_s2[l], sch_prep_size, sch_need_tpl_s2, 1'b1);
    end
  end

  // Count of set bits modulo the lane count, as a tree of LANE_W-bit sums
  function [LANE_W-1:0] rank_lane;
    input [NC-1:0] below;
    reg [LANE_W-1:0] level[0:2*NC-2];
    integer node;
    begin
      for (node = 0; node < NC; node = node + 1) begin
        level[NC-1+node] = {{(LANE_W - 1) {1'b0}}, below[node]};
      end
      for (node = NC - 2; node >= 0; node = node - 1) begin
        level[node] = level[2*node+1] + level[2*node+2];
      end
      rank_lane = level[0];
    end
  endfunction

  function [NCH_W-1:0] popcount;
    input [NC-1:0] bits;
    reg [NCH_W-1:0] level[0:2*NC-2];
    integer node;
    begin
      for (node = 0; node < NC; node = node + 1) begin
        level[NC-1+node] = {{(NCH_W - 1) {1'b0}}, bits[node]};
      end
      for (node = NC - 2; node >= 0; node = node - 1) begin
        level[node] = level[2*node+1] + level[2*node+2];
      end
      popcount = level[0];
    end
  endfunction

  // Lane amount (nch + 2) x N + 14 for a lane with channels or with the
  // flush of a template job, else zero
  function [BACKLOG_W-1:0] lane_amount;
    input [NCH_W-1:0] nch;
    input [MDT_SIZE_W-1:0] size;
    input tpl_flush;
    input minus_one;
    reg [BACKLOG_W-1:0] product;
    begin
      product = {{(BACKLOG_W - NCH_W) {1'b0}}, nch + TWO_JOBS} << {2'b10, size};
      if ((nch == {NCH_W{1'b0}}) && !tpl_flush) lane_amount = minus_one ? {BACKLOG_W{1'b1}} : {BACKLOG_W{1'b0}};
      else lane_amount = product | (minus_one ? FLUSH_TAIL_M1 : FLUSH_TAIL);
    end
  endfunction

  always @(posedge clk or negedge sch_rst_n) begin : p_amount
    integer b;
    integer l;

    if (!sch_rst_n) begin
      sch_chen_s2 <= {NC{1'b0}};
      for (b = 0; b < 2; b = b + 1) begin
        for (l = 0; l < NL; l = l + 1) begin
          sch_mask_r[b][l]      <= {NC{1'b0}};
          sch_nch_r[b][l]       <= {NCH_W{1'b0}};
          sch_amount_r[b][l]    <= {BACKLOG_W{1'b0}};
          sch_amount_m1_r[b][l] <= {BACKLOG_W{1'b1}};
        end
      end
    end else begin
      if (sch_prep_s1) begin
        sch_chen_s2 <= sch_prep_chen;
        for (l = 0; l < NL; l = l + 1) begin
          sch_mask_r[sch_last_buf_r][l] <= sch_deal[l];
        end
      end
      // The flush behind a kept template job reads no channel
      if (sch_tpl_keep) begin
        for (l = 0; l < NL; l = l + 1) begin
          sch_mask_r[sch_last_buf_r][l] <= {NC{1'b0}};
        end
      end
      if (sch_prep_s2) begin
        for (l = 0; l < NL; l = l + 1) begin
          sch_nch_r[sch_last_buf_r][l]       <= sch_pop_s2[l];
          sch_amount_r[sch_last_buf_r][l]    <= sch_amount_s2[l];
          sch_amount_m1_r[sch_last_buf_r][l] <= sch_amount_m1_s2[l];
        end
      end
    end
  end

  // ==========================================================================
  // Admission limit (CFG_SHOTS - 1) x CFG_PERIOD
  // ==========================================================================
  wire [MDT_SHOTS_W-1:0] sch_shots_m1 = sch_prep_shots - 1'b1;
  wire signed [LIMIT_W-1:0] sch_limit_p;
  reg [LIMIT_W-1:0] sch_limit_r;

  mdt_mul2 #(
      .A_W(MDT_SHOTS_W + 1),
      .B_W(MDT_PERIOD_W + 1)
  ) u_limit_mul (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a ({1'b0, sch_shots_m1}),
      .mul_b ({1'b0, sch_prep_period}),
      .mul_p (sch_limit_p)
  );

  always @(posedge clk or negedge sch_rst_n) begin : p_limit
    if (!sch_rst_n) begin
      sch_limit_r       <= {LIMIT_W{1'b0}};
      sch_limit_valid_r <= 1'b0;
    end else begin
      if (sch_prep_s3) sch_limit_r <= sch_limit_p;
      if (sch_prep_go || seq_frame_start || sch_cancel) sch_limit_valid_r <= 1'b0;
      else if (sch_prep_s3) sch_limit_valid_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Job queue, shared by the lanes with one read pointer each
  // ==========================================================================
  reg sch_q_tpl_r[0:QUEUE_DEPTH-1];
  reg sch_q_buf_r[0:QUEUE_DEPTH-1];
  reg [QPTR_W-1:0] sch_q_wr_r;
  reg [QPTR_W-1:0] sch_q_rd_r[0:NL-1];

  reg sch_push_frame;
  reg sch_push_buf;
  wire sch_push_tpl = sch_need_tpl_s1 && !sch_cancel;
  wire sch_push_flush = sch_tpl_keep;
  wire sch_push = sch_push_frame || sch_push_tpl || sch_push_flush;
  wire sch_push_is_tpl = sch_push_tpl;
  wire sch_push_entry_buf = sch_push_frame ? sch_push_buf : sch_last_buf_r;

  always @(*) begin : p_push
    sch_push_frame = 1'b0;
    sch_push_buf   = 1'b0;
    if (sch_state_r[0] == MDT_BUF_READY) begin
      sch_push_frame = 1'b1;
      sch_push_buf   = 1'b0;
    end else if (sch_state_r[1] == MDT_BUF_READY) begin
      sch_push_frame = 1'b1;
      sch_push_buf   = 1'b1;
    end
  end

  wire [NL-1:0] sch_item_done;
  wire [NL-1:0] sch_tpl_wait;
  wire [NL-1:0] sch_feed_busy;
  reg  [NL-1:0] sch_item_valid;
  reg  [NL-1:0] sch_item_tpl;
  reg  [NL-1:0] sch_item_buf;

  always @(*) begin : p_head
    integer l;

    for (l = 0; l < NL; l = l + 1) begin
      sch_item_valid[l] = (sch_q_rd_r[l] != sch_q_wr_r);
      sch_item_tpl[l]   = sch_q_tpl_r[sch_q_rd_r[l][QPTR_W-2:0]];
      sch_item_buf[l]   = sch_q_buf_r[sch_q_rd_r[l][QPTR_W-2:0]];
    end
  end

  always @(posedge clk or negedge sch_rst_n) begin : p_queue
    integer b;
    integer l;

    if (!sch_rst_n) begin
      sch_q_wr_r <= {QPTR_W{1'b0}};
      for (l = 0; l < NL; l = l + 1) sch_q_rd_r[l] <= {QPTR_W{1'b0}};
      for (b = 0; b < QUEUE_DEPTH; b = b + 1) begin
        sch_q_tpl_r[b] <= 1'b0;
        sch_q_buf_r[b] <= 1'b0;
      end
    end else begin
      // A withdrawn template job is always the newest entry
      if (sch_push) begin
        sch_q_tpl_r[sch_q_wr_r[QPTR_W-2:0]] <= sch_push_is_tpl;
        sch_q_buf_r[sch_q_wr_r[QPTR_W-2:0]] <= sch_push_entry_buf;
        sch_q_wr_r                          <= sch_q_wr_r + 1'b1;
      end else if (sch_tpl_withdraw) begin
        sch_q_wr_r <= sch_q_wr_r - 1'b1;
      end
      for (l = 0; l < NL; l = l + 1) begin
        if (sch_item_done[l]) sch_q_rd_r[l] <= sch_q_rd_r[l] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lane backlog: queued feed cycles not yet fed
  // ==========================================================================
  reg [BACKLOG_W-1:0] sch_backlog_r[0:NL-1];
  reg [BACKLOG_W-1:0] sch_backlog_max_r;
  reg [BACKLOG_W-1:0] sch_backlog_max;

  wire [MDT_SIZE_W-1:0] sch_tpl_push_size = sch_prep_size;
  wire [BACKLOG_W-1:0] sch_tpl_amount = {{(BACKLOG_W - 1) {1'b0}}, 1'b1} << {2'b10, sch_tpl_push_size};
  wire [BACKLOG_W-1:0] sch_tpl_amount_m1 = sch_tpl_amount - 1'b1;
  wire [BACKLOG_W-1:0] sch_tpl_undo = ~sch_tpl_amount + 1'b1;
  wire [BACKLOG_W-1:0] sch_tpl_undo_m1 = ~sch_tpl_amount;
  wire [BACKLOG_W-1:0] sch_flush_amount = lane_amount({NCH_W{1'b0}}, sch_prep_size, 1'b1, 1'b0);
  wire [BACKLOG_W-1:0] sch_flush_amount_m1 = lane_amount({NCH_W{1'b0}}, sch_prep_size, 1'b1, 1'b1);

  reg [BACKLOG_W-1:0] sch_backlog_step[0:NL-1];

  always @(*) begin : p_backlog_step
    integer l;

    for (l = 0; l < NL; l = l + 1) begin
      if (sch_push_frame)
        sch_backlog_step[l] = sch_lane_valid[l] ? sch_amount_m1_r[sch_push_buf][l] : sch_amount_r[sch_push_buf][l];
      else if (sch_push_tpl)
        sch_backlog_step[l] = sch_lane_valid[l] ? sch_tpl_amount_m1 : sch_tpl_amount;
      else if (sch_push_flush)
        sch_backlog_step[l] = sch_lane_valid[l] ? sch_flush_amount_m1 : sch_flush_amount;
      else if (sch_tpl_withdraw)
        sch_backlog_step[l] = sch_lane_valid[l] ? sch_tpl_undo_m1 : sch_tpl_undo;
      else sch_backlog_step[l] = sch_lane_valid[l] ? {BACKLOG_W{1'b1}} : {BACKLOG_W{1'b0}};
    end
    sch_backlog_max = {BACKLOG_W{1'b0}};
    for (l = 0; l < NL; l = l + 1) begin
      if (sch_backlog_r[l] > sch_backlog_max) sch_backlog_max = sch_backlog_r[l];
    end
  end

  always @(posedge clk or negedge sch_rst_n) begin : p_backlog
    integer l;

    if (!sch_rst_n) begin
      for (l = 0; l < NL; l = l + 1) sch_backlog_r[l] <= {BACKLOG_W{1'b0}};
      sch_backlog_max_r <= {BACKLOG_W{1'b0}};
    end else begin
      for (l = 0; l < NL; l = l + 1) sch_backlog_r[l] <= sch_backlog_r[l] + sch_backlog_step[l];
      sch_backlog_max_r <= sch_backlog_max;
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================
  wire sch_pend_free = sch_last_buf_r ? sch_state_free1 : sch_state_free0;

  always @(posedge clk or negedge sch_rst_n) begin : p_admit
    if (!sch_rst_n) begin
      sch_admit_r       <= 1'b0;
      sch_admit_ready_r <= 1'b0;
    end else begin
      sch_admit_r <= sch_prepared_r && sch_limit_valid_r && sch_pend_free && !seq_frame_start &&
          !sch_cancel && ({{(LIMIT_W - BACKLOG_W) {1'b0}}, sch_backlog_max_r} <= sch_limit_r);
      sch_admit_ready_r <= sch_prepared_r && sch_limit_valid_r && !seq_frame_start && !sch_cancel;
    end
  end

  assign sch_seq_admit = sch_admit_r && !sch_cancel;

  // ==========================================================================
  // Template job: reads the committed template for both lanes
  // ==========================================================================
  reg sch_tpl_active_r;
  reg [TPL_CNT_W-1:0] sch_tpl_count_r;
  reg [TPL_CNT_W-1:0] sch_tpl_end_r;
  reg sch_tpl_job_r;
  reg sch_tpl_valid_s1;
  reg sch_tpl_read_s1;
  reg sch_tpl_first_s1;
  reg sch_tpl_last_s1;
  reg sch_tpl_final_read_s1;
  reg sch_tpl_valid_s2;
  reg sch_tpl_read_s2;
  reg sch_tpl_first_s2;
  reg sch_tpl_last_s2;
  reg sch_tpl_final_read_s2;

  wire sch_tpl_go = (&sch_tpl_wait) && !sch_tpl_active_r && !sch_tpl_valid_s1 && !sch_tpl_valid_s2 &&
      !reg_tpl_scan;
  wire sch_tpl_read = sch_tpl_active_r && (sch_tpl_count_r < MDT_TPL_LEN);
  wire [MDT_SIZE_W-1:0] sch_tpl_size = sch_slot_r[sch_item_buf[0]][MDT_CFG_SIZE_LSB+:MDT_SIZE_W];

  always @(posedge clk or negedge sch_rst_n) begin : p_tpl
    if (!sch_rst_n) begin
      sch_tpl_active_r      <= 1'b0;
      sch_tpl_count_r       <= {TPL_CNT_W{1'b0}};
      sch_tpl_end_r         <= {TPL_CNT_W{1'b0}};
      sch_tpl_job_r         <= 1'b0;
      sch_tpl_valid_s1      <= 1'b0;
      sch_tpl_read_s1       <= 1'b0;
      sch_tpl_first_s1      <= 1'b0;
      sch_tpl_last_s1       <= 1'b0;
      sch_tpl_final_read_s1 <= 1'b0;
      sch_tpl_valid_s2      <= 1'b0;
      sch_tpl_read_s2       <= 1'b0;
      sch_tpl_first_s2      <= 1'b0;
      sch_tpl_last_s2       <= 1'b0;
      sch_tpl_final_read_s2 <= 1'b0;
    end else begin
      if (sch_tpl_go) begin
        sch_tpl_active_r <= 1'b1;
        sch_tpl_count_r  <= {TPL_CNT_W{1'b0}};
        sch_tpl_end_r    <= ({{(TPL_CNT_W - 1) {1'b0}}, 1'b1} << {2'b10, sch_tpl_size}) - 1'b1;
      end else if (sch_tpl_active_r) begin
        sch_tpl_count_r <= sch_tpl_count_r + 1'b1;
        if (sch_tpl_count_r == sch_tpl_end_r) sch_tpl_active_r <= 1'b0;
      end

      sch_tpl_valid_s1      <= sch_tpl_active_r;
      sch_tpl_read_s1       <= sch_tpl_read;
      sch_tpl_first_s1      <= sch_tpl_active_r && (sch_tpl_count_r == {TPL_CNT_W{1'b0}});
      sch_tpl_last_s1       <= sch_tpl_active_r && (sch_tpl_count_r == sch_tpl_end_r);
      sch_tpl_final_read_s1 <= sch_tpl_read && (sch_tpl_count_r == MDT_TPL_LEN - 1);

      sch_tpl_valid_s2      <= sch_tpl_valid_s1;
      sch_tpl_read_s2       <= sch_tpl_read_s1;
      sch_tpl_first_s2      <= sch_tpl_first_s1;
      sch_tpl_last_s2       <= sch_tpl_last_s1;
      sch_tpl_final_read_s2 <= sch_tpl_final_read_s1;

      // Held from the start until the last template word has returned
      if (sch_tpl_go) sch_tpl_job_r <= 1'b1;
      else if (sch_tpl_final_read_s2) sch_tpl_job_r <= 1'b0;
    end
  end

  // Read data returns two cycles after the request
  wire [MDT_PIL_W-1:0] sch_tpl_data = sch_tpl_read_s2 ? reg_tpl_rd_data : {MDT_PIL_W{1'b0}};

  assign sch_tpl_rd_en   = sch_tpl_read;
  assign sch_tpl_rd_addr = sch_tpl_count_r[MDT_TPL_AW-1:0];
  assign sch_tpl_job     = sch_tpl_job_r;

  // The statistics cannot change during a job, because LOAD_TPL is refused
  wire [MDT_JINFO_W-1:0] sch_tpl_info;
  assign sch_tpl_info[MDT_JINFO_TMAX_LSB+:MDT_TMAX_W] = reg_tpl_tmax;
  assign sch_tpl_info[MDT_JINFO_TSUM_LSB+:MDT_TSUM_W] = reg_tpl_tsum;

  // ==========================================================================
  // Lane feeders
  // ==========================================================================
  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_feed
      wire feed_buf_sel = sch_item_buf[lane];

      mdt_sch_feed #(
          .NUM_CHANNELS(NC)
      ) u_feed (
          .clk            (clk),
          .rst_n          (sch_rst_n),
          .feed_item_valid(sch_item_valid[lane]),
          .feed_item_tpl  (sch_item_tpl[lane]),
          .feed_item_buf  (feed_buf_sel),
          .feed_item_mask (sch_mask_r[feed_buf_sel][lane]),
          .feed_item_size (sch_slot_r[feed_buf_sel][MDT_CFG_SIZE_LSB+:MDT_SIZE_W]),
          .feed_item_done (sch_item_done[lane]),
          .feed_tpl_wait  (sch_tpl_wait[lane]),
          .feed_tpl_go    (sch_tpl_go),
          .feed_tpl_valid (sch_tpl_valid_s2),
          .feed_tpl_data  (sch_tpl_data),
          .feed_tpl_first (sch_tpl_first_s2),
          .feed_tpl_last  (sch_tpl_last_s2),
          .feed_tpl_info  (sch_tpl_info),
          .feed_busy      (sch_feed_busy[lane]),
          .tdc_early      (tdc_early),
          .tdc_accepted   (tdc_accepted),
          .hst_rd_valid   (hst_rd_valid[lane]),
          .hst_rd_count   (hst_rd_count[lane*MDT_CNT_W+:MDT_CNT_W]),
          .hst_rd_last    (hst_rd_last[lane]),
          .sch_rd_start   (sch_rd_start[lane]),
          .sch_rd_chan    (sch_rd_chan[lane*MDT_CHAN_W+:MDT_CHAN_W]),
          .sch_rd_buf     (sch_rd_buf[lane]),
          .sch_rd_size    (sch_rd_size[lane*MDT_SIZE_W+:MDT_SIZE_W]),
          .sch_lane_valid (sch_lane_valid[lane]),
          .sch_lane_data  (sch_lane_data[lane*MDT_PIL_W+:MDT_PIL_W]),
          .sch_lane_sb    (sch_lane_sb[lane*MDT_SB_W+:MDT_SB_W]),
          .sch_lane_early (sch_lane_early[lane*MDT_CNT_W+:MDT_CNT_W]),
          .sch_lane_info  (sch_lane_info[lane*MDT_JINFO_W+:MDT_JINFO_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Frame statistics, one set per buffer
  // ==========================================================================
  reg sch_acq_buf_r;
  reg sch_seq_active_r;
  reg sch_start_d1_r;
  reg sch_shots_done_r[0:1];
  reg sch_tmo_r[0:1];
  reg [15:0] sch_drops_r[0:1];
  reg [MDT_STALL_W-1:0] sch_stall_r[0:1];
  reg [15:0] sch_sat_r[0:1];
  reg [NL-1:0] sch_read_buf_r;

  reg [16:0] sch_sat_add[0:1];
  reg [16:0] sch_sat_sum[0:1];

  always @(*) begin : p_sat_add
    integer b;
    integer l;

    for (b = 0; b < 2; b = b + 1) begin
      sch_sat_add[b] = 17'd0;
      for (l = 0; l < NL; l = l + 1) begin
        if (hst_sat_inc[l] && (sch_read_buf_r[l] == b[0])) sch_sat_add[b] = sch_sat_add[b] + 1'b1;
      end
      sch_sat_sum[b] = {1'b0, sch_sat_r[b]} + sch_sat_add[b];
    end
  end

  always @(posedge clk or negedge sch_rst_n) begin : p_stats
    integer b;
    integer l;

    if (!sch_rst_n) begin
      sch_acq_buf_r    <= 1'b0;
      sch_seq_active_r <= 1'b0;
      sch_start_d1_r   <= 1'b0;
      for (l = 0; l < NL; l = l + 1) sch_read_buf_r[l] <= 1'b0;
      for (b = 0; b < 2; b = b + 1) begin
        sch_shots_done_r[b] <= 1'b0;
        sch_tmo_r[b]        <= 1'b0;
        sch_drops_r[b]      <= 16'd0;
        sch_stall_r[b]      <= {MDT_STALL_W{1'b0}};
        sch_sat_r[b]        <= 16'd0;
      end
    end else begin
      sch_start_d1_r <= seq_frame_start;
      if (seq_frame_start) begin
        sch_acq_buf_r    <= sch_last_buf_r;
        sch_seq_active_r <= 1'b1;
      end else if (seq_shots_done) begin
        sch_seq_active_r <= 1'b0;
      end

      for (l = 0; l < NL; l = l + 1) begin
        if (sch_rd_start[l]) sch_read_buf_r[l] <= sch_rd_buf[l];
      end

      for (b = 0; b < 2; b = b + 1) begin
        if (sch_prep_go && (sch_next_buf_r == b[0])) begin
          sch_shots_done_r[b] <= 1'b0;
          sch_tmo_r[b]        <= 1'b0;
          sch_drops_r[b]      <= 16'd0;
          sch_stall_r[b]      <= {MDT_STALL_W{1'b0}};
          sch_sat_r[b]        <= 16'd0;
        end else begin
          if (seq_shots_done && sch_seq_active_r && (sch_acq_buf_r == b[0]))
            sch_shots_done_r[b] <= 1'b1;
          if (seq_shot_timeout && sch_seq_active_r && (sch_acq_buf_r == b[0])) sch_tmo_r[b] <= 1'b1;
          if (tdc_frame_closed && (sch_acq_buf_r == b[0])) sch_drops_r[b] <= tdc_frame_drops;
          if (sch_start_d1_r && (sch_acq_buf_r == b[0])) sch_stall_r[b] <= seq_stall_cycles;
          if (sch_sat_sum[b][16]) sch_sat_r[b] <= 16'hFFFF;
          else sch_sat_r[b] <= sch_sat_sum[b][15:0];
        end
      end
    end
  end

  // ==========================================================================
  // Lane completion: cleared readouts and last records per lane
  // ==========================================================================
  reg sch_rec_buf_r[0:NL-1];
  reg [NCH_W-1:0] sch_rec_count_r[0:NL-1];
  reg sch_rec_done_r[0:1][0:NL-1];
  reg sch_clr_buf_r[0:NL-1];
  reg [NCH_W-1:0] sch_clr_count_r[0:NL-1];
  reg sch_clr_done_r[0:1][0:NL-1];
  reg sch_out_buf_r;
  reg sch_complete;

  wire [MDT_BUF_STATE_W-1:0] sch_out_state = sch_out_buf_r ? sch_state_r[1] : sch_state_r[0];

  always @(*) begin : p_complete
    integer l;

    sch_complete = (sch_out_state == MDT_BUF_PROC) && sch_shots_done_r[sch_out_buf_r];
    for (l = 0; l < NL; l = l + 1) begin
      if (!sch_rec_done_r[sch_out_buf_r][l] || !sch_clr_done_r[sch_out_buf_r][l])
        sch_complete = 1'b0;
    end
  end

  always @(posedge clk or negedge sch_rst_n) begin : p_completion
    integer b;
    integer l;

    if (!sch_rst_n) begin
      sch_out_buf_r <= 1'b0;
      for (l = 0; l < NL; l = l + 1) begin
        sch_rec_buf_r[l]   <= 1'b0;
        sch_rec_count_r[l] <= {NCH_W{1'b0}};
        sch_clr_buf_r[l]   <= 1'b0;
        sch_clr_count_r[l] <= {NCH_W{1'b0}};
        for (b = 0; b < 2; b = b + 1) begin
          sch_rec_done_r[b][l] <= 1'b0;
          sch_clr_done_r[b][l] <= 1'b0;
        end
      end
    end else begin
      for (l = 0; l < NL; l = l + 1) begin
        // Last records of the lane, counted against its oldest open frame
        if (pk_rec_valid[l] && pk_rec_last[l]) begin
          if (sch_rec_count_r[l] + 1'b1 == sch_nch_r[sch_rec_buf_r[l]][l]) begin
            sch_rec_done_r[sch_rec_buf_r[l]][l] <= 1'b1;
            sch_rec_buf_r[l]                    <= ~sch_rec_buf_r[l];
            sch_rec_count_r[l]                  <= {NCH_W{1'b0}};
          end else begin
            sch_rec_count_r[l] <= sch_rec_count_r[l] + 1'b1;
          end
        end else if ((sch_state_r[sch_rec_buf_r[l]] == MDT_BUF_PROC) &&
                     (sch_nch_r[sch_rec_buf_r[l]][l] == {NCH_W{1'b0}}) &&
                     !sch_rec_done_r[sch_rec_buf_r[l]][l]) begin
          sch_rec_done_r[sch_rec_buf_r[l]][l] <= 1'b1;
          sch_rec_buf_r[l]                    <= ~sch_rec_buf_r[l];
        end

        // Cleared readouts of the lane
        if (hst_rd_done[l]) begin
          if (sch_clr_count_r[l] + 1'b1 == sch_nch_r[sch_clr_buf_r[l]][l]) begin
            sch_clr_done_r[sch_clr_buf_r[l]][l] <= 1'b1;
            sch_clr_buf_r[l]                    <= ~sch_clr_buf_r[l];
            sch_clr_count_r[l]                  <= {NCH_W{1'b0}};
          end else begin
            sch_clr_count_r[l] <= sch_clr_count_r[l] + 1'b1;
          end
        end else if ((sch_state_r[sch_clr_buf_r[l]] == MDT_BUF_PROC) &&
                     (sch_nch_r[sch_clr_buf_r[l]][l] == {NCH_W{1'b0}}) &&
                     !sch_clr_done_r[sch_clr_buf_r[l]][l]) begin
          sch_clr_done_r[sch_clr_buf_r[l]][l] <= 1'b1;
          sch_clr_buf_r[l]                    <= ~sch_clr_buf_r[l];
        end

        if (sch_complete) begin
          sch_rec_done_r[sch_out_buf_r][l] <= 1'b0;
          sch_clr_done_r[sch_out_buf_r][l] <= 1'b0;
        end
      end
      if (sch_complete) sch_out_buf_r <= ~sch_out_buf_r;
    end
  end

  // ==========================================================================
  // Frame record
  // ==========================================================================
  reg sch_wr_valid_r;
  reg [MDT_REC_W-1:0] sch_wr_frame_r;
  reg [MDT_REC_W-1:0] sch_record;

  wire [MDT_SNAP_W-1:0] sch_out_slot = sch_out_buf_r ? sch_slot_r[1] : sch_slot_r[0];

  always @(*) begin : p_record
    sch_record = {MDT_REC_W{1'b0}};
    sch_record[MDT_REC_TYPE_LSB+:4] = MDT_REC_TYPE_FRAME;
    sch_record[MDT_FREC_FLAGS_LSB+MDT_FFLAG_CODED] = sch_out_slot[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
    sch_record[MDT_FREC_FLAGS_LSB+MDT_FFLAG_FIRST] = sch_out_slot[MDT_CFG_MODE_LSB+MDT_MODE_FIRST];
    sch_record[MDT_FREC_FLAGS_LSB+MDT_FFLAG_NOTPL] = sch_out_slot[MDT_SNAP_NOTPL];
    sch_record[MDT_FREC_FLAGS_LSB+MDT_FFLAG_SHOT_TMO] = sch_tmo_r[sch_out_buf_r];
    sch_record[MDT_FREC_FLAGS_LSB+MDT_FFLAG_BUF] = sch_out_buf_r;
    sch_record[MDT_FREC_FRAME_LSB+:MDT_FRAME_W] = sch_out_slot[MDT_SNAP_FRAME_LSB+:MDT_FRAME_W];
    sch_record[MDT_FREC_DROP_LSB+:16] = sch_drops_r[sch_out_buf_r];
    sch_record[MDT_FREC_STALL_LSB+:16] = sch_stall_r[sch_out_buf_r];
    sch_record[MDT_FREC_SAT_LSB+:16] = sch_sat_r[sch_out_buf_r];
  end

  always @(posedge clk or negedge sch_rst_n) begin : p_record_reg
    if (!sch_rst_n) begin
      sch_wr_valid_r <= 1'b0;
      sch_wr_frame_r <= {MDT_REC_W{1'b0}};
    end else begin
      sch_wr_valid_r <= sch_complete;
      if (sch_complete) sch_wr_frame_r <= sch_record;
    end
  end

  assign sch_wr_frame_valid = sch_wr_valid_r;
  assign sch_wr_frame = sch_wr_frame_r;

  // ==========================================================================
  // Buffer state machines
  // ==========================================================================
  always @(posedge clk or negedge sch_rst_n) begin : p_state
    integer b;

    if (!sch_rst_n) begin
      for (b = 0; b < 2; b = b + 1) sch_state_r[b] <= MDT_BUF_FREE;
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        case (sch_state_r[b])
          MDT_BUF_FREE:
          if (seq_frame_start && sch_prepared_r && (sch_last_buf_r == b[0]))
            sch_state_r[b] <= MDT_BUF_ACQ;
          MDT_BUF_ACQ:
          if (tdc_frame_closed && (sch_acq_buf_r == b[0])) sch_state_r[b] <= MDT_BUF_DRAIN;
          MDT_BUF_DRAIN: if (hst_drained[b]) sch_state_r[b] <= MDT_BUF_READY;
          MDT_BUF_READY:
          if (sch_push_frame && (sch_push_buf == b[0])) sch_state_r[b] <= MDT_BUF_PROC;
          MDT_BUF_PROC: if (sch_complete && (sch_out_buf_r == b[0])) sch_state_r[b] <= MDT_BUF_FREE;
          default: sch_state_r[b] <= MDT_BUF_FREE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  reg  sch_busy_r;
  wire sch_queue_busy;
  reg  sch_queue_busy_c;

  always @(*) begin : p_queue_busy
    integer l;

    sch_queue_busy_c = 1'b0;
    for (l = 0; l < NL; l = l + 1) begin
      if (sch_item_valid[l] || sch_feed_busy[l]) sch_queue_busy_c = 1'b1;
    end
  end

  assign sch_queue_busy = sch_queue_busy_c;

  always @(posedge clk or negedge sch_rst_n) begin : p_busy
    if (!sch_rst_n) sch_busy_r <= 1'b0;
    else
      sch_busy_r <= !sch_state_free0 || !sch_state_free1 || sch_prepared_r || sch_prep_go ||
          sch_queue_busy || sch_tpl_active_r || sch_wr_valid_r;
  end

  assign sch_running = sch_run_r;
  assign sch_busy = sch_busy_r;

  // ==========================================================================
  // Template job of a cancelled frame
  // ==========================================================================
  // Template jobs start in queue order, so the prepared frame's job, the
  // newest, has not started while any queued job has not
  reg [1:0] sch_tpl_unstarted_r;

  wire sch_tpl_own_waits = (sch_tpl_unstarted_r != {1'b0, sch_tpl_go});

  assign sch_tpl_withdraw = sch_cancel && sch_prep_tpl_r && sch_tpl_own_waits;
  assign sch_tpl_keep = sch_cancel && sch_prep_tpl_r && !sch_tpl_own_waits;

  always @(posedge clk or negedge sch_rst_n) begin : p_cancel
    if (!sch_rst_n) begin
      sch_tpl_unstarted_r <= 2'd0;
      sch_prep_tpl_r      <= 1'b0;
      sch_ghost_r         <= 1'b0;
    end else begin
      sch_tpl_unstarted_r <= sch_tpl_unstarted_r + {1'b0, sch_push_tpl} - {1'b0, sch_tpl_go} -
          {1'b0, sch_tpl_withdraw};

      if (sch_push_tpl) sch_prep_tpl_r <= 1'b1;
      else if (sch_prep_go || sch_cancel || seq_frame_start) sch_prep_tpl_r <= 1'b0;

      // The slot of the cancelled buffer is kept until its job and flush
      // have been fed, then the next preparation may take the buffer
      if (sch_tpl_keep) sch_ghost_r <= 1'b1;
      else if (!sch_queue_busy) sch_ghost_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Supported lane counts
  // ==========================================================================
  // The deal takes ranks modulo 2^LANE_W and divides the channel count by a
  // shift, so only a power of two from 2 up is a valid lane count
  generate
    if ((1 << LANE_W) != NL) begin : g_lanes_unsupported
      mdt_sch_lane_count_not_supported u_missing ();
    end
  endgenerate

endmodule
