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
  reg [TABLE_DEPTH-1:0] ent_valid;
  reg [TABLE_DEPTH-1:0] ent_tag;
  reg [TABLE_DEPTH*AW-1:0] ent_word;
  reg [TABLE_DEPTH*INC_W-1:0] ent_inc_lo;
  reg [TABLE_DEPTH*INC_W-1:0] ent_inc_hi;

  reg [PTR_W-1:0] alloc_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [PTR_W-1:0] table_used;
  reg phase;

  reg evt_valid_s1;
  reg evt_tag_s1;
  reg [AW-1:0] evt_word_s1;
  reg evt_half_s1;

  reg rd_valid_s1;
  reg [IDX_W-1:0] rd_idx_s1;
  reg rd_tag_s1;

  reg add_valid_s2;
  reg [IDX_W-1:0] add_idx_s2;
  reg [WORD_W-1:0] add_word_s2;

  reg wr_valid_s3;
  reg wr_tag_s3;
  reg [AW-1:0] wr_addr_s3;
  reg [WORD_W-1:0] wr_data_s3;

  // ==========================================================================
  // Pop
  // ==========================================================================
  // The event in s1 may need an entry, so it is counted as taken. The pop
  // then depends on registers and the FIFO flag only.
  wire table_room = ({1'b0, table_used} + {{PTR_W{1'b0}}, evt_valid_s1}) < {1'b0, TABLE_SIZE};

  assign hst_tdc_pop = hst_eng_enable && tdc_hst_valid && table_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_s1 <= 1'b0;
    end else begin
      evt_valid_s1 <= hst_tdc_pop;
    end
  end

  always @(posedge clk) begin
    if (hst_tdc_pop) begin
      evt_tag_s1  <= tdc_hst_data[TAG_BIT];
      evt_word_s1 <= tdc_hst_data[AW:1];
      evt_half_s1 <= tdc_hst_data[0];
    end
  end

  // ==========================================================================
  // Merge or allocate
  // ==========================================================================
  // The entry in the add stage has sampled its increments and is closed. A
  // hit on its word takes a new entry, which is read after the old write.
  reg [TABLE_DEPTH-1:0] ent_match;

  always @* begin
    for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
      ent_match[i] = ent_valid[i] && !(add_valid_s2 && (add_idx_s2 == i[IDX_W-1:0])) &&
          (ent_tag[i] == evt_tag_s1) && (ent_word[i*AW+:AW] == evt_word_s1);
    end
  end

  wire evt_alloc = evt_valid_s1 && !(|ent_match);
  wire [IDX_W-1:0] alloc_idx = alloc_ptr[IDX_W-1:0];

  // ==========================================================================
  // Read slots
  // ==========================================================================
  // Reads go on even cycles only and their writes three cycles later on odd
  // cycles, so the single port never sees both and a word read again follows
  // its previous write.
  wire unread = (alloc_ptr != read_ptr);
  wire rd_issue = !phase && unread;
  wire [IDX_W-1:0] read_idx = read_ptr[IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase        <= 1'b0;
      alloc_ptr    <= {PTR_W{1'b0}};
      read_ptr     <= {PTR_W{1'b0}};
      table_used   <= {PTR_W{1'b0}};
      ent_valid    <= {TABLE_DEPTH{1'b0}};
      rd_valid_s1  <= 1'b0;
      add_valid_s2 <= 1'b0;
      wr_valid_s3  <= 1'b0;
    end else begin
      phase        <= !phase;
      rd_valid_s1  <= rd_issue;
      add_valid_s2 <= rd_valid_s1;
      wr_valid_s3  <= add_valid_s2;

      if (evt_alloc) begin
        alloc_ptr <= alloc_ptr + 1'b1;
      end
      if (rd_issue) begin
        read_ptr <= read_ptr + 1'b1;
      end

      if (evt_alloc && !add_valid_s2) begin
        table_used <= table_used + 1'b1;
      end else if (add_valid_s2 && !evt_alloc) begin
        table_used <= table_used - 1'b1;
      end

      for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
        if (evt_alloc && (alloc_idx == i[IDX_W-1:0])) begin
          ent_valid[i] <= 1'b1;
        end else if (add_valid_s2 && (add_idx_s2 == i[IDX_W-1:0])) begin
          ent_valid[i] <= 1'b0;
        end
      end
    end
  end

  // Entry contents
  always @(posedge clk) begin
    for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
      if (evt_alloc && (alloc_idx == i[IDX_W-1:0])) begin
        ent_tag[i]                 <= evt_tag_s1;
        ent_word[i*AW+:AW]         <= evt_word_s1;
        ent_inc_lo[i*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, !evt_half_s1};
        ent_inc_hi[i*INC_W+:INC_W] <= {{(INC_W - 1) {1'b0}}, evt_half_s1};
      end else if (evt_valid_s1 && ent_match[i]) begin
        ent_inc_lo[i*INC_W+:INC_W] <= ent_inc_lo[i*INC_W+:INC_W] + {{(INC_W - 1) {1'b0}}, !evt_half_s1};
        ent_inc_hi[i*INC_W+:INC_W] <= ent_inc_hi[i*INC_W+:INC_W] + {{(INC_W - 1) {1'b0}}, evt_half_s1};
      end
    end
  end

  // ==========================================================================
  // Read data and saturating add
  // ==========================================================================
  always @(posedge clk) begin
    if (rd_issue) begin
      rd_idx_s1 <= read_idx;
      rd_tag_s1 <= ent_tag[read_idx];
    end
    if (rd_valid_s1) begin
      add_idx_s2  <= rd_idx_s1;
      add_word_s2 <= rd_tag_s1 ? hst_eng_ram_rdata[WORD_W+:WORD_W] : hst_eng_ram_rdata[0+:WORD_W];
    end
  end

  wire [MDT_CNT_W:0] sum_lo = {1'b0, add_word_s2[0+:MDT_CNT_W]} +
      {{(MDT_CNT_W + 1 - INC_W) {1'b0}}, ent_inc_lo[add_idx_s2*INC_W+:INC_W]};
  wire [MDT_CNT_W:0] sum_hi = {1'b0, add_word_s2[MDT_CNT_W+:MDT_CNT_W]} +
      {{(MDT_CNT_W + 1 - INC_W) {1'b0}}, ent_inc_hi[add_idx_s2*INC_W+:INC_W]};
  wire [MDT_CNT_W-1:0] sat_lo = (sum_lo > CNT_LIMIT) ? MDT_CNT_MAX : sum_lo[MDT_CNT_W-1:0];
  wire [MDT_CNT_W-1:0] sat_hi = (sum_hi > CNT_LIMIT) ? MDT_CNT_MAX : sum_hi[MDT_CNT_W-1:0];

  always @(posedge clk) begin
    if (add_valid_s2) begin
      wr_tag_s3  <= ent_tag[add_idx_s2];
      wr_addr_s3 <= ent_word[add_idx_s2*AW+:AW];
      wr_data_s3 <= {sat_hi, sat_lo};
    end
  end

  // ==========================================================================
  // Bank port
  // ==========================================================================
  assign hst_eng_ram_en    = rd_issue || wr_valid_s3;
  assign hst_eng_ram_we    = wr_valid_s3;
  assign hst_eng_ram_buf   = wr_valid_s3 ? wr_tag_s3 : ent_tag[read_idx];
  assign hst_eng_ram_addr  = wr_valid_s3 ? wr_addr_s3 : ent_word[read_idx*AW+:AW];
  assign hst_eng_ram_wdata = wr_data_s3;

  // ==========================================================================
  // Events in flight per tag
  // ==========================================================================
  reg [1:0] busy_tag;

  always @* begin
    busy_tag = 2'b00;
    if (evt_valid_s1) begin
      busy_tag[evt_tag_s1] = 1'b1;
    end
    if (wr_valid_s3) begin
      busy_tag[wr_tag_s3] = 1'b1;
    end
    for (i = 0; i < TABLE_DEPTH; i = i + 1) begin
      if (ent_valid[i]) begin
        busy_tag[ent_tag[i]] = 1'b1;
      end
    end
  end

  assign hst_eng_busy = busy_tag;

endmodule
