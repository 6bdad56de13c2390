// ============================================================================
// tb_reg.sv : register file testbench with APB4 master and model
// ============================================================================

module tb_reg #(
    parameter int MAX_BINS = 2048
);

  `include "mdt_defs.vh"

  localparam int NC = 16;
  localparam int NL = 2;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LAT_MAX = 184;
  localparam int SCAN_CYCLES = 258;

  // CFG_BINS resets to 2,048, or to MAX_BINS in a build with fewer bins
  localparam int RST_BINS = (MAX_BINS < (256 << MDT_RST_SIZE)) ? MAX_BINS : (256 << MDT_RST_SIZE);

  import "DPI-C" function int mdt_header_count();
  import "DPI-C" function int unsigned mdt_header_value(input int idx);
  import "DPI-C" function int mdt_header_decode(
    input longint unsigned w0,
    input longint unsigned w1,
    input int field
  );

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  // Reset starts with an edge so that the asynchronous reset takes effect
  // before the first clock
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("cycle watchdog expired");
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire [MDT_CFG_W-1:0] reg_cfg;
  wire reg_cfg_lock;
  wire reg_run;
  wire reg_stop;
  wire reg_clr_stat;
  wire reg_tpl_load;
  wire reg_tpl_valid;
  wire [MDT_TPL_W-1:0] reg_tpl_rd_data;
  wire [MDT_SEED_W-1:0] reg_seed;
  wire [31:0] reg_ring_base;
  wire [MDT_RING_W-1:0] reg_ring_size;
  wire [MDT_RING_W-1:0] reg_ring_tail;
  wire reg_ring_cfg_wr;
  wire reg_tpl_scan;
  wire [MDT_TMAX_W-1:0] reg_tpl_tmax;
  wire [MDT_TSUM_W-1:0] reg_tpl_tsum;
  wire irq;

  logic sch_tpl_rd_en = 1'b0;
  logic [MDT_TPL_AW-1:0] sch_tpl_rd_addr = '0;
  logic sch_tpl_job = 1'b0;
  logic sch_running = 1'b0;
  logic sch_busy = 1'b0;
  logic [2*MDT_BUF_STATE_W-1:0] sch_buf_state = '0;
  logic sch_no_template = 1'b0;
  logic hst_sweep_busy = 1'b0;
  logic [NL-1:0] hst_sat_inc = '0;
  logic [NC-1:0] tdc_drop = '0;
  logic [NC*MDT_RATE_W-1:0] tdc_rate = '0;
  logic seq_stall = 1'b0;
  logic seq_shot_timeout = 1'b0;
  logic wr_frame_done = 1'b0;
  logic wr_rec_drop = 1'b0;
  logic wr_axi_err = 1'b0;
  logic wr_busy = 1'b0;
  logic [MDT_RING_W-1:0] wr_ring_head = '0;

  mdt_reg #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL),
      .MAX_BINS    (MAX_BINS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .reg_clr_stat    (reg_clr_stat),
      .reg_tpl_load    (reg_tpl_load),
      .reg_tpl_valid   (reg_tpl_valid),
      .reg_tpl_rd_data (reg_tpl_rd_data),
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
      .reg_tpl_scan    (reg_tpl_scan),
      .reg_tpl_tmax    (reg_tpl_tmax),
      .reg_tpl_tsum    (reg_tpl_tsum),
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
  // Register model
  // --------------------------------------------------------------------------
  typedef enum int {
    K_UNDEF,
    K_RO,
    K_RW,
    K_WO,
    K_W1C
  } kind_t;

  localparam int STAT_NUM = 7;

  logic [31:0] m_rw[int];
  logic [5:0] m_irq;
  logic [31:0] m_stat[STAT_NUM];
  logic [31:0] m_snap[STAT_NUM];
  logic m_tpl_valid;
  logic [7:0] m_tpl_index;
  logic [15:0] m_tpl_buf[2][256];
  bit m_tpl_written[2][256];
  int m_tpl_commit;

  // Statistics scan: busy for SCAN_CYCLES from the edge that commits LOAD_TPL
  int m_scan_left;
  logic m_load_now = 1'b0;
  logic [15:0] m_tmax;
  logic [23:0] m_tsum;
  bit m_stats_known;
  logic [15:0] m_tmax_next;
  logic [23:0] m_tsum_next;
  bit m_stats_known_next;
  int n_stats_checks = 0;

  // Pulses the APB task arms for the access cycle of an accepted write
  logic [5:0] m_irq_clr_now = '0;
  logic m_stat_clr_now = 1'b0;
  logic m_run_now = 1'b0;
  logic m_stop_now = 1'b0;
  logic m_ring_now = 1'b0;
  logic [31:0] m_stat_preset[STAT_NUM];
  logic [STAT_NUM-1:0] m_stat_preset_en = '0;
  int unsigned last_pulse_cycle = 0;

  // The same commands in the cycle after their access phase, before the
  // scheduler and the writer have acted on them
  logic m_run_after = 1'b0;
  logic m_stop_after = 1'b0;
  logic m_ring_after = 1'b0;

  int n_run = 0, n_stop = 0, n_clr = 0, n_load = 0, n_ring_cfg = 0;

  function automatic kind_t m_kind(input logic [11:0] a);
    if (a[1:0] != 2'b00) return K_UNDEF;
    if (a >= MDT_ADDR_FIR_COEF && a < MDT_ADDR_FIR_COEF + 12'h040) return K_RW;
    if (a >= MDT_ADDR_STAT_DROP && a <= MDT_ADDR_STAT_TMO) return K_RO;
    if (a >= MDT_ADDR_SNAP_DROP && a <= MDT_ADDR_SNAP_TMO) return K_RO;
    if (a >= MDT_ADDR_CH_RATE && a < MDT_ADDR_CH_OOG + 12'h040) return K_RO;
    case (a)
      MDT_ADDR_ID, MDT_ADDR_STATUS, MDT_ADDR_RING_HEAD: return K_RO;
      MDT_ADDR_CMD, MDT_ADDR_TPL_DATA: return K_WO;
      MDT_ADDR_IRQ_STATUS: return K_W1C;
      MDT_ADDR_IRQ_ENABLE, MDT_ADDR_CFG_LOCK, MDT_ADDR_CFG_MODE, MDT_ADDR_CFG_BINS,
      MDT_ADDR_CFG_BINW, MDT_ADDR_CFG_GATE, MDT_ADDR_CFG_SHOTS, MDT_ADDR_CFG_PERIOD,
      MDT_ADDR_CFG_TDC_LAT, MDT_ADDR_CFG_CH_EN, MDT_ADDR_CFG_SEED, MDT_ADDR_CFG_SFWD,
      MDT_ADDR_CFG_SINV, MDT_ADDR_CFG_XSHIFT, MDT_ADDR_CFG_FSHIFT, MDT_ADDR_CFG_PK_K,
      MDT_ADDR_CFG_PK_SEP, MDT_ADDR_CFG_PK_MIN, MDT_ADDR_RING_BASE, MDT_ADDR_RING_SIZE,
      MDT_ADDR_RING_TAIL,
      MDT_ADDR_TPL_INDEX:
      return K_RW;
      default: return K_UNDEF;
    endcase
  endfunction

  // Legal values from the register table of the interface specification
  function automatic bit m_legal_rw(input logic [11:0] a, input logic [31:0] v);
    if (a >= MDT_ADDR_FIR_COEF && a < MDT_ADDR_FIR_COEF + 12'h040)
      return $signed(v) >= -2048 && $signed(v) <= 2047;
    case (a)
      MDT_ADDR_IRQ_ENABLE: return v <= 32'h3F;
      MDT_ADDR_CFG_LOCK: return v <= 1;
      MDT_ADDR_CFG_MODE: return v <= 7;
      MDT_ADDR_CFG_BINS:
      return (v == 256 || v == 512 || v == 1024 || v == 2048) && v <= MAX_BINS;
      MDT_ADDR_CFG_BINW: return v == 1 || v == 2 || v == 4 || v == 8;
      MDT_ADDR_CFG_GATE: return v <= 65535;
      MDT_ADDR_CFG_SHOTS: return v >= 1 && v <= 4095;
      MDT_ADDR_CFG_PERIOD: return v >= 32 && v <= 65535;
      MDT_ADDR_CFG_TDC_LAT: return v <= LAT_MAX;
      MDT_ADDR_CFG_CH_EN: return v >= 1 && v <= 16'hFFFF;
      MDT_ADDR_CFG_SEED: return v >= 1 && v <= 16'hFFFF;
      MDT_ADDR_CFG_SFWD: return v <= 12'hFFF;
      MDT_ADDR_CFG_SINV: return v <= 11'h7FF;
      MDT_ADDR_CFG_XSHIFT, MDT_ADDR_CFG_FSHIFT: return v <= 31;
      MDT_ADDR_CFG_PK_K: return v <= 255;
      MDT_ADDR_CFG_PK_SEP: return v >= 1 && v <= 63;
      MDT_ADDR_CFG_PK_MIN: return v <= 255;
      MDT_ADDR_RING_BASE: return v[3:0] == 4'd0;
      MDT_ADDR_RING_SIZE: return v >= 2 && v <= 65535;
      MDT_ADDR_RING_TAIL: return v < m_rw[MDT_ADDR_RING_SIZE];
      MDT_ADDR_TPL_INDEX: return v <= 255;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] m_status();
    return {
      17'd0,
      sch_buf_state[5:3],
      1'b0,
      sch_buf_state[2:0],
      3'd0,
      sch_busy || wr_busy,
      sch_tpl_job || (m_scan_left != 0),
      m_tpl_valid,
      hst_sweep_busy,
      m_running()
    };
  endfunction

  // RUNNING is high from the accepted RUN to the STOP, and a RUN taken
  // during the sweep waits for its end
  function automatic logic m_running();
    return (sch_running && !m_stop_after) || (m_run_after && !hst_sweep_busy);
  endfunction

  // An accepted RING_BASE or RING_SIZE write sets RING_HEAD to 0
  function automatic logic [15:0] m_ring_head();
    return m_ring_after ? 16'd0 : wr_ring_head;
  endfunction

  function automatic logic [31:0] m_read(input logic [11:0] a);
    int c;
    case (m_kind(
        a
    ))
      K_RW: return (a == MDT_ADDR_TPL_INDEX) ? {24'd0, m_tpl_index} : m_rw[a];
      K_WO, K_UNDEF: return 32'd0;
      K_W1C: return {26'd0, m_irq};
      default: ;
    endcase
    if (a == MDT_ADDR_ID) return MDT_ID_VALUE;
    if (a == MDT_ADDR_STATUS) return m_status();
    if (a == MDT_ADDR_RING_HEAD) return {16'd0, m_ring_head()};
    if (a >= MDT_ADDR_STAT_DROP && a <= MDT_ADDR_STAT_TMO) return m_stat[(a-MDT_ADDR_STAT_DROP)/4];
    if (a >= MDT_ADDR_SNAP_DROP && a <= MDT_ADDR_SNAP_TMO) return m_snap[(a-MDT_ADDR_SNAP_DROP)/4];
    c = (a - MDT_ADDR_CH_RATE) / 4;
    if (a < MDT_ADDR_CH_OOG) return tdc_rate[c*MDT_RATE_W+:32];
    c = (a - MDT_ADDR_CH_OOG) / 4;
    return {16'd0, tdc_rate[c*MDT_RATE_W+32+:16]};
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  task automatic m_reset();
    m_rw.delete();
    m_rw[MDT_ADDR_IRQ_ENABLE] = 0;
    m_rw[MDT_ADDR_CFG_LOCK] = 0;
    m_rw[MDT_ADDR_CFG_MODE] = 32'(MDT_RST_MODE);
    m_rw[MDT_ADDR_CFG_BINS] = 32'(RST_BINS);
    m_rw[MDT_ADDR_CFG_BINW] = 32'd1 << MDT_RST_BINW;
    m_rw[MDT_ADDR_CFG_GATE] = 32'(MDT_RST_GATE);
    m_rw[MDT_ADDR_CFG_SHOTS] = 32'(MDT_RST_SHOTS);
    m_rw[MDT_ADDR_CFG_PERIOD] = 32'(MDT_RST_PERIOD);
    m_rw[MDT_ADDR_CFG_TDC_LAT] = 32'(MDT_RST_LAT);
    m_rw[MDT_ADDR_CFG_CH_EN] = 32'(MDT_RST_CHEN);
    m_rw[MDT_ADDR_CFG_SEED] = 32'(MDT_RST_SEED);
    m_rw[MDT_ADDR_CFG_SFWD] = 32'(MDT_RST_SFWD) | (32'(MDT_RST_AUTO) << MDT_SFWD_AUTO_BIT);
    m_rw[MDT_ADDR_CFG_SINV] = 32'(MDT_RST_SINV);
    m_rw[MDT_ADDR_CFG_XSHIFT] = 32'(MDT_RST_XSHIFT);
    m_rw[MDT_ADDR_CFG_FSHIFT] = 32'(MDT_RST_FSHIFT);
    m_rw[MDT_ADDR_CFG_PK_K] = 32'(MDT_RST_PKK);
    m_rw[MDT_ADDR_CFG_PK_SEP] = 32'(MDT_RST_PKSEP);
    m_rw[MDT_ADDR_CFG_PK_MIN] = 32'(MDT_RST_PKMIN);
    for (int j = 0; j < 16; j++) m_rw[MDT_ADDR_FIR_COEF+4*j] = 0;
    m_rw[MDT_ADDR_RING_BASE] = 0;
    m_rw[MDT_ADDR_RING_SIZE] = 32'(MDT_RST_RING_SIZE);
    m_rw[MDT_ADDR_RING_TAIL] = 0;
    m_rw[MDT_ADDR_TPL_INDEX] = 0;
    m_tpl_valid = 1'b0;
    m_tpl_index = '0;
    m_tpl_commit = 0;
  endtask

  // Largest and summed magnitude of a template buffer, known only when every
  // sample has been written
  task automatic tpl_stats(input int b, output logic [15:0] tmax, output logic [23:0] tsum,
                           output bit known);
    tmax  = '0;
    tsum  = '0;
    known = 1'b1;
    for (int i = 0; i < 256; i++) begin
      int v;
      if (!m_tpl_written[b][i]) begin
        known = 1'b0;
      end else begin
        v = int'($signed(m_tpl_buf[b][i]));
        if (v < 0) v = -v;
        if (v > int'(tmax)) tmax = 16'(v);
        tsum = tsum + 24'(v);
      end
    end
  endtask

  // Cycle model of interrupt status and statistics
  function automatic logic [31:0] sat_add(input logic [31:0] a, input int b);
    logic [32:0] s = {1'b0, a} + 33'(b);
    return s[32] ? 32'hFFFF_FFFF : s[31:0];
  endfunction

  function automatic int m_stat_inputs(input int index);
    case (index)
      0: return $countones(tdc_drop);
      1: return int'(seq_stall);
      2: return $countones(hst_sat_inc);
      3: return int'(wr_frame_done);
      4: return int'(wr_rec_drop);
      5: return int'(wr_axi_err);
      default: return int'(seq_shot_timeout);
    endcase
  endfunction

  // Model reset, released one edge after rst_n as by the unit's reset
  // stage. It is built here and not taken from the unit, so that a unit
  // leaving reset on another edge disagrees with the model.
  logic m_rst_n = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_rst_n <= 1'b0;
    else m_rst_n <= 1'b1;
  end

  always @(posedge clk or negedge m_rst_n) begin
    if (!m_rst_n) begin
      m_irq <= '0;
      for (int i = 0; i < STAT_NUM; i++) m_stat[i] <= '0;
      for (int i = 0; i < STAT_NUM; i++) m_snap[i] <= '0;
      m_scan_left <= 0;
      m_stats_known <= 1'b0;
      m_tmax <= '0;
      m_tsum <= '0;
    end else begin
      if (m_load_now) begin
        m_scan_left <= SCAN_CYCLES;
        m_tmax <= m_tmax_next;
        m_tsum <= m_tsum_next;
        m_stats_known <= m_stats_known_next;
      end else if (m_scan_left != 0) begin
        m_scan_left <= m_scan_left - 1;
      end
      m_irq <= (m_irq & ~m_irq_clr_now) | {
        wr_axi_err, wr_rec_drop, sch_no_template, seq_shot_timeout, |tdc_drop, wr_frame_done
      };
      // The clear copies what was counted before its edge, and the inputs
      // of the clear edge count after it
      if (m_stat_clr_now) begin
        for (int i = 0; i < STAT_NUM; i++) m_snap[i] <= m_stat[i];
        for (int i = 0; i < STAT_NUM; i++) m_stat[i] <= sat_add(32'd0, m_stat_inputs(i));
      end else if (m_stat_preset_en != 0) begin
        for (int i = 0; i < STAT_NUM; i++) if (m_stat_preset_en[i]) m_stat[i] <= m_stat_preset[i];
      end else begin
        for (int i = 0; i < STAT_NUM; i++) m_stat[i] <= sat_add(m_stat[i], m_stat_inputs(i));
      end
    end
  end

  // The ring check takes the writer's busy flag from the cycle before the
  // access phase
  logic m_wr_busy_prev;

  always @(posedge clk or negedge m_rst_n) begin
    if (!m_rst_n) m_wr_busy_prev <= 1'b0;
    else m_wr_busy_prev <= wr_busy;
  end

  always @(posedge clk or negedge m_rst_n) begin
    if (!m_rst_n) begin
      m_run_after  <= 1'b0;
      m_stop_after <= 1'b0;
      m_ring_after <= 1'b0;
    end else begin
      m_run_after  <= m_run_now;
      m_stop_after <= m_stop_now;
      m_ring_after <= m_ring_now;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      n_run <= n_run + int'(reg_run);
      n_stop <= n_stop + int'(reg_stop);
      n_clr <= n_clr + int'(reg_clr_stat);
      n_load <= n_load + int'(reg_tpl_load);
      n_ring_cfg <= n_ring_cfg + int'(reg_ring_cfg_wr);
    end
  end

  // Scan flag and template statistics, sampled ahead of every edge. The flag
  // is also high in the access cycle of any LOAD_TPL write.
  always @(posedge clk) begin
    if (rst_n && pready) begin
      bit load_access;
      load_access = psel && penable && pwrite && paddr == MDT_ADDR_CMD && pstrb[0]
          && pwdata[MDT_CMD_LOAD_TPL];
      if (reg_tpl_scan !== ((m_scan_left != 0) || load_access))
        fail($sformatf(
             "reg_tpl_scan %b, model scan cycles left %0d, LOAD_TPL access %b",
             reg_tpl_scan,
             m_scan_left,
             load_access
             ));
      if (m_scan_left == 0 && m_stats_known) begin
        n_stats_checks++;
        if (reg_tpl_tmax !== m_tmax || reg_tpl_tsum !== m_tsum)
          fail($sformatf(
               "TMAX %0d TSUM %0d, expected %0d and %0d", reg_tpl_tmax, reg_tpl_tsum, m_tmax, m_tsum
               ));
      end
    end
  end

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  event ev_access;
  logic [31:0] exp_rdata;
  bit exp_err;
  bit stat_settled;

  // Predicts the outcome of a write from the state in its access cycle and
  // applies it to the model
  task automatic m_write(input logic [11:0] a, input logic [31:0] d, input logic [3:0] s,
                         output bit err);
    logic [31:0] mk = strb_mask(s);
    logic [31:0] v;
    kind_t k = m_kind(a);
    err = 1'b0;
    // A write with PSTRB = 0 to a writable register changes nothing and
    // completes without error, whatever the busy flags hold
    if (s == 4'b0000 && k != K_UNDEF && k != K_RO) return;
    case (k)
      K_UNDEF, K_RO: err = 1'b1;
      K_W1C: begin
        v   = d & mk;
        err = v[31:6] != 0;
        if (!err) m_irq_clr_now = v[5:0];
      end
      K_WO: begin
        v = d & mk;
        if (a == MDT_ADDR_CMD) begin
          err = v[31:4] != 0 || (v[MDT_CMD_RUN] && v[MDT_CMD_STOP])
              || (v[MDT_CMD_LOAD_TPL] && (sch_tpl_job || m_scan_left != 0));
          if (!err && v[MDT_CMD_CLR_STAT]) m_stat_clr_now = 1'b1;
          if (!err && v[MDT_CMD_RUN] && !sch_running) m_run_now = 1'b1;
          if (!err && v[MDT_CMD_STOP]) m_stop_now = 1'b1;
          if (!err && v[MDT_CMD_LOAD_TPL]) begin
            m_tpl_commit ^= 1;
            m_tpl_valid = 1'b1;
            m_tpl_index = 0;
            m_load_now  = 1'b1;
            tpl_stats(m_tpl_commit, m_tmax_next, m_tsum_next, m_stats_known_next);
          end
        end else begin
          // A sample is zero- or sign-extended and fills both low bytes
          err = !(v[31:16] == 16'h0000 || (v[31:16] == 16'hFFFF && v[15])) || s[1:0] != 2'b11;
          if (!err) begin
            m_tpl_buf[m_tpl_commit^1][m_tpl_index] = v[15:0];
            m_tpl_written[m_tpl_commit^1][m_tpl_index] = 1'b1;
            m_tpl_index++;
          end
        end
      end
      K_RW: begin
        v   = (m_read(a) & ~mk) | (d & mk);
        err = !m_legal_rw(a, v);
        if ((a == MDT_ADDR_RING_BASE || a == MDT_ADDR_RING_SIZE)
            && (sch_running || sch_busy || m_wr_busy_prev))
          err = 1'b1;
        if (!err) begin
          if (a == MDT_ADDR_TPL_INDEX) m_tpl_index = v[7:0];
          else if (a >= MDT_ADDR_FIR_COEF && a < MDT_ADDR_FIR_COEF + 12'h040)
            m_rw[a] = {{20{v[11]}}, v[11:0]};
          else m_rw[a] = v;
          if (a == MDT_ADDR_RING_BASE || a == MDT_ADDR_RING_SIZE) begin
            m_rw[MDT_ADDR_RING_TAIL] = 0;
            m_ring_now = 1'b1;
          end
        end
      end
      default: ;
    endcase
  endtask

  // Transfers are run by one driver process, so that the transfer and model
  // code is elaborated once and not at every call site
  bit req_pending = 1'b0;
  bit req_write;
  logic [11:0] req_addr;
  logic [31:0] req_data;
  logic [3:0] req_strb;
  bit req_check;
  logic [31:0] rsp_rdata;
  bit rsp_err;

  initial begin
    forever begin
      wait (req_pending);
      apb_run(req_write, req_addr, req_data, req_strb, rsp_rdata, rsp_err, req_check);
      req_pending = 1'b0;
    end
  end

  task automatic apb(input bit write, input logic [11:0] a, input logic [31:0] d,
                     input logic [3:0] s, output logic [31:0] rdata, output bit err,
                     input bit check = 1'b1);
    req_write = write;
    req_addr = a;
    req_data = d;
    req_strb = s;
    req_check = check;
    req_pending = 1'b1;
    wait (!req_pending);
    rdata = rsp_rdata;
    err   = rsp_err;
  endtask

  // One transfer. The expected read data is the model's view in the setup
  // cycle; the expected error of a write is decided in the access cycle.
  task automatic apb_run(input bit write, input logic [11:0] a, input logic [31:0] d,
                         input logic [3:0] s, output logic [31:0] rdata, output bit err,
                         input bit check);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = a;
    pwdata = d;
    pstrb = write ? s : 4'b0000;
    pprot = 3'($urandom);
    #1;
    exp_rdata = m_read(a);
    stat_settled = !(a >= MDT_ADDR_STAT_DROP && a <= MDT_ADDR_STAT_TMO) || (cycle - last_pulse_cycle >= 3);
    @(negedge clk);
    penable = 1'b1;
    ->ev_access;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    if (write) m_write(a, d, s, exp_err);
    else exp_err = (m_kind(a) == K_UNDEF);
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    m_irq_clr_now = '0;
    m_stat_clr_now = 1'b0;
    m_load_now = 1'b0;
    m_run_now = 1'b0;
    m_stop_now = 1'b0;
    m_ring_now = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    if (check) begin
      if (err !== exp_err)
        fail($sformatf(
             "%s 0x%03h data 0x%08h strb %b: PSLVERR %b, expected %b",
             write ? "write" : "read",
             a,
             d,
             s,
             err,
             exp_err
             ));
      if (!write && stat_settled && rdata !== exp_rdata)
        fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", a, rdata, exp_rdata));
    end
  endtask

  task automatic wr(input logic [11:0] a, input logic [31:0] d, input logic [3:0] s = 4'hF);
    logic [31:0] rd;
    bit e;
    apb(1'b1, a, d, s, rd, e);
  endtask

  task automatic rd(input logic [11:0] a, output logic [31:0] d);
    bit e;
    apb(1'b0, a, 32'd0, 4'h0, d, e);
  endtask

  task automatic rd_check(input logic [11:0] a);
    logic [31:0] d;
    rd(a, d);
  endtask

  // Reads every defined register and compares with the model
  task automatic check_all();
    for (int a = 0; a < 12'h280; a += 4) if (m_kind(12'(a)) != K_UNDEF) rd_check(12'(a));
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(input int cycles = 3);
    @(negedge clk);
    rst_n = 1'b0;
    m_reset();
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (pready !== 1'b0) fail("PREADY high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Settings assembly
  // --------------------------------------------------------------------------
  task automatic check_cfg();
    logic [MDT_CFG_W-1:0] e;
    e = '0;
    e[MDT_CFG_SIZE_LSB+:2] = 2'($clog2(m_rw[MDT_ADDR_CFG_BINS]) - 8);
    e[MDT_CFG_BINW_LSB+:2] = 2'($clog2(m_rw[MDT_ADDR_CFG_BINW]));
    e[MDT_CFG_GATE_LSB+:16] = m_rw[MDT_ADDR_CFG_GATE][15:0];
    e[MDT_CFG_MODE_LSB+:3] = m_rw[MDT_ADDR_CFG_MODE][2:0];
    e[MDT_CFG_SHOTS_LSB+:12] = m_rw[MDT_ADDR_CFG_SHOTS][11:0];
    e[MDT_CFG_PERIOD_LSB+:16] = m_rw[MDT_ADDR_CFG_PERIOD][15:0];
    e[MDT_CFG_LAT_LSB+:8] = m_rw[MDT_ADDR_CFG_TDC_LAT][7:0];
    e[MDT_CFG_CHEN_LSB+:16] = m_rw[MDT_ADDR_CFG_CH_EN][15:0];
    e[MDT_CFG_SFWD_LSB+:11] = m_rw[MDT_ADDR_CFG_SFWD][10:0];
    e[MDT_CFG_AUTO] = m_rw[MDT_ADDR_CFG_SFWD][MDT_SFWD_AUTO_BIT];
    e[MDT_CFG_PKMIN_LSB+:8] = m_rw[MDT_ADDR_CFG_PK_MIN][7:0];
    e[MDT_CFG_SINV_LSB+:11] = m_rw[MDT_ADDR_CFG_SINV][10:0];
    e[MDT_CFG_XSHIFT_LSB+:5] = m_rw[MDT_ADDR_CFG_XSHIFT][4:0];
    e[MDT_CFG_FSHIFT_LSB+:5] = m_rw[MDT_ADDR_CFG_FSHIFT][4:0];
    e[MDT_CFG_PKK_LSB+:8] = m_rw[MDT_ADDR_CFG_PK_K][7:0];
    e[MDT_CFG_PKSEP_LSB+:8] = m_rw[MDT_ADDR_CFG_PK_SEP][7:0];
    for (int j = 0; j < 16; j++) e[MDT_CFG_COEF_LSB+12*j+:12] = m_rw[MDT_ADDR_FIR_COEF+4*j][11:0];
    if (reg_cfg !== e) fail($sformatf("reg_cfg 0x%0h, expected 0x%0h", reg_cfg, e));
    if (reg_cfg_lock !== m_rw[MDT_ADDR_CFG_LOCK][0]) fail("reg_cfg_lock");
    if (reg_seed !== m_rw[MDT_ADDR_CFG_SEED][15:0]) fail("reg_seed");
    if (reg_ring_base !== m_rw[MDT_ADDR_RING_BASE]) fail("reg_ring_base");
    if (reg_ring_size !== m_rw[MDT_ADDR_RING_SIZE][15:0]) fail("reg_ring_size");
    if (reg_ring_tail !== m_rw[MDT_ADDR_RING_TAIL][15:0]) fail("reg_ring_tail");
    if (reg_tpl_valid !== m_tpl_valid) fail("reg_tpl_valid");
  endtask

  // --------------------------------------------------------------------------
  // Values to try per register
  // --------------------------------------------------------------------------
  function automatic logic [31:0] pick_value(input logic [11:0] a);
    int r = $urandom_range(0, 9);
    logic [31:0] edges[$] = '{
        32'd0,
        32'd1,
        32'd2,
        32'd3,
        32'd4,
        32'd8,
        32'd9,
        32'd31,
        32'd32,
        32'd33,
        32'd255,
        32'd256,
        32'd512,
        32'd1024,
        32'd2048,
        32'd4095,
        32'd4096,
        32'd65535,
        32'd65536,
        32'h7FF,
        32'h800,
        32'hFFFF_F800,
        32'hFFFF_F7FF,
        32'hFFFF_FFFF,
        32'h8000_0000,
        32'h10,
        32'h3F,
        32'h40,
        32'h7,
        32'h80,
        32'd63,
        32'd64,
        32'd184,
        32'd185,
        32'hFFF,
        32'h1000
    };
    if (r < 6) return edges[$urandom_range(0, edges.size()-1)];
    if (r < 8) return $urandom_range(0, 300);
    if (a == MDT_ADDR_RING_TAIL) return $urandom_range(0, m_rw[MDT_ADDR_RING_SIZE] + 2);
    return $urandom;
  endfunction

  // --------------------------------------------------------------------------
  // Test cases
  // --------------------------------------------------------------------------
  task automatic t_reset_values();
    check_all();
    check_cfg();
    if (irq !== 1'b0) fail("irq high after reset");
  endtask

  task automatic t_access();
    logic [31:0] d;
    logic [31:0] v;
    bit e;
    // Every word offset of the 4 KB space, and unaligned offsets
    for (int a = 0; a < 4096; a += 4) rd_check(12'(a));
    for (int i = 0; i < 64; i++) begin
      v = 12'($urandom) | 12'($urandom_range(1, 3));
      rd_check(12'(v));
      apb(1'b1, 12'(v), $urandom, 4'hF, d, e);
    end
    // Writes to read-only and undefined offsets change nothing
    tdc_rate = {NC{48'h0003_0002_0001}};
    wr_ring_head = 16'h0123;
    for (int a = 0; a < 4096; a += 4) begin
      if (m_kind(12'(a)) == K_RO || m_kind(12'(a)) == K_UNDEF) begin
        apb(1'b1, 12'(a), $urandom, 4'($urandom), d, e);
      end
    end
    check_all();
    check_cfg();
    // Write-only registers read 0 after a write
    wr(MDT_ADDR_TPL_DATA, 32'h0000_1234);
    rd_check(MDT_ADDR_TPL_DATA);
    wr(MDT_ADDR_CMD, 32'h0);
    rd_check(MDT_ADDR_CMD);
  endtask

  task automatic t_legal();
    for (int a = 0; a < 12'h280; a += 4) begin
      if (m_kind(12'(a)) == K_RW) begin
        for (int i = 0; i < 40; i++) begin
          wr(12'(a), pick_value(12'(a)));
          rd_check(12'(a));
        end
      end
    end
    // Write-only and W1C values
    for (int i = 0; i < 40; i++) begin
      wr(MDT_ADDR_TPL_DATA, pick_value(MDT_ADDR_TPL_DATA));
      wr(MDT_ADDR_IRQ_STATUS, pick_value(MDT_ADDR_IRQ_STATUS));
      rd_check(MDT_ADDR_TPL_INDEX);
    end
    begin
      int runs = n_run, stops = n_stop;
      wr(MDT_ADDR_CMD, 32'h3);
      wr(MDT_ADDR_CMD, 32'h10);
      wr(MDT_ADDR_CMD, 32'h8000_0001);
      idle(2);
      if (n_run != runs || n_stop != stops) fail("illegal CMD issued a command");
    end
    check_all();
    check_cfg();
  endtask

  task automatic t_pstrb();
    for (int a = 0; a < 12'h280; a += 4) begin
      if (m_kind(12'(a)) == K_RW) begin
        for (int i = 0; i < 24; i++) begin
          wr(12'(a), pick_value(12'(a)), 4'($urandom));
          rd_check(12'(a));
        end
        wr(12'(a), 32'hFFFF_FFFF, 4'h0);
        rd_check(12'(a));
      end
    end
    // Write-only registers with byte strobes
    begin
      int runs = n_run, loads = n_load;
      wr(MDT_ADDR_CMD, 32'h1, 4'b0000);
      wr(MDT_ADDR_CMD, 32'h1, 4'b1110);
      idle(2);
      if (n_run != runs) fail("CMD with byte 0 disabled ran");
      wr(MDT_ADDR_CMD, 32'h0000_0100, 4'b0001);
      wr(MDT_ADDR_CMD, 32'hFFFF_FF01, 4'b0001);
      idle(2);
      if (n_run != runs + 1) fail("CMD masked by PSTRB did not run once");
      if (n_load != loads) fail("CMD issued LOAD_TPL");
    end
    wr(MDT_ADDR_TPL_DATA, 32'h1234, 4'b0000);
    wr(MDT_ADDR_TPL_DATA, 32'h1234, 4'b0001);
    wr(MDT_ADDR_TPL_DATA, 32'h1234, 4'b0010);
    wr(MDT_ADDR_TPL_DATA, 32'hABCD_1234, 4'b0011);
    wr(MDT_ADDR_TPL_DATA, 32'hABCD_1234, 4'b1111);
    rd_check(MDT_ADDR_TPL_INDEX);
    wr(MDT_ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0000);
    wr(MDT_ADDR_IRQ_STATUS, 32'hFFFF_FF3F, 4'b0001);
    check_all();
    check_cfg();
  endtask

  task automatic pulse_at_access(input int which, input bit [15:0] mask = 16'h0001);
    fork
      begin
        @(ev_access);
        drive_pulse(which, mask, 1'b1);
        @(negedge clk);
        drive_pulse(which, mask, 1'b0);
      end
    join_none
  endtask

  task automatic drive_pulse(input int which, input bit [15:0] mask, input bit on);
    if (on) last_pulse_cycle = cycle;
    case (which)
      0: tdc_drop = on ? mask : '0;
      1: seq_stall = on;
      2: hst_sat_inc = on ? mask[1:0] : '0;
      3: wr_frame_done = on;
      4: wr_rec_drop = on;
      5: wr_axi_err = on;
      6: seq_shot_timeout = on;
      7: sch_no_template = on;
      default: ;
    endcase
  endtask

  task automatic pulse_now(input int which, input bit [15:0] mask = 16'h0001);
    @(negedge clk);
    drive_pulse(which, mask, 1'b1);
    @(negedge clk);
    drive_pulse(which, mask, 1'b0);
  endtask

  // Input index of each IRQ cause bit
  function automatic int cause_input(input int bit_index);
    case (bit_index)
      MDT_IRQ_FRAME_DONE: return 3;
      MDT_IRQ_TDC_DROP: return 0;
      MDT_IRQ_SHOT_TMO: return 6;
      MDT_IRQ_NO_TPL: return 7;
      MDT_IRQ_REC_DROP: return 4;
      default: return 5;
    endcase
  endfunction

  task automatic t_w1c();
    logic [31:0] d;
    wr(MDT_ADDR_IRQ_ENABLE, 32'h3F);
    for (int b = 0; b < MDT_IRQ_W; b++) begin
      pulse_now(cause_input(b), 16'h8000);
      idle(2);
      rd(MDT_ADDR_IRQ_STATUS, d);
      if (d !== (32'd1 << b)) fail($sformatf("cause %0d set IRQ_STATUS 0x%0h", b, d));
      if (irq !== 1'b1) fail("irq low with an enabled cause");
      wr(MDT_ADDR_IRQ_ENABLE, 32'h3F & ~(32'd1 << b));
      idle(2);
      if (irq !== 1'b0) fail("irq high with the cause disabled");
      wr(MDT_ADDR_IRQ_ENABLE, 32'h3F);
      // W1C with the same cause in the access cycle: the cause stays set
      pulse_at_access(cause_input(b), 16'h0100);
      wr(MDT_ADDR_IRQ_STATUS, 32'd1 << b);
      rd_check(MDT_ADDR_IRQ_STATUS);
      if (m_irq[b] !== 1'b1) fail("model lost the same-cycle cause");
      // W1C alone clears it
      wr(MDT_ADDR_IRQ_STATUS, 32'd1 << b);
      rd_check(MDT_ADDR_IRQ_STATUS);
      idle(2);
      if (irq !== 1'b0) fail("irq high after W1C");
    end
    // A cause in the access cycle of a W1C of other bits
    pulse_now(3);
    pulse_now(5);
    pulse_at_access(cause_input(1), 16'h0001);
    wr(MDT_ADDR_IRQ_STATUS, 32'h21);
    rd_check(MDT_ADDR_IRQ_STATUS);
    wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
    rd_check(MDT_ADDR_IRQ_STATUS);
  endtask

  task automatic t_stat();
    logic [31:0] d;
    for (int w = 0; w < 7; w++) begin
      repeat (5) pulse_now(w, 16'hFFFF);
    end
    pulse_now(0, 16'h0101);
    pulse_now(2, 16'h0001);
    idle(3);
    for (int i = 0; i < STAT_NUM; i++) rd_check(12'(MDT_ADDR_STAT_DROP + 4 * i));
    rd(MDT_ADDR_STAT_DROP, d);
    if (d != 5 * 16 + 2) fail("STAT_DROP does not add up the drops of a cycle");
    rd(MDT_ADDR_STAT_SAT, d);
    if (d != 5 * 2 + 1) fail("STAT_SAT does not add up both lanes");
    // CLR_STAT with an increment of every counter in the access cycle: the
    // snapshots take the counts before it and the increments count after
    for (int w = 0; w < 7; w++) pulse_at_access(w, 16'hFFFF);
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT);
    idle(3);
    for (int i = 0; i < STAT_NUM; i++) begin
      rd_check(12'(MDT_ADDR_STAT_DROP + 4 * i));
      rd_check(12'(MDT_ADDR_SNAP_DROP + 4 * i));
    end
    rd(MDT_ADDR_SNAP_DROP, d);
    if (d != 5 * 16 + 2) fail($sformatf("SNAP_DROP reads %0d after CLR_STAT", d));
    rd(MDT_ADDR_STAT_DROP, d);
    if (d != 16) fail($sformatf("STAT_DROP reads %0d after CLR_STAT, 16 expected", d));
    rd(MDT_ADDR_STAT_STALL, d);
    if (d != 1) fail($sformatf("STAT_STALL reads %0d after CLR_STAT, 1 expected", d));
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT);
    idle(3);
    for (int i = 0; i < STAT_NUM; i++) begin
      rd(12'(MDT_ADDR_STAT_DROP + 4 * i), d);
      if (d != 0) fail($sformatf("statistic %0d reads %0d after CLR_STAT", i, d));
    end
    // An increment right after the clear counts
    fork
      begin
        @(ev_access);
        @(negedge clk);
        drive_pulse(1, 0, 1'b1);
        @(negedge clk);
        drive_pulse(1, 0, 1'b0);
      end
    join_none
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT);
    idle(3);
    rd(MDT_ADDR_STAT_STALL, d);
    if (d != 1) fail("increment after CLR_STAT lost");
    // Saturation: counters are preset near the top through the hierarchy
    for (int i = 0; i < 16; i++) pulse_now(0, 16'hFFFF);
    idle(3);
    force dut.u_stat.g_stat[0].stat_count = 32'hFFFF_FFF0;
    force dut.u_stat.g_stat[1].stat_count = 32'hFFFF_FFFE;
    m_stat_preset[0] = 32'hFFFF_FFF0;
    m_stat_preset[1] = 32'hFFFF_FFFE;
    m_stat_preset_en = 7'b0000011;
    @(negedge clk);
    release dut.u_stat.g_stat[0].stat_count;
    release dut.u_stat.g_stat[1].stat_count;
    m_stat_preset_en = '0;
    pulse_now(0, 16'h00FF);
    pulse_now(0, 16'h00FF);
    repeat (3) pulse_now(1);
    idle(3);
    rd(MDT_ADDR_STAT_DROP, d);
    if (d != 32'hFFFF_FFFF) fail($sformatf("STAT_DROP did not saturate: 0x%0h", d));
    rd(MDT_ADDR_STAT_STALL, d);
    if (d != 32'hFFFF_FFFF) fail($sformatf("STAT_STALL did not saturate: 0x%0h", d));
    // Channel rates
    for (int c = 0; c < NC; c++) tdc_rate[c*MDT_RATE_W+:MDT_RATE_W] = {$urandom, $urandom};
    for (int c = 0; c < NC; c++) begin
      rd_check(12'(MDT_ADDR_CH_RATE + 4 * c));
      rd_check(12'(MDT_ADDR_CH_OOG + 4 * c));
    end
  endtask

  task automatic t_cmd();
    wr(MDT_ADDR_CMD, 32'h1);
    wr(MDT_ADDR_CMD, 32'h2);
    wr(MDT_ADDR_CMD, 32'h8);
    wr(MDT_ADDR_CMD, 32'h4);
    wr(MDT_ADDR_CMD, 32'h3);
    wait_scan();
    wr(MDT_ADDR_CMD, 32'h5);
    wr(MDT_ADDR_CMD, 32'hA);
    idle(2);
    if (n_run != 2 || n_stop != 2 || n_clr != 2 || n_load != 2)
      fail($sformatf(
           "command pulses run %0d stop %0d clr %0d load %0d", n_run, n_stop, n_clr, n_load));
    // Every setting at once, then its image on reg_cfg
    for (int i = 0; i < 30; i++) begin
      for (int a = MDT_ADDR_CFG_LOCK; a < MDT_ADDR_RING_BASE; a += 4)
      if (m_kind(12'(a)) == K_RW) wr(12'(a), pick_value(12'(a)));
      idle(1);
      check_cfg();
    end
  endtask

  // Reads of the committed half as a template job does them, after the scan
  task automatic wait_scan();
    while (reg_tpl_scan) @(negedge clk);
  endtask

  // Requests on consecutive cycles for a full pass, else with random gaps.
  // Each word is checked in the second cycle after its request.
  task automatic read_committed(input int count);
    bit pipe_valid [2] = '{0, 0};
    int pipe_addr  [2];
    int issued = 0;
    while (issued < count || pipe_valid[0] || pipe_valid[1]) begin
      @(negedge clk);
      if (pipe_valid[1] && reg_tpl_rd_data !== m_tpl_buf[m_tpl_commit][pipe_addr[1]])
        fail($sformatf(
             "committed sample %0d: 0x%0h, expected 0x%0h",
             pipe_addr[1],
             reg_tpl_rd_data,
             m_tpl_buf[m_tpl_commit][pipe_addr[1]]
             ));
      pipe_valid[1] = pipe_valid[0];
      pipe_addr[1] = pipe_addr[0];
      pipe_valid[0] = (issued < count) && (count == 256 || $urandom_range(0, 3) != 0);
      pipe_addr[0] = (count == 256) ? issued : $urandom_range(0, 255);
      sch_tpl_rd_en = pipe_valid[0];
      sch_tpl_rd_addr = 8'(pipe_addr[0]);
      if (pipe_valid[0]) issued++;
    end
  endtask

  task automatic t_tpl();
    logic [15:0] data[256];
    logic [31:0] d;
    // Staging writes with auto-increment and wrap of TPL_INDEX
    for (int i = 0; i < 256; i++) begin
      data[i] = 16'($urandom);
      wr(MDT_ADDR_TPL_DATA, {16'd0, data[i]});
    end
    rd_check(MDT_ADDR_TPL_INDEX);
    if (reg_tpl_valid !== 1'b0) fail("template valid before LOAD_TPL");
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    idle(2);
    if (n_load != 1 || reg_tpl_valid !== 1'b1) fail("LOAD_TPL did not commit");
    rd_check(MDT_ADDR_STATUS);
    rd_check(MDT_ADDR_TPL_INDEX);
    wait_scan();
    // Committed reads of a template job while the staging half is rewritten
    @(negedge clk);
    sch_tpl_job = 1'b1;
    fork
      read_committed(600);
      begin
        wr(MDT_ADDR_TPL_INDEX, 32'd200);
        for (int i = 0; i < 256; i++) wr(MDT_ADDR_TPL_DATA, {16'd0, 16'($urandom)});
      end
    join
    // LOAD_TPL during a template job is refused and changes nothing
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    wr(MDT_ADDR_CMD, (32'h1 << MDT_CMD_LOAD_TPL) | 32'h1);
    idle(2);
    if (n_load != 1 || n_run != 0) fail("LOAD_TPL taken during a template job");
    rd_check(MDT_ADDR_STATUS);
    rd_check(MDT_ADDR_TPL_INDEX);
    read_committed(256);
    // The job starts in the access cycle of LOAD_TPL
    @(negedge clk);
    sch_tpl_job = 1'b0;
    fork
      begin
        @(ev_access);
        sch_tpl_job = 1'b1;
      end
    join_none
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    idle(2);
    if (n_load != 1) fail("LOAD_TPL taken in the cycle a template job started");
    @(negedge clk);
    sch_tpl_job = 1'b0;
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    idle(2);
    if (n_load != 2) fail("second LOAD_TPL not taken");
    wait_scan();
    read_committed(256);
    // Reset clears the valid bit
    do_reset();
    if (reg_tpl_valid !== 1'b0) fail("template valid after reset");
    rd_check(MDT_ADDR_STATUS);
    rd(MDT_ADDR_ID, d);
  endtask

  // Template statistics after LOAD_TPL, and the scan's own refusals
  task automatic load_and_scan(input string what, input logic [15:0] samples[256]);
    logic [31:0] d;
    int loads = n_load;
    int checks;
    wr(MDT_ADDR_TPL_INDEX, 32'd0);
    for (int i = 0; i < 256; i++) wr(MDT_ADDR_TPL_DATA, {16'd0, samples[i]});
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    if (!reg_tpl_scan) fail({what, ": scan not running after LOAD_TPL"});
    rd(MDT_ADDR_STATUS, d);
    if (!d[MDT_STATUS_TPL_JOB]) fail({what, ": STATUS.TPL_JOB low during the scan"});
    // Refused during the scan, with another command bit in the same write
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    wr(MDT_ADDR_CMD, (32'h1 << MDT_CMD_LOAD_TPL) | (32'h1 << MDT_CMD_CLR_STAT));
    // Staging writes are taken during the scan
    wr(MDT_ADDR_TPL_DATA, 32'h0000_7FFF);
    wr(MDT_ADDR_TPL_DATA, 32'hFFFF_8000);
    rd_check(MDT_ADDR_TPL_INDEX);
    idle(2);
    if (n_load != loads + 1 || n_clr != 0) fail({what, ": LOAD_TPL taken during the scan"});
    checks = n_stats_checks;
    wait_scan();
    idle(2);
    if (n_stats_checks == checks) fail({what, ": statistics never compared"});
    rd_check(MDT_ADDR_STATUS);
    if (reg_tpl_tmax !== m_tmax || reg_tpl_tsum !== m_tsum)
      fail($sformatf(
           "%s: TMAX %0d TSUM %0d, expected %0d and %0d",
           what,
           reg_tpl_tmax,
           reg_tpl_tsum,
           m_tmax,
           m_tsum
           ));
    $display("%s: TMAX %0d TSUM %0d", what, reg_tpl_tmax, reg_tpl_tsum);
    read_committed(256);
  endtask

  task automatic t_tpl_stats();
    string names[8] = '{
        "random",
        "all zero",
        "all -32768",
        "0/1",
        "small with one -32768",
        "all 32767",
        "random, reset in the scan",
        "after reset"
    };
    logic [15:0] samples[256];
    for (int k = 0; k < 8; k++) begin
      for (int i = 0; i < 256; i++) begin
        case (k)
          1: samples[i] = 16'd0;
          2: samples[i] = 16'h8000;
          3: samples[i] = 16'(i % 2);
          4: samples[i] = 16'($urandom_range(0, 40)) - 16'd20;
          5: samples[i] = 16'h7FFF;
          7: ;
          default: samples[i] = 16'($urandom);
        endcase
      end
      if (k == 4) samples[$urandom_range(0, 255)] = 16'h8000;
      if (k == 6) begin
        // A reset in the middle of a scan ends it and clears the valid bit
        wr(MDT_ADDR_TPL_INDEX, 32'd0);
        for (int i = 0; i < 256; i++) wr(MDT_ADDR_TPL_DATA, {16'd0, samples[i]});
        wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
        idle(100);
        do_reset();
        if (reg_tpl_scan !== 1'b0 || reg_tpl_valid !== 1'b0) fail("scan or valid bit after reset");
        rd_check(MDT_ADDR_STATUS);
      end else begin
        load_and_scan(names[k], samples);
      end
      if (k == 2 && (reg_tpl_tmax !== 16'd32768 || reg_tpl_tsum !== 24'd8388608))
        fail("full-scale negative template statistics");
    end
  endtask

  // Limits of CFG_PK_MIN, CFG_PK_SEP, CFG_TDC_LAT and CFG_SCALE_FWD
  task automatic try_value(input logic [11:0] a, input logic [31:0] v, input bit legal,
                           input logic [3:0] s = 4'hF);
    logic [31:0] d;
    bit e;
    logic [31:0] old_value = m_rw[a];
    apb(1'b1, a, v, s, d, e);
    if (e == legal) fail($sformatf("write 0x%08h strb %b to 0x%03h: PSLVERR %b", v, s, a, e));
    rd_check(a);
    if (!legal && m_rw[a] !== old_value) fail("model changed on an illegal write");
    check_cfg();
  endtask

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    bit legal;
    logic [3:0] strb;
  } limit_try_t;

  task automatic t_limits();
    limit_try_t tries[$] = '{
        // CFG_PK_MIN: 0 to 255, bits 31:8 zero
        '{
            MDT_ADDR_CFG_PK_MIN,
            32'd0,
            1'b1,
            4'hF
        },
        '{MDT_ADDR_CFG_PK_MIN, 32'd255, 1'b1, 4'hF},
        '{MDT_ADDR_CFG_PK_MIN, 32'd1, 1'b1, 4'hF},
        '{MDT_ADDR_CFG_PK_MIN, 32'd256, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_MIN, 32'h0001_0000, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_MIN, 32'h0100_0000, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_MIN, 32'h8000_0000, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_MIN, 32'hFFFF_FFFF, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_MIN, 32'hFFFF_FF7F, 1'b1, 4'b0001},
        '{MDT_ADDR_CFG_PK_MIN, 32'h0000_0100, 1'b0, 4'b0010},
        '{MDT_ADDR_CFG_PK_MIN, 32'hFFFF_FFFF, 1'b0, 4'b1000},
        '{MDT_ADDR_CFG_PK_MIN, 32'h0000_0000, 1'b1, 4'b0000},
        // CFG_PK_SEP: 1 to 63
        '{
            MDT_ADDR_CFG_PK_SEP,
            32'd63,
            1'b1,
            4'hF
        },
        '{MDT_ADDR_CFG_PK_SEP, 32'd64, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_SEP, 32'd255, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_SEP, 32'd0, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_SEP, 32'd1, 1'b1, 4'hF},
        '{MDT_ADDR_CFG_PK_SEP, 32'h0000_013F, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_PK_SEP, 32'hFFFF_FF40, 1'b0, 4'b0001},
        // CFG_TDC_LAT: 0 to 184
        '{
            MDT_ADDR_CFG_TDC_LAT,
            32'd184,
            1'b1,
            4'hF
        },
        '{MDT_ADDR_CFG_TDC_LAT, 32'd185, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_TDC_LAT, 32'd255, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_TDC_LAT, 32'd0, 1'b1, 4'hF},
        '{MDT_ADDR_CFG_TDC_LAT, 32'h0000_0110, 1'b0, 4'hF},
        // CFG_SCALE_FWD: mask and AUTO, bits 31:12 zero
        '{
            MDT_ADDR_CFG_SFWD,
            32'h000,
            1'b1,
            4'hF
        },
        '{MDT_ADDR_CFG_SFWD, 32'h7FF, 1'b1, 4'hF},
        '{MDT_ADDR_CFG_SFWD, 32'hFFF, 1'b1, 4'hF},
        '{MDT_ADDR_CFG_SFWD, 32'h1000, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_SFWD, 32'h0000_0800, 1'b1, 4'b0010},
        '{MDT_ADDR_CFG_SFWD, 32'h0000_1234, 1'b0, 4'b0010},
        '{MDT_ADDR_CFG_SFWD, 32'h0000_0235, 1'b1, 4'b0011},
        '{MDT_ADDR_CFG_SINV, 32'hFFF, 1'b0, 4'hF},
        '{MDT_ADDR_CFG_SINV, 32'h7FF, 1'b1, 4'hF}
    };
    limit_try_t t;
    // Reset values, AUTO set in CFG_SCALE_FWD
    rd_check(MDT_ADDR_CFG_PK_MIN);
    rd_check(MDT_ADDR_CFG_SFWD);
    if (reg_cfg[MDT_CFG_PKMIN_LSB+:8] !== 8'd3) fail("CFG_PK_MIN reset value");
    if (reg_cfg[MDT_CFG_AUTO] !== 1'b1) fail("AUTO reset value");
    if (m_rw[MDT_ADDR_CFG_SFWD] !== 32'hDFF) fail("CFG_SCALE_FWD reset value");
    // Random CFG_PK_MIN values, half of them legal
    for (int i = 0; i < 400; i++) begin
      t.addr  = MDT_ADDR_CFG_PK_MIN;
      t.value = (i % 2 == 0) ? $urandom : $urandom_range(0, 255);
      t.legal = (t.value <= 255);
      t.strb  = 4'hF;
      tries.push_back(t);
    end
    foreach (tries[i]) try_value(tries[i].addr, tries[i].value, tries[i].legal, tries[i].strb);
    check_all();
  endtask

  task automatic t_ring();
    int cfg = n_ring_cfg;
    wr(MDT_ADDR_RING_TAIL, 32'd100);
    rd_check(MDT_ADDR_RING_TAIL);
    for (int busy = 0; busy < 3; busy++) begin
      @(negedge clk);
      sch_running = (busy == 0);
      sch_busy = (busy == 1);
      wr_busy = (busy == 2);
      wr(MDT_ADDR_RING_BASE, 32'h1000_0000);
      wr(MDT_ADDR_RING_SIZE, 32'd64);
      rd_check(MDT_ADDR_RING_TAIL);
      rd_check(MDT_ADDR_STATUS);
    end
    @(negedge clk);
    {sch_running, sch_busy, wr_busy} = '0;
    if (n_ring_cfg != cfg) fail("ring settings taken while busy");
    // The scheduler's flags are taken in the access cycle, so sch_busy
    // rising there refuses the write
    fork
      begin
        @(ev_access);
        sch_busy = 1'b1;
      end
    join_none
    ring_write_expect(MDT_ADDR_RING_BASE, 32'h2000_0000, 1'b1);
    @(negedge clk);
    sch_busy = 1'b0;
    // The writer's flag is taken from the cycle before the access phase:
    // high there and low in the access cycle refuses the write
    wr_busy = 1'b1;
    fork
      begin
        @(ev_access);
        wr_busy = 1'b0;
      end
    join_none
    ring_write_expect(MDT_ADDR_RING_BASE, 32'h2000_0000, 1'b1);
    @(negedge clk);
    if (n_ring_cfg != cfg) fail("ring settings taken while busy");
    // Low there and rising in the access cycle is taken
    fork
      begin
        @(ev_access);
        wr_busy = 1'b1;
      end
    join_none
    ring_write_expect(MDT_ADDR_RING_BASE, 32'h2000_0020, 1'b0);
    @(negedge clk);
    wr_busy = 1'b0;
    idle(2);
    if (n_ring_cfg != cfg + 1) fail("RING_BASE write in the first busy cycle of the writer not taken");
    wr(MDT_ADDR_RING_BASE, 32'h2000_0010);
    idle(2);
    cfg++;
    if (n_ring_cfg != cfg + 1) fail("RING_BASE write did not pulse reg_ring_cfg_wr");
    rd_check(MDT_ADDR_RING_TAIL);
    wr(MDT_ADDR_RING_BASE, 32'h2000_0018);
    wr(MDT_ADDR_RING_SIZE, 32'd1);
    wr(MDT_ADDR_RING_SIZE, 32'd65536);
    wr(MDT_ADDR_RING_SIZE, 32'd2);
    wr(MDT_ADDR_RING_TAIL, 32'd2);
    wr(MDT_ADDR_RING_TAIL, 32'd1);
    wr(MDT_ADDR_RING_SIZE, 32'd65535);
    wr(MDT_ADDR_RING_TAIL, 32'd65534);
    wr(MDT_ADDR_RING_TAIL, 32'd65535);
    idle(2);
    if (n_ring_cfg != cfg + 3) fail("reg_ring_cfg_wr count");
    wr_ring_head = 16'hBEEF;
    rd_check(MDT_ADDR_RING_HEAD);
    check_all();
    check_cfg();
  endtask

  // Ring write whose PSLVERR is given by the case, not by the model
  task automatic ring_write_expect(input logic [11:0] a, input logic [31:0] v, input bit refused,
                                   input logic [3:0] s = 4'hF);
    logic [31:0] d;
    bit e;
    apb(1'b1, a, v, s, d, e);
    if (e !== refused)
      fail($sformatf("ring write 0x%03h strb %b: PSLVERR %b, expected %b", a, s, e, refused));
  endtask

  // Read whose value is given by the case, not by the model
  task automatic rd_expect(input logic [11:0] a, input logic [31:0] mask, input logic [31:0] v,
                           input string what);
    logic [31:0] d;
    rd(a, d);
    if ((d & mask) !== v)
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, a, d, v,
                     mask));
  endtask

  // A write with PSTRB = 0 changes nothing and completes without error,
  // idle or busy. RING_BASE and RING_SIZE are followed directly by reads
  // of RING_HEAD and RING_TAIL.
  task automatic t_strb_zero();
    logic [11:0] ring_addr[2] = '{MDT_ADDR_RING_BASE, MDT_ADDR_RING_SIZE};
    logic [31:0] held[int];
    logic [31:0] d;
    bit e;
    int cfg, runs, stops, clears, loads;
    wr(MDT_ADDR_RING_BASE, 32'h3000_0040);
    wr(MDT_ADDR_RING_SIZE, 32'd300);
    wr(MDT_ADDR_RING_TAIL, 32'd5);
    @(negedge clk);
    wr_ring_head = 16'd6;
    cfg = n_ring_cfg;
    for (int busy = 0; busy < 4; busy++) begin
      @(negedge clk);
      sch_running = (busy == 1);
      sch_busy = (busy == 2);
      wr_busy = (busy == 3);
      foreach (ring_addr[i]) begin
        ring_write_expect(ring_addr[i], 32'hFFFF_FFF0, 1'b0, 4'b0000);
        rd_expect(MDT_ADDR_RING_HEAD, 32'hFFFF_FFFF, 32'd6, "head after a ring write with no strobes");
        rd_expect(MDT_ADDR_RING_TAIL, 32'hFFFF_FFFF, 32'd5, "tail after a ring write with no strobes");
        rd_expect(MDT_ADDR_RING_BASE, 32'hFFFF_FFFF, 32'h3000_0040, "RING_BASE");
        rd_expect(MDT_ADDR_RING_SIZE, 32'hFFFF_FFFF, 32'd300, "RING_SIZE");
        // The same write with its strobes is refused while busy
        if (busy != 0) ring_write_expect(ring_addr[i], 32'h0000_0080, 1'b1);
      end
      idle(2);
      if (n_ring_cfg != cfg) fail("reg_ring_cfg_wr pulsed by a ring write with no strobes");
      check_cfg();
    end
    // Every writable register, with every busy flag and a template job up
    for (int a = 0; a < 12'h280; a += 4)
    if (m_kind(12'(a)) == K_RW) begin
      rd(12'(a), d);
      held[a] = d;
    end
    @(negedge clk);
    {sch_running, sch_busy, wr_busy, sch_tpl_job} = '1;
    runs = n_run;
    stops = n_stop;
    clears = n_clr;
    loads = n_load;
    for (int a = 0; a < 12'h280; a += 4) begin
      kind_t k = m_kind(12'(a));
      if (k == K_RW || k == K_WO || k == K_W1C) begin
        apb(1'b1, 12'(a), 32'hFFFF_FFFF, 4'b0000, d, e);
        if (e) fail($sformatf("write 0x%03h with no strobes: PSLVERR", a));
      end
    end
    idle(2);
    foreach (held[a]) begin
      rd(12'(a), d);
      if (d !== held[a])
        fail($sformatf("0x%03h changed from 0x%08h to 0x%08h by a write with no strobes", a,
                       held[a], d));
    end
    if (n_run != runs || n_stop != stops || n_clr != clears || n_load != loads || n_ring_cfg != cfg)
      fail("command pulse from a write with no strobes");
    @(negedge clk);
    {sch_running, sch_busy, wr_busy, sch_tpl_job} = '0;
    // Read-only and undefined offsets still answer PSLVERR
    apb(1'b1, MDT_ADDR_RING_HEAD, 32'd0, 4'b0000, d, e);
    if (!e) fail("RING_HEAD write with no strobes not refused");
    apb(1'b1, 12'h118, 32'd0, 4'b0000, d, e);
    if (!e) fail("write with no strobes to an undefined offset not refused");
    check_all();
    check_cfg();
  endtask

  // TPL_DATA takes a signed sample zero- or sign-extended to 32 bits, with
  // PSTRB[1:0] = 11
  typedef struct {
    logic [31:0] value;
    logic [3:0] strb;
    bit legal;
  } tpl_try_t;

  task automatic t_tpl_sign();
    tpl_try_t tries[$] = '{
        '{32'h0000_0000, 4'hF, 1'b1},
        '{32'h0000_7FFF, 4'hF, 1'b1},
        '{32'h0000_8000, 4'hF, 1'b1},
        '{32'h0000_FFFF, 4'hF, 1'b1},
        '{32'hFFFF_8000, 4'hF, 1'b1},
        '{32'hFFFF_FFFF, 4'hF, 1'b1},
        '{32'hFFFF_C001, 4'hF, 1'b1},
        '{32'hFFFF_9ABC, 4'hF, 1'b1},
        '{32'hFFFF_0000, 4'hF, 1'b0},
        '{32'hFFFF_7FFF, 4'hF, 1'b0},
        '{32'h0001_8000, 4'hF, 1'b0},
        '{32'h0001_0000, 4'hF, 1'b0},
        '{32'h8000_0000, 4'hF, 1'b0},
        '{32'h7FFF_8000, 4'hF, 1'b0},
        '{32'hFFFE_8000, 4'hF, 1'b0},
        '{32'hFFFF_8000, 4'b0011, 1'b1},
        '{32'hFFFF_1234, 4'b0011, 1'b1},
        '{32'hFFFF_8000, 4'b0111, 1'b0},
        '{32'hFFFF_8000, 4'b1011, 1'b0},
        '{32'h0000_1234, 4'b0001, 1'b0},
        '{32'h0000_1234, 4'b0010, 1'b0},
        '{32'h0000_0000, 4'b0100, 1'b0},
        '{32'hFFFF_FFFF, 4'b0000, 1'b1}
    };
    logic [15:0] stored[$];
    logic [31:0] d;
    bit e;
    wr(MDT_ADDR_TPL_INDEX, 32'd0);
    foreach (tries[i]) begin
      apb(1'b1, MDT_ADDR_TPL_DATA, tries[i].value, tries[i].strb, d, e);
      if (e == tries[i].legal)
        fail($sformatf("TPL_DATA 0x%08h strb %b: PSLVERR %b", tries[i].value, tries[i].strb, e));
      if (tries[i].legal && tries[i].strb != 4'b0000) stored.push_back(tries[i].value[15:0]);
      rd_expect(MDT_ADDR_TPL_INDEX, 32'hFFFF_FFFF, 32'(stored.size()), "TPL_INDEX");
    end
    // Commit and read the stored samples back as a template job does
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
    wait_scan();
    foreach (stored[i]) begin
      @(negedge clk);
      sch_tpl_rd_en = 1'b1;
      sch_tpl_rd_addr = 8'(i);
      @(negedge clk);
      sch_tpl_rd_en = 1'b0;
      @(negedge clk);
      if (reg_tpl_rd_data !== stored[i])
        fail($sformatf("template sample %0d: 0x%04h, expected 0x%04h", i, reg_tpl_rd_data,
                       stored[i]));
    end
    check_all();
  endtask

  // Reads directly after an accepted write see its effect: RING_HEAD after
  // RING_BASE or RING_SIZE, STATUS.RUNNING after RUN and STOP. The case
  // stands in for the scheduler's run control and the writer's head.
  bit emulate = 1'b0;
  bit emulate_run_wait = 1'b0;

  always @(posedge clk) begin
    if (emulate && rst_n) begin
      if (reg_stop) begin
        sch_running <= 1'b0;
        emulate_run_wait <= 1'b0;
      end else if (reg_run && !sch_running) begin
        if (hst_sweep_busy) emulate_run_wait <= 1'b1;
        else sch_running <= 1'b1;
      end else if (emulate_run_wait && !hst_sweep_busy) begin
        sch_running <= 1'b1;
        emulate_run_wait <= 1'b0;
      end
      if (reg_ring_cfg_wr) wr_ring_head <= 16'd0;
    end
  end

  task automatic t_back_to_back();
    logic [31:0] run_mask = 32'h1 << MDT_STATUS_RUNNING;
    @(negedge clk);
    emulate = 1'b1;
    // RING_HEAD
    @(negedge clk);
    wr_ring_head = 16'd6;
    wr(MDT_ADDR_RING_SIZE, 32'd64);
    rd_expect(MDT_ADDR_RING_HEAD, 32'hFFFF_FFFF, 32'd0, "head directly after RING_SIZE");
    rd_expect(MDT_ADDR_RING_HEAD, 32'hFFFF_FFFF, 32'd0, "head after RING_SIZE");
    @(negedge clk);
    wr_ring_head = 16'd33;
    wr(MDT_ADDR_RING_BASE, 32'h0800_0100);
    rd_expect(MDT_ADDR_RING_HEAD, 32'hFFFF_FFFF, 32'd0, "head directly after RING_BASE");
    rd_expect(MDT_ADDR_RING_TAIL, 32'hFFFF_FFFF, 32'd0, "tail after RING_BASE");
    // A refused ring write leaves the head
    @(negedge clk);
    wr_ring_head = 16'd21;
    sch_busy = 1'b1;
    ring_write_expect(MDT_ADDR_RING_SIZE, 32'd128, 1'b1);
    rd_expect(MDT_ADDR_RING_HEAD, 32'hFFFF_FFFF, 32'd21, "head directly after a refused write");
    @(negedge clk);
    sch_busy = 1'b0;
    // RUN and STOP
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
    rd_expect(MDT_ADDR_STATUS, run_mask, run_mask, "RUNNING directly after RUN");
    rd_expect(MDT_ADDR_STATUS, run_mask, run_mask, "RUNNING after RUN");
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
    rd_expect(MDT_ADDR_STATUS, run_mask, run_mask, "RUNNING directly after RUN while running");
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    rd_expect(MDT_ADDR_STATUS, run_mask, 32'd0, "RUNNING directly after STOP");
    rd_expect(MDT_ADDR_STATUS, run_mask, 32'd0, "RUNNING after STOP");
    // A ring write directly after RUN is refused
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
    ring_write_expect(MDT_ADDR_RING_BASE, 32'h0900_0000, 1'b1);
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    ring_write_expect(MDT_ADDR_RING_BASE, 32'h0900_0000, 1'b0);
    // A RUN during the sweep waits for its end, and so does RUNNING
    @(negedge clk);
    hst_sweep_busy = 1'b1;
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
    rd_expect(MDT_ADDR_STATUS, run_mask, 32'd0, "RUNNING directly after RUN in the sweep");
    idle(5);
    rd_expect(MDT_ADDR_STATUS, run_mask, 32'd0, "RUNNING in the sweep");
    @(negedge clk);
    hst_sweep_busy = 1'b0;
    idle(2);
    rd_expect(MDT_ADDR_STATUS, run_mask, run_mask, "RUNNING after the sweep");
    // STOP while a RUN waits for the sweep
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    @(negedge clk);
    hst_sweep_busy = 1'b1;
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
    wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    rd_expect(MDT_ADDR_STATUS, run_mask, 32'd0, "RUNNING directly after STOP in the sweep");
    @(negedge clk);
    hst_sweep_busy = 1'b0;
    idle(2);
    rd_expect(MDT_ADDR_STATUS, run_mask, 32'd0, "RUNNING after a RUN stopped in the sweep");
    @(negedge clk);
    emulate = 1'b0;
    check_all();
    check_cfg();
  endtask

  // CFG_BINS against MAX_BINS of the build: every size up to it is taken and
  // read back, every larger size is refused and changes nothing
  task automatic t_bins_max();
    logic [31:0] d;
    logic [31:0] held;
    bit e;
    rd(MDT_ADDR_CFG_BINS, d);
    if (d !== 32'(RST_BINS))
      fail($sformatf("CFG_BINS reset value %0d, expected %0d", d, RST_BINS));
    check_cfg();
    for (int size = 256; size <= 2048; size *= 2) begin
      if (size > MAX_BINS) continue;
      try_value(MDT_ADDR_CFG_BINS, 32'(size), 1'b1);
      rd(MDT_ADDR_CFG_BINS, d);
      if (d !== 32'(size)) fail($sformatf("CFG_BINS reads %0d after writing %0d", d, size));
      // Each larger size from this one, whole word and through PSTRB
      for (int above = 512; above <= 2048; above *= 2) begin
        if (above <= MAX_BINS) continue;
        try_value(MDT_ADDR_CFG_BINS, 32'(above), 1'b0);
        apb(1'b1, MDT_ADDR_CFG_BINS, 32'(above), 4'b0010, d, e);
        if (!e) fail($sformatf("CFG_BINS %0d through PSTRB 0010 taken", above));
        rd(MDT_ADDR_CFG_BINS, d);
        if (d !== 32'(size))
          fail($sformatf("CFG_BINS reads %0d after a refused %0d, expected %0d", d, above, size));
        check_cfg();
      end
    end
    // Reset returns the reset value
    wr(MDT_ADDR_CFG_BINS, 32'd256);
    do_reset();
    rd(MDT_ADDR_CFG_BINS, d);
    if (d !== 32'(RST_BINS))
      fail($sformatf("CFG_BINS after reset %0d, expected %0d", d, RST_BINS));
    held = d;
    check_cfg();
    if (reg_cfg[MDT_CFG_SIZE_LSB+:2] !== 2'($clog2(RST_BINS) - 8)) fail("size code after reset");
    if (held > 32'(MAX_BINS)) fail("CFG_BINS reset value above MAX_BINS");
  endtask

  task automatic t_reset_mid();
    logic [31:0] d;
    bit e;
    wr(MDT_ADDR_CFG_GATE, 32'd77);
    // Reset asserted in the access phase of a write: the write is lost
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = MDT_ADDR_CFG_GATE;
    pwdata = 32'd1234;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #2;
    rst_n = 1'b0;
    m_reset();
    #1;
    if (pready !== 1'b0) fail("PREADY high after reset assertion");
    repeat (3) @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    // A transfer whose setup phase is the unit's first cycle out of reset
    apb(1'b1, MDT_ADDR_CFG_GATE, 32'd4321, 4'hF, d, e);
    rd_check(MDT_ADDR_CFG_GATE);

    // A transfer held across the reset release. PREADY stays low in the
    // first two cycles after rst_n, because the unit's reset stage releases
    // on the first edge and PREADY rises on the second.
    @(negedge clk);
    rst_n = 1'b0;
    m_reset();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = MDT_ADDR_CFG_SHOTS;
    pwdata = 32'd99;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (pready !== 1'b0) fail("PREADY high in the first cycle after reset");
    @(negedge clk);
    #1;
    if (pready !== 1'b0) fail("PREADY high in the second cycle after reset");
    @(negedge clk);
    #1;
    if (pready !== 1'b1) fail("PREADY low in the third cycle after reset");
    if (pslverr !== 1'b0) fail("PSLVERR on the held transfer");
    @(posedge clk);
    m_rw[MDT_ADDR_CFG_SHOTS] = 32'd99;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    check_all();
    check_cfg();

    // A read in the unit's first cycle after a reset, back to back
    @(negedge clk);
    rst_n = 1'b0;
    m_reset();
    @(negedge clk);
    rst_n = 1'b1;
    rd_check(MDT_ADDR_ID);
    rd_check(MDT_ADDR_CFG_SHOTS);
  endtask

  task automatic t_random();
    logic [31:0] d;
    bit e;
    for (int i = 0; i < 4000; i++) begin
      int op = $urandom_range(0, 99);
      logic [11:0] a;
      if (op < 5) begin
        @(negedge clk);
        sch_running = $urandom_range(0, 3) == 0;
        sch_busy = $urandom_range(0, 3) == 0;
        wr_busy = $urandom_range(0, 3) == 0;
        sch_tpl_job = $urandom_range(0, 3) == 0;
        hst_sweep_busy = $urandom_range(0, 1);
        sch_buf_state = 6'($urandom);
        wr_ring_head = 16'($urandom);
      end else if (op < 15) begin
        pulse_at_access($urandom_range(0, 7), 16'($urandom));
        a = (op < 10) ? MDT_ADDR_IRQ_STATUS : MDT_ADDR_CMD;
        d = (op < 10) ? $urandom : 32'($urandom_range(0, 15));
        apb(1'b1, a, d, 4'($urandom), d, e);
      end else begin
        a = 12'($urandom_range(0, 12'h29F)) & 12'hFFC;
        if ($urandom_range(0, 20) == 0) a = 12'($urandom);
        if (m_kind(a) != K_RO || $urandom_range(0, 5) == 0) begin
          if ($urandom_range(0, 1)) apb(1'b1, a, pick_value(a), 4'($urandom), d, e);
          else apb(1'b0, a, 32'd0, 4'd0, d, e);
        end
      end
      if (i % 500 == 499) begin
        idle(3);
        for (int s = 0; s < STAT_NUM; s++) rd_check(12'(MDT_ADDR_STAT_DROP + 4 * s));
        check_cfg();
      end
    end
    idle(3);
    check_all();
    check_cfg();
  endtask

  // Header values against mdt_defs.vh
  task automatic t_header();
    logic [31:0] hdr_expect[$] = '{
        MDT_ADDR_ID,
        MDT_ADDR_CMD,
        MDT_ADDR_STATUS,
        MDT_ADDR_IRQ_STATUS,
        MDT_ADDR_IRQ_ENABLE,
        MDT_ADDR_CFG_LOCK,
        MDT_ADDR_CFG_MODE,
        MDT_ADDR_CFG_BINS,
        MDT_ADDR_CFG_BINW,
        MDT_ADDR_CFG_GATE,
        MDT_ADDR_CFG_SHOTS,
        MDT_ADDR_CFG_PERIOD,
        MDT_ADDR_CFG_TDC_LAT,
        MDT_ADDR_CFG_CH_EN,
        MDT_ADDR_CFG_SEED,
        MDT_ADDR_CFG_SFWD,
        MDT_ADDR_CFG_SINV,
        MDT_ADDR_CFG_XSHIFT,
        MDT_ADDR_CFG_FSHIFT,
        MDT_ADDR_CFG_PK_K,
        MDT_ADDR_CFG_PK_SEP,
        MDT_ADDR_CFG_PK_MIN,
        MDT_ADDR_FIR_COEF,
        MDT_ADDR_FIR_COEF + 60,
        MDT_ADDR_RING_BASE,
        MDT_ADDR_RING_SIZE,
        MDT_ADDR_RING_HEAD,
        MDT_ADDR_RING_TAIL,
        MDT_ADDR_TPL_DATA,
        MDT_ADDR_TPL_INDEX,
        MDT_ADDR_STAT_DROP,
        MDT_ADDR_STAT_STALL,
        MDT_ADDR_STAT_SAT,
        MDT_ADDR_STAT_FRAMES,
        MDT_ADDR_STAT_RDROP,
        MDT_ADDR_STAT_AXIERR,
        MDT_ADDR_STAT_TMO,
        MDT_ADDR_SNAP_DROP,
        MDT_ADDR_SNAP_STALL,
        MDT_ADDR_SNAP_SAT,
        MDT_ADDR_SNAP_FRAMES,
        MDT_ADDR_SNAP_RDROP,
        MDT_ADDR_SNAP_AXIERR,
        MDT_ADDR_SNAP_TMO,
        MDT_ADDR_CH_RATE,
        MDT_ADDR_CH_RATE + 60,
        MDT_ADDR_CH_OOG,
        MDT_ADDR_CH_OOG + 60,
        MDT_ID_VALUE,
        1 << MDT_CMD_RUN,
        1 << MDT_CMD_STOP,
        1 << MDT_CMD_LOAD_TPL,
        1 << MDT_CMD_CLR_STAT,
        1 << MDT_STATUS_RUNNING,
        1 << MDT_STATUS_SWEEP,
        1 << MDT_STATUS_TPL_VALID,
        1 << MDT_STATUS_TPL_JOB,
        1 << MDT_STATUS_BUSY,
        MDT_STATUS_BUF0_LSB,
        MDT_STATUS_BUF1_LSB,
        1 << MDT_IRQ_FRAME_DONE,
        1 << MDT_IRQ_TDC_DROP,
        1 << MDT_IRQ_SHOT_TMO,
        1 << MDT_IRQ_NO_TPL,
        1 << MDT_IRQ_REC_DROP,
        1 << MDT_IRQ_AXI_ERR,
        1 << MDT_MODE_CODED,
        1 << MDT_MODE_FIRST,
        1 << MDT_MODE_DITHER,
        MDT_RST_MODE,
        256 << MDT_RST_SIZE,
        1 << MDT_RST_BINW,
        MDT_RST_GATE,
        MDT_RST_SHOTS,
        MDT_RST_PERIOD,
        MDT_RST_LAT,
        MDT_RST_CHEN,
        MDT_RST_SEED,
        MDT_RST_SFWD | (MDT_RST_AUTO << MDT_SFWD_AUTO_BIT),
        MDT_RST_SINV,
        MDT_RST_XSHIFT,
        MDT_RST_FSHIFT,
        MDT_RST_PKK,
        MDT_RST_PKSEP,
        MDT_RST_PKMIN,
        1 << MDT_SFWD_AUTO_BIT,
        (1 << MDT_SCALE_W) - 1,
        MDT_PKSEP_MAX,
        (1 << MDT_PKMIN_W) - 1,
        LAT_MAX,
        MDT_RST_RING_SIZE,
        MDT_PERIOD_MIN,
        MDT_REC_TYPE_ECHO,
        MDT_REC_TYPE_NONE,
        MDT_REC_TYPE_FRAME,
        1 << MDT_RFLAG_EDGE,
        1 << MDT_RFLAG_HSAT,
        1 << MDT_RFLAG_CLAMP,
        1 << MDT_RFLAG_ASAT,
        1 << MDT_RFLAG_NOTPL,
        1 << MDT_RFLAG_NOBG,
        1 << MDT_FFLAG_CODED,
        1 << MDT_FFLAG_FIRST,
        1 << MDT_FFLAG_NOTPL,
        1 << MDT_FFLAG_SHOT_TMO,
        1 << MDT_FFLAG_REC_DROP,
        1 << MDT_FFLAG_BUF
    };
    logic [127:0] rec;
    int lsb[15] = '{
        MDT_REC_TYPE_LSB,
        MDT_REC_CHAN_LSB,
        MDT_REC_INDEX_LSB,
        MDT_REC_FLAGS_LSB,
        MDT_REC_FRAME_LSB,
        MDT_REC_SNR_LSB,
        MDT_REC_RANGE_LSB,
        MDT_REC_AMP_LSB,
        MDT_FREC_FLAGS_LSB,
        MDT_FREC_COUNT_LSB,
        MDT_FREC_FRAME_LSB,
        MDT_FREC_DROP_LSB,
        MDT_FREC_STALL_LSB,
        MDT_FREC_SAT_LSB,
        MDT_REC_GAIN_LSB
    };
    int width[15] = '{4, 4, 2, 8, 16, 16, 19, 18, 8, 7, 16, 16, 16, 16, MDT_GAIN_W};
    if (mdt_header_count() != hdr_expect.size())
      fail($sformatf(
           "header table has %0d values, expected %0d", mdt_header_count(), hdr_expect.size()));
    for (int i = 0; i < hdr_expect.size(); i++) begin
      if (mdt_header_value(i) != hdr_expect[i])
        fail($sformatf(
             "header value %0d is 0x%0h, mdt_defs.vh gives 0x%0h",
             i,
             mdt_header_value(
                 i
             ),
             hdr_expect[i]
             ));
    end
    for (int n = 0; n < 200; n++) begin
      rec = {$urandom, $urandom, $urandom, $urandom};
      for (int f = 0; f < 15; f++) begin
        logic [31:0] field = 32'((rec >> lsb[f]) & ((128'd1 << width[f]) - 1));
        int expect_value = (f == 7) ? int'($signed(
            field[17:0]
        )) : (f == 14) ? int'($signed(
            field[7:0]
        )) : int'(field);
        int got = mdt_header_decode(rec[63:0], rec[127:64], f);
        if (got != expect_value)
          fail($sformatf("header field %0d decodes 0x%0h, expected 0x%0h", f, got, expect_value));
      end
    end
  endtask

  function automatic int unsigned stimulus_seed(input string name);
    int unsigned seed = 32'h811C_9DC5;
    int unsigned sim_seed = 1;
    void'($value$plusargs("verilator+seed+%d", sim_seed));
    for (int i = 0; i < name.len(); i++) seed = (seed ^ name[i]) * 32'h0100_0193;
    seed = (seed ^ sim_seed) * 32'h0100_0193;
    return (seed == 0) ? 1 : seed;
  endfunction

  // $urandom(seed) reseeds only the generator that untracked processes share.
  // A process that Verilator tracks keeps its own generator, so both are seeded.
  task automatic seed_stimulus(input string name);
    int unsigned seed = stimulus_seed(name);
    void'($urandom(seed));
    process::self().srandom(seed);
    $display("stimulus seed %0d", seed);
  endtask

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "reset_values";
    seed_stimulus(test);
    m_reset();
    m_tpl_commit = 0;
    for (int b = 0; b < 2; b++) for (int i = 0; i < 256; i++) m_tpl_written[b][i] = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #1;
      if (pready !== 1'b0) fail("PREADY high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    case (test)
      "reset_values": t_reset_values();
      "access": t_access();
      "legal": t_legal();
      "pstrb": t_pstrb();
      "w1c": t_w1c();
      "stat": t_stat();
      "cmd": t_cmd();
      "tpl": t_tpl();
      "tpl_stats": t_tpl_stats();
      "limits": t_limits();
      "ring": t_ring();
      "strb_zero": t_strb_zero();
      "tpl_sign": t_tpl_sign();
      "back_to_back": t_back_to_back();
      "bins_max": t_bins_max();
      "reset_mid": t_reset_mid();
      "random": t_random();
      "header": t_header();
      default: fail({"unknown test ", test});
    endcase
    idle(4);
    $display("TEST PASSED: %s", test);
    $finish;
  end

endmodule
