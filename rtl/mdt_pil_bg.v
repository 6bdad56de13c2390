// ============================================================================
// mdt_pil_bg.v : segment sums, median background, channel summary
// ============================================================================

module mdt_pil_bg (
    clk,
    rst_n,
    pil_valid,
    pil_data,
    pil_sb,
    pil_clamp,
    pil_dead,
    pil_hsat,
    pil_dseg,
    pil_slot_size,
    pil_info_valid,
    pil_info
);

  `include "mdt_defs.vh"

  localparam SEGMENTS = 16;
  localparam SEG_W = 4;
  localparam SUM_W = 23;
  localparam SUM_IDX_W = 5;
  localparam DSEG_W = SEGMENTS * MDT_SHOTS_W;

  input wire clk;
  input wire rst_n;
  input wire pil_valid;
  input wire [MDT_PIL_W-1:0] pil_data;
  input wire [MDT_SB_W-1:0] pil_sb;
  input wire pil_clamp;
  input wire pil_dead;
  input wire pil_hsat;
  input wire [MDT_SHOTS_W-1:0] pil_dseg;
  input wire [2*MDT_SIZE_W-1:0] pil_slot_size;
  output reg pil_info_valid;
  output reg [MDT_PINFO_W-1:0] pil_info;

  integer above_slot;
  integer insert_slot;

  // --------------------------------------------------------------------------
  // Bin position within the channel
  // --------------------------------------------------------------------------
  wire [MDT_SIZE_W-1:0] pil_size = pil_sb[MDT_SB_SNAP] ?
      pil_slot_size[2*MDT_SIZE_W-1:MDT_SIZE_W] : pil_slot_size[MDT_SIZE_W-1:0];
  wire pil_take = pil_valid && (pil_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA);
  wire pil_first = pil_sb[MDT_SB_FIRST];

  reg [MDT_BIN_W-1:0] pil_bin_next;
  wire [MDT_BIN_W-1:0] pil_bin = pil_first ? {MDT_BIN_W{1'b0}} : pil_bin_next;

  // segment of N/16 bins: 16 << size
  wire [MDT_BIN_W-1:0] pil_seg_mask = ({{(MDT_BIN_W - 4) {1'b0}}, 4'hF} << pil_size) |
      {{(MDT_BIN_W - 4) {1'b0}}, 4'hF};
  wire [MDT_BIN_W-1:0] pil_seg_pos = pil_bin & pil_seg_mask;
  wire pil_seg_start = pil_seg_pos == {MDT_BIN_W{1'b0}};
  wire pil_seg_end = pil_seg_pos == pil_seg_mask;
  wire [SEG_W-1:0] pil_seg_index = pil_bin[pil_size+4+:SEG_W];

  // --------------------------------------------------------------------------
  // Segment sum and channel flags
  // --------------------------------------------------------------------------
  reg [SUM_W-1:0] pil_seg_acc;
  reg pil_seg_excl;
  reg pil_hsat_acc;
  reg pil_clamp_acc;
  reg [MDT_BIN_W-1:0] pil_clamp_bin_acc;
  reg pil_dead_acc;
  reg [MDT_BIN_W-1:0] pil_first_dead_acc;
  reg [DSEG_W-1:0] pil_dseg_acc;

  wire [SUM_W-1:0] pil_sum_new = (pil_seg_start ? {SUM_W{1'b0}} : pil_seg_acc) +
      {{(SUM_W - MDT_PIL_W) {1'b0}}, pil_data};
  wire pil_excl_new = (!pil_seg_start && pil_seg_excl) || pil_clamp || pil_dead;
  wire pil_dead_seen = !pil_first && pil_dead_acc;
  wire pil_clamp_seen = !pil_first && pil_clamp_acc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_bin_next       <= {MDT_BIN_W{1'b0}};
      pil_seg_acc        <= {SUM_W{1'b0}};
      pil_seg_excl       <= 1'b0;
      pil_hsat_acc       <= 1'b0;
      pil_clamp_acc      <= 1'b0;
      pil_clamp_bin_acc  <= {MDT_BIN_W{1'b0}};
      pil_dead_acc       <= 1'b0;
      pil_first_dead_acc <= {MDT_BIN_W{1'b0}};
      pil_dseg_acc       <= {DSEG_W{1'b0}};
    end else if (pil_take) begin
      pil_bin_next  <= pil_bin + 1'b1;
      pil_seg_acc   <= pil_sum_new;
      pil_seg_excl  <= pil_excl_new;
      pil_hsat_acc  <= (!pil_first && pil_hsat_acc) || pil_hsat;
      pil_clamp_acc <= pil_clamp_seen || pil_clamp;
      if (pil_first) pil_clamp_bin_acc <= {MDT_BIN_W{1'b0}};
      if (pil_clamp && !pil_clamp_seen) pil_clamp_bin_acc <= pil_bin;
      pil_dead_acc <= pil_dead_seen || pil_dead;
      if (pil_first) pil_first_dead_acc <= {MDT_BIN_W{1'b0}};
      if (pil_dead && !pil_dead_seen) pil_first_dead_acc <= pil_bin;
      if (pil_seg_end) pil_dseg_acc[pil_seg_index*MDT_SHOTS_W+:MDT_SHOTS_W] <= pil_dseg;
    end
  end

  // --------------------------------------------------------------------------
  // Segment hand-over
  // --------------------------------------------------------------------------
  reg pil_seg_done_b1;
  reg pil_seg_keep_b1;
  reg pil_seg_zero_b1;
  reg [SUM_W-1:0] pil_seg_sum_b1;
  reg pil_final_b1;
  reg [MDT_CHAN_W-1:0] pil_chan_b1;
  reg pil_snap_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_seg_done_b1 <= 1'b0;
      pil_final_b1    <= 1'b0;
    end else begin
      pil_seg_done_b1 <= pil_take && pil_seg_end;
      pil_final_b1    <= pil_take && pil_sb[MDT_SB_LAST];
    end
  end

  always @(posedge clk) begin
    pil_seg_keep_b1 <= !pil_excl_new;
    pil_seg_zero_b1 <= pil_seg_index == {SEG_W{1'b0}};
    pil_seg_sum_b1  <= pil_sum_new;
    pil_chan_b1     <= pil_sb[MDT_SB_CHAN_LSB+:MDT_CHAN_W];
    pil_snap_b1     <= pil_sb[MDT_SB_SNAP];
  end

  // --------------------------------------------------------------------------
  // Insertion into the sorted segment list
  // --------------------------------------------------------------------------
  // The list is overwritten from segment 0 of the next channel on, at least
  // 16 cycles after the last insertion, so the median is read before that.
  reg [SUM_W-1:0] pil_sorted[0:SEGMENTS-1];
  reg [SEG_W:0] pil_kept;

  wire [SEG_W:0] pil_kept_base = pil_seg_zero_b1 ? {(SEG_W + 1) {1'b0}} : pil_kept;
  reg [SEGMENTS-1:0] pil_above;

  always @(*) begin
    for (above_slot = 0; above_slot < SEGMENTS; above_slot = above_slot + 1)
    pil_above[above_slot] = (above_slot >= pil_kept_base) || (pil_sorted[above_slot] > pil_seg_sum_b1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pil_kept <= {(SEG_W + 1) {1'b0}};
    else if (pil_seg_done_b1) pil_kept <= pil_kept_base + {{SEG_W{1'b0}}, pil_seg_keep_b1};
  end

  always @(posedge clk) begin
    if (pil_seg_done_b1 && pil_seg_keep_b1) begin
      for (insert_slot = 0; insert_slot < SEGMENTS; insert_slot = insert_slot + 1) begin
        if (pil_above[insert_slot]) begin
          if (insert_slot == 0) pil_sorted[insert_slot] <= pil_seg_sum_b1;
          else if (pil_above[insert_slot-1]) pil_sorted[insert_slot] <= pil_sorted[insert_slot-1];
          else pil_sorted[insert_slot] <= pil_seg_sum_b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Summary hold
  // --------------------------------------------------------------------------
  reg pil_final_b2;
  reg [MDT_PINFO_W-1:0] pil_hold_b2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pil_final_b2 <= 1'b0;
    else pil_final_b2 <= pil_final_b1;
  end

  always @(posedge clk) begin
    if (pil_final_b1) begin
      pil_hold_b2 <= {MDT_PINFO_W{1'b0}};
      pil_hold_b2[MDT_PINFO_CHAN_LSB+:MDT_CHAN_W] <= pil_chan_b1;
      pil_hold_b2[MDT_PINFO_SNAP] <= pil_snap_b1;
      pil_hold_b2[MDT_PINFO_DEAD] <= pil_dead_acc;
      pil_hold_b2[MDT_PINFO_DEAD_LSB+:MDT_BIN_W] <= pil_first_dead_acc;
      pil_hold_b2[MDT_PINFO_CLAMP] <= pil_clamp_acc;
      pil_hold_b2[MDT_PINFO_CLAMP_LSB+:MDT_BIN_W] <= pil_clamp_bin_acc;
      pil_hold_b2[MDT_PINFO_HSAT] <= pil_hsat_acc;
      pil_hold_b2[MDT_PINFO_DSEG_LSB+:DSEG_W] <= pil_dseg_acc;
    end
  end

  // --------------------------------------------------------------------------
  // Lower median
  // --------------------------------------------------------------------------
  // floor((kept - 1) / 2)
  wire [SEG_W-1:0] pil_median_index = pil_kept[SEG_W:1] - {{(SEG_W - 1) {1'b0}}, !pil_kept[0]};

  reg pil_final_b3;
  reg pil_nobg_b3;
  reg [SUM_W-1:0] pil_median_b3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pil_final_b3 <= 1'b0;
    else pil_final_b3 <= pil_final_b2;
  end

  always @(posedge clk) begin
    if (pil_final_b2) begin
      pil_nobg_b3   <= pil_kept == {(SEG_W + 1) {1'b0}};
      pil_median_b3 <= pil_sorted[pil_median_index];
    end
  end

  // --------------------------------------------------------------------------
  // Background per bin and summary
  // --------------------------------------------------------------------------
  wire pil_hold_snap = pil_hold_b2[MDT_PINFO_SNAP];
  wire [MDT_SIZE_W-1:0] pil_hold_size = pil_hold_snap ?
      pil_slot_size[2*MDT_SIZE_W-1:MDT_SIZE_W] : pil_slot_size[MDT_SIZE_W-1:0];
  wire [SUM_IDX_W-1:0] pil_bg_lsb = {{(SUM_IDX_W - MDT_SIZE_W) {1'b0}}, pil_hold_size};
  wire [MDT_BG_W-1:0] pil_bg_b3 = pil_median_b3[pil_bg_lsb+:MDT_BG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pil_info_valid <= 1'b0;
    else pil_info_valid <= pil_final_b3;
  end

  always @(posedge clk) begin
    if (pil_final_b3) begin
      pil_info <= pil_hold_b2;
      pil_info[MDT_PINFO_NOBG] <= pil_nobg_b3;
      pil_info[MDT_PINFO_BG_LSB+:MDT_BG_W] <= pil_nobg_b3 ? {MDT_BG_W{1'b0}} : pil_bg_b3;
    end
  end

endmodule
