// ============================================================================
// tb_mdt_seq.sv : mdt_seq unit testbench and shot model
// ============================================================================

`timescale 1ns / 1ps

module tb_mdt_seq;

  import mdt_dv_pkg::*;

  // Bench-local xorshift draw, one state word per stream
  function automatic int rng_below(inout longint unsigned state, input int limit);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return (limit <= 0) ? 0 : int'(state % longint'(limit));
  endfunction

  localparam int NC = 16;
  localparam int WATCHDOG = 400000;
  localparam int NEVER = -1;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  always #6.25 clk = ~clk;

  logic [NC-1:0] tdc_last;
  logic reg_run;
  logic [15:0] reg_seed;
  logic [MDT_SNAP_W-1:0] sch_acq_snap;
  logic sch_seq_pending;
  logic sch_seq_admit;
  logic sch_seq_buf;
  wire laser_fire, seq_fire;
  wire [7:0] laser_dither, seq_dither;
  wire [15:0] laser_shot_id;
  wire seq_acq, seq_buf, seq_last_shot, seq_frame_start, seq_shots_done;
  wire seq_shot_timeout, seq_stall;
  wire [  15:0] seq_stall_cycles;
  wire [NC-1:0] seq_owed;

  mdt_seq #(
      .NUM_CHANNELS(NC)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .seq_dither      (seq_dither),
      .seq_acq         (seq_acq),
      .seq_buf         (seq_buf),
      .seq_last_shot   (seq_last_shot),
      .seq_frame_start (seq_frame_start),
      .seq_shots_done  (seq_shots_done),
      .seq_shot_timeout(seq_shot_timeout),
      .seq_stall       (seq_stall),
      .seq_stall_cycles(seq_stall_cycles),
      .seq_owed        (seq_owed)
  );

  // --------------------------------------------------------------------------
  // Scheduler stand-in: two snapshot slots, acquiring slot while acquiring,
  // otherwise the pending one
  // --------------------------------------------------------------------------
  mdt_cfg_t slot_cfg[2];
  logic [MDT_SNAP_W-1:0] slot_snap[2];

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

  assign sch_acq_snap = seq_acq ? slot_snap[seq_buf] : slot_snap[sch_seq_buf];

  // --------------------------------------------------------------------------
  // Cycle count and TDC last-of-shot responder
  // --------------------------------------------------------------------------
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Delay of each channel's last-of-shot after the fire; NEVER leaves it out.
  // Like a TDC, a channel gives its last-of-shot in shot order, so a late one
  // pushes the following ones back.
  int last_delay[NC];
  int last_at[NC][$];
  int last_plan[longint];
  int fires_seen;
  longint unsigned rs;
  longint unsigned rs_tdc;
  bit random_delays;
  int delay_lo, delay_hi;
  int miss_permille;

  always @(posedge clk) begin
    #1;
    for (int c = 0; c < NC; c++) begin
      tdc_last[c] = (last_at[c].size() != 0) && (last_at[c][0] == cyc);
      if (tdc_last[c]) void'(last_at[c].pop_front());
    end
  end

  always @(negedge clk) begin
    if (rst_n && laser_fire) begin
      fires_seen++;
      for (int c = 0; c < NC; c++) begin
        int d;
        d = last_delay[c];
        if (random_delays) begin
          d = delay_lo + rng_below(rs_tdc, delay_hi - delay_lo + 1);
          if (rng_below(rs_tdc, 1000) < miss_permille) d = NEVER;
        end
        if (last_plan.exists(longint'(fires_seen) * NC + c))
          d = last_plan[longint'(fires_seen)*NC+c];
        if (d != NEVER) begin
          int at;
          at = cyc + d;
          if (last_at[c].size() != 0 && last_at[c][$] >= at) at = last_at[c][$] + 1;
          last_at[c].push_back(at);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model, evaluated in the middle of each cycle
  // --------------------------------------------------------------------------
  // The model predicts every output of the next cycle from the inputs of
  // this one, following the sequencer rules and the latencies of the unit
  // datasheet: a fire is decided one cycle before it is seen, and a
  // last-of-shot counts for decisions from the cycle after it arrives.
  bit m_acq, m_buf, m_last_shot;
  int m_shots, m_period, m_count;
  bit [NC-1:0] m_chen, m_out, m_owed, m_paid;
  bit m_dith;
  int m_last_fire;
  bit m_any_fire;
  logic [15:0] m_lfsr, m_id, m_shot_id;
  logic [7:0] m_dither;
  bit         m_held;
  int m_stall_cnt, m_stall_out;
  bit e_fire, e_start, e_done, e_tmo, e_stall;

  int n_fires, n_frames, n_done, n_tmo, n_stall, n_errors;
  int fire_log[$];
  logic [7:0] dither_log[$];

  task automatic model_reset();
    m_acq = 0;
    m_buf = 0;
    m_last_shot = 0;
    m_shots = 0;
    m_period = 0;
    m_count = 0;
    m_chen = '0;
    m_out = '0;
    m_owed = '0;
    m_paid = '0;
    m_dith = 0;
    m_last_fire = 0;
    m_any_fire = 0;
    m_lfsr = MDT_RST_SEED;
    m_id = 0;
    m_shot_id = 0;
    m_dither = 0;
    m_held = 0;
    m_stall_cnt = 0;
    m_stall_out = 0;
    e_fire = 0;
    e_start = 0;
    e_done = 0;
    e_tmo = 0;
    e_stall = 0;
  endtask

  function automatic bit gap_ok(int period);
    return !m_any_fire || (cyc + 1 - m_last_fire >= period);
  endfunction

  task automatic expect_eq(string what, longint got, longint want);
    if (got != want) dv_fail($sformatf("cycle %0d: %s is %0d, model %0d", cyc, what, got, want));
  endtask

  // Model reset, released one edge after rst_n as by the unit's reset
  // stage. It is built here and not taken from dut.seq_rst_n, so that a
  // unit leaving reset on another edge disagrees with the model.
  logic m_rst_n = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_rst_n <= 1'b0;
    else m_rst_n <= 1'b1;
  end

  always @(negedge clk) begin
    if (!m_rst_n) begin
      model_reset();
    end else begin
      bit first_due, first_go, next_go, go, done, expire, clear;
      bit [NC-1:0] last_owed, last_own, out_next;
      mdt_cfg_t pcfg;

      // outputs of this cycle
      expect_eq("laser_fire", laser_fire, e_fire);
      expect_eq("seq_frame_start", seq_frame_start, e_start);
      expect_eq("seq_shots_done", seq_shots_done, e_done);
      expect_eq("seq_shot_timeout", seq_shot_timeout, e_tmo);
      expect_eq("seq_stall", seq_stall, e_stall);
      expect_eq("seq_acq", seq_acq, m_acq);
      expect_eq("seq_buf", seq_buf, m_buf);
      expect_eq("seq_last_shot", seq_last_shot, m_last_shot);
      expect_eq("laser_shot_id", laser_shot_id, m_shot_id);
      expect_eq("laser_dither", laser_dither, m_dither);
      expect_eq("seq_dither", seq_dither, m_dither);
      expect_eq("seq_stall_cycles", seq_stall_cycles, m_stall_out);
      expect_eq("seq_owed", seq_owed, m_owed);
      if (laser_fire) begin
        n_fires++;
        fire_log.push_back(cyc);
        dither_log.push_back(laser_dither);
      end
      if (seq_frame_start) n_frames++;
      if (seq_shots_done) n_done++;
      if (seq_shot_timeout) n_tmo++;
      if (seq_stall) n_stall++;

      // decisions of this cycle
      pcfg = slot_cfg[sch_seq_buf];
      clear = (m_out == '0);
      last_owed = tdc_last & m_owed;
      last_own = tdc_last & ~m_owed;
      out_next = m_out & ~last_own;
      expire = m_any_fire && (cyc == m_last_fire + MDT_SHOT_TIMEOUT - 1) && (out_next != '0);
      first_due = !m_acq && sch_seq_pending && clear && !reg_run && gap_ok(pcfg.period);
      first_go = first_due && sch_seq_admit;
      next_go = m_acq && (m_count < m_shots) && clear && gap_ok(m_period);
      go = first_go || next_go;
      done = m_acq && (m_count == m_shots) && clear;

      e_fire = go;
      e_start = first_go;
      e_done = done;
      e_tmo = expire;
      e_stall = first_due && !sch_seq_admit && !m_held;

      if (reg_run && !m_acq) m_lfsr = reg_seed;
      if (go) begin
        if (first_go) begin
          m_shots = pcfg.shots;
          m_period = pcfg.period;
          m_chen = pcfg.chen;
          m_dith = pcfg.mode[MDT_MODE_DITHER];
          m_count = 0;
          m_acq = 1;
          m_buf = sch_seq_buf;
          m_stall_out = m_stall_cnt;
          m_stall_cnt = 0;
          m_held = 0;
        end
        m_count++;
        m_last_shot = (m_count == m_shots);
        m_dither = m_dith ? m_lfsr[7:0] : 8'd0;
        m_lfsr = lfsr_next(m_lfsr);
        m_shot_id = m_id;
        m_id++;
        m_last_fire = cyc + 1;
        m_any_fire = 1;
        m_out = m_chen;
        m_owed = m_owed & ~last_owed;
        m_paid = '0;
      end else begin
        if (done) begin
          m_acq = 0;
          m_last_shot = 0;
        end
        if (first_due && !sch_seq_admit) begin
          m_held = 1;
          if (m_stall_cnt < 65535) m_stall_cnt++;
        end
        // a timed-out channel owes its last-of-shot unless it paid one in this shot
        if (expire) m_owed = (m_owed & ~last_owed) | (out_next & ~(m_paid | last_owed));
        else m_owed = m_owed & ~last_owed;
        m_paid = m_paid | last_owed;
        m_out  = expire ? '0 : out_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #2;
    end
  endtask

  function automatic mdt_cfg_t make_cfg(int shots, int period, bit dither, logic [15:0] chen);
    mdt_cfg_t cfg = cfg_default();
    cfg.shots  = shots;
    cfg.period = period;
    cfg.mode   = dither ? (3'b1 << MDT_MODE_DITHER) : 3'b000;
    cfg.chen   = chen;
    return cfg;
  endfunction

  task automatic prepare(bit buffer_index, mdt_cfg_t cfg);
    slot_cfg[buffer_index] = cfg;
    slot_snap[buffer_index] = snap_of(cfg);
    sch_seq_buf = buffer_index;
    sch_seq_pending = 1'b1;
  endtask

  // Queue a frame and hold its pending flag until it starts
  task automatic run_frame(bit buffer_index, mdt_cfg_t cfg, bit admit = 1);
    prepare(buffer_index, cfg);
    sch_seq_admit = admit;
    do step(); while (!seq_frame_start);
    sch_seq_pending = 1'b0;
    sch_seq_admit   = 1'b0;
  endtask

  int done_cycle;

  task automatic wait_done();
    int limit = cyc + 300000;
    while (!seq_shots_done && cyc < limit) step();
    if (!seq_shots_done) dv_fail("frame did not finish");
    done_cycle = cyc;
    step();
  endtask

  task automatic do_run(logic [15:0] seed);
    reg_seed = seed;
    reg_run  = 1'b1;
    step();
    reg_run = 1'b0;
  endtask

  task automatic set_delays(int d);
    for (int c = 0; c < NC; c++) last_delay[c] = d;
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  task automatic check_spacing(int from, int period, string what);
    for (int i = from + 1; i < fire_log.size(); i++) begin
      if (fire_log[i] - fire_log[i-1] != period)
        dv_fail($sformatf(
                "%s: fire %0d came %0d cycles after the previous, expected %0d",
                what,
                i,
                fire_log[i] - fire_log[i-1],
                period
                ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test cases
  // --------------------------------------------------------------------------
  task automatic t_period();
    mdt_cfg_t cfg = make_cfg(20, 37, 0, 16'hFFFF);
    set_delays(5);
    do_run(16'h1234);
    run_frame(0, cfg);
    wait_done();
    if (fire_log.size() != 20) dv_fail($sformatf("%0d fires, expected 20", fire_log.size()));
    check_spacing(0, 37, "period 37");
    fire_log.delete();
    cfg = make_cfg(6, 1000, 0, 16'h0001);
    run_frame(1, cfg);
    wait_done();
    check_spacing(0, 1000, "period 1000");
  endtask

  task automatic t_shots();
    int shots[4] = '{1, 2, 7, 3};
    int last_count;
    set_delays(4);
    do_run(16'hBEEF);
    for (int f = 0; f < 4; f++) begin
      mdt_cfg_t cfg = make_cfg(shots[f], 40 + 8 * f, 0, 16'h8421 << f);
      fire_log.delete();
      last_count = n_done;
      run_frame(f[0], cfg);
      if (seq_buf != f[0]) dv_fail("seq_buf is not the prepared buffer");
      wait_done();
      if (fire_log.size() != shots[f])
        dv_fail($sformatf("frame %0d: %0d fires, CFG_SHOTS %0d", f, fire_log.size(), shots[f]));
      if (n_done != last_count + 1) dv_fail("seq_shots_done did not pulse once");
    end
    if (n_frames != 4) dv_fail($sformatf("%0d frame starts, expected 4", n_frames));
  endtask

  task automatic t_lfsr();
    logic [15:0] ref_state;
    int period_len;
    mdt_cfg_t cfg = make_cfg(300, 32, 1, 16'h00FF);
    // The polynomial is maximal: the reference returns to its seed after 65,535 steps
    ref_state  = 16'h0001;
    period_len = 0;
    do begin
      ref_state = {ref_state[14:0], ref_state[15] ^ ref_state[13] ^ ref_state[12] ^ ref_state[10]};
      period_len++;
    end while (ref_state != 16'h0001 && period_len < 70000);
    if (period_len != 65535) dv_fail($sformatf("reference LFSR period %0d", period_len));
    set_delays(2);
    do_run(16'hACE1);
    run_frame(0, cfg);
    wait_done();
    ref_state = 16'hACE1;
    for (int i = 0; i < dither_log.size(); i++) begin
      if (dither_log[i] != ref_state[7:0])
        dv_fail($sformatf("fire %0d: dither %02h, reference %02h", i, dither_log[i], ref_state[7:0]
                ));
      ref_state = {ref_state[14:0], ref_state[15] ^ ref_state[13] ^ ref_state[12] ^ ref_state[10]};
    end
    // RUN while idle reseeds
    dither_log.delete();
    do_run(16'h0BAD);
    cfg.shots = 5;
    run_frame(1, cfg);
    wait_done();
    if (dither_log[0] != 8'hAD) dv_fail("RUN did not reseed the LFSR");
  endtask

  task automatic t_nodither();
    logic [15:0] ref_state = 16'h7001;
    mdt_cfg_t cfg = make_cfg(10, 32, 0, 16'hFFFF);
    set_delays(3);
    do_run(16'h7001);
    run_frame(0, cfg);
    wait_done();
    foreach (dither_log[i]) if (dither_log[i] != 0) dv_fail("dither nonzero without DITHER");
    // the LFSR still advanced once per fire
    repeat (10) ref_state = lfsr_next(ref_state);
    dither_log.delete();
    cfg = make_cfg(3, 32, 1, 16'hFFFF);
    run_frame(1, cfg);
    wait_done();
    if (dither_log[0] != ref_state[7:0])
      dv_fail($sformatf(
              "dither %02h after undithered frame, reference %02h", dither_log[0], ref_state[7:0]));
  endtask

  task automatic t_wait_last();
    mdt_cfg_t cfg = make_cfg(8, 40, 0, 16'hFFFF);
    set_delays(3);
    last_delay[9] = 100;
    do_run(16'h1111);
    run_frame(0, cfg);
    wait_done();
    // a last-of-shot 100 cycles after the fire lets the next fire out two cycles later
    for (int i = 1; i < fire_log.size(); i++)
      if (fire_log[i] - fire_log[i-1] != 102)
        dv_fail($sformatf("fire spacing %0d, expected 102", fire_log[i] - fire_log[i-1]));
    if (n_tmo != 0) dv_fail("unexpected timeout");
    random_delays = 1;
    delay_lo = 1;
    delay_hi = 120;
    fire_log.delete();
    run_frame(1, make_cfg(40, 50, 0, 16'hA5A5));
    wait_done();
    if (fire_log.size() != 40) dv_fail("random last-of-shot frame lost fires");
  endtask

  task automatic t_timeout();
    mdt_cfg_t cfg = make_cfg(3, 100, 0, 16'h0F0F);
    set_delays(10);
    last_delay[2] = NEVER;
    do_run(16'h2222);
    run_frame(0, cfg);
    wait_done();
    if (n_tmo != 3) dv_fail($sformatf("%0d timeouts, expected 3", n_tmo));
    for (int i = 1; i < fire_log.size(); i++)
      if (fire_log[i] - fire_log[i-1] != MDT_SHOT_TIMEOUT + 1)
        dv_fail($sformatf("fire after timeout at %0d cycles", fire_log[i] - fire_log[i-1]));
    // a missing last-of-shot on a disabled channel is no timeout; channel 2
    // still owes the last-of-shot of the previous frame, so its first one
    // here pays that debt and the first shot times out once more
    n_tmo = 0;
    set_delays(10);
    last_delay[4] = NEVER;
    fire_log.delete();
    run_frame(1, cfg);
    wait_done();
    if (n_tmo != 1)
      dv_fail($sformatf("%0d timeouts after the owed last-of-shot, expected 1", n_tmo));
    if (fire_log[1] - fire_log[0] != MDT_SHOT_TIMEOUT + 1 || fire_log[2] - fire_log[1] != 100)
      dv_fail("timeout on a disabled channel");
    n_tmo = 0;
    // last-of-shot in the final cycle before the timeout
    set_delays(MDT_SHOT_TIMEOUT - 1);
    run_frame(0, cfg);
    wait_done();
    if (n_tmo != 0) dv_fail("timeout despite last-of-shot 1,023 cycles after the fire");
    set_delays(MDT_SHOT_TIMEOUT);
    run_frame(1, cfg);
    wait_done();
    if (n_tmo != 3) dv_fail("no timeout with last-of-shot 1,024 cycles after the fire");
  endtask

  task automatic t_admit();
    mdt_cfg_t cfg = make_cfg(4, 50, 0, 16'hFFFF);
    int start_cycle, due_cycle;
    set_delays(3);
    do_run(16'h3333);
    run_frame(0, cfg);
    // next frame pending, not admitted: held after the last shot is clear
    prepare(1, cfg);
    sch_seq_admit = 1'b0;
    fire_log.delete();
    wait_done();
    due_cycle = fire_log[fire_log.size()-1] + 50 - 1;
    if (done_cycle > due_cycle) due_cycle = done_cycle;
    step(137);
    if (laser_fire || seq_acq) dv_fail("fired without admission");
    sch_seq_admit = 1'b1;
    do step(); while (!seq_frame_start);
    start_cycle = cyc;
    sch_seq_pending = 1'b0;
    sch_seq_admit = 1'b0;
    if (n_stall != 1) dv_fail($sformatf("%0d stall pulses, expected 1", n_stall));
    if (seq_stall_cycles != start_cycle - 1 - due_cycle)
      dv_fail($sformatf(
              "stall cycles %0d for a hold of %0d", seq_stall_cycles, start_cycle - 1 - due_cycle));
    wait_done();
    // admitted at once: no stall, zero held cycles
    run_frame(0, cfg);
    if (seq_stall_cycles != 0) dv_fail("held cycles on an admitted frame");
    wait_done();
    // admission that arrives before the period ends is no stall
    prepare(1, make_cfg(2, 3000, 0, 16'hFFFF));
    sch_seq_admit = 1'b0;
    step(100);
    sch_seq_admit = 1'b1;
    do step(); while (!seq_frame_start);
    sch_seq_pending = 1'b0;
    sch_seq_admit   = 1'b0;
    if (n_stall != 1 || seq_stall_cycles != 0) dv_fail("hold inside the period counted as stall");
    wait_done();
    // saturation of the held-cycle count is long; a hold of 70,000 cycles
    prepare(0, cfg);
    sch_seq_admit = 1'b0;
    step(70000);
    sch_seq_admit = 1'b1;
    do step(); while (!seq_frame_start);
    sch_seq_pending = 1'b0;
    sch_seq_admit   = 1'b0;
    if (seq_stall_cycles != 16'hFFFF) dv_fail("held-cycle count did not saturate");
    wait_done();
  endtask

  task automatic t_reset();
    mdt_cfg_t cfg = make_cfg(50, 40, 1, 16'hFFFF);
    set_delays(3);
    do_run(16'h4444);
    prepare(0, cfg);
    sch_seq_admit = 1'b1;
    step(300);
    if (!seq_acq) dv_fail("frame not acquiring before reset");
    // asynchronous reset in mid-frame, away from a clock edge
    #3;
    rst_n = 1'b0;
    #1;
    if (laser_fire || seq_acq || seq_last_shot) dv_fail("outputs not cleared by reset");
    sch_seq_pending = 1'b0;
    sch_seq_admit   = 1'b0;
    step(5);
    rst_n = 1'b1;

    // RUN in the first cycle after rst_n, ignored by the unit in reset
    fire_log.delete();
    dither_log.delete();
    do_run(16'h3333);
    run_frame(1, make_cfg(3, 32, 1, 16'hFFFF));
    if (laser_shot_id != 0) dv_fail("shot ID did not restart at 0");
    wait_done();
    if (dither_log[0] != 8'(MDT_RST_SEED)) dv_fail("RUN taken in the reset stage's cycle");

    // RUN in the unit's first cycle, one edge after rst_n, fire at once
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    fire_log.delete();
    dither_log.delete();
    step();
    do_run(16'h5555);
    run_frame(0, make_cfg(3, 32, 1, 16'hFFFF));
    if (laser_shot_id != 0) dv_fail("shot ID did not restart at 0");
    wait_done();
    if (dither_log[0] != 8'h55) dv_fail("first dither after reset and RUN");
  endtask

  task automatic t_random();
    int frames = 0;
    random_delays = 1;
    delay_lo = 1;
    delay_hi = 90;
    miss_permille = 4;
    do_run(16'h6A6A);
    for (int f = 0; f < 12; f++) begin
      mdt_cfg_t cfg;
      cfg = make_cfg(
          1 + rng_below(
              rs, 30
          ),
          32 + rng_below(
              rs, 120
          ),
          rng_below(
              rs, 2
          ),
          16'(1 + rng_below(
              rs, 65535))
      );
      prepare(f[0], cfg);
      sch_seq_admit = 1'b0;
      while (!seq_frame_start) begin
        sch_seq_admit = (rng_below(rs, 4) == 0);
        step();
      end
      sch_seq_pending = 1'b0;
      sch_seq_admit   = 1'b0;
      if (rng_below(rs, 3) == 0) do_run(16'h1357);  // RUN while acquiring does nothing
      frames++;
      wait_done();
    end
    if (n_frames != frames) dv_fail("frame count");
  endtask

  // RUN after the last fire of a run: the first fire of the new run keeps
  // CFG_PERIOD from that fire, and a RUN decides no fire in its own cycle
  task automatic t_run_period();
    localparam int P = 100;
    int gaps[4] = '{1, P - 1, P, 2 * P};
    mdt_cfg_t cfg = make_cfg(2, P, 1, 16'hFFFF);
    set_delays(1);
    do_run(16'h0F0F);
    run_frame(0, cfg);
    foreach (gaps[g]) begin
      int last_fire, run_cycle, want;
      while (!(laser_fire && seq_last_shot)) step();
      last_fire = cyc;
      step(gaps[g]);
      run_cycle = cyc;
      reg_seed  = 16'h1C3B + 16'(g);
      reg_run   = 1'b1;
      prepare(!seq_buf, cfg);
      sch_seq_admit = 1'b1;
      step();
      reg_run = 1'b0;
      do step(); while (!seq_frame_start);
      sch_seq_pending = 1'b0;
      sch_seq_admit = 1'b0;
      want = (last_fire + P > run_cycle + 2) ? last_fire + P : run_cycle + 2;
      if (cyc != want)
        dv_fail($sformatf(
                "RUN %0d cycles after the last fire: first fire %0d cycles after it, expected %0d",
                run_cycle - last_fire,
                cyc - last_fire,
                want - last_fire
                ));
      $display("seq run_period: RUN at +%0d, first fire at +%0d", run_cycle - last_fire,
               cyc - last_fire);
    end
    wait_done();
  endtask

  // One shot's last-of-shot comes after the shot timed out: one cycle after
  // the next fire, 500 cycles after it, or never. The late one must not close
  // the next shot, and a channel that never gives it costs one more timeout.
  task automatic t_late_last();
    int offsets[3] = '{1, 500, NEVER};
    logic [15:0] masks[2] = '{16'h0020, 16'hFFFF};
    int want_tmo[3] = '{1, 1, 2};
    mdt_cfg_t cfg = make_cfg(4, 100, 0, 16'hFFFF);
    set_delays(3);
    do_run(16'h2468);
    foreach (masks[m]) begin
      foreach (offsets[o]) begin
        int base, tmo0, gap1, gap2, want_gap2;
        base = fires_seen + 1;
        for (int c = 0; c < NC; c++) begin
          if (!masks[m][c]) continue;
          last_plan[longint'(base)*NC+c] = (offsets[o] == NEVER) ? NEVER :
              MDT_SHOT_TIMEOUT + 1 + offsets[o];
        end
        tmo0 = n_tmo;
        fire_log.delete();
        run_frame(o[0] ^ m[0], cfg);
        wait_done();
        if (fire_log.size() != 4) dv_fail("late last-of-shot frame lost fires");
        gap1 = fire_log[1] - fire_log[0];
        gap2 = fire_log[2] - fire_log[1];
        want_gap2 = (offsets[o] == NEVER) ? MDT_SHOT_TIMEOUT + 1 :
            (offsets[o] + 1 + 2 > 100) ? offsets[o] + 1 + 2 : 100;
        if (gap1 != MDT_SHOT_TIMEOUT + 1)
          dv_fail($sformatf("timed-out shot followed after %0d cycles", gap1));
        if (gap2 != want_gap2)
          dv_fail($sformatf(
                  "mask %h, late last-of-shot %0d: next shot lasted %0d cycles, expected %0d",
                  masks[m],
                  offsets[o],
                  gap2,
                  want_gap2
                  ));
        if (fire_log[3] - fire_log[2] != 100) dv_fail("channel did not recover after the debt");
        if (n_tmo - tmo0 != want_tmo[o])
          dv_fail($sformatf("%0d timeouts, expected %0d", n_tmo - tmo0, want_tmo[o]));
        $display("seq late_last: mask %h offset %0d: gaps %0d %0d %0d, %0d timeouts", masks[m],
                 offsets[o], gap1, gap2, fire_log[3] - fire_log[2], n_tmo - tmo0);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  string test_name;

  initial begin
    rs = 64'h5EC0_0001;
    rs_tdc = 64'h7DC0_0002;
    fires_seen = 0;
    random_delays = 0;
    delay_lo = 3;
    delay_hi = 40;
    miss_permille = 0;
    n_fires = 0;
    n_frames = 0;
    n_done = 0;
    n_tmo = 0;
    n_stall = 0;
    tdc_last = '0;
    reg_run = 1'b0;
    reg_seed = 16'h0001;
    sch_seq_pending = 1'b0;
    sch_seq_admit = 1'b0;
    sch_seq_buf = 1'b0;
    for (int b = 0; b < 2; b++) begin
      slot_cfg[b]  = cfg_default();
      slot_snap[b] = snap_of(slot_cfg[b]);
    end
    for (int c = 0; c < NC; c++) begin
      last_delay[c] = 3;
      last_at[c].delete();
    end
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "period";
    step(3);
    rst_n = 1'b1;
    step(2);
    case (test_name)
      "period":     t_period();
      "shots":      t_shots();
      "lfsr":       t_lfsr();
      "nodither":   t_nodither();
      "wait_last":  t_wait_last();
      "timeout":    t_timeout();
      "admit":      t_admit();
      "reset":      t_reset();
      "random":     t_random();
      "run_period": t_run_period();
      "late_last":  t_late_last();
      default:      dv_fail($sformatf("unknown test %s", test_name));
    endcase
    step(10);
    if (n_fires == 0) dv_fail("no fire in the test");
    $display("seq %s: %0d fires, %0d frames, %0d timeouts, %0d stalls", test_name, n_fires,
             n_frames, n_tmo, n_stall);
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (cyc > WATCHDOG) dv_fail($sformatf("cycle watchdog at %0d cycles", WATCHDOG));
  end

endmodule
