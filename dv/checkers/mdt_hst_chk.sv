// ============================================================================
// mdt_hst_chk.sv : histogram ownership, merge and readout assertions
// ============================================================================

module mdt_hst_chk (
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
    hst_drained,
    hst_bank_en,
    hst_bank_we,
    hst_bank_addr,
    hst_bank_wdata,
    hst_eng_ram_en,
    hst_eng_ram_buf,
    hst_eng_busy,
    hst_lane_ram_en,
    hst_lane_ram_we,
    hst_lane_ram_chan,
    hst_lane_ram_buf,
    hst_lane_ram_addr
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
  localparam BIN_AW = AW + 1;
  localparam WORD_W = 2 * MDT_CNT_W;
  localparam TAG_BIT = MDT_EVT_W - 1;

  input logic clk;
  input logic rst_n;
  input logic [NC-1:0] tdc_hst_valid;
  input logic [NC*MDT_EVT_W-1:0] tdc_hst_data;
  input logic [NC-1:0] hst_tdc_pop;
  input logic [NL-1:0] sch_rd_start;
  input logic [NL*MDT_CHAN_W-1:0] sch_rd_chan;
  input logic [NL-1:0] sch_rd_buf;
  input logic [NL*MDT_SIZE_W-1:0] sch_rd_size;
  input logic [NL-1:0] hst_rd_valid;
  input logic [NL*MDT_CNT_W-1:0] hst_rd_count;
  input logic [NL-1:0] hst_rd_last;
  input logic [NL-1:0] hst_rd_done;
  input logic [NL-1:0] hst_sat_inc;
  input logic hst_sweep_busy;
  input logic [1:0] hst_drained;
  input logic [NB-1:0] hst_bank_en;
  input logic [NB-1:0] hst_bank_we;
  input logic [NB*AW-1:0] hst_bank_addr;
  input logic [NB*WORD_W-1:0] hst_bank_wdata;
  input logic [NC-1:0] hst_eng_ram_en;
  input logic [NC-1:0] hst_eng_ram_buf;
  input logic [2*NC-1:0] hst_eng_busy;
  input logic [NL-1:0] hst_lane_ram_en;
  input logic [NL-1:0] hst_lane_ram_we;
  input logic [NL*MDT_CHAN_W-1:0] hst_lane_ram_chan;
  input logic [NL-1:0] hst_lane_ram_buf;
  input logic [NL*AW-1:0] hst_lane_ram_addr;

  // ==========================================================================
  // Bank ownership map
  // ==========================================================================
  logic [NB-1:0] lane_owns;

  always_comb begin
    lane_owns = '0;
    for (int lane = 0; lane < NL; lane++) begin
      if (hst_lane_ram_en[lane]) begin
        lane_owns[{hst_lane_ram_chan[lane*MDT_CHAN_W+:MDT_CHAN_W], hst_lane_ram_buf[lane]}] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Counter model and bank shadow
  // ==========================================================================
  // The model counts popped events per bin, saturating, and is cleared where
  // the sweep or a readout writes zero. The shadow holds what the bank port
  // wrote. With an engine idle both must agree on every word of its banks.
  logic [MDT_CNT_W-1:0] model_count[NB*MAX_BINS];
  logic [WORD_W-1:0] shadow_word[NB*WORDS];
  bit word_match[NB*WORDS];
  int mismatch_now[NC];
  int mismatch_q[NC];
  bit read_error_q;
  bit range_error_q;

  function automatic int word_index(int bank, int word);
    return bank * WORDS + word;
  endfunction

  function automatic logic [WORD_W-1:0] model_word(int bank, int word);
    return {model_count[bank*MAX_BINS+2*word+1], model_count[bank*MAX_BINS+2*word]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NB * MAX_BINS; index++) model_count[index] = '0;
      for (int index = 0; index < NB * WORDS; index++) begin
        shadow_word[index] = '1;
        word_match[index]  = 1'b0;
      end
      for (int chan = 0; chan < NC; chan++) mismatch_now[chan] = 2 * WORDS;
      for (int chan = 0; chan < NC; chan++) mismatch_q[chan] <= 2 * WORDS;
      read_error_q  <= 1'b0;
      range_error_q <= 1'b0;
    end else begin
      int touched_bank[$];
      int touched_word[$];
      bit read_error;
      bit range_error;
      touched_bank.delete();
      touched_word.delete();
      read_error = 1'b0;

      // Readout reads see exactly the accepted counts
      for (int lane = 0; lane < NL; lane++) begin
        if (hst_lane_ram_en[lane] && !hst_lane_ram_we[lane]) begin
          int bank;
          int word;
          bank = {hst_lane_ram_chan[lane*MDT_CHAN_W+:MDT_CHAN_W], hst_lane_ram_buf[lane]};
          word = hst_lane_ram_addr[lane*AW+:AW];
          if (shadow_word[word_index(bank, word)] != model_word(bank, word)) begin
            read_error = 1'b1;
            $display("mdt_hst_chk: bank %0d word %0d read %h, accepted counts %h", bank, word,
                     shadow_word[word_index(bank, word)], model_word(bank, word));
          end
        end
      end
      read_error_q <= read_error;

      // A readout of N bins clears only those, so no count may sit above them
      range_error = 1'b0;
      for (int lane = 0; lane < NL; lane++) begin
        if (sch_rd_start[lane]) begin
          int bank;
          int read_bins;
          bank = {sch_rd_chan[lane*MDT_CHAN_W+:MDT_CHAN_W], sch_rd_buf[lane]};
          read_bins = 256 << sch_rd_size[lane*MDT_SIZE_W+:MDT_SIZE_W];
          for (int bin = read_bins; bin < MAX_BINS; bin++) begin
            if (model_count[bank*MAX_BINS+bin] != '0) begin
              range_error = 1'b1;
              $display("mdt_hst_chk: bank %0d read with %0d bins holds %0d counts in bin %0d",
                       bank, read_bins, model_count[bank*MAX_BINS+bin], bin);
            end
          end
        end
      end
      range_error_q <= range_error;

      // Bank writes
      for (int bank = 0; bank < NB; bank++) begin
        if (hst_bank_en[bank] && hst_bank_we[bank]) begin
          int word;
          word = hst_bank_addr[bank*AW+:AW];
          shadow_word[word_index(bank, word)] = hst_bank_wdata[bank*WORD_W+:WORD_W];
          if (hst_sweep_busy || lane_owns[bank]) begin
            model_count[bank*MAX_BINS+2*word]   = '0;
            model_count[bank*MAX_BINS+2*word+1] = '0;
          end
          touched_bank.push_back(bank);
          touched_word.push_back(word);
        end
      end

      // Accepted events
      for (int chan = 0; chan < NC; chan++) begin
        if (hst_tdc_pop[chan] && tdc_hst_valid[chan]) begin
          int bank;
          int bin;
          bank = 2 * chan + tdc_hst_data[chan*MDT_EVT_W+TAG_BIT];
          bin  = tdc_hst_data[chan*MDT_EVT_W+:BIN_AW];
          if (model_count[bank*MAX_BINS+bin] != MDT_CNT_MAX) begin
            model_count[bank*MAX_BINS+bin] = model_count[bank*MAX_BINS+bin] + 1'b1;
          end
          touched_bank.push_back(bank);
          touched_word.push_back(bin / 2);
        end
      end

      foreach (touched_bank[entry]) begin
        int index;
        bit now_match;
        index = word_index(touched_bank[entry], touched_word[entry]);
        now_match = (shadow_word[index] == model_word(touched_bank[entry], touched_word[entry]));
        if (now_match != word_match[index]) begin
          word_match[index] = now_match;
          if (now_match) mismatch_now[touched_bank[entry]/2]--;
          else mismatch_now[touched_bank[entry]/2]++;
        end
      end

      for (int chan = 0; chan < NC; chan++) mismatch_q[chan] <= mismatch_now[chan];
    end
  end

  a_read_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) !read_error_q)
  else
    $error("TEST FAILED: mdt_hst_chk: readout found a word that differs from the accepted events");

  a_start_range :
  assert property (@(posedge clk) disable iff (!rst_n) !range_error_q)
  else $error("TEST FAILED: mdt_hst_chk: readout started on a bank with counts above its size");

  // ==========================================================================
  // Per channel
  // ==========================================================================
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_chan
      wire eng_idle = (hst_eng_busy[2*c+:2] == 2'b00);

      // Same property as the formal merge proof
      a_merge_conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!hst_sweep_busy && eng_idle) |-> (mismatch_q[c] == 0))
      else
        $error(
            "TEST FAILED: mdt_hst_chk: channel %0d banks differ from the accepted events on %0d words",
            c,
            mismatch_q[c]
        );

      a_pop_empty :
      assert property (@(posedge clk) disable iff (!rst_n) hst_tdc_pop[c] |-> tdc_hst_valid[c])
      else $error("TEST FAILED: mdt_hst_chk: channel %0d popped an empty FIFO", c);

      a_pop_sweep :
      assert property (@(posedge clk) disable iff (!rst_n) hst_sweep_busy |-> !hst_tdc_pop[c])
      else $error("TEST FAILED: mdt_hst_chk: channel %0d popped during the sweep", c);

      // Only a reduced build has bins the event field can name beyond the bank
      if (MAX_BINS < (1 << MDT_BIN_W)) begin : g_bin_range
        a_bin_range :
        assert property (@(posedge clk) disable iff (!rst_n)
            tdc_hst_valid[c] |-> (tdc_hst_data[c*MDT_EVT_W+:MDT_BIN_W] < MAX_BINS))
        else $error("TEST FAILED: mdt_hst_chk: channel %0d event bin out of range", c);
      end

      // No increment and readout in flight together on one bank
      for (genvar b = 0; b < 2; b++) begin : g_buf
        a_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(lane_owns[2*c+b] && hst_eng_busy[2*c+b]))
        else
          $error(
              "TEST FAILED: mdt_hst_chk: bank %0d read while increments are in flight", 2 * c + b
          );

        a_owner_port :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(lane_owns[2*c+b] && hst_eng_ram_en[c] && (hst_eng_ram_buf[c] == b)))
        else
          $error("TEST FAILED: mdt_hst_chk: bank %0d wanted by a lane and the engine", 2 * c + b);
      end
    end
  endgenerate

  // ==========================================================================
  // Per lane
  // ==========================================================================
  genvar l;
  generate
    for (l = 0; l < NL; l = l + 1) begin : g_lane
      wire [MDT_CHAN_W-1:0] start_chan = sch_rd_chan[l*MDT_CHAN_W+:MDT_CHAN_W];
      wire [MDT_SIZE_W-1:0] start_size = sch_rd_size[l*MDT_SIZE_W+:MDT_SIZE_W];
      wire [MDT_CNT_W-1:0] count = hst_rd_count[l*MDT_CNT_W+:MDT_CNT_W];

      logic in_progress;
      logic streaming;
      int wait_cycles;
      int bins_left;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_progress <= 1'b0;
          streaming   <= 1'b0;
          wait_cycles <= 0;
          bins_left   <= 0;
        end else if (sch_rd_start[l]) begin
          in_progress <= 1'b1;
          streaming   <= 1'b0;
          wait_cycles <= 0;
          bins_left   <= 256 << start_size;
        end else if (hst_rd_valid[l]) begin
          streaming <= 1'b1;
          bins_left <= bins_left - 1;
          if (hst_rd_last[l]) begin
            in_progress <= 1'b0;
            streaming   <= 1'b0;
          end
        end else if (in_progress) begin
          wait_cycles <= wait_cycles + 1;
        end
      end

      a_start_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_rd_start[l] |-> (!in_progress || hst_rd_last[l]))
      else $error("TEST FAILED: mdt_hst_chk: lane %0d started before its last bin", l);

      if (MAX_BINS < (256 << ((1 << MDT_SIZE_W) - 1))) begin : g_size
        a_start_size :
        assert property (@(posedge clk) disable iff (!rst_n)
            sch_rd_start[l] |-> ((256 << start_size) <= MAX_BINS))
        else $error("TEST FAILED: mdt_hst_chk: lane %0d size above the bank", l);
      end

      a_start_drained :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_rd_start[l] |-> hst_drained[sch_rd_buf[l]])
      else
        $error("TEST FAILED: mdt_hst_chk: lane %0d started on a buffer with events in flight", l);

      // First bin within four cycles, then one bin every cycle
      a_first_bin :
      assert property (@(posedge clk) disable iff (!rst_n)
          (in_progress && !streaming && !hst_rd_valid[l]) |-> (wait_cycles < 3))
      else $error("TEST FAILED: mdt_hst_chk: lane %0d first bin later than four cycles", l);

      a_stream :
      assert property (@(posedge clk) disable iff (!rst_n)
          (in_progress && streaming) |-> hst_rd_valid[l])
      else $error("TEST FAILED: mdt_hst_chk: lane %0d gap in the bin stream", l);

      a_last_bin :
      assert property (@(posedge clk) disable iff (!rst_n)
          (in_progress && hst_rd_valid[l]) |-> (hst_rd_last[l] == (bins_left == 1)))
      else $error("TEST FAILED: mdt_hst_chk: lane %0d last flag off the final bin", l);

      a_valid_idle :
      assert property (@(posedge clk) disable iff (!rst_n) hst_rd_valid[l] |-> in_progress)
      else $error("TEST FAILED: mdt_hst_chk: lane %0d bin outside a readout", l);

      a_done :
      assert property (@(posedge clk) disable iff (!rst_n) hst_rd_done[l] == hst_rd_last[l])
      else $error("TEST FAILED: mdt_hst_chk: lane %0d done away from the last bin", l);

      a_sat :
      assert property (@(posedge clk) disable iff (!rst_n)
          hst_sat_inc[l] == (hst_rd_valid[l] && (count == MDT_CNT_MAX)))
      else $error("TEST FAILED: mdt_hst_chk: lane %0d saturation pulse wrong", l);

      for (genvar other = 0; other < NL; other++) begin : g_other
        if (other != l) begin : g_pair
          a_lane_chan :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(hst_lane_ram_en[l] && hst_lane_ram_en[other] &&
                (hst_lane_ram_chan[l*MDT_CHAN_W+:MDT_CHAN_W] ==
                 hst_lane_ram_chan[other*MDT_CHAN_W+:MDT_CHAN_W])))
          else $error("TEST FAILED: mdt_hst_chk: lanes %0d and %0d read one channel", l, other);
        end
      end
    end
  endgenerate

endmodule

// ============================================================================
// Engine internals
// ============================================================================
module mdt_hst_eng_chk (
    clk,
    rst_n,
    table_used,
    ent_valid,
    ent_tag,
    ent_word,
    ent_inc_lo,
    ent_inc_hi,
    add_valid_s2,
    add_idx_s2,
    rd_issue,
    wr_valid_s3
);

  parameter MAX_BINS = 2048;
  parameter TABLE_DEPTH = 4;

  `include "mdt_defs.vh"

  localparam WORDS = MAX_BINS / 2;
  localparam AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam IDX_W = (TABLE_DEPTH > 1) ? $clog2(TABLE_DEPTH) : 1;
  localparam PTR_W = IDX_W + 1;
  localparam INC_MAX = 2 * TABLE_DEPTH + 2;
  localparam INC_W = $clog2(INC_MAX + 1);

  input logic clk;
  input logic rst_n;
  input logic [PTR_W-1:0] table_used;
  input logic [TABLE_DEPTH-1:0] ent_valid;
  input logic [TABLE_DEPTH-1:0] ent_tag;
  input logic [TABLE_DEPTH*AW-1:0] ent_word;
  input logic [TABLE_DEPTH*INC_W-1:0] ent_inc_lo;
  input logic [TABLE_DEPTH*INC_W-1:0] ent_inc_hi;
  input logic add_valid_s2;
  input logic [IDX_W-1:0] add_idx_s2;
  input logic rd_issue;
  input logic wr_valid_s3;

  logic duplicate_open;
  logic inc_over;

  always_comb begin
    duplicate_open = 1'b0;
    inc_over = 1'b0;
    for (int i = 0; i < TABLE_DEPTH; i++) begin
      if (ent_valid[i] && ((ent_inc_lo[i*INC_W+:INC_W] + ent_inc_hi[i*INC_W+:INC_W]) > INC_MAX))
        inc_over = 1'b1;
      for (int j = i + 1; j < TABLE_DEPTH; j++) begin
        if (ent_valid[i] && ent_valid[j] && (ent_tag[i] == ent_tag[j]) &&
            (ent_word[i*AW+:AW] == ent_word[j*AW+:AW]) && !(add_valid_s2 && ((add_idx_s2 == i) || (add_idx_s2 == j)))) begin
          duplicate_open = 1'b1;
        end
      end
    end
  end

  a_used :
  assert property (@(posedge clk) disable iff (!rst_n) table_used == $countones(ent_valid))
  else $error("TEST FAILED: mdt_hst_eng_chk: table count %0d off its valid bits", table_used);

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_open)
  else $error("TEST FAILED: mdt_hst_eng_chk: two open entries for one word");

  a_inc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !inc_over)
  else $error("TEST FAILED: mdt_hst_eng_chk: merged hits above the counter bound");

  a_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_issue && wr_valid_s3))
  else $error("TEST FAILED: mdt_hst_eng_chk: read and write in one cycle");

endmodule

bind mdt_hst mdt_hst_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES   (NUM_LANES),
    .MAX_BINS    (MAX_BINS)
) u_hst_chk (
    .clk              (clk),
    .rst_n            (rst_n && hst_rst_n),
    .tdc_hst_valid    (tdc_hst_valid),
    .tdc_hst_data     (tdc_hst_data),
    .hst_tdc_pop      (hst_tdc_pop),
    .sch_rd_start     (sch_rd_start),
    .sch_rd_chan      (sch_rd_chan),
    .sch_rd_buf       (sch_rd_buf),
    .sch_rd_size      (sch_rd_size),
    .hst_rd_valid     (hst_rd_valid),
    .hst_rd_count     (hst_rd_count),
    .hst_rd_last      (hst_rd_last),
    .hst_rd_done      (hst_rd_done),
    .hst_sat_inc      (hst_sat_inc),
    .hst_sweep_busy   (hst_sweep_busy),
    .hst_drained      (hst_drained),
    .hst_bank_en      (hst_bank_en),
    .hst_bank_we      (hst_bank_we),
    .hst_bank_addr    (hst_bank_addr),
    .hst_bank_wdata   (hst_bank_wdata),
    .hst_eng_ram_en   (hst_eng_ram_en),
    .hst_eng_ram_buf  (hst_eng_ram_buf),
    .hst_eng_busy     (hst_eng_busy),
    .hst_lane_ram_en  (hst_lane_ram_en),
    .hst_lane_ram_we  (hst_lane_ram_we),
    .hst_lane_ram_chan(hst_lane_ram_chan),
    .hst_lane_ram_buf (hst_lane_ram_buf),
    .hst_lane_ram_addr(hst_lane_ram_addr)
);

bind mdt_hst_eng mdt_hst_eng_chk #(
    .MAX_BINS   (MAX_BINS),
    .TABLE_DEPTH(TABLE_DEPTH)
) u_eng_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .table_used  (hst_eng_table_used),
    .ent_valid   (hst_eng_ent_valid),
    .ent_tag     (hst_eng_ent_tag),
    .ent_word    (hst_eng_ent_word),
    .ent_inc_lo  (hst_eng_ent_inc_lo),
    .ent_inc_hi  (hst_eng_ent_inc_hi),
    .add_valid_s2(hst_eng_add_valid_s2),
    .add_idx_s2  (hst_eng_add_idx_s2),
    .rd_issue    (hst_eng_rd_issue),
    .wr_valid_s3 (hst_eng_wr_valid_s3)
);
