// ============================================================================
// mdt_sch_fv.sv : buffer ownership proof harness, 2 channels
// ============================================================================

module mdt_sch_fv (
    clk,
    reset_request,
    cfg_mode,
    cfg_size,
    cfg_shots,
    cfg_period,
    cfg_chen,
    cfg_lock,
    run,
    stop,
    tpl_load,
    tpl_valid,
    tpl_scan,
    tpl_rd_data,
    sweep_busy,
    drained,
    rd_valid,
    rd_last,
    rd_done,
    sat_inc,
    frame_start,
    shots_done,
    shot_timeout,
    frame_closed,
    rec_valid,
    rec_last
);

  `include "mdt_defs.vh"

  localparam NC = 2;
  localparam NL = 2;

  // Inputs of the top are free in every step
  input logic clk;
  input logic reset_request;
  input logic [2:0] cfg_mode;
  input logic [1:0] cfg_size;
  input logic [1:0] cfg_shots;
  input logic [1:0] cfg_period;
  input logic [NC-1:0] cfg_chen;
  input logic cfg_lock;
  input logic run;
  input logic stop;
  input logic tpl_load;
  input logic tpl_valid;
  input logic tpl_scan;
  input logic [MDT_TPL_W-1:0] tpl_rd_data;
  input logic sweep_busy;
  input logic [1:0] drained;
  input logic [NL-1:0] rd_valid;
  input logic [NL-1:0] rd_last;
  input logic [NL-1:0] rd_done;
  input logic [NL-1:0] sat_inc;
  input logic frame_start;
  input logic shots_done;
  input logic shot_timeout;
  input logic frame_closed;
  input logic [NL-1:0] rec_valid;
  input logic [NL-1:0] rec_last;

  // ==========================================================================
  // Reset in the first cycle, and again whenever requested
  // ==========================================================================
  logic in_reset = 1'b1;
  logic rst_n;

  always @(posedge clk) in_reset <= 1'b0;

  assign rst_n = !in_reset && !reset_request;

  // ==========================================================================
  // Settings: the fields the scheduler decides on are free
  // ==========================================================================
  logic [MDT_CFG_W-1:0] reg_cfg;

  always @(*) begin
    reg_cfg = '0;
    reg_cfg[MDT_CFG_SIZE_LSB+:MDT_SIZE_W] = cfg_size;
    reg_cfg[MDT_CFG_MODE_LSB+:MDT_MODE_W] = cfg_mode;
    reg_cfg[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W] = {10'd0, cfg_shots};
    reg_cfg[MDT_CFG_PERIOD_LSB+:MDT_PERIOD_W] = {14'd0, cfg_period};
    reg_cfg[MDT_CFG_CHEN_LSB+:NC] = cfg_chen;
  end

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  wire [MDT_SNAP_W-1:0] sch_acq_snap;
  wire [2*MDT_SNAP_W-1:0] sch_snap;
  wire sch_seq_pending;
  wire sch_seq_admit;
  wire sch_seq_buf;
  wire [NL-1:0] sch_rd_start;
  wire [NL-1:0] sch_rd_buf;
  wire [NL*MDT_CHAN_W-1:0] sch_rd_chan;
  wire [NL*MDT_SIZE_W-1:0] sch_rd_size;
  wire sch_tpl_rd_en;
  wire [MDT_TPL_AW-1:0] sch_tpl_rd_addr;
  wire sch_tpl_job;
  wire [NL-1:0] sch_lane_valid;
  wire [NL*MDT_PIL_W-1:0] sch_lane_data;
  wire [NL*MDT_SB_W-1:0] sch_lane_sb;
  wire [NL*MDT_CNT_W-1:0] sch_lane_early;
  wire [NL*MDT_JINFO_W-1:0] sch_lane_info;
  wire sch_wr_frame_valid;
  wire [MDT_REC_W-1:0] sch_wr_frame;
  wire sch_running;
  wire sch_busy;
  wire [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
  wire sch_no_template;

  mdt_sch #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL),
      .MAX_BINS    (2048)
  ) u_sch (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_cfg           (reg_cfg),
      .reg_cfg_lock      (cfg_lock),
      .reg_run           (run),
      .reg_stop          (stop),
      .reg_tpl_load      (tpl_load),
      .reg_tpl_valid     (tpl_valid),
      .reg_tpl_rd_data   (tpl_rd_data),
      .hst_sweep_busy    (sweep_busy),
      .hst_drained       (drained),
      .hst_rd_valid      (rd_valid),
      .hst_rd_count      ({NL * MDT_CNT_W{1'b0}}),
      .hst_rd_last       (rd_last),
      .hst_rd_done       (rd_done),
      .hst_sat_inc       (sat_inc),
      .seq_frame_start   (frame_start),
      .seq_shots_done    (shots_done),
      .seq_shot_timeout  (shot_timeout),
      .seq_stall_cycles  (16'd0),
      .tdc_frame_closed  (frame_closed),
      .tdc_frame_drops   (16'd0),
      .tdc_early         ({2 * NC * MDT_CNT_W{1'b0}}),
      .tdc_accepted      ({2 * NC * MDT_ACC_W{1'b0}}),
      .reg_tpl_scan      (tpl_scan),
      .reg_tpl_tmax      ({MDT_TMAX_W{1'b0}}),
      .reg_tpl_tsum      ({MDT_TSUM_W{1'b0}}),
      .pk_rec_valid      (rec_valid),
      .pk_rec_last       (rec_last),
      .sch_acq_snap      (sch_acq_snap),
      .sch_snap          (sch_snap),
      .sch_seq_pending   (sch_seq_pending),
      .sch_seq_admit     (sch_seq_admit),
      .sch_seq_buf       (sch_seq_buf),
      .sch_rd_start      (sch_rd_start),
      .sch_rd_chan       (sch_rd_chan),
      .sch_rd_buf        (sch_rd_buf),
      .sch_rd_size       (sch_rd_size),
      .sch_tpl_rd_en     (sch_tpl_rd_en),
      .sch_tpl_rd_addr   (sch_tpl_rd_addr),
      .sch_tpl_job       (sch_tpl_job),
      .sch_lane_valid    (sch_lane_valid),
      .sch_lane_data     (sch_lane_data),
      .sch_lane_sb       (sch_lane_sb),
      .sch_lane_early    (sch_lane_early),
      .sch_lane_info     (sch_lane_info),
      .sch_wr_frame_valid(sch_wr_frame_valid),
      .sch_wr_frame      (sch_wr_frame),
      .sch_running       (sch_running),
      .sch_busy          (sch_busy),
      .sch_buf_state     (sch_buf_state),
      .sch_no_template   (sch_no_template)
  );

  // ==========================================================================
  // Sequencer contract: a frame starts only when pending and admitted
  // ==========================================================================
  always @(*) begin
    if (rst_n && frame_start) assume (sch_seq_pending && sch_seq_admit);
  end

  // ==========================================================================
  // Ownership properties
  // ==========================================================================
  wire [2:0] state0 = sch_buf_state[2:0];
  wire [2:0] state1 = sch_buf_state[5:3];
  wire [2:0] start_state = sch_seq_buf ? state1 : state0;
  wire [2:0] admit_state = sch_seq_buf ? state1 : state0;

  logic [5:0] state_prev;
  logic [2*MDT_SNAP_W-1:0] snap_prev;
  logic prev_valid;

  always @(posedge clk) begin
    state_prev <= sch_buf_state;
    snap_prev  <= sch_snap;
    prev_valid <= rst_n;
  end

  function automatic logic [2:0] successor(input logic [2:0] state);
    case (state)
      MDT_BUF_FREE:  successor = MDT_BUF_ACQ;
      MDT_BUF_ACQ:   successor = MDT_BUF_DRAIN;
      MDT_BUF_DRAIN: successor = MDT_BUF_READY;
      MDT_BUF_READY: successor = MDT_BUF_PROC;
      default:       successor = MDT_BUF_FREE;
    endcase
  endfunction

  function automatic logic owned_by_acquisition(input logic [2:0] state);
    owned_by_acquisition = (state == MDT_BUF_ACQ) || (state == MDT_BUF_DRAIN);
  endfunction

  always @(*) begin
    if (rst_n) begin
      // Every buffer in exactly one defined state
      a_state0_known : assert (state0 <= MDT_BUF_PROC);
      a_state1_known : assert (state1 <= MDT_BUF_PROC);

      // Never a start on a buffer that is not FREE
      if (frame_start) a_start_free : assert (start_state == MDT_BUF_FREE);
      if (sch_seq_admit) a_admit_free : assert (admit_state == MDT_BUF_FREE);

      // At most one buffer owned by acquisition
      a_one_acquiring : assert (!(owned_by_acquisition(state0) && owned_by_acquisition(state1)));

      if (prev_valid) begin
        // Only the documented steps
        if (state0 != state_prev[2:0]) a_step0 : assert (state0 == successor(state_prev[2:0]));
        if (state1 != state_prev[5:3]) a_step1 : assert (state1 == successor(state_prev[5:3]));

        // A slot never changes while its buffer is owned
        if (state0 != MDT_BUF_FREE && state_prev[2:0] != MDT_BUF_FREE)
          a_slot0 : assert (sch_snap[MDT_SNAP_W-1:0] == snap_prev[MDT_SNAP_W-1:0]);
        if (state1 != MDT_BUF_FREE && state_prev[5:3] != MDT_BUF_FREE)
          a_slot1 :
          assert (sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] == snap_prev[2*MDT_SNAP_W-1:MDT_SNAP_W]);

        // Reachability: each buffer returns to FREE, and both are owned at once
        c_free0 : cover (state0 == MDT_BUF_FREE && state_prev[2:0] == MDT_BUF_PROC);
        c_free1 : cover (state1 == MDT_BUF_FREE && state_prev[5:3] == MDT_BUF_PROC);
        c_overlap : cover (state0 == MDT_BUF_PROC && state1 == MDT_BUF_ACQ);
      end
    end
  end

  // ==========================================================================
  // STOP cancels every frame not started
  // ==========================================================================
  logic stop_prev;
  logic pending_prev;
  logic pending_prev2;
  logic start_prev;

  always @(posedge clk) begin
    stop_prev     <= stop && rst_n;
    pending_prev  <= sch_seq_pending;
    pending_prev2 <= pending_prev;
    start_prev    <= frame_start;
  end

  always @(*) begin
    if (rst_n) begin
      // No first shot can be decided in the cycle of a STOP
      if (stop && !frame_start) a_stop_blocks : assert (!sch_seq_pending && !sch_seq_admit);

      // Stopped means nothing pending
      if (!sch_running) a_stopped_idle : assert (!sch_seq_pending);

      if (prev_valid) begin
        // A cancelled frame never starts and leaves its buffer FREE
        if (stop_prev && !start_prev) a_cancel_free : assert (!frame_start);

        // A frame pending before the STOP cycle is gone after it
        c_cancel : cover (stop_prev && pending_prev2 && !start_prev && !sch_seq_pending &&
                          state0 == MDT_BUF_FREE && state1 == MDT_BUF_FREE);
        c_cancel_tpl : cover (stop_prev && !start_prev && sch_tpl_job);
      end
    end
  end

  // ==========================================================================
  // Template read port
  // ==========================================================================
  // The read data is free except in the second cycle after a request, and a
  // lane takes a template sample one cycle after the scheduler does
  logic [2:0] tpl_rd_prev;
  logic [MDT_TPL_W-1:0] tpl_data_prev;
  logic tpl_job_prev;
  logic tpl_scan_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      tpl_rd_prev   <= 3'b000;
      tpl_data_prev <= {MDT_TPL_W{1'b0}};
      tpl_job_prev  <= 1'b0;
      tpl_scan_prev <= 1'b0;
    end else begin
      tpl_rd_prev   <= {tpl_rd_prev[1:0], sch_tpl_rd_en};
      tpl_data_prev <= tpl_rd_data;
      tpl_job_prev  <= sch_tpl_job;
      tpl_scan_prev <= tpl_scan;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_tpl_lane
      wire lane_tpl = sch_lane_valid[lane] &&
          (sch_lane_sb[lane*MDT_SB_W+MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL);
      wire [MDT_PIL_W-1:0] lane_data = sch_lane_data[lane*MDT_PIL_W+:MDT_PIL_W];

      // A template sample is the word of the request three cycles earlier,
      // or zero padding when there was none
      always @(*) begin
        if (rst_n && lane_tpl) begin
          a_tpl_sample : assert (lane_data == (tpl_rd_prev[2] ? tpl_data_prev : {MDT_PIL_W{1'b0}}));
          c_tpl_sample : cover (tpl_rd_prev[2] && tpl_data_prev != {MDT_PIL_W{1'b0}});
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      if (prev_valid && sch_tpl_job && !tpl_job_prev) a_tpl_start : assert (!tpl_scan_prev);
    end
  end

endmodule
