// ============================================================================
// mdt_top_cov.sv : test plan cover points bound into mdt_top
// ============================================================================

module mdt_top_cov (
    clk,
    rst_n,
    rst_sync_n,
    tdc_valid,
    tdc_time,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pready,
    pslverr,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    irq,
    reg_cfg_lock,
    reg_stop,
    reg_tpl_load,
    reg_tpl_scan,
    reg_ring_base,
    reg_ring_size,
    reg_ring_tail,
    reg_ring_cfg_wr,
    seq_acq,
    seq_fire,
    seq_frame_start,
    seq_shot_timeout,
    seq_stall,
    tdc_hst_valid,
    tdc_hst_data,
    hst_tdc_pop,
    tdc_drop,
    hst_sat_inc,
    sch_acq_snap,
    sch_snap,
    sch_tpl_job,
    sch_lane_valid,
    sch_lane_sb,
    sch_running,
    sch_busy,
    sch_buf_state,
    sch_no_template,
    pil_info_valid,
    pil_info,
    wr_busy,
    wr_ring_head,
    wr_frame_done,
    wr_rec_drop,
    wr_axi_err
);

  parameter int NC = 16;
  parameter int NL = 2;

  `include "mdt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rst_sync_n;
  input logic [NC-1:0] tdc_valid;
  input logic [NC*MDT_TS_W-1:0] tdc_time;
  input logic [11:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic pready;
  input logic pslverr;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [31:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [63:0] m_axi_wdata;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [1:0] m_axi_bresp;
  input logic irq;
  input logic reg_cfg_lock;
  input logic reg_stop;
  input logic reg_tpl_load;
  input logic reg_tpl_scan;
  input logic [31:0] reg_ring_base;
  input logic [MDT_RING_W-1:0] reg_ring_size;
  input logic [MDT_RING_W-1:0] reg_ring_tail;
  input logic reg_ring_cfg_wr;
  input logic seq_acq;
  input logic seq_fire;
  input logic seq_frame_start;
  input logic seq_shot_timeout;
  input logic seq_stall;
  input logic [NC-1:0] tdc_hst_valid;
  input logic [NC*MDT_EVT_W-1:0] tdc_hst_data;
  input logic [NC-1:0] hst_tdc_pop;
  input logic [NC-1:0] tdc_drop;
  input logic [NL-1:0] hst_sat_inc;
  input logic [MDT_SNAP_W-1:0] sch_acq_snap;
  input logic [2*MDT_SNAP_W-1:0] sch_snap;
  input logic sch_tpl_job;
  input logic [NL-1:0] sch_lane_valid;
  input logic [NL*MDT_SB_W-1:0] sch_lane_sb;
  input logic sch_running;
  input logic sch_busy;
  input logic [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
  input logic sch_no_template;
  input logic pil_info_valid;
  input logic [MDT_PINFO_W-1:0] pil_info;
  input logic wr_busy;
  input logic [MDT_RING_W-1:0] wr_ring_head;
  input logic wr_frame_done;
  input logic wr_rec_drop;
  input logic wr_axi_err;

  // --------------------------------------------------------------------------
  // Acquiring frame settings
  // --------------------------------------------------------------------------
  logic [1:0] acq_size;
  logic [1:0] acq_binw;
  logic [15:0] acq_gate;
  logic acq_coded;
  logic acq_first;
  logic acq_auto;
  logic [15:0] acq_chen;
  logic [15:0] acq_frame;
  logic [11:0] acq_bins;
  logic [19:0] acq_span;

  assign acq_size  = sch_acq_snap[MDT_CFG_SIZE_LSB+:2];
  assign acq_binw  = sch_acq_snap[MDT_CFG_BINW_LSB+:2];
  assign acq_gate  = sch_acq_snap[MDT_CFG_GATE_LSB+:16];
  assign acq_coded = sch_acq_snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
  assign acq_first = sch_acq_snap[MDT_CFG_MODE_LSB+MDT_MODE_FIRST];
  assign acq_auto  = sch_acq_snap[MDT_CFG_AUTO];
  assign acq_chen  = sch_acq_snap[MDT_CFG_CHEN_LSB+:16];
  assign acq_frame = sch_acq_snap[MDT_SNAP_FRAME_LSB+:16];
  assign acq_bins  = 12'd256 << acq_size;
  assign acq_span  = 20'(acq_bins) << acq_binw;

  // --------------------------------------------------------------------------
  // Frame settings at the first fire
  // --------------------------------------------------------------------------
  covergroup cg_frame @(posedge clk);
    option.per_instance = 1;
    cp_coded: coverpoint acq_coded iff (rst_sync_n && seq_frame_start) {
      bins pulse = {0}; bins coded = {1};
    }
    cp_first: coverpoint acq_first iff (rst_sync_n && seq_frame_start) {
      bins multi_event = {0}; bins first_photon = {1};
    }
    cp_size: coverpoint acq_size iff (rst_sync_n && seq_frame_start) {
      bins n256 = {MDT_SIZE_256};
      bins n512 = {MDT_SIZE_512};
      bins n1024 = {MDT_SIZE_1024};
      bins n2048 = {MDT_SIZE_2048};
    }
    cp_binw: coverpoint acq_binw iff (rst_sync_n && seq_frame_start) {
      bins w1 = {MDT_BINW_1};
      bins w2 = {MDT_BINW_2};
      bins w4 = {MDT_BINW_4};
      bins w8 = {MDT_BINW_8};
    }
    cp_coded_auto: coverpoint acq_auto iff (rst_sync_n && seq_frame_start && acq_coded) {
      bins auto_clear = {0}; bins auto_set = {1};
    }
    x_mode: cross cp_coded, cp_first;
  endgroup

  cg_frame u_cg_frame = new;

  // --------------------------------------------------------------------------
  // Written records, decoded from the first beat of each record
  // --------------------------------------------------------------------------
  logic w_odd;
  logic rec_beat;
  logic [3:0] rec_type;
  logic [7:0] rec_flags;
  logic [7:0] frec_flags;
  logic [1:0] rec_index;
  logic [15:0] rec_frame;
  logic rec_echo;
  logic rec_chan;
  logic rec_fr;
  logic [3:0] frame_auto;
  logic [15:0] frec_last;
  logic frec_seen;

  // Records are two beats and never split by a burst, so beat parity
  // since reset finds the first beat of every record
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) w_odd <= 1'b0;
    else if (m_axi_wvalid && m_axi_wready) w_odd <= !w_odd;
  end

  assign rec_beat   = m_axi_wvalid && m_axi_wready && !w_odd;
  assign rec_type   = m_axi_wdata[MDT_REC_TYPE_LSB+:4];
  assign rec_flags  = m_axi_wdata[MDT_REC_FLAGS_LSB+:8];
  assign frec_flags = m_axi_wdata[MDT_FREC_FLAGS_LSB+:8];
  assign rec_index  = m_axi_wdata[MDT_REC_INDEX_LSB+:2];
  assign rec_frame  = m_axi_wdata[MDT_REC_FRAME_LSB+:16];
  assign rec_echo   = rec_beat && rec_type == MDT_REC_TYPE_ECHO;
  assign rec_chan   = rec_beat && (rec_type == MDT_REC_TYPE_ECHO || rec_type == MDT_REC_TYPE_NONE);
  assign rec_fr     = rec_beat && rec_type == MDT_REC_TYPE_FRAME;

  // CODED frames with AUTO set, by frame number
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) frame_auto <= '0;
    else if (seq_frame_start) frame_auto[acq_frame[1:0]] <= acq_coded && acq_auto;
  end

  // Written frame record numbers, a gap is a dropped frame record
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      frec_last <= '0;
      frec_seen <= 1'b0;
    end else if (rec_fr) begin
      frec_last <= rec_frame;
      frec_seen <= 1'b1;
    end
  end

  covergroup cg_record @(posedge clk);
    option.per_instance = 1;
    cp_edge: coverpoint rec_flags[MDT_RFLAG_EDGE] iff (rst_sync_n && rec_chan) {bins set = {1};}
    cp_hsat: coverpoint rec_flags[MDT_RFLAG_HSAT] iff (rst_sync_n && rec_chan) {bins set = {1};}
    cp_clamp: coverpoint rec_flags[MDT_RFLAG_CLAMP] iff (rst_sync_n && rec_chan) {bins set = {1};}
    cp_asat: coverpoint rec_flags[MDT_RFLAG_ASAT] iff (rst_sync_n && rec_chan) {bins set = {1};}
    cp_notpl: coverpoint rec_flags[MDT_RFLAG_NOTPL] iff (rst_sync_n && rec_chan) {bins set = {1};}
    cp_nobg: coverpoint rec_flags[MDT_RFLAG_NOBG] iff (rst_sync_n && rec_chan) {bins set = {1};}
    cp_echo_index: coverpoint rec_index iff (rst_sync_n && rec_echo) {
      bins first = {0}; bins fourth = {3};
    }
  endgroup

  cg_record u_cg_record = new;

  covergroup cg_frame_record @(posedge clk);
    option.per_instance = 1;
    cp_coded: coverpoint frec_flags[MDT_FFLAG_CODED] iff (rst_sync_n && rec_fr) {bins set = {1};}
    cp_first: coverpoint frec_flags[MDT_FFLAG_FIRST] iff (rst_sync_n && rec_fr) {bins set = {1};}
    cp_notpl: coverpoint frec_flags[MDT_FFLAG_NOTPL] iff (rst_sync_n && rec_fr) {bins set = {1};}
    cp_shot_tmo: coverpoint frec_flags[MDT_FFLAG_SHOT_TMO] iff (rst_sync_n && rec_fr) {
      bins set = {1};
    }
    cp_rec_drop: coverpoint frec_flags[MDT_FFLAG_REC_DROP] iff (rst_sync_n && rec_fr) {
      bins set = {1};
    }
    cp_buffer: coverpoint frec_flags[MDT_FFLAG_BUF] iff (rst_sync_n && rec_fr) {
      bins buffer0 = {0}; bins buffer1 = {1};
    }
  endgroup

  cg_frame_record u_cg_frame_record = new;

  c_hsat_auto_no_asat :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      rec_chan && rec_flags[MDT_RFLAG_HSAT] && !rec_flags[MDT_RFLAG_ASAT] && frame_auto[rec_frame[1:0]]);

  // Frame numbers start at 0 after reset
  c_frame_record_dropped :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      rec_fr && rec_frame != (frec_seen ? frec_last + 16'd1 : 16'd0));

  // --------------------------------------------------------------------------
  // Interrupt causes
  // --------------------------------------------------------------------------
  c_irq_frame_done :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wr_frame_done);

  c_irq_tdc_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |tdc_drop);

  c_irq_shot_tmo :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_shot_timeout);

  c_irq_no_tpl :
  cover property (@(posedge clk) disable iff (!rst_sync_n) sch_no_template);

  c_irq_rec_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wr_rec_drop);

  c_irq_axi_err :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wr_axi_err);

  c_irq_line :
  cover property (@(posedge clk) disable iff (!rst_sync_n) irq);

  // --------------------------------------------------------------------------
  // Buffer state transitions
  // --------------------------------------------------------------------------
  logic [2:0] buf0_state;
  logic [2:0] buf1_state;
  logic [2:0] buf0_prev;
  logic [2:0] buf1_prev;

  assign buf0_state = sch_buf_state[0+:3];
  assign buf1_state = sch_buf_state[3+:3];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      buf0_prev <= MDT_BUF_FREE;
      buf1_prev <= MDT_BUF_FREE;
    end else begin
      buf0_prev <= buf0_state;
      buf1_prev <= buf1_state;
    end
  end

  c_buf0_free_acq :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf0_prev == MDT_BUF_FREE && buf0_state == MDT_BUF_ACQ);
  c_buf0_acq_drain :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf0_prev == MDT_BUF_ACQ && buf0_state == MDT_BUF_DRAIN);
  c_buf0_drain_ready :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf0_prev == MDT_BUF_DRAIN && buf0_state == MDT_BUF_READY);
  c_buf0_ready_proc :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf0_prev == MDT_BUF_READY && buf0_state == MDT_BUF_PROC);
  c_buf0_proc_free :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf0_prev == MDT_BUF_PROC && buf0_state == MDT_BUF_FREE);

  c_buf1_free_acq :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf1_prev == MDT_BUF_FREE && buf1_state == MDT_BUF_ACQ);
  c_buf1_acq_drain :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf1_prev == MDT_BUF_ACQ && buf1_state == MDT_BUF_DRAIN);
  c_buf1_drain_ready :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf1_prev == MDT_BUF_DRAIN && buf1_state == MDT_BUF_READY);
  c_buf1_ready_proc :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf1_prev == MDT_BUF_READY && buf1_state == MDT_BUF_PROC);
  c_buf1_proc_free :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      buf1_prev == MDT_BUF_PROC && buf1_state == MDT_BUF_FREE);

  // --------------------------------------------------------------------------
  // Lane jobs
  // --------------------------------------------------------------------------
  logic [NL-1:0] job_start;
  logic [NL*2-1:0] job_type;
  logic [NL-1:0] job_slot;
  logic [NL*MDT_SNAP_W-1:0] job_snap;
  logic [NL-1:0] tpl_new_size;
  logic [NL-1:0] tpl_new_auto;
  logic [NL-1:0] tpl_new_mask;
  logic [NL-1:0] tpl_after_load;

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      logic                  tpl_seen;
      logic [           1:0] tpl_size;
      logic                  tpl_auto;
      logic [          10:0] tpl_mask;
      logic                  tpl_loaded;
      logic [MDT_SNAP_W-1:0] snap;

      assign job_start[lane] = sch_lane_valid[lane] && sch_lane_sb[lane*MDT_SB_W+MDT_SB_FIRST];
      assign job_type[lane*2+:2] = sch_lane_sb[lane*MDT_SB_W+MDT_SB_JOB_LSB+:2];
      assign job_slot[lane] = sch_lane_sb[lane*MDT_SB_W+MDT_SB_SNAP];
      assign snap = sch_snap[job_slot[lane]*MDT_SNAP_W+:MDT_SNAP_W];
      assign job_snap[lane*MDT_SNAP_W+:MDT_SNAP_W] = snap;

      assign tpl_new_size[lane] = tpl_seen && snap[MDT_CFG_SIZE_LSB+:2] != tpl_size;
      assign tpl_new_auto[lane] = tpl_seen && snap[MDT_CFG_AUTO] != tpl_auto;
      assign tpl_new_mask[lane] = tpl_seen && !snap[MDT_CFG_AUTO] && !tpl_auto
          && snap[MDT_CFG_SFWD_LSB+:11] != tpl_mask;
      assign tpl_after_load[lane] = tpl_seen && tpl_loaded;

      // Settings of the lane's last template job
      always_ff @(posedge clk or negedge rst_sync_n) begin
        if (!rst_sync_n) begin
          tpl_seen   <= 1'b0;
          tpl_size   <= '0;
          tpl_auto   <= 1'b0;
          tpl_mask   <= '0;
          tpl_loaded <= 1'b0;
        end else if (job_start[lane] && job_type[lane*2+:2] == MDT_JOB_TPL) begin
          tpl_seen   <= 1'b1;
          tpl_size   <= snap[MDT_CFG_SIZE_LSB+:2];
          tpl_auto   <= snap[MDT_CFG_AUTO];
          tpl_mask   <= snap[MDT_CFG_SFWD_LSB+:11];
          tpl_loaded <= 1'b0;
        end else if (reg_tpl_load) begin
          tpl_loaded <= 1'b1;
        end
      end
    end
  endgenerate

  covergroup cg_job @(posedge clk);
    option.per_instance = 1;
    cp_lane0: coverpoint job_type[0+:2] iff (rst_sync_n && job_start[0]) {
      bins data = {MDT_JOB_DATA}; bins template = {MDT_JOB_TPL}; bins flush = {MDT_JOB_FLUSH};
    }
    cp_lane1: coverpoint job_type[2+:2] iff (rst_sync_n && job_start[1]) {
      bins data = {MDT_JOB_DATA}; bins template = {MDT_JOB_TPL}; bins flush = {MDT_JOB_FLUSH};
    }
  endgroup

  cg_job u_cg_job = new;

  c_tpl_job_new_size :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      |(job_start & tpl_new_size & {job_type[2+:2] == MDT_JOB_TPL, job_type[0+:2] == MDT_JOB_TPL}));

  c_tpl_job_auto_change :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      |(job_start & tpl_new_auto & {job_type[2+:2] == MDT_JOB_TPL, job_type[0+:2] == MDT_JOB_TPL}));

  c_tpl_job_mask_change :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      |(job_start & tpl_new_mask & {job_type[2+:2] == MDT_JOB_TPL, job_type[0+:2] == MDT_JOB_TPL}));

  c_tpl_job_after_load :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      |(job_start & tpl_after_load & {job_type[2+:2] == MDT_JOB_TPL, job_type[0+:2] == MDT_JOB_TPL}));

  // --------------------------------------------------------------------------
  // Channel summary of lane 0
  // --------------------------------------------------------------------------
  logic [MDT_SNAP_W-1:0] pil_snap;

  assign pil_snap = sch_snap[pil_info[MDT_PINFO_SNAP]*MDT_SNAP_W+:MDT_SNAP_W];

  c_dead_bins :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pil_info_valid && pil_info[MDT_PINFO_DEAD]);

  c_first_segment_used_auto :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      pil_info_valid && pil_info[MDT_PINFO_DSEG_LSB+:12] == 12'd0
      && pil_snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED] && pil_snap[MDT_CFG_AUTO]);

  // --------------------------------------------------------------------------
  // Ring
  // --------------------------------------------------------------------------
  logic [15:0] head_prev;
  logic cfg_wr_prev;
  logic [16:0] issue_ptr;
  logic [16:0] burst_slot;
  logic [16:0] burst_end;
  logic [16:0] ring_used;
  logic [3:0] out_count;
  logic aw_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign burst_slot = 17'((m_axi_awaddr - reg_ring_base) >> 4);
  assign burst_end = burst_slot + 17'((m_axi_awlen + 8'd1) >> 1);
  assign ring_used = issue_ptr >= 17'(reg_ring_tail) ? issue_ptr - 17'(reg_ring_tail)
      : issue_ptr + 17'(reg_ring_size) - 17'(reg_ring_tail);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      head_prev   <= '0;
      cfg_wr_prev <= 1'b0;
      issue_ptr   <= '0;
      out_count   <= '0;
    end else begin
      head_prev   <= wr_ring_head;
      cfg_wr_prev <= reg_ring_cfg_wr;
      if (reg_ring_cfg_wr) issue_ptr <= '0;
      else if (aw_fire)
        issue_ptr <= burst_end >= 17'(reg_ring_size) ? burst_end - 17'(reg_ring_size) : burst_end;
      out_count <= out_count + 4'(aw_fire) - 4'(b_fire);
    end
  end

  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      wr_ring_head < head_prev && !reg_ring_cfg_wr && !cfg_wr_prev);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      reg_ring_size > 16'd1 && ring_used == 17'(reg_ring_size) - 17'd1);

  c_axi_error_response :
  cover property (@(posedge clk) disable iff (!rst_sync_n) b_fire && m_axi_bresp != 2'b00);

  c_axi_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n) m_axi_awvalid && !m_axi_awready);

  c_axi_w_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n) m_axi_wvalid && !m_axi_wready);

  c_axi_response_behind :
  cover property (@(posedge clk) disable iff (!rst_sync_n) b_fire && out_count > 4'd1);

  // --------------------------------------------------------------------------
  // APB error responses
  // --------------------------------------------------------------------------
  logic apb_done;
  logic apb_err;
  logic [11:0] word_addr;
  logic addr_defined;
  logic addr_read_only;
  logic addr_ring_cfg;
  logic load_tpl_busy;
  logic ring_busy;
  logic scan_setup;

  assign apb_done  = psel && penable && pready;
  assign apb_err   = apb_done && pslverr;
  assign word_addr = {paddr[11:2], 2'b00};

  always_comb begin
    addr_defined   = 1'b0;
    addr_read_only = 1'b0;
    case (word_addr)
      MDT_ADDR_ID, MDT_ADDR_STATUS, MDT_ADDR_RING_HEAD, MDT_ADDR_STAT_DROP, MDT_ADDR_STAT_STALL,
      MDT_ADDR_STAT_SAT, MDT_ADDR_STAT_FRAMES, MDT_ADDR_STAT_RDROP, MDT_ADDR_STAT_AXIERR,
      MDT_ADDR_STAT_TMO: begin
        addr_defined   = 1'b1;
        addr_read_only = 1'b1;
      end
      MDT_ADDR_CMD, MDT_ADDR_IRQ_STATUS, MDT_ADDR_IRQ_ENABLE, MDT_ADDR_CFG_LOCK, MDT_ADDR_CFG_MODE,
      MDT_ADDR_CFG_BINS, MDT_ADDR_CFG_BINW, MDT_ADDR_CFG_GATE, MDT_ADDR_CFG_SHOTS,
      MDT_ADDR_CFG_PERIOD, MDT_ADDR_CFG_TDC_LAT, MDT_ADDR_CFG_CH_EN, MDT_ADDR_CFG_SEED,
      MDT_ADDR_CFG_SFWD, MDT_ADDR_CFG_SINV, MDT_ADDR_CFG_XSHIFT, MDT_ADDR_CFG_FSHIFT,
      MDT_ADDR_CFG_PK_K, MDT_ADDR_CFG_PK_SEP, MDT_ADDR_CFG_PK_MIN, MDT_ADDR_RING_BASE,
      MDT_ADDR_RING_SIZE, MDT_ADDR_RING_TAIL, MDT_ADDR_TPL_DATA, MDT_ADDR_TPL_INDEX:
      addr_defined = 1'b1;
      default: begin
        if (word_addr >= MDT_ADDR_FIR_COEF && word_addr < MDT_ADDR_FIR_COEF + 12'h040)
          addr_defined = 1'b1;
        if (word_addr >= MDT_ADDR_CH_RATE && word_addr < MDT_ADDR_CH_OOG + 12'h040) begin
          addr_defined   = 1'b1;
          addr_read_only = 1'b1;
        end
      end
    endcase
  end

  // reg_tpl_scan also rises with the LOAD_TPL access itself, so the scan
  // is sampled in the setup phase
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) scan_setup <= 1'b0;
    else if (psel && !penable) scan_setup <= reg_tpl_scan;
  end

  assign addr_ring_cfg = word_addr == MDT_ADDR_RING_BASE || word_addr == MDT_ADDR_RING_SIZE;
  assign load_tpl_busy = word_addr == MDT_ADDR_CMD && pstrb[0] && pwdata[MDT_CMD_LOAD_TPL]
      && (sch_tpl_job || scan_setup);
  assign ring_busy = addr_ring_cfg && pstrb != 4'd0 && (sch_running || sch_busy || wr_busy);

  c_apb_err_undefined :
  cover property (@(posedge clk) disable iff (!rst_sync_n) apb_err && paddr[1:0] == 2'd0 && !addr_defined);

  c_apb_err_read_only :
  cover property (@(posedge clk) disable iff (!rst_sync_n) apb_err && pwrite && addr_read_only);

  c_apb_err_illegal_value :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      apb_err && pwrite && addr_defined && !addr_read_only && !load_tpl_busy && !ring_busy);

  c_apb_err_load_tpl_scan :
  cover property (@(posedge clk) disable iff (!rst_sync_n) apb_err && pwrite && load_tpl_busy && scan_setup);

  c_apb_err_load_tpl_job :
  cover property (@(posedge clk) disable iff (!rst_sync_n) apb_err && pwrite && load_tpl_busy && sch_tpl_job);

  c_apb_err_ring_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n) apb_err && pwrite && ring_busy);

  // --------------------------------------------------------------------------
  // Settings, commands and reset
  // --------------------------------------------------------------------------
  logic [3:0] since_reset;
  logic busy_before = 1'b0;
  logic cfg_write;


  // Sampled without reset so that the cycle of the reset edge still sees
  // the traffic before it
  always_ff @(posedge clk) busy_before <= rst_sync_n && sch_busy;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) since_reset <= '0;
    else if (since_reset != 4'hF) since_reset <= since_reset + 4'd1;
  end

  assign cfg_write = apb_done && pwrite && !pslverr && pstrb != 4'd0
      && word_addr >= MDT_ADDR_CFG_MODE && word_addr < MDT_ADDR_FIR_COEF + 12'h040;

  c_reset_mid_traffic :
  cover property (@(posedge clk) !rst_n && busy_before);

  c_apb_after_reset :
  cover property (@(posedge clk) disable iff (!rst_sync_n) psel && since_reset < 4'd2);

  c_cfg_write_in_frame :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cfg_write && seq_acq);

  c_frame_under_lock :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_frame_start && reg_cfg_lock);

  c_stop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_sync_n) reg_stop && sch_busy);

  c_admission_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_stall);

  c_stat_sat :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |hst_sat_inc);

  // --------------------------------------------------------------------------
  // TDC events against the acquiring frame's gate
  // --------------------------------------------------------------------------
  logic [NC-1:0] ev_bin0;
  logic [NC-1:0] ev_bin_last;
  logic [NC-1:0] ev_before_gate;
  logic [NC-1:0] ev_after_gate;
  logic [NC-1:0] ev_early;
  logic [NC-1:0] ev_burst4;

  genvar chan;
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_chan
      logic [15:0] stamp;
      logic [15:0] stamp_prev;
      logic [2:0] run;
      logic shot_seen;
      logic live;
      logic pop;
      logic [10:0] bin;

      assign stamp = tdc_time[chan*16+:16];
      assign live = seq_acq && acq_chen[chan] && tdc_valid[chan];
      assign pop = tdc_hst_valid[chan] && hst_tdc_pop[chan];
      assign bin = tdc_hst_data[chan*12+:11];

      assign ev_bin0[chan] = pop && bin == 11'd0;
      assign ev_bin_last[chan] = pop && 12'(bin) == acq_bins - 12'd1;
      assign ev_before_gate[chan] = live && acq_gate != 16'd0 && stamp == acq_gate - 16'd1;
      assign ev_after_gate[chan] = live && 20'(stamp) == 20'(acq_gate) + acq_span;
      assign ev_early[chan] = live && acq_first && !shot_seen && stamp < acq_gate;
      assign ev_burst4[chan] = live && run == 3'd3 && stamp == stamp_prev;

      always_ff @(posedge clk or negedge rst_sync_n) begin
        if (!rst_sync_n) begin
          stamp_prev <= '0;
          run        <= '0;
          shot_seen  <= 1'b0;
        end else begin
          stamp_prev <= stamp;
          if (!tdc_valid[chan]) run <= '0;
          else if (run != 3'd0 && stamp == stamp_prev) run <= run == 3'd7 ? run : run + 3'd1;
          else run <= 3'd1;
          if (seq_fire) shot_seen <= 1'b0;
          else if (tdc_valid[chan]) shot_seen <= 1'b1;
        end
      end
    end
  endgenerate

  c_event_bin0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |ev_bin0);

  c_event_last_bin :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |ev_bin_last);

  c_event_before_gate :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |ev_before_gate);

  c_event_after_gate :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |ev_after_gate);

  c_event_early_shot :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |ev_early);

  c_event_burst4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |ev_burst4);

endmodule

bind mdt_top mdt_top_cov #(
    .NC(NUM_CHANNELS),
    .NL(NUM_LANES)
) u_mdt_top_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .rst_sync_n      (rst_sync_n),
    .tdc_valid       (tdc_valid),
    .tdc_time        (tdc_time),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pready          (pready),
    .pslverr         (pslverr),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_bresp     (m_axi_bresp),
    .irq             (irq),
    .reg_cfg_lock    (reg_cfg_lock),
    .reg_stop        (reg_stop),
    .reg_tpl_load    (reg_tpl_load),
    .reg_tpl_scan    (reg_tpl_scan),
    .reg_ring_base   (reg_ring_base),
    .reg_ring_size   (reg_ring_size),
    .reg_ring_tail   (reg_ring_tail),
    .reg_ring_cfg_wr (reg_ring_cfg_wr),
    .seq_acq         (seq_acq),
    .seq_fire        (seq_fire),
    .seq_frame_start (seq_frame_start),
    .seq_shot_timeout(seq_shot_timeout),
    .seq_stall       (seq_stall),
    .tdc_hst_valid   (tdc_hst_valid),
    .tdc_hst_data    (tdc_hst_data),
    .hst_tdc_pop     (hst_tdc_pop),
    .tdc_drop        (tdc_drop),
    .hst_sat_inc     (hst_sat_inc),
    .sch_acq_snap    (sch_acq_snap),
    .sch_snap        (sch_snap),
    .sch_tpl_job     (sch_tpl_job),
    .sch_lane_valid  (sch_lane_valid),
    .sch_lane_sb     (sch_lane_sb),
    .sch_running     (sch_running),
    .sch_busy        (sch_busy),
    .sch_buf_state   (sch_buf_state),
    .sch_no_template (sch_no_template),
    .pil_info_valid  (g_lane[0].u_lane.pil_info_valid),
    .pil_info        (g_lane[0].u_lane.pil_info),
    .wr_busy         (wr_busy),
    .wr_ring_head    (wr_ring_head),
    .wr_frame_done   (wr_frame_done),
    .wr_rec_drop     (wr_rec_drop),
    .wr_axi_err      (wr_axi_err)
);
