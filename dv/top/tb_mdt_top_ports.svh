// ============================================================================
// tb_mdt_top_ports.svh : statistics clear and STOP window at the ports
// ============================================================================

// ============================================================================
// Statistics clear against the counted events
// ============================================================================
// Each point places a CLR_STAT whose access phase ends on edge A at an
// offset from the port edge E of one counted event. The event counts after
// the clear exactly when E >= A + d, with d of the counter, and is in the
// snapshot otherwise. The points run at A = E - d - 1, E - d and E - d + 1,
// and every point reads the counter and its snapshot well after the event.
localparam logic [11:0] ADDR_SNAP_DROP = 12'h1A0;
localparam logic [11:0] ADDR_SNAP_STALL = 12'h1A4;
localparam logic [11:0] ADDR_SNAP_SAT = 12'h1A8;
localparam logic [11:0] ADDR_SNAP_FRAMES = 12'h1AC;
localparam logic [11:0] ADDR_SNAP_RDROP = 12'h1B0;
localparam logic [11:0] ADDR_SNAP_AXIERR = 12'h1B4;
localparam logic [11:0] ADDR_SNAP_TMO = 12'h1B8;
localparam SNAP_OFFSET = 12'h020;

localparam D_DROP = -4;
localparam D_STALL = 0;
localparam D_FRAMES = -1;
localparam D_REC_DROP = 0;
localparam D_AXI_ERR = -1;
localparam D_SHOT_TMO = -1024;

// cause raise edge S from the event, irq seen high from S + 2
localparam RAISE_DROP = 4;
localparam RAISE_TMO = 1024;
localparam RAISE_FRAME = 1;
localparam IRQ_AFTER_RAISE = 2;

int clr_points = 0;
int clr_met = 0;
logic [31:0] snap_last[7];
bit snap_refused = 0;
bit clr_missed = 0;

function automatic int stat_index(input logic [11:0] addr);
  return int'(addr - MDT_ADDR_STAT_DROP) / 4;
endfunction

// CLR_STAT whose access phase ends on edge `at`, then every snapshot
task automatic clr_at(input int at, input string where, output int op);
  logic [31:0] v;
  bit err;
  meet_transfer_at(at, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_CLR_STAT, v, err, op);
  if (op < 0 || err) begin
    dv_fail_late($sformatf("%s: CLR_STAT not made", where));
    clr_missed = 1;
    return;
  end
  for (int i = 0; i < 7; i++) begin
    u_apb.read(ADDR_SNAP_DROP + 12'(4 * i), snap_last[i], err);
    if (err) begin
      if (!snap_refused) dv_fail_late($sformatf("%s: PSLVERR on a read of SNAP_* (%03h)", where,
                                               ADDR_SNAP_DROP + 12'(4 * i)));
      snap_refused = 1;
      snap_last[i] = '0;
    end
    clr_moved[i] += int'(snap_last[i]);
  end
endtask

// Read whose access phase ends on edge `at`
task automatic read_at(input int at, input logic [11:0] addr, input string where,
                       output logic [31:0] value);
  bit err;
  int op;
  meet_transfer_at(at, 0, addr, 0, value, err, op);
  if (op < 0 || err || op != at) dv_fail($sformatf("%s: read of %03h not made on edge %0d", where, addr, at));
endtask

// Judges one point. prior is the live count just ahead of the event,
// events_after and events_before the events of the point that must count
// after the clear and that must be in the snapshot, and later the events
// counted after the clear whatever the edge.
task automatic clr_judge(input string name, input logic [11:0] addr, input int offset,
                         input int prior, input int events_after, input int events_before,
                         input int later);
  logic [31:0] live, snap;
  int live_expected, snap_expected;
  u_apb.rd(addr, live);
  snap          = snap_last[stat_index(addr)];
  live_expected = events_after + later;
  snap_expected = prior + events_before;
  clr_points++;
  clr_met += (offset == 0);
  $display("CLR-POINT %s: CLR_STAT on E - d %s: live %0d snapshot %0d (%0d and %0d expected)",
           name, edge_image(offset), live, snap, live_expected, snap_expected);
  if (int'(live) != live_expected || int'(snap) != snap_expected)
    dv_fail_late($sformatf("%s: CLR_STAT on E - d %s: live %0d snapshot %0d, %0d and %0d expected",
                           name, edge_image(offset), live, snap, live_expected,
                           snap_expected));
endtask

// Read threshold of a counter: a read ending on edge E - d + 3 shows the
// event and one ending an edge earlier does not
task automatic clr_threshold(input string name, input logic [11:0] addr, input int at,
                             input int early, input int prior);
  logic [31:0] v;
  read_at(at, addr, name, v);
  $display("CLR-READ %s read on E - d + %0d: %0d (%0d ahead of the event)", name, early ? 2 : 3, v,
           prior);
  if (int'(v) != prior + (early ? 0 : 1))
    dv_fail_late($sformatf("%s read ending on edge E - d + %0d: %0d, %0d expected", name,
                           early ? 2 : 3, v, prior + (early ? 0 : 1)));
endtask

// irq rise of an enabled cause that was clear, on S + 2
task automatic clr_irq_edge(input string name, input int raise, input int from);
  int seen;
  seen = -1;
  foreach (meet_irq_rise[i]) if (seen < 0 && meet_irq_rise[i] >= from) seen = meet_irq_rise[i];
  if (seen != raise + IRQ_AFTER_RAISE)
    dv_fail_late($sformatf("%s: irq rose on edge %0d, %0d expected", name, seen,
                           raise + IRQ_AFTER_RAISE));
endtask

task automatic clr_irq_clear();
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
  repeat (4) @(negedge clk);
  if (irq !== 1'b0) dv_fail("irq high after IRQ_STATUS was cleared");
endtask

// ----------------------------------------------------------------------------
// STAT_DROP, CH_RATE and CH_OOG
// ----------------------------------------------------------------------------
// Channel 0 gets one run of events on distinct words a shot, one a cycle,
// in report slots DROP_SLOT0 on. The first FIFO_DEPTH are never lost, the
// rest go on bins three apart with one photon each a frame (see the STOP
// cases). Which of them are lost depends on the histogram RAM's other
// traffic, so the point cases run frames of one shot, each admitted only
// when the lanes are idle. Scout shots with runs of DROP_SCOUT_FROM to
// DROP_SCOUT_FROM + 7 events give the shortest run that loses exactly one
// event. A later event cannot change the fate of an earlier one, so that
// event is the last of the run, and its tdc_valid edge is
// V = fire + DROP_SLOT0 + run - 1. Channel 4 gets an echo and, in the first
// shot of frame j, j % 3 + 1 out-of-gate events, so that the channel rates
// of consecutive frames differ.
localparam DROP_SLOT0 = 16;
localparam DROP_SCOUT_FROM = 28;
localparam DROP_SCOUTS = 8;
localparam DROP_RUN_MAX = 48;

int drop_shots = 1;
int drop_run_of[int];
int drop_sent[int];
int drop_oog[int];

function automatic mdt_cfg_t drop_cfg(input int size, input int shots);
  mdt_cfg_t cfg;
  cfg        = pulse_cfg(size, 0);
  cfg.mode   = 3'b000;
  cfg.binw   = MDT_BINW_1;
  cfg.lat    = TDC_LAT_MAX;
  cfg.shots  = shots;
  cfg.period = 400;
  cfg.chen   = 16'h0011;
  return cfg;
endfunction

function automatic int drop_tail(input int c);
  return 24 + 4 * c + 2 * FIFO_DEPTH + 48;
endfunction

// Events of shot s: a run of `run` on channel 0, the echo and out-of-gate
// events on channel 4
task automatic drop_plan(input mdt_cfg_t cfg, input int s, input int run);
  int frame, ts;
  frame = s / drop_shots;
  drop_run_of[s] = run;
  for (int k = 0; k < run; k++) begin
    int bin;
    bin = (k < FIFO_DEPTH) ? 24 + 2 * k :
        drop_tail(0) + 3 * ((DROP_RUN_MAX - FIFO_DEPTH) * (s % drop_shots) + k - FIFO_DEPTH);
    ts = int'(cfg.gate) + bin;
    u_tdc.add_directed(s, 0, ts, DROP_SLOT0 + k - ts / 100);
  end
  if (!drop_sent.exists(frame)) begin
    drop_sent[frame] = 0;
    drop_oog[frame]  = 0;
  end
  drop_sent[frame] += run;
  for (int k = 0; k < 3; k++) u_tdc.add_directed(s, 4, int'(cfg.gate) + 300, 1 + k);
  if (s % drop_shots == 0)
    for (int k = 0; k < frame % 3 + 1; k++) begin
      u_tdc.add_directed(s, 4, int'(cfg.gate) + cfg_bins(cfg) + 40 + k, 20 + k);
      drop_oog[frame]++;
    end
endtask

task automatic drop_setup(input int size, input int shots, output mdt_cfg_t cfg);
  drop_shots = shots;
  cfg        = drop_cfg(size, shots);
  configure(cfg);
  ring_setup(RING_BASE, 1024);
  u_mem.aw_stall_pct = 0;
  u_mem.w_stall_pct  = 0;
  u_mem.b_delay_min  = MEET_DELAY;
  u_mem.b_delay_max  = 0;
  u_lat.enforce      = 0;
  u_tdc.clear_photons();
  u_tdc.clear_directed();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 2;
  u_tdc.range_lsb       = 3000;
  u_contract.check_rate = 0;
  drops_free            = 0;
  unsure_on             = 1;
  drops_min             = 0;
  for (int c = 0; c < NC; c++) unsure_from[c] = 65535;
  unsure_from[0] = int'(cfg.gate) + drop_tail(0);
endtask

// Shot `s` fired on edge `fire`: the last event of its run is on edge V
function automatic int drop_edge(input int fire, input int s);
  return fire + DROP_SLOT0 + drop_run_of[s] - 1;
endfunction

// Waits for the fire of shot ID s and returns its edge
task automatic drop_fire_of(input int s, output int fire);
  stop_wait_fires(s + 1, $sformatf("fire of shot %0d", s));
  fire = meet_fire_edge[s];
endtask

task automatic case_clr_drop();
  mdt_cfg_t cfg;
  int run, first, fire, v_edge, op, prior, rates_from;
  int scout_drops[$];
  int offsets[$];
  logic [31:0] v;
  drop_setup(MDT_SIZE_512, 1, cfg);

  // scout: runs of growing length, STAT_DROP read after each shot
  for (int s = 0; s < DROP_SCOUTS; s++) drop_plan(cfg, s, DROP_SCOUT_FROM + s);
  start_run();
  for (int s = 0; s < DROP_SCOUTS; s++) begin
    drop_fire_of(s, fire);
    while (meet_edge < drop_edge(fire, s) + 20) @(negedge clk);
    u_apb.rd(MDT_ADDR_STAT_DROP, v);
    scout_drops.push_back(int'(v));
    $display("CLR-SCOUT run of %0d events: STAT_DROP %0d", DROP_SCOUT_FROM + s, v);
  end
  stop_and_drain();
  run = -1;
  for (int s = 1; s < DROP_SCOUTS && run < 0; s++)
    if (scout_drops[s-1] == 0 && scout_drops[s] == 1) run = DROP_SCOUT_FROM + s;
  if (run < 0) dv_fail("no run of the scout shots loses exactly its last event");
  $display("CLR-SCOUT a run of %0d events loses exactly its last one", run);

  // CLR_STAT on V - d - 1, V - d and V - d + 1, twice each, then reads
  // ending on V - d + 2 and V - d + 3
  first = meet_fires;
  if (first % drop_shots != 0) dv_fail("scout frames not whole");
  // The first frame after a RUN, admitted at once, loses nothing with the
  // same run, so it goes before the points.
  offsets    = {-1, 0, 1, -1, 0, 1, 2, 3};
  rates_from = first + 1 + offsets.size();
  for (int s = first; s < rates_from + 4 * drop_shots; s++) drop_plan(cfg, s, run);
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_TDC_DROP);
  start_run();
  drop_fire_of(first, fire);
  while (meet_edge < drop_edge(fire, first) + 20) @(negedge clk);
  for (int i = 0; i < offsets.size(); i++) begin
    int s;
    string name;
    s = first + 1 + i;
    clr_irq_clear();
    u_apb.rd(MDT_ADDR_STAT_DROP, v);
    prior = int'(v);
    drop_fire_of(s, fire);
    v_edge = drop_edge(fire, s);
    name   = $sformatf("STAT_DROP, shot %0d loses its event on edge %0d", s, v_edge);
    if (i < 6) begin
      clr_at(v_edge - D_DROP + offsets[i], name, op);
      while (meet_edge < v_edge + 20) @(negedge clk);
      clr_judge(name, MDT_ADDR_STAT_DROP, offsets[i], prior, (offsets[i] <= 0) ? 1 : 0,
                (offsets[i] <= 0) ? 0 : 1, 0);
    end else begin
      clr_threshold(name, MDT_ADDR_STAT_DROP, v_edge - D_DROP + offsets[i], offsets[i] == 2,
                    prior);
      while (meet_edge < v_edge + 20) @(negedge clk);
    end
    clr_irq_edge(name, v_edge + RAISE_DROP, fire);
  end
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h0);
  clr_irq_clear();

  // CH_RATE and CH_OOG of each frame from Z + 3, unchanged by CLR_STAT.
  // Z is the last event of channel 0, which carries its last-of-shot.
  for (int j = 0; j < 4; j++) begin
    int s, close, frame, at;
    logic [31:0] oog, rate0, rate4, oog_after, rate0_after, rate4_after;
    s     = rates_from + j * drop_shots + drop_shots - 1;
    frame = s / drop_shots;
    drop_fire_of(s, fire);
    close = drop_edge(fire, s);
    at    = close + ((j % 2 == 0) ? 4 : 5);
    read_at(at, MDT_ADDR_CH_OOG + 16, "CH_OOG[4]", oog);
    if (int'(oog) != drop_oog[(j % 2 == 0) ? frame - 1 : frame])
      dv_fail_late($sformatf("CH_OOG[4] read ending on Z + %0d of frame %0d: %0d, %0d expected",
                             at - close, frame, oog, drop_oog[(j % 2 == 0) ? frame - 1 : frame]));
    while (meet_edge < close + 10) @(negedge clk);
    u_apb.rd(MDT_ADDR_CH_RATE, rate0);
    u_apb.rd(MDT_ADDR_CH_RATE + 16, rate4);
    u_apb.rd(MDT_ADDR_CH_OOG + 16, oog);
    clr_at(meet_edge + 4, "CH_RATE", op);
    u_apb.rd(MDT_ADDR_CH_RATE, rate0_after);
    u_apb.rd(MDT_ADDR_CH_RATE + 16, rate4_after);
    u_apb.rd(MDT_ADDR_CH_OOG + 16, oog_after);
    $display("CLR-RATE frame %0d closes on edge %0d: CH_RATE[0] %08h CH_RATE[4] %08h CH_OOG[4] %0d, after CLR_STAT %08h %08h %0d",
             frame, close, rate0, rate4, oog, rate0_after, rate4_after, oog_after);
    if (rate0 != {16'(drop_shots), 16'(drop_shots * (run - 1))} || rate4 != 32'(3 * drop_shots) ||
        int'(oog) != drop_oog[frame])
      dv_fail_late($sformatf("frame %0d: CH_RATE[0] %08h CH_RATE[4] %08h CH_OOG[4] %0d, %08h %08h %0d expected",
                             frame, rate0, rate4, oog,
                             {16'(drop_shots), 16'(drop_shots * (run - 1))}, 3 * drop_shots,
                             drop_oog[frame]));
    if (rate0_after != rate0 || rate4_after != rate4 || oog_after != oog)
      dv_fail_late($sformatf("frame %0d: CLR_STAT changed CH_RATE or CH_OOG", frame));
  end
  stop_and_drain();
  clr_final(frames_checked);
endtask

// Final checks, with every snapshot taken off, and the boundary met
task automatic clr_final(input int frames);
  logic [31:0] v;
  final_checks(frames);
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  if (int'(v) + clr_moved[0] != drops_total)
    dv_fail_late($sformatf("STAT_DROP %0d and snapshots %0d, frame records give %0d", v,
                           clr_moved[0], drops_total));
  $display("CLR-COUNT %0d points, %0d on the boundary edge", clr_points, clr_met);
  if (clr_met == 0) dv_fail_late("no CLR_STAT on the boundary edge");
endtask

// ----------------------------------------------------------------------------
// Read and clear under a steady loss
// ----------------------------------------------------------------------------
// Every shot of channel 0 ends with a run of DROP_RUN_MAX events that
// loses several. One CLR_STAT a shot at a phase that steps through the
// run, each followed by the snapshot reads, and CH_RATE read after each
// frame closes. The snapshots of STAT_DROP and the live count must add up to the
// lost events of the frame records, which CH_RATE must give as the events
// sent less the accepted ones in every frame.
localparam STEADY_FRAMES = 8;

task automatic case_clr_steady();
  mdt_cfg_t cfg;
  int first, fire, op, lost_rates, sent_total, clears;
  logic [31:0] v, rate;
  drop_setup(MDT_SIZE_1024, 4, cfg);
  first = meet_fires;
  for (int s = first; s < first + STEADY_FRAMES * drop_shots; s++) drop_plan(cfg, s, DROP_RUN_MAX);
  start_run();
  lost_rates = 0;
  sent_total = 0;
  clears     = 0;
  for (int s = first; s < first + STEADY_FRAMES * drop_shots; s++) begin
    int v_edge;
    drop_fire_of(s, fire);
    v_edge = drop_edge(fire, s);
    clr_at(fire + DROP_SLOT0 + (7 * s) % (DROP_RUN_MAX + 8), "steady", op);
    clears++;
    if (s % drop_shots == drop_shots - 1) begin
      int frame;
      frame = s / drop_shots;
      while (meet_edge < v_edge + 12) @(negedge clk);
      u_apb.rd(MDT_ADDR_CH_RATE, rate);
      $display("CLR-STEADY frame %0d: %0d sent, CH_RATE[0] %0d accepted %0d lost", frame,
               drop_sent[frame], rate[15:0], rate[31:16]);
      if (int'(rate[15:0]) + int'(rate[31:16]) != drop_sent[frame] || rate[31:16] == 0)
        dv_fail_late($sformatf("frame %0d: CH_RATE[0] %0d accepted and %0d lost of %0d sent", frame,
                               rate[15:0], rate[31:16], drop_sent[frame]));
      lost_rates += int'(rate[31:16]);
      sent_total += drop_sent[frame];
      fw_poll();
    end
  end
  stop_and_drain();
  final_checks(frames_checked);
  u_apb.rd(MDT_ADDR_STAT_DROP, v);
  $display("CLR-STEADY %0d CLR_STAT, snapshots of STAT_DROP %0d and live %0d, frame records %0d, CH_RATE %0d, %0d events sent",
           clears, clr_moved[0], v, drops_total, lost_rates, sent_total);
  if (clr_moved[0] + int'(v) != drops_total || drops_total != lost_rates)
    dv_fail_late($sformatf("STAT_DROP snapshots %0d and live %0d, frame records %0d and CH_RATE %0d lost events",
                           clr_moved[0], v, drops_total, lost_rates));
endtask

// ----------------------------------------------------------------------------
// STAT_FRAMES against the response of a frame record
// ----------------------------------------------------------------------------
// The bursts whose first beat of a record has type 15 hold a frame record.
// The memory answers a fixed time after the later of AW and the last beat,
// so the B edge is known MEET_DELAY edges ahead.
int frame_burst_q[$];
int wbeat = 0;
bit wframe = 0;
int wbursts = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    wbeat   = 0;
    wframe  = 0;
    wbursts = 0;
    frame_burst_q.delete();
  end else if (wvalid === 1'b1 && wready === 1'b1) begin
    if (wbeat % 2 == 0 && wdata[3:0] == 4'(MDT_REC_TYPE_FRAME)) wframe = 1;
    wbeat++;
    if (wlast === 1'b1) begin
      if (wframe) frame_burst_q.push_back(wbursts);
      wbursts++;
      wbeat  = 0;
      wframe = 0;
    end
  end
end

task automatic clr_next_frame_burst(output int due);
  int k, waited;
  waited = 0;
  while (frame_burst_q.size() == 0) begin
    @(negedge clk);
    waited++;
    if (waited > 100000) dv_fail("no frame record burst in 100,000 cycles");
  end
  k = frame_burst_q.pop_front();
  while (meet_aws <= k) @(negedge clk);
  due = ((meet_aw_edge[k] > meet_wlast_edge[k]) ? meet_aw_edge[k] : meet_wlast_edge[k]) +
        MEET_DELAY + 1;
endtask

task automatic case_clr_frames();
  int offsets[$];
  int due, op, prior, resp;
  logic [31:0] v;
  meet_setup(meet_cfg());
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_FRAME_DONE);
  offsets = {-1, 0, 1, -1, 0, 1, 2, 3};
  start_run();
  foreach (offsets[i]) begin
    string name;
    clr_next_frame_burst(due);
    u_apb.rd(MDT_ADDR_STAT_FRAMES, v);
    prior = int'(v);
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_FRAME_DONE);
    name = $sformatf("STAT_FRAMES, frame record answered on edge %0d", due);
    if (i < 6) clr_at(due - D_FRAMES + offsets[i], name, op);
    else clr_threshold(name, MDT_ADDR_STAT_FRAMES, due - D_FRAMES + offsets[i], offsets[i] == 2, prior);
    while (meet_edge < due + 12) @(negedge clk);
    resp = -1;
    foreach (meet_resp_edge[r]) if (meet_resp_edge[r] == due) resp = due;
    if (resp < 0) dv_fail($sformatf("%s: no response on that edge", name));
    if (i < 6)
      clr_judge(name, MDT_ADDR_STAT_FRAMES, offsets[i], prior, (offsets[i] <= 0) ? 1 : 0,
                (offsets[i] <= 0) ? 0 : 1, 0);
    clr_irq_edge(name, due + RAISE_FRAME, due - 8);
    fw_poll();
  end
  stop_and_drain();
  clr_final(frames_checked);
endtask

// ----------------------------------------------------------------------------
// STAT_SHOT_TMO against the fire of a shot that times out
// ----------------------------------------------------------------------------
// Channel 8 is enabled and silent, so every shot times out 1,024 edges
// after its fire.
task automatic case_clr_tmo();
  mdt_cfg_t cfg;
  int offsets[$];
  int base, fire, op, prior;
  logic [31:0] v;
  cfg      = meet_cfg();
  cfg.chen = 16'h0111;
  meet_setup(cfg);
  u_tdc.silent          = 16'h0100;
  u_laser.no_last_ok    = 16'h0100;
  u_contract.silent_ok  = 16'h0100;
  expect_tmo            = 1;
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_SHOT_TMO);
  offsets = {-1, 0, 1, -1, 0, 1, 2, 3};
  base    = meet_fires;
  start_run();
  foreach (offsets[i]) begin
    string name;
    stop_wait_fires(base + i + 1, "fire of a timed-out shot");
    fire = meet_fire_edge[base+i];
    u_apb.rd(MDT_ADDR_STAT_TMO, v);
    prior = int'(v);
    u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_SHOT_TMO);
    name = $sformatf("STAT_SHOT_TMO, shot fired on edge %0d", fire);
    if (i < 6) clr_at(fire - D_SHOT_TMO + offsets[i], name, op);
    else clr_threshold(name, MDT_ADDR_STAT_TMO, fire - D_SHOT_TMO + offsets[i], offsets[i] == 2, prior);
    while (meet_edge < fire + RAISE_TMO + 12) @(negedge clk);
    if (i < 6)
      clr_judge(name, MDT_ADDR_STAT_TMO, offsets[i], prior, (offsets[i] <= 0) ? 1 : 0,
                (offsets[i] <= 0) ? 0 : 1, 0);
    clr_irq_edge(name, fire + RAISE_TMO, fire + 100);
  end
  stop_and_drain();
  clr_final(frames_checked);
endtask

// ----------------------------------------------------------------------------
// STAT_SAT against the close of a frame and its frame record
// ----------------------------------------------------------------------------
// Channels 0 and 4 get a run of SAT_EVENTS events on one bin every shot,
// so that each has one bin at 4,095 in every frame. The run carries the
// last-of-shot, so the close edge Z of a frame is SAT_CLOSE edges after
// its last fire. A scout gives the AW handshake of the frame record, a
// fixed distance after the last fire.
localparam SAT_SHOTS = 23;
localparam SAT_EVENTS = 184;
localparam SAT_TS = 1100;
localparam SAT_CLOSE = SAT_TS / 100 + SAT_EVENTS;
localparam SAT_BINS = 2;
localparam SAT_FROM_CLOSE = 0;
localparam SAT_FROM_AW = 1;
localparam SAT_HALFWAY = 2;

int sat_aw_gap = 0;
bit sat_watch = 0;
int sat_edge = 0;
int sat_fires = 0;
int sat_last_seen[int];

// Edge of the last-of-shot of channels 0 and 4, by shot. Edges and fires
// are counted here as the port monitor counts them, because its counters
// move on the same rising edge and would be read in a race.
always @(posedge clk) begin
  sat_edge = sat_edge + 1;
  if (!rst_n) sat_fires = 0;
  else if (sat_watch) begin
    if (laser_fire === 1'b1) sat_fires++;
    if ((tdc_last[0] === 1'b1 || tdc_last[4] === 1'b1) && sat_fires > 0)
      sat_last_seen[sat_fires-1] = sat_edge;
  end
end

task automatic sat_frame_of(input int frame, output int last, output int close, output int aw);
  int k;
  stop_wait_fires((frame + 1) * SAT_SHOTS, "last fire of a saturating frame");
  last  = meet_fire_edge[(frame+1)*SAT_SHOTS-1];
  close = last + SAT_CLOSE;
  aw    = -1;
endtask

task automatic sat_aw_of(input int last, output int aw);
  int k, waited;
  waited = 0;
  while (frame_burst_q.size() == 0) begin
    @(negedge clk);
    waited++;
    if (waited > 50000) dv_fail("no frame record burst of a saturating frame");
  end
  k = frame_burst_q.pop_front();
  while (meet_aws <= k) @(negedge clk);
  aw = meet_aw_edge[k];
endtask

// The frame record is answered MEET_DELAY edges after its burst, so the
// ring is polled until the frame is checked and its bins are in sat_total.
task automatic sat_checked(input int count);
  int waited;
  waited = 0;
  while (frames_checked < count) begin
    repeat (8) @(negedge clk);
    fw_poll();
    waited += 8;
    if (waited > 20000) dv_fail("frame record of a saturating frame not checked in 20,000 cycles");
  end
endtask

task automatic case_clr_sat();
  mdt_cfg_t cfg;
  int anchors[$];
  int offsets[$];
  int last, close, aw, op, prior, sat_before, checked;
  logic [31:0] v, live;
  cfg        = meet_cfg();
  cfg.binw   = MDT_BINW_1;
  cfg.lat    = TDC_LAT_MAX;
  cfg.shots  = SAT_SHOTS;
  cfg.period = 300;
  meet_setup(cfg);
  u_tdc.clear_photons();
  u_tdc.clear_directed();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 2;
  u_contract.check_rate = 0;
  for (int s = 0; s < 8 * SAT_SHOTS; s++)
    for (int k = 0; k < SAT_EVENTS; k++) begin
      u_tdc.add_directed(s, 0, SAT_TS, 1 + k);
      u_tdc.add_directed(s, 4, SAT_TS + 8, 1 + k);
    end

  // scout: frame 0
  sat_watch = 1;
  start_run();
  sat_frame_of(0, last, close, aw);
  sat_aw_of(last, aw);
  sat_aw_gap = aw - last;
  sat_checked(1);
  $display("CLR-SCOUT frame 0 closes on edge %0d, its frame record AW on edge %0d (last fire + %0d)",
           close, aw, sat_aw_gap);
  if (sat_total != SAT_BINS) begin
    dv_fail_late($sformatf("%0d saturated bins in frame 0, %0d planned", sat_total, SAT_BINS));
    return;
  end

  // Points on Z - 1 and Z (every bin after the clear), on the AW edge and
  // one after it (every bin in the snapshot), and on Z + 1, AW - 1 and
  // halfway (split)
  anchors = {SAT_FROM_CLOSE, SAT_FROM_CLOSE, SAT_FROM_CLOSE, SAT_FROM_AW, SAT_FROM_AW, SAT_FROM_AW,
             SAT_HALFWAY};
  offsets = {-1, 0, 1, -1, 0, 1, 0};
  foreach (offsets[i]) begin
    string name;
    int at, frame;
    frame = i + 1;
    sat_frame_of(frame, last, close, aw);
    u_apb.rd(MDT_ADDR_STAT_SAT, v);
    prior      = int'(v);
    sat_before = sat_total;
    checked    = frames_checked;
    case (anchors[i])
      SAT_FROM_CLOSE: at = close + offsets[i];
      SAT_FROM_AW:    at = last + sat_aw_gap + offsets[i];
      default:        at = (close + last + sat_aw_gap) / 2;
    endcase
    name = $sformatf("STAT_SAT, frame %0d closed on edge %0d, frame record AW on edge %0d", frame,
                     close, last + sat_aw_gap);
    clr_at(at, name, op);
    if (clr_missed) return;
    sat_aw_of(last, aw);
    if (aw != last + sat_aw_gap) dv_fail($sformatf("%s: AW on edge %0d in this frame", name, aw));
    if (!sat_last_seen.exists((frame + 1) * SAT_SHOTS - 1) ||
        sat_last_seen[(frame+1)*SAT_SHOTS-1] != close)
      dv_fail($sformatf("%s: last-of-shot of the last shot not seen on edge %0d", name, close));
    sat_checked(checked + 1);
    u_apb.rd(MDT_ADDR_STAT_SAT, live);
    clr_points++;
    clr_met += (at == close || at == aw);
    $display("CLR-POINT %s: CLR_STAT on edge %0d: live %0d snapshot %0d, %0d ahead, %0d bins in the frame",
             name, at, live, snap_last[2], prior, sat_total - sat_before);
    if (sat_total - sat_before != SAT_BINS)
      dv_fail_late($sformatf("%s: %0d saturated bins in the frame, %0d planned", name,
                             sat_total - sat_before, SAT_BINS));
    if (at <= close && (int'(live) != sat_total - sat_before || int'(snap_last[2]) != prior) ||
        at >= aw && (int'(live) != 0 || int'(snap_last[2]) != prior + sat_total - sat_before) ||
        int'(live) + int'(snap_last[2]) != prior + sat_total - sat_before)
      dv_fail_late($sformatf("%s: CLR_STAT on edge %0d: live %0d snapshot %0d, %0d ahead, %0d bins in the frame",
                             name, at, live, snap_last[2], prior, sat_total - sat_before));
  end
  stop_and_drain();
  clr_final(frames_checked);
endtask

// ----------------------------------------------------------------------------
// STAT_STALL against the start of a hold
// ----------------------------------------------------------------------------
// Frame B of the busy STOP setting is held while a lane processes frame A.
// Its count edge F - H, with H the stall field of its frame record, lies a
// fixed distance after the last fire of frame A, which a scout gives.
int stall_gap = 0;

task automatic stall_frame(input int first, output int stall_edge);
  int frame;
  frame = -1;
  foreach (frame_first[f]) if (frame_first[f] == first + STOP_SHOTS) frame = f;
  if (frame < 0 || !frame_stall_of.exists(frame)) dv_fail("frame B has no frame record");
  stall_edge = meet_fire_edge[first+STOP_SHOTS] - frame_stall_of[frame];
  if (frame_stall_of[frame] == 0 || frame_stall_of[frame] >= 65535)
    dv_fail($sformatf("frame B held %0d cycles", frame_stall_of[frame]));
endtask

task automatic case_clr_stall();
  int offsets[$];
  int first, last, op, prior, stall_edge;
  logic [31:0] v;
  stop_setup(STOP_BUSY);

  // scout
  first = meet_fires;
  start_run();
  stop_wait_fires(first + STOP_SHOTS + 1, "first fire of frame B");
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  stall_frame(first, stall_edge);
  stall_gap = stall_edge - meet_fire_edge[first+STOP_SHOTS-1];
  $display("CLR-SCOUT frame B held from edge %0d, %0d edges after the last fire of frame A",
           stall_edge, stall_gap);

  offsets = {-1, 0, 1, -1, 0, 1};
  foreach (offsets[i]) begin
    string name;
    first = meet_fires;
    start_run();
    stop_wait_fires(first + STOP_SHOTS, "last fire of frame A");
    last = meet_fire_edge[first+STOP_SHOTS-1];
    u_apb.rd(MDT_ADDR_STAT_STALL, v);
    prior = int'(v);
    name = $sformatf("STAT_STALL, frame B held from edge %0d", last + stall_gap);
    clr_at(last + stall_gap - D_STALL + offsets[i], name, op);
    stop_wait_fires(first + STOP_SHOTS + 1, "first fire of frame B");
    u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
    stop_and_drain();
    stall_frame(first, stall_edge);
    if (stall_edge != last + stall_gap)
      dv_fail($sformatf("%s: held from edge %0d in this run", name, stall_edge));
    clr_judge(name, MDT_ADDR_STAT_STALL, offsets[i], prior, (offsets[i] <= 0) ? 1 : 0,
              (offsets[i] <= 0) ? 0 : 1, 0);
  end
  clr_final(frames_checked);
endtask

// ----------------------------------------------------------------------------
// STAT_REC_DROP against a dropped frame record
// ----------------------------------------------------------------------------
// A ring of two slots takes one record. Every frame of channel 0 alone,
// with no photon, writes its no-echo record and drops its frame record, so
// each frame has one drop. Its edge E, seen as the irq rise less 2 with
// REC_DROP enabled and clear, lies a fixed distance after the last fire,
// which a scout gives.
int rdrop_gap = 0;

task automatic rdrop_frame(output int last);
  int first;
  first = meet_fires;
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
  start_run();
  stop_wait_fires(first + int'(cfg_now.shots), "last fire of a frame");
  last = meet_fire_edge[first+int'(cfg_now.shots)-1];
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
endtask

// The port monitor lists an irq rise on the rising edge after the falling
// edge on which irq is first seen high, so the list is awaited, not irq.
task automatic rdrop_raise(input int last, output int raise);
  int waited;
  waited = 0;
  raise  = -1;
  while (raise < 0) begin
    @(negedge clk);
    foreach (meet_irq_rise[i])
      if (raise < 0 && meet_irq_rise[i] > last) raise = meet_irq_rise[i] - IRQ_AFTER_RAISE;
    waited++;
    if (waited > 50000) dv_fail("no REC_DROP in 50,000 cycles");
  end
endtask

task automatic case_clr_rdrop();
  mdt_cfg_t cfg;
  int offsets[$];
  int last, raise, op, prior;
  logic [31:0] v;
  cfg      = meet_cfg();
  cfg.chen = 16'h0001;
  meet_setup(cfg);
  ring_setup(RING_BASE, 2);
  meet_ring_base = meet_answered;
  u_tdc.dark_all = 1;
  allow_rec_drop = 1;
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_REC_DROP);

  rdrop_frame(last);
  rdrop_raise(last, raise);
  rdrop_gap = raise - last;
  stop_and_drain();
  $display("CLR-SCOUT frame record dropped on edge %0d, %0d edges after the last fire", raise,
           rdrop_gap);

  offsets = {-1, 0, 1, -1, 0, 1};
  foreach (offsets[i]) begin
    string name;
    u_apb.rd(MDT_ADDR_STAT_RDROP, v);
    prior = int'(v);
    rdrop_frame(last);
    name = $sformatf("STAT_REC_DROP, frame record dropped on edge %0d", last + rdrop_gap);
    clr_at(last + rdrop_gap - D_REC_DROP + offsets[i], name, op);
    if (clr_missed) return;
    rdrop_raise(last, raise);
    if (raise != last + rdrop_gap) dv_fail($sformatf("%s: dropped on edge %0d in this run", name, raise));
    repeat (12) @(negedge clk);
    clr_judge(name, MDT_ADDR_STAT_RDROP, offsets[i], prior, (offsets[i] <= 0) ? 1 : 0,
              (offsets[i] <= 0) ? 0 : 1, 0);
    stop_and_drain();
  end
  clr_final(frames_checked);
endtask

// ============================================================================
// STOP against the first fire of a prepared frame
// ============================================================================
// Frame A runs whole after a RUN, and frame B is prepared behind it. A STOP
// is placed at an edge counted from the first fire strobe of B, which a
// scout run without STOP gives as a fixed distance from the last fire of A.
// The distance is the same after every RUN from idle, because every point
// starts with the lanes idle and drives the same shots. A cancelled frame
// B leaves no fire, record or FRAME_DONE, its buffer FREE and its number
// to the frame after the next RUN, which the frame checks take as
// consecutive.
localparam STOP_EMPTY = 0;
localparam STOP_FULL = 1;
localparam STOP_BUSY = 2;
localparam STOP_SHOTS = 4;
localparam STOP_CHEN = 16'h0011;
localparam STOP_ECHO_BIN = 4;
localparam STOP_ECHO_EVENTS = 4;
localparam STOP_FILL = 16;
localparam STOP_RUN_EVENTS = 36;
localparam STOP_TAIL_GAP = 48;
localparam STOP_TAIL_STEP = 2;
localparam STOP_SLOT0 = 16;
localparam STOP_PLANNED = 400;
localparam STOP_SPAN = 2;

// A frame still runs for a STOP seen on edge A when its first fire strobe
// is seen on A + 1 or earlier, so from A = F - 1 on
localparam STOP_RUNS_FROM = -1;
localparam STOP_BUSY_READ = 4;
localparam RUN_FIRST_FIRE = 8;

int stop_gap = 0;
bit stop_held = 0;

function automatic mdt_cfg_t stop_cfg(input int scenario);
  mdt_cfg_t cfg;
  cfg        = pulse_cfg(MDT_SIZE_256, 0);
  cfg.mode   = 3'b000;
  cfg.binw   = MDT_BINW_1;
  cfg.lat    = TDC_LAT_MAX;
  cfg.shots  = STOP_SHOTS;
  cfg.period = (scenario == STOP_BUSY) ? 64 : 400;
  cfg.chen   = STOP_CHEN;
  return cfg;
endfunction

function automatic string stop_name(input int scenario);
  case (scenario)
    STOP_EMPTY: return "empty FIFOs";
    STOP_FULL:  return "full FIFOs";
    default:    return "lane busy";
  endcase
endfunction

// Directed shots. Every shot has an echo of a few events on one word. The
// last shot of a frame is dark with empty FIFOs, and with full FIFOs it
// ends with a run of events on distinct words, one a cycle, that fills
// the FIFO of each enabled channel as the shot closes. The first
// STOP_FILL of the run are never lost. The rest may be, which the drain
// rule leaves open, so they go on bins two apart with one photon each a
// frame, in few enough background segments and far enough apart that no
// FIR window reaches the detection floor, so every record is the same
// whichever are lost.
task automatic stop_photons(input mdt_cfg_t cfg, input int scenario);
  u_tdc.clear_photons();
  u_tdc.clear_directed();
  u_tdc.directed        = 1;
  u_tdc.last_mode       = 2;
  u_tdc.range_lsb       = 3000;
  u_contract.check_rate = 0;
  for (int s = 0; s < STOP_PLANNED; s++)
    for (int c = 0; c < NC; c++) begin
      int tail;
      if (!cfg.chen[c]) continue;
      tail = 24 + 4 * c + 2 * STOP_FILL + STOP_TAIL_GAP;
      if (scenario == STOP_FULL) unsure_from[c] = int'(cfg.gate) + tail;
      if (s % STOP_SHOTS != STOP_SHOTS - 1) begin
        for (int k = 0; k < STOP_ECHO_EVENTS; k++)
        u_tdc.add_directed(s, c, int'(cfg.gate) + STOP_ECHO_BIN + 2 * c, 1 + k);
      end else if (scenario == STOP_FULL) begin
        for (int k = 0; k < STOP_RUN_EVENTS; k++) begin
          int bin, ts;
          bin = (k < STOP_FILL) ? 24 + 4 * c + 2 * k : tail + STOP_TAIL_STEP * (k - STOP_FILL);
          ts  = int'(cfg.gate) + bin;
          u_tdc.add_directed(s, c, ts, STOP_SLOT0 + k - ts / 100);
        end
      end
    end
  if (scenario == STOP_FULL) begin
    drops_free = 0;
    unsure_on  = 1;
    drops_min  = 0;
  end
endtask

// Memory that answers every burst a fixed time after its last beat
task automatic stop_setup(input int scenario);
  mdt_cfg_t cfg;
  cfg = stop_cfg(scenario);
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
  u_apb.wr(MDT_ADDR_IRQ_ENABLE, 32'h1 << MDT_IRQ_FRAME_DONE);
endtask

// Waits for a fire count
task automatic stop_wait_fires(input int count, input string what);
  int waited;
  waited = 0;
  while (meet_fires < count) begin
    @(negedge clk);
    waited++;
    if (waited > 100000) dv_fail($sformatf("no %s in 100,000 cycles", what));
  end
endtask

// Scout: RUN, frames A and B whole, then STOP
task automatic stop_scout(input int scenario);
  int first;
  first = meet_fires;
  start_run();
  stop_wait_fires(first + 2 * STOP_SHOTS, "fire of frame B in the scout");
  stop_gap = meet_fire_edge[first+STOP_SHOTS] - meet_fire_edge[first+STOP_SHOTS-1];
  u_apb.wr(MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP);
  stop_and_drain();
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
  foreach (frame_first[f])
    if (frame_first[f] == first + STOP_SHOTS && frame_stall_of.exists(f))
      stop_held = (frame_stall_of[f] != 0);
  $display("STOP-SCOUT %s: first fire of frame B %0d edges after the last fire of frame A, held %0d",
           stop_name(scenario), stop_gap, stop_held);
  if (stop_held != (scenario == STOP_BUSY))
    dv_fail($sformatf("frame B held %0d with %s", stop_held, stop_name(scenario)));
endtask

// One point: STOP at edge `offset` from the first fire of frame B
task automatic stop_point(input int scenario, input int offset);
  int first, last, due, op, fires, waited, frames_before, next_before, ticket, run_edge;
  bit runs, err;
  logic [31:0] v, status;
  string where;
  first         = meet_fires;
  frames_before = frames_checked;
  next_before   = next_frame;
  runs          = (offset >= STOP_RUNS_FROM);
  where         = $sformatf("STOP %0d edges from the first fire of frame B, %s", offset,
                            stop_name(scenario));
  ticket = meet_transfers;
  start_run();
  run_edge = meet_access[ticket];
  stop_wait_fires(first + STOP_SHOTS, "last fire of frame A");
  if (meet_fire_edge[first] < run_edge + RUN_FIRST_FIRE)
    dv_fail_late($sformatf("%s: first fire of the run on edge %0d, RUN on %0d", where,
                           meet_fire_edge[first], run_edge));
  last = meet_fire_edge[first+STOP_SHOTS-1];
  due  = last + stop_gap;
  meet_transfer_at(due + offset, 1, MDT_ADDR_CMD, 32'h1 << MDT_CMD_STOP, v, err, op);
  if (op < 0 || err) dv_fail($sformatf("%s: access not made", where));
  u_apb.rd(MDT_ADDR_STATUS, status);
  if (status[MDT_STATUS_RUNNING] || !status[MDT_STATUS_BUSY])
    dv_fail_late($sformatf("%s: STATUS %08h after the STOP, BUSY alone expected", where, status));

  // Frame A done: BUSY stays only for a running frame B
  waited = 0;
  while (irq !== 1'b1) begin
    @(negedge clk);
    waited++;
    if (waited > 50000) dv_fail($sformatf("%s: no FRAME_DONE of frame A", where));
  end
  repeat (16) @(negedge clk);
  u_apb.rd(MDT_ADDR_STATUS, status);
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h1 << MDT_IRQ_FRAME_DONE);
  if (runs && (meet_fires <= first + STOP_SHOTS ||
               meet_fire_edge[first+STOP_SHOTS] != due))
    dv_fail_late($sformatf("%s: first fire of frame B not on the scouted edge", where));
  if (status[MDT_STATUS_RUNNING] || status[MDT_STATUS_BUSY] != runs)
    dv_fail_late($sformatf("%s: STATUS %08h after FRAME_DONE of frame A, BUSY %0d expected", where,
                           status, runs));
  if (!runs && (status[MDT_STATUS_BUF0_LSB+:3] != MDT_BUF_FREE ||
                status[MDT_STATUS_BUF1_LSB+:3] != MDT_BUF_FREE))
    dv_fail_late($sformatf("%s: STATUS %08h, a buffer not free after frame A", where, status));

  // a cancelled frame that was held has still counted in STAT_STALL
  if (!runs && stop_held) stall_frames++;
  stop_and_drain();
  fires = meet_fires - first;
  u_apb.rd(MDT_ADDR_IRQ_STATUS, v);
  $display("STOP-POINT %s: %0d fires, %0d frame records, frame numbers %0d to %0d, STATUS %08h, IRQ_STATUS %02h",
           where, fires, frames_checked - frames_before, next_before, next_frame - 1, status, v);
  if (fires != (runs ? 2 : 1) * STOP_SHOTS)
    dv_fail_late($sformatf("%s: %0d fires, %0d expected", where, fires,
                           (runs ? 2 : 1) * STOP_SHOTS));
  if (frames_checked - frames_before != (runs ? 2 : 1))
    dv_fail_late($sformatf("%s: %0d frame records, %0d expected", where,
                           frames_checked - frames_before, runs ? 2 : 1));
  if (v[MDT_IRQ_FRAME_DONE] != runs)
    dv_fail_late($sformatf("%s: FRAME_DONE %0d after frame A, %0d expected", where,
                           v[MDT_IRQ_FRAME_DONE], runs));
  u_apb.wr(MDT_ADDR_IRQ_STATUS, 32'h3F);
  final_checks(frames_checked);
endtask

task automatic case_stop_window(input int scenario);
  stop_setup(scenario);
  stop_scout(scenario);
  for (int offset = STOP_RUNS_FROM - STOP_SPAN; offset <= STOP_RUNS_FROM + STOP_SPAN; offset++)
    stop_point(scenario, offset);
endtask

// ============================================================================
// Dispatch
// ============================================================================
function automatic bit port_case_known(input string name);
  return name inside {"ports_stop_empty", "ports_stop_full", "ports_stop_busy", "ports_clr_drop",
                      "ports_clr_steady", "ports_clr_frames", "ports_clr_tmo", "ports_clr_stall",
                      "ports_clr_rdrop", "ports_clr_sat", "ports_tpl_withdrawn",
                      "ports_tpl_started", "ports_no_tpl", "ports_lock_discard", "ports_lfsr",
                      "ports_stall_cancel"} || reset_port_case_known(name);
endfunction

task automatic port_case_run(input string name);
  case (name)
    "ports_stop_empty": case_stop_window(STOP_EMPTY);
    "ports_stop_full": case_stop_window(STOP_FULL);
    "ports_stop_busy": case_stop_window(STOP_BUSY);
    "ports_clr_drop": case_clr_drop();
    "ports_clr_steady": case_clr_steady();
    "ports_clr_frames": case_clr_frames();
    "ports_clr_tmo": case_clr_tmo();
    "ports_clr_stall": case_clr_stall();
    "ports_clr_rdrop": case_clr_rdrop();
    "ports_clr_sat": case_clr_sat();
    "ports_tpl_withdrawn": case_tpl_withdrawn();
    "ports_tpl_started": case_tpl_started();
    "ports_no_tpl": case_no_tpl();
    "ports_lock_discard": case_lock_discard();
    "ports_lfsr": case_lfsr();
    "ports_stall_cancel": case_stall_cancel();
    default:
    if (reset_port_case_known(name)) reset_port_case_run(name);
    else dv_fail({"no port case ", name});
  endcase
endtask
