// ============================================================================
// tb_mdt_pil.sv : mdt_pil unit testbench with Coates model
// ============================================================================

`timescale 1ns / 1ps

module tb_mdt_pil;

  `include "mdt_defs.vh"

  localparam int LATENCY = 16;
  localparam int INFO_LIMIT = 64;
  localparam int SEGMENTS = 16;
  localparam real ERROR_LIMIT = 2.0;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  always #6.25 clk = ~clk;

  logic                    lane_valid = 1'b0;
  logic [   MDT_PIL_W-1:0] lane_data = '0;
  logic [    MDT_SB_W-1:0] lane_sb = '0;
  logic [   MDT_CNT_W-1:0] lane_early = '0;
  logic [ MDT_JINFO_W-1:0] lane_info = '0;
  logic [2*MDT_SNAP_W-1:0] sch_snap = '0;
  wire                     pil_valid;
  wire  [   MDT_PIL_W-1:0] pil_data;
  wire  [    MDT_SB_W-1:0] pil_sb;
  wire  [    MDT_XS_W-1:0] pil_scale;
  wire                     pil_info_valid;
  wire  [ MDT_PINFO_W-1:0] pil_info;

  mdt_pil dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_valid    (lane_valid),
      .lane_data     (lane_data),
      .lane_sb       (lane_sb),
      .lane_early    (lane_early),
      .lane_info     (lane_info),
      .sch_snap      (sch_snap),
      .pil_valid     (pil_valid),
      .pil_data      (pil_data),
      .pil_sb        (pil_sb),
      .pil_scale     (pil_scale),
      .pil_info_valid(pil_info_valid),
      .pil_info      (pil_info)
  );

  // --------------------------------------------------------------------------
  // Failure, cycle count and watchdog
  // --------------------------------------------------------------------------
  int cycle = 0;
  int watchdog = 2000000;

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  // No output of any kind while quiet is set, in reset as well
  bit quiet = 1'b0;

  always @(posedge clk)
    if (quiet && (pil_valid || pil_info_valid)) fail("output during or after reset");

  // --------------------------------------------------------------------------
  // Model tables, regenerated from the arithmetic specification
  // --------------------------------------------------------------------------
  longint tab_r[0:128];
  longint tab_g[0:128];
  longint tab_k[ 0:11];

  function automatic void build_tables();
    for (int i = 0; i <= 128; i++) begin
      tab_r[i] = ((longint'(1) << 28) + 128 + i) / (2 * (128 + i));
      tab_g[i] = longint'($floor((2.0 ** 22) * $ln(1.0 + i / 128.0) + 0.5));
    end
    for (int k = 0; k < 12; k++) tab_k[k] = longint'($floor((2.0 ** 22) * k * $ln(2.0) + 0.5));
  endfunction

  function automatic int msb(input longint value);
    int result = 0;
    for (int b = 0; b < 63; b++) if (value[b]) result = b;
    return result;
  endfunction

  // bit-exact corrected count of a live bin
  function automatic longint coates_model(input int h, input int e, input int shots);
    int ke, me, i, f, p, kz, j, t;
    longint rw, prod, y, z, zn, lnv, cr, c;
    ke = msb(e);
    me = (e << (11 - ke)) & 'h7FF;
    i = me >> 4;
    f = me & 15;
    rw = 16 * tab_r[i] - (tab_r[i] - tab_r[i+1]) * f;
    prod = h * rw;
    y = prod >> ke;
    z = y + (longint'(1) << 24);
    p = msb(z);
    kz = p - 24;
    zn = (z << (35 - p)) & ((longint'(1) << 36) - 1);
    j = int'((zn >> 28) & 127);
    t = int'((zn >> 14) & 'h3FFF);
    lnv = tab_k[kz] + tab_g[j] + (((tab_g[j+1] - tab_g[j]) * t) >> 14);
    cr = shots * lnv;
    c = (cr + (1 << 17)) >> 18;
    return c;
  endfunction

  // --------------------------------------------------------------------------
  // Scaling bounds of a job, from the Interface Specification section 9.1
  // --------------------------------------------------------------------------
  localparam longint FULL = 65535;
  localparam longint LIM = 130816;
  localparam longint LN2_Q16 = 45427;
  localparam longint SUM_MAX = (longint'(1) << 28) - 1;

  function automatic void lg_split(input longint x, output int p, output int m);
    p = 0;
    for (int b = 0; b < 40; b++) if (x >= (longint'(1) << b)) p = b;
    if (p <= 8) m = int'(x * (longint'(1) << (8 - p)) - 256);
    else m = int'(x / (longint'(1) << (p - 8)) - 256);
  endfunction

  // lower bound of 256 log2 x, x >= 1
  function automatic longint lgd(input longint x);
    int p, m;
    lg_split(x, p, m);
    return 256 * p + longint'($floor(256.0 * $ln(1.0 + m / 256.0) / $ln(2.0)));
  endfunction

  // upper bound of 256 log2 x, lgu(0) = 0
  function automatic longint lgu(input longint x);
    int p, m;
    if (x == 0) return 0;
    lg_split(x, p, m);
    return 256 * p + longint'($ceil(256.0 * $ln(1.0 + (m + 1) / 256.0) / $ln(2.0)));
  endfunction

  function automatic logic [MDT_XS_W-1:0] pack_scale(input longint sum, input longint max,
                                                     input int shift);
    logic [MDT_XS_W-1:0] v = '0;
    v[27:0]  = sum[27:0];
    v[44:28] = max[16:0];
    v[49:45] = shift[4:0];
    return v;
  endfunction

  // D1 below zero (more early shots than shots) counts as no armed shot
  function automatic longint first_photon_sum(input longint shots, input longint early,
                                              input longint accepted, input longint bin_count);
    longint d1, d2, d2_floor, span, sum;
    d1 = shots - early;
    if (d1 < 0) d1 = 0;
    d2 = d1 - accepted;
    if (d2 < 0) d2 = 0;
    d2_floor = (d2 < 1) ? 1 : d2;
    span = lgu(d1) - lgd(d2_floor);
    sum = ((16 * shots * span * LN2_Q16) >> 24) + 1 + 2 * bin_count;
    if (d2 == 0) sum += FULL;
    return sum;
  endfunction

  function automatic logic [MDT_XS_W-1:0] scale_model(
      input logic [1:0] job, input bit fp, input longint shots, input longint early,
      input longint accepted, input longint bin_count, input longint tmax, input longint tsum);
    int shift;
    longint sum;
    if (job == MDT_JOB_DATA && fp)
      return pack_scale(first_photon_sum(shots, early, accepted, bin_count), FULL, 0);
    if (job == MDT_JOB_DATA) return pack_scale(16 * accepted, FULL, 0);
    if (job != MDT_JOB_TPL) return '0;
    shift = 0;
    if (tmax != 0) for (int k = 0; k <= 17; k++) if ((tmax << k) <= LIM) shift = k;
    sum = tsum << shift;
    if (sum > SUM_MAX) sum = SUM_MAX;
    return pack_scale(sum, tmax << shift, shift);
  endfunction

  function automatic logic [MDT_JINFO_W-1:0] data_info(input longint accepted);
    return MDT_JINFO_W'(accepted);
  endfunction

  function automatic logic [MDT_JINFO_W-1:0] template_info(input longint tmax, input longint tsum);
    logic [MDT_JINFO_W-1:0] v;
    v[15:0]  = tmax[15:0];
    v[39:16] = tsum[23:0];
    return v;
  endfunction

  function automatic real coates_float(input int h, input int d, input int shots);
    real c;
    c = -16.0 * shots * $ln(1.0 - real'(h) / real'(d));
    return (c > 65535.0) ? 65535.0 : c;
  endfunction

  // --------------------------------------------------------------------------
  // Snapshot slots
  // --------------------------------------------------------------------------
  // A slot must not change under samples still in the unit, as in the lane,
  // where a slot holds until its frame has left.
  task automatic set_slot(input int slot, input int size, input bit first_photon, input int shots);
    int base;
    logic [MDT_SNAP_W-1:0] value;
    base = slot * MDT_SNAP_W;
    value = sch_snap[base+:MDT_SNAP_W];
    value[MDT_CFG_SIZE_LSB+:MDT_SIZE_W] = size[1:0];
    value[MDT_CFG_MODE_LSB+:MDT_MODE_W] = {1'b0, first_photon, 1'b0};
    value[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W] = shots[11:0];
    if (value != sch_snap[base+:MDT_SNAP_W]) begin
      while (exp_out.size() != 0 || exp_info.size() != 0) @(posedge clk);
      sch_snap[base+:MDT_SNAP_W] = value;
    end
  endtask

  // --------------------------------------------------------------------------
  // Expected stream and summaries
  // --------------------------------------------------------------------------
  typedef struct {
    int data;
    logic [MDT_SB_W-1:0] sb;
    int in_cycle;
    bit measure;
    real reference;
    int h;
    int d;
    int shots;
    logic [MDT_XS_W-1:0] scale;
    bit first_photon;
  } out_t;

  typedef struct {
    logic [MDT_PINFO_W-1:0] info;
    int last_cycle;
  } info_t;

  out_t exp_out[$];
  info_t exp_info[$];

  real worst_error = 0.0;
  int worst_h = 0, worst_d = 0, worst_s = 0;
  longint measured = 0;
  int info_seen = 0;
  int scales_seen = 0;
  int bounds_seen = 0;
  int fp_bounds_seen = 0;
  longint bound_slack_min = -1;
  real bound_ratio_max = 0.0;
  longint acc_extra = 0;
  int worst_info_delay = 0;
  bit check_bitexact = 1'b1;

  // --------------------------------------------------------------------------
  // Channel model
  // --------------------------------------------------------------------------
  int m_out[$];
  bit m_live[$];
  int m_e[$];
  bit m_sat[$];
  logic [MDT_PINFO_W-1:0] m_info;

  function automatic void model_channel(input int h[$], input int size, input bit fp,
                                        input int shots, input int early, input int chan,
                                        input bit snap);
    int n, seg_len;
    longint d;
    bit dead_run = 0;
    bit clamp_seen = 0, dead_seen = 0, hsat = 0;
    int clamp_bin = 0, first_dead = 0;
    longint sums[$];
    longint seg_sum = 0;
    bit seg_excl = 0;
    int dseg[SEGMENTS];
    longint median;
    n = h.size();
    seg_len = n / SEGMENTS;
    d = shots - early;
    m_out.delete();
    m_live.delete();
    m_e.delete();
    m_sat.delete();
    for (int b = 0; b < n; b++) begin
      longint e, raw;
      int c;
      bit live, clamp, dead, sat;
      e = d - h[b];
      c = 0;
      live = 0;
      clamp = 0;
      dead = 0;
      sat = 0;
      if (h[b] == 4095) hsat = 1;
      if (!fp) begin
        c = h[b] << 4;
      end else if (dead_run) begin
        dead = 1;
      end else if (h[b] > 0 && e <= 0) begin
        clamp = 1;
        dead_run = 1;
        c = 65535;
      end else if (h[b] == 0 && d <= 0) begin
        dead = 1;
        dead_run = 1;
      end else begin
        live = 1;
        raw = coates_model(h[b], int'(e), shots);
        sat = raw > 65535;
        c = sat ? 65535 : int'(raw);
      end
      m_out.push_back(c);
      m_live.push_back(live);
      m_e.push_back(int'(d));
      m_sat.push_back(sat);
      if (live) d = e;
      if (clamp && !clamp_seen) clamp_bin = b;
      if (dead && !dead_seen) first_dead = b;
      clamp_seen |= clamp;
      dead_seen |= dead;
      if (b % seg_len == 0) begin
        seg_sum  = 0;
        seg_excl = 0;
      end
      seg_sum += c;
      seg_excl |= clamp | dead;
      if (b % seg_len == seg_len - 1) begin
        dseg[b/seg_len] = !fp ? shots : live ? int'(e) : 0;
        if (!seg_excl) sums.push_back(seg_sum);
      end
    end
    sums.sort();
    m_info = '0;
    m_info[MDT_PINFO_CHAN_LSB+:MDT_CHAN_W] = chan[3:0];
    m_info[MDT_PINFO_SNAP] = snap;
    m_info[MDT_PINFO_DEAD] = dead_seen;
    m_info[MDT_PINFO_DEAD_LSB+:MDT_BIN_W] = first_dead[10:0];
    m_info[MDT_PINFO_CLAMP] = clamp_seen;
    m_info[MDT_PINFO_CLAMP_LSB+:MDT_BIN_W] = clamp_bin[10:0];
    m_info[MDT_PINFO_HSAT] = hsat;
    for (int s = 0; s < SEGMENTS; s++)
    m_info[MDT_PINFO_DSEG_LSB+s*MDT_SHOTS_W+:MDT_SHOTS_W] = dseg[s][11:0];
    if (sums.size() == 0) begin
      m_info[MDT_PINFO_NOBG] = 1'b1;
    end else begin
      median = sums[(sums.size()-1)/2];
      m_info[MDT_PINFO_BG_LSB+:MDT_BG_W] = 20'(median >> size);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  int gap_percent = 0;
  int last_in_cycle = 0;
  bit in_asat = 1'b0;
  bit drive_stop = 1'b0;

  function automatic logic [MDT_SB_W-1:0] make_sb(input bit first, input bit last, input int chan,
                                                  input logic [1:0] job, input bit snap,
                                                  input bit asat);
    logic [MDT_SB_W-1:0] sb = '0;
    sb[MDT_SB_FIRST] = first;
    sb[MDT_SB_LAST] = last;
    sb[MDT_SB_CHAN_LSB+:MDT_CHAN_W] = chan[3:0];
    sb[MDT_SB_JOB_LSB+:2] = job;
    sb[MDT_SB_SNAP] = snap;
    sb[MDT_SB_ASAT] = asat;
    return sb;
  endfunction

  // inputs change on the falling edge, so the DUT sees them at the next rising edge
  task automatic drive_sample(input int data, input logic [MDT_SB_W-1:0] sb, input int early,
                              input logic [MDT_JINFO_W-1:0] info, input out_t expected);
    // a reset in the middle of a job ends the job at the driver
    if (drive_stop) return;
    while (gap_percent > 0 && $urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
      lane_valid = 1'b0;
      lane_data  = 16'($urandom);
      lane_sb    = 10'($urandom);
      lane_early = 12'($urandom);
      lane_info  = {$urandom, $urandom};
    end
    @(negedge clk);
    if (drive_stop) return;
    lane_valid = 1'b1;
    lane_data  = data[15:0];
    lane_sb    = sb;
    lane_early = sb[MDT_SB_FIRST] ? early[11:0] : 12'($urandom);
    lane_info  = sb[MDT_SB_FIRST] ? info : {$urandom, $urandom};
    expected.sb = sb | expected.sb;
    expected.in_cycle = cycle;
    last_in_cycle = cycle;
    exp_out.push_back(expected);
    @(posedge clk);
    #1 lane_valid = 1'b0;
  endtask

  // data job: one channel, the model decides the expected stream and summary
  task automatic send_channel(input int h[$], input int slot, input int chan, input int early);
    int base, size, shots, n;
    bit fp;
    longint accepted;
    logic [MDT_XS_W-1:0] scale;
    info_t expected_info;
    base = slot * MDT_SNAP_W;
    size = sch_snap[base+MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
    fp = sch_snap[base+MDT_CFG_MODE_LSB+MDT_MODE_FIRST];
    shots = sch_snap[base+MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
    n = h.size();
    model_channel(h, size, fp, shots, early, chan, slot[0]);
    accepted = acc_extra;
    foreach (h[b]) accepted += h[b];
    if (accepted > (longint'(1) << 23) - 1) accepted = (longint'(1) << 23) - 1;
    scale = scale_model(MDT_JOB_DATA, fp, shots, early, accepted, n, 0, 0);
    for (int b = 0; b < n; b++) begin
      out_t x;
      x.data = m_out[b];
      x.sb = '0;
      x.sb[MDT_SB_ASAT] = m_sat[b];
      x.measure = fp && m_live[b] && h[b] > 0;
      x.h = h[b];
      x.d = m_e[b];
      x.shots = shots;
      x.reference = x.measure ? coates_float(h[b], m_e[b], shots) : 0.0;
      x.scale = scale;
      x.first_photon = fp;
      drive_sample(h[b], make_sb(b == 0, b == n - 1, chan, MDT_JOB_DATA, slot[0], in_asat), early,
                   data_info(accepted), x);
    end
    expected_info.info = m_info;
    expected_info.last_cycle = last_in_cycle;
    if (!drive_stop) exp_info.push_back(expected_info);
  endtask

  // template or flush job: passes unchanged
  int tpl_values[$];

  task automatic send_pass(input logic [1:0] job, input int n, input int slot);
    longint tmax, tsum;
    logic [MDT_JINFO_W-1:0] info;
    tpl_values.delete();
    tmax = 0;
    tsum = 0;
    for (int b = 0; b < n; b++) begin
      int value, magnitude;
      value = (job == MDT_JOB_TPL && b < 256) ? int'($urandom) & 'hFFFF : 0;
      magnitude = (value >= 32768) ? 65536 - value : value;
      if (magnitude > tmax) tmax = magnitude;
      tsum += magnitude;
      tpl_values.push_back(value);
    end
    info = (job == MDT_JOB_TPL) ? template_info(tmax, tsum) : {$urandom, $urandom};
    send_values(job, slot, info, scale_model(job, 0, 0, 0, 0, 0, tmax, tsum));
  endtask

  // the samples of tpl_values as one template or flush job
  task automatic send_values(input logic [1:0] job, input int slot,
                             input logic [MDT_JINFO_W-1:0] info, input logic [MDT_XS_W-1:0] scale);
    int n;
    n = tpl_values.size();
    for (int b = 0; b < n; b++) begin
      out_t x;
      x.data = tpl_values[b];
      x.sb = '0;
      x.measure = 0;
      x.scale = scale;
      x.first_photon = 0;
      drive_sample(tpl_values[b], make_sb(b == 0, b == n - 1, 0, job, slot[0], in_asat), 0, info,
                   x);
    end
  endtask

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  longint job_sum = 0;
  longint job_bound = 0;
  bit job_fp = 0;

  always @(posedge clk) begin
    if (!rst_n) job_sum <= 0;
    if (rst_n && pil_valid) begin
      out_t x;
      if (exp_out.size() == 0) fail("output sample with none expected");
      x = exp_out.pop_front();
      if (cycle - x.in_cycle != LATENCY)
        fail($sformatf("latency %0d, expected %0d", cycle - x.in_cycle, LATENCY));
      if (pil_sb !== x.sb) fail($sformatf("side-band %h, expected %h", pil_sb, x.sb));
      if (pil_sb[MDT_SB_FIRST]) begin
        if (pil_scale !== x.scale)
          fail($sformatf(
               "pil_scale S %0d M %0d e %0d, model S %0d M %0d e %0d (job %0d)",
               pil_scale[27:0],
               pil_scale[44:28],
               pil_scale[49:45],
               x.scale[27:0],
               x.scale[44:28],
               x.scale[49:45],
               pil_sb[MDT_SB_JOB_LSB+:2]
               ));
        scales_seen++;
        job_bound = x.scale[27:0];
        job_fp = x.first_photon;
      end
      // S bounds the sum of the outputs of a data job
      if (pil_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA) begin
        longint sum;
        sum = (pil_sb[MDT_SB_FIRST] ? 0 : job_sum) + pil_data;
        job_sum <= sum;
        if (pil_sb[MDT_SB_LAST]) begin
          bounds_seen++;
          if (sum > job_bound)
            fail($sformatf(
                 "output sum %0d of channel %0d exceeds the bound S %0d",
                 sum,
                 pil_sb[MDT_SB_CHAN_LSB+:MDT_CHAN_W],
                 job_bound
                 ));
          if (job_fp) begin
            fp_bounds_seen++;
            if (bound_slack_min < 0 || job_bound - sum < bound_slack_min)
              bound_slack_min = job_bound - sum;
            if (real'(sum) / real'(job_bound) > bound_ratio_max)
              bound_ratio_max = real'(sum) / real'(job_bound);
          end
        end
      end
      if (x.measure) begin
        real err;
        err = real'(pil_data) - x.reference;
        if (err < 0.0) err = -err;
        measured++;
        if (err > worst_error) begin
          worst_error = err;
          worst_h = x.h;
          worst_d = x.d;
          worst_s = x.shots;
        end
        if (err > ERROR_LIMIT)
          fail($sformatf(
               "h %0d D %0d S %0d: %0d against %f, %f LSB",
               x.h,
               x.d,
               x.shots,
               pil_data,
               x.reference,
               err
               ));
      end
      if (check_bitexact && int'(pil_data) != x.data)
        fail($sformatf(
             "data %0d, model %0d (h %0d D %0d S %0d)", pil_data, x.data, x.h, x.d, x.shots));
    end
  end

  always @(posedge clk) begin
    if (rst_n && pil_info_valid) begin
      info_t y;
      int delay;
      if (exp_info.size() == 0) fail("channel summary with none expected");
      y = exp_info.pop_front();
      delay = cycle - y.last_cycle - LATENCY;
      if (delay > worst_info_delay) worst_info_delay = delay;
      if (delay > INFO_LIMIT) fail($sformatf("summary %0d cycles after the last sample", delay));
      if (pil_info !== y.info) begin
        $display("  got      bg %0d nobg %0d dead %0d/%0d clamp %0d/%0d hsat %0d chan %0d",
                 pil_info[MDT_PINFO_BG_LSB+:MDT_BG_W], pil_info[MDT_PINFO_NOBG],
                 pil_info[MDT_PINFO_DEAD], pil_info[MDT_PINFO_DEAD_LSB+:MDT_BIN_W],
                 pil_info[MDT_PINFO_CLAMP], pil_info[MDT_PINFO_CLAMP_LSB+:MDT_BIN_W],
                 pil_info[MDT_PINFO_HSAT], pil_info[MDT_PINFO_CHAN_LSB+:MDT_CHAN_W]);
        $display("  expected bg %0d nobg %0d dead %0d/%0d clamp %0d/%0d hsat %0d chan %0d",
                 y.info[MDT_PINFO_BG_LSB+:MDT_BG_W], y.info[MDT_PINFO_NOBG],
                 y.info[MDT_PINFO_DEAD], y.info[MDT_PINFO_DEAD_LSB+:MDT_BIN_W],
                 y.info[MDT_PINFO_CLAMP], y.info[MDT_PINFO_CLAMP_LSB+:MDT_BIN_W],
                 y.info[MDT_PINFO_HSAT], y.info[MDT_PINFO_CHAN_LSB+:MDT_CHAN_W]);
        $display("  dseg got %h expected %h", pil_info[MDT_PINFO_W-1:MDT_PINFO_DSEG_LSB],
                 y.info[MDT_PINFO_W-1:MDT_PINFO_DSEG_LSB]);
        fail("channel summary differs from the model");
      end
      info_seen++;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  int hq[$];

  // flat ambient of rate (per mille of the armed shots) plus returns
  function automatic void make_ambient(input int n, input int shots, input int early,
                                       input int rate_permille, input bit first_photon);
    longint d;
    d = shots - early;
    hq.delete();
    for (int b = 0; b < n; b++) begin
      int h;
      if (first_photon) begin
        h = int'((d * rate_permille) / 1000);
        if (h > 0) h = h - 1 + $urandom_range(2);
        if (h < 1 && rate_permille > 0) h = 1;
        if (h > d) h = (d > 0) ? int'(d) : 0;
      end else begin
        h = rate_permille + $urandom_range(3);
      end
      if (h > 4095) h = 4095;
      if (h < 0) h = 0;
      hq.push_back(h);
      d -= h;
    end
  endfunction

  // add returns over whole segments of the channel
  function automatic void add_returns(input int n, input int segments, input int height);
    int seg_len;
    int chosen  [$];
    seg_len = n / SEGMENTS;
    while (chosen.size() < segments) begin
      int s = $urandom_range(SEGMENTS - 1);
      bit have = 0;
      foreach (chosen[k]) if (chosen[k] == s) have = 1;
      if (!have) chosen.push_back(s);
    end
    foreach (chosen[k])
    for (int b = chosen[k] * seg_len; b < (chosen[k] + 1) * seg_len; b++) begin
      hq[b] = hq[b] + height;
      if (hq[b] > 4095) hq[b] = 4095;
    end
  endfunction

  task automatic wait_drain();
    int guard = 0;
    while ((exp_out.size() != 0 || exp_info.size() != 0) && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    if (exp_out.size() != 0) fail($sformatf("%0d samples never came out", exp_out.size()));
    if (exp_info.size() != 0) fail($sformatf("%0d summaries never came out", exp_info.size()));
  endtask

  // --------------------------------------------------------------------------
  // Stimulus seed
  // --------------------------------------------------------------------------
  // FNV-1a hash of the case name, then of the simulator seed
  function automatic int unsigned stimulus_seed(input string name);
    int unsigned seed = 32'h811C_9DC5;
    int unsigned sim_seed = 1;
    void'($value$plusargs("verilator+seed+%d", sim_seed));
    for (int i = 0; i < name.len(); i++) seed = (seed ^ name[i]) * 32'h0100_0193;
    seed = (seed ^ sim_seed) * 32'h0100_0193;
    return (seed == 0) ? 1 : seed;
  endfunction

  // $urandom(seed) reseeds only the generator that untracked processes share.
  // A process that Verilator tracks (fork, disable fork, process::self) keeps
  // its own generator, so both are seeded.
  task automatic seed_stimulus(input string name);
    int unsigned seed = stimulus_seed(name);
    void'($urandom(seed));
    process::self().srandom(seed);
    $display("stimulus seed %0d", seed);
  endtask

  // --------------------------------------------------------------------------
  // Test cases
  // --------------------------------------------------------------------------
  `include "tb_mdt_pil_cases.svh"

  initial begin
    string name;
    build_tables();
    if (!$value$plusargs("test=%s", name)) name = "sweep";
    seed_stimulus(name);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    run_case(name);
    wait_drain();
    $display("pil: %0d live bins measured, worst error %f LSB (h %0d D %0d S %0d)", measured,
             worst_error, worst_h, worst_d, worst_s);
    $display("pil: %0d summaries checked, latest %0d cycles after the last sample", info_seen,
             worst_info_delay);
    $display("pil: %0d job bounds checked, %0d channel sums within S", scales_seen, bounds_seen);
    if (fp_bounds_seen > 0)
      $display(
          "pil: %0d FIRST_PHOTON sums, least slack %0d, largest sum/S %f",
          fp_bounds_seen,
          bound_slack_min,
          bound_ratio_max
      );
    if (scales_seen == 0) fail("no job bound checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
