// ============================================================================
// mdt_ref_model.sv : transaction-level reference model of one frame
// ============================================================================

package mdt_ref_pkg;

  import mdt_dv_pkg::*;

  localparam NC = 16;
  localparam MAX_BINS = 2048;
  localparam SEGMENTS = 16;
  localparam DATA_MAX = 131071;
  localparam DATA_MIN = -131072;
  // fraction bits of the product and the inverse transform
  localparam INV_FRAC = MDT_IFRAC_W;
  localparam INV_W = MDT_IDATA_W;

  typedef struct {
    longint re;
    longint im;
    bit     asat;
  } cplx_t;

  typedef cplx_t block_t[];

  // ==========================================================================
  // Integer helpers
  // ==========================================================================
  function automatic int msb(longint unsigned x);
    for (int i = 63; i >= 0; i--) if (x[i]) return i;
    return -1;
  endfunction

  function automatic longint unsigned isqrt(longint unsigned x);
    longint unsigned r, bit_value;
    r = 0;
    bit_value = 64'd1 << 62;
    while (bit_value > x) bit_value = bit_value >> 2;
    while (bit_value != 0) begin
      if (x >= r + bit_value) begin
        x = x - (r + bit_value);
        r = (r >> 1) + bit_value;
      end else begin
        r = r >> 1;
      end
      bit_value = bit_value >> 2;
    end
    return r;
  endfunction

  // Results and flags come back as return values only: this simulator can
  // lose the write-back of an inout argument.
  function automatic longint sat_value(longint v, int width);
    longint hi, lo;
    hi = (longint'(1) <<< (width - 1)) - 1;
    lo = -(longint'(1) <<< (width - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic bit sat_hit(longint v, int width);
    return sat_value(v, width) != v;
  endfunction

  // floor(v * 2^e) for either sign of e
  function automatic longint scale_pow2(longint v, int e);
    if (e >= 0) return v <<< e;
    if (-e >= 63) return (v < 0) ? -1 : 0;
    return v >>> (-e);
  endfunction

  function automatic int popcount(int value, int bits);
    int n;
    n = 0;
    for (int i = 0; i < bits; i++) n += (value >> i) & 1;
    return n;
  endfunction

  // v / 2^s rounded half to even
  function automatic longint round_even(longint v, int s);
    longint q, r, half;
    if (s <= 0) return v;
    q    = v >>> s;
    r    = v - (q <<< s);
    half = longint'(1) <<< (s - 1);
    if (r > half || (r == half && q[0])) q++;
    return q;
  endfunction

  typedef bit [127:0] wide_t;

  // Least H >= 0 with x <= LIM 2^(H + base)
  function automatic int least_exp(wide_t x, int base);
    for (int h = 0; h < 100; h++) if (x <= (wide_t'(MDT_SCALE_LIM) << (h + base))) return h;
    return 100;
  endfunction

  function automatic wide_t wide_min(wide_t a, wide_t b);
    return (a < b) ? a : b;
  endfunction

  // 256 log2 x bounded below (lgd) and above (lgu), Interface Specification 9.1
  function automatic longint log_lower(longint x);
    int p, m;
    p = msb(x);
    m = (p <= 8) ? int'((x << (8 - p)) - 256) : int'((x >> (p - 8)) - 256);
    return 256 * p + longint'($floor(256.0 * $ln(1.0 + m / 256.0) / $ln(2.0)));
  endfunction

  function automatic longint log_upper(longint x);
    int p, m;
    if (x <= 0) return 0;
    p = msb(x);
    m = (p <= 8) ? int'((x << (8 - p)) - 256) : int'((x >> (p - 8)) - 256);
    if (m == 255) return 256 * (p + 1);
    return 256 * p + longint'($ceil(256.0 * $ln(1.0 + (m + 1) / 256.0) / $ln(2.0)));
  endfunction

  function automatic int bit_reverse(int value, int bits);
    int r;
    r = 0;
    for (int i = 0; i < bits; i++) r |= ((value >> i) & 1) << (bits - 1 - i);
    return r;
  endfunction

  class mdt_ref_model;

    // ========================================================================
    // Frame inputs
    // ========================================================================
    mdt_cfg_t          cfg;
    bit                scale_auto;
    int                pk_min;
    int                frame_no;
    bit                notpl;
    int                first_shot;
    mdt_shot_t         shots         [          $];
    mdt_evt_t          events        [          $];

    // ========================================================================
    // Template state kept across frames
    // ========================================================================
    int                tpl_staged    [MDT_TPL_LEN];
    int                tpl_commit    [MDT_TPL_LEN];
    bit                tpl_valid;
    bit                tpl_stale;
    int                tpl_size;
    int                tpl_fwd;
    bit                tpl_auto;
    bit                tpl_made;
    longint            tpl_tmax;
    longint            tpl_tsum;
    int                tpl_shift;
    longint            tpl_sum_bound;
    longint            tpl_max_bound;
    int                tpl_fwd_exp;
    longint            tpl_peak;
    cplx_t             tpl_spec      [   MAX_BINS];
    bit                tpl_sat;
    longint            tpl_w1;
    longint            tpl_w2;
    int                tpl_len;
    longint            tpl_cmax;
    int                tpl_jobs;

    // ========================================================================
    // Acquisition results
    // ========================================================================
    int                hist          [         NC] [MAX_BINS];
    int                accepted      [         NC];
    int                oog           [         NC];
    int                early         [         NC];
    int                sat_bins;
    bit                hsat          [         NC];
    int                last_accept;

    // ========================================================================
    // Lane results
    // ========================================================================
    int                pil           [         NC] [MAX_BINS];
    bit                pil_asat      [         NC] [MAX_BINS];
    bit                clamp         [         NC];
    int                clamp_bin     [         NC];
    bit                dead          [         NC];
    int                first_dead    [         NC];
    int                dseg          [         NC] [SEGMENTS];
    bit                nobg          [         NC];
    longint            bg            [         NC];
    int                corr          [         NC] [MAX_BINS];
    bit                asat          [         NC];
    longint            w1,                                     w2;
    int                wlen;
    longint            cmax;
    int                gain          [         NC];
    // gain of the channel filtered last
    int                gain_exp;
    int                fwd_plan      [         NC];
    int                inv_plan      [         NC];
    int                xsp_shift     [         NC];

    // ========================================================================
    // Expected records per channel
    // ========================================================================
    logic      [127:0] expect_recs   [         NC] [       $];
    int                total_records;
    int                echoes_total;

    // pile-up tables of the Lane Front datasheet
    longint            tab_r         [        129];
    longint            tab_g         [        129];
    longint            tab_k         [         12];
    int                tw_cos        [       2048];
    int                tw_sin        [       2048];

    function new();
      for (int i = 0; i <= 128; i++) begin
        tab_r[i] = ((longint'(1) << 28) + 128 + i) / (2 * (128 + i));
        tab_g[i] = longint'($floor(4194304.0 * $ln(1.0 + i / 128.0) + 0.5));
      end
      for (int k = 0; k < 12; k++) tab_k[k] = longint'($floor(4194304.0 * k * $ln(2.0) + 0.5));
      for (int e = 0; e < 2048; e++) begin
        tw_cos[e] = int'($floor(32768.0 * $cos(6.283185307179586 * e / 2048.0) + 0.5));
        tw_sin[e] = int'($floor(32768.0 * $sin(6.283185307179586 * e / 2048.0) + 0.5));
      end
      for (int i = 0; i < MDT_TPL_LEN; i++) begin
        tpl_staged[i] = 0;
        tpl_commit[i] = 0;
      end
      reset();
    endfunction

    // Block reset: template valid bit and stored weights cleared
    function void reset();
      tpl_valid = 0;
      tpl_stale = 1;
      tpl_made  = 0;
      tpl_sat   = 0;
      tpl_w1    = 0;
      tpl_w2    = 0;
      tpl_len   = 0;
      tpl_cmax  = 0;
      tpl_jobs  = 0;
    endfunction

    // ========================================================================
    // Firmware side: template staging and LOAD_TPL
    // ========================================================================
    function void tpl_write(int index, int value);
      tpl_staged[index&255] = value;
    endfunction

    // LOAD_TPL, then the statistics scan of the committed buffer
    function void tpl_load();
      int swap[MDT_TPL_LEN];
      swap       = tpl_commit;
      tpl_commit = tpl_staged;
      tpl_staged = swap;
      tpl_valid  = 1;
      tpl_stale  = 1;
      tpl_tmax   = 0;
      tpl_tsum   = 0;
      for (int i = 0; i < MDT_TPL_LEN; i++) begin
        longint mag;
        mag = (tpl_commit[i] < 0) ? -longint'(tpl_commit[i]) : longint'(tpl_commit[i]);
        if (mag > tpl_tmax) tpl_tmax = mag;
        tpl_tsum += mag;
      end
    endfunction

    // ========================================================================
    // Frame interface
    // ========================================================================
    // Preparation: NOTPL and the template job follow from the template state
    function void frame_begin(mdt_cfg_t frame_cfg, int number, int first);
      cfg        = frame_cfg;
      scale_auto = frame_cfg.scale_auto;
      pk_min     = int'(frame_cfg.pkmin);
      frame_no   = number;
      first_shot = first;
      notpl      = cfg_coded(cfg) && !tpl_valid;
      shots.delete();
      events.delete();
      // stale rule: N, AUTO and, with AUTO clear, the forward mask
      if (cfg_coded(
              cfg
          ) && tpl_valid && (tpl_stale || !tpl_made || tpl_size != cfg_bins(
              cfg
          ) || tpl_auto != scale_auto || (!scale_auto && tpl_fwd != int'(cfg.sfwd))))
        template_job();
    endfunction

    function void add_shot(mdt_shot_t shot);
      shots.push_back(shot);
    endfunction

    function void add_event(mdt_evt_t ev);
      events.push_back(ev);
    endfunction

    function int shot_index(int id);
      return (id - first_shot) & 16'hFFFF;
    endfunction

    function void frame_end();
      acquire();
      for (int c = 0; c < NC; c++) begin
        expect_recs[c].delete();
        if (!cfg.chen[c]) continue;
        front_end(c);
        if (cfg_coded(cfg)) correlate(c);
        else matched_filter(c);
      end
      total_records = 0;
      echoes_total  = 0;
      for (int c = 0; c < NC; c++) begin
        if (!cfg.chen[c]) continue;
        peaks(c);
        total_records += expect_recs[c].size();
      end
    endfunction

    // ========================================================================
    // Acquisition: gating, first photon, bin mapping, saturation
    // ========================================================================
    function void acquire();
      int n, shift, close_at, idx;
      bit used[NC][int];
      n     = cfg_bins(cfg);
      shift = int'(cfg.binw);
      for (int c = 0; c < NC; c++) begin
        accepted[c] = 0;
        oog[c]      = 0;
        early[c]    = 0;
        hsat[c]     = 0;
        for (int b = 0; b < MAX_BINS; b++) hist[c][b] = 0;
      end
      last_accept = -1;

      foreach (events[i]) begin
        mdt_evt_t ev;
        int c, bin, ts;
        ev  = events[i];
        c   = int'(ev.chan);
        idx = shot_index(int'(ev.shot));
        if (!ev.valid || !cfg.chen[c]) continue;
        if (idx >= int'(cfg.shots) || idx >= shots.size()) continue;

        // the cycle K after the fire is the last one that takes an event
        close_at = cfg_close_cycles(cfg, int'(shots[idx].dither));
        if (int'(ev.rel) > close_at || int'(ev.rel) < 1) continue;

        if (cfg_first(cfg)) begin
          if (used[c].exists(idx)) continue;
          used[c][idx] = 1;
        end

        ts = int'(ev.ts);
        if (ts < int'(cfg.gate)) begin
          if (cfg_first(cfg)) early[c]++;
          continue;
        end
        bin = (ts - int'(cfg.gate)) >> shift;
        if (bin >= n) begin
          oog[c]++;
          continue;
        end
        accepted[c]++;
        if (hist[c][bin] < MDT_CNT_MAX) hist[c][bin]++;
        if (int'(ev.cycle) > last_accept) last_accept = int'(ev.cycle);
      end

      sat_bins = 0;
      for (int c = 0; c < NC; c++) begin
        if (!cfg.chen[c]) continue;
        for (int b = 0; b < n; b++) begin
          if (hist[c][b] == MDT_CNT_MAX) begin
            sat_bins++;
            hsat[c] = 1;
          end
        end
      end
    endfunction

    // ========================================================================
    // Lane front: Coates correction, clamp, dead bins, summary, background
    // ========================================================================
    // Unlimited result; the caller limits it to 65,535
    function longint coates(int h, int e, int s);
      longint rw, p, y, z, zn, lnv, cr, c;
      int ke, me, i, f, pz, kz, j, t;
      ke  = msb(e);
      me  = (e << (11 - ke)) & 12'h7FF;
      i   = me >> 4;
      f   = me & 15;
      rw  = 16 * tab_r[i] - (tab_r[i] - tab_r[i+1]) * f;
      p   = longint'(h) * rw;
      y   = p >>> ke;
      z   = y + (longint'(1) << 24);
      pz  = msb(z);
      kz  = pz - 24;
      zn  = (z << (35 - pz)) & ((longint'(1) << 36) - 1);
      j   = int'((zn >> 28) & 127);
      t   = int'((zn >> 14) & 16'h3FFF);
      lnv = tab_k[kz] + tab_g[j] + (((tab_g[j+1] - tab_g[j]) * t) >>> 14);
      cr  = longint'(s) * lnv;
      c   = (cr + (longint'(1) << 17)) >>> 18;
      return c;
    endfunction

    function void front_end(int c);
      int n, seg_len, d, e, s, h, m;
      bit is_dead;
      longint sums[$];
      n             = cfg_bins(cfg);
      seg_len       = n / SEGMENTS;
      s             = int'(cfg.shots);
      clamp[c]      = 0;
      clamp_bin[c]  = 0;
      dead[c]       = 0;
      first_dead[c] = 0;
      d             = s - early[c];
      is_dead       = 0;
      for (int b = 0; b < n; b++) begin
        bit sat, live;
        longint corrected;
        h    = hist[c][b];
        sat  = 0;
        live = 0;
        if (!cfg_first(cfg)) begin
          pil[c][b] = h << 4;
          live      = 1;
        end else begin
          e = d - h;
          if (is_dead) begin
            pil[c][b] = 0;
          end else if (h > 0 && e <= 0) begin
            clamp[c]     = 1;
            clamp_bin[c] = b;
            pil[c][b]    = 65535;
            is_dead      = 1;
          end else if (h == 0 && d <= 0) begin
            pil[c][b] = 0;
            is_dead   = 1;
            if (!dead[c]) begin
              dead[c]       = 1;
              first_dead[c] = b;
            end
          end else begin
            corrected = coates(h, e, s);
            sat       = corrected > 65535;
            pil[c][b] = sat ? 65535 : int'(corrected);
            live      = 1;
            d         = e;
          end
          if (is_dead && !live && !(clamp[c] && clamp_bin[c] == b) && !dead[c]) begin
            dead[c]       = 1;
            first_dead[c] = b;
          end
        end
        pil_asat[c][b] = sat;
        if (b % seg_len == seg_len - 1) dseg[c][b/seg_len] = !cfg_first(cfg) ? s : (live ? e : 0);
      end

      // background: lower median of the clean segment sums
      for (int g = 0; g < SEGMENTS; g++) begin
        longint sum;
        int lo, hi;
        lo = g * seg_len;
        hi = lo + seg_len - 1;
        if (dead[c] && first_dead[c] <= hi) continue;
        if (clamp[c] && clamp_bin[c] >= lo && clamp_bin[c] <= hi) continue;
        sum = 0;
        for (int b = lo; b <= hi; b++) sum += pil[c][b];
        sums.push_back(sum);
      end
      m       = sums.size();
      nobg[c] = (m == 0);
      bg[c]   = 0;
      if (m > 0) begin
        sums.sort();
        bg[c] = sums[(m-1)/2] >> (cfg_log2_bins(cfg) - 8);
      end
    endfunction

    // ========================================================================
    // PULSE: 16-tap matched filter
    // ========================================================================
    function void matched_filter(int c);
      int n, shift;
      longint coef[MDT_TAPS];
      bit sticky;
      n     = cfg_bins(cfg);
      shift = int'(cfg.fshift);
      w1    = 0;
      w2    = 0;
      wlen  = MDT_TAPS;
      cmax  = 0;
      for (int j = 0; j < MDT_TAPS; j++) begin
        coef[j] = longint'(cfg_coef(cfg, j));
        w1 += coef[j];
        w2 += coef[j] * coef[j];
        if ((coef[j] < 0 ? -coef[j] : coef[j]) > cmax) cmax = (coef[j] < 0) ? -coef[j] : coef[j];
      end
      gain[c]  = -shift;
      gain_exp = gain[c];
      sticky   = 0;
      asat[c]  = 0;
      for (int k = 0; k < n; k++) begin
        longint acc;
        acc = 0;
        for (int j = 0; j < MDT_TAPS && k + j < n; j++) acc += coef[j] * longint'(pil[c][k+j]);
        if (shift > 0) acc = (acc + (longint'(1) << (shift - 1))) >>> shift;
        sticky |= sat_hit(acc, MDT_DATA_W) | pil_asat[c][k];
        corr[c][k] = int'(sat_value(acc, MDT_DATA_W));
      end
      asat[c] = sticky;
    endfunction

    // ========================================================================
    // CODED: forward SDF, conjugate template product, inverse SDF
    // ========================================================================
    function cplx_t rescale(cplx_t v, bit halve, int width);
      if (halve) begin
        v.re = round_even(v.re, 1);
        v.im = round_even(v.im, 1);
      end
      v.asat = v.asat | sat_hit(v.re, width) | sat_hit(v.im, width);
      v.re   = sat_value(v.re, width);
      v.im   = sat_value(v.im, width);
      return v;
    endfunction

    function block_t sdf_stage(block_t x, int k, bit type2, bit forward, bit halve, int width);
      int n, d;
      block_t y;
      n = x.size();
      d = 1 << k;
      y = new[n];
      for (int g = 0; g < n; g += 2 * d) begin
        for (int i = 0; i < d; i++) begin
          cplx_t m, a, b, sum, diff;
          int p;
          m = x[g+i];
          a = x[g+d+i];
          p = g + d + i;
          b = a;
          if (type2) begin
            if (forward && ((p >> (k + 1)) & 1)) begin
              b.re = a.im;
              b.im = -a.re;
            end
            if (!forward && ((p >> (k - 1)) & 1)) begin
              b.re = -a.im;
              b.im = a.re;
            end
          end
          sum.re    = m.re + b.re;
          sum.im    = m.im + b.im;
          sum.asat  = m.asat | a.asat;
          diff.re   = m.re - b.re;
          diff.im   = m.im - b.im;
          diff.asat = m.asat | a.asat;
          y[g+i]   = rescale(sum, halve, width);
          y[g+d+i] = rescale(diff, halve, width);
        end
      end
      return y;
    endfunction

    function block_t twiddle_slot(block_t x, int s, bit forward, int width);
      int m;
      m = 1 << s;
      for (int p = 0; p < x.size(); p++) begin
        int q, idx, beta, e;
        longint wr, wi, pr, pi;
        q    = (p >> s) & 3;
        idx  = p & (m - 1);
        beta = (q == 0) ? 0 : (q == 1) ? 2 : (q == 2) ? 1 : 3;
        e    = beta * idx * (1 << (9 - s));
        wr   = tw_cos[e];
        wi   = forward ? -tw_sin[e] : tw_sin[e];
        pr   = x[p].re * wr - x[p].im * wi;
        pi   = x[p].re * wi + x[p].im * wr;
        pr   = round_even(pr, 15);
        pi   = round_even(pi, 15);
        x[p].asat = x[p].asat | sat_hit(pr, width) | sat_hit(pi, width);
        x[p].re   = sat_value(pr, width);
        x[p].im   = sat_value(pi, width);
      end
      return x;
    endfunction

    function int slot_position(int j, int l);
      return (l % 2 == 1) ? 2 * j + 1 : 2 * j + 2;
    endfunction

    function block_t forward_sdf(block_t x, int l, int schedule);
      for (int k = l - 1; k >= 0; k--) begin
        x = sdf_stage(x, k, ((k + l) % 2) == 0, 1, (schedule >> k) & 1, MDT_DATA_W);
        for (int j = 0; j < 5; j++)
        if (slot_position(j, l) == k && k + 2 <= l) x = twiddle_slot(x, k, 1, MDT_DATA_W);
      end
      return x;
    endfunction

    function block_t inverse_sdf(block_t x, int l, int schedule);
      for (int k = 0; k < l; k++) begin
        for (int j = 0; j < 5; j++)
        if (slot_position(j, l) == k && k + 2 <= l) x = twiddle_slot(x, k, 0, INV_W);
        x = sdf_stage(x, k, ((k + l) % 2) == 1 && k >= 1, 0, (schedule >> k) & 1, INV_W);
      end
      // one rounding from the fraction bits to 18 bits
      for (int i = 0; i < x.size(); i++) begin
        x[i].re   = round_even(x[i].re, INV_FRAC);
        x[i].asat = x[i].asat | sat_hit(x[i].re, MDT_DATA_W);
        x[i].re   = sat_value(x[i].re, MDT_DATA_W);
      end
      return x;
    endfunction

    // Forward halving mask (bit k: stage with delay 2^k) from the bounds of
    // a job; stage i of n in processing order halves when H_i > H_(i-1)
    function int forward_mask(int l, longint sum_bound, longint max_bound, output int exponent);
      int mask, h, prev;
      mask = 0;
      prev = 0;
      for (int i = 1; i <= l; i++) begin
        h = least_exp(wide_min(wide_t'(sum_bound), wide_t'(max_bound) << i), 0);
        if (h > prev) mask |= 1 << (l - i);
        prev = h;
      end
      exponent = prev;
      return mask;
    endfunction

    function void template_job();
      int n, l;
      block_t x;
      n = cfg_bins(cfg);
      l = cfg_log2_bins(cfg);
      x = new[n];
      tpl_w1 = 0;
      tpl_w2 = 0;
      tpl_len = 0;
      tpl_cmax = 0;
      if (scale_auto) begin
        tpl_shift = 0;
        if (tpl_tmax > 0)
          for (int e = 17; e >= 0; e--)
          if ((tpl_tmax << e) <= MDT_SCALE_LIM) begin
            tpl_shift = e;
            break;
          end
        tpl_sum_bound = tpl_tsum << tpl_shift;
        tpl_max_bound = tpl_tmax << tpl_shift;
        tpl_fwd = forward_mask(l, tpl_sum_bound, tpl_max_bound, tpl_fwd_exp);
      end else begin
        tpl_shift = 2;
        tpl_sum_bound = tpl_tsum << 2;
        tpl_max_bound = tpl_tmax << 2;
        tpl_fwd = int'(cfg.sfwd);
        tpl_fwd_exp = popcount(int'(cfg.sfwd) & ((1 << l) - 1), l);
      end
      for (int i = 0; i < n; i++) begin
        longint d;
        d = (i < MDT_TPL_LEN) ? longint'(tpl_commit[i]) : 0;
        tpl_w1 += d;
        tpl_w2 += d * d;
        if (d != 0) tpl_len = (i + 1 > 511) ? 511 : i + 1;
        if ((d < 0 ? -d : d) > tpl_cmax) tpl_cmax = (d < 0) ? -d : d;
        x[i].re   = sat_value(d <<< tpl_shift, MDT_DATA_W);
        x[i].im   = 0;
        x[i].asat = sat_hit(d <<< tpl_shift, MDT_DATA_W);
      end
      x = forward_sdf(x, l, tpl_fwd);
      tpl_sat = 0;
      tpl_peak = 0;
      for (int j = 0; j < n; j++) begin
        longint mag;
        tpl_spec[j].re = x[j].re;
        tpl_spec[j].im = sat_value(-x[j].im, MDT_DATA_W);
        tpl_sat = tpl_sat | x[j].asat | sat_hit(-x[j].im, MDT_DATA_W);
        mag = (tpl_spec[j].re < 0 ? -tpl_spec[j].re : tpl_spec[j].re) +
            (tpl_spec[j].im < 0 ? -tpl_spec[j].im : tpl_spec[j].im);
        if (mag > tpl_peak) tpl_peak = mag;
      end
      tpl_size  = n;
      tpl_auto  = scale_auto;
      tpl_made  = 1;
      tpl_stale = 0;
      tpl_jobs++;
    endfunction

    // Sum bound S of channel c's data job. A is the channel's accepted count
    // of this model, the events that pass rules 1 to 3 of Interface
    // Specification 5.2. The model has no FIFO, so it equals the count of
    // rule 4 only in frames without TDC drops.
    function longint data_sum_bound(int c);
      longint a, d1, d2, s;
      a = (accepted[c] > 23'h7F_FFFF) ? 23'h7F_FFFF : accepted[c];
      if (!cfg_first(cfg)) return 16 * a;
      d1 = longint'(cfg.shots) - early[c];
      d2 = (d1 - a > 0) ? d1 - a : 0;
      s = ((16 * longint'(cfg.shots) * (log_upper(d1) - log_lower((d2 > 1) ? d2 : 1)) *
            MDT_LN2_Q16) >> 24) + 1 + 2 * cfg_bins(cfg);
      if (d2 == 0) s += MDT_DATA_FULL;
      return s;
    endfunction

    // Halving plan, product shift and gain of channel c's data job
    function void data_plan(int c);
      int l, mask, fwd_exp, h, prev, base;
      longint sum_bound;
      wide_t prod, cross_term;
      l = cfg_log2_bins(cfg);
      mask = (1 << l) - 1;
      if (!scale_auto) begin
        fwd_plan[c] = int'(cfg.sfwd);
        inv_plan[c] = int'(cfg.sinv);
        xsp_shift[c] = int'(cfg.xshift) + 2;
        gain[c] = l + 2 - 2 * popcount(int'(cfg.sfwd) & mask, l) - xsp_shift[c] -
            popcount(int'(cfg.sinv) & mask, l);
        return;
      end
      sum_bound = data_sum_bound(c);
      fwd_plan[c] = forward_mask(l, sum_bound, MDT_DATA_FULL, fwd_exp);
      prod = wide_t'(sum_bound) *
          wide_min(wide_t'(tpl_sum_bound), wide_t'(tpl_peak) << tpl_fwd_exp);
      cross_term = wide_min(
          wide_t'(sum_bound) * wide_t'(tpl_max_bound),
          wide_t'(MDT_DATA_FULL) * wide_t'(tpl_sum_bound)
      );
      base = fwd_exp + tpl_fwd_exp;
      xsp_shift[c] = least_exp(prod, base);
      inv_plan[c] = 0;
      prev = 0;
      for (int i = 1; i <= l; i++) begin
        h = least_exp(wide_min(cross_term << l, prod << i), xsp_shift[c] + base);
        if (h > prev) inv_plan[c] |= 1 << (i - 1);
        prev = h;
      end
      gain[c] = l + tpl_shift - tpl_fwd_exp - fwd_exp - xsp_shift[c] - prev;
    endfunction

    function void correlate(int c);
      int n, l, shift;
      block_t x;
      n = cfg_bins(cfg);
      l = cfg_log2_bins(cfg);
      w1 = tpl_w1;
      w2 = tpl_w2;
      wlen = tpl_len;
      cmax = tpl_cmax;
      asat[c] = 0;
      gain[c] = 0;
      if (notpl) return;
      data_plan(c);
      shift = xsp_shift[c];
      x = new[n];
      for (int i = 0; i < n; i++) begin
        x[i].re   = pil[c][i];
        x[i].im   = 0;
        x[i].asat = pil_asat[c][i];
      end
      x = forward_sdf(x, l, fwd_plan[c]);
      for (int j = 0; j < n; j++) begin
        longint pr, pi;
        pr = x[j].re * tpl_spec[j].re - x[j].im * tpl_spec[j].im;
        pi = x[j].re * tpl_spec[j].im + x[j].im * tpl_spec[j].re;
        // kept to 1/8 LSB for the inverse transform
        if (shift >= INV_FRAC) begin
          pr = round_even(pr, shift - INV_FRAC);
          pi = round_even(pi, shift - INV_FRAC);
        end else begin
          pr = pr <<< (INV_FRAC - shift);
          pi = pi <<< (INV_FRAC - shift);
        end
        x[j].asat = x[j].asat | sat_hit(pr, INV_W) | sat_hit(pi, INV_W) | tpl_sat;
        x[j].re   = sat_value(pr, INV_W);
        x[j].im   = sat_value(pi, INV_W);
      end
      gain_exp = gain[c];
      x = inverse_sdf(x, l, inv_plan[c]);
      for (int k = 0; k < n; k++) begin
        corr[c][k] = int'(x[k].re);
        asat[c] |= x[k].asat;
      end
    endfunction

    // ========================================================================
    // Peak detection and records
    // ========================================================================
    longint seg_sigma       [SEGMENTS];
    longint seg_thr         [SEGMENTS];
    longint seg_den         [SEGMENTS];
    longint mean_term;
    longint floor_term;

    // Exponents added to the mean and sigma terms. 0 follows the Peak
    // Detection datasheet. Only the self-test sets them.
    int     mean_exp_offset             = 0;
    int     sigma_exp_offset            = 0;

    // Mean, sigma and floor with 8 fraction bits, per Peak Detection
    // datasheet section 3.3 and 3.4
    function void thresholds(int c);
      longint m, p, r, f, sg, t, floor_int;
      int x, y, e;
      longint unsigned r0;
      e         = gain[c];
      m         = bg[c] * w1;
      mean_term = sat_value(scale_pow2(m, e + 4 + mean_exp_offset), 28);
      p         = bg[c] * w2;
      x         = 0;
      while (p >= (longint'(1) << (28 + 2 * x))) x++;
      r0 = isqrt(longint'(p) >> (2 * x));
      y = x + e + sigma_exp_offset;
      floor_term = (pk_min == 0 || cmax == 0) ? 0 : scale_pow2(longint'(pk_min) * cmax, e + 12);
      if (floor_term > 28'hFFF_FFFF) floor_term = 28'hFFF_FFFF;
      floor_int = floor_term >>> 8;
      if (floor_int > DATA_MAX) floor_int = DATA_MAX;
      for (int s = 0; s < SEGMENTS; s++) begin
        if (dseg[c][s] > 0) r = (longint'(cfg.shots) << 16) / dseg[c][s];
        else r = (longint'(1) << 28) - 1;
        f  = isqrt(r);
        sg = scale_pow2(longint'(r0) * f, y);
        if (sg > 28'hFFF_FFFF) sg = 28'hFFF_FFFF;
        if (sg < 0) sg = 0;
        seg_sigma[s] = sg;
        t = (mean_term + ((longint'(cfg.pkk) * sg) >>> 4)) >>> 8;
        seg_thr[s] = sat_value(t, MDT_DATA_W);
        if (pk_min > 0 && floor_int > seg_thr[s]) seg_thr[s] = floor_int;
        seg_den[s] = (floor_term > sg) ? floor_term : sg;
      end
    endfunction

    function logic [127:0] make_record(int c, int kind, int index, logic [7:0] flags, int exponent,
                                       int snr, int range, int amp);
      logic [127:0] r;
      r = '0;
      r[MDT_REC_TYPE_LSB+:4] = kind[3:0];
      r[MDT_REC_CHAN_LSB+:4] = c[3:0];
      r[MDT_REC_INDEX_LSB+:2] = index[1:0];
      r[MDT_REC_FLAGS_LSB+:8] = flags;
      r[MDT_REC_GAIN_LSB+:MDT_GAIN_W] = exponent[MDT_GAIN_W-1:0];
      r[MDT_REC_FRAME_LSB+:16] = frame_no[15:0];
      r[MDT_REC_SNR_LSB+:16] = snr[15:0];
      r[MDT_REC_RANGE_LSB+:19] = range[18:0];
      r[MDT_REC_AMP_LSB+:18] = amp[17:0];
      return r;
    endfunction

    function void peaks(int c);
      int n, l, wp;
      int cand[$];
      int survivor[$];
      int echo_lag[$];
      logic [7:0] flags;
      n  = cfg_bins(cfg);
      l  = cfg_log2_bins(cfg);
      wp = cfg_coded(cfg) ? wlen : MDT_TAPS;
      if (wp < 1) wp = 1;

      flags = 8'h0;
      flags[MDT_RFLAG_HSAT] = hsat[c];
      flags[MDT_RFLAG_CLAMP] = clamp[c] | nobg[c];
      // ASAT is 0 in a NOTPL record, whatever the transforms saw
      flags[MDT_RFLAG_ASAT] = asat[c] && !notpl;
      flags[MDT_RFLAG_NOTPL] = notpl;
      flags[MDT_RFLAG_NOBG] = nobg[c];
      if (notpl || nobg[c]) begin
        expect_recs[c].push_back(make_record(c, MDT_REC_TYPE_NONE, 0, flags, 0, 0, 0, 0));
        return;
      end

      thresholds(c);
      for (int k = 0; k < n; k++) begin
        int seg;
        seg = ((k + wp - 1 < n - 1) ? k + wp - 1 : n - 1) >> (l - 4);
        if (corr[c][k] <= seg_thr[seg]) continue;
        if (k > 0 && corr[c][k] < corr[c][k-1]) continue;
        if (k < n - 1 && corr[c][k] <= corr[c][k+1]) continue;
        if (cfg_coded(cfg) && k > n - wlen) continue;
        if (dead[c] && k + wp >= first_dead[c]) continue;
        cand.push_back(k);
      end

      // separation over every pair of candidates: the smaller goes, and of
      // two equal ones the later
      foreach (cand[i]) begin
        bit removed;
        removed = 0;
        foreach (cand[j]) begin
          if (j == i || cand[j] <= cand[i] - int'(cfg.pksep) ||
              cand[j] >= cand[i] + int'(cfg.pksep))
            continue;
          if (corr[c][cand[j]] > corr[c][cand[i]] ||
              (corr[c][cand[j]] == corr[c][cand[i]] && j < i))
            removed = 1;
        end
        if (!removed) survivor.push_back(cand[i]);
      end

      // rank among the survivors: an echo is kept when fewer than four
      // others are larger, or equal and nearer
      foreach (survivor[i]) begin
        int beaten;
        beaten = 0;
        foreach (survivor[j]) begin
          if (corr[c][survivor[j]] > corr[c][survivor[i]] ||
              (corr[c][survivor[j]] == corr[c][survivor[i]] && j < i))
            beaten++;
        end
        if (beaten < 4) echo_lag.push_back(survivor[i]);
      end

      foreach (echo_lag[i]) begin
        int k, offset, snr, seg, q;
        longint a, b, c0, u, v, num;
        logic [7:0] eflags;
        bit at_edge;
        k       = echo_lag[i];
        at_edge = (k == 0) || (k == n - 1) || (!cfg_coded(cfg) && k > n - 16);
        c0      = corr[c][k];
        offset  = 0;
        if (!at_edge) begin
          a = corr[c][k-1];
          b = corr[c][k+1];
          u = (b > a) ? b - a : a - b;
          v = 2 * c0 - a - b;
          q = int'((256 * u + v) / (2 * v));
          offset = (b >= a) ? q : -q;
        end
        seg = ((k + wp - 1 < n - 1) ? k + wp - 1 : n - 1) >> (l - 4);
        num = 256 * c0 - mean_term;
        if (num <= 0) snr = 0;
        else if (num >= 256 * seg_den[seg]) snr = 65535;
        else snr = int'((256 * num) / seg_den[seg]);
        eflags = flags;
        eflags[MDT_RFLAG_EDGE] = at_edge;
        expect_recs[c].push_back(
            make_record(c, MDT_REC_TYPE_ECHO, i, eflags, gain[c], snr, 256 * k + offset, int'(c0)));
        echoes_total++;
      end
      if (echo_lag.size() == 0)
        expect_recs[c].push_back(make_record(c, MDT_REC_TYPE_NONE, 0, flags, 0, 0, 0, 0));
    endfunction

    // ========================================================================
    // Comparison with the records read from the ring
    // ========================================================================
    int checked_records;

    // recs: channel records of this frame in ring order. With drops, later
    // records of a channel may be missing, never reordered or changed.
    function void check_channel_records(logic [127:0] recs[$], int dropped);
      int got[NC];
      int lane_last[2];
      for (int c = 0; c < NC; c++) got[c] = 0;
      lane_last = '{-1, -1};
      foreach (recs[i]) begin
        logic [127:0] r;
        int c, lane;
        r = recs[i];
        c = rec_chan(r);
        if (rec_type(r) != MDT_REC_TYPE_ECHO && rec_type(r) != MDT_REC_TYPE_NONE)
          dv_fail($sformatf("frame %0d: unexpected record %s", frame_no, rec_image(r)));
        if (rec_frame(r) != (frame_no & 16'hFFFF))
          dv_fail($sformatf("frame %0d: record of frame %0d inside it", frame_no, rec_frame(r)));
        if (!cfg.chen[c])
          dv_fail($sformatf("frame %0d: record of disabled channel %0d", frame_no, c));

        // channel order per lane
        lane = popcount(int'(cfg.chen) & ((1 << c) - 1), NC) % 2;
        if (c < lane_last[lane])
          dv_fail($sformatf(
                  "frame %0d lane %0d: record of ch%0d after ch%0d, channel order broken",
                  frame_no,
                  lane,
                  c,
                  lane_last[lane]
                  ));
        lane_last[lane] = c;

        while (dropped > 0 && got[c] < expect_recs[c].size() && expect_recs[c][got[c]] != r)
        got[c]++;
        if (got[c] >= expect_recs[c].size())
          dv_fail($sformatf("frame %0d ch%0d: extra record %s", frame_no, c, rec_image(r)));
        if (expect_recs[c][got[c]] != r)
          dv_fail($sformatf(
                  "frame %0d ch%0d: record %s, expected %s",
                  frame_no,
                  c,
                  rec_image(
                      r
                  ),
                  rec_image(
                      expect_recs[c][got[c]]
                  )
                  ));
        got[c]++;
        checked_records++;
      end
      if (dropped == 0)
        for (int c = 0; c < NC; c++)
        if (got[c] != expect_recs[c].size())
          dv_fail($sformatf(
                  "frame %0d ch%0d: %0d records, expected %0d",
                  frame_no,
                  c,
                  got[c],
                  expect_recs[c].size()
                  ));
    endfunction

    function void check_records(logic [127:0] recs[$], logic [127:0] frame_rec, int dropped,
                                bit expect_tmo, bit drops_free);
      check_channel_records(recs, dropped);
      check_frame_record(frame_rec, dropped, expect_tmo, drops_free);
    endfunction

    function void check_frame_record(logic [127:0] r, int dropped, bit expect_tmo, bit drops_free);
      logic [7:0] flags;
      if (rec_type(r) != MDT_REC_TYPE_FRAME)
        dv_fail($sformatf("frame %0d: frame record expected, got %s", frame_no, rec_image(r)));
      flags = r[MDT_FREC_FLAGS_LSB+:8];
      if (flags[MDT_FFLAG_CODED] != cfg_coded(
              cfg
          ) || flags[MDT_FFLAG_FIRST] != cfg_first(
              cfg
          ) || flags[MDT_FFLAG_NOTPL] != notpl || flags[MDT_FFLAG_BUF] != frame_no[0] ||
              flags[MDT_FFLAG_REC_DROP] != (dropped > 0) ||
              flags[MDT_FFLAG_SHOT_TMO] != expect_tmo || flags[7:6] != 0)
        dv_fail($sformatf("frame %0d: frame record flags %02h (%s)", frame_no, flags, rec_image(r)
                ));
      if (int'(r[MDT_FREC_FRAME_LSB+:16]) != (frame_no & 16'hFFFF))
        dv_fail($sformatf("frame %0d: frame record number %0d", frame_no, r[MDT_FREC_FRAME_LSB+:16]
                ));
      if (int'(r[MDT_FREC_COUNT_LSB+:7]) != total_records)
        dv_fail($sformatf(
                "frame %0d: frame record count %0d, expected %0d",
                frame_no,
                r[MDT_FREC_COUNT_LSB+:7],
                total_records
                ));
      if (int'(r[MDT_FREC_SAT_LSB+:16]) != sat16(sat_bins))
        dv_fail($sformatf(
                "frame %0d: frame record saturated bins %0d, expected %0d",
                frame_no,
                r[MDT_FREC_SAT_LSB+:16],
                sat_bins
                ));
      if (drops_free && r[MDT_FREC_DROP_LSB+:16] != 0)
        dv_fail($sformatf(
                "frame %0d: %0d TDC drops where none may occur", frame_no, r[MDT_FREC_DROP_LSB+:16]
                ));
      if (r[7:4] != 0 || r[31:23] != 0 || r[63:48] != 0 || r[127:112] != 0)
        dv_fail($sformatf("frame %0d: unused frame record bits set", frame_no));
    endfunction

    function int total_accepted();
      int t;
      t = 0;
      for (int c = 0; c < NC; c++) t += accepted[c];
      return t;
    endfunction

    function int total_hist(int c);
      int t;
      t = 0;
      for (int b = 0; b < cfg_bins(cfg); b++) t += hist[c][b];
      return t;
    endfunction

  endclass

endpackage
