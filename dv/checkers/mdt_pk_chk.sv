// ============================================================================
// mdt_pk_chk.sv : peak detection record order and hand-over checks
// ============================================================================

module mdt_pk_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         fiv_valid,
    input logic [  9:0] fiv_sb,
    input logic         pk_rec_valid,
    input logic [127:0] pk_rec_data,
    input logic         pk_rec_last,
    input logic         pk_valid_s1,
    input logic         pk_first_s1,
    input logic [  3:0] pk_chan_s1,
    input logic         pk_bank_next_q,
    input logic [  1:0] thr_ready,
    input logic [  7:0] thr_chan,
    input logic         thr_pil_overflow,
    input logic         thr_fir_overflow,
    input logic         pk_final_q,
    input logic         pk_commit_3,
    input logic         pk_tail_q,
    input logic         pk_eval_sample,
    input logic         pk_valid_r4,
    input logic [ 26:0] pk_idividend_r4,
    input logic [ 20:0] pk_idivisor_r4,
    input logic [ 45:0] pk_sdividend_r4,
    input logic [ 31:0] pk_sdivisor_r4
);

  localparam logic [1:0] JOB_DATA = 2'd0;

  // ==========================================================================
  // Record order within a channel
  // ==========================================================================
  logic        run_open;
  logic [ 2:0] run_count;
  logic [18:0] run_range;
  logic [ 3:0] run_chan;
  int          jobs_open;

  wire         rec_echo = (pk_rec_data[3:0] == 4'h1);
  wire         rec_none = (pk_rec_data[3:0] == 4'h2);
  wire  [ 1:0] rec_index = pk_rec_data[9:8];
  wire  [18:0] rec_range = pk_rec_data[82:64];
  wire  [ 3:0] rec_chan = pk_rec_data[7:4];
  wire         data_last = fiv_valid && (fiv_sb[7:6] == JOB_DATA) && fiv_sb[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open  <= 1'b0;
      run_count <= 3'd0;
      run_range <= '0;
      run_chan  <= '0;
      jobs_open <= 0;
    end else begin
      jobs_open <= jobs_open + int'(data_last) - int'(pk_rec_valid && pk_rec_last);
      if (pk_rec_valid) begin
        run_open  <= !pk_rec_last;
        run_count <= pk_rec_last ? 3'd0 : run_count + 3'd1;
        run_range <= rec_range;
        run_chan  <= rec_chan;
      end
    end
  end

  a_rec_type :
  assert property (@(posedge clk) disable iff (!rst_n) pk_rec_valid |-> (rec_echo || rec_none))
  else $error("TEST FAILED: record type %0h", pk_rec_data[3:0]);

  a_rec_none_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_rec_valid && rec_none) |-> (!run_open && pk_rec_last))
  else $error("TEST FAILED: no-echo record shares its channel with other records");

  a_rec_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_rec_valid && rec_echo) |-> ({1'b0, rec_index} == run_count))
  else $error("TEST FAILED: echo index %0d after %0d records", rec_index, run_count);

  a_rec_at_most_four :
  assert property (@(posedge clk) disable iff (!rst_n) pk_rec_valid |-> (run_count < 3'd4))
  else $error("TEST FAILED: more than four echoes in a channel");

  a_rec_range_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_rec_valid && run_open) |-> (rec_echo && rec_range > run_range && rec_chan == run_chan))
  else $error("TEST FAILED: echo range %0d not above %0d", rec_range, run_range);

  a_last_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) (jobs_open >= 0) && (jobs_open <= 2))
  else $error("TEST FAILED: %0d data jobs without their last record", jobs_open);

  a_last_has_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_rec_valid && pk_rec_last) |-> (jobs_open + int'(data_last) > 0))
  else $error("TEST FAILED: last record without a finished data job");

  // ==========================================================================
  // Threshold hand-over
  // ==========================================================================
  a_thr_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_valid_s1 && pk_first_s1) |-> thr_ready[pk_bank_next_q])
  else $error("TEST FAILED: channel started before its thresholds were ready");

  a_thr_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_valid_s1 && pk_first_s1) |-> (thr_chan[pk_bank_next_q*4+:4] == pk_chan_s1))
  else $error("TEST FAILED: channel summary for another channel");

  a_info_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !thr_pil_overflow && !thr_fir_overflow)
  else $error("TEST FAILED: more than two channel summaries or weight sets waiting");

  // ==========================================================================
  // Issue slot and evaluation slot
  // ==========================================================================
  a_issue_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(pk_final_q && pk_commit_3))
  else $error("TEST FAILED: channel-end record and commit in one cycle");

  a_tail_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(pk_tail_q && pk_eval_sample))
  else $error("TEST FAILED: data sample after a last sample without a first");

  // ==========================================================================
  // Divider operands: the quotient must fit its stages
  // ==========================================================================
  a_interp_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_valid_r4 |-> ((pk_idividend_r4 >> 8) < {6'd0, pk_idivisor_r4}))
  else $error("TEST FAILED: interpolation quotient exceeds 8 bits");

  a_snr_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_valid_r4 |-> ((pk_sdividend_r4 >> 16) < {14'd0, pk_sdivisor_r4}))
  else $error("TEST FAILED: SNR quotient exceeds 16 bits");

endmodule

bind mdt_pk mdt_pk_chk u_mdt_pk_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fiv_valid       (fiv_valid),
    .fiv_sb          (fiv_sb),
    .pk_rec_valid    (pk_rec_valid),
    .pk_rec_data     (pk_rec_data),
    .pk_rec_last     (pk_rec_last),
    .pk_valid_s1     (pk_valid_s1),
    .pk_first_s1     (pk_first_s1),
    .pk_chan_s1      (pk_chan_s1),
    .pk_bank_next_q  (pk_bank_next_q),
    .thr_ready       (thr_ready),
    .thr_chan        (thr_chan),
    .thr_pil_overflow(thr_pil_overflow),
    .thr_fir_overflow(thr_fir_overflow),
    .pk_final_q      (pk_final_q),
    .pk_commit_3     (pk_commit_3),
    .pk_tail_q       (pk_tail_q),
    .pk_eval_sample  (pk_eval_sample),
    .pk_valid_r4     (pk_valid_r4),
    .pk_idividend_r4 (pk_idividend_r4),
    .pk_idivisor_r4  (pk_idivisor_r4),
    .pk_sdividend_r4 (pk_sdividend_r4),
    .pk_sdivisor_r4  (pk_sdivisor_r4)
);
