// ============================================================================
// mdt_hst.v : histogram banks, increment engines, readout and sweep
// ============================================================================

module mdt_hst (
    clk,
    rst_n,
    tdc_hst_valid,
    tdc_hst_data,
    hst_tdc_pop,
    sch_rd_start,
    sch_rd_chan,
    sch_rd_buf,
    sch_rd_size,
    hst_rd_valid,
    hst_rd_count,
    hst_rd_last,
    hst_rd_done,
    hst_sat_inc,
    hst_sweep_busy,
    hst_drained
);

  parameter NUM_CHANNELS = 16;
  parameter NUM_LANES = 2;
  parameter MAX_BINS = 2048;

  `include "mdt_defs.vh"

  localparam NC = NUM_CHANNELS;
  localparam NL = NUM_LANES;
  localparam NB = 2 * NC;
  localparam WORDS = MAX_BINS / 2;
  localparam AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam WORD_W = 2 * MDT_CNT_W;
  localparam TAG_BIT = MDT_EVT_W - 1;
  localparam TABLE_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire [NC-1:0] tdc_hst_valid;
  input wire [NC*MDT_EVT_W-1:0] tdc_hst_data;
  output wire [NC-1:0] hst_tdc_pop;
  input wire [NL-1:0] sch_rd_start;
  input wire [NL*MDT_CHAN_W-1:0] sch_rd_chan;
  input wire [NL-1:0] sch_rd_buf;
  input wire [NL*MDT_SIZE_W-1:0] sch_rd_size;
  output wire [NL-1:0] hst_rd_valid;
  output wire [NL*MDT_CNT_W-1:0] hst_rd_count;
  output wire [NL-1:0] hst_rd_last;
  output wire [NL-1:0] hst_rd_done;
  output wire [NL-1:0] hst_sat_inc;
  output wire hst_sweep_busy;
  output wire [1:0] hst_drained;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire hst_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(hst_rst_n)
  );

  genvar c;
  genvar b;
  genvar l;
  integer k;

  // ==========================================================================
  // Reset sweep
  // ==========================================================================
  // Busy is set by reset and the sweep begins at the first edge after its
  // release, so every bank word is written exactly once in WORDS cycles.
  reg sweep_busy;
  reg [AW-1:0] sweep_addr;

  always @(posedge clk or negedge hst_rst_n) begin
    if (!hst_rst_n) begin
      sweep_busy <= 1'b1;
      sweep_addr <= {AW{1'b0}};
    end else if (sweep_busy) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (&sweep_addr) begin
        sweep_busy <= 1'b0;
      end
    end
  end

  assign hst_sweep_busy = sweep_busy;

  // ==========================================================================
  // Bank ports
  // ==========================================================================
  wire [NB-1:0] hst_bank_en;
  wire [NB-1:0] hst_bank_we;
  wire [NB*AW-1:0] hst_bank_addr;
  wire [NB*WORD_W-1:0] hst_bank_wdata;
  wire [NB*WORD_W-1:0] hst_bank_rdata;

  wire [NC-1:0] hst_eng_ram_en;
  wire [NC-1:0] hst_eng_ram_we;
  wire [NC-1:0] hst_eng_ram_buf;
  wire [NC*AW-1:0] hst_eng_ram_addr;
  wire [NC*WORD_W-1:0] hst_eng_ram_wdata;
  wire [2*NC-1:0] hst_eng_busy;

  wire [NL-1:0] hst_lane_ram_en;
  wire [NL-1:0] hst_lane_ram_we;
  wire [NL*MDT_CHAN_W-1:0] hst_lane_ram_chan;
  wire [NL-1:0] hst_lane_ram_buf;
  wire [NL*AW-1:0] hst_lane_ram_addr;

  // ==========================================================================
  // Increment engines
  // ==========================================================================
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_eng
      mdt_hst_eng #(
          .MAX_BINS   (MAX_BINS),
          .TABLE_DEPTH(TABLE_DEPTH)
      ) u_eng (
          .clk              (clk),
          .rst_n            (hst_rst_n),
          .hst_eng_enable   (!sweep_busy),
          .tdc_hst_valid    (tdc_hst_valid[c]),
          .tdc_hst_data     (tdc_hst_data[c*MDT_EVT_W+:MDT_EVT_W]),
          .hst_tdc_pop      (hst_tdc_pop[c]),
          .hst_eng_ram_en   (hst_eng_ram_en[c]),
          .hst_eng_ram_we   (hst_eng_ram_we[c]),
          .hst_eng_ram_buf  (hst_eng_ram_buf[c]),
          .hst_eng_ram_addr (hst_eng_ram_addr[c*AW+:AW]),
          .hst_eng_ram_wdata(hst_eng_ram_wdata[c*WORD_W+:WORD_W]),
          .hst_eng_ram_rdata(hst_bank_rdata[2*c*WORD_W+:2*WORD_W]),
          .hst_eng_busy     (hst_eng_busy[2*c+:2])
      );
    end
  endgenerate

  // ==========================================================================
  // Readout lanes
  // ==========================================================================
  generate
    for (l = 0; l < NL; l = l + 1) begin : g_lane
      wire [MDT_CHAN_W-1:0] lane_chan = hst_lane_ram_chan[l*MDT_CHAN_W+:MDT_CHAN_W];
      wire [WORD_W-1:0] lane_rdata = hst_bank_rdata[{lane_chan, hst_lane_ram_buf[l]}*WORD_W+:WORD_W];

      mdt_hst_rd #(
          .MAX_BINS(MAX_BINS)
      ) u_rd (
          .clk             (clk),
          .rst_n           (hst_rst_n),
          .sch_rd_start    (sch_rd_start[l]),
          .sch_rd_chan     (sch_rd_chan[l*MDT_CHAN_W+:MDT_CHAN_W]),
          .sch_rd_buf      (sch_rd_buf[l]),
          .sch_rd_size     (sch_rd_size[l*MDT_SIZE_W+:MDT_SIZE_W]),
          .hst_rd_ram_en   (hst_lane_ram_en[l]),
          .hst_rd_ram_we   (hst_lane_ram_we[l]),
          .hst_rd_ram_chan (hst_lane_ram_chan[l*MDT_CHAN_W+:MDT_CHAN_W]),
          .hst_rd_ram_buf  (hst_lane_ram_buf[l]),
          .hst_rd_ram_addr (hst_lane_ram_addr[l*AW+:AW]),
          .hst_rd_ram_rdata(lane_rdata),
          .hst_rd_valid    (hst_rd_valid[l]),
          .hst_rd_count    (hst_rd_count[l*MDT_CNT_W+:MDT_CNT_W]),
          .hst_rd_last     (hst_rd_last[l]),
          .hst_rd_done     (hst_rd_done[l]),
          .hst_sat_inc     (hst_sat_inc[l])
      );
    end
  endgenerate

  // ==========================================================================
  // Banks and port selection
  // ==========================================================================
  // Ownership keeps a lane and the engine off the same bank. The sweep comes
  // first, then a lane, then the engine.
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_chan
      for (b = 0; b < 2; b = b + 1) begin : g_buf
        localparam BANK = 2 * c + b;

        reg lane_en;
        reg lane_we;
        reg [AW-1:0] lane_addr;
        integer lane;

        always @* begin
          lane_en   = 1'b0;
          lane_we   = 1'b0;
          lane_addr = {AW{1'b0}};
          for (lane = 0; lane < NL; lane = lane + 1) begin
            if (hst_lane_ram_en[lane] && (hst_lane_ram_chan[lane*MDT_CHAN_W+:MDT_CHAN_W] == c) &&
                (hst_lane_ram_buf[lane] == b)) begin
              lane_en   = 1'b1;
              lane_we   = hst_lane_ram_we[lane];
              lane_addr = hst_lane_ram_addr[lane*AW+:AW];
            end
          end
        end

        wire eng_en = hst_eng_ram_en[c] && (hst_eng_ram_buf[c] == b);

        assign hst_bank_en[BANK] = sweep_busy || lane_en || eng_en;
        assign hst_bank_we[BANK] = sweep_busy || (lane_en ? lane_we : hst_eng_ram_we[c]);
        assign hst_bank_addr[BANK*AW+:AW] = sweep_busy ? sweep_addr :
            (lane_en ? lane_addr : hst_eng_ram_addr[c*AW+:AW]);
        assign hst_bank_wdata[BANK*WORD_W+:WORD_W] = (sweep_busy || lane_en) ? {WORD_W{1'b0}} :
            hst_eng_ram_wdata[c*WORD_W+:WORD_W];

        mdt_ram_sp #(
            .DEPTH(WORDS),
            .WIDTH(WORD_W)
        ) u_bank (
            .clk      (clk),
            .rst_n    (hst_rst_n),
            .ram_en   (hst_bank_en[BANK]),
            .ram_we   (hst_bank_we[BANK]),
            .ram_addr (hst_bank_addr[BANK*AW+:AW]),
            .ram_wdata(hst_bank_wdata[BANK*WORD_W+:WORD_W]),
            .ram_rdata(hst_bank_rdata[BANK*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // ==========================================================================
  // Drain status per tag
  // ==========================================================================
  reg [1:0] pending;
  reg [1:0] hst_drained_r;

  always @* begin
    pending = 2'b00;
    for (k = 0; k < NC; k = k + 1) begin
      if (tdc_hst_valid[k]) begin
        pending[tdc_hst_data[k*MDT_EVT_W+TAG_BIT]] = 1'b1;
      end
      pending = pending | hst_eng_busy[2*k+:2];
    end
  end

  // Registered so that no path runs from the event ports to the scheduler.
  // A tag stops taking events three cycles before the scheduler sees its
  // frame closed, so pending only falls from then on and one cycle of delay
  // never shows a tag drained while an event of it is left.
  always @(posedge clk or negedge hst_rst_n) begin
    if (!hst_rst_n) hst_drained_r <= 2'b11;
    else hst_drained_r <= ~pending;
  end

  assign hst_drained = hst_drained_r;

endmodule
