// ============================================================================
// mdt_hst_rd.v : histogram readout with clear behind the read
// ============================================================================

module mdt_hst_rd (
    clk,
    rst_n,
    sch_rd_start,
    sch_rd_chan,
    sch_rd_buf,
    sch_rd_size,
    hst_rd_ram_en,
    hst_rd_ram_we,
    hst_rd_ram_chan,
    hst_rd_ram_buf,
    hst_rd_ram_addr,
    hst_rd_ram_rdata,
    hst_rd_valid,
    hst_rd_count,
    hst_rd_last,
    hst_rd_done,
    hst_sat_inc
);

  parameter MAX_BINS = 2048;

  `include "mdt_defs.vh"

  localparam WORDS = MAX_BINS / 2;
  localparam AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam WORD_W = 2 * MDT_CNT_W;
  localparam SHIFT_W = 4;
  localparam [SHIFT_W-1:0] WORDS_256_LOG2 = 7;

  input wire clk;
  input wire rst_n;
  input wire sch_rd_start;
  input wire [MDT_CHAN_W-1:0] sch_rd_chan;
  input wire sch_rd_buf;
  input wire [MDT_SIZE_W-1:0] sch_rd_size;
  output wire hst_rd_ram_en;
  output wire hst_rd_ram_we;
  output wire [MDT_CHAN_W-1:0] hst_rd_ram_chan;
  output wire hst_rd_ram_buf;
  output wire [AW-1:0] hst_rd_ram_addr;
  input wire [WORD_W-1:0] hst_rd_ram_rdata;
  output wire hst_rd_valid;
  output wire [MDT_CNT_W-1:0] hst_rd_count;
  output wire hst_rd_last;
  output wire hst_rd_done;
  output wire hst_sat_inc;

  // ==========================================================================
  // Word sequencer
  // ==========================================================================
  reg hst_rd_busy;
  reg hst_rd_write_phase;
  reg [AW-1:0] hst_rd_word;
  reg [AW-1:0] hst_rd_last_word;
  reg [MDT_CHAN_W-1:0] hst_rd_chan;
  reg hst_rd_bank_buf;

  // Last word of the job: N/2 - 1 = 128 x 2^size - 1
  wire [SHIFT_W-1:0] hst_rd_job_shift = {{(SHIFT_W - MDT_SIZE_W) {1'b0}}, sch_rd_size} + WORDS_256_LOG2;
  wire [AW-1:0] hst_rd_job_last_word = ~({AW{1'b1}} << hst_rd_job_shift);
  wire hst_rd_at_last_word = (hst_rd_word == hst_rd_last_word);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_rd_busy        <= 1'b0;
      hst_rd_write_phase <= 1'b0;
      hst_rd_word        <= {AW{1'b0}};
      hst_rd_last_word   <= {AW{1'b0}};
      hst_rd_chan        <= {MDT_CHAN_W{1'b0}};
      hst_rd_bank_buf    <= 1'b0;
    end else if (sch_rd_start) begin
      hst_rd_busy        <= 1'b1;
      hst_rd_write_phase <= 1'b0;
      hst_rd_word        <= {AW{1'b0}};
      hst_rd_last_word   <= hst_rd_job_last_word;
      hst_rd_chan        <= sch_rd_chan;
      hst_rd_bank_buf    <= sch_rd_buf;
    end else if (hst_rd_busy) begin
      hst_rd_write_phase <= !hst_rd_write_phase;
      if (hst_rd_write_phase) begin
        hst_rd_word <= hst_rd_word + 1'b1;
        if (hst_rd_at_last_word) begin
          hst_rd_busy <= 1'b0;
        end
      end
    end
  end

  assign hst_rd_ram_en   = hst_rd_busy;
  assign hst_rd_ram_we   = hst_rd_write_phase;
  assign hst_rd_ram_chan = hst_rd_chan;
  assign hst_rd_ram_buf  = hst_rd_bank_buf;
  assign hst_rd_ram_addr = hst_rd_word;

  // ==========================================================================
  // Read data to bins
  // ==========================================================================
  reg hst_rd_valid_s1;
  reg hst_rd_last_s1;
  reg hst_rd_word_valid_s2;
  reg hst_rd_word_last_s2;
  reg [WORD_W-1:0] hst_rd_word_s2;
  reg hst_rd_hi_valid_s3;
  reg hst_rd_hi_last_s3;
  reg [MDT_CNT_W-1:0] hst_rd_hi_count_s3;
  reg hst_rd_out_valid_s4;
  reg hst_rd_out_last_s4;
  reg hst_rd_out_sat_s4;
  reg [MDT_CNT_W-1:0] hst_rd_out_count_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_rd_valid_s1      <= 1'b0;
      hst_rd_last_s1       <= 1'b0;
      hst_rd_word_valid_s2 <= 1'b0;
      hst_rd_word_last_s2  <= 1'b0;
      hst_rd_hi_valid_s3   <= 1'b0;
      hst_rd_hi_last_s3    <= 1'b0;
      hst_rd_out_valid_s4  <= 1'b0;
      hst_rd_out_last_s4   <= 1'b0;
      hst_rd_out_sat_s4    <= 1'b0;
    end else begin
      hst_rd_valid_s1   <= hst_rd_busy && !hst_rd_write_phase;
      hst_rd_last_s1    <= hst_rd_busy && !hst_rd_write_phase && hst_rd_at_last_word;
      hst_rd_word_valid_s2 <= hst_rd_valid_s1;
      hst_rd_word_last_s2  <= hst_rd_last_s1;
      hst_rd_hi_valid_s3   <= hst_rd_word_valid_s2;
      hst_rd_hi_last_s3    <= hst_rd_word_last_s2;

      // Even bin from the word, odd bin one cycle later
      if (hst_rd_word_valid_s2) begin
        hst_rd_out_valid_s4 <= 1'b1;
        hst_rd_out_last_s4  <= 1'b0;
        hst_rd_out_sat_s4   <= (hst_rd_word_s2[0+:MDT_CNT_W] == MDT_CNT_MAX);
      end else if (hst_rd_hi_valid_s3) begin
        hst_rd_out_valid_s4 <= 1'b1;
        hst_rd_out_last_s4  <= hst_rd_hi_last_s3;
        hst_rd_out_sat_s4   <= (hst_rd_hi_count_s3 == MDT_CNT_MAX);
      end else begin
        hst_rd_out_valid_s4 <= 1'b0;
        hst_rd_out_last_s4  <= 1'b0;
        hst_rd_out_sat_s4   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hst_rd_valid_s1) begin
      hst_rd_word_s2 <= hst_rd_ram_rdata;
    end
    if (hst_rd_word_valid_s2) begin
      hst_rd_hi_count_s3 <= hst_rd_word_s2[MDT_CNT_W+:MDT_CNT_W];
    end
    if (hst_rd_word_valid_s2) begin
      hst_rd_out_count_s4 <= hst_rd_word_s2[0+:MDT_CNT_W];
    end else if (hst_rd_hi_valid_s3) begin
      hst_rd_out_count_s4 <= hst_rd_hi_count_s3;
    end
  end

  // The last clear write went out three cycles before the last bin, so the
  // bank is clean when the stream ends.
  assign hst_rd_valid = hst_rd_out_valid_s4;
  assign hst_rd_count = hst_rd_out_count_s4;
  assign hst_rd_last  = hst_rd_out_last_s4;
  assign hst_rd_done  = hst_rd_out_last_s4;
  assign hst_sat_inc  = hst_rd_out_sat_s4;

endmodule
