// ============================================================================
// mdt_lane_model_pkg.sv : bit-exact model of one lane
// ============================================================================
//
// Entry points (every result comes back as a return value or a class handle)
//   lm_cfg                  frame settings, from_snap() / to_snap()
//   lm_coates(h, e, S)      one live bin, {asat, c[15:0]}
//   lm_pil(cfg, h, early)   corrected bins and channel summary (lm_pil_result)
//   lm_fir(cfg, x, asat)    PULSE filter output of one data job (lm_vec.re)
//   lm_pulse_weights(cfg)   W1, W2 and length 16 of the snapshot
//   lm_template_job(cfg, t) template spectrum, bounds, plan, weights (lm_template)
//   lm_data_bound(cfg, a, early)  sum bound S of a data job
//   lm_data_plan(cfg, s, tpl)     halving plan, product shift and gain (lm_plan)
//   lm_ffw / lm_xsp / lm_fiv  the three transform units on one job
//   lm_coded(cfg, d, asat, tpl, plan)  CODED correlation of one data job
//   lm_peak(cfg, info, weights, c, asat_any, chan, gain)  records (lm_peak_result)
//   lm_history_job(cfg, h, early, tpl, rs)  lane history of a CODED data job
//   lm_nom_bound(cfg, w2, gain, nomb)        nomination bound Bn of a channel
//   lm_xcorr(hist, k)       exact correlation X[k] from the history
//   lm_channel(cfg, h, early, chan, tpl, accepted, rs)  whole lane for one data job,
//                           refined only when rs is given with enable set
//
// Code that also imports mdt_dv_pkg should call these with the package scope,
// because both packages hold the shared localparams.

package mdt_lane_model_pkg;

  `include "mdt_defs.vh"

  localparam int LM_MAX_BINS = 2048;
  localparam int LM_SEGMENTS = 16;
  localparam longint LM_DATA_MAX = 131071;
  localparam longint LM_DATA_MIN = -131072;
  localparam real LM_PI = 3.14159265358979323846;
  localparam int LM_INV_FRAC = MDT_IFRAC_W;
  localparam int LM_INV_W = MDT_IDATA_W;

  // --------------------------------------------------------------------------
  // Exact refinement of CODED channels, a study the RTL does not build
  // --------------------------------------------------------------------------
  localparam int     LM_HIST_F      = 4;
  localparam int     LM_HIST_W      = MDT_PIL_W + LM_HIST_F;
  localparam int     LM_REFINE_CAP  = 8;
  localparam longint LM_NOMB_256    = 256;
  localparam longint LM_NOMB_512    = 256;
  localparam longint LM_NOMB_1024   = 512;
  localparam longint LM_NOMB_2048   = 512;
  localparam int     LM_NOMB_GAIN   = 22;
  localparam int     LM_RFLAG_COVF  = 6;

  `include "mdt_lane_model_hist.svh"

  // ==========================================================================
  // Integer helpers
  // ==========================================================================
  function automatic int lm_msb(longint unsigned x);
    for (int i = 63; i >= 0; i--) if (x[i]) return i;
    return -1;
  endfunction

  function automatic longint unsigned lm_isqrt(longint unsigned x);
    longint unsigned r, probe;
    r = 0;
    probe = 64'd1 << 62;
    while (probe > x) probe = probe >> 2;
    while (probe != 0) begin
      if (x >= r + probe) begin
        x = x - (r + probe);
        r = (r >> 1) + probe;
      end else begin
        r = r >> 1;
      end
      probe = probe >> 2;
    end
    return r;
  endfunction

  // Floor of v * 2^e for either sign of e. Results beyond 2^62 are clamped
  // there, far above every saturation limit that follows.
  function automatic longint lm_shift(longint v, int e);
    longint big;
    big = longint'(1) <<< 62;
    if (v == 0) return 0;
    if (e >= 62) return (v < 0) ? -big : big;
    if (e >= 0) begin
      if (v >= (big >>> e)) return big;
      if (v <= -(big >>> e)) return -big;
      return v <<< e;
    end
    if (-e >= 63) return (v < 0) ? -1 : 0;
    return v >>> (-e);
  endfunction

  function automatic longint lm_sat(longint v, int width);
    longint hi, lo;
    hi = (longint'(1) <<< (width - 1)) - 1;
    lo = -(longint'(1) <<< (width - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic longint lm_sat18(longint v);
    return lm_sat(v, MDT_DATA_W);
  endfunction

  function automatic bit lm_sat18_hit(longint v);
    return lm_sat18(v) != v;
  endfunction

  function automatic int lm_pop(int value, int bits);
    int n;
    n = 0;
    for (int i = 0; i < bits; i++) n += (value >> i) & 1;
    return n;
  endfunction

  function automatic int lm_bitrev(int value, int bits);
    int r;
    r = 0;
    for (int i = 0; i < bits; i++) r |= ((value >> i) & 1) << (bits - 1 - i);
    return r;
  endfunction

  function automatic longint lm_round_real(real x);
    return longint'($floor(x + 0.5));
  endfunction

  // ==========================================================================
  // Frame settings
  // ==========================================================================
  class lm_cfg;
    int size_code;
    int binw_code;
    int gate;
    bit coded;
    bit first_photon;
    bit dither;
    int shots;
    int period;
    int tdc_lat;
    int ch_en;
    int sfwd;
    int sinv;
    int xshift;
    int fshift;
    int pk_k;
    int pk_sep;
    bit auto_scale;
    int pk_min;
    int coef[MDT_TAPS];
    bit notpl;
    int frame;

    function new();
      size_code = MDT_RST_SIZE;
      binw_code = MDT_RST_BINW;
      gate = MDT_RST_GATE;
      coded = 0;
      first_photon = 0;
      dither = 0;
      shots = MDT_RST_SHOTS;
      period = MDT_RST_PERIOD;
      tdc_lat = MDT_RST_LAT;
      ch_en = MDT_RST_CHEN;
      sfwd = MDT_RST_SFWD;
      sinv = MDT_RST_SINV;
      xshift = MDT_RST_XSHIFT;
      fshift = MDT_RST_FSHIFT;
      pk_k = MDT_RST_PKK;
      pk_sep = MDT_RST_PKSEP;
      auto_scale = MDT_RST_AUTO;
      pk_min = MDT_RST_PKMIN;
      foreach (coef[j]) coef[j] = 0;
      notpl = 0;
      frame = 0;
    endfunction

    function int log2n();
      return 8 + size_code;
    endfunction

    function int num_bins();
      return 1 << (8 + size_code);
    endfunction

    function lm_cfg copy();
      lm_cfg c;
      c = new();
      c.size_code = size_code;
      c.binw_code = binw_code;
      c.gate = gate;
      c.coded = coded;
      c.first_photon = first_photon;
      c.dither = dither;
      c.shots = shots;
      c.period = period;
      c.tdc_lat = tdc_lat;
      c.ch_en = ch_en;
      c.sfwd = sfwd;
      c.sinv = sinv;
      c.xshift = xshift;
      c.fshift = fshift;
      c.pk_k = pk_k;
      c.pk_sep = pk_sep;
      c.auto_scale = auto_scale;
      c.pk_min = pk_min;
      c.coef = coef;
      c.notpl = notpl;
      c.frame = frame;
      return c;
    endfunction

    function void from_snap(bit [MDT_SNAP_W-1:0] snap);
      size_code = int'(snap[MDT_CFG_SIZE_LSB+:MDT_SIZE_W]);
      binw_code = int'(snap[MDT_CFG_BINW_LSB+:MDT_BINW_W]);
      gate = int'(snap[MDT_CFG_GATE_LSB+:MDT_GATE_W]);
      coded = snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
      first_photon = snap[MDT_CFG_MODE_LSB+MDT_MODE_FIRST];
      dither = snap[MDT_CFG_MODE_LSB+MDT_MODE_DITHER];
      shots = int'(snap[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W]);
      period = int'(snap[MDT_CFG_PERIOD_LSB+:MDT_PERIOD_W]);
      tdc_lat = int'(snap[MDT_CFG_LAT_LSB+:MDT_LAT_W]);
      ch_en = int'(snap[MDT_CFG_CHEN_LSB+:16]);
      sfwd = int'(snap[MDT_CFG_SFWD_LSB+:MDT_SCALE_W]);
      sinv = int'(snap[MDT_CFG_SINV_LSB+:MDT_SCALE_W]);
      xshift = int'(snap[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W]);
      fshift = int'(snap[MDT_CFG_FSHIFT_LSB+:MDT_FSHIFT_W]);
      pk_k = int'(snap[MDT_CFG_PKK_LSB+:MDT_PKK_W]);
      pk_sep = int'(snap[MDT_CFG_PKSEP_LSB+:MDT_PKSEP_W]);
      auto_scale = snap[MDT_CFG_AUTO];
      pk_min = int'(snap[MDT_CFG_PKMIN_LSB+:MDT_PKMIN_W]);
      for (int j = 0; j < MDT_TAPS; j++)
      coef[j] = int'($signed(snap[MDT_CFG_COEF_LSB+j*MDT_COEF_W+:MDT_COEF_W]));
      notpl = snap[MDT_SNAP_NOTPL];
      frame = int'(snap[MDT_SNAP_FRAME_LSB+:MDT_FRAME_W]);
    endfunction

    function bit [MDT_SNAP_W-1:0] to_snap();
      bit [MDT_SNAP_W-1:0] snap;
      snap = '0;
      snap[MDT_CFG_SIZE_LSB+:MDT_SIZE_W] = MDT_SIZE_W'(size_code);
      snap[MDT_CFG_BINW_LSB+:MDT_BINW_W] = MDT_BINW_W'(binw_code);
      snap[MDT_CFG_GATE_LSB+:MDT_GATE_W] = MDT_GATE_W'(gate);
      snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED] = coded;
      snap[MDT_CFG_MODE_LSB+MDT_MODE_FIRST] = first_photon;
      snap[MDT_CFG_MODE_LSB+MDT_MODE_DITHER] = dither;
      snap[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W] = MDT_SHOTS_W'(shots);
      snap[MDT_CFG_PERIOD_LSB+:MDT_PERIOD_W] = MDT_PERIOD_W'(period);
      snap[MDT_CFG_LAT_LSB+:MDT_LAT_W] = MDT_LAT_W'(tdc_lat);
      snap[MDT_CFG_CHEN_LSB+:16] = 16'(ch_en);
      snap[MDT_CFG_SFWD_LSB+:MDT_SCALE_W] = MDT_SCALE_W'(sfwd);
      snap[MDT_CFG_SINV_LSB+:MDT_SCALE_W] = MDT_SCALE_W'(sinv);
      snap[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W] = MDT_XSHIFT_W'(xshift);
      snap[MDT_CFG_FSHIFT_LSB+:MDT_FSHIFT_W] = MDT_FSHIFT_W'(fshift);
      snap[MDT_CFG_PKK_LSB+:MDT_PKK_W] = MDT_PKK_W'(pk_k);
      snap[MDT_CFG_PKSEP_LSB+:MDT_PKSEP_W] = MDT_PKSEP_W'(pk_sep);
      snap[MDT_CFG_AUTO] = auto_scale;
      snap[MDT_CFG_PKMIN_LSB+:MDT_PKMIN_W] = MDT_PKMIN_W'(pk_min);
      for (int j = 0; j < MDT_TAPS; j++)
      snap[MDT_CFG_COEF_LSB+j*MDT_COEF_W+:MDT_COEF_W] = MDT_COEF_W'(coef[j]);
      snap[MDT_SNAP_NOTPL] = notpl;
      snap[MDT_SNAP_FRAME_LSB+:MDT_FRAME_W] = MDT_FRAME_W'(frame);
      return snap;
    endfunction
  endclass

  // ==========================================================================
  // Result containers
  // ==========================================================================
  class lm_vec;
    longint re  [];
    longint im  [];
    bit     asat[];

    function new(int n = 0);
      re   = new[n];
      im   = new[n];
      asat = new[n];
      foreach (re[i]) begin
        re[i]   = 0;
        im[i]   = 0;
        asat[i] = 0;
      end
    endfunction

    function lm_vec copy();
      lm_vec v;
      v = new(re.size());
      v.re = re;
      v.im = im;
      v.asat = asat;
      return v;
    endfunction

    function bit any_asat();
      foreach (asat[i]) if (asat[i]) return 1;
      return 0;
    endfunction
  endclass

  class lm_weights;
    longint w1;
    longint w2;
    int     len;
    longint cmax;
  endclass

  // Per-job scaling of Interface Specification 9.1. Masks use bit k for the
  // stage with delay 2^k.
  class lm_plan;
    longint sum_bound;
    longint max_bound;
    int     fwd;
    int     inv;
    int     fwd_exp;
    int     shift;
    int     gain;
  endclass

  class lm_pil_result;
    longint c          [];
    bit     asat       [];
    int     chan;
    bit     snap;
    longint bg;
    bit     dead;
    int     first_dead;
    bit     clamp;
    int     clamp_bin;
    bit     nobg;
    bit     hsat;
    int     dseg       [LM_SEGMENTS];
    longint seg_sum    [LM_SEGMENTS];
    bit     seg_used   [LM_SEGMENTS];

    function bit [MDT_PINFO_W-1:0] pack_info();
      bit [MDT_PINFO_W-1:0] info;
      info = '0;
      info[MDT_PINFO_CHAN_LSB+:MDT_CHAN_W] = MDT_CHAN_W'(chan);
      info[MDT_PINFO_SNAP] = snap;
      info[MDT_PINFO_BG_LSB+:MDT_BG_W] = MDT_BG_W'(bg);
      info[MDT_PINFO_DEAD] = dead;
      info[MDT_PINFO_DEAD_LSB+:MDT_BIN_W] = MDT_BIN_W'(first_dead);
      info[MDT_PINFO_CLAMP] = clamp;
      info[MDT_PINFO_CLAMP_LSB+:MDT_BIN_W] = MDT_BIN_W'(clamp_bin);
      info[MDT_PINFO_NOBG] = nobg;
      info[MDT_PINFO_HSAT] = hsat;
      for (int s = 0; s < LM_SEGMENTS; s++)
      info[MDT_PINFO_DSEG_LSB+s*MDT_CNT_W+:MDT_CNT_W] = MDT_CNT_W'(dseg[s]);
      return info;
    endfunction
  endclass

  class lm_template;
    lm_vec     spec;
    bit        tsat;
    lm_weights weights;
    int        size_code;
    int        sfwd;
    bit        auto_scale;
    longint    tmax;
    longint    tsum;
    int        tshift;
    longint    tpk;
    lm_plan    plan;
    longint    samples[];
  endclass

  class lm_peak_result;
    bit     [MDT_REC_W-1:0] records      [          $];
    longint                 mean;
    longint                 sigma        [LM_SEGMENTS];
    longint                 thr          [LM_SEGMENTS];
    int                     gain_exp;
    longint                 floor_value;
    lm_plan                 plan;
    int                     lags         [          $];
    bit                     asat;
    bit                     refined;
    bit                     covf;
    longint                 bn;
    int                     nominated;
    int                     table_lags   [          $];
  endclass


  // Constants of the exact refinement. The refinement is off unless enable
  // is set, so the CODED records are those of the present RTL. A
  // bn_override of 0 or more replaces B_N of the channel, gain term included.
  class lm_refine_set;
    bit     enable;
    int     frac;
    int     cap;
    longint nomb        [4];
    int     nomb_gain;
    longint bn_override;
    longint unsigned perturb;
    bit     keep_streaming;
    bit     ideal;

    function new();
      enable         = 0;
      frac           = LM_HIST_F;
      cap            = LM_REFINE_CAP;
      nomb_gain      = LM_NOMB_GAIN;
      nomb[0]        = LM_NOMB_256;
      nomb[1]        = LM_NOMB_512;
      nomb[2]        = LM_NOMB_1024;
      nomb[3]        = LM_NOMB_2048;
      bn_override    = -1;
      perturb        = 0;
      keep_streaming = 0;
      ideal          = 0;
    endfunction
  endclass

  // History slot of one CODED data job and the template slot it uses
  class lm_history;
    longint h   [];
    longint t   [];
    int     frac;
    int     cap;
    longint nomb;
    int     nomb_gain;
    int     halvings;
    int     tshift;
    longint bn_override;
    bit     keep_streaming;
  endclass

  // ==========================================================================
  // Pile-up tables, regenerated from their formulas
  // ==========================================================================
  longint lm_tab_r[129];
  longint lm_tab_g[129];
  longint lm_tab_k[12];
  bit lm_tab_ready = 0;

  function automatic void lm_tables_init();
    if (lm_tab_ready) return;
    for (int i = 0; i <= 128; i++) begin
      lm_tab_r[i] = ((longint'(1) << 28) + 128 + i) / (2 * (128 + i));
      lm_tab_g[i] = lm_round_real(4194304.0 * $ln(1.0 + real'(i) / 128.0));
    end
    for (int k = 0; k < 12; k++) lm_tab_k[k] = lm_round_real(4194304.0 * real'(k) * $ln(2.0));
    lm_tab_ready = 1;
  endfunction

  // ==========================================================================
  // Coates correction of one live bin: returns {asat, c}
  // ==========================================================================
  function automatic bit [16:0] lm_coates(longint h, longint e, longint shots);
    int ke, p, kz;
    longint me, i, f, rw, prod, y, z, zn, j, t, lnv, cr, c;
    lm_tables_init();

    ke = lm_msb(e);
    me = (e << (11 - ke)) % 2048;
    i = me >> 4;
    f = me % 16;
    rw = 16 * lm_tab_r[i] - (lm_tab_r[i] - lm_tab_r[i+1]) * f;

    prod = h * rw;
    y = prod >> ke;
    z = y + (longint'(1) << 24);

    p = lm_msb(z);
    kz = p - 24;
    zn = (z << (35 - p)) % (longint'(1) << 36);
    j = (zn >> 28) % 128;
    t = (zn >> 14) % (1 << 14);
    lnv = lm_tab_k[kz] + lm_tab_g[j] + (((lm_tab_g[j+1] - lm_tab_g[j]) * t) >> 14);

    cr = shots * lnv;
    c = (cr + (longint'(1) << 17)) >> 18;
    if (c > 65535) return {1'b1, 16'hFFFF};
    return {1'b0, 16'(c)};
  endfunction

  // ==========================================================================
  // mdt_pil: one data job
  // ==========================================================================
  function automatic lm_pil_result lm_pil(lm_cfg cfg, longint h[], int early, int chan = 0,
                                          bit snap = 0);
    lm_pil_result res;
    int n, seglen, m;
    longint d, e;
    bit is_dead, live;
    bit [16:0] out;
    longint sorted[$];

    res = new();
    n = cfg.num_bins();
    seglen = n / LM_SEGMENTS;
    res.c = new[n];
    res.asat = new[n];
    res.chan = chan;
    res.snap = snap;
    res.dead = 0;
    res.first_dead = 0;
    res.clamp = 0;
    res.clamp_bin = 0;
    res.hsat = 0;
    foreach (res.dseg[s]) res.dseg[s] = 0;

    d = cfg.shots - early;
    is_dead = 0;
    for (int k = 0; k < n; k++) begin
      if (h[k] == MDT_CNT_MAX) res.hsat = 1;
      res.asat[k] = 0;
      live = 0;
      if (!cfg.first_photon) begin
        res.c[k] = h[k] << 4;
        live = 1;
        e = cfg.shots;
      end else begin
        e = d - h[k];
        if (is_dead) begin
          res.c[k] = 0;
        end else if (h[k] > 0 && e <= 0) begin
          res.c[k] = 65535;
          res.clamp = 1;
          res.clamp_bin = k;
          is_dead = 1;
        end else if (h[k] == 0 && d <= 0) begin
          res.c[k] = 0;
          is_dead = 1;
          res.dead = 1;
          res.first_dead = k;
        end else begin
          out = lm_coates(h[k], e, cfg.shots);
          res.c[k] = out[15:0];
          res.asat[k] = out[16];
          live = 1;
          d = e;
        end
        if (is_dead && !res.dead && !(res.clamp && res.clamp_bin == k)) begin
          res.dead = 1;
          res.first_dead = k;
        end
      end
      if (k % seglen == seglen - 1) res.dseg[k/seglen] = live ? int'(e) : 0;
    end

    // segment sums and lower median
    foreach (res.seg_sum[s]) begin
      res.seg_sum[s]  = 0;
      res.seg_used[s] = 1;
      for (int k = s * seglen; k < (s + 1) * seglen; k++) begin
        res.seg_sum[s] += res.c[k];
        if (res.dead && k >= res.first_dead) res.seg_used[s] = 0;
        if (res.clamp && k == res.clamp_bin) res.seg_used[s] = 0;
      end
      if (res.seg_used[s]) sorted.push_back(res.seg_sum[s]);
    end
    m = sorted.size();
    res.nobg = (m == 0);
    if (m == 0) begin
      res.bg = 0;
    end else begin
      sorted.sort();
      res.bg = sorted[(m-1)/2] >> (cfg.log2n() - 8);
    end
    return res;
  endfunction

  // ==========================================================================
  // mdt_fir
  // ==========================================================================
  // PULSE output of one data job, x zero-extended pil output; re holds fir_data
  function automatic lm_vec lm_fir(lm_cfg cfg, longint x[], bit asat_in[]);
    lm_vec y;
    int n;
    longint acc, q, r;
    bit sticky;
    n = x.size();
    y = new(n);
    sticky = 0;
    r = (cfg.fshift > 0) ? (longint'(1) << (cfg.fshift - 1)) : 0;
    for (int k = 0; k < n; k++) begin
      acc = 0;
      for (int j = 0; j < MDT_TAPS; j++) if (k + j < n) acc += longint'(cfg.coef[j]) * x[k+j];
      q = (acc + r) >>> cfg.fshift;
      y.re[k] = lm_sat18(q);
      sticky |= lm_sat18_hit(q);
      y.asat[k] = asat_in[k] | sticky;
    end
    return y;
  endfunction

  function automatic lm_weights lm_pulse_weights(lm_cfg cfg);
    lm_weights w;
    w = new();
    w.w1 = 0;
    w.w2 = 0;
    foreach (cfg.coef[j]) begin
      w.w1 += cfg.coef[j];
      w.w2 += longint'(cfg.coef[j]) * cfg.coef[j];
    end
    w.len  = MDT_TAPS;
    w.cmax = 0;
    foreach (cfg.coef[j])
    if ((cfg.coef[j] < 0 ? -cfg.coef[j] : cfg.coef[j]) > w.cmax)
      w.cmax = (cfg.coef[j] < 0) ? -cfg.coef[j] : cfg.coef[j];
    return w;
  endfunction

  function automatic lm_weights lm_template_weights(longint t[]);
    lm_weights w;
    w = new();
    w.w1 = 0;
    w.w2 = 0;
    w.len = 0;
    w.cmax = 0;
    foreach (t[i]) begin
      w.w1 += t[i];
      w.w2 += t[i] * t[i];
      if (t[i] != 0) w.len = (i + 1 > 511) ? 511 : i + 1;
      if ((t[i] < 0 ? -t[i] : t[i]) > w.cmax) w.cmax = (t[i] < 0) ? -t[i] : t[i];
    end
    return w;
  endfunction

  // ==========================================================================
  // Transform building blocks
  // ==========================================================================
  // v / 2^s rounded half to even
  function automatic longint lm_round_even(longint v, int s);
    longint q, r, half;
    if (s <= 0) return v;
    q = v >>> s;
    r = v - (q <<< s);
    half = longint'(1) <<< (s - 1);
    if (r > half || (r == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic longint lm_stage_round(longint v, bit scale);
    return scale ? lm_round_even(v, 1) : v;
  endfunction

  // One SDF butterfly stage in job-relative positions. The output position
  // equals the input position: sums fill the first half of each 2D block and
  // differences the second, as the feedback memory delivers them.
  function automatic void lm_sdf_stage(lm_vec v, int k, bit type2, bit inverse, bit scale,
                                       int width = MDT_DATA_W);
    int dl, n, pa, pb;
    longint mre, mim, bre, bim, sre, sim, dre, dim;
    bit rot, hit_s, hit_d;
    dl = 1 << k;
    n  = v.re.size();
    for (int base = 0; base < n; base += 2 * dl) begin
      for (int i = 0; i < dl; i++) begin
        pa  = base + i;
        pb  = base + dl + i;
        mre = v.re[pa];
        mim = v.im[pa];
        if (!type2) rot = 0;
        else if (inverse) rot = ((pb >> (k - 1)) & 1) != 0;
        else rot = ((pb >> (k + 1)) & 1) != 0;
        if (!rot) begin
          bre = v.re[pb];
          bim = v.im[pb];
        end else if (!inverse) begin
          bre = v.im[pb];
          bim = -v.re[pb];
        end else begin
          bre = -v.im[pb];
          bim = v.re[pb];
        end
        sre = lm_stage_round(mre + bre, scale);
        sim = lm_stage_round(mim + bim, scale);
        dre = lm_stage_round(mre - bre, scale);
        dim = lm_stage_round(mim - bim, scale);
        hit_s = (lm_sat(sre, width) != sre) | (lm_sat(sim, width) != sim);
        hit_d = (lm_sat(dre, width) != dre) | (lm_sat(dim, width) != dim);
        v.re[pa] = lm_sat(sre, width);
        v.im[pa] = lm_sat(sim, width);
        v.re[pb] = lm_sat(dre, width);
        v.im[pb] = lm_sat(dim, width);
        rot = v.asat[pa] | v.asat[pb];
        v.asat[pa] = rot | hit_s;
        v.asat[pb] = rot | hit_d;
      end
    end
  endfunction

  // Twiddle table C(e), S(e) over the full circle, from the formula
  longint lm_tw_cos[2048];
  longint lm_tw_sin[2048];
  bit lm_tw_ready = 0;

  function automatic void lm_twiddle_init();
    real angle;
    if (lm_tw_ready) return;
    for (int e = 0; e < 2048; e++) begin
      angle = 2.0 * LM_PI * real'(e) / 2048.0;
      lm_tw_cos[e] = lm_round_real(32768.0 * $cos(angle));
      lm_tw_sin[e] = lm_round_real(32768.0 * $sin(angle));
    end
    lm_tw_ready = 1;
  endfunction

  function automatic void lm_twiddle_slot(lm_vec v, int s, bit inverse, int width = MDT_DATA_W);
    int q, m, e, beta;
    longint wre, wim, pre, pim, yre, yim;
    lm_twiddle_init();
    m = 1 << s;
    for (int p = 0; p < v.re.size(); p++) begin
      q = (p >> s) % 4;
      case (q)
        0: beta = 0;
        1: beta = 2;
        2: beta = 1;
        default: beta = 3;
      endcase
      e = beta * (p % m) * (1 << (9 - s));
      wre = lm_tw_cos[e];
      wim = inverse ? lm_tw_sin[e] : -lm_tw_sin[e];
      pre = v.re[p] * wre - v.im[p] * wim;
      pim = v.re[p] * wim + v.im[p] * wre;
      yre = lm_round_even(pre, 15);
      yim = lm_round_even(pim, 15);
      v.asat[p] = v.asat[p] | (lm_sat(yre, width) != yre) | (lm_sat(yim, width) != yim);
      v.re[p] = lm_sat(yre, width);
      v.im[p] = lm_sat(yim, width);
    end
  endfunction

  // Twiddle slot positions active at size 2^l
  function automatic bit lm_slot_at(int s, int l);
    for (int j = 0; j < 5; j++) begin
      int pos;
      pos = (l % 2 == 1) ? 2 * j + 1 : 2 * j + 2;
      if (pos == s && pos + 2 <= l) return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Job bounds and halving plans
  // ==========================================================================
  typedef bit [127:0] lm_wide_t;

  // Least H >= 0 with x <= LIM 2^(H + base)
  function automatic int lm_least_exp(lm_wide_t x, int base);
    lm_wide_t lim;
    lim = lm_wide_t'(MDT_SCALE_LIM);
    for (int h = 0; h < 100; h++) if (x <= (lim << (h + base))) return h;
    return 100;
  endfunction

  function automatic lm_wide_t lm_wide_min(lm_wide_t a, lm_wide_t b);
    return (a < b) ? a : b;
  endfunction

  // Lower and upper bounds of 256 log2 x
  function automatic void lm_log_parts(longint x, output int p, output int m);
    p = lm_msb(x);
    if (p <= 8) m = int'((x << (8 - p)) - 256);
    else m = int'((x >> (p - 8)) - 256);
  endfunction

  function automatic longint lm_lgd(longint x);
    int p, m;
    lm_log_parts(x, p, m);
    return 256 * p + longint'($floor(256.0 * $ln(1.0 + real'(m) / 256.0) / $ln(2.0)));
  endfunction

  function automatic longint lm_lgu(longint x);
    int p, m;
    if (x <= 0) return 0;
    lm_log_parts(x, p, m);
    if (m == 255) return 256 * p + 256;
    return 256 * p + longint'($ceil(256.0 * $ln(1.0 + real'(m + 1) / 256.0) / $ln(2.0)));
  endfunction

  // Sum bound S of a data job from the accepted count A and the early shots
  function automatic longint lm_data_bound(lm_cfg cfg, longint accepted, int early);
    longint a, d1, d2, lg, s;
    a = (accepted > 64'h7F_FFFF) ? 64'h7F_FFFF : accepted;
    if (!cfg.first_photon) return 16 * a;
    d1 = cfg.shots - early;
    d2 = (d1 - a > 0) ? d1 - a : 0;
    lg = lm_lgu(d1) - lm_lgd((d2 > 1) ? d2 : 1);
    s  = ((16 * longint'(cfg.shots) * lg * MDT_LN2_Q16) >> 24) + 1 + 2 * cfg.num_bins();
    if (d2 == 0) s += MDT_DATA_FULL;
    return s;
  endfunction

  // Template shift e: largest in 0..17 with TMAX 2^e <= LIM
  function automatic int lm_template_shift(longint tmax);
    if (tmax == 0) return 0;
    for (int e = 17; e >= 0; e--) if ((tmax << e) <= MDT_SCALE_LIM) return e;
    return 0;
  endfunction

  // Forward plan of a job with bounds S and M: stage i (delay 2^(n-i))
  // halves when H_i > H_(i-1)
  function automatic lm_plan lm_forward_plan(int n, longint sum_bound, longint max_bound);
    lm_plan plan;
    int h_prev, h;
    plan = new();
    plan.sum_bound = sum_bound;
    plan.max_bound = max_bound;
    plan.fwd = 0;
    plan.inv = 0;
    plan.shift = 0;
    plan.gain = 0;
    h_prev = 0;
    for (int i = 1; i <= n; i++) begin
      h = lm_least_exp(lm_wide_min(lm_wide_t'(sum_bound), lm_wide_t'(max_bound) << i), 0);
      if (h > h_prev) plan.fwd |= 1 << (n - i);
      h_prev = h;
    end
    plan.fwd_exp = h_prev;
    return plan;
  endfunction

  // Plan of a data job against the stored template
  function automatic lm_plan lm_data_plan(lm_cfg cfg, longint sum_bound, lm_template tpl);
    lm_plan plan, tp;
    int n, mask, base, h_prev, h;
    lm_wide_t prod, cross_bound, a, b;
    n = cfg.log2n();
    mask = (1 << n) - 1;
    if (!cfg.auto_scale) begin
      plan = new();
      plan.sum_bound = sum_bound;
      plan.max_bound = MDT_DATA_FULL;
      plan.fwd = cfg.sfwd;
      plan.inv = cfg.sinv;
      plan.fwd_exp = lm_pop(cfg.sfwd & mask, n);
      plan.shift = cfg.xshift + 2;
      plan.gain = n + 2 - 2 * plan.fwd_exp - plan.shift - lm_pop(cfg.sinv & mask, n);
      return plan;
    end
    plan = lm_forward_plan(n, sum_bound, MDT_DATA_FULL);
    tp = tpl.plan;
    // the stored spectrum peak bounds the product tighter than S_t
    prod = lm_wide_t'(sum_bound) *
        lm_wide_min(lm_wide_t'(tp.sum_bound), lm_wide_t'(tpl.tpk) << tp.fwd_exp);
    a = lm_wide_t'(sum_bound) * lm_wide_t'(tp.max_bound);
    b = lm_wide_t'(MDT_DATA_FULL) * lm_wide_t'(tp.sum_bound);
    cross_bound = lm_wide_min(a, b);
    base = plan.fwd_exp + tp.fwd_exp;
    plan.shift = lm_least_exp(prod, base);
    h_prev = 0;
    for (int i = 1; i <= n; i++) begin
      h = lm_least_exp(lm_wide_min(cross_bound << n, prod << i), plan.shift + base);
      if (h > h_prev) plan.inv |= 1 << (i - 1);
      h_prev = h;
    end
    plan.gain = n + tpl.tshift - tp.fwd_exp - plan.fwd_exp - plan.shift - h_prev;
    return plan;
  endfunction

  // ==========================================================================
  // mdt_ffw, mdt_xsp, mdt_fiv in CODED mode
  // ==========================================================================
  // Input d[] of one job in stream order, entering shifted left by in_shift;
  // output in stream (bit-reversed) order
  function automatic lm_vec lm_ffw(lm_cfg cfg, longint d[], bit asat_in[], int in_shift, int fwd);
    lm_vec v;
    int l;
    longint x;
    l = cfg.log2n();
    v = new(d.size());
    foreach (d[i]) begin
      x = d[i] <<< in_shift;
      v.re[i] = lm_sat18(x);
      v.asat[i] = asat_in[i] | lm_sat18_hit(x);
    end
    for (int k = l - 1; k >= 0; k--) begin
      lm_sdf_stage(v, k, ((k + l) % 2) == 0, 0, ((fwd >> k) & 1) != 0);
      if (lm_slot_at(k, l)) lm_twiddle_slot(v, k, 0);
    end
    return v;
  endfunction

  // Input and stages carry LM_INV_FRAC fraction bits; the output is rounded
  // once to 18 bits
  function automatic lm_vec lm_fiv(lm_cfg cfg, lm_vec z, int inv);
    lm_vec v;
    int l;
    longint out_re, out_im;
    l = cfg.log2n();
    v = z.copy();
    for (int k = 0; k < l; k++) begin
      if (lm_slot_at(k, l)) lm_twiddle_slot(v, k, 1, LM_INV_W);
      lm_sdf_stage(v, k, ((k + l) % 2) == 1 && k >= 1, 1, ((inv >> k) & 1) != 0, LM_INV_W);
    end
    foreach (v.re[i]) begin
      out_re = lm_round_even(v.re[i], LM_INV_FRAC);
      out_im = lm_round_even(v.im[i], LM_INV_FRAC);
      v.asat[i] = v.asat[i] | lm_sat18_hit(out_re);
      v.re[i] = lm_sat18(out_re);
      v.im[i] = lm_sat18(out_im);
    end
    return v;
  endfunction

  function automatic lm_template lm_template_job(lm_cfg cfg, longint t[]);
    lm_template tpl;
    lm_vec x;
    longint d[];
    bit a[];
    int n;
    n = cfg.num_bins();
    d = new[n];
    a = new[n];
    foreach (d[i]) begin
      d[i] = (i < t.size() && i < MDT_TPL_LEN) ? t[i] : 0;
      a[i] = 0;
    end
    tpl = new();
    tpl.weights = lm_template_weights(d);
    tpl.samples = new[MDT_TPL_LEN];
    foreach (tpl.samples[i]) tpl.samples[i] = (i < n) ? d[i] : 0;
    tpl.size_code = cfg.size_code;
    tpl.sfwd = cfg.sfwd;
    tpl.auto_scale = cfg.auto_scale;
    tpl.tmax = 0;
    tpl.tsum = 0;
    for (int i = 0; i < MDT_TPL_LEN && i < n; i++) begin
      longint mag;
      mag = (d[i] < 0) ? -d[i] : d[i];
      if (mag > tpl.tmax) tpl.tmax = mag;
      tpl.tsum += mag;
    end
    if (cfg.auto_scale) begin
      tpl.tshift = lm_template_shift(tpl.tmax);
      tpl.plan   = lm_forward_plan(cfg.log2n(), tpl.tsum << tpl.tshift, tpl.tmax << tpl.tshift);
    end else begin
      tpl.tshift = 2;
      tpl.plan = new();
      tpl.plan.sum_bound = tpl.tsum << 2;
      tpl.plan.max_bound = tpl.tmax << 2;
      tpl.plan.fwd = cfg.sfwd;
      tpl.plan.inv = 0;
      tpl.plan.fwd_exp = lm_pop(cfg.sfwd & ((1 << cfg.log2n()) - 1), cfg.log2n());
      tpl.plan.shift = 0;
      tpl.plan.gain = 0;
    end
    x = lm_ffw(cfg, d, a, tpl.tshift, tpl.plan.fwd);
    tpl.spec = new(n);
    tpl.tsat = 0;
    tpl.tpk = 0;
    foreach (x.re[j]) begin
      longint mag;
      tpl.spec.re[j] = x.re[j];
      tpl.spec.im[j] = lm_sat18(-x.im[j]);
      tpl.tsat |= x.asat[j] | lm_sat18_hit(-x.im[j]);
      mag = ((tpl.spec.re[j] < 0) ? -tpl.spec.re[j] : tpl.spec.re[j]) +
          ((tpl.spec.im[j] < 0) ? -tpl.spec.im[j] : tpl.spec.im[j]);
      if (mag > tpl.tpk) tpl.tpk = mag;
    end
    return tpl;
  endfunction

  // Product P / 2^s with LM_INV_FRAC fraction bits kept for the inverse
  function automatic lm_vec lm_xsp(lm_vec x, lm_template tpl, int shift);
    lm_vec y;
    longint pre, pim, yre, yim;
    y = new(x.re.size());
    foreach (x.re[j]) begin
      pre = x.re[j] * tpl.spec.re[j] - x.im[j] * tpl.spec.im[j];
      pim = x.re[j] * tpl.spec.im[j] + x.im[j] * tpl.spec.re[j];
      if (shift >= LM_INV_FRAC) begin
        yre = lm_round_even(pre, shift - LM_INV_FRAC);
        yim = lm_round_even(pim, shift - LM_INV_FRAC);
      end else begin
        yre = pre <<< (LM_INV_FRAC - shift);
        yim = pim <<< (LM_INV_FRAC - shift);
      end
      y.re[j]   = lm_sat(yre, LM_INV_W);
      y.im[j]   = lm_sat(yim, LM_INV_W);
      y.asat[j] = x.asat[j] | (y.re[j] != yre) | (y.im[j] != yim) | tpl.tsat;
    end
    return y;
  endfunction

  function automatic lm_vec lm_coded(lm_cfg cfg, longint d[], bit asat_in[], lm_template tpl,
                                     lm_plan plan);
    lm_vec x, z;
    x = lm_ffw(cfg, d, asat_in, 0, plan.fwd);
    z = lm_xsp(x, tpl, plan.shift);
    return lm_fiv(cfg, z, plan.inv);
  endfunction


  // ==========================================================================
  // Exact refinement of CODED channels
  // ==========================================================================
  // Ideal history value of a live FIRST_PHOTON bin, 2^(4+F) S ln(D / e) rounded
  // to the nearest, with D = e + h the armed shots before the bin
  function automatic longint lm_hist_ideal(longint h, longint e, longint shots, int frac);
    longint v, top;
    v = lm_round_real((2.0 ** (4 + frac)) * real'(shots) * $ln(real'(e + h) / real'(e)));
    top = (longint'(1) << (MDT_PIL_W + frac)) - 1;
    return (v > top) ? top : v;
  endfunction

  function automatic longint unsigned lm_xorshift(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // History of one data job. A live FIRST_PHOTON bin takes the proposed
  // value of lm_coates_hist at F = LM_HIST_F and the ideal value at any other
  // F or when asked. A nonzero perturb seed moves every live FIRST_PHOTON value by -1,
  // 0 or +1 LSB at random.
  function automatic lm_history lm_history_job(lm_cfg cfg, longint h[], int early, lm_template tpl,
                                               lm_refine_set rs);
    lm_history hist;
    int n;
    longint d, e, top;
    bit is_dead;
    longint unsigned state;

    hist = new();
    n = cfg.num_bins();
    hist.frac = rs.frac;
    hist.cap = rs.cap;
    hist.nomb = rs.nomb[cfg.size_code];
    hist.nomb_gain = rs.nomb_gain;
    hist.halvings = 0;
    hist.tshift = (tpl != null) ? tpl.tshift : 0;
    hist.bn_override = rs.bn_override;
    hist.keep_streaming = rs.keep_streaming;
    hist.h = new[n];
    hist.t = new[MDT_TPL_LEN];
    foreach (hist.t[i]) hist.t[i] = (tpl != null && i < tpl.samples.size()) ? tpl.samples[i] : 0;
    top = (longint'(1) << (MDT_PIL_W + rs.frac)) - 1;
    state = rs.perturb;

    d = cfg.shots - early;
    is_dead = 0;
    for (int k = 0; k < n; k++) begin
      if (!cfg.first_photon) begin
        hist.h[k] = (h[k] << 4) << rs.frac;
        continue;
      end
      e = d - h[k];
      if (is_dead) begin
        hist.h[k] = 0;
      end else if (h[k] > 0 && e <= 0) begin
        hist.h[k] = longint'(65535) << rs.frac;
        is_dead = 1;
      end else if (h[k] == 0 && d <= 0) begin
        hist.h[k] = 0;
        is_dead = 1;
      end else begin
        if (rs.ideal || rs.frac != LM_HIST_F) hist.h[k] = lm_hist_ideal(h[k], e, cfg.shots, rs.frac);
        else hist.h[k] = lm_coates_hist(h[k], e, cfg.shots);
        if (state != 0) begin
          hist.h[k] += longint'(lm_xorshift(state) % 3) - 1;
          if (hist.h[k] < 0) hist.h[k] = 0;
          if (hist.h[k] > top) hist.h[k] = top;
        end
        d = e;
      end
    end
    return hist;
  endfunction

  // X[k] = sum over n < L of t[n] h'[(k + n) mod N]
  function automatic longint lm_xcorr(lm_history hist, int k, int len);
    longint x;
    int n;
    n = hist.h.size();
    x = 0;
    for (int i = 0; i < len && i < MDT_TPL_LEN; i++) x += hist.t[i] * hist.h[(k + i) % n];
    return x;
  endfunction

  // Bn = min(B_N + E, 131,071) and E = 2^max(0, g + r) in FIRST_PHOTON
  // frames. B_N is nomb when the data job halves in the forward transform
  // (H_x >= 1), else max(nomb, 2^(g - e_t + nomb_gain)) with e_t the
  // template shift.
  function automatic longint lm_nom_bound(lm_cfg cfg, longint w2, int gain, longint nomb,
                                          int nomb_gain = LM_NOMB_GAIN, int halvings = 0,
                                          int tshift = 0);
    int r, shift, exponent;
    longint e, size_term, bn;
    size_term = nomb;
    exponent = gain - tshift + nomb_gain;
    if (halvings > 0) size_term = nomb;
    else if (exponent > 17) size_term = LM_DATA_MAX + 1;
    else if (exponent >= 0 && (longint'(1) << exponent) > nomb) size_term = longint'(1) << exponent;
    r = (lm_msb(3 * w2) + 2) / 2;
    shift = gain + r;
    if (shift < 0) shift = 0;
    if (!cfg.first_photon) e = 0;
    else if (shift > 17) e = LM_DATA_MAX + 1;
    else e = longint'(1) << shift;
    bn = size_term + e;
    return (bn > LM_DATA_MAX) ? LM_DATA_MAX : bn;
  endfunction

  // X 2^(g - F) > T without rounding
  function automatic bit lm_exact_above(longint x, int gain, int frac, longint thr);
    int e;
    e = gain - frac;
    if (e >= 0) return lm_shift(x, e) > thr;
    return x > lm_shift(thr, -e);
  endfunction

  // ==========================================================================
  // mdt_pk
  // ==========================================================================
  function automatic bit [MDT_REC_W-1:0] lm_pack_record(int rtype, int chan, int index, int flags,
                                                        int gain, int frame, longint snr,
                                                        longint range, longint amp);
    bit [MDT_REC_W-1:0] rec;
    rec = '0;
    rec[MDT_REC_TYPE_LSB+:4] = 4'(rtype);
    rec[MDT_REC_CHAN_LSB+:4] = 4'(chan);
    rec[MDT_REC_INDEX_LSB+:2] = 2'(index);
    rec[MDT_REC_FLAGS_LSB+:8] = 8'(flags);
    rec[MDT_REC_GAIN_LSB+:MDT_GAIN_W] = MDT_GAIN_W'(gain);
    rec[MDT_REC_FRAME_LSB+:16] = 16'(frame);
    rec[MDT_REC_SNR_LSB+:16] = 16'(snr);
    rec[MDT_REC_RANGE_LSB+:19] = 19'(range);
    rec[MDT_REC_AMP_LSB+:18] = 18'(amp);
    return rec;
  endfunction

  // Detection floor 16 G CFG_PK_MIN C_max with 8 fraction bits
  function automatic longint lm_floor_value(int pk_min, longint cmax, int gain);
    longint f;
    f = lm_shift(longint'(pk_min) * cmax, gain + 12);
    if (f > 64'h0FFF_FFFF) f = 64'h0FFF_FFFF;
    return f;
  endfunction

  // Separation: a candidate is removed by any other candidate closer than
  // SEP that is larger, or equal and earlier. Past four survivors the
  // smallest goes, the farthest of equal ones first.
  function automatic void lm_separate(longint c[], int cand[$], int sep, ref int kept[$]);
    kept.delete();
    foreach (cand[i]) begin
      bit removed;
      removed = 0;
      foreach (cand[j]) begin
        int spacing;
        if (i == j) continue;
        spacing = (cand[j] > cand[i]) ? cand[j] - cand[i] : cand[i] - cand[j];
        if (spacing >= sep) continue;
        if (c[cand[j]] > c[cand[i]] || (c[cand[j]] == c[cand[i]] && cand[j] < cand[i])) removed = 1;
      end
      if (!removed) kept.push_back(cand[i]);
    end

    // four largest, range order kept
    while (kept.size() > 4) begin
      int drop;
      drop = 0;
      foreach (kept[i]) if (c[kept[i]] <= c[kept[drop]]) drop = i;
      kept.delete(drop);
    end
  endfunction

  // gain: the channel's exponent g in CODED mode; PULSE uses -CFG_FIR_SHIFT
  // hist: the channel's history in CODED mode, null for the streaming
  // decisions of sections 3.5 to 3.8 alone
  function automatic lm_peak_result lm_peak(lm_cfg cfg, lm_pil_result info, lm_weights w,
                                            longint c[], bit asat_any, int chan, int gain = 0,
                                            lm_history hist = null);
    lm_peak_result res;
    int n, nb, win, wlen, seg, flags_ch, flags, k, drop, frac, s;
    longint m, prod, r0, rs, fs, a, b, c0, u, v, q, offset, range, num, snr, den, floor_int, amp;
    int x, y;
    int cand[$];
    bit ok, is_edge;
    longint xl[], xc[], xr[];
    int streaming_lags[$];

    res = new();
    n = cfg.log2n();
    nb = cfg.num_bins();
    res.asat = asat_any;
    res.gain_exp = cfg.coded ? gain : -cfg.fshift;
    res.floor_value = lm_floor_value(cfg.pk_min, w.cmax, res.gain_exp);

    // channel terms
    m = info.bg * w.w1;
    res.mean = lm_sat(lm_shift(m, res.gain_exp + 4), 28);
    prod = info.bg * w.w2;
    x = 0;
    while (prod >= (longint'(1) << (28 + 2 * x))) x++;
    r0 = lm_isqrt(prod >> (2 * x));
    y = x + res.gain_exp;
    floor_int = res.floor_value >>> 8;
    if (floor_int > LM_DATA_MAX) floor_int = LM_DATA_MAX;

    // segment thresholds with the floor
    for (int s = 0; s < LM_SEGMENTS; s++) begin
      if (info.dseg[s] > 0) rs = (longint'(cfg.shots) << 16) / info.dseg[s];
      else rs = (longint'(1) << 28) - 1;
      fs = lm_isqrt(rs);
      res.sigma[s] = lm_shift(r0 * fs, y);
      if (res.sigma[s] > 64'h0FFF_FFFF) res.sigma[s] = 64'h0FFF_FFFF;
      res.thr[s] = lm_sat18((res.mean + ((cfg.pk_k * res.sigma[s]) >>> 4)) >>> 8);
      if (cfg.pk_min > 0 && floor_int > res.thr[s]) res.thr[s] = floor_int;
    end

    // channel flags
    flags_ch = 0;
    if (info.hsat) flags_ch |= 1 << MDT_RFLAG_HSAT;
    if (info.clamp || info.nobg) flags_ch |= 1 << MDT_RFLAG_CLAMP;
    if (asat_any && !cfg.notpl) flags_ch |= 1 << MDT_RFLAG_ASAT;
    if (cfg.notpl) flags_ch |= 1 << MDT_RFLAG_NOTPL;
    if (info.nobg) flags_ch |= 1 << MDT_RFLAG_NOBG;

    // candidates after the lag limit and the dead window, then separation
    wlen = cfg.coded ? w.len : 16;
    win  = (wlen < 1) ? 1 : wlen;
    res.refined = cfg.coded && hist != null && !(info.nobg || cfg.notpl);
    res.covf = 0;
    res.bn = 0;
    res.nominated = 0;
    frac = (hist != null) ? hist.frac : 0;
    if (res.refined) begin
      if (hist.bn_override >= 0) res.bn = lm_nom_bound(cfg, w.w2, res.gain_exp, hist.bn_override, -64);
      else
        res.bn = lm_nom_bound(cfg, w.w2, res.gain_exp, hist.nomb, hist.nomb_gain, hist.halvings,
                              hist.tshift);

      // nomination into the candidate table
      for (k = 0; k < nb; k++) begin
        seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
        if (k > nb - w.len) continue;
        if (info.dead && k + win >= info.first_dead) continue;
        if (c[k] + res.bn <= res.thr[seg]) continue;
        if (k > 0 && c[k] + 2 * res.bn < c[k-1]) continue;
        if (k < nb - 1 && c[k] + 2 * res.bn <= c[k+1]) continue;
        res.nominated++;
        res.table_lags.push_back(k);
        if (res.table_lags.size() > hist.cap) begin
          drop = 0;
          foreach (res.table_lags[i]) if (c[res.table_lags[i]] <= c[res.table_lags[drop]]) drop = i;
          if (hist.keep_streaming) streaming_lags.push_back(res.table_lags[drop]);
          res.table_lags.delete(drop);
          res.covf = 1;
        end
      end

      // exact values and the final selection
      xl = new[nb];
      xc = new[nb];
      xr = new[nb];
      foreach (res.table_lags[i]) begin
        k = res.table_lags[i];
        xl[k] = lm_xcorr(hist, (k + nb - 1) % nb, w.len);
        xc[k] = lm_xcorr(hist, k, w.len);
        xr[k] = lm_xcorr(hist, (k + 1) % nb, w.len);
        seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
        ok  = lm_exact_above(xc[k], res.gain_exp, frac, res.thr[seg]);
        if (k > 0 && xc[k] < xl[k]) ok = 0;
        if (k < nb - 1 && xc[k] <= xr[k]) ok = 0;
        if (ok) cand.push_back(k);
      end

      // Study variant: lags beyond the table are decided on their streaming
      // values, scaled to the units of X
      foreach (streaming_lags[i]) begin
        k = streaming_lags[i];
        xl[k] = lm_shift(c[(k + nb - 1) % nb], frac - res.gain_exp);
        xc[k] = lm_shift(c[k], frac - res.gain_exp);
        xr[k] = lm_shift(c[(k + 1) % nb], frac - res.gain_exp);
        seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
        ok  = c[k] > res.thr[seg];
        if (k > 0 && c[k] < c[k-1]) ok = 0;
        if (k < nb - 1 && c[k] <= c[k+1]) ok = 0;
        if (ok) cand.push_back(k);
      end
      cand.sort();
      lm_separate(xc, cand, cfg.pk_sep, res.lags);
    end else if (!(info.nobg || cfg.notpl)) begin
      for (k = 0; k < nb; k++) begin
        seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
        ok  = c[k] > res.thr[seg];
        if (k > 0 && c[k] < c[k-1]) ok = 0;
        if (k < nb - 1 && c[k] <= c[k+1]) ok = 0;
        if (cfg.coded && k > nb - w.len) ok = 0;
        if (info.dead && k + win >= info.first_dead) ok = 0;
        if (ok) cand.push_back(k);
      end
      lm_separate(c, cand, cfg.pk_sep, res.lags);
    end
    if (res.covf) flags_ch |= 1 << LM_RFLAG_COVF;

    // records
    foreach (res.lags[i]) begin
      k = res.lags[i];
      seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
      is_edge = (k == 0) || (k == nb - 1) || (!cfg.coded && k > nb - 16);
      if (res.refined) begin
        c0  = xc[k];
        amp = lm_sat18(lm_shift(c0, res.gain_exp - frac));
      end else begin
        c0  = c[k];
        amp = c0;
      end
      offset = 0;
      if (!is_edge) begin
        a = res.refined ? xl[k] : c[k-1];
        b = res.refined ? xr[k] : c[k+1];
        u = (b >= a) ? b - a : a - b;
        v = 2 * c0 - a - b;

        // Refined values keep only the top 27 bits of v in the quotient, so
        // the divider keeps its width. Streaming values never shift.
        s = res.refined ? lm_msb(v) - 26 : 0;
        if (s < 0) s = 0;
        q = (256 * (u >> s) + (v >> s)) / (2 * (v >> s));
        offset = (b >= a) ? q : -q;
      end
      range = 256 * k + offset;
      num   = 256 * amp - res.mean;
      den   = (res.floor_value > res.sigma[seg]) ? res.floor_value : res.sigma[seg];
      if (num <= 0) snr = 0;
      else if (num >= 256 * den) snr = 65535;
      else snr = (256 * num) / den;
      flags = flags_ch | (is_edge ? (1 << MDT_RFLAG_EDGE) : 0);
      res.records.push_back(
          lm_pack_record(MDT_REC_TYPE_ECHO, chan, i, flags, res.gain_exp, cfg.frame, snr, range, amp
          ));
    end
    if (res.lags.size() == 0)
      res.records.push_back(lm_pack_record(
                            MDT_REC_TYPE_NONE, chan, 0, flags_ch, 0, cfg.frame, 0, 0, 0));
    return res;
  endfunction

  // ==========================================================================
  // Whole lane for one data job
  // ==========================================================================
  // tpl is the lane's stored template (null before the first template job).
  // accepted is the channel's accepted count A; below 0 the histogram sum
  // stands for it.
  // rs gives the refinement constants, null for those of mdt_defs.vh
  function automatic lm_peak_result lm_channel(lm_cfg cfg, longint h[], int early, int chan,
                                               lm_template tpl, longint accepted = -1,
                                               lm_refine_set rs = null);
    lm_pil_result info;
    lm_vec corr;
    lm_weights w;
    lm_plan plan;
    longint d[];
    lm_peak_result res;
    lm_history hist;

    if (accepted < 0) begin
      accepted = 0;
      foreach (h[k]) accepted += h[k];
    end
    info = lm_pil(cfg, h, early, chan, 0);
    d = info.c;
    plan = null;
    if (!cfg.coded) begin
      corr = lm_fir(cfg, d, info.asat);
      w = lm_pulse_weights(cfg);
    end else if (tpl != null) begin
      plan = lm_data_plan(cfg, lm_data_bound(cfg, accepted, early), tpl);
      corr = lm_coded(cfg, d, info.asat, tpl, plan);
      w = tpl.weights;
    end else begin
      // A CODED frame without a valid template always carries NOTPL, so
      // no record is defined for a CODED channel that has neither
      if (!cfg.notpl) begin
        $display("TEST FAILED: lane model given a CODED channel with no template and no NOTPL");
        $fatal(1);
      end
      corr = new(d.size());
      corr.asat = info.asat;
      w = new();
      w.w1 = 0;
      w.w2 = 0;
      w.len = 0;
      w.cmax = 0;
    end
    hist = null;
    if (plan != null && rs != null && rs.enable && rs.frac >= 0) begin
      hist = lm_history_job(cfg, h, early, tpl, rs);
      hist.halvings = plan.fwd_exp;
    end
    res = lm_peak(cfg, info, w, corr.re, corr.any_asat(), chan, (plan != null) ? plan.gain : 0,
                  hist);
    res.plan = plan;
    return res;
  endfunction

endpackage
