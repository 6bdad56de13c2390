// ============================================================================
// tb_mdt_tdc.sv : mdt_tdc unit testbench and event model
// ============================================================================

`timescale 1ns / 1ps

module tb_mdt_tdc;

  import mdt_dv_pkg::*;

  // Bench-local xorshift draw, one state word per stream
  function automatic int rng_below(inout longint unsigned state, input int limit);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return (limit <= 0) ? 0 : int'(state % longint'(limit));
  endfunction

  localparam int NC = 16;
  localparam int WATCHDOG = 600000;
  localparam int EVENT_TO_FIFO = 3;
  localparam int CLOSE_TO_PULSE = 6;
  localparam int FIFO_DEPTH = 16;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  always #6.25 clk = ~clk;

  logic [NC-1:0] tdc_valid;
  logic [NC*16-1:0] tdc_time;
  logic [NC-1:0] tdc_last;
  logic [NC-1:0] seq_owed;
  logic seq_fire, seq_frame_start, seq_acq, seq_buf, seq_last_shot;
  logic [7:0] seq_dither;
  logic [MDT_SNAP_W-1:0] sch_acq_snap;
  logic hst_sweep_busy;
  logic [NC-1:0] hst_tdc_pop;
  wire [NC-1:0] tdc_hst_valid;
  wire [NC*MDT_EVT_W-1:0] tdc_hst_data;
  wire tdc_frame_closed;
  wire [15:0] tdc_frame_drops;
  wire [NC-1:0] tdc_drop;
  wire [NC*MDT_RATE_W-1:0] tdc_rate;
  wire [2*NC*MDT_CNT_W-1:0] tdc_early;
  wire [2*NC*MDT_ACC_W-1:0] tdc_accepted;

  mdt_tdc #(
      .NUM_CHANNELS(NC)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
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

  function automatic logic [MDT_SNAP_W-1:0] snap_of(mdt_cfg_t cfg);
    logic [MDT_SNAP_W-1:0] s = '0;
    s[MDT_CFG_SIZE_LSB+:2]    = cfg.size;
    s[MDT_CFG_BINW_LSB+:2]    = cfg.binw;
    s[MDT_CFG_GATE_LSB+:16]   = cfg.gate;
    s[MDT_CFG_MODE_LSB+:3]    = cfg.mode;
    s[MDT_CFG_SHOTS_LSB+:12]  = cfg.shots;
    s[MDT_CFG_PERIOD_LSB+:16] = cfg.period;
    s[MDT_CFG_LAT_LSB+:8]     = cfg.lat;
    s[MDT_CFG_CHEN_LSB+:16]   = cfg.chen;
    return s;
  endfunction

  function automatic mdt_cfg_t cfg_of_snap(logic [MDT_SNAP_W-1:0] s);
    mdt_cfg_t cfg = cfg_default();
    cfg.size   = s[MDT_CFG_SIZE_LSB+:2];
    cfg.binw   = s[MDT_CFG_BINW_LSB+:2];
    cfg.gate   = s[MDT_CFG_GATE_LSB+:16];
    cfg.mode   = s[MDT_CFG_MODE_LSB+:3];
    cfg.shots  = s[MDT_CFG_SHOTS_LSB+:12];
    cfg.period = s[MDT_CFG_PERIOD_LSB+:16];
    cfg.lat    = s[MDT_CFG_LAT_LSB+:8];
    cfg.chen   = s[MDT_CFG_CHEN_LSB+:16];
    return cfg;
  endfunction

  // --------------------------------------------------------------------------
  // TDC port driver from a per-cycle schedule
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    logic        last;
    logic [15:0] ts;
  } port_t;

  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  port_t sched[longint];

  function automatic longint key(int cycle, int c);
    return longint'(cycle) * NC + c;
  endfunction

  // The first event put on a cycle stays; a last-of-shot joins any event
  function automatic void put_event(int cycle, int c, int ts);
    port_t p;
    p = sched.exists(key(cycle, c)) ? sched[key(cycle, c)] : '0;
    if (p.valid) return;
    p.valid = 1'b1;
    p.ts = 16'(ts);
    sched[key(cycle, c)] = p;
  endfunction

  function automatic void put_last(int cycle, int c);
    port_t p;
    p = sched.exists(key(cycle, c)) ? sched[key(cycle, c)] : '0;
    p.last = 1'b1;
    sched[key(cycle, c)] = p;
  endfunction

  always @(posedge clk) begin
    #1;
    for (int c = 0; c < NC; c++) begin
      port_t p;
      p = sched.exists(key(cyc, c)) ? sched[key(cyc, c)] : '0;
      if (sched.exists(key(cyc, c))) sched.delete(key(cyc, c));
      tdc_valid[c] = p.valid;
      tdc_last[c] = p.last;
      tdc_time[c*16+:16] = p.valid ? p.ts : 16'(cyc * 7919);
    end
  end

  // Owed last-of-shot as mdt_seq shows it: high from owed_from to the cycle
  // of the owed last-of-shot, low after it
  int owed_from [NC];
  int owed_until[NC];

  always @(posedge clk) begin
    #1;
    for (int c = 0; c < NC; c++) seq_owed[c] = (cyc >= owed_from[c]) && (cyc <= owed_until[c]);
  end

  // --------------------------------------------------------------------------
  // Histogram-side pop model
  // --------------------------------------------------------------------------
  int pop_permille;
  bit pop_alternate;
  longint unsigned rs_pop;

  // --------------------------------------------------------------------------
  // Reference model, evaluated in the middle of each cycle
  // --------------------------------------------------------------------------
  typedef struct {
    int cycle;
    int frame;
    logic [11:0] evt;
  } push_t;

  // shot state
  int m_fire, m_close_cycles;
  bit m_any_fire;
  bit [NC-1:0] m_live, m_used;
  bit m_first, m_tag;
  mdt_cfg_t m_cfg[2];
  int m_frame, m_frame_of_tag[2];
  // frame close
  bit m_pending;
  bit [NC-1:0] m_wait;
  int m_pend_frame;
  int exp_close[$];
  int exp_close_frame[$];
  // FIFO
  logic [11:0] m_fifo[NC][$];
  push_t m_pipe[NC][$];
  bit [NC-1:0] exp_drop;
  // counts
  int m_acc[int][NC], m_drp[int][NC], m_oog[int][NC];
  int m_early[2][NC];
  // accepted events per buffer, compared every cycle
  localparam int ACC_MAX = (1 << MDT_ACC_W) - 1;
  int m_accb[2][NC];
  int acc_skip;
  int n_acc_checks, n_acc_nonzero;
  logic [MDT_RATE_W-1:0] m_rate[NC];
  bit m_rate_known;
  // statistics of the run
  int n_taken, n_kept, n_drop, n_oog, n_early, n_closed, n_popped;
  int n_off_disabled, n_off_idle, n_off_sweep, n_off_closed, n_off_used, n_off_owed;
  int n_bin_first, n_bin_last;
  int last_close_cycle;

  task automatic model_reset();
    m_any_fire = 0;
    m_fire = 0;
    m_close_cycles = 0;
    m_live = '0;
    m_used = '0;
    m_first = 0;
    m_tag = 0;
    m_pending = 0;
    m_wait = '0;
    exp_close.delete();
    exp_close_frame.delete();
    for (int c = 0; c < NC; c++) begin
      m_fifo[c].delete();
      m_pipe[c].delete();
      m_rate[c] = '0;
      m_early[0][c] = 0;
      m_early[1][c] = 0;
      m_accb[0][c] = 0;
      m_accb[1][c] = 0;
    end
    acc_skip = 0;
    exp_drop = '0;
    m_rate_known = 1;
  endtask

  task automatic expect_eq(string what, longint got, longint want);
    if (got != want) dv_fail($sformatf("cycle %0d: %s is %0d, model %0d", cyc, what, got, want));
  endtask

  function automatic int sat(int v);
    return (v > 65535) ? 65535 : v;
  endfunction

  // Model reset, released one edge after rst_n as by the unit's reset
  // stage. It is built here and not taken from dut.tdc_rst_n, so that a
  // unit leaving reset on another edge disagrees with the model.
  logic m_rst_n = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_rst_n <= 1'b0;
    else m_rst_n <= 1'b1;
  end

  always @(negedge clk) begin
    if (!m_rst_n) begin
      model_reset();
      hst_tdc_pop = '0;
    end else begin
      bit fire;
      bit in_gate;
      fire = seq_fire && seq_acq;

      // pops of this cycle
      for (int c = 0; c < NC; c++) begin
        bit pop;
        pop = tdc_hst_valid[c] && (rng_below(rs_pop, 1000) < pop_permille) &&
            (!pop_alternate || (cyc % 2 == 0));
        hst_tdc_pop[c] = pop;
      end

      // outputs of this cycle
      for (int c = 0; c < NC; c++) begin
        expect_eq($sformatf("tdc_hst_valid[%0d]", c), tdc_hst_valid[c], m_fifo[c].size() != 0);
        if (m_fifo[c].size() != 0)
          expect_eq($sformatf("tdc_hst_data[%0d]", c), tdc_hst_data[c*12+:12], m_fifo[c][0]);
        expect_eq($sformatf("tdc_drop[%0d]", c), tdc_drop[c], exp_drop[c]);
      end
      if (exp_close.size() != 0 && exp_close[0] < cyc) dv_fail("model close time passed");
      if (exp_close.size() != 0 && exp_close[0] == cyc) begin
        int fr;
        int total;
        bit b;
        fr = exp_close_frame[0];
        void'(exp_close.pop_front());
        void'(exp_close_frame.pop_front());
        if (!tdc_frame_closed) dv_fail($sformatf("cycle %0d: tdc_frame_closed missing", cyc));
        total = 0;
        for (int c = 0; c < NC; c++) total += sat(m_drp[fr][c]);
        expect_eq("tdc_frame_drops", tdc_frame_drops, sat(total));
        b = m_frame_of_tag[1] == fr;
        for (int c = 0; c < NC; c++)
        expect_eq($sformatf("tdc_early[%0d][%0d]", b, c), tdc_early[(b*NC+c)*12+:12],
                  m_early[b][c]);
        n_closed++;
        last_close_cycle = cyc;
        m_acc.delete(fr);
        m_drp.delete(fr);
        m_oog.delete(fr);
      end else if (tdc_frame_closed) begin
        dv_fail($sformatf("cycle %0d: unexpected tdc_frame_closed", cyc));
      end
      // the rate registers latch two cycles ahead of the close pulse
      if (exp_close.size() != 0 && exp_close[0] == cyc + 2) begin
        int fr;
        fr = exp_close_frame[0];
        for (int c = 0; c < NC; c++)
        m_rate[c] = {16'(sat(m_oog[fr][c])), 16'(sat(m_drp[fr][c])), 16'(sat(m_acc[fr][c]))};
      end
      if (m_rate_known)
        for (int c = 0; c < NC; c++)
        expect_eq($sformatf("tdc_rate[%0d]", c), tdc_rate[c*48+:48], m_rate[c]);

      // accepted counts hold the pushes up to the previous cycle
      if (acc_skip > 0) begin
        acc_skip--;
      end else begin
        for (int b = 0; b < 2; b++)
        for (int c = 0; c < NC; c++) begin
          expect_eq($sformatf("tdc_accepted[%0d][%0d]", b, c),
                    tdc_accepted[(b*NC+c)*MDT_ACC_W+:MDT_ACC_W], m_accb[b][c]);
          n_acc_checks++;
          if (m_accb[b][c] != 0) n_acc_nonzero++;
        end
      end

      // FIFO: occupancy at the start of the cycle decides a drop
      exp_drop = '0;
      for (int c = 0; c < NC; c++) begin
        bit full;
        full = (m_fifo[c].size() == FIFO_DEPTH);
        if (hst_tdc_pop[c]) begin
          void'(m_fifo[c].pop_front());
          n_popped++;
        end
        if (m_pipe[c].size() != 0 && m_pipe[c][0].cycle == cyc) begin
          push_t p;
          p = m_pipe[c].pop_front();
          if (full) begin
            exp_drop[c] = 1'b1;
            m_drp[p.frame][c]++;
            n_drop++;
          end else begin
            m_fifo[c].push_back(p.evt);
            m_acc[p.frame][c]++;
            if (m_accb[p.evt[11]][c] < ACC_MAX) m_accb[p.evt[11]][c]++;
          end
        end
      end

      // events of this cycle against the shot before any fire in it
      in_gate = m_any_fire && (cyc > m_fire) && (cyc <= m_fire + m_close_cycles);
      for (int c = 0; c < NC; c++) begin
        bit open, take, closing;
        open = m_live[c] && in_gate;
        take = tdc_valid[c] && open && seq_acq && !hst_sweep_busy && !seq_owed[c] &&
            !(m_first && m_used[c]);
        if (tdc_valid[c] && !take) begin
          if (seq_owed[c]) n_off_owed++;
          else if (!m_live[c] && m_any_fire && !m_cfg[m_tag].chen[c]) n_off_disabled++;
          else if (!seq_acq) n_off_idle++;
          else if (hst_sweep_busy) n_off_sweep++;
          else if (!open) n_off_closed++;
          else n_off_used++;
        end
        if (take) begin
          int diff, bin;
          mdt_cfg_t cfg;
          cfg = m_cfg[m_tag];
          n_taken++;
          m_used[c] = 1;
          diff = int'(tdc_time[c*16+:16]) - int'(cfg.gate);
          if (diff < 0) begin
            if (m_first) begin
              if (m_early[m_tag][c] < 4095) m_early[m_tag][c]++;
              n_early++;
            end
          end else begin
            bin = diff >> cfg.binw;
            if (bin >= cfg_bins(cfg)) begin
              m_oog[m_frame][c]++;
              n_oog++;
            end else begin
              push_t p;
              p.cycle = cyc + EVENT_TO_FIFO;
              p.frame = m_frame;
              p.evt   = {m_tag, 11'(bin)};
              m_pipe[c].push_back(p);
              n_kept++;
              if (bin == 0) n_bin_first++;
              if (bin == cfg_bins(cfg) - 1) n_bin_last++;
            end
          end
        end
        closing = open && ((tdc_last[c] && !seq_owed[c]) || fire || (cyc == m_fire + m_close_cycles));
        if (closing) m_live[c] = 0;
      end

      // frame close once every armed channel has closed
      if (m_pending) begin
        bit [NC-1:0] still;
        for (int c = 0; c < NC; c++)
        still[c] = m_wait[c] && m_live[c] && in_gate && (cyc < m_fire + m_close_cycles);
        if (still == '0) begin
          exp_close.push_back(cyc + CLOSE_TO_PULSE);
          exp_close_frame.push_back(m_pend_frame);
          m_pending = 0;
        end
      end

      // a fire opens the next shot
      if (fire) begin
        mdt_cfg_t cfg;
        cfg = cfg_of_snap(sch_acq_snap);
        if (seq_frame_start) begin
          m_frame++;
          m_frame_of_tag[seq_buf] = m_frame;
          for (int c = 0; c < NC; c++) begin
            m_early[seq_buf][c] = 0;
            m_accb[seq_buf][c]  = 0;
            m_acc[m_frame][c]   = 0;
            m_drp[m_frame][c]   = 0;
            m_oog[m_frame][c]   = 0;
          end
        end
        m_cfg[seq_buf] = cfg;
        m_tag = seq_buf;
        m_first = cfg.mode[MDT_MODE_FIRST];
        m_fire = cyc;
        m_any_fire = 1;
        m_close_cycles = cfg_close_cycles(cfg, int'(seq_dither));
        m_live = cfg.chen;
        m_used = '0;
        if (seq_last_shot) begin
          m_pending = 1;
          m_wait = cfg.chen;
          m_pend_frame = m_frame;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer stand-in
  // --------------------------------------------------------------------------
  longint unsigned rs;
  mdt_cfg_t cur_cfg;

  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #2;
    end
  endtask

  // Event generation of one shot, per channel
  int gen_events;  // events per channel and shot, upper bound
  int gen_pre;  // timestamps from gate - pre
  int gen_post;  // to gate + N BINW + post
  int gen_last_lo, gen_last_hi;  // last-of-shot offset after the fire
  int gen_after_last;  // permille of channels with an event after last-of-shot
  int gen_tail;  // events up to this many cycles past the gate end
  bit gen_all_channels;  // also drive disabled channels

  task automatic gen_shot(mdt_cfg_t cfg, int fire_cycle, int dither);
    int span_hi, k;
    k = cfg_close_cycles(cfg, dither);
    span_hi = int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg) + gen_post;
    for (int c = 0; c < NC; c++) begin
      int last_off, n;
      if (!cfg.chen[c] && !gen_all_channels) continue;
      last_off = gen_last_lo + rng_below(rs, gen_last_hi - gen_last_lo + 1);
      n = rng_below(rs, gen_events + 1);
      for (int i = 0; i < n; i++) begin
        int off, ts;
        off = 1 + rng_below(rs, (last_off < k + gen_tail) ? last_off : k + gen_tail);
        ts  = int'(cfg.gate) - gen_pre + rng_below(rs, span_hi - int'(cfg.gate) + gen_pre);
        if (ts < 0) ts = 0;
        if (ts > 65535) ts = 65535;
        put_event(fire_cycle + off, c, ts);
      end
      put_last(fire_cycle + last_off, c);
      if (rng_below(rs, 1000) < gen_after_last)
        put_event(fire_cycle + last_off + 1 + rng_below(rs, 5), c, int'(cfg.gate));
    end
  endtask

  task automatic fire_shot(mdt_cfg_t cfg, bit buffer_index, bit first, bit last, int dither);
    seq_fire = 1'b1;
    seq_frame_start = first;
    seq_dither = 8'(dither);
    seq_acq = 1'b1;
    seq_buf = buffer_index;
    seq_last_shot = last;
    sch_acq_snap = snap_of(cfg);
  endtask

  // One frame: shots every period, events from gen_shot, acquisition low
  // for one cycle behind the frame
  task automatic run_frame(mdt_cfg_t cfg, bit buffer_index, bit generate_events = 1);
    cur_cfg = cfg;
    for (int s = 0; s < cfg.shots; s++) begin
      int dither;
      dither = cfg.mode[MDT_MODE_DITHER] ? rng_below(rs, 256) : 0;
      fire_shot(cfg, buffer_index, s == 0, s == cfg.shots - 1, dither);
      if (generate_events) gen_shot(cfg, cyc, dither);
      step();
      seq_fire = 1'b0;
      seq_frame_start = 1'b0;
      step(int'(cfg.period) - 1);
    end
    seq_acq = 1'b0;
    step();
  endtask

  task automatic drain(int cycles = 200);
    int saved = pop_permille;
    pop_permille = 1000;
    step(cycles);
    pop_permille = saved;
    for (int c = 0; c < NC; c++)
      if (m_fifo[c].size() != 0 || m_pipe[c].size() != 0) dv_fail("events left after drain");
    if (exp_close.size() != 0 || m_pending) dv_fail("frame close still expected after drain");
  endtask

  function automatic mdt_cfg_t make_cfg(int size, int binw, int gate, bit first, int shots,
                                        int period, logic [15:0] chen, int lat = 16,
                                        bit dither = 0);
    mdt_cfg_t cfg = cfg_default();
    cfg.size = 2'(size);
    cfg.binw = 2'(binw);
    cfg.gate = 16'(gate);
    cfg.mode = (first ? (3'b1 << MDT_MODE_FIRST) : 3'b0) | (dither ? (3'b1 << MDT_MODE_DITHER) : 3'b0);
    cfg.shots = 12'(shots);
    cfg.period = 16'(period);
    cfg.lat = 8'(lat);
    cfg.chen = chen;
    return cfg;
  endfunction

  task automatic gen_defaults();
    gen_events = 4;
    gen_pre = 50;
    gen_post = 50;
    gen_last_lo = 20;
    gen_last_hi = 200;
    gen_after_last = 0;
    gen_tail = 100000;
    gen_all_channels = 0;
    pop_permille = 1000;
    pop_alternate = 0;
  endtask

  // --------------------------------------------------------------------------
  // Test cases
  // --------------------------------------------------------------------------
  task automatic t_gating();
    mdt_cfg_t cfg;
    gen_all_channels = 1;
    gen_after_last = 500;
    gen_events = 8;
    gen_tail = 10;
    // events before any frame
    for (int i = 0; i < 40; i++) put_event(cyc + 2 + i, i % NC, 300);
    step(60);
    cfg = make_cfg(0, 0, 100, 0, 6, 300, 16'h5A5A);
    run_frame(cfg, 0);
    // events between frames
    for (int i = 0; i < 20; i++) put_event(cyc + 2 + i, i % NC, 300);
    step(30);
    // sweep busy over part of a frame
    fork
      begin
        step(350);
        hst_sweep_busy = 1'b1;
        step(400);
        hst_sweep_busy = 1'b0;
      end
      run_frame(make_cfg(1, 1, 40, 0, 5, 320, 16'hF00F), 1);
    join
    drain();
    if (n_off_disabled == 0 || n_off_idle == 0 || n_off_sweep == 0 || n_off_closed == 0)
      dv_fail($sformatf(
              "gating cases not reached: disabled %0d idle %0d sweep %0d closed %0d",
              n_off_disabled,
              n_off_idle,
              n_off_sweep,
              n_off_closed
              ));
  endtask

  task automatic t_first_photon();
    gen_events = 5;
    gen_pre = 400;
    for (int f = 0; f < 4; f++) begin
      run_frame(make_cfg(f % 4, f % 3, 300 + 50 * f, 1, 12, 260, 16'hFFFF >> f, 16, 1), f[0]);
    end
    drain();
    if (n_early < 20 || n_off_used == 0)
      dv_fail($sformatf("first-photon cases not reached: early %0d later %0d", n_early, n_off_used
              ));
    // early counts stay readable for both buffers after their frames closed
    for (int b = 0; b < 2; b++) begin
      int sum = 0;
      for (int c = 0; c < NC; c++) sum += tdc_early[(b*NC+c)*12+:12];
      if (sum == 0) dv_fail($sformatf("no early count held for buffer %0d", b));
    end
  endtask

  task automatic t_multi_event();
    int frame = 0;
    for (int size = 0; size < 4; size++) begin
      for (int binw = 0; binw < 4; binw++) begin
        mdt_cfg_t cfg;
        int n_bins, w, gate, fire_cycle;
        cfg = make_cfg(size, binw, 37 * (size + 1) * (binw + 1), 0, 2, 1200, 16'hFFFF);
        n_bins = 256 << size;
        w = 1 << binw;
        gate = int'(cfg.gate);
        // edges of the gate on the first shot, scheduled before the fire
        fire_cycle = cyc;
        for (int c = 0; c < NC; c++) begin
          put_event(fire_cycle + 2, c, gate - 1);
          put_event(fire_cycle + 3, c, gate);
          put_event(fire_cycle + 4, c, gate + w - 1);
          put_event(fire_cycle + 5, c, gate + (n_bins - 1) * w);
          put_event(fire_cycle + 6, c, gate + n_bins * w - 1);
          put_event(fire_cycle + 7, c, gate + n_bins * w);
          put_event(fire_cycle + 8, c, 65535);
        end
        gen_last_lo = 30;
        gen_last_hi = 1100;
        gen_events  = 6;
        run_frame(cfg, frame[0]);
        frame++;
      end
    end
    drain(400);
    if (n_bin_first < 16 * 16 * 2 || n_bin_last < 16 * 16 * 2)
      dv_fail($sformatf("edge bins not reached: first %0d last %0d", n_bin_first, n_bin_last));
  endtask

  task automatic t_fifo_full();
    gen_events   = 60;
    gen_last_lo  = 60;
    gen_last_hi  = 80;
    pop_permille = 120;
    for (int f = 0; f < 4; f++) run_frame(make_cfg(1, 2, 0, 0, 5, 100, 16'hFFFF, 4), f[0]);
    drain(400);
    if (n_drop == 0) dv_fail("no drop with a stalled pop side");
  endtask

  task automatic t_burst();
    mdt_cfg_t cfg;
    // every channel one event per cycle for 16 cycles, pop every cycle
    cfg = make_cfg(3, 3, 0, 0, 4, 200, 16'hFFFF);
    fork
      run_frame(cfg, 0, 0);
      begin
        for (int s = 0; s < 4; s++) begin
          int f = cyc;
          for (int i = 0; i < 16; i++)
          for (int c = 0; c < NC; c++) put_event(f + 2 + i, c, 100 * i + c);
          for (int c = 0; c < NC; c++) put_last(f + 40, c);
          step(200);
        end
      end
    join
    // bursts of 4 back to back, one event per 4 cycles on average, all on one bin,
    // against a pop side that takes one event every other cycle
    pop_alternate = 1;
    cfg = make_cfg(3, 0, 0, 0, 2, 1100, 16'hFFFF, 255);
    fork
      run_frame(cfg, 1, 0);
      begin
        for (int s = 0; s < 2; s++) begin
          int f = cyc;
          for (int i = 0; i < 240; i++)
          if ((i % 16) < 4) for (int c = 0; c < NC; c++) put_event(f + 2 + i, c, 777);
          for (int c = 0; c < NC; c++) put_last(f + 300, c);
          step(1100);
        end
      end
    join
    drain();
    if (n_drop != 0) dv_fail($sformatf("%0d events lost at the specified rate", n_drop));
    if (n_kept != 4 * 16 * 16 + 2 * 60 * 16) dv_fail($sformatf("%0d events kept", n_kept));
  endtask

  task automatic t_gate_close();
    mdt_cfg_t cfg;
    int fire_cycle, close_cycles;
    // 512 and 2,048 bins: a foreign photon at the end of the TDC range with the
    // last-of-shot, on the last shot
    for (int size = 1; size < 4; size += 2) begin
      cfg = make_cfg(size, 3, 1024, 0, 3, 1000, 16'hFFFF, 16, 1);
      for (int s = 0; s < 3; s++) begin
        int dither = 200 + s;
        fire_shot(cfg, size == 1, s == 0, s == 2, dither);
        fire_cycle   = cyc;
        close_cycles = cfg_close_cycles(cfg, dither);
        for (int c = 0; c < NC; c++) begin
          put_event(fire_cycle + close_cycles, c, 1024 + 10);
          put_event(fire_cycle + close_cycles + 1, c, 1024 + 20);
          put_event(fire_cycle + 16 + 655 + c, c, 65535);
          put_last(fire_cycle + 16 + 655 + c, c);
        end
        step();
        seq_fire = 1'b0;
        seq_frame_start = 1'b0;
        step(999);
      end
      if (last_close_cycle != fire_cycle + close_cycles + CLOSE_TO_PULSE)
        dv_fail($sformatf(
                "frame closed %0d cycles after the last fire, gate end %0d",
                last_close_cycle - fire_cycle,
                close_cycles
                ));
      seq_acq = 1'b0;
      step();
    end
    // spans of 100 k - 1, 100 k and 100 k + 1 LSBs around the ceiling step
    for (int gate = 3; gate <= 5; gate++) begin
      cfg = make_cfg(1, 3, gate, 0, 1, 400, 16'hFFFF, 7);
      fire_shot(cfg, gate[0], 1, 1, 0);
      fire_cycle   = cyc;
      close_cycles = cfg_close_cycles(cfg, 0);
      for (int c = 0; c < NC; c++) begin
        put_event(fire_cycle + close_cycles - 1, c, gate + 2 * c);
        put_event(fire_cycle + close_cycles, c, gate + 8 * c + 100);
        put_event(fire_cycle + close_cycles + 1, c, gate + 300);
      end
      step();
      seq_fire = 1'b0;
      seq_frame_start = 1'b0;
      step(399);
      if (last_close_cycle != fire_cycle + close_cycles + CLOSE_TO_PULSE)
        dv_fail($sformatf(
                "gate %0d: frame closed %0d cycles after the fire, gate end %0d",
                gate,
                last_close_cycle - fire_cycle,
                close_cycles
                ));
    end
    // last-of-shot ahead of the gate end closes the frame earlier
    cfg = make_cfg(3, 3, 1024, 0, 1, 1000, 16'h0003, 16);
    fire_shot(cfg, 0, 1, 1, 0);
    fire_cycle = cyc;
    put_last(fire_cycle + 50, 0);
    put_last(fire_cycle + 60, 1);
    step();
    seq_fire = 1'b0;
    seq_frame_start = 1'b0;
    step(300);
    if (last_close_cycle != fire_cycle + 60 + CLOSE_TO_PULSE)
      dv_fail("frame close did not follow the last last-of-shot");
    seq_acq = 1'b0;
    drain();
  endtask

  task automatic t_rate_latch();
    int snap_rate[NC];
    gen_events = 30;
    gen_pre = 0;
    gen_post = 3000;
    pop_permille = 100;
    for (int f = 0; f < 6; f++) begin
      run_frame(make_cfg(3, (f % 2) ? 3 : 2, 64 * f, 0, 4 + f, 250, 16'hFFFF, 8), f[0]);
    end
    drain(400);
    if (n_oog == 0 || n_drop == 0) dv_fail("rate latch test saw no out-of-gate or no drop");
    if (n_closed != 6) dv_fail($sformatf("%0d frame closes, expected 6", n_closed));
  endtask

  task automatic t_reset();
    mdt_cfg_t cfg;
    gen_events = 20;
    pop_permille = 200;
    cfg = make_cfg(2, 1, 50, 1, 8, 200, 16'hFFFF, 16, 1);
    fork
      run_frame(cfg, 0);
      begin
        step(900);
        #3;
        rst_n = 1'b0;
        #1;
        if (tdc_hst_valid != '0 || tdc_frame_closed) dv_fail("outputs not cleared by reset");
      end
    join_any
    disable fork;
    seq_fire = 1'b0;
    seq_frame_start = 1'b0;
    seq_acq = 1'b0;
    sched.delete();
    step(4);
    rst_n = 1'b1;
    cfg = make_cfg(0, 0, 10, 0, 3, 150, 16'hFFFF, 16);

    // Events and a fire in the first cycle after rst_n, which the unit's
    // reset stage spends, then events in the gate of that fire
    tdc_valid = '1;
    fire_shot(cfg, 0, 1, 0, 0);
    for (int c = 0; c < NC; c++) put_event(cyc + 1, c, 20 + c);
    step();

    // The frame starts in the unit's first cycle
    fire_shot(cfg, 1, 1, 0, 0);
    for (int c = 0; c < NC; c++) put_event(cyc + 1, c, 20 + c);
    step();
    seq_fire = 1'b0;
    seq_frame_start = 1'b0;
    step(149);
    fire_shot(cfg, 1, 0, 0, 0);
    step();
    seq_fire = 1'b0;
    step(149);
    fire_shot(cfg, 1, 0, 1, 0);
    step();
    seq_fire = 1'b0;
    step(149);
    seq_acq = 1'b0;
    drain();
    if (n_closed != 1) dv_fail("frame after reset did not close");
  endtask

  // Accepted counts near 2^23 - 1: three channels of buffer 1 are preset
  // through the hierarchy in a quiet part of a frame, because counting there
  // takes millions of cycles
  task automatic t_accepted();
    mdt_cfg_t cfg;
    int fire_cycle;
    cfg = make_cfg(3, 0, 0, 0, 6, 300, 16'hFFFF, 16);
    // A frame on buffer 0 whose counts must stay untouched
    gen_events = 6;
    run_frame(make_cfg(1, 1, 10, 0, 3, 300, 16'hFFFF, 16), 0);
    fire_shot(cfg, 1, 1, 0, 0);
    step();
    seq_fire = 1'b0;
    seq_frame_start = 1'b0;
    step(150);
    acc_skip = 3;
    $assertoff;
    force dut.g_chan[0].u_chan.g_acc[1].tdc_acc_count = 23'(ACC_MAX - 30);
    force dut.g_chan[5].u_chan.g_acc[1].tdc_acc_count = 23'(ACC_MAX);
    force dut.g_chan[15].u_chan.g_acc[1].tdc_acc_count = 23'(ACC_MAX - 250);
    m_accb[1][0]  = ACC_MAX - 30;
    m_accb[1][5]  = ACC_MAX;
    m_accb[1][15] = ACC_MAX - 250;
    step();
    release dut.g_chan[0].u_chan.g_acc[1].tdc_acc_count;
    release dut.g_chan[5].u_chan.g_acc[1].tdc_acc_count;
    release dut.g_chan[15].u_chan.g_acc[1].tdc_acc_count;
    step(2);
    $asserton;
    step(138);
    // Five shots of 40 in-gate events on every channel
    for (int s = 1; s < 6; s++) begin
      fire_shot(cfg, 1, 0, s == 5, 0);
      fire_cycle = cyc;
      for (int i = 0; i < 40; i++)
      for (int c = 0; c < NC; c++) put_event(fire_cycle + 2 + i, c, 50 * i + c);
      for (int c = 0; c < NC; c++) put_last(fire_cycle + 60, c);
      step();
      seq_fire = 1'b0;
      step(299);
    end
    seq_acq = 1'b0;
    drain();
    expect_eq("saturated count of channel 0", tdc_accepted[(NC+0)*MDT_ACC_W+:MDT_ACC_W], ACC_MAX);
    expect_eq("saturated count of channel 5", tdc_accepted[(NC+5)*MDT_ACC_W+:MDT_ACC_W], ACC_MAX);
    expect_eq("count of channel 15", tdc_accepted[(NC+15)*MDT_ACC_W+:MDT_ACC_W], m_accb[1][15]);
    if (m_accb[1][15] >= ACC_MAX || m_accb[1][1] < 100)
      dv_fail(
          $sformatf(
          "preset counts not exercised: channel 15 %0d, channel 1 %0d", m_accb[1][15], m_accb[1][1]
          ));
    // The next frame on buffer 1 starts from zero
    run_frame(make_cfg(0, 0, 10, 1, 2, 200, 16'h0001, 16), 1);
    drain();
    if (tdc_accepted[(NC+0)*MDT_ACC_W+:MDT_ACC_W] > 2)
      dv_fail("count not cleared by the next frame");
  endtask

  task automatic t_random();
    for (int f = 0; f < 16; f++) begin
      mdt_cfg_t cfg;
      cfg = make_cfg(
          rng_below(
              rs, 4
          ),
          rng_below(
              rs, 4
          ),
          rng_below(
              rs, 2000
          ),
          rng_below(
              rs, 2
          ),
          1 + rng_below(
              rs, 6
          ),
          150 + rng_below(
              rs, 900
          ),
          16'(1 + rng_below(
              rs, 65535
          )),
          rng_below(
              rs, 40
          ),
          rng_below(
              rs, 2)
      );
      gen_events = rng_below(rs, 12);
      gen_last_lo = 5;
      gen_last_hi = int'(cfg.period) - 3;
      gen_after_last = 200;
      gen_tail = 20;
      gen_all_channels = 1;
      pop_permille = 100 + rng_below(rs, 900);
      run_frame(cfg, f[0]);
    end
    drain(400);
  endtask

  // A channel's shot times out in mdt_seq and its last-of-shot arrives in the
  // next shot, one cycle or 500 cycles after the fire, or never. The owed
  // last-of-shot and the events before it are discarded, later events count.
  // One shot per frame, so each shot's accepted events are read per frame.
  task automatic t_late_last();
    int offsets[3] = '{1, 500, -1};
    logic [15:0] masks[2] = '{16'h0020, 16'hFFFF};
    int frame = 0;
    for (int first = 0; first < 2; first++) begin
      foreach (masks[m]) begin
        foreach (offsets[o]) begin
          mdt_cfg_t cfg;
          int fire_a, fire_b, fire_c, per_shot;
          cfg = make_cfg(3, 3, 40000, first[0], 1, 1025, 16'hFFFF, 16);
          per_shot = first ? 1 : 3;

          // frame A: late channels give no last-of-shot
          fire_shot(cfg, 0, 1, 1, 0);
          fire_a = cyc;
          for (int c = 0; c < NC; c++) begin
            for (int i = 1; i <= 3; i++) put_event(fire_a + 10 * i, c, 41000 + 100 * i + c);
            if (!masks[m][c]) put_last(fire_a + 40, c);
            else begin
              owed_from[c]  = fire_a + MDT_SHOT_TIMEOUT;
              owed_until[c] = -2;
            end
          end
          step();
          seq_fire = 1'b0;
          seq_frame_start = 1'b0;
          step(MDT_SHOT_TIMEOUT);
          check_late_frame(0, masks[m], per_shot, per_shot, "timed-out frame");

          // frame B: the owed last-of-shot comes at the offset
          fire_shot(cfg, 1, 1, 1, 0);
          fire_b = cyc;
          for (int c = 0; c < NC; c++) begin
            if (!masks[m][c]) begin
              for (int i = 1; i <= 3; i++) put_event(fire_b + 10 * i, c, 42000 + 100 * i + c);
              put_last(fire_b + 40, c);
            end else if (offsets[o] == 1) begin
              put_last(fire_b + 1, c);
              owed_until[c] = fire_b + 1;
              for (int i = 1; i <= 3; i++) put_event(fire_b + 10 * i, c, 42000 + 100 * i + c);
              put_last(fire_b + 40, c);
            end else if (offsets[o] == 500) begin
              for (int i = 1; i <= 4; i++) put_event(fire_b + 100 * i, c, 43000 + 100 * i + c);
              put_event(fire_b + 500, c, 43500 + c);
              put_last(fire_b + 500, c);
              owed_until[c] = fire_b + 500;
              for (int i = 1; i <= 3; i++) put_event(fire_b + 500 + 10 * i, c, 44000 + 10 * i + c);
              put_last(fire_b + 540, c);
            end else begin
              // never: the shot's own last-of-shot pays the debt, and mdt_seq
              // forgives the second timeout
              for (int i = 1; i <= 3; i++) put_event(fire_b + 10 * i, c, 42000 + 100 * i + c);
              put_last(fire_b + 40, c);
              owed_until[c] = fire_b + 40;
            end
          end
          step();
          seq_fire = 1'b0;
          seq_frame_start = 1'b0;
          step(MDT_SHOT_TIMEOUT);
          check_late_frame(1, masks[m], per_shot, (offsets[o] < 0) ? 0 : per_shot, "next frame");

          // frame C: every channel back in step
          fire_shot(cfg, 0, 1, 1, 0);
          fire_c = cyc;
          for (int c = 0; c < NC; c++) begin
            for (int i = 1; i <= 3; i++) put_event(fire_c + 10 * i, c, 45000 + 100 * i + c);
            put_last(fire_c + 40, c);
          end
          step();
          seq_fire = 1'b0;
          seq_frame_start = 1'b0;
          step(700);
          check_late_frame(0, masks[m], per_shot, per_shot, "frame after the debt");
          seq_acq = 1'b0;
          step();
          frame += 3;
        end
      end
    end
    drain();
    if (n_off_owed == 0) dv_fail("no event discarded as owed");
    if (n_closed != frame) dv_fail($sformatf("%0d frames closed, expected %0d", n_closed, frame));
  endtask

  task automatic check_late_frame(bit buffer_index, logic [15:0] late, int want_other,
                                  int want_late, string what);
    for (int c = 0; c < NC; c++) begin
      int got, want;
      got  = tdc_accepted[(buffer_index*NC+c)*MDT_ACC_W+:MDT_ACC_W];
      want = late[c] ? want_late : want_other;
      if (got != want)
        dv_fail($sformatf("%s: channel %0d accepted %0d events, expected %0d", what, c, got, want));
      if (tdc_rate[c*48+:16] != 16'(want))
        dv_fail(
            $sformatf(
            "%s: channel %0d CH_RATE accepted %0d, expected %0d", what, c, tdc_rate[c*48+:16], want
            ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  string test_name;

  initial begin
    rs = 64'h7DC0_0011;
    rs_pop = 64'h9090_1234;
    m_frame = 0;
    m_frame_of_tag[0] = -1;
    m_frame_of_tag[1] = -1;
    {n_taken, n_kept, n_drop, n_oog, n_early, n_closed, n_popped} = '0;
    {n_off_disabled, n_off_idle, n_off_sweep, n_off_closed, n_off_used, n_off_owed} = '0;
    for (int c = 0; c < NC; c++) begin
      owed_from[c]  = -1;
      owed_until[c] = -2;
    end
    seq_owed = '0;
    n_acc_checks = 0;
    n_acc_nonzero = 0;
    n_bin_first = 0;
    n_bin_last = 0;
    last_close_cycle = -1;
    seq_fire = 1'b0;
    seq_frame_start = 1'b0;
    seq_acq = 1'b0;
    seq_buf = 1'b0;
    seq_last_shot = 1'b0;
    seq_dither = '0;
    sch_acq_snap = snap_of(cfg_default());
    hst_sweep_busy = 1'b0;
    hst_tdc_pop = '0;
    tdc_valid = '0;
    tdc_last = '0;
    tdc_time = '0;
    gen_defaults();
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "gating";
    step(3);
    rst_n = 1'b1;
    step(2);
    case (test_name)
      "gating":       t_gating();
      "first_photon": t_first_photon();
      "multi_event":  t_multi_event();
      "fifo_full":    t_fifo_full();
      "burst":        t_burst();
      "gate_close":   t_gate_close();
      "rate_latch":   t_rate_latch();
      "reset":        t_reset();
      "random":       t_random();
      "accepted":     t_accepted();
      "late_last":    t_late_last();
      default:        dv_fail($sformatf("unknown test %s", test_name));
    endcase
    if (n_closed == 0 || n_popped == 0) dv_fail("no frame closed or no event delivered");
    if (n_acc_checks == 0 || n_acc_nonzero == 0) dv_fail("accepted counts never compared nonzero");
    $display(
        "tdc %s: taken %0d kept %0d popped %0d dropped %0d out-of-gate %0d early %0d frames %0d",
        test_name, n_taken, n_kept, n_popped, n_drop, n_oog, n_early, n_closed);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (cyc > WATCHDOG) dv_fail($sformatf("cycle watchdog at %0d cycles", WATCHDOG));
  end

endmodule
