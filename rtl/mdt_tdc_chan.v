// ============================================================================
// mdt_tdc_chan.v : one TDC channel, shot gating and bin pipeline
// ============================================================================

module mdt_tdc_chan (
    clk,
    rst_n,
    tdc_ch_valid,
    tdc_ch_time,
    tdc_ch_last,
    tdc_ch_owed,
    tdc_take_en,
    tdc_fire,
    tdc_fire_en,
    tdc_gate_last,
    tdc_shot_first,
    tdc_shot_tag,
    tdc_set_gate,
    tdc_set_binw,
    tdc_set_size,
    tdc_close_s3,
    tdc_early_clear,
    tdc_fifo_full,
    tdc_ch_live,
    tdc_ch_closing,
    tdc_ch_keep_s3,
    tdc_ch_evt_s3,
    tdc_ch_drop,
    tdc_ch_rate,
    tdc_ch_early,
    tdc_ch_accepted
);

  `include "mdt_defs.vh"

  localparam CNT16_MAX = 16'hFFFF;
  localparam [MDT_ACC_W-1:0] ACC_MAX = {MDT_ACC_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire tdc_ch_valid;
  input wire [MDT_TS_W-1:0] tdc_ch_time;
  input wire tdc_ch_last;
  input wire tdc_ch_owed;

  input wire tdc_take_en;
  input wire tdc_fire;
  input wire tdc_fire_en;
  input wire tdc_gate_last;
  input wire tdc_shot_first;
  input wire tdc_shot_tag;
  input wire [2*MDT_GATE_W-1:0] tdc_set_gate;
  input wire [2*MDT_BINW_W-1:0] tdc_set_binw;
  input wire [2*MDT_SIZE_W-1:0] tdc_set_size;
  input wire tdc_close_s3;
  input wire [1:0] tdc_early_clear;
  input wire tdc_fifo_full;

  output reg tdc_ch_live;
  output wire tdc_ch_closing;
  output reg tdc_ch_keep_s3;
  output wire [MDT_EVT_W-1:0] tdc_ch_evt_s3;
  output reg tdc_ch_drop;
  output reg [MDT_RATE_W-1:0] tdc_ch_rate;
  output wire [2*MDT_CNT_W-1:0] tdc_ch_early;
  output wire [2*MDT_ACC_W-1:0] tdc_ch_accepted;

  // --------------------------------------------------------------------------
  // Shot state
  // --------------------------------------------------------------------------
  reg tdc_used;

  // An owed last-of-shot and the events before it belong to a shot that
  // timed out in mdt_seq. They neither close nor fill the open shot.
  wire tdc_last_own = tdc_ch_last & ~tdc_ch_owed;

  wire tdc_take_s0 = tdc_ch_valid & tdc_ch_live & tdc_take_en & ~tdc_ch_owed &
                     ~(tdc_shot_first & tdc_used);

  // A new fire closes whatever is left of the previous shot
  assign tdc_ch_closing = tdc_ch_live & (tdc_last_own | tdc_gate_last | tdc_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdc_ch_live <= 1'b0;
      tdc_used    <= 1'b0;
    end else if (tdc_fire) begin
      tdc_ch_live <= tdc_fire_en;
      tdc_used    <= 1'b0;
    end else begin
      if (tdc_ch_closing) begin
        tdc_ch_live <= 1'b0;
      end
      if (tdc_take_s0) begin
        tdc_used <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: registered event
  // --------------------------------------------------------------------------
  reg                tdc_take_s1;
  reg                tdc_tag_s1;
  reg                tdc_first_s1;
  reg [MDT_TS_W-1:0] tdc_time_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdc_take_s1 <= 1'b0;
    end else begin
      tdc_take_s1 <= tdc_take_s0;
    end
  end

  always @(posedge clk) begin
    tdc_tag_s1   <= tdc_shot_tag;
    tdc_first_s1 <= tdc_shot_first;
    tdc_time_s1  <= tdc_ch_time;
  end

  // --------------------------------------------------------------------------
  // Stage 2: subtract gate
  // --------------------------------------------------------------------------
  wire [MDT_GATE_W-1:0] tdc_gate_s1 = tdc_set_gate[tdc_tag_s1*MDT_GATE_W+:MDT_GATE_W];
  wire [    MDT_TS_W:0] tdc_diff_s1 = {1'b0, tdc_time_s1} - {1'b0, tdc_gate_s1};

  reg                   tdc_take_s2;
  reg                   tdc_tag_s2;
  reg                   tdc_first_s2;
  reg                   tdc_early_s2;
  reg  [  MDT_TS_W-1:0] tdc_diff_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdc_take_s2 <= 1'b0;
    end else begin
      tdc_take_s2 <= tdc_take_s1;
    end
  end

  always @(posedge clk) begin
    tdc_tag_s2   <= tdc_tag_s1;
    tdc_first_s2 <= tdc_first_s1;
    tdc_early_s2 <= tdc_diff_s1[MDT_TS_W];
    tdc_diff_s2  <= tdc_diff_s1[MDT_TS_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Stage 3: bin width shift and range check
  // --------------------------------------------------------------------------
  wire [MDT_BINW_W-1:0] tdc_binw_s2 = tdc_set_binw[tdc_tag_s2*MDT_BINW_W+:MDT_BINW_W];
  wire [MDT_SIZE_W-1:0] tdc_size_s2 = tdc_set_size[tdc_tag_s2*MDT_SIZE_W+:MDT_SIZE_W];
  wire [  MDT_TS_W-1:0] tdc_shift_s2 = tdc_diff_s2 >> tdc_binw_s2;

  // Bits at and above log2(N) must be zero for an in-gate bin
  reg                   tdc_over_s2;
  always @(*) begin
    case (tdc_size_s2)
      MDT_SIZE_256:  tdc_over_s2 = |tdc_shift_s2[MDT_TS_W-1:8];
      MDT_SIZE_512:  tdc_over_s2 = |tdc_shift_s2[MDT_TS_W-1:9];
      MDT_SIZE_1024: tdc_over_s2 = |tdc_shift_s2[MDT_TS_W-1:10];
      default:       tdc_over_s2 = |tdc_shift_s2[MDT_TS_W-1:11];
    endcase
  end

  reg                 tdc_oog_s3;
  reg                 tdc_early_s3;
  reg                 tdc_tag_s3;
  reg [MDT_BIN_W-1:0] tdc_bin_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdc_ch_keep_s3 <= 1'b0;
      tdc_oog_s3     <= 1'b0;
      tdc_early_s3   <= 1'b0;
    end else begin
      tdc_ch_keep_s3 <= tdc_take_s2 & ~tdc_early_s2 & ~tdc_over_s2;
      tdc_oog_s3     <= tdc_take_s2 & ~tdc_early_s2 & tdc_over_s2;
      tdc_early_s3   <= tdc_take_s2 & tdc_early_s2 & tdc_first_s2;
    end
  end

  always @(posedge clk) begin
    tdc_tag_s3 <= tdc_tag_s2;
    tdc_bin_s3 <= tdc_shift_s2[MDT_BIN_W-1:0];
  end

  assign tdc_ch_evt_s3 = {tdc_tag_s3, tdc_bin_s3};

  // --------------------------------------------------------------------------
  // FIFO write side and drop pulse
  // --------------------------------------------------------------------------
  wire tdc_push_s3 = tdc_ch_keep_s3 & ~tdc_fifo_full;
  wire tdc_lost_s3 = tdc_ch_keep_s3 & tdc_fifo_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdc_ch_drop <= 1'b0;
    end else begin
      tdc_ch_drop <= tdc_lost_s3;
    end
  end

  // --------------------------------------------------------------------------
  // Frame counters, latched and cleared at frame close
  // --------------------------------------------------------------------------
  reg [15:0] tdc_accepted;
  reg [15:0] tdc_dropped;
  reg [15:0] tdc_out_of_gate;

  wire [15:0] tdc_accepted_next = tdc_accepted + {15'd0, tdc_push_s3 && (tdc_accepted != CNT16_MAX)};
  wire [15:0] tdc_dropped_next = tdc_dropped + {15'd0, tdc_lost_s3 && (tdc_dropped != CNT16_MAX)};
  wire [15:0] tdc_out_of_gate_next =
      tdc_out_of_gate + {15'd0, tdc_oog_s3 && (tdc_out_of_gate != CNT16_MAX)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdc_accepted    <= 16'd0;
      tdc_dropped     <= 16'd0;
      tdc_out_of_gate <= 16'd0;
      tdc_ch_rate     <= {MDT_RATE_W{1'b0}};
    end else if (tdc_close_s3) begin
      tdc_accepted    <= 16'd0;
      tdc_dropped     <= 16'd0;
      tdc_out_of_gate <= 16'd0;
      tdc_ch_rate     <= {tdc_out_of_gate_next, tdc_dropped_next, tdc_accepted_next};
    end else begin
      tdc_accepted    <= tdc_accepted_next;
      tdc_dropped     <= tdc_dropped_next;
      tdc_out_of_gate <= tdc_out_of_gate_next;
    end
  end

  // --------------------------------------------------------------------------
  // Early-shot and accepted counts per buffer
  // --------------------------------------------------------------------------
  // Both are cleared at the first fire of a frame on the buffer and hold
  // from the frame's close until then, for the jobs of the frame.
  reg [MDT_CNT_W-1:0] tdc_early_count[0:1];

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_early
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tdc_early_count[buffer] <= {MDT_CNT_W{1'b0}};
        end else if (tdc_early_clear[buffer]) begin
          tdc_early_count[buffer] <= {MDT_CNT_W{1'b0}};
        end else if (tdc_early_s3 && (tdc_tag_s3 == buffer) &&
                     (tdc_early_count[buffer] != MDT_CNT_MAX)) begin
          tdc_early_count[buffer] <= tdc_early_count[buffer] + 1'b1;
        end
      end
      assign tdc_ch_early[buffer*MDT_CNT_W+:MDT_CNT_W] = tdc_early_count[buffer];
    end

    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_acc
      reg [MDT_ACC_W-1:0] tdc_acc_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tdc_acc_count <= {MDT_ACC_W{1'b0}};
        end else if (tdc_early_clear[buffer]) begin
          tdc_acc_count <= {MDT_ACC_W{1'b0}};
        end else if (tdc_push_s3 && (tdc_tag_s3 == buffer) && (tdc_acc_count != ACC_MAX)) begin
          tdc_acc_count <= tdc_acc_count + 1'b1;
        end
      end
      assign tdc_ch_accepted[buffer*MDT_ACC_W+:MDT_ACC_W] = tdc_acc_count;
    end
  endgenerate

endmodule
