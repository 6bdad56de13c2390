// ============================================================================
// tb_mdt_top_ports_ext.svh : template, lock, LFSR and stall rules at the ports
// ============================================================================

// ----------------------------------------------------------------------------
// Port helpers
// ----------------------------------------------------------------------------
// Dither of every fire since reset, in the order of meet_fire_edge
logic [7:0] fire_dither[$];

always @(posedge clk)
  if (!rst_n) fire_dither.delete();
  else if (laser_fire === 1'b1) fire_dither.push_back(laser_dither);

// STATUS read and the edge its access phase ended on
task automatic status_at(output logic [31:0] value, output int at);
  int ticket;
  ticket = meet_transfers;
  u_apb.rd(MDT_ADDR_STATUS, value);
  at = meet_access[ticket];
endtask

// Write and the edge its access phase ended on
task automatic write_at(input logic [11:0] addr, input logic [31:0] data, output int at);
  int ticket;
  ticket = meet_transfers;
  u_apb.wr(addr, data);
  at = meet_access[ticket];
endtask

// RUN, with the edge it was seen on
task automatic run_at(output int at);
  int ticket;
  ticket = meet_transfers;
  start_run();
  at = meet_access[ticket];
endtask

// First irq rise on or after edge `from`, -1 when none within `limit` cycles
task automatic irq_rise_from(input int from, input int limit, output int rise);
  int waited;
  waited = 0;
  rise   = -1;
  while (rise < 0 && waited < limit) begin
    foreach (meet_irq_rise[i]) if (rise < 0 && meet_irq_rise[i] >= from) rise = meet_irq_rise[i];
    @(negedge clk);
    waited++;
  end
endtask

// ============================================================================
// Template job of a cancelled frame
// ============================================================================
// Frame A runs at N = 256 and frame B is prepared at N = 512 behind it, so
// B queues a template job. A STOP cancels B either before its job starts
// (withdrawn) or once STATUS.TPL_JOB shows it running (started). A scout
// run without STOP gives the first fire of B and the start of its job
// against the last fire of A.
localparam WITHDRAW_CHEN = 16'hFFFF;
localparam JOB_POLL_LIMIT = 60000;
localparam JOB_FLUSH_EXTRA = 16;

int job_fire_gap = 0;
int job_rise_gap = 0;

function automatic mdt_cfg_t job_cfg(input bit started);
  mdt_cfg_t cfg;
  cfg      = stop_cfg(started ? STOP_BUSY : STOP_EMPTY);
  cfg.mode = 3'b001;
  if (!started) cfg.chen = WITHDRAW_CHEN;
  return cfg;
endfunction

task automatic job_setup(input mdt_cfg_t cfg, input int scenario);
  int tpl[MDT_TPL_LEN];
  configure(cfg);
  ring_setup(RING_BASE, 1024);
  u_mem.aw_stall_pct = 0;
  u_mem.w_stall_pct  = 0;
  u_mem.b_delay_min  = MEET_DELAY;
  u_mem.b_delay_max  = 0;
  u_lat.enforce      = 0;
  period_exact       = 1;
  stop_photons(cfg, scenario);
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
  tpl_make(tpl, 32, 8000, 0, 64'd611);
  load_template(tpl);
  wait_tpl_job(0);
endtask

// Scout: A at N = 256, B at N = 512 run whole, then STOP
task automatic job_scout(input mdt_cfg_t cfg);
  mdt_cfg_t next;
  logic [31:0] v;
  int first, last, at, rise;
  bit low_seen;
  next         = cfg;
  next.size    = MDT_SIZE_512;
  cfg_old      = cfg;
  cfg_changing = 1;
  cfg_new_seen = 0;
  first        = meet_fires;
  start_run();
  stop_wait_fires(first + 1, "first fire of frame A");
  u_apb.wr(MDT_ADDR_CFG_BINS, cfg_bins(next));
  cfg_now = next;
  stop_wait_fires(first + STOP_SHOTS, "last fire of frame A");
  last     = meet_fire_edge[first+STOP_SHOTS-1];
  rise     = -1;
  low_seen = 0;
  while (rise < 0 || meet_fires <= first + STOP_SHOTS) begin
    status_at(v, at);
    if (!v[MDT_STATUS_TPL_JOB]) low_seen = 1;
    else if (low_seen && rise < 0) rise = at;
    if (at > last + JOB_POLL_LIMIT) dv_fail("scout: no template job or no fire of frame B");
  end
  job_fire_gap = meet_fire_edge[first+STOP_SHOTS] - last;
  job_rise_gap = rise - last;
  stop_and_drain();
  cfg_changing = 0;
  u_apb.wr(MDT_ADDR_CFG_BINS, cfg_bins(cfg));
  cfg_now = cfg;
  $display("JOB-SCOUT first fire of frame B on last fire of A + %0d, TPL_JOB read high from + %0d",
           job_fire_gap, job_rise_gap);
endtask

// STATUS reads one after another until RUNNING and BUSY are low. Returns the
// TPL_JOB rises seen, a rise being a high read after a low one.
task automatic job_idle_watch(input bit was_high, output int rises, output int last_high);
  logic [31:0] v;
  int at, from;
  bit high;
  rises     = 0;
  last_high = -1;
  high      = was_high;
  from      = meet_edge;
  do begin
    status_at(v, at);
    if (v[MDT_STATUS_TPL_JOB]) begin
      if (!high) rises++;
      last_high = at;
    end
    high = v[MDT_STATUS_TPL_JOB];
    if (at > from + JOB_POLL_LIMIT) dv_fail("block stays busy after STOP");
  end while (v[MDT_STATUS_RUNNING] || v[MDT_STATUS_BUSY]);
endtask

// ----------------------------------------------------------------------------
// Withdrawn job
// ----------------------------------------------------------------------------
// Sixteen channels keep the lanes busy with frame A, so the job of B waits.
// A STOP on F - 2 of B cancels B. A STATUS read ending on the STOP edge
// + 3 shows TPL_JOB low after the STOP edge + 1, so the job had not
// started. It must never run, and the next CODED frame, back at A's N,
// must queue a job because the spectrum was marked stale.
task automatic case_tpl_withdrawn();
  mdt_cfg_t cfg, next;
  logic [31:0] v;
  int first, last, due, op, at, rises, last_high, fires_before;
  bit err;
  cfg       = job_cfg(0);
  next      = cfg;
  next.size = MDT_SIZE_512;
  job_setup(cfg, STOP_EMPTY);
  job_scout(cfg);
  if (job_rise_gap <= job_fire_gap)
    dv_fail($sformatf("job of frame B starts on last fire + %0d, before its first fire on + %0d",
                      job_rise_gap, job_fire_gap));

  // A at N = 256, B prepared at N = 512 and cancelled
  first = meet_fires;
  start_run();
  stop_wait_fires(first + 1, "first fire of frame A");
  u_apb.wr(MDT_ADDR_CFG_BINS, cfg_bins(next));
  stop_wait_fires(first + STOP_SHOTS, "last fire of frame A");
  last = meet_fire_edge[first+STOP_SHOTS-1];
  due  = last + job_fire_gap;
  meet_transfer_at(due - 2, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, v, err, op);
  if (op < 0 || err) dv_fail("STOP on F - 2 of frame B not made");
  meet_transfer_at(op + 3, 0, MDT_ADDR_STATUS, 0, v, err, at);
  if (at != op + 3 || err) dv_fail("STATUS read on the STOP edge + 3 not made");
  $display("WITHDRAW STOP on edge %0d (F - 2 of frame B), STATUS %08h on edge %0d", op, v, at);
  if (v[MDT_STATUS_TPL_JOB])
    dv_fail("TPL_JOB high after the STOP edge + 1, the job of frame B had started");

  job_idle_watch(0, rises, last_high);
  fires_before = meet_fires - first;
  $display("WITHDRAW %0d fires of the run, %0d TPL_JOB rises after the STOP", fires_before, rises);
  if (fires_before != STOP_SHOTS)
    dv_fail_late($sformatf("%0d fires after a STOP on F - 2 of frame B, %0d expected", fires_before,
                           STOP_SHOTS));
  if (rises != 0) dv_fail_late("withdrawn template job of frame B was fed");
  fw_poll();

  // back at N = 256: the stale spectrum needs a job
  u_apb.wr(MDT_ADDR_CFG_BINS, cfg_bins(cfg));
  first = meet_fires;
  start_run();
  rises = 0;
  begin
    bit high;
    high = 0;
    while (meet_fires < first + STOP_SHOTS) begin
      status_at(v, at);
      if (v[MDT_STATUS_TPL_JOB] && !high) rises++;
      high = v[MDT_STATUS_TPL_JOB];
      if (at > last + 4 * JOB_POLL_LIMIT) dv_fail("no fire of the next frame");
    end
  end
  $display("WITHDRAW next frame at N = %0d: %0d template jobs", cfg_bins(cfg), rises);
  if (rises != 1)
    dv_fail_late($sformatf("%0d template jobs for the next CODED frame, 1 expected", rises));
  stop_and_drain();
  final_checks(frames_checked);
endtask

// ----------------------------------------------------------------------------
// Started job
// ----------------------------------------------------------------------------
// With a backlog limit of 192 samples, B is held until most of its 512-
// sample job is fed, so the job starts well ahead of the first fire of B.
// The STOP follows the first STATUS read that shows TPL_JOB high after a
// low one, and a RUN follows at once with B's settings. The job must be
// fed to completion, the next frame must fire only after it, and no job
// may run for that frame, whose spectrum is that of B's snapshot.
task automatic case_tpl_started();
  mdt_cfg_t cfg, next;
  logic [31:0] v;
  int first, last, op, at, rises, last_high, run_edge, fires_stop, fire_next, low_edge, fed_by;
  bit low_seen, high;
  cfg = job_cfg(1);
  job_setup(cfg, STOP_BUSY);
  job_scout(cfg);
  if (job_rise_gap + 8 >= job_fire_gap)
    dv_fail($sformatf("job of frame B starts on last fire + %0d, first fire on + %0d",
                      job_rise_gap, job_fire_gap));

  next         = cfg;
  next.size    = MDT_SIZE_512;
  cfg_old      = cfg;
  cfg_now      = next;
  cfg_changing = 1;
  cfg_new_seen = 0;
  first        = meet_fires;
  start_run();
  stop_wait_fires(first + 1, "first fire of frame A");
  u_apb.wr(MDT_ADDR_CFG_BINS, cfg_bins(next));
  stop_wait_fires(first + STOP_SHOTS, "last fire of frame A");
  last     = meet_fire_edge[first+STOP_SHOTS-1];
  low_seen = 0;
  low_edge = -1;
  do begin
    status_at(v, at);
    if (!v[MDT_STATUS_TPL_JOB]) begin
      low_seen = 1;
      low_edge = at;
    end
    if (at > last + JOB_POLL_LIMIT) dv_fail("no template job of frame B");
  end while (!(low_seen && v[MDT_STATUS_TPL_JOB]));
  write_at(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, op);
  fires_stop = meet_fires - first;
  $display("STARTED TPL_JOB read high on edge %0d, STOP on edge %0d (last fire of A + %0d), first fire of B due on + %0d",
           at, op, op - last, job_fire_gap);
  if (op > last + job_fire_gap - 2)
    dv_fail("STOP not before F - 1 of frame B, the point cannot be made");
  run_at(run_edge);

  // job fed to completion, then no job up to the next frame's last fire
  rises     = 0;
  last_high = at;
  high      = 1;
  fire_next = -1;
  while (meet_fires < first + 2 * STOP_SHOTS) begin
    status_at(v, at);
    if (v[MDT_STATUS_TPL_JOB]) begin
      if (!high) rises++;
      last_high = at;
    end
    high = v[MDT_STATUS_TPL_JOB];
    if (at > last + JOB_POLL_LIMIT) dv_fail("no fire of the next frame");
  end
  fire_next = meet_fire_edge[first+STOP_SHOTS];

  // The job started after the low read's edge - 1. A lane takes a sample
  // a cycle at most, as the backlog counts, so it feeds the job and the
  // flush no sooner than this.
  fed_by = low_edge - 1 + cfg_bins(next) + 2 * (cfg_bins(next) - 1) + JOB_FLUSH_EXTRA;
  $display("STARTED %0d fires up to the STOP, TPL_JOB last read high on edge %0d, job and flush fed by %0d at the soonest, next frame fired on %0d, %0d job rises",
           fires_stop, last_high, fed_by, fire_next, rises);
  if (fires_stop != STOP_SHOTS)
    dv_fail_late($sformatf("%0d fires of the run at the STOP, %0d expected", fires_stop, STOP_SHOTS));
  if (fire_next <= last_high)
    dv_fail_late($sformatf("next frame fired on edge %0d, TPL_JOB still read high on edge %0d",
                           fire_next, last_high));
  if (fire_next < fed_by)
    dv_fail_late($sformatf("next frame fired on edge %0d, the job and flush of frame B take to edge %0d at least",
                           fire_next, fed_by));
  if (rises != 0)
    dv_fail_late($sformatf("%0d template jobs for a frame with B's settings, 0 expected", rises));
  stop_and_drain();
  cfg_changing = 0;
  final_checks(frames_checked);
endtask

// ============================================================================
// NO_TPL against the preparation of a CODED frame
// ============================================================================
// Without a template the first frame of a run raises NO_TPL on P + 1, P
// being its preparation, and a STATUS read ending on P + 2 is the first
// to show BUSY. The irq rise on S + 2 gives P, and reads on P + 1 and
// P + 2 confirm it. A LOAD_TPL on edge A is seen by a frame prepared on
// A + 1 or later. The first frame is prepared on RUN + 2, too soon for a
// separate access ahead of it, so the LOAD_TPL points are placed on the
// preparation of the second frame, after a reset each. LOAD_TPL on P - 2
// and P - 1 must leave that frame without NO_TPL and with normal records,
// and on P and P + 1 give NO_TPL on P + 1 and NOTPL records.
localparam NOTPL_RAISE = 1;
localparam NOTPL_BUSY_READ = 2;
localparam NOTPL_SHOTS = 4;

int notpl_gap = 0;
int notpl_next_gap = 0;

function automatic mdt_cfg_t notpl_cfg();
  mdt_cfg_t cfg;
  cfg        = coded_cfg(MDT_SIZE_256);
  cfg.mode   = 3'b001;
  cfg.shots  = NOTPL_SHOTS;
  cfg.period = 300;
  cfg.chen   = 16'h0011;
  return cfg;
endfunction

task automatic notpl_setup();
  meet_setup(notpl_cfg());
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_NO_TPL);
endtask

// First frame of a run only
task automatic notpl_frame_end(input int first, output logic [31:0] irq_status);
  stop_wait_fires(first + 1, "first fire of the run");
  stop_and_drain();
  u_apb.rd(MDT_ADDR_IRQ_STATUS, irq_status);
endtask

task automatic case_no_tpl();
  logic [31:0] v, irq_status;
  int tpl[MDT_TPL_LEN];
  int first, last, run_edge, rise, prepare, at, op;
  bit err;
  notpl_setup();

  // scout: P from the irq rise
  first = meet_fires;
  run_at(run_edge);
  irq_rise_from(run_edge, 20000, rise);
  if (rise < 0) dv_fail("no irq from NO_TPL after a RUN without a template");
  notpl_gap = rise - IRQ_AFTER_RAISE - NOTPL_RAISE - run_edge;
  notpl_frame_end(first, irq_status);
  $display("NOTPL-SCOUT RUN on edge %0d, irq rose on %0d, preparation on RUN + %0d", run_edge, rise,
           notpl_gap);
  if (!irq_status[MDT_IRQ_NO_TPL]) dv_fail_late("NO_TPL not set after a CODED frame without a template");

  // BUSY reads on P + 1 and P + 2, irq on P + 3
  for (int k = 1; k <= NOTPL_BUSY_READ; k++) begin
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
    repeat (4) @(negedge clk);
    first = meet_fires;
    run_at(run_edge);
    prepare = run_edge + notpl_gap;
    meet_transfer_at(prepare + k, 0, MDT_ADDR_STATUS, 0, v, err, at);
    if (at != prepare + k || err) dv_fail($sformatf("STATUS read on P + %0d not made", k));
    irq_rise_from(run_edge, 20000, rise);
    $display("NOTPL-POINT STATUS on P + %0d: %08h, irq rose on P + %0d", k, v, rise - prepare);
    if (v[MDT_STATUS_BUSY] != (k >= NOTPL_BUSY_READ))
      dv_fail_late($sformatf("STATUS read on P + %0d: BUSY %0d, %0d expected", k, v[MDT_STATUS_BUSY],
                             k >= NOTPL_BUSY_READ));
    if (rise != prepare + NOTPL_RAISE + IRQ_AFTER_RAISE)
      dv_fail_late($sformatf("irq from NO_TPL rose on P + %0d, P + %0d expected", rise - prepare,
                             NOTPL_RAISE + IRQ_AFTER_RAISE));
    notpl_frame_end(first, irq_status);
  end
  final_checks(frames_checked);

  // scout: P of the second frame from its NO_TPL raise
  first = meet_fires;
  start_run();
  stop_wait_fires(first + 1, "first fire of the run");
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_NO_TPL);
  stop_wait_fires(first + NOTPL_SHOTS, "last fire of the first frame");
  last = meet_fire_edge[first+NOTPL_SHOTS-1];
  irq_rise_from(last, 20000, rise);
  if (rise < 0) dv_fail("no irq from NO_TPL for the second frame");
  notpl_next_gap = rise - IRQ_AFTER_RAISE - NOTPL_RAISE - last;
  stop_wait_fires(first + NOTPL_SHOTS + 1, "first fire of the second frame");
  stop_and_drain();
  final_checks(frames_checked);
  $display("NOTPL-SCOUT second frame prepared on its last fire + %0d", notpl_next_gap);

  // LOAD_TPL on P + j of the second frame after a reset
  tpl_make(tpl, 32, 8000, 0, 64'd612);
  for (int j = -2; j <= 1; j++) begin
    bit sees;
    meet_reset();
    wait_sweep_done();
    notpl_setup();
    tpl_stage(tpl, 0, MDT_TPL_LEN);
    first = meet_fires;
    start_run();
    stop_wait_fires(first + 1, "first fire of the run");
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_NO_TPL);
    stop_wait_fires(first + NOTPL_SHOTS, "last fire of the first frame");
    last    = meet_fire_edge[first+NOTPL_SHOTS-1];
    prepare = last + notpl_next_gap;
    meet_transfer_at(prepare + j, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_LOAD_TPL, v, err, op);
    if (op != prepare + j || err) dv_fail($sformatf("LOAD_TPL on P %s not made or refused", edge_image(j)));
    sees = (j <= -1);
    tpl_from_q.push_back(sees ? 1 : 2);
    for (int i = 0; i < MDT_TPL_LEN; i++) tpl_data_q.push_back(tpl[i]);
    irq_rise_from(last, 400, rise);
    stop_wait_fires(first + NOTPL_SHOTS + 1, "first fire of the second frame");
    stop_and_drain();
    u_apb.rd(MDT_ADDR_IRQ_STATUS, irq_status);
    $display("NOTPL-LOAD LOAD_TPL on P %s of the second frame: IRQ_STATUS %02h, irq rose on P %s, %0d frames checked",
             edge_image(j), irq_status, (rise < 0) ? "never" : edge_image(rise - prepare),
             frames_checked);
    if (irq_status[MDT_IRQ_NO_TPL] == sees)
      dv_fail_late($sformatf("LOAD_TPL on P %s: NO_TPL %0d, %0d expected", edge_image(j),
                             irq_status[MDT_IRQ_NO_TPL], !sees));
    if (!sees && rise != prepare + NOTPL_RAISE + IRQ_AFTER_RAISE)
      dv_fail_late($sformatf("LOAD_TPL on P %s: irq rose on P %s, P + %0d expected",
                             edge_image(j), edge_image(rise - prepare),
                             NOTPL_RAISE + IRQ_AFTER_RAISE));
    if (sees && rise >= 0)
      dv_fail_late($sformatf("LOAD_TPL on P %s: irq rose on P %s without NO_TPL", edge_image(j),
                             edge_image(rise - prepare)));
    u_apb.rd(MDT_ADDR_STATUS, v);
    if (!v[MDT_STATUS_TPL_VALID]) dv_fail_late("TPL_VALID low after an accepted LOAD_TPL");
    if (frames_checked != 2)
      dv_fail_late($sformatf("LOAD_TPL on P %s: %0d frames checked, 2 expected", edge_image(j),
                             frames_checked));
    final_checks(frames_checked);
  end
endtask

// ============================================================================
// CFG_LOCK and the snapshot of a cancelled frame
// ============================================================================
// Frame A fires at CFG_PERIOD 300 and frame B is prepared at 400. CFG_LOCK
// is set on F - 5 of B, too late for B, and a STOP on F - 2 cancels B,
// whose snapshot is discarded. With CFG_PERIOD 500 written, the next
// frame under the lock takes the snapshot of A, the last frame fired, so
// its shots are 300 apart. Once CFG_LOCK is cleared the frame after it
// takes 500.
localparam LOCK_PERIOD_A = 300;
localparam LOCK_PERIOD_B = 400;
localparam LOCK_PERIOD_C = 500;
localparam LOCK_LATE = 5;
localparam LOCK_STOP = 2;

task automatic lock_period_of(input int first, output int gap);
  stop_wait_fires(first + 2, "second shot of a frame");
  gap = meet_fire_edge[first+1] - meet_fire_edge[first];
endtask

task automatic case_lock_discard();
  mdt_cfg_t cfg;
  logic [31:0] v;
  int first, last, fire_gap, due, op, gap_c, gap_d, shots;
  bit err;
  cfg        = meet_cfg();
  cfg.period = LOCK_PERIOD_A;
  meet_setup(cfg);
  shots = int'(cfg.shots);

  // scout: B at 400 runs
  first = meet_fires;
  start_run();
  stop_wait_fires(first + 1, "first fire of frame A");
  u_apb.wr(MDT_ADDR_CFG_PERIOD, LOCK_PERIOD_B);
  stop_wait_fires(first + shots + 1, "first fire of frame B");
  fire_gap = meet_fire_edge[first+shots] - meet_fire_edge[first+shots-1];
  stop_and_drain();
  $display("LOCK-SCOUT first fire of frame B on last fire of A + %0d", fire_gap);
  if (fire_gap != LOCK_PERIOD_B)
    dv_fail_late($sformatf("frame B fired %0d after frame A, CFG_PERIOD %0d", fire_gap, LOCK_PERIOD_B));

  // A at 300, B at 400 cancelled with CFG_LOCK set after its snapshot
  u_apb.wr(MDT_ADDR_CFG_PERIOD, LOCK_PERIOD_A);
  first = meet_fires;
  start_run();
  stop_wait_fires(first + 1, "first fire of frame A");
  u_apb.wr(MDT_ADDR_CFG_PERIOD, LOCK_PERIOD_B);
  stop_wait_fires(first + shots, "last fire of frame A");
  last = meet_fire_edge[first+shots-1];
  due  = last + fire_gap;
  meet_transfer_at(due - LOCK_LATE, 1, MDT_ADDR_CFG_LOCK, 1, v, err, op);
  if (op != due - LOCK_LATE || err) dv_fail("CFG_LOCK write on F - 5 of frame B not made");
  meet_transfer_at(due - LOCK_STOP, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, v, err, op);
  if (op != due - LOCK_STOP || err) dv_fail("STOP on F - 2 of frame B not made");
  stop_and_drain();
  if (meet_fires - first != shots)
    dv_fail_late($sformatf("%0d fires with a STOP on F - 2 of frame B, %0d expected",
                           meet_fires - first, shots));

  // next frame under the lock, then unlocked
  u_apb.wr(MDT_ADDR_CFG_PERIOD, LOCK_PERIOD_C);
  first = meet_fires;
  start_run();
  lock_period_of(first, gap_c);
  u_apb.wr(MDT_ADDR_CFG_LOCK, 0);
  stop_wait_fires(first + shots, "last fire of the locked frame");
  lock_period_of(first + shots, gap_d);
  stop_and_drain();
  $display("LOCK-POINT shots of the locked frame %0d apart, of the frame after the unlock %0d apart",
           gap_c, gap_d);
  if (gap_c != LOCK_PERIOD_A)
    dv_fail_late($sformatf("locked frame after a cancelled one: shots %0d apart, %0d of the last fired frame expected",
                           gap_c, LOCK_PERIOD_A));
  if (gap_d != LOCK_PERIOD_C)
    dv_fail_late($sformatf("frame after CFG_LOCK was cleared: shots %0d apart, %0d expected", gap_d,
                           LOCK_PERIOD_C));
  final_checks(frames_checked);
endtask

// ============================================================================
// Dither LFSR
// ============================================================================
// Frame 0 runs without DITHER and later frames with it, so the first
// dithered fire shows the LFSR advanced once per fire from the seed. A
// RUN while running and a RUN after a STOP while a frame still acquires
// leave the LFSR alone, though CFG_DITHER_SEED was changed before each.
// A RUN from idle loads the new seed.
localparam logic [15:0] LFSR_SEED_A = 16'h1D2B;
localparam logic [15:0] LFSR_SEED_B = 16'h7E05;
localparam logic [15:0] LFSR_SEED_C = 16'hB3C9;
localparam logic [15:0] LFSR_SEED_D = 16'h0F61;

task automatic case_lfsr();
  mdt_cfg_t cfg;
  logic [15:0] lfsr;
  int shots, reload, mismatches;
  cfg      = meet_cfg();
  cfg.seed = LFSR_SEED_A;
  meet_setup(cfg);
  u_laser.dither_check = 0;
  shots = int'(cfg.shots);
  if (meet_fires != 0 || fire_dither.size() != 0) dv_fail("fires before the first RUN");

  // frame 0 without DITHER, then DITHER from frame 1, RUN while running
  start_run();
  stop_wait_fires(1, "first fire");
  u_apb.wr(MDT_ADDR_CFG_MODE, 32'h1 << MDT_MODE_DITHER);
  cfg_now.mode = 3'b100;
  stop_wait_fires(shots + 2, "second fire of frame 1");
  u_apb.wr(MDT_ADDR_CFG_SEED, LFSR_SEED_B);
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);

  // STOP in frame 2, RUN while it acquires
  stop_wait_fires(2 * shots + 2, "second fire of frame 2");
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  u_apb.wr(MDT_ADDR_CFG_SEED, LFSR_SEED_C);
  u_laser.restart();
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_RUN);
  if (meet_fires != 2 * shots + 2) dv_fail("frame 2 fired again before the RUN");
  stop_wait_fires(4 * shots, "last fire of frame 3");
  stop_and_drain();

  // RUN from idle
  u_apb.wr(MDT_ADDR_CFG_SEED, LFSR_SEED_D);
  reload = meet_fires;
  start_run();
  stop_wait_fires(reload + shots, "last fire after the reload");
  stop_and_drain();
  final_checks(frames_checked);

  lfsr       = LFSR_SEED_A;
  mismatches = 0;
  if (fire_dither.size() != meet_fires)
    dv_fail($sformatf("%0d dithers for %0d fires", fire_dither.size(), meet_fires));
  for (int i = 0; i < meet_fires; i++) begin
    logic [7:0] expected;
    if (i == reload) lfsr = LFSR_SEED_D;
    expected = (i < shots) ? 8'h00 : lfsr[7:0];
    if (fire_dither[i] !== expected) begin
      mismatches++;
      dv_fail_late($sformatf("fire %0d (frame %0d): dither %02h, %02h expected", i, i / shots,
                             fire_dither[i], expected));
    end
    lfsr = lfsr_next(lfsr);
  end
  $display("LFSR %0d fires in %0d frames, %0d dithers differ", meet_fires, meet_fires / shots,
           mismatches);
  if (meet_fires != 5 * shots) dv_fail_late($sformatf("%0d fires, %0d expected", meet_fires, 5 * shots));
endtask

// ============================================================================
// STAT_STALL of a held frame cancelled by STOP
// ============================================================================
// Frame B of the busy STOP setting is held while a lane processes frame A.
// A scout gives the start H0 of its hold (F - H of its frame record) and
// its first fire F against the last fire of A. A STOP seen on edge A
// cancels B after its hold began exactly when H0 <= A + 1, the window of a
// fire, and the held frame counts once in STAT_STALL and stays counted.
// The count lands on H0 + 1, so a read right after the STOP shows it only
// when the read ends on H0 + 3 or later. Points on H0 - 16, H0 - 2, H0 - 1,
// H0, H0 + 16 and F - 2, then a run without STOP for the stall fields.
localparam STALL_MARGIN = 16;
localparam STALL_HELD_FROM = -1;

task automatic case_stall_cancel();
  int offsets[$];
  int first, last, hold_gap, fire_gap, stall_a, stall_b, op, frame_a, ticket, read_end;
  logic [31:0] stall_before, stall_stop, stall_idle;
  stop_setup(STOP_BUSY);

  // scout
  first = meet_fires;
  start_run();
  stop_wait_fires(first + STOP_SHOTS + 1, "first fire of frame B");
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  last     = meet_fire_edge[first+STOP_SHOTS-1];
  fire_gap = meet_fire_edge[first+STOP_SHOTS] - last;
  frame_a  = next_frame - 2;
  stall_a  = frame_stall_of[frame_a];
  stall_b  = frame_stall_of[frame_a+1];
  hold_gap = fire_gap - stall_b;
  $display("STALL-SCOUT frame B held from last fire of A + %0d, fired on + %0d, stall fields %0d and %0d",
           hold_gap, fire_gap, stall_a, stall_b);
  if (stall_b == 0 || stall_b >= 65535) dv_fail($sformatf("frame B held %0d cycles", stall_b));
  if (hold_gap - STALL_MARGIN <= 3 || hold_gap + STALL_MARGIN > fire_gap - 2)
    dv_fail("hold of frame B too near the fires for the points");

  offsets = {hold_gap - STALL_MARGIN, hold_gap + STALL_HELD_FROM - 1, hold_gap + STALL_HELD_FROM,
             hold_gap + STALL_HELD_FROM + 1, hold_gap + STALL_MARGIN, fire_gap - 2};
  foreach (offsets[i]) begin
    bit held, shown;
    logic [31:0] v;
    bit err;
    held  = (offsets[i] >= hold_gap + STALL_HELD_FROM);
    first = meet_fires;
    u_apb.rd(MDT_ADDR_STAT_STALL, stall_before);
    start_run();
    stop_wait_fires(first + STOP_SHOTS, "last fire of frame A");
    last = meet_fire_edge[first+STOP_SHOTS-1];
    meet_transfer_at(last + offsets[i], 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, v, err, op);
    if (op != last + offsets[i] || err) dv_fail("STOP not made on its edge");
    ticket = meet_transfers;
    u_apb.rd(MDT_ADDR_STAT_STALL, stall_stop);
    read_end = meet_access[ticket];
    shown    = held && (read_end >= last + hold_gap + 3);
    stop_and_drain();
    u_apb.rd(MDT_ADDR_STAT_STALL, stall_idle);
    if (held) stall_frames++;
    $display("STALL-POINT STOP on last fire of A + %0d, hold start %s: STAT_STALL %0d, %0d on hold start %s, %0d when idle, %0d fires",
             offsets[i], edge_image(offsets[i] - hold_gap), stall_before, stall_stop,
             edge_image(read_end - last - hold_gap), stall_idle, meet_fires - first);
    if (meet_fires - first != STOP_SHOTS)
      dv_fail_late($sformatf("STOP on last fire of A + %0d: %0d fires, %0d expected", offsets[i],
                             meet_fires - first, STOP_SHOTS));
    if (stall_stop != stall_before + shown || stall_idle != stall_before + held)
      dv_fail_late($sformatf("STOP on last fire of A + %0d: STAT_STALL %0d, then %0d and %0d, %0d and %0d more expected",
                             offsets[i], stall_before, stall_stop, stall_idle, shown, held));
  end

  // a run without STOP: each hold from its own start
  first = meet_fires;
  start_run();
  stop_wait_fires(first + STOP_SHOTS + 1, "first fire of frame B");
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  frame_a = next_frame - 2;
  $display("STALL-AFTER stall fields %0d and %0d, scout %0d and %0d", frame_stall_of[frame_a],
           frame_stall_of[frame_a+1], stall_a, stall_b);
  if (frame_stall_of[frame_a] != stall_a || frame_stall_of[frame_a+1] != stall_b)
    dv_fail_late($sformatf("stall fields %0d and %0d after cancelled held frames, %0d and %0d expected",
                           frame_stall_of[frame_a], frame_stall_of[frame_a+1], stall_a, stall_b));
  final_checks(frames_checked);
endtask
