// ============================================================================
// mdt_top.v : Meerschaum-DTOF histogramming and ranging processor
// ============================================================================

module mdt_top (
    clk,
    rst_n,
    tdc_valid,
    tdc_time,
    tdc_last,
    laser_fire,
    laser_dither,
    laser_shot_id,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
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
    irq
);

  parameter NUM_CHANNELS = 16;
  parameter NUM_LANES = 2;
  parameter MAX_BINS = 2048;
  parameter AXI_ID_W = 4;

  `include "mdt_defs.vh"

  localparam NC = NUM_CHANNELS;
  localparam NL = NUM_LANES;

  input wire clk;
  input wire rst_n;

  input wire [NC-1:0] tdc_valid;
  input wire [NC*MDT_TS_W-1:0] tdc_time;
  input wire [NC-1:0] tdc_last;

  output wire laser_fire;
  output wire [MDT_DITHER_W-1:0] laser_dither;
  output wire [MDT_SHOTID_W-1:0] laser_shot_id;

  input wire [11:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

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
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  output wire irq;

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  wire rst_sync_n;

  wire [MDT_CFG_W-1:0] reg_cfg;
  wire reg_cfg_lock;
  wire reg_run;
  wire reg_stop;
  wire reg_tpl_load;
  wire reg_tpl_valid;
  wire [MDT_TPL_W-1:0] reg_tpl_rd_data;
  wire reg_tpl_scan;
  wire [MDT_TMAX_W-1:0] reg_tpl_tmax;
  wire [MDT_TSUM_W-1:0] reg_tpl_tsum;
  wire [MDT_SEED_W-1:0] reg_seed;
  wire [31:0] reg_ring_base;
  wire [MDT_RING_W-1:0] reg_ring_size;
  wire [MDT_RING_W-1:0] reg_ring_tail;
  wire reg_ring_cfg_wr;

  wire seq_fire;
  wire [MDT_DITHER_W-1:0] seq_dither;
  wire seq_acq;
  wire seq_buf;
  wire seq_last_shot;
  wire seq_frame_start;
  wire seq_shots_done;
  wire seq_shot_timeout;
  wire seq_stall;
  wire [MDT_STALL_W-1:0] seq_stall_cycles;
  wire [NC-1:0] seq_owed;

  wire [NC-1:0] tdc_hst_valid;
  wire [NC*MDT_EVT_W-1:0] tdc_hst_data;
  wire tdc_frame_closed;
  wire [15:0] tdc_frame_drops;
  wire [NC-1:0] tdc_drop;
  wire [NC*MDT_RATE_W-1:0] tdc_rate;
  wire [2*NC*MDT_CNT_W-1:0] tdc_early;
  wire [2*NC*MDT_ACC_W-1:0] tdc_accepted;

  wire [NC-1:0] hst_tdc_pop;
  wire hst_sweep_busy;
  wire [1:0] hst_drained;
  wire [NL-1:0] hst_rd_valid;
  wire [NL*MDT_CNT_W-1:0] hst_rd_count;
  wire [NL-1:0] hst_rd_last;
  wire [NL-1:0] hst_rd_done;
  wire [NL-1:0] hst_sat_inc;

  wire [MDT_SNAP_W-1:0] sch_acq_snap;
  wire [2*MDT_SNAP_W-1:0] sch_snap;
  wire sch_seq_pending;
  wire sch_seq_admit;
  wire sch_seq_buf;
  wire [NL-1:0] sch_rd_start;
  wire [NL*MDT_CHAN_W-1:0] sch_rd_chan;
  wire [NL-1:0] sch_rd_buf;
  wire [NL*MDT_SIZE_W-1:0] sch_rd_size;
  wire sch_tpl_rd_en;
  wire [MDT_TPL_AW-1:0] sch_tpl_rd_addr;
  wire sch_tpl_job;
  wire [NL-1:0] sch_lane_valid;
  wire [NL*MDT_PIL_W-1:0] sch_lane_data;
  wire [NL*MDT_SB_W-1:0] sch_lane_sb;
  wire [NL*MDT_CNT_W-1:0] sch_lane_early;
  wire [NL*MDT_JINFO_W-1:0] sch_lane_info;
  wire sch_wr_frame_valid;
  wire [MDT_REC_W-1:0] sch_wr_frame;
  wire sch_running;
  wire sch_busy;
  wire [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
  wire sch_no_template;

  wire [NL-1:0] pk_rec_valid;
  wire [NL*MDT_REC_W-1:0] pk_rec_data;
  wire [NL-1:0] pk_rec_last;

  wire [MDT_RING_W-1:0] wr_ring_head;
  wire wr_frame_done;
  wire wr_rec_drop;
  wire wr_axi_err;
  wire wr_busy;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  mdt_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  mdt_reg #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL),
      .MAX_BINS    (MAX_BINS)
  ) u_reg (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .reg_cfg         (reg_cfg),
      .reg_cfg_lock    (reg_cfg_lock),
      .reg_run         (reg_run),
      .reg_stop        (reg_stop),
      .reg_clr_stat    (),
      .reg_tpl_load    (reg_tpl_load),
      .reg_tpl_valid   (reg_tpl_valid),
      .reg_tpl_rd_data (reg_tpl_rd_data),
      .reg_tpl_scan    (reg_tpl_scan),
      .reg_tpl_tmax    (reg_tpl_tmax),
      .reg_tpl_tsum    (reg_tpl_tsum),
      .reg_seed        (reg_seed),
      .reg_ring_base   (reg_ring_base),
      .reg_ring_size   (reg_ring_size),
      .reg_ring_tail   (reg_ring_tail),
      .reg_ring_cfg_wr (reg_ring_cfg_wr),
      .sch_tpl_rd_en   (sch_tpl_rd_en),
      .sch_tpl_rd_addr (sch_tpl_rd_addr),
      .sch_tpl_job     (sch_tpl_job),
      .sch_running     (sch_running),
      .sch_busy        (sch_busy),
      .sch_buf_state   (sch_buf_state),
      .sch_no_template (sch_no_template),
      .hst_sweep_busy  (hst_sweep_busy),
      .hst_sat_inc     (hst_sat_inc),
      .tdc_drop        (tdc_drop),
      .tdc_rate        (tdc_rate),
      .seq_stall       (seq_stall),
      .seq_shot_timeout(seq_shot_timeout),
      .wr_frame_done   (wr_frame_done),
      .wr_rec_drop     (wr_rec_drop),
      .wr_axi_err      (wr_axi_err),
      .wr_busy         (wr_busy),
      .wr_ring_head    (wr_ring_head),
      .irq             (irq)
  );

  // --------------------------------------------------------------------------
  // Acquisition
  // --------------------------------------------------------------------------
  mdt_seq #(
      .NUM_CHANNELS(NC)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .tdc_last        (tdc_last),
      .reg_run         (reg_run),
      .reg_seed        (reg_seed),
      .sch_acq_snap    (sch_acq_snap),
      .sch_seq_pending (sch_seq_pending),
      .sch_seq_admit   (sch_seq_admit),
      .sch_seq_buf     (sch_seq_buf),
      .laser_fire      (laser_fire),
      .laser_dither    (laser_dither),
      .laser_shot_id   (laser_shot_id),
      .seq_fire        (seq_fire),
      .seq_frame_start (seq_frame_start),
      .seq_dither      (seq_dither),
      .seq_acq         (seq_acq),
      .seq_buf         (seq_buf),
      .seq_last_shot   (seq_last_shot),
      .seq_shots_done  (seq_shots_done),
      .seq_shot_timeout(seq_shot_timeout),
      .seq_stall       (seq_stall),
      .seq_stall_cycles(seq_stall_cycles),
      .seq_owed        (seq_owed)
  );

  mdt_tdc #(
      .NUM_CHANNELS(NC)
  ) u_tdc (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .tdc_valid       (tdc_valid),
      .tdc_time        (tdc_time),
      .tdc_last        (tdc_last),
      .seq_owed        (seq_owed),
      .seq_fire        (seq_fire),
      .seq_frame_start (seq_frame_start),
      .seq_dither      (seq_dither),
      .seq_acq         (seq_acq),
      .seq_buf         (seq_buf),
      .seq_last_shot   (seq_last_shot),
      .sch_acq_snap    (sch_acq_snap),
      .hst_sweep_busy  (hst_sweep_busy),
      .hst_tdc_pop     (hst_tdc_pop),
      .tdc_hst_valid   (tdc_hst_valid),
      .tdc_hst_data    (tdc_hst_data),
      .tdc_frame_closed(tdc_frame_closed),
      .tdc_frame_drops (tdc_frame_drops),
      .tdc_drop        (tdc_drop),
      .tdc_rate        (tdc_rate),
      .tdc_early       (tdc_early),
      .tdc_accepted    (tdc_accepted)
  );

  mdt_hst #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL),
      .MAX_BINS    (MAX_BINS)
  ) u_hst (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .tdc_hst_valid (tdc_hst_valid),
      .tdc_hst_data  (tdc_hst_data),
      .hst_tdc_pop   (hst_tdc_pop),
      .sch_rd_start  (sch_rd_start),
      .sch_rd_chan   (sch_rd_chan),
      .sch_rd_buf    (sch_rd_buf),
      .sch_rd_size   (sch_rd_size),
      .hst_rd_valid  (hst_rd_valid),
      .hst_rd_count  (hst_rd_count),
      .hst_rd_last   (hst_rd_last),
      .hst_rd_done   (hst_rd_done),
      .hst_sat_inc   (hst_sat_inc),
      .hst_sweep_busy(hst_sweep_busy),
      .hst_drained   (hst_drained)
  );

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------
  mdt_sch #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL),
      .MAX_BINS    (MAX_BINS)
  ) u_sch (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .reg_cfg           (reg_cfg),
      .reg_cfg_lock      (reg_cfg_lock),
      .reg_run           (reg_run),
      .reg_stop          (reg_stop),
      .reg_tpl_load      (reg_tpl_load),
      .reg_tpl_valid     (reg_tpl_valid),
      .reg_tpl_rd_data   (reg_tpl_rd_data),
      .reg_tpl_scan      (reg_tpl_scan),
      .reg_tpl_tmax      (reg_tpl_tmax),
      .reg_tpl_tsum      (reg_tpl_tsum),
      .hst_sweep_busy    (hst_sweep_busy),
      .hst_drained       (hst_drained),
      .hst_rd_valid      (hst_rd_valid),
      .hst_rd_count      (hst_rd_count),
      .hst_rd_last       (hst_rd_last),
      .hst_rd_done       (hst_rd_done),
      .hst_sat_inc       (hst_sat_inc),
      .seq_frame_start   (seq_frame_start),
      .seq_shots_done    (seq_shots_done),
      .seq_shot_timeout  (seq_shot_timeout),
      .seq_stall_cycles  (seq_stall_cycles),
      .tdc_frame_closed  (tdc_frame_closed),
      .tdc_frame_drops   (tdc_frame_drops),
      .tdc_early         (tdc_early),
      .tdc_accepted      (tdc_accepted),
      .pk_rec_valid      (pk_rec_valid),
      .pk_rec_last       (pk_rec_last),
      .sch_acq_snap      (sch_acq_snap),
      .sch_snap          (sch_snap),
      .sch_seq_pending   (sch_seq_pending),
      .sch_seq_admit     (sch_seq_admit),
      .sch_seq_buf       (sch_seq_buf),
      .sch_rd_start      (sch_rd_start),
      .sch_rd_chan       (sch_rd_chan),
      .sch_rd_buf        (sch_rd_buf),
      .sch_rd_size       (sch_rd_size),
      .sch_tpl_rd_en     (sch_tpl_rd_en),
      .sch_tpl_rd_addr   (sch_tpl_rd_addr),
      .sch_tpl_job       (sch_tpl_job),
      .sch_lane_valid    (sch_lane_valid),
      .sch_lane_data     (sch_lane_data),
      .sch_lane_sb       (sch_lane_sb),
      .sch_lane_early    (sch_lane_early),
      .sch_lane_info     (sch_lane_info),
      .sch_wr_frame_valid(sch_wr_frame_valid),
      .sch_wr_frame      (sch_wr_frame),
      .sch_running       (sch_running),
      .sch_busy          (sch_busy),
      .sch_buf_state     (sch_buf_state),
      .sch_no_template   (sch_no_template)
  );

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      mdt_lane #(
          .MAX_BINS(MAX_BINS)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_sync_n),
          .lane_valid  (sch_lane_valid[lane]),
          .lane_data   (sch_lane_data[lane*MDT_PIL_W+:MDT_PIL_W]),
          .lane_sb     (sch_lane_sb[lane*MDT_SB_W+:MDT_SB_W]),
          .lane_early  (sch_lane_early[lane*MDT_CNT_W+:MDT_CNT_W]),
          .lane_info   (sch_lane_info[lane*MDT_JINFO_W+:MDT_JINFO_W]),
          .sch_snap    (sch_snap),
          .pk_rec_valid(pk_rec_valid[lane]),
          .pk_rec_data (pk_rec_data[lane*MDT_REC_W+:MDT_REC_W]),
          .pk_rec_last (pk_rec_last[lane])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Record writer
  // --------------------------------------------------------------------------
  mdt_wr #(
      .NUM_LANES(NL),
      .AXI_ID_W (AXI_ID_W)
  ) u_wr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .pk_rec_valid      (pk_rec_valid),
      .pk_rec_data       (pk_rec_data),
      .sch_wr_frame_valid(sch_wr_frame_valid),
      .sch_wr_frame      (sch_wr_frame),
      .reg_ring_base     (reg_ring_base),
      .reg_ring_size     (reg_ring_size),
      .reg_ring_tail     (reg_ring_tail),
      .reg_ring_cfg_wr   (reg_ring_cfg_wr),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awregion    (m_axi_awregion),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .wr_ring_head      (wr_ring_head),
      .wr_frame_done     (wr_frame_done),
      .wr_rec_drop       (wr_rec_drop),
      .wr_axi_err        (wr_axi_err),
      .wr_busy           (wr_busy)
  );

endmodule
