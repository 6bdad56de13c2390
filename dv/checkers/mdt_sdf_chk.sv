// ============================================================================
// mdt_sdf_chk.sv : RAM access and output invariants of the transforms
// ============================================================================

module mdt_sdf_bf_chk #(
    parameter int STAGES = 11
) (
    input logic       clk,
    input logic       rst_n,
    input logic       rd_req,
    input logic       wr_now,
    input logic       wr_pend_q,
    input logic       wr_ready,
    input logic       step,
    input logic       compute,
    input logic       primed,
    input logic       load,
    input logic [3:0] frame_log
);

  // one access a cycle on the single-port feedback RAM
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_req && wr_now))
  else $error("TEST FAILED: feedback RAM read and written in one cycle (%m)");

  // a held write never meets a second one
  a_no_double_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_pend_q && wr_ready))
  else $error("TEST FAILED: second feedback write while one is held (%m)");

  // the kept sample is zeroed before priming, so no butterfly may use it then
  a_compute_primed :
  assert property (@(posedge clk) disable iff (!rst_n) step && compute |-> primed)
  else $error("TEST FAILED: butterfly step before the stage was primed (%m)");

  // a build serves frame sizes up to its own MAX_BINS only
  a_size_built :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> frame_log <= STAGES)
  else $error("TEST FAILED: frame of 2^%0d points loaded into %0d stages (%m)", frame_log, STAGES);

endmodule

module mdt_sdf_tw_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       up_use,
    input logic       dn_want,
    input logic [1:0] dn_job
);

  `include "mdt_defs.vh"

  // both positions want the multiplier only while a frame of the other
  // parity drains, and the sample that then skips its twiddle is a flush zero
  a_conflict_flush :
  assert property (@(posedge clk) disable iff (!rst_n) up_use && dn_want |-> dn_job == MDT_JOB_FLUSH)
  else $error("TEST FAILED: downstream sample of job type %0d lost its twiddle (%m)", dn_job);

  c_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) up_use && dn_want);

endmodule

module mdt_xsp_chk (
    input logic clk,
    input logic rst_n,
    input logic tpl_wr,
    input logic tpl_rd
);

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(tpl_wr && tpl_rd))
  else $error("TEST FAILED: template RAM read and written in one cycle (%m)");

endmodule

module mdt_sdf_plan_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       plan_start,
    input logic [2:0] state_q,
    input logic       plan_fin_start,
    input logic [1:0] rec_count_q,
    input logic       plan_gain_valid
);

  // a job lasts at least 256 samples, the engine far less
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) plan_start |-> state_q == 3'd0)
  else $error("TEST FAILED: plan engine started in state %0d (%m)", state_q);

  // the engine is idle again before a 256-point job can end
  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) plan_start |-> ##[1:240] state_q == 3'd0)
  else $error("TEST FAILED: plan engine not idle within 240 cycles of its start (%m)");

  // at most two data jobs wait for their completion, and every completion
  // finds its early record
  a_records_room :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == 3'd6 |-> rec_count_q < 2'd2 || plan_fin_start)
  else $error("TEST FAILED: plan pushed into a full queue (%m)");

  a_records_there :
  assert property (@(posedge clk) disable iff (!rst_n) plan_fin_start |-> rec_count_q != 2'd0)
  else $error("TEST FAILED: plan completion with an empty queue (%m)");

  c_completion :
  cover property (@(posedge clk) disable iff (!rst_n) plan_fin_start);

  c_two_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) rec_count_q == 2'd2);

  c_gain :
  cover property (@(posedge clk) disable iff (!rst_n) plan_gain_valid);

endmodule

bind mdt_sdf_bf mdt_sdf_bf_chk #(
    .STAGES(STAGES)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_req   (bf_fb_rd_req),
    .wr_now   (bf_fb_wr_now),
    .wr_pend_q(bf_fb_wr_held),
    .wr_ready (bf_fb_wr_ready),
    .step     (bf_step),
    .compute  (bf_ctl_compute),
    .primed   (bf_primed),
    .load     (bf_load),
    .frame_log(bf_cur_log)
);

bind mdt_sdf_tw mdt_sdf_tw_chk u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .up_use (tw_up_use),
    .dn_want(tw_dn_want),
    .dn_job (tw_dn_in_sb[MDT_SB_JOB_LSB+:2])
);

bind mdt_xsp mdt_xsp_chk u_chk (
    .clk   (clk),
    .rst_n (rst_n && xsp_rst_n),
    .tpl_wr(xsp_tpl_wr),
    .tpl_rd(xsp_tpl_rd)
);

bind mdt_sdf_plan mdt_sdf_plan_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .plan_start     (plan_start),
    .state_q        (plan_state_q),
    .plan_fin_start (plan_fin_start),
    .rec_count_q    (plan_rec_count_q),
    .plan_gain_valid(plan_gain_valid)
);
