// ============================================================================
// mdt_tdc_chk.sv : mdt_tdc FIFO, drop and buffer tag assertions
// ============================================================================

module mdt_tdc_chk #(
    parameter int NUM_CHANNELS = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       seq_frame_start,
    input logic                       seq_fire,
    input logic [   NUM_CHANNELS-1:0] seq_owed,
    input logic [   NUM_CHANNELS-1:0] tdc_valid,
    input logic                       seq_acq,
    input logic                       seq_buf,
    input logic [   NUM_CHANNELS-1:0] tdc_keep_s3,
    input logic [   NUM_CHANNELS-1:0] tdc_push_s3,
    input logic [   NUM_CHANNELS-1:0] tdc_fifo_full,
    input logic [NUM_CHANNELS*12-1:0] tdc_evt_s3,
    input logic [   NUM_CHANNELS-1:0] tdc_drop,
    input logic [   NUM_CHANNELS-1:0] tdc_hst_valid,
    input logic [   NUM_CHANNELS-1:0] hst_tdc_pop,
    input logic                       tdc_last_pending,
    input logic                       tdc_frame_closed,
    input logic [NUM_CHANNELS*46-1:0] tdc_accepted
);

  localparam int NC = NUM_CHANNELS;

  // --------------------------------------------------------------------------
  // Frames open in the unit, oldest first
  // --------------------------------------------------------------------------
  logic [1:0] open_count;
  logic       open_tag   [0:1];
  logic [1:0] tag_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count  <= '0;
      open_tag[0] <= 1'b0;
      open_tag[1] <= 1'b0;
    end else begin
      case ({
        seq_frame_start && seq_fire && seq_acq, tdc_frame_closed
      })
        2'b10: begin
          open_tag[open_count[0]] <= seq_buf;
          open_count <= open_count + 1'b1;
        end
        2'b01: begin
          open_tag[0] <= open_tag[1];
          open_count  <= open_count - 1'b1;
        end
        2'b11: begin
          if (open_count == 2'd1) open_tag[0] <= seq_buf;
          else begin
            open_tag[0] <= open_tag[1];
            open_tag[1] <= seq_buf;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    tag_open = '0;
    if (open_count >= 2'd1) tag_open[open_tag[0]] = 1'b1;
    if (open_count == 2'd2) tag_open[open_tag[1]] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Frame bookkeeping
  // --------------------------------------------------------------------------
  a_close_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tdc_frame_closed |-> open_count != 2'd0)
  else $error("TEST FAILED: tdc_frame_closed with no frame open");

  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= 2'd2)
  else $error("TEST FAILED: more than two frames open in mdt_tdc");

  a_close_after_last_shot :
  assert property (@(posedge clk) disable iff (!rst_n) tdc_frame_closed |-> $past(
      tdc_last_pending, 6
  ))
  else $error("TEST FAILED: tdc_frame_closed without an armed last shot six cycles before");

  a_close_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tdc_frame_closed |=> !tdc_frame_closed)
  else $error("TEST FAILED: tdc_frame_closed longer than one cycle");

  // --------------------------------------------------------------------------
  // Per channel FIFO and drop
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NC; c++) begin : g_chan
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) tdc_push_s3[c] |-> !tdc_fifo_full[c])
    else $error("TEST FAILED: channel %0d: FIFO written while full", c);

    a_full_drops :
    assert property (@(posedge clk) disable iff (!rst_n)
        tdc_keep_s3[c] && tdc_fifo_full[c] |=> tdc_drop[c])
    else $error("TEST FAILED: channel %0d: event lost at a full FIFO without a drop pulse", c);

    a_drop_cause :
    assert property (@(posedge clk) disable iff (!rst_n) tdc_drop[c] |-> $past(
        tdc_keep_s3[c] && tdc_fifo_full[c]
    ))
    else $error("TEST FAILED: channel %0d: drop pulse without a lost event", c);

    a_kept_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        tdc_keep_s3[c] && !tdc_fifo_full[c] |-> tdc_push_s3[c])
    else $error("TEST FAILED: channel %0d: kept event neither written nor dropped", c);

    a_tag_acquiring :
    assert property (@(posedge clk) disable iff (!rst_n)
        tdc_push_s3[c] |-> tag_open[tdc_evt_s3[c*12+11]])
    else
      $error(
          "TEST FAILED: channel %0d: event written with tag %0d of a buffer not acquiring",
          c,
          tdc_evt_s3[c*12+11]
      );

    // An event offered while the channel owes a last-of-shot never reaches
    // the FIFO: it belongs to the timed-out shot
    a_owed_discard :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_owed[c] && tdc_valid[c] |-> ##3 !tdc_keep_s3[c])
    else $error("TEST FAILED: channel %0d: event taken while a last-of-shot is owed", c);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) hst_tdc_pop[c] |-> tdc_hst_valid[c])
    else $error("TEST FAILED: channel %0d: pop of an empty FIFO", c);

    // Accepted counts step only by a write of their own tag or by the clear
    for (genvar b = 0; b < 2; b++) begin : g_acc
      wire [22:0] count = tdc_accepted[(b*NC+c)*23+:23];
      wire clear = seq_frame_start && seq_fire && seq_acq && (seq_buf == b);
      wire write = tdc_push_s3[c] && (tdc_evt_s3[c*12+11] == b);
      logic [22:0] count_prev;
      logic clear_prev;
      logic write_prev;
      logic valid_prev;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_prev <= '0;
          clear_prev <= 1'b0;
          write_prev <= 1'b0;
          valid_prev <= 1'b0;
        end else begin
          count_prev <= count;
          clear_prev <= clear;
          write_prev <= write;
          valid_prev <= 1'b1;
        end
      end

      wire [22:0] count_expect = clear_prev ? 23'd0
          : (write_prev && count_prev != 23'h7F_FFFF) ? count_prev + 23'd1 : count_prev;

      a_acc_step :
      assert property (@(posedge clk) disable iff (!rst_n) valid_prev |-> count == count_expect)
      else $error("TEST FAILED: channel %0d: accepted count of buffer %0d stepped wrongly", c, b);
    end
  end

endmodule

bind mdt_tdc mdt_tdc_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_mdt_tdc_chk (
    .clk             (clk),
    .rst_n           (rst_n && tdc_rst_n),
    .seq_frame_start (seq_frame_start),
    .seq_fire        (seq_fire),
    .seq_owed        (seq_owed),
    .tdc_valid       (tdc_valid),
    .seq_acq         (seq_acq),
    .seq_buf         (seq_buf),
    .tdc_keep_s3     (tdc_keep_s3),
    .tdc_push_s3     (tdc_push_s3),
    .tdc_fifo_full   (tdc_fifo_full),
    .tdc_evt_s3      (tdc_evt_s3),
    .tdc_drop        (tdc_drop),
    .tdc_hst_valid   (tdc_hst_valid),
    .hst_tdc_pop     (hst_tdc_pop),
    .tdc_last_pending(tdc_last_pending),
    .tdc_frame_closed(tdc_frame_closed),
    .tdc_accepted    (tdc_accepted)
);
