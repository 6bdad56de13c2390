// ============================================================================
// mdt_tdc_bfm.sv : photon and TDC model for every channel
// ============================================================================

module mdt_tdc_bfm (
    clk,
    shot_go,
    shot_cycle,
    shot_dither,
    shot_id,
    tdc_valid,
    tdc_time,
    tdc_last
);

  import mdt_dv_pkg::*;

  parameter NC = 16;
  parameter MAX_ECHOES = 4;
  parameter MAX_CHIPS = 256;

  input wire clk;
  input wire shot_go;
  input wire [31:0] shot_cycle;
  input wire [7:0] shot_dither;
  input wire [15:0] shot_id;
  output logic [NC-1:0] tdc_valid;
  output logic [NC*16-1:0] tdc_time;
  output logic [NC-1:0] tdc_last;

  // ==========================================================================
  // Settings, written by the testbench
  // ==========================================================================
  int              lat_max = 16;
  int              lat_min = 1;
  int              range_lsb = 65535;
  int              dead_lsb = 0;
  bit              rate_limit = 1;
  int              last_mode = 0;
  logic   [NC-1:0] silent = '0;
  logic   [NC-1:0] dark = '0;
  bit              directed = 0;
  bit              dark_all = 0;

  real             ambient             [       NC];
  real             echo_mean           [       NC] [MAX_ECHOES];
  int              echo_pos            [       NC] [MAX_ECHOES];
  real             echo_sigma          [       NC] [MAX_ECHOES];

  // emitted pulse train, one chip of code_chip_lsb per entry
  int              code_len = 1;
  int              code_chip_lsb = 8;
  bit              code_chip           [MAX_CHIPS];

  real             foreign_prob = 0.0;
  real             foreign_mean = 0.0;
  real             foreign_sigma = 4.0;
  int              foreign_pos = -1;
  logic   [NC-1:0] foreign_mask = '1;

  // dark shots (no photon at all, shot ID modulo the count at or above the
  // phase) and a late photon near the range end (last ID modulo the count);
  // a count of 0 disables
  int              dark_shot_mod = 0;
  int              dark_shot_phase = 0;
  int              late_shot_mod = 0;
  int              late_ts = 65500;

  mdt_rng          rng = new();

  // ==========================================================================
  // Directed photons, keyed by shot ID
  // ==========================================================================
  typedef struct {
    int shot;
    int chan;
    int ts;
    int lat;
  } dir_item_t;

  dir_item_t dir_q[$];

  task automatic add_directed(input int shot, input int chan, input int ts, input int lat);
    dir_item_t item;
    item.shot = shot;
    item.chan = chan;
    item.ts   = ts;
    item.lat  = lat;
    dir_q.push_back(item);
  endtask

  task automatic clear_directed();
    dir_q.delete();
  endtask

  task automatic clear_photons();
    for (int c = 0; c < NC; c++) begin
      ambient[c] = 0.0;
      for (int e = 0; e < MAX_ECHOES; e++) begin
        echo_mean[c][e]  = 0.0;
        echo_pos[c][e]   = 0;
        echo_sigma[c][e] = 2.0;
      end
    end
    code_len     = 1;
    code_chip[0] = 1'b1;
    foreign_prob = 0.0;
  endtask

  initial begin
    clear_photons();
  end

  // ==========================================================================
  // Records kept for the reference model and the stimulus file
  // ==========================================================================
  mdt_evt_t  driven_q    [ $];
  mdt_shot_t shots_q     [ $];
  int        stim_fd = 0;
  int        driven      [NC];
  int        lost        [NC];
  int        aborted     [NC];
  int        cycle = 0;

  task automatic open_stim(input string path);
    stim_fd = $fopen(path, "w");
    if (stim_fd == 0) dv_fail($sformatf("cannot open stimulus file %s", path));
  endtask

  task automatic stim_note(input string line);
    if (stim_fd != 0) $fdisplay(stim_fd, "%s", line);
  endtask

  task automatic close_stim();
    if (stim_fd != 0) $fclose(stim_fd);
    stim_fd = 0;
  endtask

  // ==========================================================================
  // Shot generation
  // ==========================================================================
  mdt_evt_t sched  [NC] [$];
  longint   tat    [NC];
  int       shot_of[NC];

  function automatic int_q_t photons_random(int chan, int id);
    int times[$];
    int n, t, chips_on, spread;
    real jitter, chance;
    if (late_shot_mod > 0 && id % late_shot_mod == late_shot_mod - 1) times.push_back(late_ts);
    if (dark_all || dark[chan]) return times;
    if (dark_shot_mod > 0 && id % dark_shot_mod >= dark_shot_phase) return times;

    n = rng.poisson(ambient[chan]);
    for (int i = 0; i < n; i++) begin
      t = rng.below(range_lsb + 1);
      times.push_back(t);
    end

    chips_on = 0;
    for (int k = 0; k < code_len; k++) chips_on += code_chip[k];
    for (int e = 0; e < MAX_ECHOES; e++) begin
      if (echo_mean[chan][e] <= 0.0 || chips_on == 0) continue;
      for (int k = 0; k < code_len; k++) begin
        if (!code_chip[k]) continue;
        n = rng.poisson(echo_mean[chan][e] / chips_on);
        for (int i = 0; i < n; i++) begin
          spread = rng.below(code_chip_lsb);
          jitter = rng.gauss();
          t = echo_pos[chan][e] + k * code_chip_lsb + spread +
              int'($floor(echo_sigma[chan][e] * jitter + 0.5));
          if (t >= 0 && t <= range_lsb) times.push_back(t);
        end
      end
    end

    chance = rng.uniform();
    if (foreign_mask[chan] && foreign_prob > 0.0 && chance < foreign_prob) begin
      int pos;
      pos = rng.below(range_lsb + 1);
      if (foreign_pos >= 0) pos = foreign_pos;
      n = rng.poisson(foreign_mean);
      for (int i = 0; i < n; i++) begin
        jitter = rng.gauss();
        t = pos + int'($floor(foreign_sigma * jitter + 0.5));
        if (t >= 0 && t <= range_lsb) times.push_back(t);
      end
    end
    return times;
  endfunction

  task automatic start_shot(input int fire, input int dither, input int id);
    mdt_shot_t shot;
    shot.id     = id[15:0];
    shot.dither = dither[7:0];
    shot.cycle  = fire;
    shots_q.push_back(shot);
    stim_note($sformatf("SHOT %0d %0d %0d", id, fire, dither));

    for (int c = 0; c < NC; c++) begin
      int times[$];
      int lats [$];
      int prev, photon, at, kept_last, coin;
      mdt_evt_t ev;

      // A fire with events of the previous shot still queued drops them.
      // The laser model flags this for enabled channels.
      aborted[c] += sched[c].size();
      sched[c].delete();
      shot_of[c] = id;
      if (silent[c]) continue;

      // directed photons sort by timestamp, then by their own latency
      if (directed) begin
        int keys[$];
        foreach (dir_q[i]) begin
          if (dir_q[i].shot == id && dir_q[i].chan == c)
            keys.push_back(dir_q[i].ts * 4096 + dir_q[i].lat);
        end
        keys.sort();
        foreach (keys[i]) begin
          times.push_back(keys[i] >> 12);
          lats.push_back(keys[i] & 4095);
        end
      end else begin
        times = photons_random(c, id);
        times.sort();
      end

      // dead time after each detected photon (random photons only)
      if (!directed) begin
        int kept[$];
        kept_last = -1;
        foreach (times[i]) begin
          if (kept_last < 0 || times[i] >= kept_last + dead_lsb || dead_lsb == 0) begin
            kept.push_back(times[i]);
            kept_last = times[i];
          end
        end
        times = kept;
      end

      // report cycles: after the photon, within lat_max, one per cycle
      prev = fire;
      foreach (times[i]) begin
        int earliest, deadline, lat_pick;
        photon = fire + (8 * dither + times[i]) / 100;
        if (directed) begin
          earliest = photon + lats[i];
        end else begin
          lat_pick = rng.below(3);
          earliest = photon + lat_min + lat_pick;
        end
        deadline = photon + lat_max;
        at = (earliest > prev + 1) ? earliest : prev + 1;
        if (rate_limit && !directed) begin
          // GCRA: one event per 4 cycles on average, bursts of 4
          if (longint'(at) < tat[c] - 11) at = int'(tat[c] - 11);
        end
        if (at > deadline) begin
          if (directed)
            dv_fail($sformatf(
                    "directed photon ch%0d shot %0d ts %0d cannot be reported", c, id, times[i]));
          lost[c]++;
          continue;
        end
        if (rate_limit && !directed) tat[c] = ((longint'(at) > tat[c]) ? longint'(at) : tat[c]) + 4;
        ev.valid = 1'b1;
        ev.last  = 1'b0;
        ev.chan  = c[3:0];
        ev.shot  = id[15:0];
        ev.ts    = times[i][15:0];
        ev.cycle = at;
        ev.rel   = at - fire;
        sched[c].push_back(ev);
        prev = at;
      end

      // exactly one last-of-shot, with the last event or alone
      coin = rng.below(2);
      if (sched[c].size() > 0 && (last_mode == 2 || (last_mode == 0 && coin == 1))) begin
        sched[c][sched[c].size()-1].last = 1'b1;
      end else begin
        at = fire + (8 * dither + range_lsb) / 100 + lat_min;
        if (at <= prev) at = prev + 1;
        ev.valid = 1'b0;
        ev.last  = 1'b1;
        ev.chan  = c[3:0];
        ev.shot  = id[15:0];
        ev.ts    = 16'd0;
        ev.cycle = at;
        ev.rel   = at - fire;
        sched[c].push_back(ev);
      end
    end
  endtask

  // ==========================================================================
  // Drive on the falling edge, for the DUT to sample at the next rising one
  // ==========================================================================
  initial begin
    tdc_valid = '0;
    tdc_time  = '0;
    tdc_last  = '0;
    for (int c = 0; c < NC; c++) begin
      driven[c]  = 0;
      lost[c]    = 0;
      aborted[c] = 0;
      tat[c]     = 0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (shot_go) start_shot(int'(shot_cycle), int'(shot_dither), int'(shot_id));
    for (int c = 0; c < NC; c++) begin
      tdc_valid[c]       = 1'b0;
      tdc_last[c]        = 1'b0;
      tdc_time[c*16+:16] = 16'h0;
      if (sched[c].size() > 0) begin
        if (int'(sched[c][0].cycle) < cycle + 1) dv_fail($sformatf("tdc bfm ch%0d fell behind", c));
        if (int'(sched[c][0].cycle) == cycle + 1) begin
          mdt_evt_t ev;
          ev                 = sched[c].pop_front();
          tdc_valid[c]       = ev.valid;
          tdc_last[c]        = ev.last;
          tdc_time[c*16+:16] = ev.valid ? ev.ts : 16'h0;
          driven_q.push_back(ev);
          if (ev.valid) begin
            driven[c]++;
            stim_note($sformatf("EV %0d %0d %0d %0d %0d", ev.cycle, c, ev.shot, ev.ts, ev.last));
          end else begin
            stim_note($sformatf("LAST %0d %0d %0d", ev.cycle, c, ev.shot));
          end
        end
      end
    end
  end

  function automatic bit idle();
    for (int c = 0; c < NC; c++) if (sched[c].size() > 0) return 0;
    return 1;
  endfunction

endmodule
