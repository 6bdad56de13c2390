// ============================================================================
// tb_mdt_top_regress.svh : random, register, reset, overflow and drain cases
// ============================================================================

// Included inside tb_mdt_top after its helpers.

// ============================================================================
// Control outputs around reset
// ============================================================================
// rel_edges counts rising edges since rst_n rose, and is negative in reset.
// The block leaves reset on the third edge, so the outputs sampled on the
// fourth edge are those of its first cycle out of reset. PREADY comes from a
// flop that the unit reset clears (Control datasheet, APB4 timing), so it is
// low in that cycle and high from the fifth edge.
int rel_edges = 0;
int releases = 0;
int bursts_at_reset = 0;

always @(negedge rst_n) bursts_at_reset = u_mem.bursts;

always @(posedge clk) begin
  if (!rst_n) begin
    if (rel_edges < 0 && (laser_fire !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
                          bready !== 1'b0 || pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0))
      dv_fail($sformatf(
              "in reset: laser_fire %b awvalid %b wvalid %b bready %b pready %b pslverr %b irq %b",
              laser_fire,
              awvalid,
              wvalid,
              bready,
              pready,
              pslverr,
              irq
              ));
    rel_edges <= (rel_edges >= 0) ? -1 : rel_edges - 1;
  end else begin
    if (rel_edges == 3 || rel_edges == 4) begin
      if (rel_edges == 3) releases++;
      $display(
          "RESET-OUTPUTS release %0d edge %0d: laser_fire %b dither %02h shot_id %04h awvalid %b wvalid %b bready %b pready %b pslverr %b irq %b",
          releases, rel_edges + 1, laser_fire, laser_dither, laser_shot_id, awvalid, wvalid,
          bready, pready, pslverr, irq);
      if (laser_fire !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || irq !== 1'b0 ||
          (pslverr !== 1'b0 && !(psel && penable)) || (rel_edges == 4 && pready !== 1'b1))
        dv_fail($sformatf("control outputs wrong on edge %0d after rst_n rose", rel_edges + 1));
      if (dv_contains(test_name, "reset_") && (laser_dither !== 8'h00 || laser_shot_id !== 16'h0))
        dv_fail("laser_dither or laser_shot_id not 0 after reset");
    end
    if (rel_edges < 1000000) rel_edges <= (rel_edges < 0) ? 1 : rel_edges + 1;
  end
end

// Asynchronous assertion: outputs quiet without a clock edge
task automatic reset_assert_async();
  #3 rst_n = 1'b0;
  #1;
  if (laser_fire !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0 ||
      pready !== 1'b0 || irq !== 1'b0)
    dv_fail($sformatf(
            "1 ns after rst_n fell: laser_fire %b awvalid %b wvalid %b bready %b pready %b irq %b",
            laser_fire,
            awvalid,
            wvalid,
            bready,
            pready,
            irq
            ));
endtask

// Returns 1 ns after the rising edge with that index
task automatic wait_rel_edge(input int edge_index);
  while (!(rst_n && rel_edges >= edge_index)) begin
    @(posedge clk);
    #1;
  end
endtask

// ============================================================================
// Register shadow
// ============================================================================
logic [31:0] shadow[int];

task automatic shadow_reset();
  shadow.delete();
  shadow[MDT_ADDR_ID]          = MDT_ID_VALUE;
  shadow[MDT_ADDR_CMD]         = 0;
  shadow[MDT_ADDR_STATUS]      = 0;
  shadow[MDT_ADDR_IRQ_STATUS]  = 0;
  shadow[MDT_ADDR_IRQ_ENABLE]  = 0;
  shadow[MDT_ADDR_CFG_LOCK]    = 0;
  shadow[MDT_ADDR_CFG_MODE]    = 32'(MDT_RST_MODE);
  shadow[MDT_ADDR_CFG_BINS]    = 2048;
  shadow[MDT_ADDR_CFG_BINW]    = 1;
  shadow[MDT_ADDR_CFG_GATE]    = 32'(MDT_RST_GATE);
  shadow[MDT_ADDR_CFG_SHOTS]   = 32'(MDT_RST_SHOTS);
  shadow[MDT_ADDR_CFG_PERIOD]  = 32'(MDT_RST_PERIOD);
  shadow[MDT_ADDR_CFG_TDC_LAT] = 32'(MDT_RST_LAT);
  shadow[MDT_ADDR_CFG_CH_EN]   = 32'(MDT_RST_CHEN);
  shadow[MDT_ADDR_CFG_SEED]    = 32'(MDT_RST_SEED);
  shadow[MDT_ADDR_CFG_SFWD]    = 32'(SFWD_RESET);
  shadow[MDT_ADDR_CFG_SINV]    = 32'(MDT_RST_SINV);
  shadow[MDT_ADDR_CFG_XSHIFT]  = 32'(MDT_RST_XSHIFT);
  shadow[MDT_ADDR_CFG_FSHIFT]  = 32'(MDT_RST_FSHIFT);
  shadow[MDT_ADDR_CFG_PK_K]    = 32'(MDT_RST_PKK);
  shadow[MDT_ADDR_CFG_PK_SEP]  = 32'(MDT_RST_PKSEP);
  shadow[MDT_ADDR_CFG_PK_MIN]  = 32'(MDT_RST_PKMIN);
  for (int j = 0; j < MDT_TAPS; j++) shadow[MDT_ADDR_FIR_COEF+4*j] = 0;
  shadow[MDT_ADDR_RING_BASE] = 0;
  shadow[MDT_ADDR_RING_SIZE] = 32'(MDT_RST_RING_SIZE);
  shadow[MDT_ADDR_RING_HEAD] = 0;
  shadow[MDT_ADDR_RING_TAIL] = 0;
  shadow[MDT_ADDR_TPL_DATA]  = 0;
  shadow[MDT_ADDR_TPL_INDEX] = 0;
  for (int a = MDT_ADDR_STAT_DROP; a <= MDT_ADDR_STAT_TMO; a += 4) shadow[a] = 0;
  for (int c = 0; c < NC; c++) begin
    shadow[MDT_ADDR_CH_RATE+4*c] = 0;
    shadow[MDT_ADDR_CH_OOG+4*c]  = 0;
  end
endtask

// Every readable register against the shadow
task automatic shadow_check(input string when);
  foreach (shadow[a]) begin
    logic [31:0] v;
    bit err;
    u_apb.read(a[11:0], v, err);
    if (err) dv_fail($sformatf("%s: PSLVERR on a read of %03h", when, a));
    if (v !== shadow[a])
      dv_fail($sformatf("%s: register %03h reads %08h, expected %08h", when, a, v, shadow[a]));
  end
endtask

task automatic shadow_refresh_stats();
  for (int a = MDT_ADDR_STAT_DROP; a <= MDT_ADDR_STAT_TMO; a += 4) begin
    logic [31:0] v;
    u_apb.rd(a[11:0], v);
    shadow[a] = v;
  end
  for (int c = 0; c < NC; c++) begin
    logic [31:0] v;
    u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
    shadow[MDT_ADDR_CH_RATE+4*c] = v;
    u_apb.rd(MDT_ADDR_CH_OOG + 4 * c, v);
    shadow[MDT_ADDR_CH_OOG+4*c] = v;
  end
  begin
    logic [31:0] v;
    u_apb.rd(MDT_ADDR_RING_HEAD, v);
    shadow[MDT_ADDR_RING_HEAD] = v;
    u_apb.rd(MDT_ADDR_RING_TAIL, v);
    shadow[MDT_ADDR_RING_TAIL] = v;
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    shadow[MDT_ADDR_IRQ_STATUS] = v;
    u_apb.rd(MDT_ADDR_STATUS, v);
    shadow[MDT_ADDR_STATUS] = v;
  end
endtask

// A write that must fail and leave every register as it was
task automatic write_refused(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input string why);
  bit err;
  u_apb.write(addr, data, strb, err);
  if (!err)
    dv_fail($sformatf("%s: no PSLVERR on write %03h = %08h strobes %h", why, addr, data, strb));
  if (shadow.exists(int'(addr))) begin
    logic [31:0] v;
    u_apb.rd(addr, v);
    if (v !== shadow[int'(addr)])
      dv_fail(
          $sformatf(
          "%s: %03h reads %08h after a refused write, was %08h", why, addr, v, shadow[int'(addr)]));
  end
endtask

task automatic write_taken(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input logic [31:0] expect_value);
  bit err;
  u_apb.write(addr, data, strb, err);
  if (err) dv_fail($sformatf("PSLVERR on legal write %03h = %08h strobes %h", addr, data, strb));
  u_apb.rd_check(addr, expect_value, 32'hFFFF_FFFF);
  shadow[int'(addr)] = expect_value;
endtask

// ============================================================================
// Long random regression
// ============================================================================
mdt_rng lr_gen;
int     lr_tpl          [MDT_TPL_LEN];
bit     traffic_on = 0;
int     traffic_ops = 0;
int     irq_clears = 0;

function automatic mdt_cfg_t lr_pick(input mdt_cfg_t prev, input bit allow_coded);
  mdt_cfg_t cfg;
  int pick, span, shot_len;
  cfg = prev;
  pick = lr_gen.below(100);
  cfg.size = (pick < 50) ? MDT_SIZE_256 : (pick < 80) ? MDT_SIZE_512 :
             (pick < 92) ? MDT_SIZE_1024 : MDT_SIZE_2048;
  cfg.binw = lr_gen.below(4);
  cfg.gate = lr_gen.below(3000);
  cfg.mode = {1'(lr_gen.below(2)), 1'(lr_gen.below(2)), allow_coded && lr_gen.below(3) == 0};
  // Few shots at the larger sizes, so that the run stays short. The shot
  // count changes only with CODED or FIRST_PHOTON, which the frame record
  // shows, because a frame with no echo cannot tell its shot count and the
  // fires run on at CFG_PERIOD across a frame boundary.
  cfg.shots = (cfg.size >= MDT_SIZE_1024) ? 2 + lr_gen.below(4) : 2 + lr_gen.below(12);
  if (lr_gen.below(10) == 0) cfg.shots = 40 + lr_gen.below(40);
  if (cfg.mode[1:0] == prev.mode[1:0]) cfg.shots = prev.shots;
  cfg.lat = 4 + lr_gen.below(40);
  span = int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg) + 200;
  shot_len = (8 * 255 + span) / 100 + int'(cfg.lat) + 8;
  // a new period every time, so that each frame shows its own settings
  do cfg.period = 16'(shot_len + 10 + lr_gen.below(300)); while (cfg.period == prev.period);
  cfg.chen = (lr_gen.below(3) == 0) ? 16'(1 + lr_gen.below(65535)) : 16'hFFFF;
  cfg.scale_auto = lr_gen.below(2);
  if (lr_gen.below(2) == 0) begin
    cfg.sfwd   = 11'h03C;
    cfg.sinv   = 11'h180;
    cfg.xshift = 9;
  end else begin
    cfg.sfwd   = 11'(lr_gen.below(2048));
    cfg.sinv   = 11'(lr_gen.below(2048));
    cfg.xshift = 5'(lr_gen.below(32));
  end
  cfg.fshift = 5'(6 + lr_gen.below(6));
  cfg.pkk    = 8'(lr_gen.below(256));
  cfg.pksep  = 8'(1 + lr_gen.below(12));
  cfg.pkmin  = 8'(lr_gen.below(8));
  for (int j = 0; j < MDT_TAPS; j++)
  cfg = cfg_with_coef(cfg, j, (j < 8) ? 100 + lr_gen.below(1900) : lr_gen.below(4096) - 2048);
  return cfg;
endfunction

function automatic int lr_range(input mdt_cfg_t cfg);
  return int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg) + 200;
endfunction

// Photons placed for the settings; frames still in flight see them too,
// which the model takes from the events themselves
task automatic lr_photons(input mdt_cfg_t cfg);
  int span;
  span = cfg_bins(cfg) * cfg_binw_lsb(cfg);
  photons_default(cfg, cfg_first(cfg) ? 1.5 : 8.0, cfg_first(cfg) ? 1.0 : 6.0);
  u_tdc.range_lsb    = lr_range(cfg);
  u_tdc.dead_lsb     = 2;
  u_tdc.foreign_prob = 0.05;
  if (cfg_coded(cfg)) code_follow(lr_tpl, 32, cfg_binw_lsb(cfg));
  else begin
    u_tdc.code_len     = 1;
    u_tdc.code_chip[0] = 1'b1;
  end
endtask

// Checks that are safe under both settings while a change is pending.
// lat_late lets the TDC report events later than the old CFG_TDC_LAT.
int lat_late = 0;

task automatic bfm_blend(input mdt_cfg_t a, input mdt_cfg_t b);
  u_laser.period = (a.period < b.period) ? a.period : b.period;
  u_laser.chen = a.chen & b.chen;
  u_laser.dither_check = (a.mode[MDT_MODE_DITHER] == b.mode[MDT_MODE_DITHER]) ?
                         (a.mode[MDT_MODE_DITHER] ? 2 : 1) : 0;
  u_tdc.lat_max = (a.lat < b.lat) ? a.lat : b.lat;
  if (lat_late > 0) u_tdc.lat_max = lat_late;
  if (u_tdc.lat_max == 0) u_tdc.lat_max = 1;
  // shots drawn before the change may still use the larger latency
  u_contract.lat_max = (a.lat > b.lat) ? a.lat : b.lat;
  if (u_contract.lat_max == 0) u_contract.lat_max = 1;
endtask

// Every register of the new settings written under CFG_LOCK, with a random
// pause inside the sequence so that preparations fall inside it
task automatic lr_change(input mdt_cfg_t next);
  int pause_at, frames_before;
  cfg_old      = cfg_now;
  cfg_changing = 1;
  cfg_new_seen = 0;
  bfm_blend(cfg_old, next);
  pause_at = lr_gen.below(8);
  u_apb.wr(MDT_ADDR_CFG_LOCK, 1);
  u_apb.wr(MDT_ADDR_CFG_MODE, next.mode);
  u_apb.wr(MDT_ADDR_CFG_BINS, cfg_bins(next));
  u_apb.wr(MDT_ADDR_CFG_BINW, cfg_binw_lsb(next));
  u_apb.wr(MDT_ADDR_CFG_GATE, next.gate);
  if (pause_at == 0) repeat (lr_gen.below(4000)) @(negedge clk);
  u_apb.wr(MDT_ADDR_CFG_SHOTS, next.shots);
  u_apb.wr(MDT_ADDR_CFG_PERIOD, next.period);
  u_apb.wr(MDT_ADDR_CFG_TDC_LAT, next.lat);
  u_apb.wr(MDT_ADDR_CFG_CH_EN, next.chen);
  if (pause_at == 1) repeat (lr_gen.below(4000)) @(negedge clk);
  u_apb.wr(MDT_ADDR_CFG_SFWD, {next.scale_auto, next.sfwd});
  reg_sfwd = {next.scale_auto, next.sfwd};
  u_apb.wr(MDT_ADDR_CFG_SINV, next.sinv);
  u_apb.wr(MDT_ADDR_CFG_XSHIFT, next.xshift);
  u_apb.wr(MDT_ADDR_CFG_FSHIFT, next.fshift);
  u_apb.wr(MDT_ADDR_CFG_PK_K, next.pkk);
  u_apb.wr(MDT_ADDR_CFG_PK_SEP, next.pksep);
  u_apb.wr(MDT_ADDR_CFG_PK_MIN, next.pkmin);
  reg_pkmin = next.pkmin;
  if (pause_at == 2) repeat (lr_gen.below(4000)) @(negedge clk);
  for (int j = 0; j < MDT_TAPS; j++) u_apb.wr(MDT_ADDR_FIR_COEF + 4 * j, cfg_coef(next, j));
  u_apb.wr(MDT_ADDR_CFG_LOCK, 0);
  cfg_now = next;
  lr_photons(next);
  // shots of either settings end before their period
  if (lr_range(cfg_old) < u_tdc.range_lsb) u_tdc.range_lsb = lr_range(cfg_old);

  // frames that completed during the locked writes are checked first
  fw_poll();
  frames_before = frames_checked;
  while (!cfg_new_seen) begin
    run_frames(1);
    if (frames_checked - frames_before > 4)
      dv_fail(
          $sformatf(
          "settings written under CFG_LOCK unseen after %0d frames", frames_checked - frames_before
          ));
  end
  cfg_changing = 0;
  bfm_follow(cfg_now);
  lr_photons(cfg_now);
endtask

// A template staged and loaded while the running settings are PULSE and
// every CODED frame before them is checked, so no template job is pending
task automatic lr_template(input int seed);
  bit err;
  int tries;
  tpl_make(lr_tpl, 32, 4000 + lr_gen.below(8000), (lr_gen.below(2) == 0) ? 0 : -3000, 64'(seed));
  tpl_stage(lr_tpl, 0, MDT_TPL_LEN);
  tries = 0;
  do begin
    u_apb.write(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL, 4'hF, err);
    tries++;
    if (tries > 100) dv_fail("LOAD_TPL refused 100 times");
    if (err) repeat (50) @(negedge clk);
  end while (err);
  tpl_from_q.push_back(next_frame);
  for (int i = 0; i < MDT_TPL_LEN; i++) tpl_data_q.push_back(lr_tpl[i]);
  $display("template %0d loaded before frame %0d", seed, next_frame);
endtask

// Firmware traffic beside the polling thread
logic [31:0] traffic_stat_last[int];

initial
  forever begin
    wait (traffic_on);
    while (traffic_on) begin
      logic [31:0] v;
      int pick;
      repeat (20 + lr_gen.below(200)) @(negedge clk);
      if (!traffic_on) break;
      pick = lr_gen.below(6);
      traffic_ops++;
      case (pick)
        0: begin
          u_apb.rd(MDT_ADDR_STATUS, v);
          if (v[MDT_STATUS_BUF0_LSB+:3] > MDT_BUF_PROC || v[MDT_STATUS_BUF1_LSB+:3] > MDT_BUF_PROC ||
              v[MDT_STATUS_SWEEP])
            dv_fail($sformatf("STATUS %08h while running", v));
        end
        1: begin
          u_apb.rd(MDT_ADDR_RING_HEAD, v);
          if (int'(v) >= ring_size_q)
            dv_fail($sformatf("RING_HEAD %0d, ring of %0d", v, ring_size_q));
        end
        2, 3: begin
          int a;
          a = MDT_ADDR_STAT_DROP + 4 * lr_gen.below(7);
          u_apb.rd(a[11:0], v);
          if (traffic_stat_last.exists(a) && v < traffic_stat_last[a])
            dv_fail($sformatf("statistic %03h fell from %0d to %0d", a, traffic_stat_last[a], v));
          traffic_stat_last[a] = v;
          if ((a == MDT_ADDR_STAT_DROP || a == MDT_ADDR_STAT_AXIERR || a == MDT_ADDR_STAT_TMO ||
               a == MDT_ADDR_STAT_RDROP) && v != 0)
            dv_fail($sformatf("statistic %03h reads %0d in the long run", a, v));
        end
        4: begin
          int c;
          c = lr_gen.below(NC);
          u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
          if (v[31:16] != 0) dv_fail($sformatf("CH_RATE[%0d] %08h shows drops", c, v));
        end
        default: begin
          u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
          if ((v & ~32'h1) != 0) dv_fail($sformatf("IRQ_STATUS %02h in the long run", v));
          if (v != 0) begin
            u_apb.wr(MDT_ADDR_IRQ_STATUS, v);
            irq_clears++;
          end
        end
      endcase
    end
  end

task automatic case_long_random();
  mdt_cfg_t cfg, next;
  int changes, templates, restarts;
  int coded_auto, coded_mask, first_changes;
  lr_gen = new(64'd60606);
  shots_vary = 1;
  period_exact = 1;
  cfg = lr_pick(pulse_cfg(MDT_SIZE_256, 0), 0);
  configure(cfg);
  ring_default(1024);
  enable_irqs();
  tpl_make(lr_tpl, 32, 8000, 0, 64'd1);
  load_template(lr_tpl);
  lr_photons(cfg);
  start_run();
  traffic_on = 1;
  changes = 0;
  templates = 1;
  restarts = 0;
  coded_auto = 0;
  coded_mask = 0;
  first_changes = 0;
  while (frames_checked < 64 || changes < 20 || templates < 3) begin
    if (frames_checked > 120) break;
    run_frames(lr_gen.below(2));
    next = lr_pick(cfg_now, 1);
    if (!cfg_coded(cfg_now) && lr_gen.below(2) == 0) begin
      lr_template(100 + templates);
      templates++;
    end else if (lr_gen.below(12) == 0) begin
      // STOP, drain and RUN again with a new dither seed
      traffic_on = 0;
      stop_and_drain();
      next.seed = 16'(1 + lr_gen.below(65535));
      configure(next);
      lr_photons(next);
      start_run();
      traffic_on = 1;
      restarts++;
      continue;
    end
    lr_change(next);
    changes++;
    if (cfg_coded(next) && next.scale_auto) coded_auto++;
    if (cfg_coded(next) && !next.scale_auto) coded_mask++;
    if (cfg_first(next)) first_changes++;
  end
  traffic_on = 0;
  stop_and_drain();
  final_checks(frames_checked);
  check_irq(32'h3F);
  $display(
      "long run: %0d frames, %0d locked changes, %0d templates, %0d restarts, %0d side accesses, %0d IRQ clears",
      frames_checked, changes, templates, restarts, traffic_ops, irq_clears);
  $display("long run settings: %0d CODED with AUTO, %0d CODED with masks, %0d FIRST_PHOTON",
           coded_auto, coded_mask, first_changes);
  if (changes < 20 || templates < 3 || coded_auto == 0 || coded_mask == 0 || first_changes == 0)
    dv_fail($sformatf("long run made %0d changes and %0d template loads", changes, templates));
endtask

// ============================================================================
// Register map
// ============================================================================
// Illegal values of every RW register, then the same registers at the edges
// of their legal ranges
task automatic regs_illegal();
  int undefined[$] = '{
      12'h018,
      12'h01C,
      12'h060,
      12'h07C,
      12'h0C0,
      12'h0FC,
      12'h118,
      12'h11C,
      12'h17C,
      12'h19C,
      12'h1FC,
      12'h280,
      12'h2FC,
      12'h400,
      12'h800,
      12'hFFC
  };
  int readonly[$];
  logic [31:0] bad_bins[$] = '{
      0,
      1,
      128,
      255,
      257,
      300,
      768,
      1536,
      4096,
      32'h1_0100,
      32'h8000_0800
  };
  logic [31:0] bad_binw[$] = '{0, 3, 5, 6, 7, 16, 32'h1_0001};
  logic [31:0] v;
  bit err;

  foreach (undefined[i]) begin
    u_apb.read(undefined[i][11:0], v, err);
    if (!err) dv_fail($sformatf("no PSLVERR on a read of undefined offset %03h", undefined[i]));
    write_refused(undefined[i][11:0], 32'hFFFF_FFFF, 4'hF, "undefined offset");
    write_refused(undefined[i][11:0], 32'h0, 4'hF, "undefined offset");
  end

  readonly = '{MDT_ADDR_ID, MDT_ADDR_STATUS, MDT_ADDR_RING_HEAD};
  for (int a = MDT_ADDR_STAT_DROP; a <= MDT_ADDR_STAT_TMO; a += 4) readonly.push_back(a);
  for (int a = 'h1A0; a <= 'h1B8; a += 4) readonly.push_back(a);
  for (int c = 0; c < NC; c++) begin
    readonly.push_back(MDT_ADDR_CH_RATE + 4 * c);
    readonly.push_back(MDT_ADDR_CH_OOG + 4 * c);
  end
  foreach (readonly[i]) begin
    write_refused(readonly[i][11:0], 32'hFFFF_FFFF, 4'hF, "read-only register");
    write_refused(readonly[i][11:0], 32'h0000_0001, 4'hF, "read-only register");
  end
  shadow_check("after undefined and read-only writes");

  // unused bits and out-of-range values
  write_refused(MDT_ADDR_CMD, 32'h3, 4'hF, "RUN with STOP");
  write_refused(MDT_ADDR_CMD, 32'hB, 4'hF, "RUN with STOP and CLR_STAT");
  write_refused(MDT_ADDR_CMD, 32'h10, 4'hF, "CMD unused bit");
  write_refused(MDT_ADDR_IRQ_STATUS, 32'h40, 4'hF, "IRQ_STATUS unused bit");
  write_refused(MDT_ADDR_IRQ_ENABLE, 32'h40, 4'hF, "IRQ_ENABLE unused bit");
  write_refused(MDT_ADDR_IRQ_ENABLE, 32'h8000_003F, 4'hF, "IRQ_ENABLE unused bit");
  write_refused(MDT_ADDR_CFG_LOCK, 32'h2, 4'hF, "CFG_LOCK unused bit");
  write_refused(MDT_ADDR_CFG_MODE, 32'h8, 4'hF, "CFG_MODE unused bit");
  foreach (bad_bins[i]) write_refused(MDT_ADDR_CFG_BINS, bad_bins[i], 4'hF, "CFG_BINS");
  foreach (bad_binw[i]) write_refused(MDT_ADDR_CFG_BINW, bad_binw[i], 4'hF, "CFG_BINW");
  write_refused(MDT_ADDR_CFG_GATE, 32'h1_0000, 4'hF, "CFG_GATE");
  write_refused(MDT_ADDR_CFG_GATE, 32'hFFFF_FFFF, 4'hF, "CFG_GATE");
  write_refused(MDT_ADDR_CFG_SHOTS, 0, 4'hF, "CFG_SHOTS");
  write_refused(MDT_ADDR_CFG_SHOTS, 4096, 4'hF, "CFG_SHOTS");
  write_refused(MDT_ADDR_CFG_PERIOD, 0, 4'hF, "CFG_PERIOD");
  write_refused(MDT_ADDR_CFG_PERIOD, 31, 4'hF, "CFG_PERIOD");
  write_refused(MDT_ADDR_CFG_PERIOD, 32'h1_0000, 4'hF, "CFG_PERIOD");
  write_refused(MDT_ADDR_CFG_TDC_LAT, TDC_LAT_MAX + 1, 4'hF, "CFG_TDC_LAT");
  write_refused(MDT_ADDR_CFG_TDC_LAT, 32'h100, 4'hF, "CFG_TDC_LAT");
  write_refused(MDT_ADDR_CFG_CH_EN, 0, 4'hF, "CFG_CH_EN");
  write_refused(MDT_ADDR_CFG_CH_EN, 32'h1_FFFF, 4'hF, "CFG_CH_EN");
  write_refused(MDT_ADDR_CFG_SEED, 0, 4'hF, "CFG_DITHER_SEED");
  write_refused(MDT_ADDR_CFG_SEED, 32'h1_0001, 4'hF, "CFG_DITHER_SEED");
  write_refused(MDT_ADDR_CFG_SFWD, 32'h1000, 4'hF, "CFG_SCALE_FWD");
  write_refused(MDT_ADDR_CFG_SINV, 32'h800, 4'hF, "CFG_SCALE_INV");
  write_refused(MDT_ADDR_CFG_XSHIFT, 32, 4'hF, "CFG_SCALE_XSP");
  write_refused(MDT_ADDR_CFG_FSHIFT, 32, 4'hF, "CFG_FIR_SHIFT");
  write_refused(MDT_ADDR_CFG_PK_K, 32'h100, 4'hF, "CFG_PK_K");
  write_refused(MDT_ADDR_CFG_PK_SEP, 0, 4'hF, "CFG_PK_SEP");
  write_refused(MDT_ADDR_CFG_PK_SEP, 64, 4'hF, "CFG_PK_SEP");
  write_refused(MDT_ADDR_CFG_PK_MIN, 256, 4'hF, "CFG_PK_MIN");
  for (int j = 0; j < MDT_TAPS; j += 5) begin
    write_refused(MDT_ADDR_FIR_COEF + 4 * j, 32'h0000_0800, 4'hF, "FIR_COEF");
    write_refused(MDT_ADDR_FIR_COEF + 4 * j, 32'hFFFF_F7FF, 4'hF, "FIR_COEF");
    write_refused(MDT_ADDR_FIR_COEF + 4 * j, 32'h0000_1000, 4'hF, "FIR_COEF");
  end
  write_refused(MDT_ADDR_RING_BASE, 32'h8000_0008, 4'hF, "RING_BASE");
  write_refused(MDT_ADDR_RING_BASE, 32'h0000_0001, 4'hF, "RING_BASE");
  write_refused(MDT_ADDR_RING_SIZE, 0, 4'hF, "RING_SIZE");
  write_refused(MDT_ADDR_RING_SIZE, 1, 4'hF, "RING_SIZE");
  write_refused(MDT_ADDR_RING_SIZE, 32'h1_0000, 4'hF, "RING_SIZE");
  write_refused(MDT_ADDR_RING_TAIL, 32'(MDT_RST_RING_SIZE), 4'hF, "RING_TAIL");
  write_refused(MDT_ADDR_RING_TAIL, 32'h1_0000, 4'hF, "RING_TAIL");
  write_refused(MDT_ADDR_TPL_INDEX, 256, 4'hF, "TPL_INDEX");
  write_refused(MDT_ADDR_TPL_DATA, 32'h1_0000, 4'hF, "TPL_DATA");
  u_apb.rd_check(MDT_ADDR_TPL_INDEX, 0, 32'hFFFF_FFFF);
  shadow_check("after illegal values");

  // legal edges
  write_taken(MDT_ADDR_IRQ_ENABLE, 32'h3F, 4'hF, 32'h3F);
  write_taken(MDT_ADDR_IRQ_ENABLE, 32'h0, 4'hF, 32'h0);
  write_taken(MDT_ADDR_CFG_MODE, 32'h7, 4'hF, 32'h7);
  write_taken(MDT_ADDR_CFG_BINS, 256, 4'hF, 256);
  write_taken(MDT_ADDR_CFG_BINW, 8, 4'hF, 8);
  write_taken(MDT_ADDR_CFG_GATE, 65535, 4'hF, 65535);
  write_taken(MDT_ADDR_CFG_SHOTS, 4095, 4'hF, 4095);
  write_taken(MDT_ADDR_CFG_SHOTS, 1, 4'hF, 1);
  write_taken(MDT_ADDR_CFG_PERIOD, 32, 4'hF, 32);
  write_taken(MDT_ADDR_CFG_PERIOD, 65535, 4'hF, 65535);
  write_taken(MDT_ADDR_CFG_CH_EN, 32'h8000, 4'hF, 32'h8000);
  write_taken(MDT_ADDR_CFG_SEED, 32'hFFFF, 4'hF, 32'hFFFF);
  write_taken(MDT_ADDR_CFG_SINV, 32'h7FF, 4'hF, 32'h7FF);
  write_taken(MDT_ADDR_CFG_XSHIFT, 31, 4'hF, 31);
  write_taken(MDT_ADDR_CFG_FSHIFT, 0, 4'hF, 0);
  write_taken(MDT_ADDR_CFG_PK_K, 32'hFF, 4'hF, 32'hFF);
  write_taken(MDT_ADDR_FIR_COEF, 32'hFFFF_F800, 4'hF, 32'hFFFF_F800);
  write_taken(MDT_ADDR_FIR_COEF + 4, 32'h7FF, 4'hF, 32'h7FF);
  write_taken(MDT_ADDR_RING_BASE, 32'hFFFF_FFF0, 4'hF, 32'hFFFF_FFF0);
  write_taken(MDT_ADDR_RING_SIZE, 2, 4'hF, 2);
  write_taken(MDT_ADDR_RING_TAIL, 1, 4'hF, 1);
  write_refused(MDT_ADDR_RING_TAIL, 2, 4'hF, "RING_TAIL at RING_SIZE");
  write_taken(MDT_ADDR_RING_SIZE, 65535, 4'hF, 65535);
  shadow[MDT_ADDR_RING_TAIL] = 0;
  write_taken(MDT_ADDR_TPL_INDEX, 255, 4'hF, 255);

  // byte strobes: the check applies to the merged value
  write_refused(MDT_ADDR_CFG_BINS, 32'h0000_0300, 4'b0010, "CFG_BINS byte 1 to 0x300");
  write_taken(MDT_ADDR_CFG_BINS, 32'h0000_0200, 4'b0010, 512);
  write_taken(MDT_ADDR_CFG_BINS, 32'hFFFF_FF00, 4'b0001, 512);
  write_refused(MDT_ADDR_CFG_GATE, 32'h0001_0000, 4'b0100, "CFG_GATE byte 2");
  write_taken(MDT_ADDR_CFG_GATE, 32'h0000_1200, 4'b0010, 32'h12FF);
  write_taken(MDT_ADDR_CFG_BINS, 32'hFFFF_FFFF, 4'b0000, 512);
  write_taken(MDT_ADDR_CFG_CH_EN, 32'h0, 4'b0000, 32'h8000);
  write_taken(MDT_ADDR_CFG_CH_EN, 32'h0, 4'b0001, 32'h8000);
  write_refused(MDT_ADDR_CFG_CH_EN, 32'h0, 4'b0010, "CFG_CH_EN cleared by byte 1");
  u_apb.write(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN, 4'b0000, err);
  if (err) dv_fail("PSLVERR on a CMD write with no strobes");
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (v[MDT_STATUS_RUNNING]) dv_fail("RUN taken from a CMD write with no strobes");
  u_apb.rd_check(MDT_ADDR_CMD, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_TPL_DATA, 0, 32'hFFFF_FFFF);
  shadow_check("after legal edges");
endtask

// One register written during RUN; the frames show the old settings up to a
// boundary and the new ones after it
task automatic regs_run_change(input logic [11:0] addr, input logic [31:0] value,
                               input mdt_cfg_t next, input string name);
  int frames_before;
  cfg_old      = cfg_now;
  cfg_changing = 1;
  cfg_new_seen = 0;
  bfm_blend(cfg_old, next);
  u_apb.wr(addr, value);
  if (addr == MDT_ADDR_CFG_PK_MIN) reg_pkmin = value[7:0];
  if (addr == MDT_ADDR_CFG_SFWD) reg_sfwd = value[11:0];
  cfg_now = next;
  lr_photons(next);
  frames_before = frames_checked;
  while (!cfg_new_seen) begin
    run_frames(1);
    if (frames_checked - frames_before > 4)
      dv_fail($sformatf(
              "%s written during RUN unseen after %0d frames", name, frames_checked - frames_before
              ));
  end
  cfg_changing = 0;
  bfm_follow(cfg_now);
  $display("%s written during RUN took effect within %0d frames", name,
           frames_checked - frames_before);
endtask

task automatic regs_run_writes();
  mdt_cfg_t cfg, next, keep;
  logic [31:0] v, head;
  bit err;
  int jobs_before, edges_before;
  int tpl[MDT_TPL_LEN];
  shots_vary   = 1;
  period_exact = 1;
  cfg          = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots    = 6;
  cfg.period   = 300;
  cfg.gate     = 100;
  cfg.pkk      = 8'h50;
  cfg.mode     = 3'b100;
  configure(cfg);
  ring_default(256);
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h0);
  lr_photons(cfg);
  start_run();
  run_frames(2);

  // RUN with STOP and ring writes while running
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  write_refused(MDT_ADDR_CMD, 32'h3, 4'hF, "RUN with STOP while running");
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (!v[MDT_STATUS_RUNNING]) dv_fail("STOP taken from a refused RUN with STOP");
  shadow[MDT_ADDR_RING_BASE] = RING_BASE;
  shadow[MDT_ADDR_RING_SIZE] = 256;
  write_refused(MDT_ADDR_RING_BASE, 32'h4000_0000, 4'hF, "RING_BASE while running");
  write_refused(MDT_ADDR_RING_SIZE, 128, 4'hF, "RING_SIZE while running");

  // one register at a time
  next = cfg_now;
  next.mode = 3'b110;
  regs_run_change(MDT_ADDR_CFG_MODE, next.mode, next, "CFG_MODE");
  next = cfg_now;
  next.mode = 3'b100;
  regs_run_change(MDT_ADDR_CFG_MODE, next.mode, next, "CFG_MODE");
  next = cfg_now;
  next.size = MDT_SIZE_512;
  regs_run_change(MDT_ADDR_CFG_BINS, 512, next, "CFG_BINS");
  next = cfg_now;
  next.binw = MDT_BINW_1;
  regs_run_change(MDT_ADDR_CFG_BINW, 1, next, "CFG_BINW");
  next = cfg_now;
  next.gate = 700;
  regs_run_change(MDT_ADDR_CFG_GATE, 700, next, "CFG_GATE");
  next = cfg_now;
  next.shots = 9;
  regs_run_change(MDT_ADDR_CFG_SHOTS, 9, next, "CFG_SHOTS");
  next = cfg_now;
  next.period = 420;
  regs_run_change(MDT_ADDR_CFG_PERIOD, 420, next, "CFG_PERIOD");
  // Events 60 cycles late fall after the old gate end and before the new
  // one, so only the new CFG_TDC_LAT takes them
  next = cfg_now;
  next.lat = 100;
  lat_late = 100;
  u_tdc.lat_min = 60;
  regs_run_change(MDT_ADDR_CFG_TDC_LAT, 100, next, "CFG_TDC_LAT");
  lat_late = 0;
  next = cfg_now;
  next.chen = 16'h5A5A;
  regs_run_change(MDT_ADDR_CFG_CH_EN, 32'h5A5A, next, "CFG_CH_EN");
  next = cfg_now;
  next.fshift = 6;
  regs_run_change(MDT_ADDR_CFG_FSHIFT, 6, next, "CFG_FIR_SHIFT");
  next = cfg_now;
  next = cfg_with_coef(next, 4, -900);
  regs_run_change(MDT_ADDR_FIR_COEF + 16, 32'hFFFF_FC7C, next, "FIR_COEF[4]");
  // The floor of 40 photons removes the half-strength echo, and without a
  // floor and at 0.25 sigma single ambient photons pass
  next = cfg_now;
  next.pkmin = 40;
  regs_run_change(MDT_ADDR_CFG_PK_MIN, 40, next, "CFG_PK_MIN");
  next = cfg_now;
  next.pkmin = 0;
  regs_run_change(MDT_ADDR_CFG_PK_MIN, 0, next, "CFG_PK_MIN");
  next = cfg_now;
  next.pkk = 8'h04;
  regs_run_change(MDT_ADDR_CFG_PK_K, 8'h04, next, "CFG_PK_K");
  next = cfg_now;
  next.pksep = 40;
  regs_run_change(MDT_ADDR_CFG_PK_SEP, 40, next, "CFG_PK_SEP");

  // CODED settings with the register schedule
  tpl_make(tpl, 16, 6000, -6000, 64'd33);
  lr_tpl = tpl;
  tpl_stage(tpl, 0, MDT_TPL_LEN);
  u_apb.rd(MDT_ADDR_TPL_INDEX, v);
  if (v != 0) dv_fail($sformatf("TPL_INDEX %0d after 256 samples", v));
  u_apb.wr(MDT_ADDR_TPL_INDEX, 17);
  u_apb.rd_check(MDT_ADDR_TPL_INDEX, 17, 32'hFFFF_FFFF);
  u_apb.wr(MDT_ADDR_TPL_INDEX, 0);
  tpl_stage(tpl, 0, MDT_TPL_LEN);
  tpl_commit(tpl, next_frame);
  next = cfg_now;
  next.pksep = 4;
  next.pkk = 8'h30;
  next.pkmin = 3;
  next.mode = 3'b101;
  next.scale_auto = 0;
  next.sfwd = 11'h03C;
  next.sinv = 11'h180;
  next.xshift = 9;
  u_apb.wr(MDT_ADDR_CFG_LOCK, 1);
  keep = cfg_now;
  configure_now(next);
  cfg_now = keep;
  bfm_follow(keep);
  lr_photons(next);
  regs_run_change(MDT_ADDR_CFG_LOCK, 0, next, "CFG_LOCK release");
  next = cfg_now;
  next.sfwd = 11'h0FC;
  regs_run_change(MDT_ADDR_CFG_SFWD, {1'b0, next.sfwd}, next, "CFG_SCALE_FWD");
  reg_sfwd = {1'b0, next.sfwd};
  next = cfg_now;
  next.sinv = 11'h1C0;
  regs_run_change(MDT_ADDR_CFG_SINV, next.sinv, next, "CFG_SCALE_INV");
  next = cfg_now;
  next.xshift = 7;
  regs_run_change(MDT_ADDR_CFG_XSHIFT, 7, next, "CFG_SCALE_XSP");
  next = cfg_now;
  next.scale_auto = 1;
  regs_run_change(MDT_ADDR_CFG_SFWD, {1'b1, next.sfwd}, next, "CFG_SCALE_FWD.AUTO");
  reg_sfwd = {1'b1, next.sfwd};

  // a new N with the same template, each asking for its own template job
  jobs_before  = spec_jobs;
  edges_before = job_edges;
  job_watch    = 1;
  next = cfg_now;
  next.size = MDT_SIZE_1024;
  regs_run_change(MDT_ADDR_CFG_BINS, 1024, next, "CFG_BINS in CODED");
  next = cfg_now;
  next.size = MDT_SIZE_256;
  regs_run_change(MDT_ADDR_CFG_BINS, 256, next, "CFG_BINS in CODED");
  next = cfg_now;
  next.size = MDT_SIZE_512;
  regs_run_change(MDT_ADDR_CFG_BINS, 512, next, "CFG_BINS in CODED");
  job_watch = 0;
  repeat (8) @(negedge clk);
  $display(
      "template jobs for new sizes: %0d seen on STATUS.TPL_JOB, %0d by the stale-spectrum rule",
      job_edges - edges_before, spec_jobs - jobs_before);
  if (spec_jobs - jobs_before != 3 || job_edges - edges_before != 3)
    dv_fail($sformatf(
            "%0d template jobs seen and %0d expected for three new sizes",
            job_edges - edges_before,
            spec_jobs - jobs_before
            ));

  // RUN while running is ignored: the laser model's LFSR is not reloaded,
  // so a reload would show on the next dither
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  run_frames(1);
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (!v[MDT_STATUS_RUNNING]) dv_fail($sformatf("STATUS %08h after RUN while running", v));

  // immediate registers: IRQ_STATUS clears and IRQ_ENABLE drives irq at once
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (!v[MDT_IRQ_FRAME_DONE]) dv_fail("FRAME_DONE not raised while running");
  begin
    logic [31:0] frames_then, frames_now;
    u_apb.rd(MDT_ADDR_STAT_FRAMES, frames_then);
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_FRAME_DONE);
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    u_apb.rd(MDT_ADDR_STAT_FRAMES, frames_now);
    if (v[MDT_IRQ_FRAME_DONE] && frames_then == frames_now)
      dv_fail("FRAME_DONE still set after its W1C write with no frame done since");
    run_frames(1);
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (!v[MDT_IRQ_FRAME_DONE]) dv_fail("FRAME_DONE not raised again after the W1C write");
  end
  if (irq !== 1'b0) dv_fail("irq high with IRQ_ENABLE 0");
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1);
  repeat (2) @(negedge clk);
  if (irq !== 1'b1) dv_fail("irq low after FRAME_DONE was enabled");
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h0);
  repeat (2) @(negedge clk);
  if (irq !== 1'b0) dv_fail("irq high after IRQ_ENABLE was cleared");

  // seed: loaded at the next RUN, the running LFSR goes on
  next = cfg_now;
  next.mode = 3'b111;
  next.seed = 16'h1357;
  u_apb.wr(MDT_ADDR_CFG_SEED, 32'h1357);
  regs_run_change(MDT_ADDR_CFG_MODE, next.mode, next, "CFG_MODE.DITHER");

  // STOP: ring writes refused while a frame is still busy
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (v[MDT_STATUS_RUNNING] || !v[MDT_STATUS_BUSY])
    dv_fail($sformatf("STATUS %08h right after STOP with frames in flight", v));
  write_refused(MDT_ADDR_RING_BASE, 32'h4000_0000, 4'hF, "RING_BASE while busy");
  write_refused(MDT_ADDR_RING_SIZE, 128, 4'hF, "RING_SIZE while busy");
  stop_and_drain();
  final_checks(frames_checked);

  // an accepted ring write zeroes both pointers
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  if (head == 0) dv_fail("RING_HEAD 0 after the frames, the pointer reset cannot be seen");
  ring_setup(RING_BASE, 256);
  u_apb.rd_check(MDT_ADDR_RING_HEAD, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_RING_TAIL, 0, 32'hFFFF_FFFF);

  // the new seed from the next RUN, checked by the laser model on every fire
  start_run();
  run_frames(2);
  stop_and_drain();
endtask

// CLR_STAT with every statistic that the run made nonzero
task automatic regs_clear_stats();
  logic [31:0] v;
  int nonzero;
  nonzero = 0;
  for (int a = MDT_ADDR_STAT_DROP; a <= MDT_ADDR_STAT_TMO; a += 4) begin
    u_apb.rd(a[11:0], v);
    if (v != 0) nonzero++;
  end
  $display("%0d statistics nonzero before CLR_STAT", nonzero);
  u_apb.rd(MDT_ADDR_STAT_FRAMES, v);
  if (v == 0) dv_fail("STAT_FRAMES zero before CLR_STAT");
  u_apb.rd(MDT_ADDR_STAT_AXIERR, v);
  if (v == 0) dv_fail("STAT_AXI_ERR zero before CLR_STAT");
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT);
  for (int a = MDT_ADDR_STAT_DROP; a <= MDT_ADDR_STAT_TMO; a += 4)
    u_apb.rd_check(a[11:0], 0, 32'hFFFF_FFFF);
endtask

task automatic case_regs_map();
  logic [31:0] v;
  int tpl[MDT_TPL_LEN];
  bit err;
  shadow_reset();
  shadow_check("reset values");
  regs_illegal();

  // LOAD_TPL during the template scan
  for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = i;
  u_apb.wr(MDT_ADDR_TPL_INDEX, 0);
  tpl_stage(tpl, 0, MDT_TPL_LEN);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
  u_apb.wr(MDT_ADDR_TPL_DATA, 32'h7FFF);
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (!v[MDT_STATUS_TPL_JOB] || !v[MDT_STATUS_TPL_VALID])
    dv_fail($sformatf("STATUS %08h right after LOAD_TPL", v));
  shadow[MDT_ADDR_TPL_INDEX] = 1;
  shadow[MDT_ADDR_STATUS] = v;
  write_refused(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL, 4'hF, "LOAD_TPL during the scan");
  u_apb.rd_check(MDT_ADDR_TPL_INDEX, 1, 32'hFFFF_FFFF);
  wait_tpl_job(0);
  shadow[MDT_ADDR_STATUS] = 32'h1 << MDT_STATUS_TPL_VALID;

  // back to a known state for the running part
  do_reset(5);
  wait_sweep_done();
  shadow_reset();
  regs_run_writes();

  // statistics: an AXI error and the frames so far, then CLR_STAT
  u_mem.err_next = 1;
  start_run();
  run_frames(1);
  stop_and_drain();
  regs_clear_stats();
  u_apb.rd(MDT_ADDR_STAT_AXIERR, v);
  if (v != 0) dv_fail("STAT_AXI_ERR after CLR_STAT");
endtask

// ============================================================================
// Resets
// ============================================================================
// Every register off its reset value, a template loaded and frames run
task automatic reset_dirty();
  mdt_cfg_t cfg;
  int tpl[MDT_TPL_LEN];
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 4;
  cfg.period = 300;
  cfg.sinv = 11'h0FF;
  cfg.xshift = 3;
  cfg.pkmin = 9;
  configure(cfg);
  ring_default(64);
  enable_irqs();
  for (int i = 0; i < MDT_TPL_LEN; i++) tpl[i] = 100 + i;
  load_template(tpl);
  u_apb.wr(MDT_ADDR_TPL_DATA, 5);
  photons_default(cfg, 3.0, 10.0);
  u_tdc.range_lsb = 1500;
  start_run();
  run_frames(2);
  u_apb.wr(MDT_ADDR_CFG_LOCK, 1);
endtask

// Sweep length seen on STATUS.SWEEP with back-to-back reads from the first
// cycle out of reset, and the ports during the sweep
task automatic sweep_measure(output int first_low);
  logic [31:0] v;
  int start, last_high;
  start = rel_edges;
  last_high = -1;
  first_low = -1;
  while (first_low < 0) begin
    int at;
    u_apb.rd(MDT_ADDR_STATUS, v);
    at = rel_edges;
    if (v[MDT_STATUS_SWEEP]) last_high = at;
    else first_low = at;
    if (at > 3000) dv_fail("STATUS.SWEEP high 3,000 cycles after reset");
  end
  $display("SWEEP high at edge %0d, low at edge %0d after rst_n rose", last_high, first_low);
  if (last_high < 0) dv_fail("STATUS.SWEEP never seen high after reset");
  // the block leaves reset on edge 3, so the sweep covers edges 4 to 1,027
  // and a read ending on edge 1,028 is the last to show it
  if (last_high < 1028 - 2 || first_low > 1028 + 3)
    dv_fail($sformatf(
            "sweep seen from edge 4 to %0d..%0d, 1,024 cycles expected", last_high, first_low));
endtask

task automatic case_reset_alone();
  logic [31:0] v;
  int low_at;
  shadow_reset();
  reset_dirty();
  traffic_on = 0;
  // wait for a quiet moment: no burst outstanding, between shots
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  @(negedge clk);
  reset_assert_async();
  repeat (8) @(negedge clk);
  rst_n = 1'b1;
  forget_history();
  frames_checked  = 0;
  u_apb.zero_wait = 1;
  wait_rel_edge(2);
  @(negedge clk);
  sweep_measure(low_at);

  // the ports during the sweep were quiet: no fire, no write
  if (u_laser.fires != 0) dv_fail("laser fired during the sweep");
  if (u_mem.bursts != bursts_at_reset) dv_fail("AXI burst during the sweep");
  shadow_check("registers after reset");
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (v != 0) dv_fail($sformatf("STATUS %08h after the sweep", v));
endtask

// Reset with events arriving, an APB write in its access phase and bursts
// outstanding
task automatic case_reset_traffic();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int tries;
  bit err;
  // long shots, so that records of one frame are written while the next
  // one acquires
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 8;
  cfg.period = 260;
  configure(cfg);
  ring_default(256);
  u_mem.b_delay_max = 300;
  photons_default(cfg, 4.0, 30.0);
  u_tdc.range_lsb = 20000;
  start_run();
  run_frames(1);

  // wait for bursts outstanding and events in flight
  tries = 0;
  while (!(u_mem.outstanding >= 2 && u_tdc.idle() == 0)) begin
    @(negedge clk);
    tries++;
    if (tries > 200000) dv_fail("never found bursts outstanding with events in flight");
  end

  // the write reaches its access phase, then reset falls inside it
  fork
    u_apb.write(MDT_ADDR_CFG_GATE, 32'h0000_1234, 4'hF, err);
    begin
      @(posedge clk);
      while (!(psel && !penable)) @(posedge clk);
      @(negedge clk);
      #1;
      if (!(psel && penable)) dv_fail("APB access phase not reached");
      $display("reset at cycle %0d: %0d bursts outstanding, APB write in its access phase",
               u_wd.cycle, u_mem.outstanding);
      reset_assert_async();
      u_mem.offer_stale(2'b10, 400);
      repeat (20) @(negedge clk);
      if (u_mem.stale_taken != 0) dv_fail("response taken in reset");
      rst_n = 1'b1;
    end
  join
  forget_history();
  frames_checked = 0;
  sat_total      = 0;
  stall_frames   = 0;
  rec_offered    = 0;
  ring_total     = 0;
  if (err) dv_fail("PSLVERR on the write that spanned the reset");
  wait_rel_edge(4);
  $display("stale response: %0d taken, %0d withdrawn, outstanding in memory %0d",
           u_mem.stale_taken, u_mem.stale_dropped, u_mem.outstanding);

  // the write completed after reset and took effect then
  u_apb.rd_check(MDT_ADDR_CFG_GATE, 32'h1234, 32'hFFFF_FFFF);
  u_apb.wr(MDT_ADDR_CFG_GATE, cfg.gate);
  u_apb.rd_check(MDT_ADDR_RING_HEAD, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_STAT_AXIERR, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_STAT_FRAMES, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_IRQ_STATUS, 0, 32'hFFFF_FFFF);
  u_apb.rd(MDT_ADDR_STATUS, v);
  if ((v & ~(32'h1 << MDT_STATUS_SWEEP)) != 0) dv_fail($sformatf("STATUS %08h after reset", v));

  // the ring restarts at its base
  wait_sweep_done();
  configure(cfg);
  ring_default(256);
  u_mem.b_delay_max = 20;
  start_run();
  run_frames(3);
  stop_and_drain();
  final_checks(frames_checked);
  if (ring_total == 0) dv_fail("no record after the reset");
endtask

// Accesses in the first cycle after rst_n rises and in the first cycles with
// the block out of reset: setup phase sampled on edge 1, 2 or 3. PREADY is
// high from edge 5, so each completes on edge 5.
task automatic first_cycle_access(input bit write, input int setup_edge, input int index);
  logic [31:0] v;
  bit err;
  int setup_seen, done_seen;
  logic [31:0] value;
  value = 32'h10 + index;
  @(negedge clk);
  reset_assert_async();
  u_mem.offer_stale(2'b10, 200);
  repeat (6) @(negedge clk);

  // rst_n rises 1 ns after a rising edge, and the requester starts its setup
  // phase on the falling edge that follows
  @(posedge clk);
  #1 rst_n = 1'b1;
  fork
    begin
      if (setup_edge > 1) wait_rel_edge(setup_edge - 1);
      if (write) u_apb.write(MDT_ADDR_IRQ_ENABLE, value, 4'hF, err);
      else u_apb.read(MDT_ADDR_ID, v, err);
    end
    begin
      // TDC events on every channel in the same cycle as the setup phase
      if (setup_edge > 1) wait_rel_edge(setup_edge - 1);
      @(negedge clk);
      force_valid = '1;
      for (int c = 0; c < NC; c++) force_time[16*c+:16] = 16'(40 + c);
      @(negedge clk);
      force_valid = '0;
    end
    begin
      setup_seen = -1;
      done_seen  = -1;
      while (done_seen < 0) begin
        bit setup_now, done_now;
        @(posedge clk);
        setup_now = psel && !penable;
        done_now  = psel && penable && pready;
        #1;
        if (setup_now && setup_seen < 0) setup_seen = rel_edges;
        if (done_now) done_seen = rel_edges;
      end
    end
  join
  $display("first-cycle %s: setup on edge %0d, done on edge %0d, error %0d",
           write ? "write" : "read", setup_seen, done_seen, err);
  if (setup_seen != setup_edge)
    dv_fail($sformatf("setup phase on edge %0d, planned %0d", setup_seen, setup_edge));
  if (done_seen != 5)
    dv_fail($sformatf("access with setup on edge %0d completed on edge %0d", setup_edge, done_seen
            ));
  if (err) dv_fail("PSLVERR on the first-cycle access");
  if (write) u_apb.rd_check(MDT_ADDR_IRQ_ENABLE, value, 32'hFFFF_FFFF);
  else if (v != MDT_ID_VALUE) dv_fail($sformatf("first-cycle read of ID returned %08h", v));
  forget_history();
  wait_rel_edge(300);
  $display("stale response: %0d taken, %0d withdrawn", u_mem.stale_taken, u_mem.stale_dropped);
  u_apb.rd_check(MDT_ADDR_RING_HEAD, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_STAT_AXIERR, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_STAT_DROP, 0, 32'hFFFF_FFFF);
  u_apb.rd_check(MDT_ADDR_IRQ_STATUS, 0, 32'hFFFF_FFFF);
  for (int c = 0; c < NC; c++) begin
    u_apb.rd_check(MDT_ADDR_CH_RATE + 4 * c, 0, 32'hFFFF_FFFF);
    u_apb.rd_check(MDT_ADDR_CH_OOG + 4 * c, 0, 32'hFFFF_FFFF);
  end
endtask

task automatic case_reset_first_cycle();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int index;
  int fire_edge;
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 4;
  cfg.period = 300;
  index = 0;
  for (int setup_edge = 1; setup_edge <= 3; setup_edge++) begin
    first_cycle_access(0, setup_edge, index++);
    first_cycle_access(1, setup_edge, index++);
  end

  // RUN written during the sweep takes effect when it ends; events forced
  // in the first cycles must not reach the frame
  @(negedge clk);
  reset_assert_async();
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  forget_history();
  frames_checked = 0;
  sat_total      = 0;
  stall_frames   = 0;
  rec_offered    = 0;
  ring_total     = 0;
  wait_rel_edge(3);
  configure(cfg);
  ring_default(256);
  photons_default(cfg, 3.0, 10.0);
  u_tdc.range_lsb = 1500;
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (!v[MDT_STATUS_SWEEP]) dv_fail("sweep over before RUN was written");
  start_run();
  // the RUN waits for the end of the sweep, and so does STATUS.RUNNING
  u_apb.rd(MDT_ADDR_STATUS, v);
  $display("STATUS %08h after RUN in the sweep", v);
  if (v[MDT_STATUS_RUNNING] || !v[MDT_STATUS_SWEEP])
    dv_fail($sformatf("STATUS %08h after RUN in the sweep", v));
  while (!laser_fire) @(posedge clk);
  fire_edge = rel_edges;
  $display("first fire on edge %0d after rst_n rose, RUN written during the sweep", fire_edge);
  if (fire_edge < 1027) dv_fail($sformatf("laser fired on edge %0d, inside the sweep", fire_edge));
  if (fire_edge > 1027 + 64)
    dv_fail($sformatf("first fire on edge %0d, long after the sweep", fire_edge));
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (!v[MDT_STATUS_RUNNING]) dv_fail($sformatf("STATUS %08h after the first fire", v));
  run_frames(2);
  stop_and_drain();
  final_checks(frames_checked);
endtask

// ============================================================================
// TDC FIFO overflow
// ============================================================================
// On one channel a run of back-to-back events on distinct 2-bin words keeps
// the increment engine busy, and a burst on a single bin follows at once.
// The run fits the 16-entry FIFO, so every lost event belongs to the burst
// and the histogram is known from the drop count alone. The other channels
// stay within the rate that is never lost.
localparam OVF_CHAN = 5;
localparam OVF_RUN = 16;
localparam OVF_BURST = 120;
localparam OVF_BIN = 150;

task automatic case_tdc_overflow();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int shots_total, step;
  cfg        = pulse_cfg(MDT_SIZE_512, 0);
  cfg.lat    = TDC_LAT_MAX;
  cfg.shots  = 8;
  cfg.period = 400;
  configure(cfg);
  ring_default(1024);
  enable_irqs();

  u_tdc.clear_photons();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 2;
  u_tdc.range_lsb       = 3000;
  u_contract.check_rate = 0;
  drops_free            = 0;
  drop_chan             = OVF_CHAN;
  drop_ts               = int'(cfg.gate) + OVF_BIN * cfg_binw_lsb(cfg);
  shots_total           = 6 * int'(cfg.shots);
  step                  = 2 * cfg_binw_lsb(cfg);
  for (int s = 0; s < shots_total; s++)
    for (int c = 0; c < NC; c++) begin
      if (c == OVF_CHAN) begin
        for (int k = 0; k < OVF_RUN; k++)
        u_tdc.add_directed(s, c, int'(cfg.gate) + step * (10 + k), 1);
        for (int k = 0; k < OVF_BURST; k++) u_tdc.add_directed(s, c, drop_ts, 1);
      end else begin
        for (int k = 0; k < 3; k++)
        u_tdc.add_directed(s, c, int'(cfg.gate) + 2 * (20 + 9 * c) + 300 * k, 2);
      end
    end

  start_run();
  run_frames(3);
  stop_and_drain();
  final_checks(frames_checked);
  if (u_laser.fires > shots_total)
    dv_fail($sformatf("%0d fires, photons placed for %0d", u_laser.fires, shots_total));

  // drop statistic, channel counts and the interrupt cause
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  if (int'(v) != drops_total)
    dv_fail($sformatf("STAT_DROP %0d, frame records give %0d", v, drops_total));
  for (int c = 0; c < NC; c++) begin
    u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
    if (int'(v[31:16]) != ((c == OVF_CHAN) ? sat16(drops_last) : 0))
      dv_fail(
          $sformatf(
          "CH_RATE[%0d] %08h, %0d drops in the last frame", c, v, (c == OVF_CHAN) ? drops_last : 0
          ));
  end
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (!v[MDT_IRQ_TDC_DROP]) dv_fail($sformatf("IRQ_STATUS %02h without TDC_DROP", v));
  check_irq(32'h3F);
  $display("overflow: %0d frames, %0d events lost in all, %0d in the last frame", frames_checked,
           drops_total, drops_last);
endtask

// ============================================================================
// Drain rate of distinct and repeated words
// ============================================================================
// Every channel gets the same pattern in every shot, with DITHER clear so
// that each event's report cycle is fire + DRAIN_START + its slot. The
// latency of each event is chosen to put it on that cycle.
localparam DRAIN_START = 16;
localparam STEADY_RUN = 80;
localparam WORD_RUN = 48;
localparam DISTINCT_RUN = 40;
localparam FIFO_DEPTH = 16;
localparam TAIL_GAP = 48;
localparam TAIL_STEP = 3;
localparam DRAIN_FRAMES = 3;
localparam DRAIN_PLACED = 8;

function automatic mdt_cfg_t drain_cfg(input int size, input int shots);
  mdt_cfg_t cfg;
  cfg        = pulse_cfg(size, 0);
  cfg.mode   = 3'b000;
  cfg.binw   = MDT_BINW_1;
  cfg.lat    = TDC_LAT_MAX;
  cfg.shots  = shots;
  cfg.period = 400;
  return cfg;
endfunction

task automatic drain_event(input mdt_cfg_t cfg, input int shot, input int chan, input int bin,
                           input int slot);
  int ts;
  ts = int'(cfg.gate) + bin;
  u_tdc.add_directed(shot, chan, ts, DRAIN_START + slot - ts / 100);
endtask

task automatic drain_run(input mdt_cfg_t cfg, output int first);
  configure(cfg);
  u_tdc.clear_directed();
  first = u_laser.fires;
endtask

task automatic drain_go(input mdt_cfg_t cfg, input int first);
  start_run();
  run_frames(DRAIN_FRAMES);
  stop_and_drain();
  if (u_laser.fires > first + DRAIN_PLACED * int'(cfg.shots))
    dv_fail($sformatf("%0d fires, photons placed up to shot %0d", u_laser.fires,
                      first + DRAIN_PLACED * int'(cfg.shots)));
endtask

task automatic case_tdc_distinct_rate();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int first, shots, bin, tail, runs;

  ring_default(1024);
  enable_irqs();
  u_tdc.clear_photons();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 2;
  u_tdc.range_lsb       = 3000;
  u_contract.check_rate = 0;
  shots_vary            = 1;

  // one event every two cycles on distinct words, none lost
  cfg = drain_cfg(MDT_SIZE_512, 8);
  drain_run(cfg, first);
  shots = DRAIN_PLACED * int'(cfg.shots);
  for (int s = first; s < first + shots; s++)
    for (int c = 0; c < NC; c++)
      for (int k = 0; k < STEADY_RUN; k++) drain_event(cfg, s, c, 2 * (8 * c + k), 2 * k);
  drain_go(cfg, first);
  $display("steady: %0d events a shot per channel, one every two cycles", STEADY_RUN);

  // back to back on one word, none lost
  drain_run(cfg, first);
  for (int s = first; s < first + shots; s++)
    for (int c = 0; c < NC; c++)
      for (int k = 0; k < WORD_RUN; k++)
        drain_event(cfg, s, c, 2 * (20 + 8 * c) + ((k < WORD_RUN / 2) ? 0 : 1), k);
  drain_go(cfg, first);
  final_checks(frames_checked);
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  if (v != 0) dv_fail($sformatf("STAT_DROP %0d before the lossy run", v));
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v[MDT_IRQ_TDC_DROP]) dv_fail($sformatf("IRQ_STATUS %02h, TDC_DROP before the lossy run", v));
  $display("one word: %0d events a shot per channel back to back", WORD_RUN);

  // Back to back on distinct words. The FIFO is empty when a shot starts,
  // so the first FIFO_DEPTH events of a run are never lost. Which of the
  // later ones are lost depends on the first cycles of the drain, which the
  // specification leaves open. They go on bins three apart that get one
  // photon each a frame, in at most 8 of the 16 background segments, so no
  // FIR window of them reaches the detection floor, the background stays 0
  // and every record is the same whichever of them are lost.
  cfg = drain_cfg(MDT_SIZE_1024, 4);
  drain_run(cfg, first);
  shots = DRAIN_PLACED * int'(cfg.shots);
  for (int s = first; s < first + shots; s++)
    for (int c = 0; c < NC; c++) begin
      tail = 24 + 4 * c + 2 * FIFO_DEPTH + TAIL_GAP;
      for (int k = 0; k < DISTINCT_RUN; k++) begin
        if (k < FIFO_DEPTH) bin = 24 + 4 * c + 2 * k;
        else
          bin = tail + TAIL_STEP * ((DISTINCT_RUN - FIFO_DEPTH) * ((s - first) % int'(cfg.shots)) +
                                    k - FIFO_DEPTH);
        drain_event(cfg, s, c, bin, k);
      end
      unsure_from[c] = int'(cfg.gate) + tail;
    end
  runs       = int'(cfg.shots) * NC;
  drops_free = 0;
  unsure_on  = 1;
  drops_min  = runs;
  drain_go(cfg, first);
  final_checks(frames_checked);

  // drop statistic, channel counts and the interrupt cause
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  if (int'(v) != drops_total)
    dv_fail($sformatf("STAT_DROP %0d, frame records give %0d", v, drops_total));
  for (int c = 0; c < NC; c++) begin
    u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
    if (int'(v[31:16]) < int'(cfg.shots))
      dv_fail($sformatf("CH_RATE[%0d] %08h, fewer drops than runs in the last frame", c, v));
    $display("CH_RATE[%0d] last frame: %0d accepted, %0d lost of %0d", c, v[15:0], v[31:16],
             int'(cfg.shots) * DISTINCT_RUN);
  end
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (!v[MDT_IRQ_TDC_DROP]) dv_fail($sformatf("IRQ_STATUS %02h without TDC_DROP", v));
  check_irq(32'h3F);
  $display("distinct: %0d events lost in all, %0d in the last frame, %0d runs of %0d a frame",
           drops_total, drops_last, runs, DISTINCT_RUN);
endtask

// ============================================================================
// Back-to-back register access
// ============================================================================
// A sequence runs with the APB model in back-to-back mode, so each setup
// phase follows the previous access phase with no idle cycle. No other
// process uses the bus meanwhile, which b2b_end checks by the tickets.
localparam logic [31:0] RING_BASE_ALT = 32'h8004_0000;
localparam STATUS_RUN_BUSY = (1 << MDT_STATUS_RUNNING) | (1 << MDT_STATUS_BUSY);

int b2b_first = 0;

task automatic b2b_begin();
  b2b_first          = u_apb.issued;
  u_apb.back_to_back = 1;
endtask

task automatic b2b_end(input string what, input int count);
  u_apb.back_to_back = 0;
  if (u_apb.issued - b2b_first != count || !u_apb.joined_run(b2b_first, count))
    dv_fail($sformatf(
            "%s: %0d transfers from ticket %0d, %0d back to back expected",
            what,
            u_apb.issued - b2b_first,
            b2b_first,
            count
            ));
endtask

// STATUS against sections 6.3 and 10.1 of the Interface Specification. An
// expected RUNNING or BUSY of -1 takes either value. A buffer that is not
// FREE belongs to a frame that is prepared, acquiring or processing.
function automatic void status_check(input string what, input logic [31:0] v, input int running,
                                     input int busy);
  logic [2:0] buf0, buf1;
  buf0 = v[MDT_STATUS_BUF0_LSB+:3];
  buf1 = v[MDT_STATUS_BUF1_LSB+:3];
  if (running >= 0 && v[MDT_STATUS_RUNNING] != running[0])
    dv_fail($sformatf("%s: STATUS %08h, RUNNING %0d expected", what, v, running));
  if (busy >= 0 && v[MDT_STATUS_BUSY] != busy[0])
    dv_fail($sformatf("%s: STATUS %08h, BUSY %0d expected", what, v, busy));
  if (buf0 > MDT_BUF_PROC || buf1 > MDT_BUF_PROC)
    dv_fail($sformatf("%s: STATUS %08h with an undefined buffer state", what, v));
  if ((buf0 != MDT_BUF_FREE || buf1 != MDT_BUF_FREE) && !v[MDT_STATUS_BUSY])
    dv_fail($sformatf("%s: STATUS %08h, a buffer is owned and BUSY is low", what, v));
endfunction

// Ring reader and memory model moved to a ring that the block accepted
task automatic ring_follow(input logic [31:0] base, input int size);
  ring_base_q     = base;
  ring_size_q     = size;
  ring_tail       = 0;
  u_mem.ring_base = base;
  u_mem.ring_size = size;
  u_mem.slot_unread.delete();
endtask

// Records whose write responses returned before an accepted ring write and
// that firmware had not read, taken from memory because RING_HEAD is now 0
task automatic ring_drain_memory();
  while (u_mem.slot_unread.exists(ring_tail) && u_mem.slot_unread[ring_tail]) begin
    logic [ 31:0] addr;
    logic [127:0] rec;
    addr        = ring_base_q + 32'(ring_tail) * 16;
    rec[63:0]   = u_mem.peek(addr);
    rec[127:64] = u_mem.peek(addr + 8);
    ring_recs.push_back(rec);
    ring_bcycle.push_back(u_mem.slot_bcycle[ring_tail]);
    u_mem.release_slot(ring_tail);
    ring_tail = (ring_tail + 1 == ring_size_q) ? 0 : ring_tail + 1;
    ring_total++;
  end
endtask

// Slots between the tail that firmware wrote and a RING_HEAD read
function automatic int ring_unread(input logic [31:0] head);
  return (int'(head) - ring_tail + ring_size_q) % ring_size_q;
endfunction

// Refused ring write: the register, RING_TAIL and RING_HEAD keep their values
task automatic ring_kept(input string what, input logic [31:0] base, input logic [31:0] size,
                         input logic [31:0] head, input logic [31:0] tail);
  if (base != ring_base_q || int'(size) != ring_size_q)
    dv_fail($sformatf(
            "%s: RING_BASE %08h RING_SIZE %0d after a refused write, %08h and %0d expected",
            what,
            base,
            size,
            ring_base_q,
            ring_size_q
            ));
  if (int'(tail) != ring_tail)
    dv_fail($sformatf("%s: RING_TAIL %0d after a refused write, %0d expected", what, tail,
                      ring_tail));
  // After a poll at most three frames write records: one processing, one
  // acquiring and one prepared, each with four echoes a channel at most
  if (ring_unread(head) > 3 * (4 * NC + 1))
    dv_fail($sformatf("%s: RING_HEAD %0d after a refused write with RING_TAIL %0d", what, head,
                      ring_tail));
endtask

// RUN during the sweep is held and STOP before the sweep ends cancels it
task automatic b2b_sweep();
  logic [31:0] s0, s1, s2;
  do_reset(5);
  repeat (8) @(negedge clk);
  b2b_begin();
  u_apb.rd(MDT_ADDR_STATUS, s0);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  u_apb.rd(MDT_ADDR_STATUS, s1);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.rd(MDT_ADDR_STATUS, s2);
  b2b_end("RUN and STOP in the sweep", 5);
  if (!s0[MDT_STATUS_SWEEP] || !s1[MDT_STATUS_SWEEP])
    dv_fail($sformatf("STATUS %08h and %08h, the sweep is over too early", s0, s1));
  status_check("before RUN in the sweep", s0, 0, 0);
  status_check("right after RUN in the sweep", s1, 0, 0);
  status_check("right after STOP in the sweep", s2, 0, 0);
  wait_sweep_done();
  repeat (2000) @(negedge clk);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  status_check("after the sweep with RUN cancelled", s0, 0, 0);
  if (u_laser.fires != 0) dv_fail($sformatf("%0d fires after RUN and STOP in the sweep", u_laser.fires));
endtask

task automatic case_regs_back_to_back();
  mdt_cfg_t cfg;
  logic [31:0] s0, s1, base, size, head, tail, head0;
  bit err;
  int fires_before;

  b2b_sweep();

  cfg        = pulse_cfg(MDT_SIZE_512, 0);
  cfg.shots  = 8;
  cfg.period = 400;
  configure(cfg);
  ring_default(1024);
  photons_default(cfg, 3.0, 10.0);
  u_tdc.range_lsb = 30000;
  start_run();
  run_frames(2);
  stop_and_drain();

  // idle: RING_BASE, then the pointers, STATUS and the ring registers
  u_apb.rd(MDT_ADDR_RING_HEAD, head0);
  if (head0 == 0) dv_fail("RING_HEAD 0 after two frames, the pointer reset cannot be seen");
  b2b_begin();
  u_apb.write(MDT_ADDR_RING_BASE, RING_BASE_ALT, 4'hF, err);
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  u_apb.rd(MDT_ADDR_RING_TAIL, tail);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  u_apb.rd(MDT_ADDR_RING_BASE, base);
  u_apb.rd(MDT_ADDR_RING_SIZE, size);
  b2b_end("RING_BASE while idle", 6);
  if (err) dv_fail("PSLVERR on RING_BASE while idle");
  if (head != 0 || tail != 0)
    dv_fail($sformatf("RING_HEAD %0d RING_TAIL %0d right after an accepted RING_BASE", head, tail));
  status_check("right after RING_BASE while idle", s0, 0, 0);
  if (base != RING_BASE_ALT || size != 1024)
    dv_fail($sformatf("RING_BASE %08h RING_SIZE %0d right after RING_BASE", base, size));
  ring_follow(RING_BASE_ALT, 1024);

  // idle: RUN, then STATUS and a ring write that RUNNING refuses
  u_laser.seed_lfsr(cfg_now.seed);
  u_laser.restart();
  b2b_begin();
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  u_apb.write(MDT_ADDR_RING_SIZE, 512, 4'hF, err);
  u_apb.rd(MDT_ADDR_RING_SIZE, size);
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  u_apb.rd(MDT_ADDR_RING_TAIL, tail);
  u_apb.rd(MDT_ADDR_RING_BASE, base);
  b2b_end("RUN while idle", 7);
  status_check("right after RUN", s0, 1, -1);
  if (!err) dv_fail("no PSLVERR on RING_SIZE right after RUN");
  ring_kept("RING_SIZE right after RUN", base, size, head, tail);
  run_frames(2);

  // running, in acquisition: RUN again and a ring write, both without effect
  fw_poll();
  while (!laser_fire) @(negedge clk);
  b2b_begin();
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  u_apb.write(MDT_ADDR_RING_BASE, RING_BASE, 4'hF, err);
  u_apb.rd(MDT_ADDR_RING_BASE, base);
  u_apb.rd(MDT_ADDR_RING_SIZE, size);
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  u_apb.rd(MDT_ADDR_RING_TAIL, tail);
  u_apb.rd(MDT_ADDR_STATUS, s1);
  b2b_end("RUN while running", 8);
  status_check("right after RUN while running", s0, 1, 1);
  status_check("after a ring write while running", s1, 1, 1);
  if (!err) dv_fail("no PSLVERR on RING_BASE while running");
  ring_kept("RING_BASE while running", base, size, head, tail);
  run_frames(1);

  // running, in acquisition: STOP, then STATUS and a ring write that BUSY
  // refuses
  fw_poll();
  while (!laser_fire) @(negedge clk);
  b2b_begin();
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  u_apb.write(MDT_ADDR_RING_SIZE, 512, 4'hF, err);
  u_apb.rd(MDT_ADDR_RING_SIZE, size);
  u_apb.rd(MDT_ADDR_RING_BASE, base);
  u_apb.rd(MDT_ADDR_RING_TAIL, tail);
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  u_apb.rd(MDT_ADDR_STATUS, s1);
  b2b_end("STOP while running", 8);
  status_check("right after STOP while acquiring", s0, 0, 1);
  status_check("after a ring write with a frame in flight", s1, 0, 1);
  if (!err) dv_fail("no PSLVERR on RING_SIZE with a frame in flight after STOP");
  ring_kept("RING_SIZE after STOP", base, size, head, tail);
  stop_and_drain();

  // idle: STOP, then STATUS and RING_SIZE taken
  u_apb.rd(MDT_ADDR_RING_HEAD, head0);
  if (head0 == 0) dv_fail("RING_HEAD 0 after the frames, the pointer reset cannot be seen");
  b2b_begin();
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  u_apb.write(MDT_ADDR_RING_SIZE, 512, 4'hF, err);
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  u_apb.rd(MDT_ADDR_RING_TAIL, tail);
  u_apb.rd(MDT_ADDR_RING_SIZE, size);
  u_apb.rd(MDT_ADDR_RING_BASE, base);
  u_apb.rd(MDT_ADDR_STATUS, s1);
  b2b_end("STOP while idle", 8);
  status_check("right after STOP while idle", s0, 0, 0);
  status_check("right after RING_SIZE while idle", s1, 0, 0);
  if (err) dv_fail("PSLVERR on RING_SIZE while idle");
  if (head != 0 || tail != 0)
    dv_fail($sformatf("RING_HEAD %0d RING_TAIL %0d right after an accepted RING_SIZE", head, tail));
  if (base != RING_BASE_ALT || size != 512)
    dv_fail($sformatf("RING_BASE %08h RING_SIZE %0d right after RING_SIZE", base, size));
  ring_follow(RING_BASE_ALT, 512);

  // idle: RUN and STOP at once. A frame prepared in the cycle of the STOP
  // runs whole, so the fires are left to the frame checks.
  fires_before = u_laser.fires;
  u_laser.seed_lfsr(cfg_now.seed);
  u_laser.restart();
  b2b_begin();
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  b2b_end("RUN then STOP", 3);
  status_check("right after RUN and STOP", s0, 0, -1);
  stop_and_drain();
  $display("RUN then STOP: %0d fires", u_laser.fires - fires_before);

  // the new ring is the one written
  start_run();
  run_frames(1);
  stop_and_drain();
  final_checks(frames_checked);
endtask

// ============================================================================
// Ring writes around the end of a frame
// ============================================================================
// Each attempt is one back-to-back sequence: STATUS, the ring write, the ring
// registers and STATUS again. While RUNNING is set every write is refused.
// After STOP the block can only turn idle, so a STATUS read before the write
// that shows RUNNING and BUSY low means the write must be taken, and one
// after it that shows BUSY means the block was busy throughout and the
// write must be refused. Between the two either outcome is legal.
int rw_running = 0;
int rw_busy = 0;
int rw_edge = 0;
int rw_edge_taken = 0;
int rw_idle = 0;

task automatic ring_attempt(input logic [11:0] addr, input logic [31:0] value, output bit taken);
  logic [31:0] s0, s1, base, size, head, tail;
  bit err, idle0, idle1;
  b2b_begin();
  u_apb.rd(MDT_ADDR_STATUS, s0);
  u_apb.write(addr, value, 4'hF, err);
  u_apb.rd(MDT_ADDR_RING_BASE, base);
  u_apb.rd(MDT_ADDR_RING_SIZE, size);
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  u_apb.rd(MDT_ADDR_RING_TAIL, tail);
  u_apb.rd(MDT_ADDR_STATUS, s1);
  b2b_end("ring write attempt", 7);
  status_check("before a ring write", s0, -1, -1);
  status_check("after a ring write", s1, -1, -1);
  idle0 = (s0 & STATUS_RUN_BUSY) == 0;
  idle1 = (s1 & STATUS_RUN_BUSY) == 0;
  taken = !err;
  if (idle0 && !taken)
    dv_fail($sformatf("ring write %03h refused after STATUS %08h, then STATUS %08h", addr, s0, s1));
  if (!idle1 && taken)
    dv_fail($sformatf("ring write %03h taken after STATUS %08h, then STATUS %08h", addr, s0, s1));
  if (taken) begin
    if (head != 0 || tail != 0)
      dv_fail($sformatf("RING_HEAD %0d RING_TAIL %0d right after an accepted ring write", head,
                        tail));
    if ((addr == MDT_ADDR_RING_BASE && base != value) ||
        (addr == MDT_ADDR_RING_SIZE && size != value) ||
        (addr == MDT_ADDR_RING_BASE && int'(size) != ring_size_q) ||
        (addr == MDT_ADDR_RING_SIZE && base != ring_base_q))
      dv_fail($sformatf(
              "RING_BASE %08h RING_SIZE %0d right after an accepted write of %08h to %03h",
              base,
              size,
              value,
              addr
              ));
  end else begin
    ring_kept("refused ring write", base, size, head, tail);
  end
  if (s0[MDT_STATUS_RUNNING] || s1[MDT_STATUS_RUNNING]) rw_running++;
  else if (!idle1) rw_busy++;
  else if (!idle0) begin
    rw_edge++;
    rw_edge_taken += taken;
  end else rw_idle++;
endtask

// Attempts while running until a frame record has been answered, and some
// more while the writer still holds records
task automatic ring_attempts_running(input logic [11:0] addr, input logic [31:0] value);
  logic [31:0] frames0, frames;
  bit taken;
  int count;
  fw_poll();
  u_apb.rd(MDT_ADDR_STAT_FRAMES, frames0);
  count = 0;
  do begin
    ring_attempt(addr, value, taken);
    u_apb.rd(MDT_ADDR_STAT_FRAMES, frames);
    count++;
    if (count > 5000) dv_fail("no frame ended during 5,000 ring write attempts");
  end while (frames == frames0);
  repeat (40) ring_attempt(addr, value, taken);
  fw_poll();
endtask

// STOP in acquisition, then attempts until one is taken
task automatic ring_attempts_stop(input logic [11:0] addr, input logic [31:0] value);
  logic [31:0] s0;
  bit taken;
  int count, bursts;
  while (!laser_fire) @(negedge clk);
  b2b_begin();
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.rd(MDT_ADDR_STATUS, s0);
  b2b_end("STOP before ring writes", 2);
  status_check("right after STOP while acquiring", s0, 0, 1);
  count = 0;
  do begin
    ring_attempt(addr, value, taken);
    count++;
    if (count > 5000) dv_fail("no ring write taken in 5,000 attempts after STOP");
  end while (!taken);
  bursts = u_mem.bursts;
  ring_drain_memory();
  if (addr == MDT_ADDR_RING_BASE) ring_follow(value, ring_size_q);
  else ring_follow(ring_base_q, int'(value));
  fw_poll();

  // nothing is written once the block took the ring write
  repeat (2000) @(negedge clk);
  if (u_mem.bursts != bursts)
    dv_fail($sformatf("%0d bursts after an accepted ring write", u_mem.bursts - bursts));
  $display("ring write to %03h taken after %0d attempts", addr, count);
endtask

task automatic case_ring_write_frame_end();
  mdt_cfg_t cfg;
  cfg        = pulse_cfg(MDT_SIZE_512, 0);
  cfg.shots  = 8;
  cfg.period = 400;
  configure(cfg);
  ring_default(1024);
  photons_default(cfg, 3.0, 10.0);
  u_tdc.range_lsb = 30000;

  start_run();
  run_frames(1);
  ring_attempts_running(MDT_ADDR_RING_BASE, RING_BASE_ALT);
  ring_attempts_stop(MDT_ADDR_RING_BASE, RING_BASE_ALT);

  start_run();
  run_frames(1);
  ring_attempts_running(MDT_ADDR_RING_SIZE, 512);
  ring_attempts_stop(MDT_ADDR_RING_SIZE, 512);

  start_run();
  run_frames(1);
  stop_and_drain();
  final_checks(frames_checked);
  $display(
      "ring writes: %0d while running, %0d busy after STOP, %0d across the busy edge (%0d taken), %0d idle",
      rw_running, rw_busy, rw_edge, rw_edge_taken, rw_idle);
  if (rw_running == 0 || rw_busy == 0 || rw_idle + rw_edge_taken != 2)
    dv_fail("ring write attempts did not cover running, busy and idle");
endtask

// ============================================================================
// Interface cases from the specification's own figures
// ============================================================================
// Expected values here are typed in from the Interface Specification instead
// of taken from the register header, so that a wrong header constant fails
// too. Disagreements are counted with dv_fail_late, so a case runs to its end
// and reports each of them once.
logic [31:0] spec_reset[int];

task automatic spec_reset_fill();
  spec_reset.delete();
  spec_reset['h000] = 32'h4D44_5401;
  spec_reset['h004] = 32'h0;
  spec_reset['h008] = 32'h0;
  spec_reset['h00C] = 32'h0;
  spec_reset['h010] = 32'h0;
  spec_reset['h014] = 32'h0;
  spec_reset['h020] = 32'h0;
  spec_reset['h024] = 32'd2048;
  spec_reset['h028] = 32'd1;
  spec_reset['h02C] = 32'd0;
  spec_reset['h030] = 32'd400;
  spec_reset['h034] = 32'd1000;
  spec_reset['h038] = 32'd16;
  spec_reset['h03C] = 32'h0000_FFFF;
  spec_reset['h040] = 32'h0000_ACE1;
  spec_reset['h044] = 32'h0000_0DFF;
  spec_reset['h048] = 32'h0000_0180;
  spec_reset['h04C] = 32'd11;
  spec_reset['h050] = 32'd8;
  spec_reset['h054] = 32'h50;
  spec_reset['h058] = 32'd4;
  spec_reset['h05C] = 32'd3;
  for (int j = 0; j < 16; j++) spec_reset['h080+4*j] = 32'h0;
  spec_reset['h100] = 32'h0;
  spec_reset['h104] = 32'd4096;
  spec_reset['h108] = 32'h0;
  spec_reset['h10C] = 32'h0;
  spec_reset['h110] = 32'h0;
  spec_reset['h114] = 32'h0;
  for (int a = 'h180; a <= 'h198; a += 4) spec_reset[a] = 32'h0;
  for (int a = 'h1A0; a <= 'h1B8; a += 4) spec_reset[a] = 32'h0;
  for (int c = 0; c < 16; c++) begin
    spec_reset['h200+4*c] = 32'h0;
    spec_reset['h240+4*c] = 32'h0;
  end
endtask

task automatic spec_reset_check(input string when);
  int wrong;
  wrong = 0;
  foreach (spec_reset[a]) begin
    logic [31:0] v;
    bit err;
    u_apb.read(a[11:0], v, err);
    if (err || v !== spec_reset[a]) begin
      $display("%s: register %03h reads %08h with PSLVERR %0d, reset value %08h", when, a, v, err,
               spec_reset[a]);
      wrong++;
    end
  end
  if (wrong != 0) dv_fail_late($sformatf("%s: %0d registers off their reset values", when, wrong));
endtask

// A write that must complete with PSLVERR and leave the register as it was
task automatic spec_refused(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [31:0] keep, input string why);
  logic [31:0] v;
  bit err;
  u_apb.write(addr, data, strb, err);
  if (!err)
    dv_fail_late($sformatf("%s: write %03h = %08h strobes %h completed without PSLVERR", why,
                           addr, data, strb));
  u_apb.rd(addr, v);
  if (v !== keep)
    dv_fail_late($sformatf("%s: %03h reads %08h after a refused write, was %08h", why, addr, v,
                           keep));
endtask

task automatic spec_taken(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          input logic [31:0] expect_value, input string why);
  logic [31:0] v;
  bit err;
  u_apb.write(addr, data, strb, err);
  if (err)
    dv_fail_late($sformatf("%s: PSLVERR on legal write %03h = %08h strobes %h", why, addr, data,
                           strb));
  u_apb.rd(addr, v);
  if (v !== expect_value)
    dv_fail_late($sformatf("%s: %03h reads %08h, expected %08h", why, addr, v, expect_value));
endtask

// Every word offset of the 4 KB space that holds no register, then
// offsets that are not word aligned
task automatic spec_undefined_offsets();
  int offsets, read_misses, write_misses, first_read, first_write;
  int unaligned[$] = '{'h001, 'h00D, 'h025, 'h02E, 'h033, 'h10A, 'h111, 'h3FF};
  offsets = 0;
  read_misses = 0;
  write_misses = 0;
  first_read = -1;
  first_write = -1;
  for (int a = 0; a < 4096; a += 4) begin
    logic [31:0] v;
    bit err;
    if (spec_reset.exists(a)) continue;
    offsets++;
    u_apb.read(a[11:0], v, err);
    if (!err) begin
      read_misses++;
      if (first_read < 0) first_read = a;
    end
    // values that are legal in most registers, so an alias would take them
    u_apb.write(a[11:0], 32'h0000_0100, 4'hF, err);
    if (!err) begin
      write_misses++;
      if (first_write < 0) first_write = a;
    end
    u_apb.write(a[11:0], 32'h0000_0002, 4'hF, err);
    if (!err) begin
      write_misses++;
      if (first_write < 0) first_write = a;
    end
  end
  $display("undefined offsets: %0d, reads without PSLVERR %0d, writes without PSLVERR %0d",
           offsets, read_misses, write_misses);
  if (spec_reset.size() != 90 || offsets != 934)
    dv_fail($sformatf("%0d registers and %0d undefined offsets, 90 and 934 expected",
                      spec_reset.size(), offsets));
  if (read_misses != 0)
    dv_fail_late($sformatf("%0d reads of undefined offsets without PSLVERR, first at %03h",
                           read_misses, first_read));
  if (write_misses != 0)
    dv_fail_late($sformatf("%0d writes to undefined offsets without PSLVERR, first at %03h",
                           write_misses, first_write));
  spec_reset_check("after writes to undefined offsets");

  read_misses  = 0;
  write_misses = 0;
  foreach (unaligned[i]) begin
    logic [31:0] v;
    bit err;
    u_apb.read(unaligned[i][11:0], v, err);
    if (!err) begin
      $display("unaligned read of %03h returned %08h without PSLVERR", unaligned[i], v);
      read_misses++;
    end
    u_apb.write(unaligned[i][11:0], 32'h0000_0100, 4'hF, err);
    if (!err) begin
      $display("unaligned write of %03h completed without PSLVERR", unaligned[i]);
      write_misses++;
    end
  end
  if (read_misses != 0)
    dv_fail_late($sformatf("%0d of %0d unaligned reads without PSLVERR", read_misses,
                           unaligned.size()));
  if (write_misses != 0)
    dv_fail_late($sformatf("%0d of %0d unaligned writes without PSLVERR", write_misses,
                           unaligned.size()));
  spec_reset_check("after unaligned accesses");
endtask

// Every RW register at a legal value away from its reset value
task automatic spec_dirty();
  u_apb.wr('h010, 32'h2A);
  u_apb.wr('h020, 32'h7);
  u_apb.wr('h024, 32'd256);
  u_apb.wr('h028, 32'd8);
  u_apb.wr('h02C, 32'd1234);
  u_apb.wr('h030, 32'd7);
  u_apb.wr('h034, 32'd77);
  u_apb.wr('h038, 32'd100);
  u_apb.wr('h03C, 32'h00F0);
  u_apb.wr('h040, 32'h1234);
  u_apb.wr('h044, 32'h0AB);
  u_apb.wr('h048, 32'h055);
  u_apb.wr('h04C, 32'd3);
  u_apb.wr('h050, 32'd2);
  u_apb.wr('h054, 32'h11);
  u_apb.wr('h058, 32'd9);
  u_apb.wr('h05C, 32'd0);
  for (int j = 0; j < 16; j++) u_apb.wr(12'h080 + 12'(4 * j), 32'(j + 1));
  u_apb.wr('h100, 32'h0000_0100);
  u_apb.wr('h104, 32'd99);
  u_apb.wr('h10C, 32'd5);
  u_apb.wr('h114, 32'd0);
  for (int i = 0; i < 256; i++) u_apb.wr('h110, 32'(i));
  u_apb.wr('h004, 32'h1 << 2);
  u_apb.wr('h114, 32'd77);
  u_apb.wr('h014, 32'h1);
endtask

task automatic case_regs_spec();
  logic [31:0] v;
  bit err;
  spec_reset_fill();
  spec_reset_check("reset values");
  spec_undefined_offsets();

  // TPL_DATA: zero- or sign-extended samples only
  u_apb.wr('h114, 32'd0);
  spec_taken('h110, 32'h0000_8000, 4'hF, 32'h0, "TPL_DATA 0x00008000");
  spec_taken('h110, 32'hFFFF_8000, 4'hF, 32'h0, "TPL_DATA 0xFFFF8000");
  spec_taken('h110, 32'h0000_FFFF, 4'hF, 32'h0, "TPL_DATA 0x0000FFFF");
  spec_taken('h110, 32'hFFFF_FFFF, 4'hF, 32'h0, "TPL_DATA 0xFFFFFFFF");
  spec_taken('h110, 32'h0000_7FFF, 4'hF, 32'h0, "TPL_DATA 0x00007FFF");
  u_apb.rd_check('h114, 32'd5, 32'hFFFF_FFFF);
  spec_refused('h110, 32'hFFFF_0000, 4'hF, 32'h0, "TPL_DATA 0xFFFF0000");
  spec_refused('h110, 32'h0001_8000, 4'hF, 32'h0, "TPL_DATA 0x00018000");
  spec_refused('h110, 32'hFFFF_7FFF, 4'hF, 32'h0, "TPL_DATA 0xFFFF7FFF");
  spec_refused('h110, 32'h8000_0000, 4'hF, 32'h0, "TPL_DATA 0x80000000");
  u_apb.rd(12'h114, v);
  if (v != 5) dv_fail_late($sformatf("TPL_INDEX %0d after refused TPL_DATA writes, 5 expected", v));
  u_apb.wr('h114, 32'd255);
  u_apb.wr('h110, 32'h1);
  u_apb.rd(12'h114, v);
  if (v != 0) dv_fail_late($sformatf("TPL_INDEX %0d after a sample at 255, 0 expected", v));

  // no strobes: no sample stored, no command
  u_apb.write('h110, 32'h0000_1234, 4'h0, err);
  if (err) dv_fail_late("PSLVERR on a TPL_DATA write with no strobes");
  u_apb.rd('h114, v);
  if (v != 0) dv_fail_late($sformatf("TPL_INDEX %0d after a TPL_DATA write with no strobes", v));
  u_apb.write('h004, 32'h1 << 2, 4'h0, err);
  if (err) dv_fail_late("PSLVERR on a LOAD_TPL write with no strobes");
  u_apb.rd('h008, v);
  if (v != 0) dv_fail_late($sformatf("STATUS %08h after LOAD_TPL with no strobes", v));

  // PPROT is ignored
  force pprot = 3'b111;
  u_apb.read('h000, v, err);
  if (err || v != 32'h4D44_5401)
    dv_fail_late($sformatf("read of ID with PPROT 7: %08h, PSLVERR %0d", v, err));
  spec_taken('h02C, 32'd77, 4'hF, 32'd77, "CFG_GATE with PPROT 7");
  release pprot;
  u_apb.wr('h02C, 32'd0);

  // FIR_COEF: the merged value must be a sign extension of bit 11
  spec_taken('h08C, 32'h0000_0080, 4'b0001, 32'h0000_0080, "FIR_COEF[3] byte 0");
  spec_refused('h08C, 32'h0000_0800, 4'b0010, 32'h0000_0080, "FIR_COEF[3] byte 1 to 0x880");
  spec_taken('h08C, 32'hFFFF_F800, 4'b1110, 32'hFFFF_F880, "FIR_COEF[3] bytes 3 to 1");
  spec_refused('h08C, 32'h0000_0000, 4'b1000, 32'hFFFF_F880, "FIR_COEF[3] byte 3 to 0x00FFF880");
  spec_taken('h08C, 32'h0000_0800, 4'b0000, 32'hFFFF_F880, "FIR_COEF[3] no strobes");
  u_apb.wr('h08C, 32'h0);

  // W1C register and commands that change nothing
  spec_taken('h00C, 32'h0, 4'hF, 32'h0, "IRQ_STATUS write of 0");
  spec_taken('h00C, 32'h3F, 4'hF, 32'h0, "IRQ_STATUS write of 0x3F with no cause");
  u_apb.write('h004, 32'h0, 4'hF, err);
  if (err) dv_fail_late("PSLVERR on a CMD write of 0");
  u_apb.write('h004, 32'h2, 4'hF, err);
  if (err) dv_fail_late("PSLVERR on STOP while idle");
  u_apb.rd('h008, v);
  if (v != 0) dv_fail_late($sformatf("STATUS %08h after CMD 0 and STOP while idle", v));
  spec_taken('h014, 32'h1, 4'hF, 32'h1, "CFG_LOCK set");
  spec_taken('h014, 32'h0, 4'hF, 32'h0, "CFG_LOCK clear");

  // ring pointers
  spec_refused('h100, 32'h0000_0008, 4'hF, 32'h0, "RING_BASE bit 3");
  spec_taken('h104, 32'd10, 4'hF, 32'd10, "RING_SIZE 10");
  spec_taken('h10C, 32'd9, 4'hF, 32'd9, "RING_TAIL 9 of 10");
  spec_refused('h10C, 32'd10, 4'hF, 32'd9, "RING_TAIL 10 of 10");
  spec_taken('h100, 32'h0000_0010, 4'hF, 32'h10, "RING_BASE 0x10");
  u_apb.rd('h10C, v);
  if (v != 0) dv_fail_late($sformatf("RING_TAIL %0d after a RING_BASE write, 0 expected", v));
  u_apb.wr('h10C, 32'd3);
  spec_taken('h104, 32'd4096, 4'hF, 32'd4096, "RING_SIZE back to 4096");
  u_apb.rd('h10C, v);
  if (v != 0) dv_fail_late($sformatf("RING_TAIL %0d after a RING_SIZE write, 0 expected", v));
  spec_taken('h100, 32'h0, 4'hF, 32'h0, "RING_BASE back to 0");
  u_apb.wr('h114, 32'd0);
  spec_reset_check("after the legal and refused writes");

  // reset from every RW register changed and a template loaded
  spec_dirty();
  u_apb.rd('h008, v);
  if (!v[2]) dv_fail_late($sformatf("STATUS %08h after LOAD_TPL, TPL_VALID low", v));
  do_reset(5);
  wait_sweep_done();
  spec_reset_check("after reset");
endtask

// irq against IRQ_STATUS & IRQ_ENABLE for the given enable, after the level
// has had IRQ_SETTLE cycles to follow
task automatic spec_irq_level(input logic [31:0] enable, input string why);
  logic [31:0] status;
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, enable);
  repeat (IRQ_SETTLE) @(negedge clk);
  u_apb.rd(MDT_ADDR_IRQ_STATUS, status);
  if (irq !== ((status & enable) != 0))
    dv_fail_late($sformatf("%s: irq %b with IRQ_STATUS %02h and IRQ_ENABLE %02h", why, irq, status,
                           enable));
endtask

// FRAME_DONE, SHOT_TMO and AXI_ERR raised by frames with every cause masked,
// then irq per enable bit and W1C of single bits
task automatic case_irq_causes();
  mdt_cfg_t cfg;
  logic [31:0] v;
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 4;
  configure(cfg);
  ring_default(256);
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h0);
  photons_default(cfg, 2.0, 5.0);
  u_mem.err_next        = 2;
  u_tdc.silent          = 16'h0100;
  u_laser.no_last_ok    = 16'h0100;
  u_contract.silent_ok  = 16'h0100;
  expect_tmo            = 1;
  start_run();
  run_frames(2);
  stop_and_drain();
  final_checks(frames_checked);
  if (irq !== 1'b0) dv_fail_late("irq high with IRQ_ENABLE 0 after the frames");

  u_apb.rd(MDT_ADDR_STAT_TMO, v);
  if (int'(v) != 4 * frames_checked)
    dv_fail_late($sformatf("STAT_SHOT_TMO %0d, expected %0d", v, 4 * frames_checked));
  u_apb.rd(MDT_ADDR_STAT_AXIERR, v);
  if (v != 2) dv_fail_late($sformatf("STAT_AXI_ERR %0d after two SLVERR responses", v));
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  $display("IRQ_STATUS %02h after %0d frames with shot timeouts and two SLVERR", v, frames_checked);
  if (v != 32'h25)
    dv_fail_late($sformatf("IRQ_STATUS %02h, FRAME_DONE, SHOT_TMO and AXI_ERR (25) expected", v));

  // each enable bit alone
  for (int k = 0; k < 6; k++) spec_irq_level(32'h1 << k, $sformatf("IRQ_ENABLE bit %0d", k));
  spec_irq_level(32'h3F, "IRQ_ENABLE 3F");

  // W1C: zero, no strobes or the wrong byte change nothing, one bit clears
  // only itself
  begin
    bit err;
    u_apb.write(MDT_ADDR_IRQ_STATUS, 32'h3F, 4'h0, err);
    if (err) dv_fail_late("PSLVERR on a W1C write with no strobes");
    u_apb.write(MDT_ADDR_IRQ_STATUS, 32'h0000_003F, 4'b0010, err);
    if (err) dv_fail_late("PSLVERR on a W1C write of byte 1 alone");
    u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
    if (v != 32'h25)
      dv_fail_late($sformatf("IRQ_STATUS %02h after W1C writes that select no cause bit", v));
  end
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h0);
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v != 32'h25) dv_fail_late($sformatf("IRQ_STATUS %02h after a write of 0", v));
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_SHOT_TMO);
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v != 32'h21) dv_fail_late($sformatf("IRQ_STATUS %02h after clearing SHOT_TMO, 21 expected", v));
  spec_irq_level(32'h1 << MDT_IRQ_SHOT_TMO, "SHOT_TMO cleared and enabled alone");
  spec_irq_level(32'h3F, "FRAME_DONE and AXI_ERR pending");
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_FRAME_DONE);
  spec_irq_level(32'h1 << MDT_IRQ_AXI_ERR, "AXI_ERR alone pending");
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v != 0) dv_fail_late($sformatf("IRQ_STATUS %02h after a W1C write of 3F", v));
  spec_irq_level(32'h3F, "every cause cleared");
  if (irq !== 1'b0) dv_fail_late("irq high with every cause cleared");
endtask

// Every response DECERR, then every response EXOKAY: both are not OKAY, so
// each raises AXI_ERR and counts, and the ring and FRAME_DONE go on as usual
task automatic case_axi_resp(input logic [1:0] resp, input int frames);
  mdt_cfg_t cfg;
  logic [31:0] v;
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 6;
  configure(cfg);
  ring_default(32);
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_AXI_ERR);
  u_mem.err_pct  = 100;
  u_mem.err_resp = resp;
  photons_default(cfg, 2.0, 5.0);
  start_run();
  run_frames(frames);
  stop_and_drain();
  final_checks(frames_checked);
  $display("%0d bursts, %0d answered with BRESP %0d, %0d records read", u_mem.bursts,
           u_mem.errors_sent, resp, ring_total);
  if (u_mem.errors_sent != u_mem.bursts || ring_total <= 32)
    dv_fail($sformatf("%0d of %0d bursts answered with errors, %0d records", u_mem.errors_sent,
                      u_mem.bursts, ring_total));
  u_apb.rd(MDT_ADDR_STAT_AXIERR, v);
  if (int'(v) != u_mem.errors_sent)
    dv_fail_late($sformatf("STAT_AXI_ERR %0d, %0d responses with BRESP %0d", v, u_mem.errors_sent,
                           resp));
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v != 32'h21)
    dv_fail_late($sformatf("IRQ_STATUS %02h after BRESP %0d responses, 21 expected", v, resp));
  if (irq !== 1'b1) dv_fail_late($sformatf("irq low with AXI_ERR pending and enabled"));
endtask

// Ring from 4 slots below a 4 KB boundary with an odd size, so that the
// boundary and the ring end fall inside the bursts that the writer forms
int spec_aw_multi = 0;
int spec_aw_at_edge = 0;
int spec_aw_to_edge = 0;
bit spec_aw_watch = 0;

always @(posedge clk)
  if (spec_aw_watch && rst_n && awvalid === 1'b1 && awready === 1'b1) begin
    if (awlen > 1) spec_aw_multi++;
    if (awaddr == 32'h8000_1000) spec_aw_at_edge++;
    if (awaddr + 8 * (32'(awlen) + 1) == 32'h8000_1000) spec_aw_to_edge++;
  end

task automatic case_ring_base_4k();
  mdt_cfg_t cfg;
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 6;
  configure(cfg);
  ring_setup(32'h8000_0FC0, 37);
  u_mem.aw_stall_pct = 30;
  u_mem.w_stall_pct  = 30;
  u_mem.b_delay_max  = 20;
  u_lat.enforce      = 0;
  photons_default(cfg, 3.0, 10.0);
  spec_aw_watch = 1;
  start_run();
  run_frames(6);
  stop_and_drain();
  spec_aw_watch = 0;
  final_checks(frames_checked);
  $display("ring of 37 at 80000FC0: %0d records, %0d bursts of several records, %0d from and %0d to 80001000",
           ring_total, spec_aw_multi, spec_aw_at_edge, spec_aw_to_edge);
  if (ring_total < 2 * 37 || spec_aw_multi == 0 || spec_aw_at_edge == 0 || spec_aw_to_edge == 0)
    dv_fail("ring did not wrap twice or no burst met the 4 KB boundary");
endtask

// STOP, drain and RUN within CFG_PERIOD of the last shot: the first shot of
// the new run waits for the period. Then STOP and RUN inside a frame: the
// frame goes on, its dither sequence is not reloaded, and the shots keep
// their spacing, which the laser model checks on every fire.
task automatic case_stop_run_period();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int last_fire, run_at, first_fire, fires;
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots  = 3;
  cfg.period = 4000;
  configure(cfg);
  ring_quiet(256);
  photons_default(cfg, 3.0, 10.0);
  poll_cycles = 100;
  start_run();
  while (u_laser.fires == 0) @(negedge clk);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  if (frames_checked != 1) dv_fail($sformatf("%0d frames after a STOP in frame 0", frames_checked));

  last_fire = u_laser.last_fire;
  fires     = u_laser.fires;
  start_run();
  run_at = u_laser.cycle;
  if (run_at - last_fire >= int'(cfg.period))
    dv_fail($sformatf("RUN %0d cycles after the last fire, not within CFG_PERIOD", run_at - last_fire));
  while (u_laser.fires == fires) @(negedge clk);
  first_fire = u_laser.last_fire;
  $display("last fire %0d, RUN at %0d, first fire of the new run %0d: %0d cycles after the last",
           last_fire, run_at, first_fire, first_fire - last_fire);
  if (first_fire - last_fire < int'(cfg.period))
    dv_fail_late($sformatf("first fire after RUN %0d cycles after the previous fire, CFG_PERIOD %0d",
                           first_fire - last_fire, cfg.period));

  // STOP and RUN after the first shot of frame 1
  while (u_laser.fires < fires + 1) @(negedge clk);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (v[MDT_STATUS_RUNNING] || !v[MDT_STATUS_BUSY])
    dv_fail_late($sformatf("STATUS %08h after STOP inside a frame", v));
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  u_apb.rd(MDT_ADDR_STATUS, v);
  if (!v[MDT_STATUS_RUNNING]) dv_fail_late($sformatf("STATUS %08h after RUN inside a frame", v));
  run_frames(2);
  stop_and_drain();
  final_checks(frames_checked);
endtask

// A disabled channel that never signals last-of-shot holds no shot and
// times nothing out, a disabled channel with photons writes no record, and
// STATUS shows the acquiring buffer of each frame
task automatic spec_buffers(input int frame);
  logic [31:0] v;
  int mine, other;
  u_apb.rd(MDT_ADDR_STATUS, v);
  mine  = (frame % 2 == 0) ? v[MDT_STATUS_BUF0_LSB+:3] : v[MDT_STATUS_BUF1_LSB+:3];
  other = (frame % 2 == 0) ? v[MDT_STATUS_BUF1_LSB+:3] : v[MDT_STATUS_BUF0_LSB+:3];
  $display("STATUS %08h during the acquisition of frame %0d", v, frame);
  if (!v[MDT_STATUS_RUNNING] || !v[MDT_STATUS_BUSY] || mine != MDT_BUF_ACQ ||
      other == MDT_BUF_ACQ || other == MDT_BUF_DRAIN || (frame == 0 && other != MDT_BUF_FREE))
    dv_fail_late($sformatf("STATUS %08h during the acquisition of frame %0d", v, frame));
endtask

task automatic case_chen_silent();
  mdt_cfg_t cfg;
  logic [31:0] v;
  cfg = pulse_cfg(MDT_SIZE_512, 0);
  cfg.shots  = 6;
  cfg.chen   = 16'hFEF7;
  configure(cfg);
  ring_default(1024);
  enable_irqs();
  photons_default(cfg, 3.0, 10.0);
  u_tdc.silent         = 16'h0100;
  u_contract.silent_ok = 16'h0100;
  period_exact         = 1;
  start_run();
  while (u_laser.fires < 2) @(negedge clk);
  spec_buffers(0);
  while (u_laser.fires < int'(cfg.shots) + 2) @(negedge clk);
  spec_buffers(1);
  run_frames(3);
  stop_and_drain();
  final_checks(frames_checked);
  for (int c = 0; c < NC; c++) begin
    if (cfg.chen[c]) continue;
    u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
    if (v != 0) dv_fail_late($sformatf("CH_RATE[%0d] %08h on a disabled channel", c, v));
  end
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v[MDT_IRQ_SHOT_TMO]) dv_fail_late($sformatf("IRQ_STATUS %02h, SHOT_TMO from a disabled channel", v));
  check_irq(32'h3F);
endtask

// Write address held off, then write data, then responses 2,000 to 3,000
// cycles late, which fill the eight outstanding writes. STATUS.BUSY must
// stay high while a response is outstanding, and STAT_FRAMES must count the
// frame record responses that have returned.
bit spec_busy_watch = 0;
int spec_busy_reads = 0;
int spec_busy_seen = 0;
int spec_frame_bursts[$];
int spec_frame_answered = 0;
int spec_burst_frames = 0;
bit spec_frame_beat = 0;

always @(posedge clk)
  if (rst_n) begin
    if (wvalid === 1'b1 && wready === 1'b1) begin
      if (!spec_frame_beat && wdata[3:0] == MDT_REC_TYPE_FRAME) spec_burst_frames++;
      spec_frame_beat = wlast ? 1'b0 : !spec_frame_beat;
      if (wlast) begin
        spec_frame_bursts.push_back(spec_burst_frames);
        spec_burst_frames = 0;
      end
    end
    if (bvalid === 1'b1 && bready === 1'b1 && spec_frame_bursts.size() > 0)
      spec_frame_answered += spec_frame_bursts.pop_front();
  end

initial
  forever begin
    wait (spec_busy_watch);
    while (spec_busy_watch) begin
      logic [31:0] v, frames;
      int pending_first, answered_first;
      @(negedge clk);
      pending_first = u_mem.outstanding;
      u_apb.rd(MDT_ADDR_STATUS, v);
      spec_busy_reads++;
      if (pending_first > 0 && u_mem.outstanding > 0) begin
        spec_busy_seen++;
        if (!v[MDT_STATUS_BUSY])
          dv_fail_late($sformatf("STATUS %08h with %0d writes outstanding", v, u_mem.outstanding));
      end
      answered_first = spec_frame_answered;
      u_apb.rd(MDT_ADDR_STAT_FRAMES, frames);
      if (int'(frames) < answered_first - 1 || int'(frames) > spec_frame_answered)
        dv_fail_late($sformatf("STAT_FRAMES %0d with %0d to %0d frame record responses returned",
                               frames, answered_first, spec_frame_answered));
      repeat (37) @(negedge clk);
    end
  end

int spec_aw_waits = 0;
int spec_w_waits = 0;

always @(posedge clk)
  if (rst_n) begin
    if (awvalid === 1'b1 && awready !== 1'b1) spec_aw_waits++;
    if (wvalid === 1'b1 && wready !== 1'b1) spec_w_waits++;
  end

// Waits for the last shot of a frame, so that its records fall in the
// next few thousand cycles
task automatic spec_frame_end(input int shots);
  int fires;
  fires = u_laser.fires;
  while (u_laser.fires == fires || u_laser.fires % shots != 0) @(negedge clk);
endtask

task automatic case_axi_stall_long();
  mdt_cfg_t cfg;
  int beats_before, bursts_before, waits_before;
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 10;
  configure(cfg);
  ring_default(1024);
  photons_default(cfg, 3.0, 10.0);
  start_run();
  run_frames(1);

  spec_frame_end(int'(cfg.shots));
  u_mem.aw_stall_pct = 100;
  u_mem.w_stall_pct  = 0;
  bursts_before      = u_mem.bursts;
  beats_before       = u_mem.beats_total;
  waits_before       = spec_aw_waits;
  repeat (5000) @(negedge clk);
  $display("write address held off 5,000 cycles: waited %0d cycles, %0d bursts, %0d beats taken",
           spec_aw_waits - waits_before, u_mem.bursts - bursts_before,
           u_mem.beats_total - beats_before);
  if (spec_aw_waits - waits_before < 1000) dv_fail("no write address waited in the stall");
  u_mem.aw_stall_pct = 0;
  run_frames(1);

  spec_frame_end(int'(cfg.shots));
  u_mem.w_stall_pct = 100;
  bursts_before     = u_mem.bursts;
  beats_before      = u_mem.beats_total;
  waits_before      = spec_w_waits;
  repeat (5000) @(negedge clk);
  $display("write data held off 5,000 cycles: waited %0d cycles, %0d bursts, %0d beats taken",
           spec_w_waits - waits_before, u_mem.bursts - bursts_before,
           u_mem.beats_total - beats_before);
  if (spec_w_waits - waits_before < 1000) dv_fail("no write data waited in the stall");
  u_mem.w_stall_pct = 0;
  run_frames(1);

  u_mem.max_seen    = 0;
  u_mem.b_delay_min = 2000;
  u_mem.b_delay_max = 1000;
  spec_busy_watch   = 1;
  run_frames(2);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  spec_busy_watch   = 0;
  u_mem.b_delay_min = 0;
  final_checks(frames_checked);
  $display("late responses: at most %0d writes outstanding, BUSY read %0d times with a write outstanding",
           u_mem.max_seen, spec_busy_seen);
  if (spec_busy_seen == 0) dv_fail("STATUS never read with a write outstanding");
endtask

// Echo records as written to memory, from the first beat of each record
int spec_echoes = 0;
bit spec_second_beat = 0;

always @(posedge clk)
  if (rst_n && wvalid === 1'b1 && wready === 1'b1) begin
    if (!spec_second_beat && wdata[3:0] == MDT_REC_TYPE_ECHO) spec_echoes++;
    spec_second_beat = wlast ? 1'b0 : !spec_second_beat;
  end

// Template samples written sign-extended, -32,768 both ways
task automatic case_tpl_signext();
  mdt_cfg_t cfg;
  int tpl[MDT_TPL_LEN];
  int negatives, refused;
  cfg = coded_low_cfg(MDT_SIZE_256, 0, 1, 100);
  configure(cfg);
  ring_default(1024);
  enable_irqs();
  tpl_make(tpl, 32, 12000, 0, 64'd5150);
  negatives = 0;
  for (int i = 0; i < 32 && negatives < 6; i++)
    if (tpl[i] == 0) begin
      tpl[i] = -32768;
      negatives++;
    end
  tpl[40] = -1;
  tpl[41] = -20000;
  u_apb.wr(MDT_ADDR_TPL_INDEX, 0);
  negatives = 0;
  refused = 0;
  for (int i = 0; i < MDT_TPL_LEN; i++) begin
    logic [31:0] word;
    bit err;
    word = 32'(tpl[i]);
    if (tpl[i] == -32768) begin
      if (negatives % 2 == 0) word = 32'h0000_8000;
      negatives++;
    end
    u_apb.write(MDT_ADDR_TPL_DATA, word, 4'hF, err);
    if (err) refused++;
  end
  if (refused != 0) dv_fail_late($sformatf("%0d sign-extended TPL_DATA writes refused", refused));
  $display("template: %0d samples of -32768, half written as 0x00008000", negatives);
  if (negatives != 6) dv_fail($sformatf("template with %0d samples of -32768, 6 planned", negatives));
  tpl_commit(tpl, next_frame);
  photons_coded(cfg, tpl, 32, 6.0, 1.0);
  start_run();
  run_frames(2);
  stop_and_drain();
  final_checks(frames_checked);
  $display("%0d echo records", spec_echoes);
  if (spec_echoes == 0) dv_fail("no echo record, so the template is not seen in the records");
  if (spec_jobs != 1)
    dv_fail($sformatf("%0d template jobs required by the checked frames, 1 planned", spec_jobs));
  check_irq(32'h3F);
endtask

// Smallest ring: one record fits, and the head wraps on every record. A
// record that reaches the head of the record FIFO before firmware has read
// the one in the ring is dropped, which is the fate of most frame records
// here, so the case runs for a fixed time and counts the frames by their
// fires.
task automatic case_ring_min();
  mdt_cfg_t cfg;
  logic [31:0] v;
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 4;
  cfg.chen  = 16'h0101;
  configure(cfg);
  ring_default(2);
  allow_rec_drop = 1;
  poll_cycles    = 30;
  photons_default(cfg, 3.0, 10.0);
  start_run();
  repeat (500) begin
    repeat (poll_cycles) @(negedge clk);
    fw_poll();
  end
  stop_and_drain();
  final_checks(frames_checked);
  u_apb.rd(MDT_ADDR_STAT_RDROP, v);
  $display("ring of 2: %0d records read, %0d dropped, %0d frame records dropped", ring_total, v,
           frames_dropped);
  if (ring_total < 6 || v == 0)
    dv_fail($sformatf("%0d records through a ring of 2 and %0d dropped", ring_total, v));
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (frames_checked == 0 && v != (32'h1 << MDT_IRQ_REC_DROP))
    dv_fail_late($sformatf("IRQ_STATUS %02h with every frame record dropped, REC_DROP alone expected",
                           v));
endtask

// Channel 4 loses its last-of-shot on shot 4. Shot 4 times out, the
// channel's next last-of-shot pays the debt, so shot 5 times out too, and
// from shot 6 on the shots keep CFG_PERIOD again.
localparam LOST_CHAN = 4;
localparam LOST_SHOT = 4;

task automatic case_tdc_lost_last();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int gap[3];
  cfg = pulse_cfg(MDT_SIZE_256, 0);
  cfg.mode   = 3'b000;
  cfg.shots  = 8;
  cfg.period = 600;
  configure(cfg);
  ring_default(256);
  enable_irqs();
  u_tdc.clear_photons();
  u_tdc.directed  = 1;
  u_tdc.last_mode = 2;
  u_tdc.range_lsb = 3000;
  for (int s = 0; s < 4 * int'(cfg.shots); s++)
    for (int c = 0; c < NC; c++) begin
      if (c == LOST_CHAN && (s == LOST_SHOT || s == LOST_SHOT + 1)) continue;
      for (int k = 0; k < 3; k++)
        u_tdc.add_directed(s, c, int'(cfg.gate) + 2 * (20 + 9 * c) + 150 * k, 2);
    end
  u_laser.no_last_ok   = 16'h1 << LOST_CHAN;
  u_contract.silent_ok = 16'h1 << LOST_CHAN;
  expect_tmo           = 1;
  start_run();

  // silent for exactly one shot
  while (u_laser.fires < LOST_SHOT) @(negedge clk);
  repeat (100) @(negedge clk);
  u_tdc.silent = 16'h1 << LOST_CHAN;
  while (u_laser.fires < LOST_SHOT + 1) @(negedge clk);
  repeat (100) @(negedge clk);
  u_tdc.silent = '0;

  run_frames(1);
  expect_tmo = 0;
  run_frames(2);
  stop_and_drain();
  expect_tmo = 1;
  final_checks(frames_checked);
  u_laser.no_last_ok   = '0;
  u_contract.silent_ok = '0;

  for (int i = 0; i < 3; i++)
    gap[i] = int'(shot_by_id[LOST_SHOT+i+1].cycle) - int'(shot_by_id[LOST_SHOT+i].cycle);
  $display("fire gaps after shots %0d, %0d and %0d: %0d, %0d and %0d cycles", LOST_SHOT,
           LOST_SHOT + 1, LOST_SHOT + 2, gap[0], gap[1], gap[2]);
  if (gap[0] < 1024 || gap[1] < 1024 || gap[2] != int'(cfg.period))
    dv_fail_late($sformatf("fire gaps %0d, %0d and %0d, two timeouts of 1,024 and then %0d expected",
                           gap[0], gap[1], gap[2], cfg.period));
  u_apb.rd(MDT_ADDR_STAT_TMO, v);
  if (v != 2) dv_fail_late($sformatf("STAT_SHOT_TMO %0d after one lost last-of-shot, 2 expected", v));
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (!v[MDT_IRQ_SHOT_TMO]) dv_fail_late($sformatf("IRQ_STATUS %02h without SHOT_TMO", v));
  check_irq(32'h3F);
endtask

function automatic bit spec_case_known(input string name);
  return name inside {"regs_spec", "irq_causes", "axi_decerr", "axi_exokay", "ring_base_4k",
                      "stop_run_period", "chen_silent", "axi_stall_long", "tpl_signext",
                      "ring_min", "tdc_lost_last"} || meet_case_known(name) ||
         tpl_one_case_known(name);
endfunction

task automatic spec_case_run(input string name);
  case (name)
    "regs_spec": case_regs_spec();
    "irq_causes": case_irq_causes();
    "axi_decerr": case_axi_resp(2'b11, 3);
    "axi_exokay": case_axi_resp(2'b01, 3);
    "ring_base_4k": case_ring_base_4k();
    "stop_run_period": case_stop_run_period();
    "chen_silent": case_chen_silent();
    "axi_stall_long": case_axi_stall_long();
    "tpl_signext": case_tpl_signext();
    "ring_min": case_ring_min();
    "tdc_lost_last": case_tdc_lost_last();
    default:
    if (meet_case_known(name)) meet_case_run(name);
    else if (tpl_one_case_known(name)) tpl_one_case_run(name);
    else dv_fail({"no interface case ", name});
  endcase
endtask

// ============================================================================
// Concurrent requests
// ============================================================================
// Two requests of the Interface Specification, section 12, made to meet in
// one cycle. Edges are counted from time 0. A write takes effect on the edge
// that ends its access phase. The firmware access is swept over a window of
// edges around the internal event, and each point is judged by its offset
// from the edge on which the event takes effect.
//
// That edge is found at the ports. irq follows IRQ_STATUS by a fixed delay,
// shown by the fall after a W1C write, so a cause is raised on the irq rise
// less that delay. A read sees a register a fixed number of edges late (its
// read lag), so a register changes on its read threshold less one and less
// the lag. Reads 2, 3 and 4 edges after a write that changes the register
// give a lag of 2 or more. A read 2 edges after cannot tell 0 from 1, and
// then the lag of IRQ_STATUS is taken, which irq gives.
localparam MEET_DELAY = 24;
localparam MEET_FIRST = -3;
localparam MEET_LAST = 8;

localparam MEET_READ_IRQ = 0;
localparam MEET_READ_STAT = 1;
localparam MEET_READ_HEAD = 2;
localparam MEET_W1C = 3;
localparam MEET_CLR = 4;
localparam MEET_TAIL = 5;
localparam MEET_KINDS = 6;

// Edges of the Interface Specification, section 10.4 and table 12.1: a
// read ending on edge R returns the value after edge R - 2, irq follows a
// raise or a W1C write by 2 edges, AXI_ERR is raised on B + 1, RING_HEAD
// moves on B, and an error response counts after a CLR_STAT on edge A
// exactly when B >= A + MEET_D_AXI_ERR.
localparam MEET_READ_LAG = 1;
localparam MEET_IRQ_DELAY = 2;
localparam MEET_RAISE_AXI_ERR = 1;
localparam MEET_D_AXI_ERR = -1;
localparam MEET_HEAD_EDGE = 0;
localparam logic [11:0] MEET_ADDR_SNAP_AXIERR = 12'h1B4;

// Table 12.2: a STOP on edge A lets a frame whose first fire is on edge F
// run exactly when F <= A + 1, and a setting or CFG_LOCK write on edge W is
// not taken by that frame when W >= F - 6
localparam MEET_STOP_RUNS = -1;
localparam MEET_SETTING_LATE = 6;

// ----------------------------------------------------------------------------
// Port monitor
// ----------------------------------------------------------------------------
int         meet_edge = 0;
int         meet_release = 0;
bit         meet_in_reset = 0;
int         meet_transfers = 0;
int         meet_access         [int];
int         meet_aws = 0;
int         meet_aw_edge        [int];
int         meet_aw_records     [int];
int         meet_wlasts = 0;
int         meet_wlast_edge     [int];
int         meet_responses = 0;
int         meet_resp_edge      [int];
logic [1:0] meet_resp_code      [int];
int         meet_answered = 0;
int         meet_answered_after [int];
int         meet_fires = 0;
int         meet_fire_edge      [int];
int         meet_irq_rise       [$];
int         meet_irq_fall       [$];
bit         meet_irq_level = 0;

always @(posedge clk) begin
  meet_edge = meet_edge + 1;
  if (!rst_n) begin
    meet_in_reset  = 1;
    meet_aws       = 0;
    meet_wlasts    = 0;
    meet_responses = 0;
    meet_answered  = 0;
    meet_fires     = 0;
  end else begin
    if (meet_in_reset) meet_release = meet_edge;
    meet_in_reset = 0;
    if (psel && penable && pready === 1'b1) begin
      meet_access[meet_transfers] = meet_edge;
      meet_transfers++;
    end
    if (awvalid === 1'b1 && awready === 1'b1) begin
      meet_aw_edge[meet_aws]    = meet_edge;
      meet_aw_records[meet_aws] = (int'(awlen) + 1) / 2;
      meet_aws++;
    end
    if (wvalid === 1'b1 && wready === 1'b1 && wlast === 1'b1) begin
      meet_wlast_edge[meet_wlasts] = meet_edge;
      meet_wlasts++;
    end
    if (bvalid === 1'b1 && bready === 1'b1) begin
      meet_resp_edge[meet_responses] = meet_edge;
      meet_resp_code[meet_responses] = bresp;
      if (meet_aw_records.exists(meet_responses)) meet_answered += meet_aw_records[meet_responses];
      meet_answered_after[meet_responses] = meet_answered;
      meet_responses++;
    end
    if (laser_fire === 1'b1) begin
      meet_fire_edge[meet_fires] = meet_edge;
      meet_fires++;
    end
  end
  if (irq === 1'b1 && !meet_irq_level) meet_irq_rise.push_back(meet_edge);
  if (irq === 1'b0 && meet_irq_level) meet_irq_fall.push_back(meet_edge);
  meet_irq_level = (irq === 1'b1);
end

// One transfer whose access phase ends on edge `at`. ended is the edge it
// really ended on, or -1 when `at` was too near to reach.
task automatic meet_transfer_at(input int at, input bit write, input logic [11:0] addr,
                                input logic [31:0] data, output logic [31:0] rdata,
                                output bit err, output int ended);
  int ticket;
  ended = -1;
  rdata = '0;
  err   = 0;
  if (meet_edge >= at - 2) return;
  do begin
    @(posedge clk);
    #1;
  end while (meet_edge < at - 2);
  if (u_apb.req_q.size() != 0 || u_apb.completed != u_apb.issued)
    dv_fail("APB model busy at a timed access");
  ticket = meet_transfers;
  u_apb.transfer(write, addr, data, write ? 4'hF : 4'h0, rdata, err);
  ended = meet_access[ticket];
endtask

// Waits for the next fire and returns its edge
task automatic meet_next_fire(output int at);
  int fires, waited;
  fires  = meet_fires;
  waited = 0;
  while (meet_fires == fires) begin
    @(negedge clk);
    waited++;
    if (waited > 200000) dv_fail("no fire in 200,000 cycles");
  end
  at = meet_fire_edge[fires];
endtask

// Least offset from which the seen flags are all set, with every lower
// offset unseen. Returns 0 when the flags do not split that way.
function automatic bit meet_split(input int offsets[$], input bit seen[$], output int threshold);
  int least_seen, most_unseen;
  least_seen  = 1 << 20;
  most_unseen = -(1 << 20);
  foreach (offsets[i])
    if (seen[i]) least_seen = (offsets[i] < least_seen) ? offsets[i] : least_seen;
    else most_unseen = (offsets[i] > most_unseen) ? offsets[i] : most_unseen;
  threshold = least_seen;
  return least_seen == most_unseen + 1;
endfunction

// ----------------------------------------------------------------------------
// Probes at an armed error response
// ----------------------------------------------------------------------------
typedef struct {
  int          kind;
  int          resp;
  int          op;
  logic [31:0] value;
  logic [31:0] irq_after;
  logic [31:0] stat_before;
  logic [31:0] stat_after;
  logic [31:0] snap_after;
  bit          snap_err;
  logic [31:0] head_after;
  logic [31:0] tail_after;
  int          tail_before;
  int          tail_written;
  int          head_old;
  int          head_new;
  int          rise;
} meet_point_t;

meet_point_t meet_points    [$];
int          meet_delays    [$];
logic [31:0] meet_stat = 0;
int          meet_ring_base = 0;
int          meet_lost = 0;

// The next burst is answered with SLVERR, which raises AXI_ERR, counts in
// STAT_AXI_ERR and moves RING_HEAD. The access of the probe is placed
// `offset` edges from the expected response. A point whose response has
// another response within 12 edges before it or before the RING_HEAD read
// after it is not kept, because that one moves RING_HEAD as well.
task automatic meet_probe(input int kind, input int offset, output bit kept);
  meet_point_t p;
  int target, waited, due, ticket, cleared, isolated;
  logic [31:0] v;
  bit err;
  p.kind        = kind;
  p.value       = '0;
  p.rise        = -1;
  p.tail_before  = 0;
  p.tail_written = 0;
  kept           = 0;
  if (kind == MEET_TAIL) begin
    u_apb.rd(MDT_ADDR_RING_TAIL, v);
    p.tail_before = int'(v);
  end

  @(negedge clk);
  target         = meet_aws;
  u_mem.err_next = 1;
  waited         = 0;
  while (meet_aws <= target || meet_wlasts <= target) begin
    @(negedge clk);
    waited++;
    if (waited > 100000) dv_fail("no burst for an armed error response in 100,000 cycles");
  end
  due = (meet_aw_edge[target] > meet_wlast_edge[target]) ? meet_aw_edge[target] :
                                                           meet_wlast_edge[target];
  due = due + MEET_DELAY + 1;

  if (kind == MEET_TAIL) begin
    ring_drain_memory();
    p.tail_written = ring_tail;
  end
  p.stat_before = meet_stat;
  case (kind)
    MEET_READ_IRQ:  meet_transfer_at(due + offset, 0, MDT_ADDR_IRQ_STATUS, 0, p.value, err, p.op);
    MEET_READ_STAT: meet_transfer_at(due + offset, 0, MDT_ADDR_STAT_AXIERR, 0, p.value, err, p.op);
    MEET_READ_HEAD: meet_transfer_at(due + offset, 0, MDT_ADDR_RING_HEAD, 0, p.value, err, p.op);
    MEET_W1C:
    meet_transfer_at(due + offset, 1, MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_AXI_ERR, v, err, p.op);
    MEET_CLR: meet_transfer_at(due + offset, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT, v, err, p.op);
    default: meet_transfer_at(due + offset, 1, MDT_ADDR_RING_TAIL, p.tail_written, v, err, p.op);
  endcase
  if (err) dv_fail($sformatf("PSLVERR on the access of probe kind %0d", kind));
  if (kind == MEET_TAIL && p.op < 0) u_apb.wr(MDT_ADDR_RING_TAIL, p.tail_written);

  waited = 0;
  while (meet_responses <= target) begin
    @(negedge clk);
    waited++;
    if (waited > 20000) dv_fail("armed burst not answered in 20,000 cycles");
  end
  p.resp = meet_resp_edge[target];
  if (meet_resp_code[target] == 2'b00) dv_fail("armed burst answered OKAY");
  while (meet_edge < p.resp + MEET_DELAY) @(negedge clk);

  // results, RING_HEAD last
  u_apb.rd(MDT_ADDR_IRQ_STATUS, p.irq_after);
  u_apb.rd(MDT_ADDR_STAT_AXIERR, p.stat_after);
  u_apb.read(MEET_ADDR_SNAP_AXIERR, p.snap_after, p.snap_err);
  u_apb.rd(MDT_ADDR_RING_TAIL, p.tail_after);
  ticket = meet_transfers;
  u_apb.rd(MDT_ADDR_RING_HEAD, p.head_after);
  meet_stat  = p.stat_after;
  p.head_new = (meet_answered_after[target] - meet_ring_base) % ring_size_q;
  p.head_old = (meet_answered_after[target] - meet_aw_records[target] - meet_ring_base) % ring_size_q;
  isolated   = (target == 0 || meet_resp_edge[target-1] < p.resp - 12) &&
               (meet_responses == target + 1 || meet_resp_edge[target+1] > meet_access[ticket]);
  foreach (meet_irq_rise[i])
    if (p.rise < 0 && meet_irq_rise[i] >= p.resp - 4 && meet_irq_rise[i] <= p.resp + MEET_DELAY)
      p.rise = meet_irq_rise[i];

  // AXI_ERR cleared for the next probe; irq falls a fixed delay after it
  if (p.irq_after[MDT_IRQ_AXI_ERR]) begin
    int fall;
    ticket = meet_transfers;
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_AXI_ERR);
    cleared = meet_access[ticket];
    repeat (8) @(negedge clk);
    fall = -1;
    foreach (meet_irq_fall[i])
      if (fall < 0 && meet_irq_fall[i] > cleared && meet_irq_fall[i] <= cleared + 8)
        fall = meet_irq_fall[i];
    if (fall < 0) dv_fail("irq did not fall within 8 edges of the W1C write of AXI_ERR");
    meet_delays.push_back(fall - cleared);
  end
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (v[MDT_IRQ_AXI_ERR] || irq !== 1'b0)
    dv_fail($sformatf("IRQ_STATUS %02h irq %b after clearing AXI_ERR", v, irq));

  if (p.op < 0 || (!isolated && (kind == MEET_READ_HEAD || kind == MEET_TAIL))) begin
    meet_lost++;
    return;
  end
  meet_points.push_back(p);
  kept = 1;
endtask

// Every offset of the window for the given kinds, each retried until a
// point is kept
task automatic meet_sweep(input int kinds[$]);
  for (int offset = MEET_FIRST; offset <= MEET_LAST; offset++) begin
    foreach (kinds[i]) begin
      bit kept;
      int tries;
      tries = 0;
      do begin
        meet_probe(kinds[i], offset, kept);
        tries++;
      end while (!kept && tries < 8);
      if (!kept) dv_fail($sformatf("probe kind %0d offset %0d not kept in 8 tries", kinds[i], offset));
    end
    fw_poll();
  end
endtask

// irq delay, raise edge of the cause and read lag from the probes so far
task automatic meet_edges(output int delay, output int raise, output int irq_read, output int lag);
  int offsets[$];
  bit seen[$];
  int rises[$];
  if (meet_delays.size() == 0) dv_fail("no W1C write of a pending cause, irq delay unknown");
  delay = meet_delays[0];
  foreach (meet_delays[i])
    if (meet_delays[i] != delay)
      dv_fail($sformatf("irq falls %0d and %0d edges after a W1C write", delay, meet_delays[i]));
  foreach (meet_points[i]) if (meet_points[i].rise >= 0) rises.push_back(meet_points[i].rise - meet_points[i].resp);
  if (rises.size() == 0) dv_fail("no irq rise after an error response");
  foreach (rises[i])
    if (rises[i] != rises[0])
      dv_fail($sformatf("irq rises %0d and %0d edges after an error response", rises[0], rises[i]));
  raise = rises[0] - delay;
  foreach (meet_points[i])
    if (meet_points[i].kind == MEET_READ_IRQ) begin
      offsets.push_back(meet_points[i].op - meet_points[i].resp);
      seen.push_back(meet_points[i].value[MDT_IRQ_AXI_ERR]);
    end
  if (!meet_split(offsets, seen, irq_read))
    dv_fail("reads of IRQ_STATUS around the response do not split into unseen and seen");
  lag = irq_read - raise - 1;
  $display("MEET-EDGES irq delay %0d, AXI_ERR raised %0d edges after the response, read threshold %0d, read lag %0d",
           delay, raise, irq_read, lag);
  if (lag < 0 || lag > 1) dv_fail($sformatf("read lag %0d outside 0 and 1, the edge model fails", lag));
  if (delay != MEET_IRQ_DELAY || raise != MEET_RAISE_AXI_ERR || lag != MEET_READ_LAG)
    dv_fail_late($sformatf("irq delay %0d, AXI_ERR raised on B + %0d, IRQ_STATUS read lag %0d; %0d, %0d and %0d specified",
                           delay, raise, lag, MEET_IRQ_DELAY, MEET_RAISE_AXI_ERR, MEET_READ_LAG));
endtask

// A write and one read `gap` edges after it. visible is whether the read
// saw the write, changed whether a later read shows that it took effect.
task automatic meet_lag_trial(input logic [11:0] waddr, input logic [31:0] wdata,
                              input logic [11:0] raddr, input logic [31:0] mask, input int gap,
                              output bit changed, output bit visible);
  logic [31:0] prior, seen, later, v;
  bit err, read_err;
  int ticket, written, read_at;
  u_apb.rd(raddr, prior);
  ticket = meet_transfers;
  if (gap == 2) begin
    fork
      u_apb.transfer(1'b1, waddr, wdata, 4'hF, v, err);
      begin
        #1;
        u_apb.transfer(1'b0, raddr, 32'h0, 4'h0, seen, read_err);
      end
    join
    written = meet_access[ticket];
    read_at = meet_access[ticket+1];
  end else begin
    u_apb.transfer(1'b1, waddr, wdata, 4'hF, v, err);
    written = meet_access[ticket];
    meet_transfer_at(written + gap, 0, raddr, 0, seen, read_err, read_at);
  end
  if (err || read_err) dv_fail($sformatf("PSLVERR in a read-lag trial of %03h", raddr));
  if (read_at - written != gap)
    dv_fail($sformatf("read-lag trial read %0d edges after the write, %0d planned", read_at - written,
                      gap));
  u_apb.rd(raddr, later);
  changed = ((later & mask) != (prior & mask));
  visible = ((seen & mask) == (later & mask));
endtask

// Brings the register of a read-lag trial into a state the write changes
task automatic meet_lag_ready(input logic [11:0] raddr);
  logic [31:0] v;
  bit kept;
  int waited;
  case (raddr)
    MDT_ADDR_STAT_AXIERR: begin
      u_apb.rd(raddr, meet_stat);
      if (meet_stat == 0) meet_probe(MEET_READ_STAT, MEET_LAST, kept);
    end
    MDT_ADDR_IRQ_STATUS: begin
      waited = 0;
      do begin
        repeat (50) @(negedge clk);
        u_apb.rd(raddr, v);
        waited += 50;
        if (waited > 200000) dv_fail("FRAME_DONE not raised in 200,000 cycles");
      end while (!v[MDT_IRQ_FRAME_DONE]);
    end
    MDT_ADDR_STATUS: begin
      u_apb.rd(raddr, v);
      if (!v[MDT_STATUS_RUNNING]) start_run();
    end
    default: begin
      stop_and_drain();
      u_apb.rd(raddr, v);
      if (v == 0) begin
        start_run();
        run_frames(1);
        stop_and_drain();
      end
    end
  endcase
endtask

// Read lag of a register from write-read trials
task automatic meet_lag_of(input string name, input logic [11:0] waddr, input logic [31:0] wdata,
                           input logic [11:0] raddr, input logic [31:0] mask, input int irq_lag,
                           output int lag);
  lag = -1;
  for (int gap = 2; gap <= 4 && lag < 0; gap++) begin
    bit changed, visible;
    int tries;
    tries = 0;
    do begin
      meet_lag_ready(raddr);
      meet_lag_trial(waddr, wdata, raddr, mask, gap, changed, visible);
      if (raddr == MDT_ADDR_RING_HEAD) begin
        ring_follow(ring_base_q, ring_size_q);
        meet_ring_base = meet_answered;
      end
      tries++;
    end while (!changed && tries < 10);
    if (!changed) dv_fail($sformatf("write of %03h never changed %s", waddr, name));
    $display("MEET-LAG %s read %0d edges after the write: %s", name, gap,
             visible ? "seen" : "not seen");
    if (visible) lag = (gap == 2) ? irq_lag : gap - 1;
  end
  if (lag < 0) dv_fail($sformatf("%s not seen 4 edges after a write", name));
  $display("MEET-LAG %s read lag %0d", name, lag);
endtask

// ----------------------------------------------------------------------------
// W1C, CLR_STAT and RING_TAIL against a write response
// ----------------------------------------------------------------------------
task automatic meet_response_judge(input int stat_lag, input int head_lag);
  int delay, raise, irq_read, lag, stat_read, head_read, stat_edge, head_edge;
  int met_w1c, met_clr, met_tail, moved;
  int offsets[$];
  bit seen[$];
  meet_edges(delay, raise, irq_read, lag);

  // read thresholds of STAT_AXI_ERR and RING_HEAD
  foreach (meet_points[i])
    if (meet_points[i].kind == MEET_READ_STAT) begin
      if (meet_points[i].value != meet_points[i].stat_before &&
          meet_points[i].value != meet_points[i].stat_before + 1)
        dv_fail_late($sformatf("STAT_AXI_ERR read %0d around a response, %0d or %0d expected",
                               meet_points[i].value, meet_points[i].stat_before,
                               meet_points[i].stat_before + 1));
      offsets.push_back(meet_points[i].op - meet_points[i].resp);
      seen.push_back(meet_points[i].value != meet_points[i].stat_before);
    end
  if (!meet_split(offsets, seen, stat_read))
    dv_fail("reads of STAT_AXI_ERR around the response do not split into unseen and seen");
  offsets.delete();
  seen.delete();
  foreach (meet_points[i])
    if (meet_points[i].kind == MEET_READ_HEAD) begin
      if (meet_points[i].value != meet_points[i].head_old &&
          meet_points[i].value != meet_points[i].head_new)
        dv_fail_late($sformatf("RING_HEAD read %0d around a response, %0d or %0d expected",
                               meet_points[i].value, meet_points[i].head_old,
                               meet_points[i].head_new));
      offsets.push_back(meet_points[i].op - meet_points[i].resp);
      seen.push_back(meet_points[i].value == meet_points[i].head_new);
    end
  if (!meet_split(offsets, seen, head_read))
    dv_fail("reads of RING_HEAD around the response do not split into unseen and seen");
  stat_edge = stat_read - 1 - stat_lag;
  head_edge = head_read - 1 - head_lag;
  $display("MEET-EDGES STAT_AXI_ERR counts %0d and RING_HEAD moves %0d edges after the response",
           stat_edge, head_edge);
  if (stat_lag != MEET_READ_LAG || head_lag != MEET_READ_LAG || stat_edge != 1 - MEET_D_AXI_ERR ||
      head_edge != MEET_HEAD_EDGE)
    dv_fail_late($sformatf("STAT_AXI_ERR counts on B + %0d and RING_HEAD moves on B + %0d (read lags %0d and %0d); B + %0d and B + %0d specified",
                           stat_edge, head_edge, stat_lag, head_lag, 1 - MEET_D_AXI_ERR,
                           MEET_HEAD_EDGE));

  // each access against the edge of its event
  met_w1c  = 0;
  met_clr  = 0;
  met_tail = 0;
  moved    = 0;
  foreach (meet_points[i]) begin
    meet_point_t p;
    int at;
    p = meet_points[i];
    case (p.kind)
      MEET_W1C: begin
        at = p.op - (p.resp + raise);
        met_w1c += (at == 0);
        $display("MEET W1C of AXI_ERR %0d edges from its raise: IRQ_STATUS %02h", at, p.irq_after);
        if (p.irq_after[MDT_IRQ_AXI_ERR] != (at <= 0))
          dv_fail_late($sformatf("W1C of AXI_ERR %0d edges from its raise: AXI_ERR %0d, %0d expected",
                                 at, p.irq_after[MDT_IRQ_AXI_ERR], at <= 0));
      end
      MEET_CLR: begin
        bit counts;
        at     = p.op - (p.resp - MEET_D_AXI_ERR);
        counts = (at <= 0);
        met_clr += (at == 0);
        $display("MEET CLR_STAT on B - d %s: STAT_AXI_ERR %0d before, %0d after, SNAP_AXI_ERR %0d",
                 edge_image(at), p.stat_before, p.stat_after, p.snap_after);
        if (p.stat_after != (counts ? 1 : 0) || p.snap_err ||
            p.snap_after != p.stat_before + (counts ? 0 : 1))
          dv_fail_late($sformatf("CLR_STAT on B - d %s: STAT_AXI_ERR %0d SNAP_AXI_ERR %0d%s, %0d and %0d expected",
                                 edge_image(at), p.stat_after, p.snap_after,
                                 p.snap_err ? " (PSLVERR)" : "", counts ? 1 : 0,
                                 p.stat_before + (counts ? 0 : 1)));
        if (p.stat_before == 0) dv_fail("CLR_STAT probe with STAT_AXI_ERR already 0");
      end
      MEET_TAIL: begin
        at = p.op - (p.resp + head_edge);
        met_tail += (at == 0);
        moved += (p.tail_written != p.tail_before);
        $display("MEET RING_TAIL %0d edges from the RING_HEAD update: tail %0d to %0d reads %0d, head %0d to %0d reads %0d",
                 at, p.tail_before, p.tail_written, p.tail_after, p.head_old, p.head_new, p.head_after);
        if (p.tail_after != p.tail_written || p.head_after != p.head_new)
          dv_fail_late($sformatf("RING_TAIL write %0d edges from the RING_HEAD update: RING_TAIL %0d RING_HEAD %0d, %0d and %0d expected",
                                 at, p.tail_after, p.head_after, p.tail_written, p.head_new));
      end
      default: ;
    endcase
  end
  $display("MEET-COUNT W1C %0d, CLR_STAT %0d, RING_TAIL %0d points in the cycle of their event; %0d tail writes moved the tail; %0d probes not kept",
           met_w1c, met_clr, met_tail, moved, meet_lost);
  if (met_w1c == 0 || met_clr == 0 || met_tail == 0)
    dv_fail_late("a request never met its event in the same cycle");
  if (moved == 0) dv_fail_late("no RING_TAIL write moved the tail");
endtask

function automatic mdt_cfg_t meet_cfg();
  mdt_cfg_t cfg;
  cfg        = pulse_cfg(MDT_SIZE_256, 0);
  cfg.mode   = 3'b000;
  cfg.shots  = 4;
  cfg.period = 300;
  cfg.chen   = 16'h0011;
  return cfg;
endfunction

// Fixed response delay, no stalls, lone last-of-shot at a fixed time. The
// last shot of a frame is dark, so that no event waits in a FIFO when the
// frame closes and the next preparation keeps its distance from the fire.
task automatic meet_setup(input mdt_cfg_t cfg);
  configure(cfg);
  ring_setup(RING_BASE, 1024);
  meet_ring_base     = meet_answered;
  u_mem.aw_stall_pct = 0;
  u_mem.w_stall_pct  = 0;
  u_mem.b_delay_min  = MEET_DELAY;
  u_mem.b_delay_max  = 0;
  u_lat.enforce      = 0;
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_AXI_ERR);
  photons_default(cfg, 3.0, 10.0);
  u_tdc.range_lsb    = 3000;
  u_tdc.last_mode    = 1;
  u_tdc.foreign_prob = 0.0;
  u_tdc.dark_shot_mod   = int'(cfg.shots);
  u_tdc.dark_shot_phase = int'(cfg.shots) - 1;
endtask

task automatic case_meet_response();
  int f0, delay, raise, irq_read, irq_lag, lag, stat_lag, head_lag;
  int kinds[$];
  meet_setup(meet_cfg());
  start_run();
  u_apb.rd(MDT_ADDR_STAT_AXIERR, meet_stat);
  kinds = {MEET_READ_IRQ, MEET_READ_STAT, MEET_READ_HEAD, MEET_W1C, MEET_CLR, MEET_TAIL};
  meet_sweep(kinds);

  // read lags: IRQ_STATUS must agree with irq
  meet_edges(delay, raise, irq_read, irq_lag);
  meet_lag_of("IRQ_STATUS", MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_FRAME_DONE, MDT_ADDR_IRQ_STATUS,
              32'h1 << MDT_IRQ_FRAME_DONE, irq_lag, lag);
  if (lag != irq_lag) dv_fail($sformatf("IRQ_STATUS read lag %0d after a write, %0d from irq", lag, irq_lag));
  meet_lag_of("STAT_AXI_ERR", MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT, MDT_ADDR_STAT_AXIERR,
              32'hFFFF_FFFF, irq_lag, stat_lag);
  meet_lag_of("RING_HEAD", MDT_ADDR_RING_BASE, RING_BASE, MDT_ADDR_RING_HEAD, 32'hFFFF_FFFF, irq_lag,
              head_lag);
  stop_and_drain();
  meet_response_judge(stat_lag, head_lag);

  // statistics counted again from a CLR_STAT while idle
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT);
  sat_total    = 0;
  stall_frames = 0;
  f0           = frames_checked;
  start_run();
  run_frames(1);
  stop_and_drain();
  final_checks(frames_checked - f0);
endtask

// ----------------------------------------------------------------------------
// STOP and a setting write against the first preparation after reset
// ----------------------------------------------------------------------------
// RUN is written in the sweep, so the first frame is prepared when the
// sweep ends. STATUS.BUSY rises with that preparation, and its read
// threshold less 2 gives the preparation's edge. The first fire F follows
// on a fixed edge after every reset. A STOP on edge A lets the frame run
// exactly when F <= A + 1, and a setting write on edge W after the RUN is
// not taken when W >= F - 6 and free before that.
localparam MEET_OLD_PERIOD = 300;
localparam MEET_NEW_PERIOD = 400;
localparam MEET_STATUS = 0;
localparam MEET_STOP = 1;
localparam MEET_SETTING = 2;

typedef struct {
  int          kind;
  int          op;
  logic [31:0] value;
  int          fires;
  int          gap;
  int          next_gap;
  logic [31:0] period_after;
} meet_first_t;

meet_first_t meet_firsts[$];

task automatic meet_reset();
  do_reset(5);
  frames_checked = 0;
  sat_total      = 0;
  stall_frames   = 0;
  rec_offered    = 0;
  ring_total     = 0;
  @(posedge clk);
  #1;
endtask

// One reset with RUN in the sweep and the access on edge release + offset
task automatic meet_first(input int kind, input int offset);
  meet_first_t p;
  mdt_cfg_t cfg;
  logic [31:0] v;
  bit err;
  int frames;
  meet_reset();
  cfg = meet_cfg();
  meet_setup(cfg);
  start_run();
  p.kind  = kind;
  p.value = '0;
  case (kind)
    MEET_STATUS: meet_transfer_at(meet_release + offset, 0, MDT_ADDR_STATUS, 0, p.value, err, p.op);
    MEET_STOP:
    meet_transfer_at(meet_release + offset, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, v, err, p.op);
    default:
    meet_transfer_at(meet_release + offset, 1, MDT_ADDR_CFG_PERIOD, MEET_NEW_PERIOD, v, err, p.op);
  endcase
  if (p.op < 0) dv_fail($sformatf("access at release + %0d not reached", offset));
  if (err) dv_fail($sformatf("PSLVERR on the access of kind %0d at the first preparation", kind));
  if (kind == MEET_SETTING) begin
    cfg_now.period = MEET_NEW_PERIOD;
    run_frames(2);
  end
  stop_and_drain();
  final_checks(frames_checked);
  u_apb.rd(MDT_ADDR_CFG_PERIOD, p.period_after);
  p.op       = p.op - meet_release;
  p.fires    = meet_fires;
  frames     = int'(cfg.shots);
  p.gap      = (meet_fires >= 2) ? meet_fire_edge[1] - meet_fire_edge[0] : -1;
  p.next_gap = (meet_fires >= frames + 2) ? meet_fire_edge[frames+1] - meet_fire_edge[frames] : -1;
  meet_firsts.push_back(p);
endtask

task automatic case_meet_prepare_first();
  int busy_read, prepare, center, fire, run_edge, met_stop, met_setting, shots, ticket;
  int offsets[$];
  bit seen[$];
  logic [31:0] v;
  shots = int'(meet_cfg().shots);

  // first BUSY seen by back-to-back reads, and the first fire
  meet_reset();
  meet_setup(meet_cfg());
  ticket = meet_transfers;
  start_run();
  run_edge = meet_access[ticket] - meet_release;
  while (meet_edge < meet_release + 990) @(negedge clk);
  center = -1;
  while (center < 0) begin
    ticket = meet_transfers;
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (v[MDT_STATUS_BUSY]) center = meet_access[ticket] - meet_release;
    if (meet_edge > meet_release + 1200) dv_fail("STATUS.BUSY low 1,200 edges after reset with RUN written");
  end
  stop_wait_fires(1, "first fire after reset");
  fire = meet_fire_edge[0] - meet_release;
  stop_and_drain();
  final_checks(frames_checked);
  $display("MEET RUN on edge %0d, first BUSY read on edge %0d, first fire on edge %0d after release",
           run_edge, center, fire);
  if (fire < run_edge + 8)
    dv_fail_late($sformatf("first fire on edge %0d after release, RUN on %0d", fire, run_edge));

  // The scout's reads are three edges apart, so its last low read may be
  // three edges before the first high one
  for (int offset = center - 4; offset <= center + 2; offset++) meet_first(MEET_STATUS, offset);
  for (int offset = fire - 3; offset <= fire + 1; offset++) meet_first(MEET_STOP, offset);
  for (int offset = fire - 8; offset <= fire - 4; offset++) meet_first(MEET_SETTING, offset);

  foreach (meet_firsts[i])
    if (meet_firsts[i].kind == MEET_STATUS) begin
      offsets.push_back(meet_firsts[i].op);
      seen.push_back(meet_firsts[i].value[MDT_STATUS_BUSY]);
      $display("MEET STATUS on edge %0d after release: %08h", meet_firsts[i].op, meet_firsts[i].value);
    end
  if (!meet_split(offsets, seen, busy_read))
    dv_fail("STATUS.BUSY reads at the first preparation do not split into low and high");
  prepare = busy_read - 1 - MEET_READ_LAG;
  $display("MEET-EDGES first preparation on edge %0d after release (BUSY read threshold %0d), first fire on %0d",
           prepare, busy_read, fire);

  met_stop    = 0;
  met_setting = 0;
  foreach (meet_firsts[i]) begin
    meet_first_t p;
    int at;
    p  = meet_firsts[i];
    at = p.op - fire;
    case (p.kind)
      MEET_STOP: begin
        met_stop += (at == MEET_STOP_RUNS);
        $display("MEET STOP on F %s of the first frame: %0d fires", edge_image(at),
                 p.fires);
        if (p.fires != ((at >= MEET_STOP_RUNS) ? shots : 0))
          dv_fail_late($sformatf("STOP on F %s of the first frame: %0d fires, %0d expected",
                                 edge_image(at), p.fires,
                                 (at >= MEET_STOP_RUNS) ? shots : 0));
      end
      MEET_SETTING: begin
        met_setting += (at == -MEET_SETTING_LATE);
        $display("MEET CFG_PERIOD write on F %0d of the first frame: fire gaps %0d then %0d, reads %0d",
                 at, p.gap, p.next_gap, p.period_after);
        if (at >= -MEET_SETTING_LATE && p.gap != MEET_OLD_PERIOD)
          dv_fail_late($sformatf("CFG_PERIOD write on F %0d of the first frame: fire gap %0d, %0d expected",
                                 at, p.gap, MEET_OLD_PERIOD));
        if (p.gap != MEET_OLD_PERIOD && p.gap != MEET_NEW_PERIOD)
          dv_fail_late($sformatf("CFG_PERIOD write on F %0d of the first frame: fire gap %0d", at, p.gap));
        if (p.period_after != MEET_NEW_PERIOD || p.next_gap != MEET_NEW_PERIOD)
          dv_fail_late($sformatf("CFG_PERIOD write on F %0d of the first frame: reads %0d, next frame gap %0d",
                                 at, p.period_after, p.next_gap));
      end
      default: ;
    endcase
  end
  $display("MEET-COUNT STOP %0d on F - 1, setting write %0d on F - 6", met_stop, met_setting);
  if (met_stop == 0 || met_setting == 0) dv_fail_late("no point on the boundary edge");
endtask

// ----------------------------------------------------------------------------
// Setting write, CFG_LOCK set and STOP against the next preparation
// ----------------------------------------------------------------------------
// While running, frame k + 1 is prepared a fixed number of edges after the
// last fire X of frame k (lone last-of-shot at a fixed time, buffers free),
// and fired on F = X + its CFG_PERIOD. A setting write or a CFG_LOCK write
// on edge W is taken by frame k + 1 when W <= X and not when W >= F - 6,
// and between them the order is free, so each must switch once inside that
// window. A STOP on edge A lets frame k + 1 run exactly when F <= A + 1.
localparam MEET_LOCK = 3;

typedef struct {
  int kind;
  int at;
  bit seen;
} meet_next_t;

meet_next_t meet_nexts[$];
int         meet_period_reg = MEET_OLD_PERIOD;

function automatic int meet_other(input int period);
  return (period == MEET_OLD_PERIOD) ? MEET_NEW_PERIOD : MEET_OLD_PERIOD;
endfunction

// Gap of the first two fires of the frame whose first fire is `first`
task automatic meet_frame_gap(input int first, output int gap);
  while (meet_fires < first + 2) @(negedge clk);
  gap = meet_fire_edge[first+1] - meet_fire_edge[first];
endtask

task automatic meet_wait_fires(input int count);
  int waited;
  waited = 0;
  while (meet_fires < count) begin
    @(negedge clk);
    waited++;
    if (waited > 200000) dv_fail("fires stopped");
  end
endtask

// Setting write at last fire + offset. Returns whether the next frame took it.
task automatic meet_next_setting(input int offset, output bit seen, output int op);
  int shots, last, first, gap, written;
  logic [31:0] v;
  bit err;
  shots = int'(cfg_now.shots);
  first = (meet_fires / shots) * shots;
  meet_wait_fires(first + shots);
  last    = meet_fire_edge[first+shots-1];
  written = meet_other(meet_period_reg);
  meet_transfer_at(last + offset, 1, MDT_ADDR_CFG_PERIOD, written, v, err, op);
  if (op < 0 || err) dv_fail($sformatf("CFG_PERIOD write at last fire + %0d not made", offset));
  meet_period_reg = written;
  meet_frame_gap(first + shots, gap);
  if (gap != written && gap != meet_other(written))
    dv_fail_late($sformatf("fire gap %0d after a CFG_PERIOD write of %0d", gap, written));
  seen = (gap == written);
  op   = op - last;
endtask

// CFG_LOCK set at last fire + offset, with a setting that the last snapshot
// does not hold written before it. The frame after shows whether the lock
// was seen, and the one after that that the lock held.
task automatic meet_next_lock(input int offset, output bit seen, output int op);
  int shots, first, last, gap_before, gap, gap_after, written;
  logic [31:0] v;
  bit err;
  shots = int'(cfg_now.shots);
  first = (meet_fires / shots) * shots;
  meet_frame_gap(first, gap_before);
  written = meet_other(gap_before);
  u_apb.wr(MDT_ADDR_CFG_PERIOD, written);
  meet_period_reg = written;
  meet_wait_fires(first + shots);
  last = meet_fire_edge[first+shots-1];
  meet_transfer_at(last + offset, 1, MDT_ADDR_CFG_LOCK, 1, v, err, op);
  if (op < 0 || err) dv_fail($sformatf("CFG_LOCK write at last fire + %0d not made", offset));
  meet_frame_gap(first + shots, gap);
  seen = (gap == gap_before);
  if (gap != written && gap != gap_before)
    dv_fail_late($sformatf("fire gap %0d after CFG_PERIOD %0d and CFG_LOCK, %0d or %0d expected", gap,
                           written, written, gap_before));

  // under the lock the next frame repeats the snapshot
  written = meet_other(gap);
  u_apb.wr(MDT_ADDR_CFG_PERIOD, written);
  meet_period_reg = written;
  meet_frame_gap(first + 2 * shots, gap_after);
  if (gap_after != gap)
    dv_fail_late($sformatf("CFG_LOCK set %0d edges from last fire: next frame gap %0d, locked snapshot %0d",
                           offset, gap_after, gap));
  u_apb.wr(MDT_ADDR_CFG_LOCK, 0);
  op = op - last;
endtask

// STOP at last fire + offset: the next frame runs whole or not at all
task automatic meet_next_stop(input int offset, output bit seen, output int op);
  int shots, first, last, fires, due;
  logic [31:0] v;
  bit err;
  shots = int'(cfg_now.shots);
  first = (meet_fires / shots) * shots;
  meet_wait_fires(first + shots);
  last = meet_fire_edge[first+shots-1];
  due  = last + meet_period_reg;
  meet_transfer_at(last + offset, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, v, err, op);
  if (op < 0 || err) dv_fail($sformatf("STOP at last fire + %0d not made", offset));
  stop_and_drain();
  fires = meet_fires - (first + shots);
  if (fires != 0 && fires != shots)
    dv_fail_late($sformatf("STOP %0d edges from last fire: %0d fires of the next frame", offset, fires));
  if (fires != 0 && meet_fire_edge[first+shots] != due)
    dv_fail_late($sformatf("STOP %0d edges from last fire: next frame fired on last fire + %0d, + %0d expected",
                           offset, meet_fire_edge[first+shots] - last, meet_period_reg));
  if ((fires != 0) != (op - due >= MEET_STOP_RUNS))
    dv_fail_late($sformatf("STOP on F %s of the next frame: %0d fires, %0d expected",
                           edge_image(op - due), fires,
                           (op - due >= MEET_STOP_RUNS) ? shots : 0));
  seen = (fires == 0);
  op   = op - last;
  start_run();
endtask

task automatic meet_next(input int kind, input int offset);
  meet_next_t p;
  int op;
  p.kind = kind;
  case (kind)
    MEET_SETTING: meet_next_setting(offset, p.seen, op);
    MEET_LOCK: meet_next_lock(offset, p.seen, op);
    default: meet_next_stop(offset, p.seen, op);
  endcase
  p.at = op;
  meet_nexts.push_back(p);
  $display("MEET next preparation, kind %0d at last fire + %0d: %s", kind, op,
           p.seen ? "seen" : "not seen");
endtask

task automatic case_meet_prepare_next();
  int low, high, boundary[4], met[4], window_end;
  mdt_cfg_t cfg;
  cfg = meet_cfg();
  meet_setup(cfg);
  meet_period_reg = MEET_OLD_PERIOD;
  start_run();

  // search for the switch of the setting write between a fire and 300 later
  low  = 3;
  high = MEET_OLD_PERIOD - MEET_SETTING_LATE;
  while (high - low > 1) begin
    bit seen;
    int op, mid;
    mid = (low + high) / 2;
    meet_next_setting(mid, seen, op);
    if (seen) low = op;
    else high = op;
  end
  $display("MEET setting write seen at last fire + %0d, not at + %0d", low, high);

  // around the switch, at the latest edge of the free window and after it
  for (int offset = high - 3; offset <= high + 3; offset++) begin
    meet_next(MEET_SETTING, offset);
    meet_next(MEET_LOCK, offset);
  end
  for (int offset = MEET_OLD_PERIOD - MEET_SETTING_LATE - 1;
       offset <= MEET_OLD_PERIOD - MEET_SETTING_LATE + 1; offset++) begin
    meet_next(MEET_SETTING, offset);
    meet_next(MEET_LOCK, offset);
  end

  // STOP around the first fire of the next frame and around the switch
  for (int offset = -3; offset <= 1; offset++) meet_next(MEET_STOP, meet_period_reg + offset);
  meet_next(MEET_STOP, high);
  stop_and_drain();
  final_checks(frames_checked);

  foreach (boundary[k]) boundary[k] = 0;
  foreach (met[k]) met[k] = 0;
  for (int kind = MEET_SETTING; kind <= MEET_LOCK; kind++) begin
    int offsets[$];
    bit unseen[$];
    foreach (meet_nexts[i])
      if (meet_nexts[i].kind == kind) begin
        offsets.push_back(meet_nexts[i].at);
        unseen.push_back(!meet_nexts[i].seen);
      end
    if (!meet_split(offsets, unseen, boundary[kind]))
      dv_fail_late($sformatf("kind %0d at the next preparation does not switch once", kind));
  end
  foreach (meet_nexts[i]) met[meet_nexts[i].kind] += (meet_nexts[i].at == boundary[MEET_SETTING]);
  $display("MEET-EDGES setting write taken up to last fire + %0d, CFG_LOCK up to + %0d, window + 1 to + %0d",
           boundary[MEET_SETTING] - 1, boundary[MEET_LOCK] - 1, MEET_OLD_PERIOD - MEET_SETTING_LATE);
  $display("MEET-COUNT setting write %0d, CFG_LOCK %0d points on the switch edge", met[MEET_SETTING],
           met[MEET_LOCK]);
  window_end = MEET_OLD_PERIOD - MEET_SETTING_LATE;
  for (int kind = MEET_SETTING; kind <= MEET_LOCK; kind++)
    if (boundary[kind] < 1 || boundary[kind] > window_end)
      dv_fail_late($sformatf("%s switches at last fire + %0d, outside + 1 to + %0d",
                             (kind == MEET_LOCK) ? "CFG_LOCK" : "setting write", boundary[kind],
                             window_end));
endtask

// ----------------------------------------------------------------------------
// LOAD_TPL against the start and the end of a template job
// ----------------------------------------------------------------------------
// A LOAD_TPL accepted while frame k acquires makes the spectrum stale, so
// frame k + 1 gets a template job at its preparation, a fixed number of
// edges after the last fire of frame k. STATUS.TPL_JOB read thresholds less
// the read lag give the edges on which the job starts and ends, and the
// records of frame k + 1 show which template its job read.
localparam MEET_LOAD = 4;
localparam MEET_CHIPS = 32;

typedef struct {
  int          kind;
  bit          late;
  int          at;
  logic [31:0] value;
  bit          refused;
} meet_tpl_t;

meet_tpl_t meet_tpls[$];
int        meet_code_a[MDT_TPL_LEN];
int        meet_code_b[MDT_TPL_LEN];
bit        meet_b_committed = 0;

// Model and photons follow the template that frame `frame` reads
task automatic meet_template_used(input int frame);
  tpl_from_q.push_back(frame);
  for (int i = 0; i < MDT_TPL_LEN; i++)
    tpl_data_q.push_back(meet_b_committed ? meet_code_b[i] : meet_code_a[i]);
endtask

// LOAD_TPL while idle or between jobs; the two buffers swap
task automatic meet_swap(input int frame);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
  meet_b_committed = !meet_b_committed;
  meet_template_used(frame);
endtask

// One point on the next frame boundary: swap during frame k, then the
// access at last fire of frame k + offset
task automatic meet_template_point(input int kind, input bit late, input int offset);
  meet_tpl_t p;
  int shots, first, last, gap, op;
  logic [31:0] v;
  bit err;
  shots = int'(cfg_now.shots);
  first = (meet_fires / shots) * shots;
  meet_frame_gap(first, gap);
  wait_tpl_job(0);
  meet_swap(first / shots + 1);
  meet_wait_fires(first + shots);
  last = meet_fire_edge[first+shots-1];
  p.kind  = kind;
  p.late  = late;
  p.value = '0;
  if (kind == MEET_STATUS)
    meet_transfer_at(last + offset, 0, MDT_ADDR_STATUS, 0, p.value, err, op);
  else meet_transfer_at(last + offset, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL, v, err, op);
  if (op < 0) dv_fail($sformatf("access at last fire + %0d not reached", offset));
  p.at      = op - last;
  p.refused = err;
  if (kind == MEET_LOAD && !err) begin
    meet_b_committed = !meet_b_committed;
    meet_template_used(late ? first / shots + 2 : first / shots + 1);
  end
  meet_tpls.push_back(p);
endtask

task automatic meet_template_window(input int kind, input bit late, input int center);
  for (int offset = center - 4; offset <= center + 3; offset++)
    meet_template_point(kind, late, offset);
endtask

task automatic case_meet_template();
  mdt_cfg_t cfg;
  int delay, raise, irq_read, lag, shots, first, last, rise_at, fall_at, start_read, end_read;
  int job_start, job_end, met_start, met_end, gap;
  int offsets[$];
  bit seen[$];
  int kinds[$];
  logic [31:0] v;
  mdt_rng gen;

  cfg        = coded_cfg(MDT_SIZE_256);
  cfg.mode   = 3'b001;
  cfg.shots  = 4;
  cfg.period = 400;
  cfg.chen   = 16'h0011;
  gen = new(64'd4711);
  for (int i = 0; i < MDT_TPL_LEN; i++) begin
    meet_code_a[i] = (i < MEET_CHIPS && gen.below(2) == 1) ? 8000 : 0;
    meet_code_b[i] = (i < MEET_CHIPS && gen.below(2) == 1) ? 8000 : 0;
  end
  meet_code_a[0] = 8000;
  meet_code_b[0] = 0;
  meet_code_b[1] = 8000;

  // both templates staged: B committed, then A committed with B staged
  meet_setup(cfg);
  u_tdc.code_len      = MEET_CHIPS;
  u_tdc.code_chip_lsb = cfg_binw_lsb(cfg);
  for (int i = 0; i < MEET_CHIPS; i++) u_tdc.code_chip[i] = 1'b1;
  tpl_stage(meet_code_b, 0, MDT_TPL_LEN);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
  wait_tpl_job(0);
  tpl_stage(meet_code_a, 0, MDT_TPL_LEN);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL);
  meet_b_committed = 0;
  meet_template_used(next_frame);
  wait_tpl_job(0);

  // read lag from error responses
  start_run();
  kinds = {MEET_READ_IRQ};
  meet_sweep(kinds);
  meet_edges(delay, raise, irq_read, lag);
  meet_lag_of("STATUS", MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, MDT_ADDR_STATUS,
              32'h1 << MDT_STATUS_RUNNING, lag, lag);
  meet_lag_ready(MDT_ADDR_STATUS);

  // scout: TPL_JOB read back to back after a swap
  shots = int'(cfg.shots);
  first = (meet_fires / shots) * shots;
  meet_frame_gap(first, gap);
  wait_tpl_job(0);
  meet_swap(first / shots + 1);
  meet_wait_fires(first + shots);
  last    = meet_fire_edge[first+shots-1];
  rise_at = -1;
  fall_at = -1;
  while (fall_at < 0) begin
    int ticket;
    ticket = meet_transfers;
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (v[MDT_STATUS_TPL_JOB] && rise_at < 0) rise_at = meet_access[ticket] - last;
    if (!v[MDT_STATUS_TPL_JOB] && rise_at >= 0) fall_at = meet_access[ticket] - last;
    if (meet_edge > last + 3000) dv_fail("no template job within 3,000 edges of the last fire");
  end
  $display("MEET TPL_JOB read high from last fire + %0d, low again at + %0d", rise_at, fall_at);

  meet_template_window(MEET_STATUS, 0, rise_at);
  meet_template_window(MEET_STATUS, 1, fall_at);
  meet_template_window(MEET_LOAD, 0, rise_at);
  meet_template_window(MEET_LOAD, 1, fall_at);
  stop_and_drain();
  final_checks(frames_checked);

  // job edges from the STATUS reads
  foreach (meet_tpls[i])
    if (meet_tpls[i].kind == MEET_STATUS && !meet_tpls[i].late) begin
      offsets.push_back(meet_tpls[i].at);
      seen.push_back(meet_tpls[i].value[MDT_STATUS_TPL_JOB]);
    end
  if (!meet_split(offsets, seen, start_read))
    dv_fail("STATUS.TPL_JOB reads at the job start do not split into low and high");
  offsets.delete();
  seen.delete();
  foreach (meet_tpls[i])
    if (meet_tpls[i].kind == MEET_STATUS && meet_tpls[i].late) begin
      offsets.push_back(meet_tpls[i].at);
      seen.push_back(!meet_tpls[i].value[MDT_STATUS_TPL_JOB]);
    end
  if (!meet_split(offsets, seen, end_read))
    dv_fail("STATUS.TPL_JOB reads at the job end do not split into high and low");
  job_start = start_read - 1 - lag;
  job_end   = end_read - 1 - lag;
  $display("MEET-EDGES template job from last fire + %0d to + %0d (TPL_JOB read thresholds %0d and %0d, STATUS read lag %0d)",
           job_start, job_end, start_read, end_read, lag);
  if (lag != MEET_READ_LAG)
    dv_fail_late($sformatf("STATUS read lag %0d, TPL_JOB read %0d edges late specified", lag,
                           MEET_READ_LAG));

  // A LOAD_TPL on edge A is refused exactly when TPL_JOB is high after
  // edge A - 1, so one on the edge on which the job starts is taken, and
  // the frame's records, already compared with the model, show that the
  // job read it.
  met_start = 0;
  met_end   = 0;
  foreach (meet_tpls[i])
    if (meet_tpls[i].kind == MEET_LOAD) begin
      int at;
      bit busy;
      at   = meet_tpls[i].at - (meet_tpls[i].late ? job_end : job_start);
      busy = meet_tpls[i].late ? (at <= 0) : (at > 0);
      if (meet_tpls[i].late) met_end += (at == 0);
      else met_start += (at == 0);
      $display("MEET LOAD_TPL %0d edges from the job %s: %s", at, meet_tpls[i].late ? "end" : "start",
               meet_tpls[i].refused ? "refused" : "taken");
      if (meet_tpls[i].refused != busy)
        dv_fail_late($sformatf("LOAD_TPL %0d edges from the template job %s: %s, %s expected", at,
                               meet_tpls[i].late ? "end" : "start",
                               meet_tpls[i].refused ? "PSLVERR" : "taken",
                               busy ? "PSLVERR" : "taken"));
    end
  $display("MEET-COUNT LOAD_TPL %0d points in the cycle of the job start, %0d in the cycle of its end",
           met_start, met_end);
  if (met_start == 0 || met_end == 0) dv_fail_late("LOAD_TPL never met the template job in the same cycle");
endtask

function automatic bit meet_case_known(input string name);
  return name inside {"meet_response", "meet_prepare_first", "meet_prepare_next", "meet_template"};
endfunction

task automatic meet_case_run(input string name);
  case (name)
    "meet_response": case_meet_response();
    "meet_prepare_first": case_meet_prepare_first();
    "meet_prepare_next": case_meet_prepare_next();
    "meet_template": case_meet_template();
    default: dv_fail({"no concurrent-request case ", name});
  endcase
endtask

// ============================================================================
// Counter wraps and saturations
// ============================================================================
// Frames are counted here past the 16-bit frame number: wrap_next is the
// frame whose record is due and wrap_first the fire count at the first shot
// of each frame, counted from the first shot ID. A checked frame's shots and events leave the stores, so
// that a later pass of the 16-bit shot ID finds no stale entry. The
// wrap_* tables hold the start values that a case preloaded into a frame.
int wrap_next = 0;
int wrap_id_base = 0;
int wrap_first[int];
int wrap_drop_real[int];
int wrap_sat_base[int];
int wrap_stall_expect[int];
int wrap_stall_seen[int];
logic [15:0] wrap_drop_field[int];
int wrap_acc[int];
int wrap_oog[int];

task automatic wrap_until_fire(input int count);
  while (u_laser.fires < count) @(negedge clk);
endtask

task automatic wrap_drop_burst(input int frame, input int count);
  int first, left;
  first = wrap_first[frame];
  left  = count;
  for (int i = ev_store.size() - 1; i >= 0 && left > 0; i--)
    if (ev_store[i].valid && int'(ev_store[i].chan) == drop_chan &&
        int'(ev_store[i].ts) == drop_ts &&
        ((int'(ev_store[i].shot) - first) & 16'hFFFF) < int'(cfg_now.shots)) begin
      ev_store[i].valid = 1'b0;
      left--;
    end
  if (count == 0 || left != 0)
    dv_fail($sformatf("frame %0d: %0d drops, %0d burst events on channel %0d", frame, count,
                      count - left, drop_chan));
  drops_total += count;
  drops_last = count;
endtask

task automatic wrap_model_frame(input int frame);
  int first, shots;
  first = wrap_first[frame];
  shots = int'(cfg_now.shots);
  model.frame_begin(cfg_now, frame, first & 16'hFFFF);
  for (int s = first; s < first + shots; s++) begin
    if (!shot_by_id.exists(s & 16'hFFFF))
      dv_fail($sformatf("frame %0d: shot %0d (ID %0d) was never fired", frame, s, s & 16'hFFFF));
    model.add_shot(shot_by_id[s&16'hFFFF]);
  end
  foreach (ev_store[i])
    if (((int'(ev_store[i].shot) - first) & 16'hFFFF) < shots) model.add_event(ev_store[i]);
  model.frame_end();
endtask

task automatic wrap_forget(input int frame);
  int first, shots;
  mdt_evt_t keep[$];
  first = wrap_first[frame];
  shots = int'(cfg_now.shots);
  for (int s = first; s < first + shots; s++) shot_by_id.delete(s & 16'hFFFF);
  foreach (ev_store[i])
    if (((int'(ev_store[i].shot) - first) & 16'hFFFF) >= shots) keep.push_back(ev_store[i]);
  ev_store = keep;
endtask

task automatic wrap_check_frame(input logic [127:0] frame_rec);
  int frame, number, drops, stall, sat;
  logic [127:0] recs[$];
  logic [127:0] keep[$];
  logic [127:0] judged;
  number = int'(frame_rec[MDT_FREC_FRAME_LSB+:16]);
  if (number != (wrap_next & 16'hFFFF))
    dv_fail($sformatf("frame record %0d, expected frame %0d", number, wrap_next & 16'hFFFF));
  frame = wrap_next;
  wrap_next++;
  collect_stimulus();
  foreach (pending_recs[i]) begin
    int ahead;
    ahead = (rec_frame(pending_recs[i]) - number) & 16'hFFFF;
    if (ahead == 0) recs.push_back(pending_recs[i]);
    else if (ahead < 16'h8000) keep.push_back(pending_recs[i]);
    else
      dv_fail($sformatf("record of frame %0d after frame record %0d", rec_frame(pending_recs[i]),
                        number));
  end
  pending_recs = keep;

  // model, with the real drop count where the record's is preloaded
  drops = wrap_drop_real.exists(frame) ? wrap_drop_real[frame] :
      int'(frame_rec[MDT_FREC_DROP_LSB+:16]);
  if (drop_chan >= 0) wrap_drop_burst(frame, drops);
  wrap_drop_real[frame]  = drops;
  wrap_drop_field[frame] = frame_rec[MDT_FREC_DROP_LSB+:16];
  wrap_model_frame(frame);
  wrap_first[frame+1] = wrap_first[frame] + int'(cfg_now.shots);

  // preloaded fields against their start values, then the rest by the model
  stall  = int'(frame_rec[MDT_FREC_STALL_LSB+:16]);
  sat    = int'(frame_rec[MDT_FREC_SAT_LSB+:16]);
  judged = frame_rec;
  if (wrap_sat_base.exists(frame)) begin
    $display("frame %0d: saturated bins %0d from %0d and %0d bins at 4095", frame, sat,
             wrap_sat_base[frame], model.sat_bins);
    if (sat != sat16(longint'(wrap_sat_base[frame]) + model.sat_bins))
      dv_fail_late($sformatf("frame %0d: saturated bins %0d from a start of %0d and %0d bins, expected %0d",
                             frame, sat, wrap_sat_base[frame], model.sat_bins,
                             sat16(longint'(wrap_sat_base[frame]) + model.sat_bins)));
    judged[MDT_FREC_SAT_LSB+:16] = 16'(sat16(model.sat_bins));
  end
  if (wrap_stall_expect.exists(frame) && stall != wrap_stall_expect[frame])
    dv_fail_late($sformatf("frame %0d: stall %0d, expected %0d", frame, stall,
                           wrap_stall_expect[frame]));
  wrap_stall_seen[frame] = stall;
  model.check_records(recs, judged, model.total_records - recs.size(), expect_tmo, drops_free);
  if (recs.size() != model.total_records)
    dv_fail($sformatf("frame %0d: %0d of %0d records in the ring", frame, recs.size(),
                      model.total_records));
  rec_offered += model.total_records + 1;
  sat_total += model.sat_bins;
  if (stall != 0) stall_frames++;
  for (int c = 0; c < NC; c++) begin
    last_accepted[c]       = model.accepted[c];
    last_oog[c]            = model.oog[c];
    wrap_acc[frame*NC+c] = model.accepted[c];
    wrap_oog[frame*NC+c] = model.oog[c];
  end
  frames_checked++;
  $display("frame %0d (number %0d, shots %0d to %0d) checked: %0d records, %0d accepted events, drops %0d, stall %0d, saturated %0d",
           frame, number, wrap_first[frame], wrap_first[frame+1] - 1, recs.size(),
           model.total_accepted(), frame_rec[MDT_FREC_DROP_LSB+:16], stall, sat);
  wrap_forget(frame);
endtask

task automatic wrap_poll();
  int count;
  ring_poll(count);
  while (ring_recs.size() > 0) begin
    logic [127:0] r;
    r = ring_recs.pop_front();
    void'(ring_bcycle.pop_front());
    if (rec_type(r) == MDT_REC_TYPE_FRAME) wrap_check_frame(r);
    else pending_recs.push_back(r);
  end
endtask

// Fires up to a count, reading the ring every poll_cycles on the way
task automatic wrap_fire_polled(input int count);
  int waited;
  waited = 0;
  while (u_laser.fires < count) begin
    @(negedge clk);
    if (++waited % poll_cycles == 0) wrap_poll();
  end
endtask

task automatic wrap_stop_and_drain();
  logic [31:0] status;
  int polls;
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  polls = 0;
  do begin
    repeat (poll_cycles) @(negedge clk);
    wrap_poll();
    u_apb.rd(MDT_ADDR_STATUS, status);
    polls++;
    if (polls > 20000) dv_fail("block stays busy after STOP");
  end while (status[MDT_STATUS_RUNNING] || status[MDT_STATUS_BUSY]);
  wrap_poll();
  if (status[MDT_STATUS_BUF0_LSB+:3] != MDT_BUF_FREE || status[MDT_STATUS_BUF1_LSB+:3] != MDT_BUF_FREE)
    dv_fail($sformatf("buffers not free when idle, STATUS %08h", status));
endtask

// Every fire in a frame with its frame record, no record left over
task automatic wrap_fires_check();
  collect_stimulus();
  if (wrap_id_base + u_laser.fires != wrap_first[wrap_next])
    dv_fail($sformatf("%0d fires from shot %0d, the frames with a frame record end at shot %0d",
                      u_laser.fires, wrap_id_base, wrap_first[wrap_next]));
  if (pending_recs.size() != 0)
    dv_fail($sformatf("%0d records without a frame record", pending_recs.size()));
endtask

// ----------------------------------------------------------------------------
// Shot ID wrap
// ----------------------------------------------------------------------------
// 65,536 fires take over 2 million cycles, about 45 minutes of simulation
// at the speed of a quiet top-level run, so the ID that the next fire takes
// is preloaded to 65,532 while the block is idle. Frame 0 then holds shot
// IDs 65,532 to 65,535 and 0 to 3, and its records are compared
// bit-exactly like those of the frames after it.
localparam SHOT_ID_START = 65532;

bit wrap_id_watch = 0;
int wrap_id_fires = 0;
int wrap_id_wrong = 0;
int wrap_id_zero = 0;

always @(posedge clk)
  if (!rst_n) wrap_id_fires <= 0;
  else if (laser_fire === 1'b1 && wrap_id_watch) begin
    if (laser_shot_id !== 16'(SHOT_ID_START + wrap_id_fires)) begin
      if (wrap_id_wrong < 4)
        $display("fire %0d: laser_shot_id %0d, expected %0d", wrap_id_fires, laser_shot_id,
                 16'(SHOT_ID_START + wrap_id_fires));
      wrap_id_wrong++;
    end
    if (wrap_id_fires > 0 && laser_shot_id === 16'h0) wrap_id_zero++;
    wrap_id_fires <= wrap_id_fires + 1;
  end

task automatic case_shot_id_wrap();
  mdt_cfg_t cfg;
  logic [31:0] v;
  cfg        = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots  = 8;
  cfg.period = 100;
  cfg.chen   = 16'h0101;
  configure(cfg);
  ring_quiet(256);
  enable_irqs();
  photons_default(cfg, 3.0, 2.0);
  u_tdc.range_lsb      = int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg);
  u_tdc.silent         = ~cfg.chen;
  u_contract.silent_ok = ~cfg.chen;
  preload_arm(PRELOAD_SHOT_ID, 0, SHOT_ID_START);
  preload_apply();
  u_laser.next_id = 16'(SHOT_ID_START);
  wrap_id_base    = SHOT_ID_START;
  wrap_next       = 0;
  wrap_first[0]   = SHOT_ID_START;
  wrap_id_watch   = 1;
  poll_cycles     = 400;
  start_run();
  wrap_fire_polled(2 * int'(cfg.shots) + 1);
  wrap_stop_and_drain();
  wrap_id_watch = 0;
  wrap_fires_check();

  $display("%0d fires from shot ID %0d, %0d frames, shot ID back to 0 %0d times, %0d IDs wrong",
           u_laser.fires, SHOT_ID_START, frames_checked, wrap_id_zero, wrap_id_wrong);
  if (u_laser.fires != 3 * int'(cfg.shots) || frames_checked != 3)
    dv_fail($sformatf("%0d fires in %0d frames, %0d in 3 planned", u_laser.fires, frames_checked,
                      3 * int'(cfg.shots)));
  if (wrap_id_wrong != 0) dv_fail_late($sformatf("%0d fires with a wrong laser_shot_id", wrap_id_wrong));
  if (wrap_id_zero != 1)
    dv_fail_late($sformatf("laser_shot_id returned to 0 %0d times in %0d fires", wrap_id_zero,
                           u_laser.fires));
  u_apb.rd(MDT_ADDR_STAT_FRAMES, v);
  if (v != 3) dv_fail_late($sformatf("STAT_FRAMES %0d after 3 frames", v));
  for (int c = 0; c < NC; c++) begin
    u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, v);
    if (v != {16'h0, 16'(last_accepted[c])})
      dv_fail_late($sformatf("CH_RATE[%0d] %08h, expected %0d accepted", c, v, last_accepted[c]));
  end
  check_irq(32'h3F);
endtask

// ----------------------------------------------------------------------------
// Frame number wrap
// ----------------------------------------------------------------------------
// The frame number would reach 65,535 only after 65,536 frames, so the
// number that the next preparation takes is preloaded to 65,532 while the
// block is idle. The first frame still goes to buffer 0, as the first frame
// after reset must, and an even start keeps the buffer flag equal to the
// low bit of the number for the model.
localparam FRAME_START = 65532;

task automatic case_frame_wrap();
  mdt_cfg_t cfg;
  logic [31:0] v;
  cfg       = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 6;
  cfg.chen  = 16'h0303;
  configure(cfg);
  ring_quiet(256);
  enable_irqs();
  photons_default(cfg, 3.0, 10.0);
  preload_arm(PRELOAD_FRAME, 0, FRAME_START);
  preload_apply();
  wrap_next              = FRAME_START;
  wrap_first[FRAME_START] = 0;
  poll_cycles            = 400;
  start_run();
  wrap_fire_polled(5 * int'(cfg.shots) + 1);
  wrap_stop_and_drain();
  wrap_fires_check();
  $display("frames %0d to %0d checked, last frame number %0d", FRAME_START, wrap_next - 1,
           (wrap_next - 1) & 16'hFFFF);
  if (frames_checked != 6 || wrap_next != FRAME_START + 6)
    dv_fail($sformatf("%0d frames checked, 6 planned", frames_checked));
  u_apb.rd(MDT_ADDR_STAT_FRAMES, v);
  if (v != 6) dv_fail_late($sformatf("STAT_FRAMES %0d after 6 frames", v));
  check_irq(32'h3F);
endtask

// ----------------------------------------------------------------------------
// Statistics at 2^32 - 1
// ----------------------------------------------------------------------------
// No case can count 2^32 events, so all seven STAT_* counters are preloaded
// to 2^32 - 3 while the block is idle. Three runs then give each at least
// four real increments: stalled frames with SLVERR responses and a ring
// that is not read for three frames, one frame with saturated bins and
// TDC drops, and frames whose shots all time out. The timeouts come last,
// because the silent channel owes its last-of-shot afterwards.
localparam logic [31:0] STAT_START = 32'hFFFF_FFFD;
localparam logic [31:0] STAT_LIMIT = 32'hFFFF_FFFF;
localparam STAT_COUNT = 7;

string stat_name[STAT_COUNT] = '{
    "STAT_DROP",
    "STAT_STALL",
    "STAT_SAT",
    "STAT_FRAMES",
    "STAT_REC_DROP",
    "STAT_AXI_ERR",
    "STAT_SHOT_TMO"
};
int stat_events[STAT_COUNT];
bit stat_exact[STAT_COUNT];
int stat_timeouts = 0;

// Real increments so far, and whether the bench knows them exactly
task automatic stat_tally();
  stat_events[0] = drops_total;
  stat_events[1] = stall_frames;
  stat_events[2] = sat_total;
  stat_events[3] = frames_checked;
  stat_events[4] = rec_offered - ring_total;
  stat_events[5] = u_mem.errors_sent;
  stat_events[6] = stat_timeouts;
  for (int i = 0; i < STAT_COUNT; i++) stat_exact[i] = 1;
  stat_exact[1] = (frames_dropped == 0);
  stat_exact[2] = (frames_dropped == 0);
endtask

// Each counter reads its start value plus its increments, held at the limit
task automatic stat_judge(input string when, input bit last);
  stat_tally();
  for (int i = 0; i < STAT_COUNT; i++) begin
    logic [31:0] v;
    longint sum;
    u_apb.rd(12'h180 + 12'(4 * i), v);
    sum = longint'(STAT_START) + stat_events[i];
    $display("%s: %s %08h after %0d%s increments", when, stat_name[i], v, stat_events[i],
             stat_exact[i] ? "" : " or more");
    if (!stat_exact[i] && sum < longint'(STAT_LIMIT)) begin
      if (last)
        dv_fail($sformatf("%s: %s has %0d known increments, too few to judge", when, stat_name[i],
                          stat_events[i]));
      continue;
    end
    if (v !== ((sum > longint'(STAT_LIMIT)) ? STAT_LIMIT : sum[31:0]))
      dv_fail_late($sformatf("%s: %s %08h after %0d increments from %08h", when, stat_name[i], v,
                             stat_events[i], STAT_START));
  end
endtask

task automatic case_stat_saturate();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int first, shots, step;

  // start values, idle after the sweep
  for (int i = 0; i < STAT_COUNT; i++) preload_arm(PRELOAD_STAT, i, STAT_START);
  preload_apply();
  for (int i = 0; i < STAT_COUNT; i++) begin
    u_apb.rd(12'h180 + 12'(4 * i), v);
    if (v !== STAT_START) dv_fail($sformatf("%s reads %08h after its preload", stat_name[i], v));
  end
  enable_irqs();

  // stalls, SLVERR responses and a full ring
  cfg        = pulse_cfg(MDT_SIZE_512, 0);
  cfg.shots  = 4;
  cfg.period = 200;
  cfg.chen   = 16'h0303;
  configure(cfg);
  ring_default(24);
  photons_default(cfg, 3.0, 10.0);
  u_tdc.range_lsb = int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg);
  u_mem.err_next  = 4;
  allow_rec_drop  = 1;
  start_run();
  wrap_until_fire(3 * int'(cfg.shots) + 1);
  repeat (8000) @(negedge clk);
  poll_cycles = 100;
  run_frames(3);
  stop_and_drain();
  allow_rec_drop = 0;
  stat_judge("after the stalled frames", 0);

  // one frame of saturated bins and TDC drops: channels 0, 8 and 9 take 48
  // events a shot on one bin, channel 1 the overflow run of tdc_overflow
  cfg        = pulse_cfg(MDT_SIZE_512, 0);
  cfg.mode   = 3'b000;
  cfg.lat    = TDC_LAT_MAX;
  cfg.shots  = 90;
  cfg.period = 400;
  cfg.chen   = 16'h0303;
  configure(cfg);
  ring_default(1024);
  u_tdc.clear_photons();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 2;
  u_tdc.range_lsb       = 3000;
  u_contract.check_rate = 0;
  drops_free            = 0;
  drop_chan             = 1;
  drop_ts               = int'(cfg.gate) + OVF_BIN * cfg_binw_lsb(cfg);
  step                  = 2 * cfg_binw_lsb(cfg);
  first                 = u_laser.fires;
  shots                 = 2 * int'(cfg.shots);
  for (int s = first; s < first + shots; s++) begin
    for (int k = 0; k < OVF_RUN; k++) u_tdc.add_directed(s, 1, int'(cfg.gate) + step * (10 + k), 1);
    for (int k = 0; k < OVF_BURST; k++) u_tdc.add_directed(s, 1, drop_ts, 1);
    for (int c = 0; c < NC; c++) begin
      if (!cfg.chen[c] || c == 1) continue;
      for (int k = 0; k < BURST_EVENTS; k++)
        u_tdc.add_directed(s, c, int'(cfg.gate) + 2 * (100 + 7 * c), 16 * (k / 4) + (k % 4) + 1);
    end
  end
  start_run();
  wrap_until_fire(first + 1);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  u_tdc.directed        = 0;
  u_contract.check_rate = 1;
  drop_chan             = -1;
  stat_judge("after the saturating frame", 0);

  // every shot of channel 9 times out
  cfg       = pulse_cfg(MDT_SIZE_256, 0);
  cfg.shots = 4;
  cfg.chen  = 16'h0303;
  configure(cfg);
  ring_default(256);
  photons_default(cfg, 2.0, 5.0);
  u_tdc.silent         = 16'h0200;
  u_laser.no_last_ok   = 16'h0200;
  u_contract.silent_ok = 16'h0200;
  expect_tmo           = 1;
  first                = u_laser.fires;
  start_run();
  run_frames(2);
  stop_and_drain();
  stat_timeouts = u_laser.fires - first;
  if (stat_timeouts == 0) dv_fail_late("no shot fired in the run of timed-out shots");
  stat_judge("after the timed-out shots", 1);

  // causes of every counted event, then CLR_STAT from the limit
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  $display("IRQ_STATUS %02h", v);
  if ((v & 32'h37) != 32'h37)
    dv_fail_late($sformatf("IRQ_STATUS %02h, FRAME_DONE, TDC_DROP, SHOT_TMO, REC_DROP and AXI_ERR (37) expected",
                           v));
  check_irq(32'h3F);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT);
  for (int i = 0; i < STAT_COUNT; i++) begin
    u_apb.rd(12'h180 + 12'(4 * i), v);
    if (v != 0) dv_fail_late($sformatf("%s %08h after CLR_STAT", stat_name[i], v));
  end
endtask

// ----------------------------------------------------------------------------
// Channel counts and frame record fields at 65,535
// ----------------------------------------------------------------------------
// CH_RATE, CH_OOG and the frame record's drops, stall and saturated fields
// count per frame, and a frame of a case holds a few thousand events of a
// channel at most. Each frame of the first run below therefore gets start
// values, forced into the per-channel frame counters after its first fire
// (the previous frame has closed by then and none of its own events has
// arrived) and into the saturated-bin sum of its buffer. Frame 0 has none.
// Frame 1 carries every count across 65,535, frame 2 lands below it except
// for the drop sum, which only the sum of two channels takes across. A
// second run preloads the held-cycle count of a held frame.
localparam CNT_SHOTS = 90;
localparam CNT_CHEN = 16'h0303;
localparam CNT_DROP_CHAN = 1;

int cnt_accepted_base[int];
int cnt_dropped_base[int];
int cnt_oog_base[int];
logic [31:0] cnt_rate_read[int];
logic [31:0] cnt_oog_read[int];

task automatic cnt_base(input int frame, input preload_t target, input int chan, input int value);
  preload_arm(target, chan, value);
  case (target)
    PRELOAD_ACCEPTED: cnt_accepted_base[frame*NC+chan] = value;
    PRELOAD_DROPPED: cnt_dropped_base[frame*NC+chan] = value;
    PRELOAD_OOG: cnt_oog_base[frame*NC+chan] = value;
    default: ;
  endcase
endtask

// CH_RATE and CH_OOG of every enabled channel, as the frame left them
task automatic cnt_read(input int frame);
  for (int c = 0; c < NC; c++) begin
    logic [31:0] rate, oog;
    if (!CNT_CHEN[c]) continue;
    u_apb.rd(MDT_ADDR_CH_RATE + 4 * c, rate);
    u_apb.rd(MDT_ADDR_CH_OOG + 4 * c, oog);
    cnt_rate_read[frame*NC+c] = rate;
    cnt_oog_read[frame*NC+c]  = oog;
  end
endtask

// Register reads and the drop field against start values and real counts
task automatic cnt_judge(input int frame, input logic [15:0] drop_field);
  int drop_sum;
  drop_sum = 0;
  for (int c = 0; c < NC; c++) begin
    int key, dropped, accepted, oog;
    if (!CNT_CHEN[c]) continue;
    key      = frame * NC + c;
    dropped  = (c == CNT_DROP_CHAN) ? wrap_drop_real[frame] : 0;
    accepted = wrap_acc[key];
    oog      = wrap_oog[key];
    if (cnt_dropped_base.exists(key)) dropped += cnt_dropped_base[key];
    if (cnt_accepted_base.exists(key)) accepted += cnt_accepted_base[key];
    if (cnt_oog_base.exists(key)) oog += cnt_oog_base[key];
    dropped  = sat16(dropped);
    accepted = sat16(accepted);
    oog      = sat16(oog);
    drop_sum += dropped;
    $display("frame %0d channel %0d: CH_RATE %08h CH_OOG %08h, expected %04h%04h and %08h", frame,
             c, cnt_rate_read[key], cnt_oog_read[key], dropped, accepted, oog);
    if (cnt_rate_read[key] !== {16'(dropped), 16'(accepted)} || cnt_oog_read[key] !== 32'(oog))
      dv_fail_late($sformatf("frame %0d: CH_RATE[%0d] %08h and CH_OOG[%0d] %08h, expected %04h%04h and %08h",
                             frame, c, cnt_rate_read[key], c, cnt_oog_read[key], dropped, accepted,
                             oog));
  end
  if (drop_field != 16'(sat16(drop_sum)))
    dv_fail_late($sformatf("frame %0d: frame record drops %0d, channels sum to %0d", frame,
                           drop_field, drop_sum));
endtask

task automatic case_count_saturate();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int step, mark[3], due, held_at, next_fire;

  cfg        = pulse_cfg(MDT_SIZE_512, 0);
  cfg.mode   = 3'b000;
  cfg.gate   = 2000;
  cfg.lat    = TDC_LAT_MAX;
  cfg.shots  = CNT_SHOTS;
  cfg.period = 400;
  cfg.chen   = CNT_CHEN;
  configure(cfg);
  ring_quiet(1024);
  enable_irqs();

  // channels 0 and 8 saturate a bin, channel 1 loses events, channel 9
  // has out-of-gate events
  u_tdc.clear_photons();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 2;
  u_tdc.range_lsb       = 4000;
  u_contract.check_rate = 0;
  drops_free            = 0;
  drop_chan             = CNT_DROP_CHAN;
  drop_ts               = int'(cfg.gate) + OVF_BIN * cfg_binw_lsb(cfg);
  step                  = 2 * cfg_binw_lsb(cfg);
  for (int s = 0; s < 4 * CNT_SHOTS; s++) begin
    for (int k = 0; k < OVF_RUN; k++)
      u_tdc.add_directed(s, CNT_DROP_CHAN, int'(cfg.gate) + step * (10 + k), 1);
    for (int k = 0; k < OVF_BURST; k++) u_tdc.add_directed(s, CNT_DROP_CHAN, drop_ts, 1);
    for (int c = 0; c < NC; c++) begin
      if (c != 0 && c != 8) continue;
      for (int k = 0; k < BURST_EVENTS; k++)
        u_tdc.add_directed(s, c, int'(cfg.gate) + 2 * (100 + 20 * c), 16 * (k / 4) + (k % 4) + 1);
    end
    for (int k = 0; k < 3; k++) u_tdc.add_directed(s, 9, int'(cfg.gate) + 2 * (30 + 170 * k), 2);
    for (int k = 0; k < 2; k++) u_tdc.add_directed(s, 9, int'(cfg.gate) + 2 * (512 + 25 + k), 2);
  end
  wrap_next     = 0;
  wrap_first[0] = 0;
  start_run();

  // frame 1 from its first fire
  wrap_until_fire(CNT_SHOTS + 1);
  cnt_base(1, PRELOAD_ACCEPTED, 0, 65530);
  cnt_base(1, PRELOAD_DROPPED, 1, 65500);
  cnt_base(1, PRELOAD_OOG, 9, 65500);
  preload_arm(PRELOAD_SAT, 1, 65534);
  wrap_sat_base[1] = 65534;
  preload_apply();
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  mark[0] = int'(v);
  cnt_read(0);

  // frame 2, the last one
  wrap_until_fire(2 * CNT_SHOTS + 1);
  cnt_base(2, PRELOAD_DROPPED, 1, 30000);
  cnt_base(2, PRELOAD_DROPPED, 9, 40000);
  cnt_base(2, PRELOAD_ACCEPTED, 8, 61000);
  cnt_base(2, PRELOAD_OOG, 9, 65000);
  preload_arm(PRELOAD_SAT, 0, 65530);
  wrap_sat_base[2] = 65530;
  preload_apply();
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  mark[1] = int'(v);
  cnt_read(1);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);

  // drops of the preloaded frames from STAT_DROP, before their records
  wrap_until_fire(3 * CNT_SHOTS);
  repeat (2000) @(negedge clk);
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  mark[2]           = int'(v);
  wrap_drop_real[1] = mark[1] - mark[0];
  wrap_drop_real[2] = mark[2] - mark[1];
  wrap_stop_and_drain();
  cnt_read(2);
  if (frames_checked != 3) dv_fail($sformatf("%0d frames in the first run, 3 planned", frames_checked));
  $display("TDC drops: %0d in frame 0 (STAT_DROP %0d at frame 1), %0d in frame 1, %0d in frame 2",
           wrap_drop_real[0], mark[0], wrap_drop_real[1], wrap_drop_real[2]);
  if (mark[0] != wrap_drop_real[0])
    dv_fail_late($sformatf("STAT_DROP %0d after frame 0, its frame record gives %0d", mark[0],
                           wrap_drop_real[0]));
  for (int f = 0; f < 3; f++) cnt_judge(f, wrap_drop_field[f]);

  // held frames of two shots: frame 5 is held after the last shot of
  // frame 4 and gets its held-cycle count preloaded while it waits
  cfg        = pulse_cfg(MDT_SIZE_512, 0);
  cfg.mode   = 3'b000;
  cfg.shots  = 2;
  cfg.period = 200;
  cfg.chen   = CNT_CHEN;
  configure(cfg);
  u_tdc.clear_directed();
  u_tdc.directed        = 0;
  u_contract.check_rate = 1;
  drop_chan             = -1;
  drops_free            = 1;
  photons_default(cfg, 3.0, 10.0);
  u_tdc.range_lsb = int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg);
  poll_cycles     = 100;
  start_run();
  wrap_fire_polled(3 * CNT_SHOTS + 4);
  due = u_laser.last_fire + int'(cfg.period);
  while (u_laser.cycle < due + 30) @(negedge clk);
  if (u_laser.fires != 3 * CNT_SHOTS + 4)
    dv_fail($sformatf("frame 5 fired %0d cycles after its shot was due, not held",
                      u_laser.last_fire - due));
  preload_arm(PRELOAD_STALL, 0, 65530);
  wrap_stall_expect[5] = 65535;
  preload_apply();
  held_at = u_laser.cycle;
  wrap_until_fire(3 * CNT_SHOTS + 5);
  next_fire = u_laser.last_fire;
  $display("frame 5: held-cycle count preloaded %0d cycles after its first shot was due, first fire %0d cycles later",
           held_at - due, next_fire - held_at);
  if (next_fire - held_at < 10)
    dv_fail($sformatf("frame 5 fired %0d cycles after the preload, too soon to judge", next_fire -
                      held_at));
  wrap_fire_polled(3 * CNT_SHOTS + 7);
  wrap_stop_and_drain();
  wrap_fires_check();
  for (int f = 4; f < wrap_next; f++)
    if (f != 5 && (wrap_stall_seen[f] == 0 || wrap_stall_seen[f] >= 65535))
      dv_fail_late($sformatf("frame %0d: stall %0d, a hold below 65,535 cycles expected", f,
                             wrap_stall_seen[f]));
  u_apb.rd(MDT_ADDR_STAT_STALL, v);
  if (int'(v) != stall_frames)
    dv_fail_late($sformatf("STAT_STALL %0d, %0d frame records with stall cycles", v, stall_frames));
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  if (!v[MDT_IRQ_TDC_DROP] || !v[MDT_IRQ_FRAME_DONE])
    dv_fail_late($sformatf("IRQ_STATUS %02h, FRAME_DONE and TDC_DROP expected", v));
  check_irq(32'h3F);
endtask

function automatic bit wrap_case_known(input string name);
  return name inside {"shot_id_wrap", "frame_wrap", "stat_saturate", "count_saturate"};
endfunction

task automatic wrap_case_run(input string name);
  case (name)
    "shot_id_wrap": case_shot_id_wrap();
    "frame_wrap": case_frame_wrap();
    "stat_saturate": case_stat_saturate();
    "count_saturate": case_count_saturate();
    default: dv_fail({"no counter case ", name});
  endcase
endtask

// ============================================================================
// Template job of a CODED frame with one enabled channel
// ============================================================================
// Frame 0 is CODED with channel 0 alone and carries the template job, so
// lane 1 gets the template job and no channel. Frames 1 and 2 enable
// channels 0 to 3, which puts channels 1 and 3 on lane 1, and the CODED one
// of them has the N and AUTO of frame 0, so it gets no template job and
// uses the spectrum that frame 0's job stored. The settings of a frame are
// written while the frame before it acquires, after that frame's
// preparation. A frame is read from the ring only while the frame after it
// still acquires, so the ring never holds the next frame's records, and
// every frame is checked against the model with its own settings.
localparam TPL_ONE_SHOTS = 100;
localparam TPL_ONE_TOL = 1;

task automatic tpl_one_fires(input int count);
  while (u_laser.fires < count) @(negedge clk);
endtask

// New settings under CFG_LOCK, written before shot `limit` of the frame
// that acquires
task automatic tpl_one_write(input mdt_cfg_t now, input mdt_cfg_t next, input int limit);
  bfm_blend(now, next);
  u_apb.wr(MDT_ADDR_CFG_LOCK, 1);
  if (next.mode != now.mode) u_apb.wr(MDT_ADDR_CFG_MODE, next.mode);
  if (next.chen != now.chen) u_apb.wr(MDT_ADDR_CFG_CH_EN, next.chen);
  u_apb.wr(MDT_ADDR_CFG_LOCK, 0);
  $display("CFG_MODE %0d and CFG_CH_EN %04h written at shot %0d", next.mode, next.chen,
           u_laser.fires);
  if (u_laser.fires >= limit)
    dv_fail($sformatf("settings written at shot %0d, after the next preparation", u_laser.fires));
endtask

// Ring read until frame `frame` is checked, each read before the last shot
// of the frame after it
task automatic tpl_one_check(input int frame, input int limit);
  while (frames_checked < frame + 1) begin
    repeat (poll_cycles) @(negedge clk);
    if (u_laser.fires >= limit)
      dv_fail($sformatf("frame %0d unchecked at shot %0d", frame, u_laser.fires));
    fw_poll();
  end
  if (frames_checked != frame + 1)
    dv_fail($sformatf("%0d frames checked, frame %0d expected last", frames_checked, frame));
endtask

// Echo records of a frame near the stronger echo of each enabled channel,
// taken from the ring memory after the run
task automatic tpl_one_ranges(input int frame, input mdt_cfg_t cfg);
  int rank;
  if (ring_total >= ring_size_q)
    dv_fail($sformatf("%0d records through a ring of %0d, slots overwritten", ring_total,
                      ring_size_q));
  rank = 0;
  for (int c = 0; c < NC; c++) begin
    real lag;
    string seen;
    bit found;
    if (!cfg.chen[c]) continue;
    lag   = real'(u_tdc.echo_pos[c][0] - int'(cfg.gate)) / real'(cfg_binw_lsb(cfg));
    seen  = "";
    found = 0;
    for (int slot = 0; slot < ring_total; slot++) begin
      logic [127:0] rec;
      real at;
      rec[63:0]   = u_mem.peek(ring_base_q + 32'(slot) * 16);
      rec[127:64] = u_mem.peek(ring_base_q + 32'(slot) * 16 + 8);
      if (rec_type(rec) != MDT_REC_TYPE_ECHO || rec_frame(rec) != frame || rec_chan(rec) != c)
        continue;
      at   = real'(rec_range(rec)) / 256.0;
      seen = {seen, $sformatf(" %0.2f", at)};
      if (at >= lag - TPL_ONE_TOL && at <= lag + TPL_ONE_TOL) found = 1;
    end
    $display("frame %0d ch%0d lane %0d: echo at %0.1f bins, records at%s", frame, c, rank % 2,
             lag, (seen == "") ? " none" : seen);
    if (!found)
      dv_fail_late($sformatf("frame %0d ch%0d (lane %0d): no echo record within %0d bins of %0.1f",
                             frame, c, rank % 2, TPL_ONE_TOL, lag));
    rank++;
  end
endtask

// second_coded set: CODED, CODED, PULSE (case b), else CODED, PULSE, CODED
task automatic case_tpl_one_channel(input bit second_coded);
  mdt_cfg_t cfg[3];
  int tpl[MDT_TPL_LEN];
  int shots;
  shots = TPL_ONE_SHOTS;
  cfg[0] = coded_low_cfg(MDT_SIZE_512, 0, 1, shots);
  cfg[0].chen = 16'h0001;
  cfg[1] = cfg[0];
  cfg[1].chen = 16'h000F;
  cfg[1].mode[MDT_MODE_CODED] = second_coded;
  cfg[2] = cfg[1];
  cfg[2].mode[MDT_MODE_CODED] = !second_coded;
  configure(cfg[0]);
  ring_default(1024);
  enable_irqs();
  tpl_balanced(tpl, 32, 8000, 64'd4512);
  load_template(tpl);
  photons_coded(cfg[0], tpl, 32, 3.0, 2.0);

  // The stronger echo lands on its chips. A spread of 2 LSB over 1 LSB
  // chips blurs the main return so much that its maximum moves by up to
  // 3 bins, and the ranges could then not be judged against the echoes.
  for (int c = 0; c < NC; c++) u_tdc.echo_sigma[c][0] = 0.0;
  wait_tpl_job(0);
  job_watch = 1;
  start_run();

  // settings of frames 1 and 2, each written in the frame before
  tpl_one_fires(1);
  tpl_one_write(cfg[0], cfg[1], shots);
  tpl_one_fires(shots + 1);
  tpl_one_write(cfg[1], cfg[2], 2 * shots);

  // frame 0 read while frame 1 acquires, frame 1 while frame 2 acquires
  tpl_one_check(0, 2 * shots);
  cfg_now = cfg[1];
  tpl_one_fires(2 * shots + 1);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  tpl_one_check(1, 3 * shots);
  cfg_now = cfg[2];
  bfm_follow(cfg[2]);
  stop_and_drain();
  final_checks(frames_checked);
  if (frames_checked != 3) dv_fail($sformatf("%0d frames, 3 planned", frames_checked));
  job_watch = 0;
  repeat (8) @(negedge clk);
  $display("template jobs: %0d seen on STATUS.TPL_JOB, %0d by the stale-spectrum rule", job_edges,
           spec_jobs);
  if (spec_jobs != 1 || job_edges != 1)
    dv_fail($sformatf("%0d template jobs seen and %0d required, 1 planned", job_edges, spec_jobs));
  for (int f = 0; f < 3; f++) if (cfg_coded(cfg[f])) tpl_one_ranges(f, cfg[f]);
  check_irq(32'h3F);
endtask

function automatic bit tpl_one_case_known(input string name);
  return name inside {"tpl_one_channel_a", "tpl_one_channel_b"};
endfunction

task automatic tpl_one_case_run(input string name);
  case (name)
    "tpl_one_channel_a": case_tpl_one_channel(0);
    "tpl_one_channel_b": case_tpl_one_channel(1);
    default: dv_fail({"no one-channel template case ", name});
  endcase
endtask
