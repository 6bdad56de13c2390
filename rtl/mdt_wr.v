// ============================================================================
// mdt_wr.v : record FIFO, ring addressing and AXI4 write master
// ============================================================================

module mdt_wr (
    clk,
    rst_n,
    pk_rec_valid,
    pk_rec_data,
    sch_wr_frame_valid,
    sch_wr_frame,
    reg_ring_base,
    reg_ring_size,
    reg_ring_tail,
    reg_ring_cfg_wr,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awregion,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    wr_ring_head,
    wr_frame_done,
    wr_rec_drop,
    wr_axi_err,
    wr_busy
);

  `include "mdt_defs.vh"

  parameter NUM_LANES = 2;
  parameter AXI_ID_W = 4;

  localparam NL = NUM_LANES;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam LANE_DEPTH = 4;
  localparam LANE_CNT_W = $clog2(LANE_DEPTH + 1);
  localparam LANE_IDX_W = (NL > 1) ? $clog2(NL) : 1;
  localparam FIFO_DEPTH = 128;
  localparam FIFO_AW = 7;
  localparam PTR_W = FIFO_AW + 1;
  localparam MAX_OUT = 8;
  localparam OUT_W = 4;
  localparam BURST_RECS = 8;
  localparam BURST_W = 4;
  localparam BEAT_DEPTH = 2;
  localparam COUNT_W = 7;
  localparam DROP_W = 16;
  localparam REC_BYTES_LOG2 = 4;
  localparam HALF_W = MDT_REC_W / 2;

  localparam [PTR_W-1:0] FIFO_FULL_COUNT = FIFO_DEPTH;
  localparam [OUT_W-1:0] OUT_LIMIT = MAX_OUT;
  localparam [BURST_W-1:0] BURST_LIMIT = BURST_RECS;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [DROP_W-1:0] DROP_MAX = {DROP_W{1'b1}};
  localparam REC_DROP_BIT = MDT_FREC_FLAGS_LSB + MDT_FFLAG_REC_DROP;

  localparam [1:0] AXI_RESP_OKAY = 2'b00;
  localparam [2:0] AXI_SIZE_8 = 3'd3;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE_BUFFERABLE = 4'b0011;

  localparam AW_Q_W = 32 + BURST_W;
  localparam W_Q_W = PTR_W + BURST_W + 1;
  localparam B_Q_W = BURST_W + 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire wr_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(wr_rst_n)
  );

  input wire [NL-1:0] pk_rec_valid;
  input wire [NL*MDT_REC_W-1:0] pk_rec_data;
  input wire sch_wr_frame_valid;
  input wire [MDT_REC_W-1:0] sch_wr_frame;

  input wire [31:0] reg_ring_base;
  input wire [MDT_RING_W-1:0] reg_ring_size;
  input wire [MDT_RING_W-1:0] reg_ring_tail;
  input wire reg_ring_cfg_wr;

  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [31:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire [3:0] m_axi_awregion;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [63:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ID_W-1:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;

  output reg [MDT_RING_W-1:0] wr_ring_head;
  output reg wr_frame_done;
  output reg wr_rec_drop;
  output reg wr_axi_err;
  output wire wr_busy;

  // ==========================================================================
  // Input queues
  // ==========================================================================
  wire [NL-1:0] wr_lane_empty;
  wire [NL-1:0] wr_lane_full;
  wire [NL*LANE_CNT_W-1:0] wr_lane_count;
  wire [NL*MDT_REC_W-1:0] wr_lane_head;
  reg [NL-1:0] wr_lane_pop;
  wire [NL-1:0] wr_lane_push = pk_rec_valid & ~wr_lane_full;
  wire [NL-1:0] wr_lane_drop = pk_rec_valid & wr_lane_full;

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      mdt_fifo #(
          .WIDTH(MDT_REC_W),
          .DEPTH(LANE_DEPTH)
      ) u_lane_fifo (
          .clk       (clk),
          .rst_n     (wr_rst_n),
          .fifo_push (wr_lane_push[lane]),
          .fifo_wdata(pk_rec_data[lane*MDT_REC_W+:MDT_REC_W]),
          .fifo_pop  (wr_lane_pop[lane]),
          .fifo_rdata(wr_lane_head[lane*MDT_REC_W+:MDT_REC_W]),
          .fifo_empty(wr_lane_empty[lane]),
          .fifo_full (wr_lane_full[lane]),
          .fifo_count(wr_lane_count[lane*LANE_CNT_W+:LANE_CNT_W])
      );
    end
  endgenerate

  function [COUNT_W-1:0] popcount_lanes;
    input [NL-1:0] bits;
    integer i;
    begin
      popcount_lanes = {COUNT_W{1'b0}};
      for (i = 0; i < NL; i = i + 1) popcount_lanes = popcount_lanes + bits[i];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Frame record hold, count and arrival drops
  // --------------------------------------------------------------------------
  // Records offered in the cycle of the frame record are placed in front of
  // it and counted in it. The fence of a lane counts the records still queued
  // ahead of the held frame record.
  reg wr_hold_valid;
  reg [MDT_REC_W-1:0] wr_hold_data;
  reg [NL*LANE_CNT_W-1:0] wr_fence;
  reg [COUNT_W-1:0] wr_in_count;
  reg wr_in_drop;
  wire wr_hold_pop;

  wire wr_frame_take = sch_wr_frame_valid && (!wr_hold_valid || wr_hold_pop);
  wire wr_frame_drop = sch_wr_frame_valid && !wr_frame_take;
  wire [COUNT_W:0] wr_in_sum = {1'b0, wr_in_count} + {1'b0, popcount_lanes(pk_rec_valid)};
  wire [COUNT_W-1:0] wr_in_next = wr_in_sum[COUNT_W] ? COUNT_MAX : wr_in_sum[COUNT_W-1:0];
  wire wr_in_drop_next = wr_in_drop || (|wr_lane_drop);

  reg [MDT_REC_W-1:0] wr_frame_fill;
  always @* begin
    wr_frame_fill = sch_wr_frame;
    wr_frame_fill[MDT_FREC_COUNT_LSB+:COUNT_W] = wr_in_next;
    wr_frame_fill[REC_DROP_BIT] = wr_in_drop_next;
  end

  wire wr_fence_clear;
  reg [NL*LANE_CNT_W-1:0] wr_fence_next;
  integer fence_lane;
  always @* begin
    for (fence_lane = 0; fence_lane < NL; fence_lane = fence_lane + 1) begin
      if (wr_frame_take) begin
        wr_fence_next[fence_lane*LANE_CNT_W+:LANE_CNT_W] =
            wr_lane_count[fence_lane*LANE_CNT_W+:LANE_CNT_W]
            + wr_lane_push[fence_lane] - wr_lane_pop[fence_lane];
      end else if (wr_lane_pop[fence_lane]
                   && wr_fence[fence_lane*LANE_CNT_W+:LANE_CNT_W] != {LANE_CNT_W{1'b0}}) begin
        wr_fence_next[fence_lane*LANE_CNT_W+:LANE_CNT_W] =
            wr_fence[fence_lane*LANE_CNT_W+:LANE_CNT_W] - 1'b1;
      end else begin
        wr_fence_next[fence_lane*LANE_CNT_W+:LANE_CNT_W] =
            wr_fence[fence_lane*LANE_CNT_W+:LANE_CNT_W];
      end
    end
  end
  assign wr_fence_clear = (wr_fence == {(NL * LANE_CNT_W) {1'b0}});

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_hold_valid <= 1'b0;
      wr_fence <= {(NL * LANE_CNT_W) {1'b0}};
      wr_in_count <= {COUNT_W{1'b0}};
      wr_in_drop <= 1'b0;
    end else begin
      if (wr_frame_take) begin
        wr_hold_valid <= 1'b1;
      end else if (wr_hold_pop) begin
        wr_hold_valid <= 1'b0;
      end
      wr_fence <= wr_fence_next;
      if (sch_wr_frame_valid) begin
        wr_in_count <= {COUNT_W{1'b0}};
        wr_in_drop  <= 1'b0;
      end else begin
        wr_in_count <= wr_in_next;
        wr_in_drop  <= wr_in_drop_next;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_frame_take) wr_hold_data <= wr_frame_fill;
  end

  // ==========================================================================
  // Record FIFO
  // ==========================================================================
  reg [PTR_W-1:0] wr_fifo_wptr;
  reg [PTR_W-1:0] wr_hd_ptr;
  reg [PTR_W-1:0] wr_rd_ptr;
  reg [FIFO_DEPTH-1:0] wr_meta_frame;
  reg [LANE_IDX_W-1:0] wr_rr_last;

  wire [PTR_W-1:0] wr_fifo_used = wr_fifo_wptr - wr_rd_ptr;
  wire wr_fifo_room = (wr_fifo_used != FIFO_FULL_COUNT);

  // Merge: the held frame record first once its fence is clear, then the
  // lanes in round-robin order. While a frame record is held only records
  // ahead of it may pass.
  reg [NL-1:0] wr_lane_ready;
  integer ready_lane;
  always @* begin
    for (ready_lane = 0; ready_lane < NL; ready_lane = ready_lane + 1) begin
      wr_lane_ready[ready_lane] = !wr_lane_empty[ready_lane] && (!wr_hold_valid
          || wr_fence[ready_lane*LANE_CNT_W+:LANE_CNT_W] != {LANE_CNT_W{1'b0}});
    end
  end

  reg wr_merge_valid;
  reg wr_merge_frame;
  reg [MDT_REC_W-1:0] wr_merge_data;
  reg wr_pick_any;
  reg wr_pick_after;
  reg [LANE_IDX_W-1:0] wr_pick_any_idx;
  reg [LANE_IDX_W-1:0] wr_pick_after_idx;
  reg [LANE_IDX_W-1:0] wr_pick_idx;
  integer pick_lane;
  always @* begin
    wr_pick_any = 1'b0;
    wr_pick_after = 1'b0;
    wr_pick_any_idx = {LANE_IDX_W{1'b0}};
    wr_pick_after_idx = {LANE_IDX_W{1'b0}};
    for (pick_lane = NL - 1; pick_lane >= 0; pick_lane = pick_lane - 1) begin
      if (wr_lane_ready[pick_lane]) begin
        wr_pick_any = 1'b1;
        wr_pick_any_idx = pick_lane[LANE_IDX_W-1:0];
        if (pick_lane[LANE_IDX_W-1:0] > wr_rr_last) begin
          wr_pick_after = 1'b1;
          wr_pick_after_idx = pick_lane[LANE_IDX_W-1:0];
        end
      end
    end
    wr_pick_idx = wr_pick_after ? wr_pick_after_idx : wr_pick_any_idx;

    wr_lane_pop = {NL{1'b0}};
    wr_merge_valid = 1'b0;
    wr_merge_frame = 1'b0;
    wr_merge_data = wr_hold_data;
    if (wr_fifo_room) begin
      if (wr_hold_valid && wr_fence_clear) begin
        wr_merge_valid = 1'b1;
        wr_merge_frame = 1'b1;
      end else if (wr_pick_any) begin
        wr_lane_pop[wr_pick_idx] = 1'b1;
        wr_merge_valid = 1'b1;
        wr_merge_data = wr_lane_head[wr_pick_idx*MDT_REC_W+:MDT_REC_W];
      end
    end
  end

  assign wr_hold_pop = wr_merge_valid && wr_merge_frame;

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_fifo_wptr <= {PTR_W{1'b0}};
      wr_rr_last <= {LANE_IDX_W{1'b0}};
      wr_meta_frame <= {FIFO_DEPTH{1'b0}};
    end else if (wr_merge_valid) begin
      wr_fifo_wptr <= wr_fifo_wptr + 1'b1;
      wr_meta_frame[wr_fifo_wptr[FIFO_AW-1:0]] <= wr_merge_frame;
      if (!wr_merge_frame) wr_rr_last <= wr_pick_idx;
    end
  end

  wire wr_ram_rd_en;
  wire [MDT_REC_W-1:0] wr_ram_rd_data;

  mdt_ram_2p #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(MDT_REC_W)
  ) u_rec_ram (
      .clk        (clk),
      .rst_n      (wr_rst_n),
      .ram_wr_en  (wr_merge_valid),
      .ram_wr_addr(wr_fifo_wptr[FIFO_AW-1:0]),
      .ram_wr_data(wr_merge_data),
      .ram_rd_en  (wr_ram_rd_en),
      .ram_rd_addr(wr_rd_ptr[FIFO_AW-1:0]),
      .ram_rd_data(wr_ram_rd_data)
  );

  // ==========================================================================
  // Burst builder
  // ==========================================================================
  // Records at the FIFO head are given ring slots one per cycle. A burst
  // closes on a frame record, at 8 records, at the ring end, at a 4 KB
  // boundary, when the FIFO runs empty, or before a drop.
  reg wr_open;
  reg [PTR_W-1:0] wr_open_ptr;
  reg [BURST_W-1:0] wr_open_count;
  reg [31:0] wr_open_addr;
  reg [MDT_RING_W-1:0] wr_as_slot;
  reg [31:0] wr_as_addr;
  reg wr_hd_drop;
  reg [OUT_W-1:0] wr_out_count;

  wire wr_have_rec = (wr_hd_ptr != wr_fifo_wptr);
  wire wr_is_frame = wr_meta_frame[wr_hd_ptr[FIFO_AW-1:0]];
  wire [MDT_RING_W-1:0] wr_slot_inc = wr_as_slot + 1'b1;
  wire wr_slot_wrap = (wr_slot_inc == reg_ring_size);
  wire [MDT_RING_W-1:0] wr_slot_next = wr_slot_wrap ? {MDT_RING_W{1'b0}} : wr_slot_inc;
  wire wr_ring_full = (wr_slot_next == reg_ring_tail);
  wire [31:0] wr_addr_inc = wr_as_addr + (32'd1 << REC_BYTES_LOG2);
  wire wr_page_end = (wr_addr_inc[11:0] == 12'd0);
  wire [BURST_W-1:0] wr_count_inc = (wr_open ? wr_open_count : {BURST_W{1'b0}}) + 1'b1;

  wire wr_build_en = !reg_ring_cfg_wr;
  wire wr_do_drop = wr_build_en && wr_have_rec && wr_ring_full;
  wire wr_do_append = wr_build_en && wr_have_rec && !wr_ring_full
      && (wr_open || wr_out_count != OUT_LIMIT);
  wire wr_append_close = wr_do_append
      && (wr_is_frame || wr_count_inc == BURST_LIMIT || wr_slot_wrap || wr_page_end);
  wire wr_flush_close = wr_build_en && wr_open && (!wr_have_rec || wr_ring_full);
  wire wr_close = wr_append_close || wr_flush_close;

  wire [PTR_W-1:0] wr_desc_ptr = wr_open ? wr_open_ptr : wr_hd_ptr;
  wire [31:0] wr_desc_addr = wr_open ? wr_open_addr : wr_as_addr;
  wire [BURST_W-1:0] wr_desc_count = wr_append_close ? wr_count_inc : wr_open_count;
  wire wr_desc_frame = wr_append_close && wr_is_frame;
  wire wr_desc_fix = wr_desc_frame && wr_hd_drop;

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_hd_ptr <= {PTR_W{1'b0}};
      wr_open <= 1'b0;
      wr_open_ptr <= {PTR_W{1'b0}};
      wr_open_count <= {BURST_W{1'b0}};
      wr_open_addr <= 32'd0;
      wr_as_slot <= {MDT_RING_W{1'b0}};
      wr_as_addr <= 32'd0;
      wr_hd_drop <= 1'b0;
    end else if (reg_ring_cfg_wr) begin
      wr_as_slot <= {MDT_RING_W{1'b0}};
      wr_as_addr <= reg_ring_base;
    end else begin
      if (wr_do_drop || wr_do_append) wr_hd_ptr <= wr_hd_ptr + 1'b1;

      // A dropped frame record takes its frame's drop flag with it
      if (wr_do_drop) begin
        wr_hd_drop <= !wr_is_frame;
      end else if (wr_do_append && wr_is_frame) begin
        wr_hd_drop <= 1'b0;
      end

      if (wr_do_append) begin
        wr_as_slot <= wr_slot_next;
        wr_as_addr <= wr_slot_wrap ? reg_ring_base : wr_addr_inc;
      end

      if (wr_close) begin
        wr_open <= 1'b0;
      end else if (wr_do_append) begin
        wr_open <= 1'b1;
        wr_open_count <= wr_count_inc;
        if (!wr_open) begin
          wr_open_ptr  <= wr_hd_ptr;
          wr_open_addr <= wr_as_addr;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor queues
  // --------------------------------------------------------------------------
  wire [AW_Q_W-1:0] wr_awq_head;
  wire wr_awq_empty;
  wire wr_awq_pop;
  wire [W_Q_W-1:0] wr_wq_head;
  wire wr_wq_empty;
  wire wr_wq_pop;
  wire [B_Q_W-1:0] wr_bq_head;
  wire wr_bq_empty;
  wire wr_bq_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  mdt_fifo #(
      .WIDTH(AW_Q_W),
      .DEPTH(MAX_OUT)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (wr_rst_n),
      .fifo_push (wr_close),
      .fifo_wdata({wr_desc_addr, wr_desc_count}),
      .fifo_pop  (wr_awq_pop),
      .fifo_rdata(wr_awq_head),
      .fifo_empty(wr_awq_empty),
      .fifo_full (),
      .fifo_count()
  );

  mdt_fifo #(
      .WIDTH(W_Q_W),
      .DEPTH(MAX_OUT)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (wr_rst_n),
      .fifo_push (wr_close),
      .fifo_wdata({wr_desc_ptr, wr_desc_count, wr_desc_fix}),
      .fifo_pop  (wr_wq_pop),
      .fifo_rdata(wr_wq_head),
      .fifo_empty(wr_wq_empty),
      .fifo_full (),
      .fifo_count()
  );

  mdt_fifo #(
      .WIDTH(B_Q_W),
      .DEPTH(MAX_OUT)
  ) u_b_queue (
      .clk       (clk),
      .rst_n     (wr_rst_n),
      .fifo_push (wr_close),
      .fifo_wdata({wr_desc_count, wr_desc_frame}),
      .fifo_pop  (wr_bq_pop),
      .fifo_rdata(wr_bq_head),
      .fifo_empty(wr_bq_empty),
      .fifo_full (),
      .fifo_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Address channel
  // ==========================================================================
  reg wr_aw_valid;
  reg [31:0] wr_aw_addr;
  reg [BURST_W-1:0] wr_aw_count;
  reg [OUT_W-1:0] wr_aw_credit;

  wire wr_aw_fire = wr_aw_valid && m_axi_awready;
  assign wr_awq_pop = !wr_awq_empty && (!wr_aw_valid || m_axi_awready);

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_aw_valid <= 1'b0;
      wr_aw_addr  <= 32'd0;
      wr_aw_count <= {BURST_W{1'b0}};
    end else if (wr_awq_pop) begin
      wr_aw_valid <= 1'b1;
      wr_aw_addr  <= wr_awq_head[BURST_W+:32];
      wr_aw_count <= wr_awq_head[BURST_W-1:0];
    end else if (wr_aw_fire) begin
      wr_aw_valid <= 1'b0;
    end
  end

  assign m_axi_awvalid  = wr_aw_valid;
  assign m_axi_awid     = {AXI_ID_W{1'b0}};
  assign m_axi_awaddr   = wr_aw_addr;
  assign m_axi_awlen    = {3'd0, wr_aw_count, 1'b0} - 8'd1;
  assign m_axi_awsize   = AXI_SIZE_8;
  assign m_axi_awburst  = AXI_BURST_INCR;
  assign m_axi_awlock   = 1'b0;
  assign m_axi_awcache  = AXI_CACHE_BUFFERABLE;
  assign m_axi_awprot   = 3'd0;
  assign m_axi_awqos    = 4'd0;
  assign m_axi_awregion = 4'd0;

  // ==========================================================================
  // Data channel
  // ==========================================================================
  // Data of a burst is read from the FIFO only after its address has been
  // accepted, so write data never leads its address.
  reg wr_w_active;
  reg [BURST_W-1:0] wr_w_left;
  reg wr_w_fix;
  reg wr_rd_valid_s1;
  reg wr_rd_last_s1;
  reg wr_rd_fix_s1;
  reg wr_beat_sel;

  wire wr_beat_empty;
  wire [$clog2(BEAT_DEPTH+1)-1:0] wr_beat_count;
  wire [MDT_REC_W:0] wr_beat_head;
  wire wr_w_fire = !wr_beat_empty && m_axi_wready;
  wire wr_beat_pop = wr_w_fire && wr_beat_sel;

  assign wr_wq_pop = !wr_w_active && !wr_wq_empty && (wr_aw_credit != {OUT_W{1'b0}});
  assign wr_ram_rd_en = wr_w_active
      && ({1'b0, wr_beat_count} + {1'b0, wr_rd_valid_s1} < BEAT_DEPTH);

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_aw_credit <= {OUT_W{1'b0}};
    end else begin
      wr_aw_credit <= wr_aw_credit + wr_aw_fire - wr_wq_pop;
    end
  end

  // The read pointer also frees dropped records: with no burst waiting for
  // data it catches up with the oldest record not yet given to a burst.
  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_w_active <= 1'b0;
      wr_w_left <= {BURST_W{1'b0}};
      wr_w_fix <= 1'b0;
      wr_rd_ptr <= {PTR_W{1'b0}};
      wr_rd_valid_s1 <= 1'b0;
      wr_rd_last_s1 <= 1'b0;
      wr_rd_fix_s1 <= 1'b0;
    end else begin
      wr_rd_valid_s1 <= wr_ram_rd_en;
      wr_rd_last_s1  <= wr_ram_rd_en && (wr_w_left == 1);
      wr_rd_fix_s1   <= wr_ram_rd_en && (wr_w_left == 1) && wr_w_fix;
      if (wr_wq_pop) begin
        wr_w_active <= 1'b1;
        wr_rd_ptr   <= wr_wq_head[BURST_W+1+:PTR_W];
        wr_w_left   <= wr_wq_head[1+:BURST_W];
        wr_w_fix    <= wr_wq_head[0];
      end else if (wr_ram_rd_en) begin
        wr_rd_ptr <= wr_rd_ptr + 1'b1;
        wr_w_left <= wr_w_left - 1'b1;
        if (wr_w_left == 1) wr_w_active <= 1'b0;
      end else if (!wr_w_active && wr_wq_empty) begin
        wr_rd_ptr <= wr_open ? wr_open_ptr : wr_hd_ptr;
      end
    end
  end

  reg [MDT_REC_W-1:0] wr_rd_rec;
  always @* begin
    wr_rd_rec = wr_ram_rd_data;
    if (wr_rd_fix_s1) wr_rd_rec[REC_DROP_BIT] = 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mdt_fifo #(
      .WIDTH(MDT_REC_W + 1),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (wr_rst_n),
      .fifo_push (wr_rd_valid_s1),
      .fifo_wdata({wr_rd_last_s1, wr_rd_rec}),
      .fifo_pop  (wr_beat_pop),
      .fifo_rdata(wr_beat_head),
      .fifo_empty(wr_beat_empty),
      .fifo_full (),
      .fifo_count(wr_beat_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_beat_sel <= 1'b0;
    end else if (wr_w_fire) begin
      wr_beat_sel <= !wr_beat_sel;
    end
  end

  assign m_axi_wvalid = !wr_beat_empty;
  assign m_axi_wdata  = wr_beat_sel ? wr_beat_head[HALF_W+:HALF_W] : wr_beat_head[0+:HALF_W];
  assign m_axi_wstrb  = 8'hFF;
  assign m_axi_wlast  = wr_beat_sel && wr_beat_head[MDT_REC_W];

  // ==========================================================================
  // Responses
  // ==========================================================================
  // A response with no burst outstanding belongs to a burst abandoned by a
  // reset and is accepted and ignored.
  reg  wr_b_ready;
  wire wr_b_fire = m_axi_bvalid && wr_b_ready;
  assign wr_bq_pop = wr_b_fire && !wr_bq_empty;

  wire [BURST_W-1:0] wr_b_count = wr_bq_head[1+:BURST_W];
  wire [MDT_RING_W-1:0] wr_head_sum = wr_ring_head + {{(MDT_RING_W - BURST_W) {1'b0}}, wr_b_count};

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_b_ready <= 1'b0;
      wr_ring_head <= {MDT_RING_W{1'b0}};
      wr_frame_done <= 1'b0;
      wr_axi_err <= 1'b0;
      wr_out_count <= {OUT_W{1'b0}};
    end else begin
      wr_b_ready <= 1'b1;
      wr_frame_done <= wr_bq_pop && wr_bq_head[0];
      wr_axi_err <= wr_bq_pop && (m_axi_bresp != AXI_RESP_OKAY);
      wr_out_count <= wr_out_count + wr_close - wr_bq_pop;
      if (reg_ring_cfg_wr) begin
        wr_ring_head <= {MDT_RING_W{1'b0}};
      end else if (wr_bq_pop) begin
        wr_ring_head <= (wr_head_sum == reg_ring_size) ? {MDT_RING_W{1'b0}} : wr_head_sum;
      end
    end
  end

  assign m_axi_bready = wr_b_ready;

  // ==========================================================================
  // Drop pulses and busy
  // ==========================================================================
  // Up to NL + 2 records can be dropped in one cycle; the pulses are spread
  // over the following cycles so that every drop is counted once.
  reg [DROP_W-1:0] wr_drop_pend;
  wire [COUNT_W-1:0] wr_drop_now = popcount_lanes(
      wr_lane_drop
  ) + {{(COUNT_W - 1) {1'b0}}, wr_frame_drop} + {{(COUNT_W - 1) {1'b0}}, wr_do_drop};
  wire [DROP_W:0] wr_drop_total = {1'b0, wr_drop_pend}
      + {{(DROP_W + 1 - COUNT_W) {1'b0}}, wr_drop_now};

  always @(posedge clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_drop_pend <= {DROP_W{1'b0}};
      wr_rec_drop  <= 1'b0;
    end else begin
      wr_rec_drop <= (wr_drop_total != {(DROP_W + 1) {1'b0}});
      if (wr_drop_total[DROP_W]) begin
        wr_drop_pend <= DROP_MAX;
      end else if (wr_drop_total != {(DROP_W + 1) {1'b0}}) begin
        wr_drop_pend <= wr_drop_total[DROP_W-1:0] - 1'b1;
      end
    end
  end

  assign wr_busy = !(&wr_lane_empty) || wr_hold_valid || wr_have_rec || wr_open
      || (wr_out_count != {OUT_W{1'b0}});

endmodule
