// ============================================================================
// mdt_tdc.v : TDC event gating, bin mapping and FIFOs
// ============================================================================

module mdt_tdc (
    clk,
    rst_n,
    tdc_valid,
    tdc_time,
    tdc_last,
    seq_owed,
    seq_fire,
    seq_frame_start,
    seq_dither,
    seq_acq,
    seq_buf,
    seq_last_shot,
    sch_acq_snap,
    hst_sweep_busy,
    hst_tdc_pop,
    tdc_hst_valid,
    tdc_hst_data,
    tdc_frame_closed,
    tdc_frame_drops,
    tdc_drop,
    tdc_rate,
    tdc_early,
    tdc_accepted
);

  parameter NUM_CHANNELS = 16;

  `include "mdt_defs.vh"

  localparam NC = NUM_CHANNELS;
  localparam REM_W = 17;
  localparam CYCLE_LSBS = 100;
  localparam GROUPS = (NC + 3) / 4;

  input wire clk;
  input wire rst_n;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire tdc_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(tdc_rst_n)
  );

  input wire [NC-1:0] tdc_valid;
  input wire [NC*MDT_TS_W-1:0] tdc_time;
  input wire [NC-1:0] tdc_last;

  input wire [NC-1:0] seq_owed;
  input wire seq_fire;
  input wire seq_frame_start;
  input wire [MDT_DITHER_W-1:0] seq_dither;
  input wire seq_acq;
  input wire seq_buf;
  input wire seq_last_shot;
  input wire [MDT_SNAP_W-1:0] sch_acq_snap;
  input wire hst_sweep_busy;
  input wire [NC-1:0] hst_tdc_pop;

  output wire [NC-1:0] tdc_hst_valid;
  output wire [NC*MDT_EVT_W-1:0] tdc_hst_data;
  output reg tdc_frame_closed;
  output reg [15:0] tdc_frame_drops;
  output wire [NC-1:0] tdc_drop;
  output wire [NC*MDT_RATE_W-1:0] tdc_rate;
  output wire [2*NC*MDT_CNT_W-1:0] tdc_early;
  output wire [2*NC*MDT_ACC_W-1:0] tdc_accepted;

  // --------------------------------------------------------------------------
  // Snapshot fields
  // --------------------------------------------------------------------------
  wire [MDT_SIZE_W-1:0] tdc_snap_size = sch_acq_snap[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  wire [MDT_BINW_W-1:0] tdc_snap_binw = sch_acq_snap[MDT_CFG_BINW_LSB+:MDT_BINW_W];
  wire [MDT_GATE_W-1:0] tdc_snap_gate = sch_acq_snap[MDT_CFG_GATE_LSB+:MDT_GATE_W];
  wire                  tdc_snap_first = sch_acq_snap[MDT_CFG_MODE_LSB+MDT_MODE_FIRST];
  wire [ MDT_LAT_W-1:0] tdc_snap_lat = sch_acq_snap[MDT_CFG_LAT_LSB+:MDT_LAT_W];
  wire [        NC-1:0] tdc_snap_chen = sch_acq_snap[MDT_CFG_CHEN_LSB+:NC];

  wire                  tdc_fire = seq_fire & seq_acq;

  // --------------------------------------------------------------------------
  // Shot and per-buffer settings
  // --------------------------------------------------------------------------
  // Settings are kept per buffer tag. Events still in the pipeline when the
  // next frame fires then keep their own frame's gate, width and size.
  reg                   tdc_shot_first;
  reg                   tdc_shot_tag;
  reg  [MDT_GATE_W-1:0] tdc_set_gate                                                   [0:1];
  reg  [MDT_BINW_W-1:0] tdc_set_binw                                                   [0:1];
  reg  [MDT_SIZE_W-1:0] tdc_set_size                                                   [0:1];

  always @(posedge clk or negedge tdc_rst_n) begin
    if (!tdc_rst_n) begin
      tdc_shot_first  <= 1'b0;
      tdc_shot_tag    <= 1'b0;
      tdc_set_gate[0] <= {MDT_GATE_W{1'b0}};
      tdc_set_gate[1] <= {MDT_GATE_W{1'b0}};
      tdc_set_binw[0] <= {MDT_BINW_W{1'b0}};
      tdc_set_binw[1] <= {MDT_BINW_W{1'b0}};
      tdc_set_size[0] <= {MDT_SIZE_W{1'b0}};
      tdc_set_size[1] <= {MDT_SIZE_W{1'b0}};
    end else if (tdc_fire) begin
      tdc_shot_first        <= tdc_snap_first;
      tdc_shot_tag          <= seq_buf;
      tdc_set_gate[seq_buf] <= tdc_snap_gate;
      tdc_set_binw[seq_buf] <= tdc_snap_binw;
      tdc_set_size[seq_buf] <= tdc_snap_size;
    end
  end

  wire [2*MDT_GATE_W-1:0] tdc_set_gate_bus = {tdc_set_gate[1], tdc_set_gate[0]};
  wire [2*MDT_BINW_W-1:0] tdc_set_binw_bus = {tdc_set_binw[1], tdc_set_binw[0]};
  wire [2*MDT_SIZE_W-1:0] tdc_set_size_bus = {tdc_set_size[1], tdc_set_size[0]};

  // --------------------------------------------------------------------------
  // Gate end countdown
  // --------------------------------------------------------------------------
  // The gate closes TDC_LAT + ceil((8 dither + GATE + N BINW) / 100) cycles
  // after the fire. The remainder counts down by 100 LSBs a cycle and the
  // gate is open while it is positive. The sum is split over the fire cycle
  // and the next, which is always open because N BINW is at least 256.
  reg                     tdc_fire_s1;
  reg  [       REM_W-1:0] tdc_span_a_s1;
  reg  [       REM_W-1:0] tdc_span_b_s1;
  reg  [       REM_W-1:0] tdc_remain;
  reg                     tdc_gate_run;

  wire [             3:0] tdc_width_log2 = 4'd8 + {2'b00, tdc_snap_size} + {2'b00, tdc_snap_binw};
  wire [       REM_W-1:0] tdc_gate_width = {{(REM_W - 1) {1'b0}}, 1'b1} << tdc_width_log2;
  wire [       REM_W-1:0] tdc_lat_lsbs = tdc_snap_lat * CYCLE_LSBS;

  always @(posedge clk or negedge tdc_rst_n) begin
    if (!tdc_rst_n) begin
      tdc_fire_s1 <= 1'b0;
    end else begin
      tdc_fire_s1 <= tdc_fire;
    end
  end

  always @(posedge clk) begin
    tdc_span_a_s1 <= {1'b0, tdc_snap_gate} + {{(REM_W - MDT_DITHER_W - 3) {1'b0}}, seq_dither, 3'b000};
    tdc_span_b_s1 <= tdc_gate_width + tdc_lat_lsbs - CYCLE_LSBS;
  end

  wire tdc_gate_last = tdc_gate_run & (tdc_remain <= CYCLE_LSBS);

  always @(posedge clk or negedge tdc_rst_n) begin
    if (!tdc_rst_n) begin
      tdc_remain   <= {REM_W{1'b0}};
      tdc_gate_run <= 1'b0;
    end else if (tdc_fire) begin
      tdc_gate_run <= 1'b0;
    end else if (tdc_fire_s1) begin
      tdc_remain   <= tdc_span_a_s1 + tdc_span_b_s1;
      tdc_gate_run <= 1'b1;
    end else if (tdc_gate_run) begin
      tdc_remain   <= tdc_remain - CYCLE_LSBS;
      tdc_gate_run <= ~tdc_gate_last;
    end
  end

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  wire                    tdc_take_en = seq_acq & ~hst_sweep_busy;
  wire [          NC-1:0] tdc_live;
  wire [          NC-1:0] tdc_closing;
  wire [          NC-1:0] tdc_keep_s3;
  wire [NC*MDT_EVT_W-1:0] tdc_evt_s3;
  wire [          NC-1:0] tdc_fifo_full;
  wire [          NC-1:0] tdc_fifo_empty;
  wire [          NC-1:0] tdc_push_s3;
  wire [             1:0] tdc_early_clear;
  reg                     tdc_close_s1;
  reg                     tdc_close_s2;
  reg                     tdc_close_s3;

  assign tdc_early_clear = {2{seq_frame_start & tdc_fire}} & {seq_buf, ~seq_buf};
  assign tdc_push_s3     = tdc_keep_s3 & ~tdc_fifo_full;

  genvar chan;
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_chan
      mdt_tdc_chan u_chan (
          .clk(clk),
          .rst_n(tdc_rst_n),
          .tdc_ch_valid(tdc_valid[chan]),
          .tdc_ch_time(tdc_time[chan*MDT_TS_W+:MDT_TS_W]),
          .tdc_ch_last(tdc_last[chan]),
          .tdc_ch_owed(seq_owed[chan]),
          .tdc_take_en(tdc_take_en),
          .tdc_fire(tdc_fire),
          .tdc_fire_en(tdc_snap_chen[chan]),
          .tdc_gate_last(tdc_gate_last),
          .tdc_shot_first(tdc_shot_first),
          .tdc_shot_tag(tdc_shot_tag),
          .tdc_set_gate(tdc_set_gate_bus),
          .tdc_set_binw(tdc_set_binw_bus),
          .tdc_set_size(tdc_set_size_bus),
          .tdc_close_s3(tdc_close_s3),
          .tdc_early_clear(tdc_early_clear),
          .tdc_fifo_full(tdc_fifo_full[chan]),
          .tdc_ch_live(tdc_live[chan]),
          .tdc_ch_closing(tdc_closing[chan]),
          .tdc_ch_keep_s3(tdc_keep_s3[chan]),
          .tdc_ch_evt_s3(tdc_evt_s3[chan*MDT_EVT_W+:MDT_EVT_W]),
          .tdc_ch_drop(tdc_drop[chan]),
          .tdc_ch_rate(tdc_rate[chan*MDT_RATE_W+:MDT_RATE_W]),
          .tdc_ch_early({
            tdc_early[(NC+chan)*MDT_CNT_W+:MDT_CNT_W], tdc_early[chan*MDT_CNT_W+:MDT_CNT_W]
          }),
          .tdc_ch_accepted({
            tdc_accepted[(NC+chan)*MDT_ACC_W+:MDT_ACC_W], tdc_accepted[chan*MDT_ACC_W+:MDT_ACC_W]
          })
      );

      mdt_fifo #(
          .WIDTH(MDT_EVT_W),
          .DEPTH(MDT_TDC_FIFO_DEPTH)
      ) u_fifo (
          .clk       (clk),
          .rst_n     (tdc_rst_n),
          .fifo_push (tdc_push_s3[chan]),
          .fifo_wdata(tdc_evt_s3[chan*MDT_EVT_W+:MDT_EVT_W]),
          .fifo_pop  (hst_tdc_pop[chan]),
          .fifo_rdata(tdc_hst_data[chan*MDT_EVT_W+:MDT_EVT_W]),
          .fifo_empty(tdc_fifo_empty[chan]),
          .fifo_full (tdc_fifo_full[chan]),
          .fifo_count()
      );

      assign tdc_hst_valid[chan] = ~tdc_fifo_empty[chan];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Frame close
  // --------------------------------------------------------------------------
  // The last shot is armed at its fire with the frame's enabled channels.
  // The frame closes in the cycle its last armed channel closes, and the
  // close travels the event pipeline so the counters latch behind the last
  // event of the frame.
  reg           tdc_last_pending;
  reg  [NC-1:0] tdc_last_wait;

  wire [NC-1:0] tdc_last_open = tdc_last_wait & tdc_live & ~tdc_closing;
  wire          tdc_close_s0 = tdc_last_pending & ~|tdc_last_open;

  always @(posedge clk or negedge tdc_rst_n) begin
    if (!tdc_rst_n) begin
      tdc_last_pending <= 1'b0;
      tdc_last_wait    <= {NC{1'b0}};
    end else if (tdc_fire && seq_last_shot) begin
      tdc_last_pending <= 1'b1;
      tdc_last_wait    <= tdc_snap_chen;
    end else if (tdc_close_s0) begin
      tdc_last_pending <= 1'b0;
      tdc_last_wait    <= {NC{1'b0}};
    end else begin
      tdc_last_wait <= tdc_last_open;
    end
  end

  always @(posedge clk or negedge tdc_rst_n) begin
    if (!tdc_rst_n) begin
      tdc_close_s1 <= 1'b0;
      tdc_close_s2 <= 1'b0;
      tdc_close_s3 <= 1'b0;
    end else begin
      tdc_close_s1 <= tdc_close_s0;
      tdc_close_s2 <= tdc_close_s1;
      tdc_close_s3 <= tdc_close_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Frame drop total
  // --------------------------------------------------------------------------
  // The sum of the latched per-channel drop counts, saturated to 16 bits,
  // equals the saturated frame total: one saturated channel already puts
  // the sum at or above the limit.
  reg        tdc_close_s4;
  reg        tdc_close_s5;
  reg [17:0] tdc_drop_part_s5[0:GROUPS-1];
  reg [19:0] tdc_drop_sum;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_drop_part
      wire [17:0] tdc_drop_part;
      if (4 * group + 3 < NC) begin : g_full
        assign tdc_drop_part =
            {2'b00, tdc_rate[(4*group+0)*MDT_RATE_W+16+:16]} +
            {2'b00, tdc_rate[(4*group+1)*MDT_RATE_W+16+:16]} +
            {2'b00, tdc_rate[(4*group+2)*MDT_RATE_W+16+:16]} +
            {2'b00, tdc_rate[(4*group+3)*MDT_RATE_W+16+:16]};
      end else begin : g_tail
        integer k;
        reg [17:0] tdc_tail_sum;
        always @(*) begin
          tdc_tail_sum = 18'd0;
          for (k = 4 * group; k < NC; k = k + 1) begin
            tdc_tail_sum = tdc_tail_sum + {2'b00, tdc_rate[k*MDT_RATE_W+16+:16]};
          end
        end
        assign tdc_drop_part = tdc_tail_sum;
      end
      always @(posedge clk) begin
        tdc_drop_part_s5[group] <= tdc_drop_part;
      end
    end
  endgenerate

  integer g;
  always @(*) begin
    tdc_drop_sum = 20'd0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      tdc_drop_sum = tdc_drop_sum + {2'b00, tdc_drop_part_s5[g]};
    end
  end

  always @(posedge clk or negedge tdc_rst_n) begin
    if (!tdc_rst_n) begin
      tdc_close_s4     <= 1'b0;
      tdc_close_s5     <= 1'b0;
      tdc_frame_closed <= 1'b0;
      tdc_frame_drops  <= 16'd0;
    end else begin
      tdc_close_s4     <= tdc_close_s3;
      tdc_close_s5     <= tdc_close_s4;
      tdc_frame_closed <= tdc_close_s5;
      if (tdc_close_s5) begin
        tdc_frame_drops <= (|tdc_drop_sum[19:16]) ? 16'hFFFF : tdc_drop_sum[15:0];
      end
    end
  end

endmodule
