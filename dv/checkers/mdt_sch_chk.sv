// ============================================================================
// mdt_sch_chk.sv : scheduler ownership and ordering assertions
// ============================================================================

module mdt_sch_chk #(
    parameter int NUM_CHANNELS = 16,
    parameter int NUM_LANES    = 2,
    parameter int SNAP_W       = 341,
    parameter int JINFO_W      = 40
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [                  5:0] buf_state,
    input logic [         2*SNAP_W-1:0] snap,
    input logic                         seq_frame_start,
    input logic                         seq_pending,
    input logic                         seq_admit,
    input logic                         seq_buf,
    input logic [        NUM_LANES-1:0] rd_start,
    input logic [        NUM_LANES-1:0] rd_buf,
    input logic                         tpl_rd_en,
    input logic                         tpl_use,
    input logic                         tpl_job,
    input logic [        NUM_LANES-1:0] lane_valid,
    input logic [     NUM_LANES*10-1:0] lane_sb,
    input logic [NUM_LANES*JINFO_W-1:0] lane_info,
    input logic                         tpl_scan,
    input logic [                 15:0] tpl_tmax,
    input logic [                 23:0] tpl_tsum,
    input logic [        NUM_LANES-1:0] pk_rec_valid,
    input logic [        NUM_LANES-1:0] pk_rec_last,
    input logic                         wr_frame_valid,
    input logic [                127:0] wr_frame,
    input logic                         push_frame,
    input logic                         push_tpl,
    input logic [                  2:0] queue_wr,
    input logic [                  2:0] queue_rd       [NUM_LANES],
    input logic [                 16:0] backlog        [NUM_LANES],
    input logic                         reg_stop,
    input logic                         run,
    input logic                         prepared,
    input logic                         prep_go,
    input logic                         cancel,
    input logic                         tpl_withdraw,
    input logic                         tpl_keep,
    input logic                         tpl_hold,
    input logic [                  1:0] tpl_unstarted,
    input logic [                 15:0] frame_number
);

  `include "mdt_defs.vh"

  localparam int NL = NUM_LANES;
  localparam int NC = NUM_CHANNELS;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [2:0] state_of(input logic [5:0] states, input logic index);
    return index ? states[5:3] : states[2:0];
  endfunction

  function automatic logic [2:0] successor(input logic [2:0] state);
    case (state)
      MDT_BUF_FREE:  return MDT_BUF_ACQ;
      MDT_BUF_ACQ:   return MDT_BUF_DRAIN;
      MDT_BUF_DRAIN: return MDT_BUF_READY;
      MDT_BUF_READY: return MDT_BUF_PROC;
      default:       return MDT_BUF_FREE;
    endcase
  endfunction

  function automatic logic acquiring(input logic [2:0] state);
    return (state == MDT_BUF_ACQ) || (state == MDT_BUF_DRAIN);
  endfunction

  // --------------------------------------------------------------------------
  // Buffer ownership
  // --------------------------------------------------------------------------
  // Previous-cycle copies, kept here because $past of generate-local nets is
  // not reliable in the simulator
  logic [5:0] state_prev;
  logic [2*SNAP_W-1:0] snap_prev;
  logic pending_prev;
  logic seq_buf_prev;
  logic valid_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev   <= '0;
      snap_prev    <= snap;
      pending_prev <= 1'b0;
      seq_buf_prev <= 1'b0;
      valid_prev   <= 1'b0;
    end else begin
      state_prev   <= buf_state;
      snap_prev    <= snap;
      pending_prev <= seq_pending;
      seq_buf_prev <= seq_buf;
      valid_prev   <= 1'b1;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buf
    a_legal_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_prev && (buf_state[3*b+:3] != state_prev[3*b+:3])) |->
        (buf_state[3*b+:3] == successor(
        state_prev[3*b+:3]
    )))
    else
      $error(
          "TEST FAILED: buffer %0d: illegal state step %0d -> %0d", b, state_prev[3*b+:3],
          buf_state[3*b+:3]
      );

    a_known_state :
    assert property (@(posedge clk) disable iff (!rst_n) buf_state[3*b+:3] <= MDT_BUF_PROC)
    else $error("TEST FAILED: buffer %0d: undefined state %0d", b, buf_state[3*b+:3]);

    a_slot_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_prev && (buf_state[3*b+:3] != MDT_BUF_FREE) && (state_prev[3*b+:3] != MDT_BUF_FREE)) |->
        (snap[b*MDT_SNAP_W+:MDT_SNAP_W] == snap_prev[b*MDT_SNAP_W+:MDT_SNAP_W]))
    else $error("TEST FAILED: buffer %0d: snapshot slot changed while the buffer is owned", b);

    a_slot_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_prev && seq_pending && (seq_buf == b) && pending_prev && (seq_buf_prev == b)) |->
        (snap[b*MDT_SNAP_W+:MDT_SNAP_W] == snap_prev[b*MDT_SNAP_W+:MDT_SNAP_W]))
    else $error("TEST FAILED: buffer %0d: snapshot slot changed while its frame is pending", b);
  end

  a_one_acquiring :
  assert property (@(posedge clk) disable iff (!rst_n) !(acquiring(
      buf_state[2:0]
  ) && acquiring(
      buf_state[5:3]
  )))
  else $error("TEST FAILED: both buffers acquiring");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_frame_start |-> (seq_pending && seq_admit && (state_of(
      buf_state, seq_buf
  ) == MDT_BUF_FREE)))
  else $error("TEST FAILED: frame started on a buffer that is not FREE or not admitted");

  a_admit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) seq_admit |-> seq_pending)
  else $error("TEST FAILED: admission without a pending frame");

  // --------------------------------------------------------------------------
  // STOP cancels every frame not started
  // --------------------------------------------------------------------------
  a_stop_no_prep :
  assert property (@(posedge clk) disable iff (!rst_n) reg_stop |-> !prep_go)
  else $error("TEST FAILED: frame prepared in the cycle of a STOP");

  a_stop_cancels :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_stop && prepared && !seq_frame_start) |-> (cancel && !seq_pending && !seq_admit))
  else $error("TEST FAILED: prepared frame not cancelled by STOP");

  a_cancel_gone :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |=> (!prepared && !seq_frame_start))
  else $error("TEST FAILED: cancelled frame still prepared or started");

  a_stopped_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !prepared)
  else $error("TEST FAILED: frame prepared while not running");

  a_cancel_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel |=> (frame_number == $past(frame_number) - 16'd1))
  else $error("TEST FAILED: cancelled frame number not given back");

  a_cancel_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel |=> (seq_buf != $past(seq_buf)))
  else $error("TEST FAILED: cancel did not return to the previous frame's buffer");

  a_tpl_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !(tpl_withdraw && tpl_keep))
  else $error("TEST FAILED: template job both withdrawn and kept");

  a_tpl_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_unstarted <= 2'd2)
  else $error("TEST FAILED: %0d template jobs queued and not started", tpl_unstarted);

  a_tpl_hold_prep :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_hold |-> !prep_go)
  else $error("TEST FAILED: frame prepared while a cancelled frame's template job is fed");

  a_cancel_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> (!push_frame && !push_tpl))
  else $error("TEST FAILED: job pushed in the cycle of a cancel");

  for (genvar l = 0; l < NL; l++) begin : g_withdraw
    a_withdraw_queued :
    assert property (@(posedge clk) disable iff (!rst_n) tpl_withdraw |-> (queue_wr != queue_rd[l]))
    else $error("TEST FAILED: lane %0d: template job withdrawn from an empty queue", l);
  end

  // --------------------------------------------------------------------------
  // Lanes read only buffers in PROC
  // --------------------------------------------------------------------------
  for (genvar l = 0; l < NL; l++) begin : g_lane
    wire [9:0] sb = lane_sb[l*10+:10];
    wire [JINFO_W-1:0] info = lane_info[l*JINFO_W+:JINFO_W];
    wire [16:0] lane_backlog = backlog[l];
    wire [2:0] used = queue_wr - queue_rd[l];
    wire first_of_job = lane_valid[l] && sb[MDT_SB_FIRST];
    wire [1:0] job = sb[MDT_SB_JOB_LSB+:2];

    a_read_proc :
    assert property (@(posedge clk) disable iff (!rst_n) rd_start[l] |-> (state_of(
        buf_state, rd_buf[l]
    ) == MDT_BUF_PROC))
    else $error("TEST FAILED: lane %0d reads buffer %0d which is not in PROC", l, rd_buf[l]);

    a_asat_clear :
    assert property (@(posedge clk) disable iff (!rst_n) lane_valid[l] |-> !sb[MDT_SB_ASAT])
    else $error("TEST FAILED: lane %0d: asat set at the lane input", l);

    a_backlog_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_valid[l] && !push_frame && !push_tpl) |-> (lane_backlog != 17'd0))
    else $error("TEST FAILED: lane %0d: backlog underflow", l);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) used <= 3'd4)
    else $error("TEST FAILED: lane %0d: job queue overflow", l);

    a_info_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        (first_of_job && job == MDT_JOB_FLUSH) |-> (info == '0))
    else $error("TEST FAILED: lane %0d: job information of a flush job not zero", l);

    a_info_template :
    assert property (@(posedge clk) disable iff (!rst_n)
        (first_of_job && job == MDT_JOB_TPL) |->
        (info[MDT_JINFO_TMAX_LSB+:16] == tpl_tmax && info[MDT_JINFO_TSUM_LSB+:24] == tpl_tsum))
    else
      $error("TEST FAILED: lane %0d: job information of a template job is not TMAX and TSUM", l);

    a_info_data_width :
    assert property (@(posedge clk) disable iff (!rst_n)
        (first_of_job && job == MDT_JOB_DATA) |-> (info[JINFO_W-1:MDT_ACC_W] == '0))
    else $error("TEST FAILED: lane %0d: job information of a data job above the accepted count", l);
  end

  // --------------------------------------------------------------------------
  // Template jobs
  // --------------------------------------------------------------------------
  a_tpl_read_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_rd_en |-> tpl_job)
  else $error("TEST FAILED: template read outside a template job");

  // reg_tpl_rd_data is registered in the register block and is valid only
  // in the second cycle after its read request
  logic [1:0] tpl_rd_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tpl_rd_prev <= 2'b00;
    else tpl_rd_prev <= {tpl_rd_prev[0], tpl_rd_en};
  end

  a_tpl_data_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_use == tpl_rd_prev[1])
  else
    $error(
        "TEST FAILED: template read data taken %s the cycle it is valid", tpl_use ? "outside" : "not in"
    );

  a_single_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_frame && push_tpl))
  else $error("TEST FAILED: frame and template pushes in one cycle");

  logic [NL-1:0] lane_tpl;

  always_comb begin
    for (int l = 0; l < NL; l++)
    lane_tpl[l] = lane_valid[l] && (lane_sb[l*10+MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL);
  end

  a_tpl_joint :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_tpl == '0) || (&lane_tpl))
  else $error("TEST FAILED: template samples not fed jointly to every lane");

  // The job after a template job on a lane belongs to the template's frame,
  // so no template sample waits in the transforms for another frame's job
  for (genvar l = 0; l < NL; l++) begin : g_tpl_follow
    wire [9:0] sb = lane_sb[l*10+:10];
    wire [1:0] job = sb[MDT_SB_JOB_LSB+:2];
    logic after_tpl;
    logic tpl_buf;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        after_tpl <= 1'b0;
        tpl_buf   <= 1'b0;
      end else if (lane_valid[l]) begin
        after_tpl <= (job == MDT_JOB_TPL);
        if (job == MDT_JOB_TPL) tpl_buf <= sb[MDT_SB_SNAP];
      end
    end

    a_tpl_followed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_valid[l] && sb[MDT_SB_FIRST] && after_tpl) |->
        ((job != MDT_JOB_TPL) && (sb[MDT_SB_SNAP] == tpl_buf)))
    else $error("TEST FAILED: lane %0d: job after a template job is not of the template's frame", l);
  end

  logic tpl_job_prev;
  logic tpl_scan_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_job_prev  <= 1'b0;
      tpl_scan_prev <= 1'b0;
    end else begin
      tpl_job_prev  <= tpl_job;
      tpl_scan_prev <= tpl_scan;
    end
  end

  a_tpl_not_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) (tpl_job && !tpl_job_prev) |-> !tpl_scan_prev)
  else $error("TEST FAILED: template job started during the statistics scan");

  // --------------------------------------------------------------------------
  // Frame record after every channel record of its frame
  // --------------------------------------------------------------------------
  int unsigned rec_last_total[NL];
  int unsigned rec_expect_total[NL];
  logic rec_ok;

  wire record_buf = wr_frame[MDT_FREC_FLAGS_LSB+MDT_FFLAG_BUF];
  wire [MDT_SNAP_W-1:0] record_slot = snap[record_buf*MDT_SNAP_W+:MDT_SNAP_W];
  wire [NC-1:0] record_chen = record_slot[MDT_CFG_CHEN_LSB+:NC];

  function automatic int unsigned lane_share(input logic [NC-1:0] chen, input int lane);
    int unsigned rank = 0;
    int unsigned count = 0;
    for (int c = 0; c < NC; c++) begin
      if (chen[c]) begin
        if (rank % NL == lane) count++;
        rank++;
      end
    end
    return count;
  endfunction

  always_comb begin
    rec_ok = 1'b1;
    for (int l = 0; l < NL; l++) begin
      if (rec_last_total[l] < rec_expect_total[l] + lane_share(record_chen, l)) rec_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NL; l++) begin
        rec_last_total[l]   <= 0;
        rec_expect_total[l] <= 0;
      end
    end else begin
      for (int l = 0; l < NL; l++) begin
        if (pk_rec_valid[l] && pk_rec_last[l]) rec_last_total[l] <= rec_last_total[l] + 1;
        if (wr_frame_valid) rec_expect_total[l] <= rec_expect_total[l] + lane_share(record_chen, l);
      end
    end
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_frame_valid |-> rec_ok)
  else $error("TEST FAILED: frame record before all channel records of its frame");

  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_frame_valid |-> (state_of(
      buf_state, record_buf
  ) == MDT_BUF_FREE))
  else $error("TEST FAILED: frame record handed while its buffer is still owned");

endmodule

bind mdt_sch mdt_sch_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES   (NUM_LANES),
    .SNAP_W      (MDT_SNAP_W),
    .JINFO_W     (MDT_JINFO_W)
) u_mdt_sch_chk (
    .clk            (clk),
    .rst_n          (rst_n && sch_rst_n),
    .buf_state      (sch_buf_state),
    .snap           (sch_snap),
    .seq_frame_start(seq_frame_start),
    .seq_pending    (sch_seq_pending),
    .seq_admit      (sch_seq_admit),
    .seq_buf        (sch_seq_buf),
    .rd_start       (sch_rd_start),
    .rd_buf         (sch_rd_buf),
    .tpl_rd_en      (sch_tpl_rd_en),
    .tpl_use        (sch_tpl_read_s2),
    .tpl_job        (sch_tpl_job),
    .lane_valid     (sch_lane_valid),
    .lane_sb        (sch_lane_sb),
    .lane_info      (sch_lane_info),
    .tpl_scan       (reg_tpl_scan),
    .tpl_tmax       (reg_tpl_tmax),
    .tpl_tsum       (reg_tpl_tsum),
    .pk_rec_valid   (pk_rec_valid),
    .pk_rec_last    (pk_rec_last),
    .wr_frame_valid (sch_wr_frame_valid),
    .wr_frame       (sch_wr_frame),
    .push_frame     (sch_push_frame),
    .push_tpl       (sch_push_tpl),
    .queue_wr       (sch_q_wr_r),
    .queue_rd       (sch_q_rd_r),
    .backlog        (sch_backlog_r),
    .reg_stop       (reg_stop),
    .run            (sch_run_r),
    .prepared       (sch_prepared_r),
    .prep_go        (sch_prep_go),
    .cancel         (sch_cancel),
    .tpl_withdraw   (sch_tpl_withdraw),
    .tpl_keep       (sch_tpl_keep),
    .tpl_hold       (sch_ghost_r),
    .tpl_unstarted  (sch_tpl_unstarted_r),
    .frame_number   (sch_frame_r)
);
