// ============================================================================
// mdt_hst_eng.v : histogram increment engine with pending-increment table
// ============================================================================

module mdt_hst_eng (
    clk,
    rst_n,
    hst_eng_enable,
    tdc_hst_valid,
    tdc_hst_data,
    hst_tdc_pop,
    hst_eng_ram_en,
    hst_eng_ram_we,
    hst_eng_ram_buf,
    hst_eng_ram_addr,
    hst_eng_ram_wdata,
    hst_eng_ram_rdata,
    hst_eng_busy
);

  parameter MAX_BINS = 2048;
  parameter TABLE_DEPTH = 4;

  `include "mdt_defs.vh"

  localparam WORDS = MAX_BINS / 2;
  localparam AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam WORD_W = 2 * MDT_CNT_W;
  localparam IDX_W = (TABLE_DEPTH > 1) ? $clog2(TABLE_DEPTH) : 1;
  localparam PTR_W = IDX_W + 1;
  localparam TAG_BIT = MDT_EVT_W - 1;

  // An entry stays open for merges at most 2 x TABLE_DEPTH + 1 cycles after
  // its allocation, so this bounds the hits it can collect.
  localparam INC_MAX = 2 * TABLE_DEPTH + 2;
  localparam INC_W = $clog2(INC_MAX + 1);

  localparam [PTR_W-1:0] TABLE_SIZE = TABLE_DEPTH;
  localparam [MDT_CNT_W:0] CNT_LIMIT = {1'b0, MDT_CNT_MAX};

  input wire clk;
  input wire rst_n;
  input wire hst_eng_enable;
  input wire tdc_hst_valid;
  input wire [MDT_EVT_W-1:0] tdc_hst_data;
  output wire hst_tdc_pop;
  output wire hst_eng_ram_en;
  output wire hst_eng_ram_we;
  output wire hst_eng_ram_buf;
  output wire [AW-1:0] hst_eng_ram_addr;
  output wire [WORD_W-1:0] hst_eng_ram_wdata;
  input wire [2*WORD_W-1:0] hst_eng_ram_rdata;
  output wire [1:0] hst_eng_busy;

  integer i;

  // ==========================================================================
  // Pending-increment table
  // ==========================================================================
  reg [TABLE_DEPTH-1:0] hst_eng_ent_valid;
  reg [TABLE_DEPTH-1:0] hst_eng_ent_tag;
  reg [TABLE_DEPTH*AW-1:0] hst_eng_ent_word;
  reg [TABLE_DEPTH*INC_W-1:0] hst_eng_ent_inc_lo;
  reg [TABLE_DEPTH*INC_W-1:0] hst_eng_ent_inc_hi;

  reg [PTR_W-1:0] hst_eng_alloc_ptr;
  reg [PTR_W-1:0] hst_eng_read_ptr;
  reg [PTR_W-1:0] hst_eng_table_used;
  reg hst_eng_phase;

  reg hst_eng_evt_valid_s1;
  reg hst_eng_evt_tag_s1;
  reg [AW-1:0] hst_eng_evt_word_s1;
  reg hst_eng_evt_half_s1;

  reg hst_eng_rd_valid_s1;
  reg [IDX_W-1:0] hst_eng_rd_idx_s1;
  reg hst_eng_rd_tag_s1;

  reg hst_eng_add_valid_s2;
  reg [IDX_W-1:0] hst_eng_add_idx_s2;
  reg [WORD_W-1:0] hst_eng_add_word_s2;

  reg hst_eng_wr_valid_s3;
  reg hst_eng_wr_tag_s3;
  reg [AW-1:0] hst_eng_wr_addr_s3;
  reg [WORD_W-1:0] hst_eng_wr_data_s3;

  // ==========================================================================
  // Pop
  // ==========================================================================
  // The event in s1 may need an entry, so it is counted as taken. The pop
  // then depends on registers and the FIFO flag only.
  wire hst_eng_table_room = ({1'b0, hst_eng_table_used} + {{PTR_W{1'b0}}, hst_eng_evt_valid_s1}) < {1'b0, TABLE_SIZE};

  assign hst_tdc_pop = hst_eng_enable && tdc_hst_valid && hst_eng_table_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_eng_evt_valid_s1 <= 1'b0;
    end else begin
      hst_eng_evt_valid_s1 <= hst_tdc_pop;
    end
  end

  always @(posedge clk) begin
    if (hst_tdc_pop) begin
      hst_eng_evt_tag_s1  <= tdc_hst_data[TAG_BIT];
      hst_eng_evt_word_s1 <= tdc_hst_data[AW:1];
      hst_eng_evt_half_s1 <= tdc_hst_data[0];
    end
  end

  // ==========================================================================
  // Merge or allocate
  // ==========================================================================
  // The entry in the add stage has sampled its increments and is closed. A
  // hit on its word takes a new entry, which is read after the old write.
  reg [TABLE_DEPTH-1:0] hst_eng_ent_match;

  always @* begin
    for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
      hst_eng_ent_match[i] = hst_eng_ent_valid[i] && !(hst_eng_add_valid_s2 && (hst_eng_add_idx_s2 == i[IDX_W-1:0])) &&
          (hst_eng_ent_tag[i] == hst_eng_evt_tag_s1) && (hst_eng_ent_word[i*AW+:AW] == hst_eng_evt_word_s1);
    end
  end

  wire hst_eng_evt_alloc = hst_eng_evt_valid_s1 && !(|hst_eng_ent_match);
  wire [IDX_W-1:0] hst_eng_alloc_idx = hst_eng_alloc_ptr[IDX_W-1:0];

  // ==========================================================================
  // Read slots
  // ==========================================================================
  // Reads go on even cycles only and their writes three cycles later on odd
  // cycles, so the single port never sees both and a word read again follows
  // its previous write.
  wire hst_eng_unread = (hst_eng_alloc_ptr != hst_eng_read_ptr);
  wire hst_eng_rd_issue = !hst_eng_phase && hst_eng_unread;
  wire [IDX_W-1:0] hst_eng_read_idx = hst_eng_read_ptr[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hst_eng_phase        <= 1'b0;
      hst_eng_alloc_ptr    <= {PTR_W{1'b0}};
      hst_eng_read_ptr     <= {PTR_W{1'b0}};
      hst_eng_table_used   <= {PTR_W{1'b0}};
      hst_eng_ent_valid    <= {TABLE_DEPTH{1'b0}};
      hst_eng_rd_valid_s1  <= 1'b0;
      hst_eng_add_valid_s2 <= 1'b0;
      hst_eng_wr_valid_s3  <= 1'b0;
    end else begin
      hst_eng_phase        <= !hst_eng_phase;
      hst_eng_rd_valid_s1  <= hst_eng_rd_issue;
      hst_eng_add_valid_s2 <= hst_eng_rd_valid_s1;
      hst_eng_wr_valid_s3  <= hst_eng_add_valid_s2;

      if (hst_eng_evt_alloc) begin
        hst_eng_alloc_ptr <= hst_eng_alloc_ptr + 1'b1;
      end
      if (hst_eng_rd_issue) begin
        hst_eng_read_ptr <= hst_eng_read_ptr + 1'b1;
      end

      if (hst_eng_evt_alloc && !hst_eng_add_valid_s2) begin
        hst_eng_table_used <= hst_eng_table_used + 1'b1;
      end else if (hst_eng_add_valid_s2 && !hst_eng_evt_alloc) begin
        hst_eng_table_used <= hst_eng_table_used - 1'b1;
      end

      for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
        if (hst_eng_evt_alloc && (hst_eng_alloc_idx == i[IDX_W-1:0])) begin
          hst_eng_ent_valid[i] <= 1'b1;
        end else if (hst_eng_add_valid_s2 && (hst_eng_add_idx_s2 == i[IDX_W-1:0])) begin
          hst_eng_ent_valid[i] <= 1'b0;
        end
      end
    end
  end

  // Entry contents
  always @(posedge clk) begin
    for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
      if (hst_eng_evt_alloc && (hst_eng_alloc_idx == i[IDX_W-1:0])) begin
        hst_eng_ent_tag[i]                 <= hst_eng_evt_tag_s1;
        hst_eng_ent_word[i*AW+:AW]         <= hst_eng_evt_word_s1;
        hst_eng_ent_inc_lo[i*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, !hst_eng_evt_half_s1};
        hst_eng_ent_inc_hi[i*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, hst_eng_evt_half_s1};
      end else if (hst_eng_evt_valid_s1 && hst_eng_ent_match[i]) begin
        hst_eng_ent_inc_lo[i*INC_W+:INC_W] <= hst_eng_ent_inc_lo[i*INC_W+:INC_W] + {{(INC_W - 1) {1'b0}}, !hst_eng_evt_half_s1};
        hst_eng_ent_inc_hi[i*INC_W+:INC_W] <= hst_eng_ent_inc_hi[i*INC_W+:INC_W] + {{(INC_W - 1) {1'b0}}, hst_eng_evt_half_s1};
      end
    end
  end

  // ==========================================================================
  // Read data and saturating add
  // ==========================================================================
  always @(posedge clk) begin
    if (hst_eng_rd_issue) begin
      hst_eng_rd_idx_s1 <= hst_eng_read_idx;
      hst_eng_rd_tag_s1 <= hst_eng_ent_tag[hst_eng_read_idx];
    end
    if (hst_eng_rd_valid_s1) begin
      hst_eng_add_idx_s2 <= hst_eng_rd_idx_s1;
      hst_eng_add_word_s2 <= hst_eng_rd_tag_s1 ? hst_eng_ram_rdata[WORD_W+:WORD_W] : hst_eng_ram_rdata[0+:WORD_W];
    end
  end

  wire [MDT_CNT_W:0] hst_eng_sum_lo = {1'b0, hst_eng_add_word_s2[0+:MDT_CNT_W]} +
      {{(MDT_CNT_W + 1 - INC_W) {1'b0}}, hst_eng_ent_inc_lo[hst_eng_add_idx_s2*INC_W+:INC_W]};
  wire [MDT_CNT_W:0] hst_eng_sum_hi = {1'b0, hst_eng_add_word_s2[MDT_CNT_W+:MDT_CNT_W]} +
      {{(MDT_CNT_W + 1 - INC_W) {1'b0}}, hst_eng_ent_inc_hi[hst_eng_add_idx_s2*INC_W+:INC_W]};
  wire [MDT_CNT_W-1:0] hst_eng_sat_lo = (hst_eng_sum_lo > CNT_LIMIT) ? MDT_CNT_MAX : hst_eng_sum_lo[MDT_CNT_W-1:0];
  wire [MDT_CNT_W-1:0] hst_eng_sat_hi = (hst_eng_sum_hi > CNT_LIMIT) ? MDT_CNT_MAX : hst_eng_sum_hi[MDT_CNT_W-1:0];

  always @(posedge clk) begin
    if (hst_eng_add_valid_s2) begin
      hst_eng_wr_tag_s3  <= hst_eng_ent_tag[hst_eng_add_idx_s2];
      hst_eng_wr_addr_s3 <= hst_eng_ent_word[hst_eng_add_idx_s2*AW+:AW];
      hst_eng_wr_data_s3 <= {hst_eng_sat_hi, hst_eng_sat_lo};
    end
  end

  // ==========================================================================
  // Bank port
  // ==========================================================================
  assign hst_eng_ram_en = hst_eng_rd_issue || hst_eng_wr_valid_s3;
  assign hst_eng_ram_we = hst_eng_wr_valid_s3;
  assign hst_eng_ram_buf   = hst_eng_wr_valid_s3 ? hst_eng_wr_tag_s3 : hst_eng_ent_tag[hst_eng_read_idx];
  assign hst_eng_ram_addr  = hst_eng_wr_valid_s3 ? hst_eng_wr_addr_s3 : hst_eng_ent_word[hst_eng_read_idx*AW+:AW];
  assign hst_eng_ram_wdata = hst_eng_wr_data_s3;

  // ==========================================================================
  // Events in flight per tag
  // ==========================================================================
  reg [1:0] hst_eng_busy_tag;

  always @* begin
    hst_eng_busy_tag = 2'b00;
    if (hst_eng_evt_valid_s1) begin
      hst_eng_busy_tag[hst_eng_evt_tag_s1] = 1'b1;
    end
    if (hst_eng_wr_valid_s3) begin
      hst_eng_busy_tag[hst_eng_wr_tag_s3] = 1'b1;
    end
    for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
      if (hst_eng_ent_valid[i]) begin
        hst_eng_busy_tag[hst_eng_ent_tag[i]] = 1'b1;
      end
    end
  end

  assign hst_eng_busy = hst_eng_busy_tag;

endmodule
