// ============================================================================
// mdt_reg.v : APB4 register file, template buffers and interrupt
// ============================================================================

module mdt_reg (
    clk,
    rst_n,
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
    reg_cfg,
    reg_cfg_lock,
    reg_run,
    reg_stop,
    reg_clr_stat,
    reg_tpl_load,
    reg_tpl_valid,
    reg_tpl_rd_data,
    reg_seed,
    reg_ring_base,
    reg_ring_size,
    reg_ring_tail,
    reg_ring_cfg_wr,
    sch_tpl_rd_en,
    sch_tpl_rd_addr,
    sch_tpl_job,
    sch_running,
    sch_busy,
    sch_buf_state,
    sch_no_template,
    reg_tpl_scan,
    reg_tpl_tmax,
    reg_tpl_tsum,
    hst_sweep_busy,
    hst_sat_inc,
    tdc_drop,
    tdc_rate,
    seq_stall,
    seq_shot_timeout,
    wr_frame_done,
    wr_rec_drop,
    wr_axi_err,
    wr_busy,
    wr_ring_head,
    irq
);

  `include "mdt_defs.vh"

  parameter NUM_CHANNELS = 16;
  parameter NUM_LANES = 2;
  parameter MAX_BINS = 2048;

  localparam NC = NUM_CHANNELS;
  localparam NL = NUM_LANES;

  // --------------------------------------------------------------------------
  // Write targets
  // --------------------------------------------------------------------------
  localparam SEL_CMD = 0;
  localparam SEL_IRQ_STATUS = 1;
  localparam SEL_IRQ_ENABLE = 2;
  localparam SEL_LOCK = 3;
  localparam SEL_MODE = 4;
  localparam SEL_BINS = 5;
  localparam SEL_BINW = 6;
  localparam SEL_GATE = 7;
  localparam SEL_SHOTS = 8;
  localparam SEL_PERIOD = 9;
  localparam SEL_LAT = 10;
  localparam SEL_CHEN = 11;
  localparam SEL_SEED = 12;
  localparam SEL_SFWD = 13;
  localparam SEL_SINV = 14;
  localparam SEL_XSHIFT = 15;
  localparam SEL_FSHIFT = 16;
  localparam SEL_PKK = 17;
  localparam SEL_PKSEP = 18;
  localparam SEL_COEF = 19;
  localparam SEL_RING_BASE = 20;
  localparam SEL_RING_SIZE = 21;
  localparam SEL_RING_TAIL = 22;
  localparam SEL_TPL_DATA = 23;
  localparam SEL_TPL_INDEX = 24;
  localparam SEL_PKMIN = 25;
  localparam SEL_W = 26;

  localparam STAT_NUM = 7;
  localparam STAT_W = 32;

  localparam [MDT_COEF_W-1:0] RST_COEF = {MDT_COEF_W{1'b0}};
  localparam [31:0] BINS_MIN = 32'd256;

  // A reduced build resets CFG_BINS to its largest legal size, MAX_BINS
  localparam [MDT_SIZE_W-1:0] RST_SIZE = (MAX_BINS >= 2048) ? MDT_SIZE_2048
      : (MAX_BINS >= 1024) ? MDT_SIZE_1024 : (MAX_BINS >= 512) ? MDT_SIZE_512 : MDT_SIZE_256;
  localparam [31:0] RING_SIZE_MIN = 32'd2;
  localparam [31:0] PKSEP_MAX = {{(32 - MDT_PKSEP_W) {1'b0}}, MDT_PKSEP_MAX};

  // Largest CFG_TDC_LAT whose gate end, at most CFG_TDC_LAT + 840 cycles
  // after the fire, stays inside the 1,024-cycle shot timeout
  localparam [31:0] LAT_MAX = 32'd184;

  localparam RATE_CNT_W = 16;
  localparam [4:0] NC_WORDS = NC;
  localparam SCAN_CNT_W = MDT_TPL_AW + 1;
  localparam [SCAN_CNT_W-1:0] SCAN_END = MDT_TPL_LEN;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire reg_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(reg_rst_n)
  );

  input wire [11:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  output wire [MDT_CFG_W-1:0] reg_cfg;
  output wire reg_cfg_lock;
  output reg reg_run;
  output reg reg_stop;
  output reg reg_clr_stat;
  output reg reg_tpl_load;
  output wire reg_tpl_valid;
  output wire [MDT_TPL_W-1:0] reg_tpl_rd_data;
  output wire [MDT_SEED_W-1:0] reg_seed;
  output wire [31:0] reg_ring_base;
  output wire [MDT_RING_W-1:0] reg_ring_size;
  output wire [MDT_RING_W-1:0] reg_ring_tail;
  output reg reg_ring_cfg_wr;

  input wire sch_tpl_rd_en;
  input wire [MDT_TPL_AW-1:0] sch_tpl_rd_addr;
  input wire sch_tpl_job;
  input wire sch_running;
  input wire sch_busy;
  input wire [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
  input wire sch_no_template;
  output wire reg_tpl_scan;
  output reg [MDT_TMAX_W-1:0] reg_tpl_tmax;
  output reg [MDT_TSUM_W-1:0] reg_tpl_tsum;
  input wire hst_sweep_busy;
  input wire [NL-1:0] hst_sat_inc;
  input wire [NC-1:0] tdc_drop;
  input wire [NC*MDT_RATE_W-1:0] tdc_rate;
  input wire seq_stall;
  input wire seq_shot_timeout;
  input wire wr_frame_done;
  input wire wr_rec_drop;
  input wire wr_axi_err;
  input wire wr_busy;
  input wire [MDT_RING_W-1:0] wr_ring_head;
  output reg irq;

  // --------------------------------------------------------------------------
  // Register state
  // --------------------------------------------------------------------------
  reg [MDT_MODE_W-1:0] reg_cfg_mode;
  reg [MDT_SIZE_W-1:0] reg_cfg_size;
  reg [MDT_BINW_W-1:0] reg_cfg_binw;
  reg [MDT_GATE_W-1:0] reg_cfg_gate;
  reg [MDT_SHOTS_W-1:0] reg_cfg_shots;
  reg [MDT_PERIOD_W-1:0] reg_cfg_period;
  reg [MDT_LAT_W-1:0] reg_cfg_lat;
  reg [NC-1:0] reg_cfg_chen;
  reg [MDT_SEED_W-1:0] reg_cfg_seed;
  reg [MDT_SCALE_W-1:0] reg_cfg_sfwd;
  reg reg_cfg_auto;
  reg [MDT_SCALE_W-1:0] reg_cfg_sinv;
  reg [MDT_XSHIFT_W-1:0] reg_cfg_xshift;
  reg [MDT_FSHIFT_W-1:0] reg_cfg_fshift;
  reg [MDT_PKK_W-1:0] reg_cfg_pkk;
  reg [MDT_PKSEP_W-1:0] reg_cfg_pksep;
  reg [MDT_PKMIN_W-1:0] reg_cfg_pkmin;
  reg [MDT_TAPS*MDT_COEF_W-1:0] reg_cfg_coef;
  reg reg_lock;
  reg [MDT_IRQ_W-1:0] reg_irq_enable;
  reg [MDT_IRQ_W-1:0] reg_irq_status;
  reg [31:0] reg_base;
  reg [MDT_RING_W-1:0] reg_size;
  reg [MDT_RING_W-1:0] reg_tail;
  reg [MDT_TPL_AW-1:0] reg_tpl_index;
  reg reg_tpl_commit_sel;
  reg reg_tpl_valid_bit;
  reg reg_scan_busy;

  wire [STAT_NUM*STAT_W-1:0] reg_stat_value;
  wire [STAT_NUM*STAT_W-1:0] reg_stat_snap;

  // --------------------------------------------------------------------------
  // APB phases
  // --------------------------------------------------------------------------
  reg reg_ready;
  reg [31:0] reg_rdata_s1;
  reg reg_write_s1;
  reg reg_err_s1;
  reg [SEL_W-1:0] reg_sel_s1;
  reg [31:0] reg_wval_s1;
  reg [3:0] reg_coef_idx_s1;
  reg reg_tpl_strb_ok_s1;
  reg reg_load_setup_s1;
  reg reg_legal;

  // The decode of a transfer is registered in its setup phase (and in a
  // wait cycle) because PADDR, PWRITE, PWDATA and PSTRB are stable from
  // setup to completion. The legality of the captured value and the busy
  // checks are left for the access phase.
  wire reg_capture = psel && (!penable || !reg_ready);
  wire reg_access = psel && penable && reg_ready;

  // The writer's busy flag is decoded from several of its flops, so it is
  // taken from the cycle before the access phase to keep it off the path to
  // pslverr. The scheduler's flags come straight from its flops and are
  // used live.
  reg reg_wr_busy_s1;
  wire reg_busy_ring = sch_running || sch_busy || reg_wr_busy_s1;
  wire reg_tpl_busy = sch_tpl_job || reg_scan_busy;
  wire reg_err_live = (reg_sel_s1[SEL_CMD] && reg_wval_s1[MDT_CMD_LOAD_TPL] && reg_tpl_busy)
      || ((reg_sel_s1[SEL_RING_BASE] || reg_sel_s1[SEL_RING_SIZE]) && reg_busy_ring);
  wire reg_err = reg_err_s1 || (reg_write_s1 && (!reg_legal || reg_err_live));
  wire reg_commit = reg_access && reg_write_s1 && !reg_err;

  assign pready  = reg_ready;
  assign pslverr = reg_access && reg_err;
  assign prdata  = reg_rdata_s1;

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_ready <= 1'b0;
      reg_wr_busy_s1 <= 1'b0;
    end else begin
      reg_ready <= 1'b1;
      reg_wr_busy_s1 <= wr_busy;
    end
  end

  // --------------------------------------------------------------------------
  // Read mux and write decode
  // --------------------------------------------------------------------------
  wire [31:0] reg_bmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] reg_wmasked = pwdata & reg_bmask;
  wire [ 3:0] reg_word = paddr[5:2];
  wire [ 2:0] reg_stat_idx = paddr[4:2];

  // RUN taken during the sweep, until the scheduler runs. It covers the edge
  // on which the sweep has ended and the scheduler has not yet started.
  reg reg_run_held;

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) reg_run_held <= 1'b0;
    else if (reg_stop || sch_running) reg_run_held <= 1'b0;
    else if (reg_run && hst_sweep_busy) reg_run_held <= 1'b1;
  end

  wire [31:0] reg_status_word;
  assign reg_status_word = {
    17'd0,
    sch_buf_state[MDT_BUF_STATE_W+:MDT_BUF_STATE_W],
    1'b0,
    sch_buf_state[0+:MDT_BUF_STATE_W],
    3'd0,
    sch_busy || wr_busy,
    reg_tpl_busy,
    reg_tpl_valid_bit,
    hst_sweep_busy,
    // RUNNING as the scheduler holds it after the next edge, seen right after RUN or STOP
    (sch_running && !reg_stop) || ((reg_run || reg_run_held) && !hst_sweep_busy && !reg_stop)
  };

  reg [31:0] dec_rdata;
  reg dec_defined;
  reg dec_read_only;
  reg [SEL_W-1:0] dec_sel;
  reg [31:0] dec_merged;
  reg [31:0] dec_wval;
  reg [MDT_COEF_W-1:0] dec_coef;

  always @* begin
    dec_rdata = 32'd0;
    dec_defined = 1'b1;
    dec_read_only = 1'b0;
    dec_sel = {SEL_W{1'b0}};
    dec_coef = reg_cfg_coef[reg_word*MDT_COEF_W+:MDT_COEF_W];

    if (paddr[1:0] != 2'b00) begin
      dec_defined = 1'b0;
    end else if (paddr[11:6] == MDT_ADDR_FIR_COEF[11:6]) begin
      dec_sel[SEL_COEF] = 1'b1;
      dec_rdata = {{(32 - MDT_COEF_W) {dec_coef[MDT_COEF_W-1]}}, dec_coef};
    end else if (paddr[11:6] == MDT_ADDR_CH_RATE[11:6]) begin
      dec_read_only = 1'b1;
      dec_defined   = ({1'b0, reg_word} < NC_WORDS);
      if ({1'b0, reg_word} < NC_WORDS) begin
        dec_rdata = tdc_rate[reg_word*MDT_RATE_W+:2*RATE_CNT_W];
      end
    end else if (paddr[11:6] == MDT_ADDR_CH_OOG[11:6]) begin
      dec_read_only = 1'b1;
      dec_defined   = ({1'b0, reg_word} < NC_WORDS);
      if ({1'b0, reg_word} < NC_WORDS) begin
        dec_rdata = {16'd0, tdc_rate[reg_word*MDT_RATE_W+2*RATE_CNT_W+:RATE_CNT_W]};
      end
    end else if (paddr[11:5] == MDT_ADDR_STAT_DROP[11:5]) begin
      dec_read_only = 1'b1;
      dec_defined   = (reg_stat_idx < STAT_NUM);
      if (reg_stat_idx < STAT_NUM) begin
        dec_rdata = reg_stat_value[reg_stat_idx*STAT_W+:STAT_W];
      end
    end else if (paddr[11:5] == MDT_ADDR_SNAP_DROP[11:5]) begin
      dec_read_only = 1'b1;
      dec_defined   = (reg_stat_idx < STAT_NUM);
      if (reg_stat_idx < STAT_NUM) begin
        dec_rdata = reg_stat_snap[reg_stat_idx*STAT_W+:STAT_W];
      end
    end else begin
      case (paddr)
        MDT_ADDR_ID: begin
          dec_read_only = 1'b1;
          dec_rdata = MDT_ID_VALUE;
        end
        MDT_ADDR_CMD: dec_sel[SEL_CMD] = 1'b1;
        MDT_ADDR_STATUS: begin
          dec_read_only = 1'b1;
          dec_rdata = reg_status_word;
        end
        MDT_ADDR_IRQ_STATUS: begin
          dec_sel[SEL_IRQ_STATUS] = 1'b1;
          dec_rdata = {{(32 - MDT_IRQ_W) {1'b0}}, reg_irq_status};
        end
        MDT_ADDR_IRQ_ENABLE: begin
          dec_sel[SEL_IRQ_ENABLE] = 1'b1;
          dec_rdata = {{(32 - MDT_IRQ_W) {1'b0}}, reg_irq_enable};
        end
        MDT_ADDR_CFG_LOCK: begin
          dec_sel[SEL_LOCK] = 1'b1;
          dec_rdata = {31'd0, reg_lock};
        end
        MDT_ADDR_CFG_MODE: begin
          dec_sel[SEL_MODE] = 1'b1;
          dec_rdata = {{(32 - MDT_MODE_W) {1'b0}}, reg_cfg_mode};
        end
        MDT_ADDR_CFG_BINS: begin
          dec_sel[SEL_BINS] = 1'b1;
          dec_rdata = BINS_MIN << reg_cfg_size;
        end
        MDT_ADDR_CFG_BINW: begin
          dec_sel[SEL_BINW] = 1'b1;
          dec_rdata = 32'd1 << reg_cfg_binw;
        end
        MDT_ADDR_CFG_GATE: begin
          dec_sel[SEL_GATE] = 1'b1;
          dec_rdata = {{(32 - MDT_GATE_W) {1'b0}}, reg_cfg_gate};
        end
        MDT_ADDR_CFG_SHOTS: begin
          dec_sel[SEL_SHOTS] = 1'b1;
          dec_rdata = {{(32 - MDT_SHOTS_W) {1'b0}}, reg_cfg_shots};
        end
        MDT_ADDR_CFG_PERIOD: begin
          dec_sel[SEL_PERIOD] = 1'b1;
          dec_rdata = {{(32 - MDT_PERIOD_W) {1'b0}}, reg_cfg_period};
        end
        MDT_ADDR_CFG_TDC_LAT: begin
          dec_sel[SEL_LAT] = 1'b1;
          dec_rdata = {{(32 - MDT_LAT_W) {1'b0}}, reg_cfg_lat};
        end
        MDT_ADDR_CFG_CH_EN: begin
          dec_sel[SEL_CHEN] = 1'b1;
          dec_rdata = {{(32 - NC) {1'b0}}, reg_cfg_chen};
        end
        MDT_ADDR_CFG_SEED: begin
          dec_sel[SEL_SEED] = 1'b1;
          dec_rdata = {{(32 - MDT_SEED_W) {1'b0}}, reg_cfg_seed};
        end
        MDT_ADDR_CFG_SFWD: begin
          dec_sel[SEL_SFWD] = 1'b1;
          dec_rdata = {{(31 - MDT_SCALE_W) {1'b0}}, reg_cfg_auto, reg_cfg_sfwd};
        end
        MDT_ADDR_CFG_SINV: begin
          dec_sel[SEL_SINV] = 1'b1;
          dec_rdata = {{(32 - MDT_SCALE_W) {1'b0}}, reg_cfg_sinv};
        end
        MDT_ADDR_CFG_XSHIFT: begin
          dec_sel[SEL_XSHIFT] = 1'b1;
          dec_rdata = {{(32 - MDT_XSHIFT_W) {1'b0}}, reg_cfg_xshift};
        end
        MDT_ADDR_CFG_FSHIFT: begin
          dec_sel[SEL_FSHIFT] = 1'b1;
          dec_rdata = {{(32 - MDT_FSHIFT_W) {1'b0}}, reg_cfg_fshift};
        end
        MDT_ADDR_CFG_PK_K: begin
          dec_sel[SEL_PKK] = 1'b1;
          dec_rdata = {{(32 - MDT_PKK_W) {1'b0}}, reg_cfg_pkk};
        end
        MDT_ADDR_CFG_PK_SEP: begin
          dec_sel[SEL_PKSEP] = 1'b1;
          dec_rdata = {{(32 - MDT_PKSEP_W) {1'b0}}, reg_cfg_pksep};
        end
        MDT_ADDR_CFG_PK_MIN: begin
          dec_sel[SEL_PKMIN] = 1'b1;
          dec_rdata = {{(32 - MDT_PKMIN_W) {1'b0}}, reg_cfg_pkmin};
        end
        MDT_ADDR_RING_BASE: begin
          dec_sel[SEL_RING_BASE] = 1'b1;
          dec_rdata = reg_base;
        end
        MDT_ADDR_RING_SIZE: begin
          dec_sel[SEL_RING_SIZE] = 1'b1;
          dec_rdata = {{(32 - MDT_RING_W) {1'b0}}, reg_size};
        end
        // mdt_wr clears the head at the edge after reg_ring_cfg_wr, so a
        // read in the pulse cycle returns the cleared value itself
        MDT_ADDR_RING_HEAD: begin
          dec_read_only = 1'b1;
          if (!reg_ring_cfg_wr) dec_rdata = {{(32 - MDT_RING_W) {1'b0}}, wr_ring_head};
        end
        MDT_ADDR_RING_TAIL: begin
          dec_sel[SEL_RING_TAIL] = 1'b1;
          dec_rdata = {{(32 - MDT_RING_W) {1'b0}}, reg_tail};
        end
        MDT_ADDR_TPL_DATA: dec_sel[SEL_TPL_DATA] = 1'b1;
        MDT_ADDR_TPL_INDEX: begin
          dec_sel[SEL_TPL_INDEX] = 1'b1;
          dec_rdata = {{(32 - MDT_TPL_AW) {1'b0}}, reg_tpl_index};
        end
        default: dec_defined = 1'b0;
      endcase
    end
  end

  // Value the register would take
  always @* begin
    dec_merged = (dec_rdata & ~reg_bmask) | reg_wmasked;
    dec_wval   = dec_merged;
    if (dec_sel[SEL_CMD] || dec_sel[SEL_IRQ_STATUS] || dec_sel[SEL_TPL_DATA])
      dec_wval = reg_wmasked;
  end

  // A write with PSTRB = 0 is captured as no write, so it changes nothing
  // and fails neither the legality nor the busy checks. Read-only and
  // undefined offsets still answer PSLVERR.
  wire reg_write_any = pwrite && (pstrb != 4'b0000);

  // Setup-phase capture
  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_rdata_s1 <= 32'd0;
      reg_write_s1 <= 1'b0;
      reg_err_s1 <= 1'b0;
      reg_sel_s1 <= {SEL_W{1'b0}};
      reg_wval_s1 <= 32'd0;
      reg_coef_idx_s1 <= 4'd0;
      reg_tpl_strb_ok_s1 <= 1'b0;
    end else if (reg_capture) begin
      reg_rdata_s1 <= pwrite ? 32'd0 : dec_rdata;
      reg_write_s1 <= reg_write_any;
      reg_err_s1 <= !dec_defined || (pwrite && dec_read_only);
      reg_sel_s1 <= reg_write_any ? dec_sel : {SEL_W{1'b0}};
      reg_wval_s1 <= dec_wval;
      reg_coef_idx_s1 <= reg_word;
      reg_tpl_strb_ok_s1 <= (pstrb[1:0] == 2'b11);
    end
  end

  // Legality of the captured value, decided from flops so that the paths
  // from the APB inputs end at the decode
  always @* begin
    reg_legal = 1'b1;

    if (reg_sel_s1[SEL_CMD]) begin
      reg_legal = (reg_wval_s1[31:4] == 28'd0)
          && !(reg_wval_s1[MDT_CMD_RUN] && reg_wval_s1[MDT_CMD_STOP]);
    end
    if (reg_sel_s1[SEL_IRQ_STATUS]) begin
      reg_legal = (reg_wval_s1[31:MDT_IRQ_W] == {(32 - MDT_IRQ_W) {1'b0}});
    end
    // A sample may be zero- or sign-extended and needs both low bytes
    if (reg_sel_s1[SEL_TPL_DATA]) begin
      reg_legal = ((reg_wval_s1[31:MDT_TPL_W] == {(32 - MDT_TPL_W) {1'b0}})
          || (reg_wval_s1[31:MDT_TPL_W-1] == {(33 - MDT_TPL_W) {1'b1}}))
          && reg_tpl_strb_ok_s1;
    end
    if (reg_sel_s1[SEL_IRQ_ENABLE]) begin
      reg_legal = (reg_wval_s1[31:MDT_IRQ_W] == {(32 - MDT_IRQ_W) {1'b0}});
    end
    if (reg_sel_s1[SEL_LOCK]) reg_legal = (reg_wval_s1[31:1] == 31'd0);
    if (reg_sel_s1[SEL_MODE])
      reg_legal = (reg_wval_s1[31:MDT_MODE_W] == {(32 - MDT_MODE_W) {1'b0}});
    if (reg_sel_s1[SEL_BINS]) begin
      reg_legal = (reg_wval_s1 == 32'd256) || ((MAX_BINS >= 512) && (reg_wval_s1 == 32'd512))
          || ((MAX_BINS >= 1024) && (reg_wval_s1 == 32'd1024))
          || ((MAX_BINS >= 2048) && (reg_wval_s1 == 32'd2048));
    end
    if (reg_sel_s1[SEL_BINW]) begin
      reg_legal = (reg_wval_s1 == 32'd1) || (reg_wval_s1 == 32'd2)
          || (reg_wval_s1 == 32'd4) || (reg_wval_s1 == 32'd8);
    end
    if (reg_sel_s1[SEL_GATE])
      reg_legal = (reg_wval_s1[31:MDT_GATE_W] == {(32 - MDT_GATE_W) {1'b0}});
    if (reg_sel_s1[SEL_SHOTS]) begin
      reg_legal = (reg_wval_s1[31:MDT_SHOTS_W] == {(32 - MDT_SHOTS_W) {1'b0}})
          && (reg_wval_s1[MDT_SHOTS_W-1:0] != {MDT_SHOTS_W{1'b0}});
    end
    if (reg_sel_s1[SEL_PERIOD]) begin
      reg_legal = (reg_wval_s1[31:MDT_PERIOD_W] == {(32 - MDT_PERIOD_W) {1'b0}})
          && (reg_wval_s1[MDT_PERIOD_W-1:0] >= MDT_PERIOD_MIN);
    end
    if (reg_sel_s1[SEL_LAT]) reg_legal = (reg_wval_s1 <= LAT_MAX);
    if (reg_sel_s1[SEL_CHEN]) begin
      reg_legal = (reg_wval_s1[31:NC] == {(32 - NC) {1'b0}}) && (reg_wval_s1[NC-1:0] != {NC{1'b0}});
    end
    if (reg_sel_s1[SEL_SEED]) begin
      reg_legal = (reg_wval_s1[31:MDT_SEED_W] == {(32 - MDT_SEED_W) {1'b0}})
          && (reg_wval_s1[MDT_SEED_W-1:0] != {MDT_SEED_W{1'b0}});
    end
    if (reg_sel_s1[SEL_SFWD]) begin
      reg_legal = (reg_wval_s1[31:MDT_SFWD_AUTO_BIT+1] == {(31 - MDT_SFWD_AUTO_BIT) {1'b0}});
    end
    if (reg_sel_s1[SEL_SINV]) begin
      reg_legal = (reg_wval_s1[31:MDT_SCALE_W] == {(32 - MDT_SCALE_W) {1'b0}});
    end
    if (reg_sel_s1[SEL_XSHIFT]) begin
      reg_legal = (reg_wval_s1[31:MDT_XSHIFT_W] == {(32 - MDT_XSHIFT_W) {1'b0}});
    end
    if (reg_sel_s1[SEL_FSHIFT]) begin
      reg_legal = (reg_wval_s1[31:MDT_FSHIFT_W] == {(32 - MDT_FSHIFT_W) {1'b0}});
    end
    if (reg_sel_s1[SEL_PKK]) reg_legal = (reg_wval_s1[31:MDT_PKK_W] == {(32 - MDT_PKK_W) {1'b0}});
    if (reg_sel_s1[SEL_PKSEP]) reg_legal = (reg_wval_s1 != 32'd0) && (reg_wval_s1 <= PKSEP_MAX);
    if (reg_sel_s1[SEL_PKMIN]) begin
      reg_legal = (reg_wval_s1[31:MDT_PKMIN_W] == {(32 - MDT_PKMIN_W) {1'b0}});
    end

    // A coefficient is legal when bits 31:11 are all copies of its sign
    if (reg_sel_s1[SEL_COEF]) begin
      reg_legal = (reg_wval_s1[31:MDT_COEF_W-1] == {(33 - MDT_COEF_W) {1'b0}})
          || (reg_wval_s1[31:MDT_COEF_W-1] == {(33 - MDT_COEF_W) {1'b1}});
    end
    if (reg_sel_s1[SEL_RING_BASE]) reg_legal = (reg_wval_s1[3:0] == 4'd0);
    if (reg_sel_s1[SEL_RING_SIZE]) begin
      reg_legal = (reg_wval_s1[31:MDT_RING_W] == {(32 - MDT_RING_W) {1'b0}})
          && (reg_wval_s1 >= RING_SIZE_MIN);
    end
    if (reg_sel_s1[SEL_RING_TAIL]) begin
      reg_legal = (reg_wval_s1[31:MDT_RING_W] == {(32 - MDT_RING_W) {1'b0}})
          && (reg_wval_s1[MDT_RING_W-1:0] < reg_size);
    end
    if (reg_sel_s1[SEL_TPL_INDEX]) begin
      reg_legal = (reg_wval_s1[31:MDT_TPL_AW] == {(32 - MDT_TPL_AW) {1'b0}});
    end
  end

  // LOAD_TPL write in its setup or wait cycle, so high in its access cycle
  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_load_setup_s1 <= 1'b0;
    end else begin
      reg_load_setup_s1 <= reg_capture && pwrite && dec_sel[SEL_CMD] && reg_wmasked[MDT_CMD_LOAD_TPL];
    end
  end

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  wire [SEL_W-1:0] reg_wr = reg_commit ? reg_sel_s1 : {SEL_W{1'b0}};
  wire [31:0] reg_wv = reg_wval_s1;

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_cfg_mode <= MDT_RST_MODE;
      reg_cfg_size <= RST_SIZE;
      reg_cfg_binw <= MDT_RST_BINW;
      reg_cfg_gate <= MDT_RST_GATE;
      reg_cfg_shots <= MDT_RST_SHOTS;
      reg_cfg_period <= MDT_RST_PERIOD;
      reg_cfg_lat <= MDT_RST_LAT;
      reg_cfg_chen <= MDT_RST_CHEN[NC-1:0];
      reg_cfg_seed <= MDT_RST_SEED;
      reg_cfg_sfwd <= MDT_RST_SFWD;
      reg_cfg_auto <= MDT_RST_AUTO;
      reg_cfg_sinv <= MDT_RST_SINV;
      reg_cfg_xshift <= MDT_RST_XSHIFT;
      reg_cfg_fshift <= MDT_RST_FSHIFT;
      reg_cfg_pkk <= MDT_RST_PKK;
      reg_cfg_pksep <= MDT_RST_PKSEP;
      reg_cfg_pkmin <= MDT_RST_PKMIN;
      reg_cfg_coef <= {MDT_TAPS{RST_COEF}};
      reg_lock <= 1'b0;
      reg_irq_enable <= {MDT_IRQ_W{1'b0}};
    end else begin
      if (reg_wr[SEL_MODE]) reg_cfg_mode <= reg_wv[MDT_MODE_W-1:0];
      if (reg_wr[SEL_BINS]) reg_cfg_size <= {reg_wv[11] | reg_wv[10], reg_wv[11] | reg_wv[9]};
      if (reg_wr[SEL_BINW]) reg_cfg_binw <= {reg_wv[3] | reg_wv[2], reg_wv[3] | reg_wv[1]};
      if (reg_wr[SEL_GATE]) reg_cfg_gate <= reg_wv[MDT_GATE_W-1:0];
      if (reg_wr[SEL_SHOTS]) reg_cfg_shots <= reg_wv[MDT_SHOTS_W-1:0];
      if (reg_wr[SEL_PERIOD]) reg_cfg_period <= reg_wv[MDT_PERIOD_W-1:0];
      if (reg_wr[SEL_LAT]) reg_cfg_lat <= reg_wv[MDT_LAT_W-1:0];
      if (reg_wr[SEL_CHEN]) reg_cfg_chen <= reg_wv[NC-1:0];
      if (reg_wr[SEL_SEED]) reg_cfg_seed <= reg_wv[MDT_SEED_W-1:0];
      if (reg_wr[SEL_SFWD]) begin
        reg_cfg_sfwd <= reg_wv[MDT_SCALE_W-1:0];
        reg_cfg_auto <= reg_wv[MDT_SFWD_AUTO_BIT];
      end
      if (reg_wr[SEL_SINV]) reg_cfg_sinv <= reg_wv[MDT_SCALE_W-1:0];
      if (reg_wr[SEL_XSHIFT]) reg_cfg_xshift <= reg_wv[MDT_XSHIFT_W-1:0];
      if (reg_wr[SEL_FSHIFT]) reg_cfg_fshift <= reg_wv[MDT_FSHIFT_W-1:0];
      if (reg_wr[SEL_PKK]) reg_cfg_pkk <= reg_wv[MDT_PKK_W-1:0];
      if (reg_wr[SEL_PKSEP]) reg_cfg_pksep <= reg_wv[MDT_PKSEP_W-1:0];
      if (reg_wr[SEL_PKMIN]) reg_cfg_pkmin <= reg_wv[MDT_PKMIN_W-1:0];
      if (reg_wr[SEL_COEF]) begin
        reg_cfg_coef[reg_coef_idx_s1*MDT_COEF_W+:MDT_COEF_W] <= reg_wv[MDT_COEF_W-1:0];
      end
      if (reg_wr[SEL_LOCK]) reg_lock <= reg_wv[0];
      if (reg_wr[SEL_IRQ_ENABLE]) reg_irq_enable <= reg_wv[MDT_IRQ_W-1:0];
    end
  end

  assign reg_cfg[MDT_CFG_SIZE_LSB+:MDT_SIZE_W]          = reg_cfg_size;
  assign reg_cfg[MDT_CFG_BINW_LSB+:MDT_BINW_W]          = reg_cfg_binw;
  assign reg_cfg[MDT_CFG_GATE_LSB+:MDT_GATE_W]          = reg_cfg_gate;
  assign reg_cfg[MDT_CFG_MODE_LSB+:MDT_MODE_W]          = reg_cfg_mode;
  assign reg_cfg[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W]        = reg_cfg_shots;
  assign reg_cfg[MDT_CFG_PERIOD_LSB+:MDT_PERIOD_W]      = reg_cfg_period;
  assign reg_cfg[MDT_CFG_LAT_LSB+:MDT_LAT_W]            = reg_cfg_lat;
  assign reg_cfg[MDT_CFG_CHEN_LSB+:16]                  = {{(16 - NC) {1'b0}}, reg_cfg_chen};
  assign reg_cfg[MDT_CFG_SFWD_LSB+:MDT_SCALE_W]         = reg_cfg_sfwd;
  assign reg_cfg[MDT_CFG_SINV_LSB+:MDT_SCALE_W]         = reg_cfg_sinv;
  assign reg_cfg[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W]      = reg_cfg_xshift;
  assign reg_cfg[MDT_CFG_FSHIFT_LSB+:MDT_FSHIFT_W]      = reg_cfg_fshift;
  assign reg_cfg[MDT_CFG_PKK_LSB+:MDT_PKK_W]            = reg_cfg_pkk;
  assign reg_cfg[MDT_CFG_PKSEP_LSB+:MDT_PKSEP_W]        = reg_cfg_pksep;
  assign reg_cfg[MDT_CFG_COEF_LSB+:MDT_TAPS*MDT_COEF_W] = reg_cfg_coef;
  assign reg_cfg[MDT_CFG_AUTO]                          = reg_cfg_auto;
  assign reg_cfg[MDT_CFG_PKMIN_LSB+:MDT_PKMIN_W]        = reg_cfg_pkmin;

  assign reg_cfg_lock                                   = reg_lock;
  assign reg_seed                                       = reg_cfg_seed;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  wire reg_cmd_run = reg_wr[SEL_CMD] && reg_wv[MDT_CMD_RUN];
  wire reg_cmd_stop = reg_wr[SEL_CMD] && reg_wv[MDT_CMD_STOP];
  wire reg_cmd_load = reg_wr[SEL_CMD] && reg_wv[MDT_CMD_LOAD_TPL];
  wire reg_cmd_clr = reg_wr[SEL_CMD] && reg_wv[MDT_CMD_CLR_STAT];
  wire reg_ring_cfg = reg_wr[SEL_RING_BASE] || reg_wr[SEL_RING_SIZE];

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_run <= 1'b0;
      reg_stop <= 1'b0;
      reg_clr_stat <= 1'b0;
      reg_tpl_load <= 1'b0;
      reg_ring_cfg_wr <= 1'b0;
    end else begin
      reg_run <= reg_cmd_run && !sch_running;
      reg_stop <= reg_cmd_stop;
      reg_clr_stat <= reg_cmd_clr;
      reg_tpl_load <= reg_cmd_load;
      reg_ring_cfg_wr <= reg_ring_cfg;
    end
  end

  // --------------------------------------------------------------------------
  // Ring
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_base <= 32'd0;
      reg_size <= MDT_RST_RING_SIZE;
      reg_tail <= {MDT_RING_W{1'b0}};
    end else begin
      if (reg_wr[SEL_RING_BASE]) reg_base <= reg_wv;
      if (reg_wr[SEL_RING_SIZE]) reg_size <= reg_wv[MDT_RING_W-1:0];
      if (reg_ring_cfg) begin
        reg_tail <= {MDT_RING_W{1'b0}};
      end else if (reg_wr[SEL_RING_TAIL]) begin
        reg_tail <= reg_wv[MDT_RING_W-1:0];
      end
    end
  end

  assign reg_ring_base = reg_base;
  assign reg_ring_size = reg_size;
  assign reg_ring_tail = reg_tail;

  // --------------------------------------------------------------------------
  // Template buffers
  // --------------------------------------------------------------------------
  // Both buffers share one two-port RAM and the pointer bit picks the
  // committed half. TPL_DATA writes only the staging half and every read
  // goes to the committed half, so the two ports never meet on one word.
  wire reg_tpl_wr = reg_wr[SEL_TPL_DATA];

  reg [SCAN_CNT_W-1:0] reg_scan_count;
  wire reg_scan_rd = reg_scan_busy && (reg_scan_count != SCAN_END);
  wire [MDT_TPL_AW-1:0] reg_tpl_rd_index = reg_scan_rd ? reg_scan_count[MDT_TPL_AW-1:0] : sch_tpl_rd_addr;
  wire [MDT_TPL_W-1:0] reg_tpl_word;

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_tpl_index <= {MDT_TPL_AW{1'b0}};
      reg_tpl_commit_sel <= 1'b0;
      reg_tpl_valid_bit <= 1'b0;
    end else begin
      if (reg_cmd_load) begin
        reg_tpl_index <= {MDT_TPL_AW{1'b0}};
        reg_tpl_commit_sel <= !reg_tpl_commit_sel;
        reg_tpl_valid_bit <= 1'b1;
      end else if (reg_wr[SEL_TPL_INDEX]) begin
        reg_tpl_index <= reg_wv[MDT_TPL_AW-1:0];
      end else if (reg_tpl_wr) begin
        reg_tpl_index <= reg_tpl_index + 1'b1;
      end
    end
  end

  mdt_ram_2p #(
      .DEPTH(2 * MDT_TPL_LEN),
      .WIDTH(MDT_TPL_W)
  ) u_tpl_ram (
      .clk        (clk),
      .rst_n      (reg_rst_n),
      .ram_wr_en  (reg_tpl_wr),
      .ram_wr_addr({!reg_tpl_commit_sel, reg_tpl_index}),
      .ram_wr_data(reg_wv[MDT_TPL_W-1:0]),
      .ram_rd_en  (reg_scan_rd || sch_tpl_rd_en),
      .ram_rd_addr({reg_tpl_commit_sel, reg_tpl_rd_index}),
      .ram_rd_data(reg_tpl_word)
  );

  // The read data is registered before the port, so it follows
  // sch_tpl_rd_en by two cycles. The macro access alone takes more than the
  // output budget leaves of the period.
  reg reg_tpl_fetch_s1;
  reg [MDT_TPL_W-1:0] reg_tpl_data_s2;

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_tpl_fetch_s1 <= 1'b0;
      reg_tpl_data_s2  <= {MDT_TPL_W{1'b0}};
    end else begin
      reg_tpl_fetch_s1 <= sch_tpl_rd_en;
      if (reg_tpl_fetch_s1) reg_tpl_data_s2 <= reg_tpl_word;
    end
  end

  assign reg_tpl_rd_data = reg_tpl_data_s2;
  assign reg_tpl_valid = reg_tpl_valid_bit;

  // --------------------------------------------------------------------------
  // Template statistics
  // --------------------------------------------------------------------------
  // A LOAD_TPL in its access phase already holds off the start of a template
  // job, whether or not it is refused, so a job deciding to start in that
  // cycle never shares the read port with the scan. The access phase is
  // taken from the registered setup phase, because APB4 always follows a
  // setup phase with its access phase, and so no APB input reaches the port.
  assign reg_tpl_scan = reg_scan_busy || reg_load_setup_s1;

  reg reg_scan_rd_s1;
  reg reg_scan_last_s1;
  reg reg_scan_valid_s2;
  reg reg_scan_last_s2;
  reg [MDT_TMAX_W-1:0] reg_scan_abs_s2;

  wire [MDT_TPL_W-1:0] reg_scan_neg = ~reg_tpl_word + 1'b1;
  wire [MDT_TMAX_W-1:0] reg_scan_abs = reg_tpl_word[MDT_TPL_W-1] ? reg_scan_neg : reg_tpl_word;

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_scan_busy <= 1'b0;
      reg_scan_count <= {SCAN_CNT_W{1'b0}};
      reg_scan_rd_s1 <= 1'b0;
      reg_scan_last_s1 <= 1'b0;
      reg_scan_valid_s2 <= 1'b0;
      reg_scan_last_s2 <= 1'b0;
      reg_scan_abs_s2 <= {MDT_TMAX_W{1'b0}};
      reg_tpl_tmax <= {MDT_TMAX_W{1'b0}};
      reg_tpl_tsum <= {MDT_TSUM_W{1'b0}};
    end else begin
      reg_scan_rd_s1 <= reg_scan_rd;
      reg_scan_last_s1 <= reg_scan_rd && (reg_scan_count == SCAN_END - 1'b1);
      reg_scan_valid_s2 <= reg_scan_rd_s1;
      reg_scan_last_s2 <= reg_scan_last_s1;
      reg_scan_abs_s2 <= reg_scan_abs;

      if (reg_cmd_load) begin
        reg_scan_busy  <= 1'b1;
        reg_scan_count <= {SCAN_CNT_W{1'b0}};
        reg_tpl_tmax   <= {MDT_TMAX_W{1'b0}};
        reg_tpl_tsum   <= {MDT_TSUM_W{1'b0}};
      end else begin
        if (reg_scan_rd) reg_scan_count <= reg_scan_count + 1'b1;
        if (reg_scan_valid_s2) begin
          if (reg_scan_abs_s2 > reg_tpl_tmax) reg_tpl_tmax <= reg_scan_abs_s2;
          reg_tpl_tsum <= reg_tpl_tsum + {{(MDT_TSUM_W - MDT_TMAX_W) {1'b0}}, reg_scan_abs_s2};
        end
        if (reg_scan_last_s2) reg_scan_busy <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  wire [MDT_IRQ_W-1:0] reg_irq_cause;
  assign reg_irq_cause[MDT_IRQ_FRAME_DONE] = wr_frame_done;
  assign reg_irq_cause[MDT_IRQ_TDC_DROP]   = |tdc_drop;
  assign reg_irq_cause[MDT_IRQ_SHOT_TMO]   = seq_shot_timeout;
  assign reg_irq_cause[MDT_IRQ_NO_TPL]     = sch_no_template;
  assign reg_irq_cause[MDT_IRQ_REC_DROP]   = wr_rec_drop;
  assign reg_irq_cause[MDT_IRQ_AXI_ERR]    = wr_axi_err;

  wire [MDT_IRQ_W-1:0] reg_irq_clear = reg_wr[SEL_IRQ_STATUS] ? reg_wv[MDT_IRQ_W-1:0] : {MDT_IRQ_W{1'b0}};

  always @(posedge clk or negedge reg_rst_n) begin
    if (!reg_rst_n) begin
      reg_irq_status <= {MDT_IRQ_W{1'b0}};
      irq <= 1'b0;
    end else begin
      reg_irq_status <= (reg_irq_status & ~reg_irq_clear) | reg_irq_cause;
      irq <= |(reg_irq_status & reg_irq_enable);
    end
  end

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  mdt_reg_stat #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL)
  ) u_stat (
      .clk             (clk),
      .rst_n           (reg_rst_n),
      .stat_clear      (reg_cmd_clr),
      .tdc_drop        (tdc_drop),
      .seq_stall       (seq_stall),
      .hst_sat_inc     (hst_sat_inc),
      .wr_frame_done   (wr_frame_done),
      .wr_rec_drop     (wr_rec_drop),
      .wr_axi_err      (wr_axi_err),
      .seq_shot_timeout(seq_shot_timeout),
      .stat_value      (reg_stat_value),
      .stat_snap       (reg_stat_snap)
  );

endmodule
