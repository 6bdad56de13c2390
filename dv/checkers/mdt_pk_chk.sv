// ============================================================================
// mdt_pk_chk.sv : peak detection record order, hand-over and queue checks
// ============================================================================

// ============================================================================
// Records, thresholds and the shared divider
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
    input logic         thr_gain_overflow,
    input logic         pk_div_in_valid,
    input logic [  1:0] pk_div_in_tag,
    input logic [ 35:0] pk_div_dividend,
    input logic [ 27:0] pk_div_divisor,
    input logic         rec_div_req,
    input logic         thr_div_req,
    input logic         pk_thr_grant
);

  localparam logic [1:0] JOB_DATA = 2'd0;
  localparam logic [1:0] TAG_RATIO = 2'b01;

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
  wire         rec_asat = pk_rec_data[15];
  wire         rec_notpl = pk_rec_data[16];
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

  a_rec_none_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_rec_valid && rec_none) |-> (pk_rec_data[27:20] == 8'd0))
  else $error("TEST FAILED: no-echo record with a gain");

  // NOTPL records
  // The samples of a NOTPL channel are products with a template spectrum
  // that may never have been written, so nothing taken from them (ASAT,
  // echoes, snr, range, amplitude) may reach the record.
  a_rec_notpl_asat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_rec_valid && rec_notpl) |-> !rec_asat)
  else $error("TEST FAILED: NOTPL record with ASAT set");

  a_rec_notpl_none :
  assert property (@(posedge clk) disable iff (!rst_n) (pk_rec_valid && rec_notpl) |-> rec_none)
  else $error("TEST FAILED: NOTPL record of type %0h", pk_rec_data[3:0]);

  a_rec_none_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_rec_valid && rec_none) |-> (rec_index == 2'd0 && !pk_rec_data[12] &&
                                      pk_rec_data[63:48] == 16'd0 && rec_range == 19'd0 &&
                                      pk_rec_data[113:96] == 18'd0))
  else $error("TEST FAILED: no-echo record with an index, EDGE, snr, range or amplitude");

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
  // Threshold hand-over and waiting channel words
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

  a_gain_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !thr_gain_overflow)
  else $error("TEST FAILED: more than three gains waiting");

  // ==========================================================================
  // Shared divider
  // ==========================================================================
  // Every quotient must fit the 28 stages. A ratio with a zero D_s is the
  // exception: its dividend is below 2^28, so the quotient comes out all ones.
  a_div_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_div_in_valid |-> ((pk_div_dividend >> 28) < {8'd0, pk_div_divisor} ||
                           (pk_div_in_tag == TAG_RATIO && pk_div_dividend[35:28] == 8'd0)))
  else $error("TEST FAILED: divider quotient exceeds 28 bits");

  a_div_record_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_div_in_valid |-> (rec_div_req ? pk_div_in_tag[1] : (pk_thr_grant && thr_div_req)))
  else $error("TEST FAILED: divider slot not given to the record request");

endmodule

bind mdt_pk mdt_pk_chk u_mdt_pk_chk (
    .clk              (clk),
    .rst_n            (rst_n && pk_rst_n),
    .fiv_valid        (fiv_valid),
    .fiv_sb           (fiv_sb),
    .pk_rec_valid     (pk_rec_valid),
    .pk_rec_data      (pk_rec_data),
    .pk_rec_last      (pk_rec_last),
    .pk_valid_s1      (u_cand.pk_valid_s1),
    .pk_first_s1      (u_cand.pk_first_s1),
    .pk_chan_s1       (u_cand.pk_chan_s1),
    .pk_bank_next_q   (u_cand.pk_bank_next_q),
    .thr_ready        (thr_ready),
    .thr_chan         (thr_chan),
    .thr_pil_overflow (thr_pil_overflow),
    .thr_fir_overflow (thr_fir_overflow),
    .thr_gain_overflow(thr_gain_overflow),
    .pk_div_in_valid  (pk_div_in_valid),
    .pk_div_in_tag    (pk_div_in_tag),
    .pk_div_dividend  (pk_div_dividend),
    .pk_div_divisor   (pk_div_divisor),
    .rec_div_req      (rec_div_req),
    .thr_div_req      (thr_div_req),
    .pk_thr_grant     (pk_thr_grant)
);

// ============================================================================
// Lag tests and separation
// ============================================================================
module mdt_pk_cand_chk (
    input logic               clk,
    input logic               rst_n,
    input logic               pk_tail_q,
    input logic               pk_eval_sample,
    input logic               pk_eval_s3,
    input logic               pk_final_q,
    input logic               pk_issue_3,
    input logic               pk_insert_3,
    input logic               pk_head_expire_3,
    input logic        [ 4:0] pk_ring_head_q,
    input logic        [ 4:0] pk_ring_tail_q,
    input logic        [31:0] pk_ring_valid_q,
    input logic        [ 7:0] pk_sep_field_3,
    input logic               pk_pend_valid_q,
    input logic               pk_survive_3,
    input logic               pk_pend_expire_3,
    input logic signed [17:0] pk_c_s3,
    input logic signed [17:0] pk_pend_c_q,
    input logic               pk_keep_valid_s4,
    input logic               pk_keep_end_s4,
    input logic        [ 2:0] pk_top_count_q,
    input logic        [10:0] pk_top_lag_0,
    input logic        [10:0] pk_top_lag_1,
    input logic        [10:0] pk_top_lag_2,
    input logic        [10:0] pk_top_lag_3,
    input logic        [10:0] pk_keep_lag_s4,
    input logic               pk_out_active_q,
    input logic        [ 2:0] pk_out_left_q
);

  logic [10:0] top_lag[4];

  assign top_lag[0] = pk_top_lag_0;
  assign top_lag[1] = pk_top_lag_1;
  assign top_lag[2] = pk_top_lag_2;
  assign top_lag[3] = pk_top_lag_3;

  a_tail_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(pk_tail_q && pk_eval_sample))
  else $error("TEST FAILED: data sample after a last sample without a first");

  a_issue_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(pk_final_q && pk_issue_3))
  else $error("TEST FAILED: channel-end record and an echo issue in one cycle");

  a_sep_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_eval_s3 |-> (pk_sep_field_3 >= 8'd1 && pk_sep_field_3 <= 8'd63))
  else $error("TEST FAILED: CFG_PK_SEP %0d outside 1 to 63", pk_sep_field_3);

  // 32 entries hold every candidate of 63 lags
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_insert_3 |-> (!pk_ring_valid_q[pk_ring_tail_q] ||
                       (pk_head_expire_3 && pk_ring_head_q == pk_ring_tail_q)))
  else $error("TEST FAILED: separation ring overrun");

  a_ring_empty_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_ring_valid_q == 32'd0) |-> (pk_ring_head_q == pk_ring_tail_q))
  else $error("TEST FAILED: empty separation ring with split pointers");

  // Kept survivors in lag order, the newest farthest
  a_top_count :
  assert property (@(posedge clk) disable iff (!rst_n) pk_top_count_q <= 3'd4)
  else $error("TEST FAILED: %0d kept survivors", pk_top_count_q);

  a_top_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_top_count_q < 3'd2 || top_lag[0] < top_lag[1]) &&
      (pk_top_count_q < 3'd3 || top_lag[1] < top_lag[2]) &&
      (pk_top_count_q < 3'd4 || top_lag[2] < top_lag[3]))
  else $error("TEST FAILED: kept survivors out of lag order");

  a_keep_after_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_keep_valid_s4 && pk_top_count_q != 3'd0) |->
      (pk_keep_lag_s4 > top_lag[pk_top_count_q - 3'd1]))
  else $error("TEST FAILED: survivor at lag %0d not beyond the kept ones", pk_keep_lag_s4);

  // The issue buffer empties long before the next channel ends
  a_out_free :
  assert property (@(posedge clk) disable iff (!rst_n) pk_keep_end_s4 |-> !pk_out_active_q)
  else $error("TEST FAILED: channel end while the issue buffer is busy");

  a_out_left :
  assert property (@(posedge clk) disable iff (!rst_n) pk_out_active_q |-> pk_out_left_q <= 3'd4)
  else $error("TEST FAILED: %0d echoes left to issue", pk_out_left_q);

  // One pending survivor is enough: a survivor is larger than every earlier
  // candidate inside SEP, so it always outranks a pending one that has not
  // expired.
  a_survivor_outranks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pk_survive_3 && pk_pend_valid_q && !pk_pend_expire_3) |-> (pk_c_s3 > pk_pend_c_q))
  else $error("TEST FAILED: survivor not above the pending maximum");

endmodule

bind mdt_pk_cand mdt_pk_cand_chk u_mdt_pk_cand_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pk_tail_q       (pk_tail_q),
    .pk_eval_sample  (pk_eval_sample),
    .pk_eval_s3      (pk_eval_s3),
    .pk_final_q      (pk_final_q),
    .pk_issue_3      (pk_issue_3),
    .pk_insert_3     (pk_insert_3),
    .pk_head_expire_3(pk_head_expire_3),
    .pk_ring_head_q  (pk_ring_head_q),
    .pk_ring_tail_q  (pk_ring_tail_q),
    .pk_ring_valid_q (pk_ring_valid_q),
    .pk_sep_field_3  (pk_snap_3[115+:8]),
    .pk_pend_valid_q (pk_pend_valid_q),
    .pk_survive_3    (pk_survive_3),
    .pk_pend_expire_3(pk_pend_expire_3),
    .pk_c_s3         (pk_c_s3),
    .pk_pend_c_q     (pk_pend_c_q),
    .pk_keep_valid_s4(pk_keep_valid_s4),
    .pk_keep_end_s4  (pk_keep_end_s4),
    .pk_top_count_q  (pk_top_count_q),
    .pk_top_lag_0    (pk_top_q[0][10:0]),
    .pk_top_lag_1    (pk_top_q[1][10:0]),
    .pk_top_lag_2    (pk_top_q[2][10:0]),
    .pk_top_lag_3    (pk_top_q[3][10:0]),
    .pk_keep_lag_s4  (pk_keep_entry_s4[10:0]),
    .pk_out_active_q (pk_out_active_q),
    .pk_out_left_q   (pk_out_left_q)
);

// ============================================================================
// Record queue
// ============================================================================
module mdt_pk_rec_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       rec_valid_r1,
    input logic       rec_valid_r3,
    input logic       rec_end_r3,
    input logic       rec_last_r3,
    input logic       rec_pop,
    input logic [3:0] rec_used,
    input logic       rec_result_interp,
    input logic       rec_result_snr,
    input logic       rec_div_req,
    input logic       rec_div_snr
);

  int offsets_ahead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offsets_ahead <= 0;
    end else begin
      offsets_ahead <= offsets_ahead + int'(rec_result_interp) - int'(rec_result_snr);
    end
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid_r3 |-> (rec_used < 4'd8 || rec_pop))
  else $error("TEST FAILED: record queue overrun");

  a_end_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) rec_end_r3 |-> (rec_valid_r3 && rec_last_r3))
  else $error("TEST FAILED: channel end without its last record");

  // A record's offset returns before its SNR, and never more offsets than
  // records in the queue
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_result_snr |-> offsets_ahead > 0) and (offsets_ahead >= 0 && offsets_ahead <= 8))
  else $error("TEST FAILED: SNR quotient ahead of its offset");

  a_interp_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid_r1 |-> (rec_div_req && !rec_div_snr))
  else $error("TEST FAILED: interpolation not issued from r1");

endmodule

bind mdt_pk_rec mdt_pk_rec_chk u_mdt_pk_rec_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rec_valid_r1     (rec_valid_r1),
    .rec_valid_r3     (rec_valid_r3),
    .rec_end_r3       (rec_end_r3),
    .rec_last_r3      (rec_last_r3),
    .rec_pop          (rec_pop),
    .rec_used         (rec_used),
    .rec_result_interp(rec_result_interp),
    .rec_result_snr   (rec_result_snr),
    .rec_div_req      (rec_div_req),
    .rec_div_snr      (rec_div_snr)
);
