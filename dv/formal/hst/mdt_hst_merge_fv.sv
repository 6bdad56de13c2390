// ============================================================================
// mdt_hst_merge_fv.sv : increment merge proof harness, 2 channels, 4 bins
// ============================================================================

module mdt_hst_merge_fv (
    clk,
    next_valid,
    next_tag,
    next_bin,
    initial_words
);

  `include "mdt_defs.vh"

  localparam NC = 2;
  localparam MAX_BINS = 4;
  localparam TABLE_DEPTH = 4;
  localparam WORDS = MAX_BINS / 2;
  localparam AW = 1;
  localparam WORD_W = 2 * MDT_CNT_W;
  localparam NB = 2 * NC;
  localparam TAG_BIT = MDT_EVT_W - 1;
  localparam IDX_W = 2;
  localparam INC_MAX = 2 * TABLE_DEPTH + 2;
  localparam INC_W = 4;

  // Inputs of the top are free in every step
  input logic clk;
  input logic [NC-1:0] next_valid;
  input logic [NC-1:0] next_tag;
  input logic [2*NC-1:0] next_bin;
  input logic [NB*WORDS*WORD_W-1:0] initial_words;

  // ==========================================================================
  // Reset for the first cycle only
  // ==========================================================================
  logic in_reset = 1'b1;
  logic rst_n;

  always @(posedge clk) in_reset <= 1'b0;

  assign rst_n = !in_reset;

  // ==========================================================================
  // FIFO heads: any event, held until popped
  // ==========================================================================
  logic [NC-1:0] head_valid;
  logic [NC*MDT_EVT_W-1:0] head_data;
  logic [NC-1:0] pop;

  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (!rst_n) begin
        head_valid[c] <= 1'b0;
      end else if (!head_valid[c] || pop[c]) begin
        head_valid[c] <= next_valid[c];
        head_data[c*MDT_EVT_W+:MDT_EVT_W] <= {
          next_tag[c], {(MDT_EVT_W - 3) {1'b0}}, next_bin[2*c+:2]
        };
      end
    end
  end

  // ==========================================================================
  // Engines, bank models and the counter model
  // ==========================================================================
  // Banks and model start from the same arbitrary counts, taken in reset, so
  // saturation is in reach of a short trace
  logic [NB*WORD_W-1:0] bank_rdata;
  logic [NC-1:0] ram_en;
  logic [NC-1:0] ram_we;
  logic [NC-1:0] ram_buf;
  logic [NC*AW-1:0] ram_addr;
  logic [NC*WORD_W-1:0] ram_wdata;
  logic [2*NC-1:0] busy;

  for (genvar c = 0; c < NC; c++) begin : g_chan
    wire head_tag = head_data[c*MDT_EVT_W+TAG_BIT];
    wire [1:0] head_bin = head_data[c*MDT_EVT_W+:2];
    wire engine_idle = (busy[2*c+:2] == 2'b00);

    mdt_hst_eng #(
        .MAX_BINS   (MAX_BINS),
        .TABLE_DEPTH(TABLE_DEPTH)
    ) u_eng (
        .clk              (clk),
        .rst_n            (rst_n),
        .hst_eng_enable   (1'b1),
        .tdc_hst_valid    (head_valid[c]),
        .tdc_hst_data     (head_data[c*MDT_EVT_W+:MDT_EVT_W]),
        .hst_tdc_pop      (pop[c]),
        .hst_eng_ram_en   (ram_en[c]),
        .hst_eng_ram_we   (ram_we[c]),
        .hst_eng_ram_buf  (ram_buf[c]),
        .hst_eng_ram_addr (ram_addr[c*AW+:AW]),
        .hst_eng_ram_wdata(ram_wdata[c*WORD_W+:WORD_W]),
        .hst_eng_ram_rdata(bank_rdata[2*c*WORD_W+:2*WORD_W]),
        .hst_eng_busy     (busy[2*c+:2])
    );

    always @(posedge clk) begin
      if (rst_n) begin
        assert (!pop[c] || head_valid[c]);
      end
    end

    // ------------------------------------------------------------------------
    // Engine invariants for the induction
    // ------------------------------------------------------------------------
    // Queue order, stage timing, the merge-count bound, one open entry per
    // word and fresh read data. Together with the per-word balance below they
    // are inductive, so the proof is not bounded.
    wire phase = u_eng.hst_eng_phase;
    wire [TABLE_DEPTH-1:0] ent_valid = u_eng.hst_eng_ent_valid;
    wire [TABLE_DEPTH-1:0] ent_tag = u_eng.hst_eng_ent_tag;
    wire [TABLE_DEPTH*AW-1:0] ent_word = u_eng.hst_eng_ent_word;
    wire [TABLE_DEPTH*INC_W-1:0] ent_inc_lo = u_eng.hst_eng_ent_inc_lo;
    wire [TABLE_DEPTH*INC_W-1:0] ent_inc_hi = u_eng.hst_eng_ent_inc_hi;
    wire [IDX_W:0] alloc_ptr = u_eng.hst_eng_alloc_ptr;
    wire [IDX_W:0] read_ptr = u_eng.hst_eng_read_ptr;
    wire [IDX_W:0] table_used = u_eng.hst_eng_table_used;
    wire rd_valid_s1 = u_eng.hst_eng_rd_valid_s1;
    wire [IDX_W-1:0] rd_idx_s1 = u_eng.hst_eng_rd_idx_s1;
    wire rd_tag_s1 = u_eng.hst_eng_rd_tag_s1;
    wire add_valid_s2 = u_eng.hst_eng_add_valid_s2;
    wire [IDX_W-1:0] add_idx_s2 = u_eng.hst_eng_add_idx_s2;
    wire [WORD_W-1:0] add_word_s2 = u_eng.hst_eng_add_word_s2;
    wire wr_valid_s3 = u_eng.hst_eng_wr_valid_s3;
    wire wr_tag_s3 = u_eng.hst_eng_wr_tag_s3;
    wire [AW-1:0] wr_addr_s3 = u_eng.hst_eng_wr_addr_s3;

    wire [IDX_W:0] unread = alloc_ptr - read_ptr;
    wire [IDX_W-1:0] read_idx = read_ptr[IDX_W-1:0];
    wire [WORD_W-1:0] bank_now[2][WORDS];

    logic invariant_ok;

    always @* begin
      invariant_ok = 1'b1;

      // Queue shape
      if (table_used > TABLE_DEPTH) invariant_ok = 1'b0;
      if (table_used != unread + rd_valid_s1 + add_valid_s2) invariant_ok = 1'b0;
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        logic [IDX_W-1:0] age;
        age = alloc_ptr[IDX_W-1:0] - 1'b1 - i[IDX_W-1:0];
        if (ent_valid[i] != ({1'b0, age} < table_used)) invariant_ok = 1'b0;
      end
      if (rd_valid_s1 && (rd_idx_s1 != read_idx - 1'b1)) invariant_ok = 1'b0;
      if (rd_valid_s1 && (rd_tag_s1 != ent_tag[rd_idx_s1])) invariant_ok = 1'b0;
      if (add_valid_s2 && (add_idx_s2 != read_idx - 1'b1)) invariant_ok = 1'b0;

      // Stage phases
      if (rd_valid_s1 && !phase) invariant_ok = 1'b0;
      if (add_valid_s2 && phase) invariant_ok = 1'b0;
      if (wr_valid_s3 && !phase) invariant_ok = 1'b0;

      // Merge-count bound
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        int total;
        logic [IDX_W-1:0] ahead;
        total = ent_inc_lo[i*INC_W+:INC_W] + ent_inc_hi[i*INC_W+:INC_W];
        ahead = i[IDX_W-1:0] - read_idx;
        if (ent_valid[i]) begin
          if (add_valid_s2 && (add_idx_s2 == i)) begin
            if (total > INC_MAX) invariant_ok = 1'b0;
          end else if (rd_valid_s1 && (rd_idx_s1 == i)) begin
            if (total + 1 > INC_MAX) invariant_ok = 1'b0;
          end else begin
            if (total + 2 * ahead + 2 + phase > INC_MAX) invariant_ok = 1'b0;
          end
          if (total == 0) invariant_ok = 1'b0;
        end
      end

      // One open entry per word
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        for (int j = i + 1; j < TABLE_DEPTH; j++) begin
          if (ent_valid[i] && ent_valid[j] && (ent_tag[i] == ent_tag[j]) &&
              (ent_word[i*AW+:AW] == ent_word[j*AW+:AW]) &&
              !(add_valid_s2 && ((add_idx_s2 == i) || (add_idx_s2 == j)))) begin
            invariant_ok = 1'b0;
          end
        end
      end

      // Read data is the current bank word
      if (rd_valid_s1) begin
        if (bank_rdata[(2*c+rd_tag_s1)*WORD_W+:WORD_W] !=
            bank_now[rd_tag_s1][ent_word[rd_idx_s1*AW+:AW]]) begin
          invariant_ok = 1'b0;
        end
        if (wr_valid_s3 && (wr_tag_s3 == rd_tag_s1) && (wr_addr_s3 == ent_word[rd_idx_s1*AW+:AW])) begin
          invariant_ok = 1'b0;
        end
      end
      if (add_valid_s2 &&
          (add_word_s2 != bank_now[ent_tag[add_idx_s2]][ent_word[add_idx_s2*AW+:AW]])) begin
        invariant_ok = 1'b0;
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        assert (invariant_ok);
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_buf
      localparam BANK = 2 * c + b;

      wire bank_en = ram_en[c] && (ram_buf[c] == b);
      logic [WORD_W-1:0] bank_word[WORDS];

      // Single-port bank: read data next cycle and held until the next read
      always @(posedge clk) begin
        if (bank_en && !ram_we[c]) begin
          bank_rdata[BANK*WORD_W+:WORD_W] <= ram_addr[c*AW] ? bank_word[1] : bank_word[0];
        end
      end

      for (genvar w = 0; w < WORDS; w++) begin : g_word
        assign bank_now[b][w] = bank_word[w];

        localparam INDEX = BANK * WORDS + w;

        logic [MDT_CNT_W-1:0] model_lo;
        logic [MDT_CNT_W-1:0] model_hi;

        wire write_here = bank_en && ram_we[c] && (ram_addr[c*AW] == w);
        wire hit_lo = pop[c] && (head_tag == b) && (head_bin == 2 * w);
        wire hit_hi = pop[c] && (head_tag == b) && (head_bin == 2 * w + 1);

        always @(posedge clk) begin
          if (!rst_n) begin
            bank_word[w] <= initial_words[INDEX*WORD_W+:WORD_W];
          end else if (write_here) begin
            bank_word[w] <= ram_wdata[c*WORD_W+:WORD_W];
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            model_lo <= initial_words[INDEX*WORD_W+:MDT_CNT_W];
            model_hi <= initial_words[INDEX*WORD_W+MDT_CNT_W+:MDT_CNT_W];
          end else begin
            if (hit_lo && (model_lo != MDT_CNT_MAX)) model_lo <= model_lo + 1'b1;
            if (hit_hi && (model_hi != MDT_CNT_MAX)) model_hi <= model_hi + 1'b1;
          end
        end

        // An idle engine has written every accepted event of its channel
        always @(posedge clk) begin
          if (rst_n && engine_idle) begin
            assert (bank_word[w] == {model_hi, model_lo});
          end
        end

        // Balance: the model equals the word after its pending write plus
        // every increment still held for it, saturated
        logic [WORD_W-1:0] base;
        int pending_lo;
        int pending_hi;
        int expect_lo;
        int expect_hi;

        always @* begin
          if (wr_valid_s3 && (wr_tag_s3 == b) && (wr_addr_s3 == w)) begin
            base = u_eng.hst_eng_wr_data_s3;
          end else begin
            base = bank_word[w];
          end
          pending_lo = 0;
          pending_hi = 0;
          for (int i = 0; i < TABLE_DEPTH; i++) begin
            if (ent_valid[i] && (ent_tag[i] == b) && (ent_word[i*AW+:AW] == w)) begin
              pending_lo = pending_lo + ent_inc_lo[i*INC_W+:INC_W];
              pending_hi = pending_hi + ent_inc_hi[i*INC_W+:INC_W];
            end
          end
          if (u_eng.hst_eng_evt_valid_s1 && (u_eng.hst_eng_evt_tag_s1 == b) && (u_eng.hst_eng_evt_word_s1 == w)) begin
            if (u_eng.hst_eng_evt_half_s1) pending_hi = pending_hi + 1;
            else pending_lo = pending_lo + 1;
          end
          expect_lo = base[0+:MDT_CNT_W] + pending_lo;
          expect_hi = base[MDT_CNT_W+:MDT_CNT_W] + pending_hi;
          if (expect_lo > MDT_CNT_MAX) expect_lo = MDT_CNT_MAX;
          if (expect_hi > MDT_CNT_MAX) expect_hi = MDT_CNT_MAX;
        end

        always @(posedge clk) begin
          if (rst_n) begin
            assert ((model_lo == expect_lo) && (model_hi == expect_hi));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // A hit merged while its word is being read, a hit on the word in the add
  // stage (a second entry follows the write), and a merged add that saturates
  wire [AW-1:0] s1_word = g_chan[0].ent_word[g_chan[0].rd_idx_s1*AW+:AW];
  wire s1_tag = g_chan[0].ent_tag[g_chan[0].rd_idx_s1];
  wire [AW-1:0] s2_word = g_chan[0].ent_word[g_chan[0].add_idx_s2*AW+:AW];
  wire s2_tag = g_chan[0].ent_tag[g_chan[0].add_idx_s2];
  wire [INC_W-1:0] s2_inc_lo = g_chan[0].ent_inc_lo[g_chan[0].add_idx_s2*INC_W+:INC_W];
  wire evt_valid = g_chan[0].u_eng.hst_eng_evt_valid_s1;
  wire evt_tag = g_chan[0].u_eng.hst_eng_evt_tag_s1;
  wire [AW-1:0] evt_word = g_chan[0].u_eng.hst_eng_evt_word_s1;

  always @(posedge clk) begin
    if (rst_n) begin
      cover (g_chan[0].rd_valid_s1 && evt_valid && (evt_tag == s1_tag) && (evt_word == s1_word));
      cover (g_chan[0].add_valid_s2 && evt_valid && (evt_tag == s2_tag) && (evt_word == s2_word));
      cover (g_chan[0].add_valid_s2 && (s2_inc_lo >= 2) &&
             ({1'b0, g_chan[0].add_word_s2[0+:MDT_CNT_W]} + s2_inc_lo > MDT_CNT_MAX));
    end
  end

endmodule
