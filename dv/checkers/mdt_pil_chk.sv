// ============================================================================
// mdt_pil_chk.sv : mdt_pil stream and summary assertions
// ============================================================================

module mdt_pil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lane_valid,
    input logic [ 9:0] lane_sb,
    input logic        pil_valid,
    input logic [ 9:0] pil_sb,
    input logic [49:0] pil_scale,
    input logic        pil_info_valid,
    input logic        stage8_valid,
    input logic        stage15_valid,
    input logic [13:0] d_run,
    input logic [11:0] z_int_s8,
    input logic        live_s15,
    input logic        csat_s15,
    input logic        job_tag,
    input logic        job_tag_s11,
    input logic        word_take
);

  localparam int SB_FIRST = 0;
  localparam int SB_LAST = 1;
  localparam int SB_JOB_LSB = 6;
  localparam logic [1:0] JOB_DATA = 2'd0;
  localparam logic [1:0] JOB_TPL = 2'd1;
  localparam logic [1:0] JOB_FLUSH = 2'd2;
  localparam int DATA_FULL = 65535;
  localparam int SCALE_LIM = 130816;

  // --------------------------------------------------------------------------
  // Job framing on both sides
  // --------------------------------------------------------------------------
  logic       in_open;
  logic       out_open;
  logic [9:0] in_sb_job;
  logic [9:0] out_sb_job;
  int         in_count;
  int         out_count;
  int         in_lengths                                                  [$];
  int         pending_info;
  logic       length_ok;
  logic       info_ok;

  wire        in_start = lane_valid && lane_sb[SB_FIRST];
  wire        in_end = lane_valid && lane_sb[SB_LAST];
  wire        out_start = pil_valid && pil_sb[SB_FIRST];
  wire        out_end = pil_valid && pil_sb[SB_LAST];
  wire        out_data_end = out_end && pil_sb[SB_JOB_LSB+:2] == JOB_DATA;

  a_in_first_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> (in_open != lane_sb[SB_FIRST]))
  else $error("TEST FAILED: lane input first/last pairing broken (%m)");

  a_out_first_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) pil_valid |-> (out_open != pil_sb[SB_FIRST]))
  else $error("TEST FAILED: mdt_pil output first/last pairing broken (%m)");

  a_out_job_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pil_valid && !pil_sb[SB_FIRST]) |-> (pil_sb[8:2] == out_sb_job[8:2]))
  else $error("TEST FAILED: mdt_pil side-band changed inside a job (%m)");

  a_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n) out_end |-> length_ok)
  else $error("TEST FAILED: mdt_pil job length changed (%m)");

  a_info_once :
  assert property (@(posedge clk) disable iff (!rst_n) pil_info_valid |-> info_ok)
  else $error("TEST FAILED: pil_info without a finished data job (%m)");

  a_info_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) out_data_end |-> pending_info == 0)
  else $error("TEST FAILED: pil_info missing before the next data job ended (%m)");

  // --------------------------------------------------------------------------
  // Job bounds
  // --------------------------------------------------------------------------
  wire [ 1:0] out_job = pil_sb[SB_JOB_LSB+:2];
  wire [16:0] scale_max = pil_scale[44:28];
  wire [ 4:0] scale_shift = pil_scale[49:45];

  a_scale_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(pil_scale) |-> out_start)
  else $error("TEST FAILED: pil_scale changed away from a first output (%m)");

  a_scale_flush_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_start && out_job == JOB_FLUSH) |-> pil_scale == '0)
  else $error("TEST FAILED: pil_scale of a flush job not zero (%m)");

  a_scale_data_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_start && out_job == JOB_DATA) |-> (scale_max == DATA_FULL && scale_shift == '0))
  else $error("TEST FAILED: pil_scale of a data job without full scale M (%m)");

  a_scale_tpl_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_start && out_job == JOB_TPL) |-> (scale_max <= SCALE_LIM && scale_shift <= 5'd17))
  else $error("TEST FAILED: pil_scale of a template job above the limit (%m)");

  // --------------------------------------------------------------------------
  // Per-job table slot and held bounds
  // --------------------------------------------------------------------------
  // A sample reads its job's table slot up to stage 11, and the first sample
  // reads the held bounds at stage 15.
  localparam int SLOT_LAST = 11;
  localparam int WORD_LAST = 15;

  logic in_slot;
  logic [WORD_LAST:1] flight_valid;
  logic [WORD_LAST:1] flight_first;
  logic [SLOT_LAST:1] flight_slot;
  logic [SLOT_LAST-1:1] slot_busy;

  wire enter_slot = in_start ? job_tag : in_slot;
  wire [WORD_LAST-1:SLOT_LAST+1] word_waiting =
      flight_valid[WORD_LAST-1:SLOT_LAST+1] & flight_first[WORD_LAST-1:SLOT_LAST+1];

  always_comb
    for (int stage = 1; stage < SLOT_LAST; stage++)
      slot_busy[stage] = flight_valid[stage] && flight_slot[stage] == job_tag;

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> slot_busy == '0)
  else $error("TEST FAILED: mdt_pil job slot written under a sample of its job (%m)");

  a_slot_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_valid[SLOT_LAST] |-> job_tag_s11 == flight_slot[SLOT_LAST])
  else $error("TEST FAILED: mdt_pil job slot lost on the way to stage 11 (%m)");

  a_word_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_take == (flight_valid[SLOT_LAST] && flight_first[SLOT_LAST]))
  else $error("TEST FAILED: mdt_pil job bounds taken away from a first sample (%m)");

  a_word_free :
  assert property (@(posedge clk) disable iff (!rst_n) word_take |-> word_waiting == '0)
  else $error("TEST FAILED: mdt_pil job bounds written before the first sample left (%m)");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot      <= 1'b0;
      flight_valid <= '0;
      flight_first <= '0;
      flight_slot  <= '0;
    end else begin
      if (lane_valid) in_slot <= enter_slot;
      flight_valid <= {flight_valid[WORD_LAST-1:1], lane_valid};
      flight_first <= {flight_first[WORD_LAST-1:1], in_start};
      flight_slot  <= {flight_slot[SLOT_LAST-1:1], enter_slot};
    end
  end

  // --------------------------------------------------------------------------
  // Datapath invariants, also proved by the pile-up formal run
  // --------------------------------------------------------------------------
  a_armed_range :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      d_run
  ) >= 0 && $signed(
      d_run
  ) <= 4095)
  else $error("TEST FAILED: mdt_pil armed-shot count out of range (%m)");

  a_z_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) stage8_valid |-> z_int_s8 != 12'd0)
  else $error("TEST FAILED: mdt_pil 1 + y wrapped (%m)");

  a_sat_live_only :
  assert property (@(posedge clk) disable iff (!rst_n) stage15_valid && !live_s15 |-> !csat_s15)
  else $error("TEST FAILED: mdt_pil saturation on a bin that is not live (%m)");

  always_comb begin
    length_ok = in_lengths.size() > 0 && in_lengths[0] == out_count + 1;
    info_ok   = pending_info > 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open      <= 1'b0;
      out_open     <= 1'b0;
      in_count     <= 0;
      out_count    <= 0;
      pending_info <= 0;
      in_sb_job    <= '0;
      out_sb_job   <= '0;
      in_lengths.delete();
    end else begin
      if (lane_valid) begin
        in_open  <= !in_end;
        in_count <= in_end ? 0 : (in_start ? 1 : in_count + 1);
        if (in_start) in_sb_job <= lane_sb;
        if (in_end) in_lengths.push_back(in_start ? 1 : in_count + 1);
      end
      if (pil_valid) begin
        out_open  <= !out_end;
        out_count <= out_end ? 0 : (out_start ? 1 : out_count + 1);
        if (out_start) out_sb_job <= pil_sb;
        if (out_end && in_lengths.size() > 0) in_lengths.pop_front();
      end
      pending_info <= pending_info + (out_data_end ? 1 : 0) - (pil_info_valid ? 1 : 0);
    end
  end

endmodule

bind mdt_pil mdt_pil_chk u_mdt_pil_chk (
    .clk           (clk),
    .rst_n         (rst_n && pil_rst_n),
    .lane_valid    (lane_valid),
    .lane_sb       (lane_sb),
    .pil_valid     (pil_valid),
    .pil_sb        (pil_sb),
    .pil_scale     (pil_scale),
    .pil_info_valid(pil_info_valid),
    .stage8_valid  (pil_valid_pipe[8]),
    .stage15_valid (pil_valid_pipe[15]),
    .d_run         (pil_d_run),
    .z_int_s8      (pil_z_s8[32:21]),
    .live_s15      (pil_live_s15),
    .csat_s15      (pil_csat_s15),
    .job_tag       (pil_job_tag),
    .job_tag_s11   (pil_xs_tag[XS_INFO_LAST]),
    .word_take     (pil_xs_take_s11)
);
