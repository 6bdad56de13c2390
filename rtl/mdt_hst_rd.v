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
  reg busy;
  reg write_phase;
  reg [AW-1:0] word;
  reg [AW-1:0] last_word;
  reg [MDT_CHAN_W-1:0] chan;
  reg bank_buf;

  // Last word of the job: N/2 - 1 = 128 x 2^size - 1
  wire [SHIFT_W-1:0] job_shift = {{(SHIFT_W - MDT_SIZE_W) {1'b0}}, sch_rd_size} + WORDS_256_LOG2;
  wire [AW-1:0] job_last_word = ~({AW{1'b1}} << job_shift);
  wire at_last_word = (word == last_word);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      write_phase <= 1'b0;
      word        <= {AW{1'b0}};
      last_word   <= {AW{1'b0}};
      chan        <= {MDT_CHAN_W{1'b0}};
      bank_buf    <= 1'b0;
    end else if (sch_rd_start) begin
      busy        <= 1'b1;
      write_phase <= 1'b0;
      word        <= {AW{1'b0}};
      last_word   <= job_last_word;
      chan        <= sch_rd_chan;
      bank_buf    <= sch_rd_buf;
    end else if (busy) begin
      write_phase <= !write_phase;
      if (write_phase) begin
        word <= word + 1'b1;
        if (at_last_word) begin
          busy <= 1'b0;
        end
      end
    end
  end

  assign hst_rd_ram_en   = busy;
  assign hst_rd_ram_we   = write_phase;
  assign hst_rd_ram_chan = chan;
  assign hst_rd_ram_buf  = bank_buf;
  assign hst_rd_ram_addr = word;

  // ==========================================================================
  // Read data to bins
  // ==========================================================================
  reg rd_valid_s1;
  reg rd_last_s1;
  reg word_valid_s2;
  reg word_last_s2;
  reg [WORD_W-1:0] word_s2;
  reg hi_valid_s3;
  reg hi_last_s3;
  reg [MDT_CNT_W-1:0] hi_count_s3;
  reg out_valid;
  reg out_last;
  reg out_sat;
  reg [MDT_CNT_W-1:0] out_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1   <= 1'b0;
      rd_last_s1    <= 1'b0;
      word_valid_s2 <= 1'b0;
      word_last_s2  <= 1'b0;
      hi_valid_s3   <= 1'b0;
      hi_last_s3    <= 1'b0;
      out_valid     <= 1'b0;
      out_last      <= 1'b0;
      out_sat       <= 1'b0;
    end else begin
      rd_valid_s1   <= busy && !write_phase;
      rd_last_s1    <= busy && !write_phase && at_last_word;
      word_valid_s2 <= rd_valid_s1;
      word_last_s2  <= rd_last_s1;
      hi_valid_s3   <= word_valid_s2;
      hi_last_s3    <= word_last_s2;

      // Even bin from the word, odd bin one cycle later
      if (word_valid_s2) begin
        out_valid <= 1'b1;
        out_last  <= 1'b0;
        out_sat   <= (word_s2[0+:MDT_CNT_W] == MDT_CNT_MAX);
      end else if (hi_valid_s3) begin
        out_valid <= 1'b1;
        out_last  <= hi_last_s3;
        out_sat   <= (hi_count_s3 == MDT_CNT_MAX);
      end else begin
        out_valid <= 1'b0;
        out_last  <= 1'b0;
        out_sat   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid_s1) begin
      word_s2 <= hst_rd_ram_rdata;
    end
    if (word_valid_s2) begin
      hi_count_s3 <= word_s2[MDT_CNT_W+:MDT_CNT_W];
    end
    if (word_valid_s2) begin
      out_count <= word_s2[0+:MDT_CNT_W];
    end else if (hi_valid_s3) begin
      out_count <= hi_count_s3;
    end
  end

  // The last clear write went out three cycles before the last bin, so the
  // bank is clean when the stream ends.
  assign hst_rd_valid = out_valid;
  assign hst_rd_count = out_count;
  assign hst_rd_last  = out_last;
  assign hst_rd_done  = out_last;
  assign hst_sat_inc  = out_sat;

endmodule
