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
//   lm_template_job(cfg, t) template spectrum, tsat, W1, W2, L (lm_template)
//   lm_ffw / lm_xsp / lm_fiv  the three transform units on one job
//   lm_coded(cfg, d, asat, tpl)  CODED correlation of one data job
//   lm_peak(cfg, info, weights, c, asat_any, chan)  records (lm_peak_result)
//   lm_channel(cfg, h, early, chan, tpl)  whole lane for one data job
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

  // Floor of v * 2^e for either sign of e
  function automatic longint lm_shift(longint v, int e);
    if (e >= 0) return v <<< e;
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
  endclass

  class lm_peak_result;
    bit     [MDT_REC_W-1:0] records      [          $];
    longint                 mean;
    longint                 sigma        [LM_SEGMENTS];
    longint                 thr          [LM_SEGMENTS];
    int                     gain_exp;
    int                     lags         [          $];
    bit                     asat;
    bit                     asat_defined;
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
    w.len = MDT_TAPS;
    return w;
  endfunction

  function automatic lm_weights lm_template_weights(longint t[]);
    lm_weights w;
    w = new();
    w.w1 = 0;
    w.w2 = 0;
    w.len = 0;
    foreach (t[i]) begin
      w.w1 += t[i];
      w.w2 += t[i] * t[i];
      if (t[i] != 0) w.len = (i + 1 > 511) ? 511 : i + 1;
    end
    return w;
  endfunction

  // ==========================================================================
  // Transform building blocks
  // ==========================================================================
  // Halving with rounding when the stage scales
  function automatic longint lm_stage_round(longint v, bit scale);
    return scale ? ((v + 1) >>> 1) : v;
  endfunction

  // One SDF butterfly stage in job-relative positions. The output position
  // equals the input position: sums fill the first half of each 2D block and
  // differences the second, as the feedback memory delivers them.
  function automatic void lm_sdf_stage(lm_vec v, int k, bit type2, bit inverse, bit scale);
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
        hit_s = lm_sat18_hit(sre) | lm_sat18_hit(sim);
        hit_d = lm_sat18_hit(dre) | lm_sat18_hit(dim);
        v.re[pa] = lm_sat18(sre);
        v.im[pa] = lm_sat18(sim);
        v.re[pb] = lm_sat18(dre);
        v.im[pb] = lm_sat18(dim);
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

  function automatic void lm_twiddle_slot(lm_vec v, int s, bit inverse);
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
      yre = (pre + 16384) >>> 15;
      yim = (pim + 16384) >>> 15;
      v.asat[p] = v.asat[p] | lm_sat18_hit(yre) | lm_sat18_hit(yim);
      v.re[p] = lm_sat18(yre);
      v.im[p] = lm_sat18(yim);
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
  // mdt_ffw, mdt_xsp, mdt_fiv in CODED mode
  // ==========================================================================
  // Input d[] of one job in stream order; output in stream (bit-reversed) order
  function automatic lm_vec lm_ffw(lm_cfg cfg, longint d[], bit asat_in[], bit template_job);
    lm_vec v;
    int l;
    longint x;
    l = cfg.log2n();
    v = new(d.size());
    foreach (d[i]) begin
      x = template_job ? 4 * d[i] : d[i];
      v.re[i] = lm_sat18(x);
      v.asat[i] = asat_in[i] | lm_sat18_hit(x);
    end
    for (int k = l - 1; k >= 0; k--) begin
      lm_sdf_stage(v, k, ((k + l) % 2) == 0, 0, ((cfg.sfwd >> k) & 1) != 0);
      if (lm_slot_at(k, l)) lm_twiddle_slot(v, k, 0);
    end
    return v;
  endfunction

  function automatic lm_vec lm_fiv(lm_cfg cfg, lm_vec z);
    lm_vec v;
    int l;
    l = cfg.log2n();
    v = z.copy();
    for (int k = 0; k < l; k++) begin
      if (lm_slot_at(k, l)) lm_twiddle_slot(v, k, 1);
      lm_sdf_stage(v, k, ((k + l) % 2) == 1 && k >= 1, 1, ((cfg.sinv >> k) & 1) != 0);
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
      d[i] = (i < t.size()) ? t[i] : 0;
      a[i] = 0;
    end
    tpl = new();
    tpl.weights = lm_template_weights(d);
    tpl.size_code = cfg.size_code;
    tpl.sfwd = cfg.sfwd;
    x = lm_ffw(cfg, d, a, 1);
    tpl.spec = new(n);
    tpl.tsat = 0;
    foreach (x.re[j]) begin
      tpl.spec.re[j] = x.re[j];
      tpl.spec.im[j] = lm_sat18(-x.im[j]);
      tpl.tsat |= x.asat[j] | lm_sat18_hit(-x.im[j]);
    end
    return tpl;
  endfunction

  function automatic lm_vec lm_xsp(lm_cfg cfg, lm_vec x, lm_template tpl);
    lm_vec y;
    int s;
    longint pre, pim, yre, yim;
    y = new(x.re.size());
    s = cfg.xshift + 2;
    foreach (x.re[j]) begin
      pre = x.re[j] * tpl.spec.re[j] - x.im[j] * tpl.spec.im[j];
      pim = x.re[j] * tpl.spec.im[j] + x.im[j] * tpl.spec.re[j];
      yre = (pre + (longint'(1) << (s - 1))) >>> s;
      yim = (pim + (longint'(1) << (s - 1))) >>> s;
      y.re[j] = lm_sat18(yre);
      y.im[j] = lm_sat18(yim);
      y.asat[j] = x.asat[j] | lm_sat18_hit(yre) | lm_sat18_hit(yim) | tpl.tsat;
    end
    return y;
  endfunction

  function automatic lm_vec lm_coded(lm_cfg cfg, longint d[], bit asat_in[], lm_template tpl);
    lm_vec x, z;
    x = lm_ffw(cfg, d, asat_in, 0);
    z = lm_xsp(cfg, x, tpl);
    return lm_fiv(cfg, z);
  endfunction

  // ==========================================================================
  // mdt_pk
  // ==========================================================================
  function automatic int lm_gain_exp(lm_cfg cfg);
    int n, mask;
    if (!cfg.coded) return -cfg.fshift;
    n = cfg.log2n();
    mask = (1 << n) - 1;
    return n - 2 * lm_pop(cfg.sfwd & mask, n) - cfg.xshift - lm_pop(cfg.sinv & mask, n);
  endfunction

  function automatic bit [MDT_REC_W-1:0] lm_pack_record(int rtype, int chan, int index, int flags,
                                                        int frame, longint snr, longint range,
                                                        longint amp);
    bit [MDT_REC_W-1:0] rec;
    rec = '0;
    rec[MDT_REC_TYPE_LSB+:4] = 4'(rtype);
    rec[MDT_REC_CHAN_LSB+:4] = 4'(chan);
    rec[MDT_REC_INDEX_LSB+:2] = 2'(index);
    rec[MDT_REC_FLAGS_LSB+:8] = 8'(flags);
    rec[MDT_REC_FRAME_LSB+:16] = 16'(frame);
    rec[MDT_REC_SNR_LSB+:16] = 16'(snr);
    rec[MDT_REC_RANGE_LSB+:19] = 19'(range);
    rec[MDT_REC_AMP_LSB+:18] = 18'(amp);
    return rec;
  endfunction

  function automatic lm_peak_result lm_peak(lm_cfg cfg, lm_pil_result info, lm_weights w,
                                            longint c[], bit asat_any, int chan);
    lm_peak_result res;
    int n, nb, win, wlen, seg, count, pend, flags_ch, flags, k;
    longint m, prod, r0, rs, fs, a, b, c0, u, v, q, offset, range, num, snr;
    int x, y;
    bit cand, is_edge;

    res = new();
    n = cfg.log2n();
    nb = cfg.num_bins();
    res.asat = asat_any;
    res.asat_defined = 1;
    res.gain_exp = lm_gain_exp(cfg);

    // channel terms
    m = info.bg * w.w1;
    res.mean = lm_sat(lm_shift(m, res.gain_exp + 4), 36);
    prod = info.bg * w.w2;
    x = 0;
    while (prod >= (longint'(1) << (28 + 2 * x))) x++;
    r0 = lm_isqrt(prod >> (2 * x));
    y  = x + res.gain_exp;

    // segment thresholds
    for (int s = 0; s < LM_SEGMENTS; s++) begin
      if (info.dseg[s] > 0) rs = (longint'(cfg.shots) << 16) / info.dseg[s];
      else rs = (longint'(1) << 28) - 1;
      fs = lm_isqrt(rs);
      res.sigma[s] = lm_shift(r0 * fs, y);
      if (res.sigma[s] > 64'hFFFF_FFFF) res.sigma[s] = 64'hFFFF_FFFF;
      res.thr[s] = lm_sat18((res.mean + ((cfg.pk_k * res.sigma[s]) >>> 4)) >>> 8);
    end

    // channel flags
    flags_ch = 0;
    if (info.hsat) flags_ch |= 1 << MDT_RFLAG_HSAT;
    if (info.clamp || info.nobg) flags_ch |= 1 << MDT_RFLAG_CLAMP;
    if (asat_any && !cfg.notpl) flags_ch |= 1 << MDT_RFLAG_ASAT;
    if (cfg.notpl) flags_ch |= 1 << MDT_RFLAG_NOTPL;
    if (info.nobg) flags_ch |= 1 << MDT_RFLAG_NOBG;

    // candidates, separation, first four
    wlen  = cfg.coded ? w.len : 16;
    win   = (wlen < 1) ? 1 : wlen;
    count = 0;
    pend  = -1;
    if (!(info.nobg || cfg.notpl)) begin
      for (k = 0; k < nb; k++) begin
        seg  = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
        cand = c[k] > res.thr[seg];
        if (k > 0 && c[k] < c[k-1]) cand = 0;
        if (k < nb - 1 && c[k] <= c[k+1]) cand = 0;
        if (cfg.coded && k > nb - w.len) cand = 0;
        if (info.dead && k + win >= info.first_dead) cand = 0;
        if (!cand || count == 4) continue;
        if (pend < 0) begin
          pend = k;
        end else if (k - pend < cfg.pk_sep) begin
          if (c[k] > c[pend]) pend = k;
        end else begin
          res.lags.push_back(pend);
          count++;
          pend = (count < 4) ? k : -1;
        end
      end
      if (pend >= 0 && count < 4) begin
        res.lags.push_back(pend);
        count++;
      end
    end

    // records
    foreach (res.lags[i]) begin
      k = res.lags[i];
      seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
      is_edge = (k == 0) || (k == nb - 1) || (!cfg.coded && k > nb - 16);
      c0 = c[k];
      offset = 0;
      if (!is_edge) begin
        a = c[k-1];
        b = c[k+1];
        u = (b >= a) ? b - a : a - b;
        v = 2 * c0 - a - b;
        q = (256 * u + v) / (2 * v);
        offset = (b >= a) ? q : -q;
      end
      range = 256 * k + offset;
      num   = 256 * c0 - res.mean;
      if (num <= 0) snr = 0;
      else if (num >= 256 * res.sigma[seg]) snr = 65535;
      else snr = (256 * num) / res.sigma[seg];
      flags = flags_ch | (is_edge ? (1 << MDT_RFLAG_EDGE) : 0);
      res.records.push_back(lm_pack_record(
                            MDT_REC_TYPE_ECHO, chan, i, flags, cfg.frame, snr, range, c0));
    end
    if (res.lags.size() == 0)
      res.records.push_back(lm_pack_record(MDT_REC_TYPE_NONE, chan, 0, flags_ch, cfg.frame, 0, 0, 0
                            ));
    return res;
  endfunction

  // ==========================================================================
  // Whole lane for one data job
  // ==========================================================================
  // tpl is the lane's stored template (null before the first template job).
  function automatic lm_peak_result lm_channel(lm_cfg cfg, longint h[], int early, int chan,
                                               lm_template tpl);
    lm_pil_result info;
    lm_vec corr;
    lm_weights w;
    longint d[];
    lm_peak_result res;

    info = lm_pil(cfg, h, early, chan, 0);
    d = info.c;
    if (!cfg.coded) begin
      corr = lm_fir(cfg, d, info.asat);
      w = lm_pulse_weights(cfg);
    end else if (tpl != null) begin
      corr = lm_coded(cfg, d, info.asat, tpl);
      w = tpl.weights;
    end else begin
      corr = new(d.size());
      corr.asat = info.asat;
      w = new();
      w.w1 = 0;
      w.w2 = 0;
      w.len = 0;
    end
    res = lm_peak(cfg, info, w, corr.re, corr.any_asat(), chan);
    if (cfg.coded && !cfg.notpl && tpl == null) res.asat_defined = 0;
    return res;
  endfunction

endpackage
