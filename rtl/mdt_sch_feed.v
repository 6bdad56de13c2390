// ============================================================================
// mdt_sch_feed.v : per-lane job feeder of the scheduler
// ============================================================================

module mdt_sch_feed (
    clk,
    rst_n,
    feed_item_valid,
    feed_item_tpl,
    feed_item_buf,
    feed_item_mask,
    feed_item_size,
    feed_item_done,
    feed_tpl_wait,
    feed_tpl_go,
    feed_tpl_valid,
    feed_tpl_data,
    feed_tpl_first,
    feed_tpl_last,
    feed_tpl_info,
    feed_busy,
    tdc_early,
    tdc_accepted,
    hst_rd_valid,
    hst_rd_count,
    hst_rd_last,
    sch_rd_start,
    sch_rd_chan,
    sch_rd_buf,
    sch_rd_size,
    sch_lane_valid,
    sch_lane_data,
    sch_lane_sb,
    sch_lane_early,
    sch_lane_info
);

  `include "mdt_defs.vh"

  parameter NUM_CHANNELS = 16;

  localparam NC = NUM_CHANNELS;
  localparam FLUSH_W = MDT_BIN_W + 2;
  localparam [FLUSH_W-1:0] FLUSH_TAIL_M1 = 13;

  // --------------------------------------------------------------------------
  // Feeder states
  // --------------------------------------------------------------------------
  localparam ST_IDLE = 3'd0;
  localparam ST_START = 3'd1;
  localparam ST_DATA = 3'd2;
  localparam ST_FLUSH = 3'd3;
  localparam ST_TPL = 3'd4;

  input wire clk;
  input wire rst_n;

  input wire feed_item_valid;
  input wire feed_item_tpl;
  input wire feed_item_buf;
  input wire [NC-1:0] feed_item_mask;
  input wire [MDT_SIZE_W-1:0] feed_item_size;
  output reg feed_item_done;
  output wire feed_tpl_wait;
  input wire feed_tpl_go;
  input wire feed_tpl_valid;
  input wire [MDT_PIL_W-1:0] feed_tpl_data;
  input wire feed_tpl_first;
  input wire feed_tpl_last;
  input wire [MDT_JINFO_W-1:0] feed_tpl_info;
  output wire feed_busy;

  input wire [2*NC*MDT_CNT_W-1:0] tdc_early;
  input wire [2*NC*MDT_ACC_W-1:0] tdc_accepted;

  input wire hst_rd_valid;
  input wire [MDT_CNT_W-1:0] hst_rd_count;
  input wire hst_rd_last;
  output wire sch_rd_start;
  output wire [MDT_CHAN_W-1:0] sch_rd_chan;
  output wire sch_rd_buf;
  output wire [MDT_SIZE_W-1:0] sch_rd_size;

  output reg sch_lane_valid;
  output reg [MDT_PIL_W-1:0] sch_lane_data;
  output reg [MDT_SB_W-1:0] sch_lane_sb;
  output reg [MDT_CNT_W-1:0] sch_lane_early;
  output reg [MDT_JINFO_W-1:0] sch_lane_info;

  reg [2:0] feed_state;
  reg [NC-1:0] feed_remaining;
  reg feed_buf;
  reg [MDT_SIZE_W-1:0] feed_size;
  reg [MDT_CHAN_W-1:0] feed_chan;
  reg feed_first_pending;
  reg [MDT_CNT_W-1:0] feed_early_job;
  reg [MDT_ACC_W-1:0] feed_accepted_job;
  reg [FLUSH_W-1:0] feed_flush_count;
  reg feed_flush_first;
  reg feed_tpl_owed;

  // --------------------------------------------------------------------------
  // Next channel of the frame: lowest remaining, by prefix OR
  // --------------------------------------------------------------------------
  reg [NC-1:0] feed_onehot;
  reg [MDT_CHAN_W-1:0] feed_lowest;
  integer c;

  always @(*) begin
    for (c = 0; c < NC; c = c + 1)
    feed_onehot[c] = feed_remaining[c] && !(|(feed_remaining & ((1 << c) - 1)));
    feed_lowest = {MDT_CHAN_W{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (feed_onehot[c]) feed_lowest = feed_lowest | c[MDT_CHAN_W-1:0];
    end
  end

  wire feed_more = |feed_remaining;
  wire feed_data_end = (feed_state == ST_DATA) && hst_rd_valid && hst_rd_last;
  wire feed_start = (feed_state == ST_START) || (feed_data_end && feed_more);

  wire [MDT_CHAN_W:0] feed_count_index = feed_buf * NC + feed_lowest;
  wire [MDT_CNT_W-1:0] feed_early_sel = tdc_early[feed_count_index*MDT_CNT_W+:MDT_CNT_W];
  wire [MDT_ACC_W-1:0] feed_accepted_sel = tdc_accepted[feed_count_index*MDT_ACC_W+:MDT_ACC_W];

  // Flush of 2(N-1) + 16 samples, counted down to zero
  wire [FLUSH_W-1:0] feed_two_n = {{(FLUSH_W - 2) {1'b0}}, 2'b10} << {2'b10, feed_size};
  wire [FLUSH_W-1:0] feed_flush_len_m1 = feed_two_n + FLUSH_TAIL_M1;
  wire [FLUSH_W-1:0] feed_item_two_n = {{(FLUSH_W - 2) {1'b0}}, 2'b10} << {2'b10, feed_item_size};
  wire [FLUSH_W-1:0] feed_item_flush_len_m1 = feed_item_two_n + FLUSH_TAIL_M1;

  // A lane with no channel still flushes a template job fed to it, because
  // the template samples would otherwise wait in the transform for the next
  // job and leave it with that job's settings
  wire feed_item_empty = feed_item_valid && !feed_item_tpl && (feed_item_mask == {NC{1'b0}});

  assign sch_rd_start = feed_start;
  assign sch_rd_chan = feed_lowest;
  assign sch_rd_buf = feed_buf;
  assign sch_rd_size = feed_size;

  assign feed_tpl_wait = (feed_state == ST_IDLE) && feed_item_valid && feed_item_tpl;
  assign feed_busy = (feed_state != ST_IDLE);

  always @(*) begin
    feed_item_done = 1'b0;
    case (feed_state)
      ST_IDLE: feed_item_done = feed_item_empty && !feed_tpl_owed;
      ST_FLUSH: feed_item_done = (feed_flush_count == {FLUSH_W{1'b0}});
      ST_TPL: feed_item_done = feed_tpl_valid && feed_tpl_last;
      default: feed_item_done = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Job sequencing
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_state         <= ST_IDLE;
      feed_remaining     <= {NC{1'b0}};
      feed_buf           <= 1'b0;
      feed_size          <= {MDT_SIZE_W{1'b0}};
      feed_chan          <= {MDT_CHAN_W{1'b0}};
      feed_first_pending <= 1'b0;
      feed_early_job     <= {MDT_CNT_W{1'b0}};
      feed_accepted_job  <= {MDT_ACC_W{1'b0}};
      feed_flush_count   <= {FLUSH_W{1'b0}};
      feed_flush_first   <= 1'b0;
      feed_tpl_owed      <= 1'b0;
    end else begin
      if (feed_start) begin
        feed_remaining     <= feed_remaining & ~feed_onehot;
        feed_chan          <= feed_lowest;
        feed_first_pending <= 1'b1;
        feed_early_job     <= feed_early_sel;
        feed_accepted_job  <= feed_accepted_sel;
      end else if ((feed_state == ST_DATA) && hst_rd_valid) begin
        feed_first_pending <= 1'b0;
      end

      case (feed_state)
        ST_IDLE: begin
          if (feed_item_valid && feed_item_tpl && feed_tpl_go) begin
            feed_buf   <= feed_item_buf;
            feed_state <= ST_TPL;
          end else if (feed_item_empty && feed_tpl_owed) begin
            feed_buf         <= feed_item_buf;
            feed_size        <= feed_item_size;
            feed_flush_count <= feed_item_flush_len_m1;
            feed_flush_first <= 1'b1;
            feed_tpl_owed    <= 1'b0;
            feed_state       <= ST_FLUSH;
          end else if (feed_item_valid && !feed_item_tpl && (feed_item_mask != {NC{1'b0}})) begin
            feed_remaining <= feed_item_mask;
            feed_buf       <= feed_item_buf;
            feed_size      <= feed_item_size;
            feed_tpl_owed  <= 1'b0;
            feed_state     <= ST_START;
          end
        end
        ST_START: feed_state <= ST_DATA;
        ST_DATA: begin
          if (feed_data_end && !feed_more) begin
            feed_flush_count <= feed_flush_len_m1;
            feed_flush_first <= 1'b1;
            feed_state       <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          feed_flush_count <= feed_flush_count - 1'b1;
          feed_flush_first <= 1'b0;
          if (feed_flush_count == {FLUSH_W{1'b0}}) feed_state <= ST_IDLE;
        end
        ST_TPL: begin
          if (feed_tpl_valid && feed_tpl_last) begin
            feed_tpl_owed <= 1'b1;
            feed_state    <= ST_IDLE;
          end
        end
        default:  feed_state <= ST_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Lane output register
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_lane_valid <= 1'b0;
      sch_lane_data  <= {MDT_PIL_W{1'b0}};
      sch_lane_sb    <= {MDT_SB_W{1'b0}};
      sch_lane_early <= {MDT_CNT_W{1'b0}};
      sch_lane_info  <= {MDT_JINFO_W{1'b0}};
    end else begin
      sch_lane_valid <= 1'b0;
      case (feed_state)
        ST_DATA: begin
          if (hst_rd_valid) begin
            sch_lane_valid <= 1'b1;
            sch_lane_data <= {{(MDT_PIL_W - MDT_CNT_W) {1'b0}}, hst_rd_count};
            sch_lane_sb <= {
              1'b0, feed_buf, MDT_JOB_DATA, feed_chan, hst_rd_last, feed_first_pending
            };
            if (feed_first_pending) begin
              sch_lane_early <= feed_early_job;
              sch_lane_info  <= {{(MDT_JINFO_W - MDT_ACC_W) {1'b0}}, feed_accepted_job};
            end
          end
        end
        ST_FLUSH: begin
          sch_lane_valid <= 1'b1;
          sch_lane_data <= {MDT_PIL_W{1'b0}};
          sch_lane_sb <= {
            1'b0,
            feed_buf,
            MDT_JOB_FLUSH,
            {MDT_CHAN_W{1'b0}},
            feed_flush_count == {FLUSH_W{1'b0}},
            feed_flush_first
          };
          if (feed_flush_first) sch_lane_info <= {MDT_JINFO_W{1'b0}};
        end
        ST_TPL: begin
          if (feed_tpl_valid) begin
            sch_lane_valid <= 1'b1;
            sch_lane_data <= feed_tpl_data;
            sch_lane_sb <= {
              1'b0, feed_buf, MDT_JOB_TPL, {MDT_CHAN_W{1'b0}}, feed_tpl_last, feed_tpl_first
            };
            if (feed_tpl_first) sch_lane_info <= feed_tpl_info;
          end
        end
        default: sch_lane_valid <= 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Supported channel counts
  // --------------------------------------------------------------------------
  // The channel field and the count index hold at most 2^MDT_CHAN_W channels
  generate
    if ((NC < 1) || (NC > (1 << MDT_CHAN_W))) begin : g_channels_unsupported
      mdt_sch_channel_count_not_supported u_missing ();
    end
  endgenerate

endmodule
