// ============================================================================
// tb_lane_model.sv : lane model against float64 computations
// ============================================================================

`timescale 1ns / 1ps

module tb_lane_model;

  import mdt_lane_model_pkg::*;

  localparam int WATCHDOG = 2_000_000;

  // ==========================================================================
  // Clock, watchdog, failure reporting
  // ==========================================================================
  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog at %0d cycles", cycles);
      $fatal(1);
    end
  end

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: %s", msg);
    $fatal(1);
  endtask

  // ==========================================================================
  // Random numbers (xorshift64, fixed seed per case)
  // ==========================================================================
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic longint rnd_range(longint lo, longint hi);
    longint unsigned span;
    span = hi - lo + 1;
    return lo + longint'(rnd64() % span);
  endfunction

  function automatic real rnd_unit();
    return (real'(rnd64() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real rnd_gauss();
    return $sqrt(-2.0 * $ln(rnd_unit())) * $cos(2.0 * LM_PI * rnd_unit());
  endfunction

  function automatic longint rnd_poisson(real mean);
    real limit, prod;
    longint k;
    if (mean <= 0.0) return 0;
    if (mean > 40.0) begin
      k = longint'($floor(mean + $sqrt(mean) * rnd_gauss() + 0.5));
      return (k < 0) ? 0 : k;
    end
    limit = $exp(-mean);
    prod = rnd_unit();
    k = 0;
    while (prod > limit) begin
      prod = prod * rnd_unit();
      k++;
    end
    return k;
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // ==========================================================================
  // Float64 references
  // ==========================================================================
  function automatic real coates_float(longint h, longint e, longint shots);
    real c;
    c = 16.0 * real'(shots) * $ln(real'(h + e) / real'(e));
    return (c > 65535.0) ? 65535.0 : c;
  endfunction

  // DFT of a real block, output at position p = X[rev(p)] 2^-sf
  task automatic dft_real(input longint x[], input int l, input real scale, output real ore[],
                          output real oim[]);
    int  n;
    real angle;
    real cos_tab[], sin_tab[];
    n = 1 << l;
    ore = new[n];
    oim = new[n];
    cos_tab = new[n];
    sin_tab = new[n];
    for (int i = 0; i < n; i++) begin
      angle = 2.0 * LM_PI * real'(i) / real'(n);
      cos_tab[i] = $cos(angle);
      sin_tab[i] = $sin(angle);
    end
    for (int p = 0; p < n; p++) begin
      int f;
      real sr, si;
      f  = lm_bitrev(p, l);
      sr = 0.0;
      si = 0.0;
      for (int i = 0; i < n; i++) begin
        int idx;
        idx = (f * i) % n;
        sr += real'(x[i]) * cos_tab[idx];
        si -= real'(x[i]) * sin_tab[idx];
      end
      ore[p] = sr * scale;
      oim[p] = si * scale;
    end
  endtask

  // Circular correlation y[k] = sum_n t[n] x[(n + k) mod N]
  task automatic corr_float(input longint t[], input real x[], input real gain, output real y[]);
    int n;
    n = x.size();
    y = new[n];
    for (int k = 0; k < n; k++) begin
      real acc;
      acc = 0.0;
      foreach (t[i]) if (t[i] != 0) acc += real'(t[i]) * x[(i+k)%n];
      y[k] = acc * gain;
    end
  endtask

  // ==========================================================================
  // Helpers shared by the cases
  // ==========================================================================
  function automatic lm_cfg make_cfg(int size_code, bit coded, bit first_photon, int shots);
    lm_cfg cfg;
    cfg = new();
    cfg.size_code = size_code;
    cfg.coded = coded;
    cfg.first_photon = first_photon;
    cfg.shots = shots;
    return cfg;
  endfunction

  function automatic real sqnr_db(real ref_sig[], longint got[]);
    real ps, pe;
    ps = 0.0;
    pe = 0.0;
    foreach (ref_sig[i]) begin
      ps += ref_sig[i] * ref_sig[i];
      pe += (real'(got[i]) - ref_sig[i]) * (real'(got[i]) - ref_sig[i]);
    end
    if (pe == 0.0) return 200.0;
    return 10.0 * $log10(ps / pe);
  endfunction

  // First-photon histogram of S shots with hazard rate per bin
  function automatic void first_photon_hist(real rate[], int shots, real early_prob,
                                            ref longint h[], output int early);
    int  n;
    real cum[];
    n = rate.size();
    cum = new[n + 1];
    cum[0] = 0.0;
    for (int k = 0; k < n; k++) cum[k+1] = cum[k] + rate[k];
    h = new[n];
    foreach (h[k]) h[k] = 0;
    early = 0;
    for (int s = 0; s < shots; s++) begin
      real target;
      int lo, hi;
      if (rnd_unit() < early_prob) begin
        early++;
        continue;
      end
      target = -$ln(rnd_unit());
      if (target >= cum[n]) continue;
      lo = 0;
      hi = n - 1;
      while (lo < hi) begin
        int mid;
        mid = (lo + hi) / 2;
        if (cum[mid+1] > target) hi = mid;
        else lo = mid + 1;
      end
      if (h[lo] < 4095) h[lo]++;
    end
  endfunction

  // ==========================================================================
  // Case coates: every pair at S = 4,095 and random S
  // ==========================================================================
  task automatic case_coates();
    bit [16:0] out;
    real err, worst;
    longint worst_h, worst_e, pairs;
    real ref_value;

    worst = 0.0;
    pairs = 0;
    for (longint e = 1; e <= 4094; e++) begin
      for (longint h = 0; h + e <= 4095; h++) begin
        out = lm_coates(h, e, 4095);
        ref_value = coates_float(h, e, 4095);
        err = abs_real(real'(out[15:0]) - ref_value);
        if (out[16] && ref_value < 65533.0)
          fail($sformatf("Coates asat without overflow h=%0d e=%0d", h, e));
        if (err > worst) begin
          worst   = err;
          worst_h = h;
          worst_e = e;
        end
        pairs++;
      end
      if (e % 256 == 0) @(posedge clk);
    end
    $display("COATES S=4095 pairs %0d worst %.4f LSB at h=%0d e=%0d", pairs, worst, worst_h,
             worst_e);
    if (worst > 2.0) fail($sformatf("Coates error %.4f LSB above 2 LSB", worst));

    for (int i = 0; i < 200000; i++) begin
      longint shots, h, e;
      shots = rnd_range(1, 4095);
      e = rnd_range(1, shots);
      h = rnd_range(0, shots - e);
      out = lm_coates(h, e, shots);
      ref_value = coates_float(h, e, shots);
      err = abs_real(real'(out[15:0]) - ref_value);
      if (err > 2.0)
        fail($sformatf("Coates h=%0d e=%0d S=%0d: %0d vs %.3f", h, e, shots, out[15:0], ref_value));
      if (out[16] && ref_value < 65535.0 - 2.0)
        fail($sformatf("Coates asat without overflow h=%0d e=%0d S=%0d", h, e, shots));
    end

    out = lm_coates(619, 1, 620);
    if (out[15:0] != 16'd63783) fail($sformatf("Coates h=619 e=1 S=620 gives %0d", out[15:0]));

    // the tolerance check must reject a 3 LSB error
    if (abs_real(real'(out[15:0] + 3) - coates_float(619, 1, 620)) <= 2.0)
      fail("Coates tolerance check cannot fail");
  endtask

  // ==========================================================================
  // Case pil: channels in both modes, dead, clamp, summary against float
  // ==========================================================================
  task automatic check_pil_channel(lm_cfg cfg, longint h[], int early, string tag);
    lm_pil_result res;
    int n, seglen, first_dead, clamp_bin, m;
    real d, cf[], sums[$], bg_float;
    bit dead, clamp, hsat;
    int dseg[16];

    res = lm_pil(cfg, h, early, 5, 1);
    n = cfg.num_bins();
    seglen = n / 16;
    cf = new[n];
    d = real'(cfg.shots - early);
    dead = 0;
    clamp = 0;
    hsat = 0;
    first_dead = -1;
    clamp_bin = -1;
    foreach (dseg[s]) dseg[s] = 0;
    for (int k = 0; k < n; k++) begin
      if (h[k] == 4095) hsat = 1;
      if (!cfg.first_photon) begin
        cf[k] = 16.0 * real'(h[k]);
        if (k % seglen == seglen - 1) dseg[k/seglen] = cfg.shots;
        continue;
      end
      if (dead || clamp) begin
        cf[k] = 0.0;
        if (first_dead < 0) first_dead = k;
        dead = 1;
      end else if (h[k] > 0 && d - real'(h[k]) <= 0.0) begin
        cf[k] = 65535.0;
        clamp = 1;
        clamp_bin = k;
      end else if (h[k] == 0 && d <= 0.0) begin
        cf[k] = 0.0;
        dead = 1;
        first_dead = k;
      end else begin
        cf[k] = coates_float(h[k], longint'(d) - h[k], cfg.shots);
        d = d - real'(h[k]);
        if (abs_real(real'(res.c[k]) - cf[k]) > 2.0)
          fail($sformatf("%s bin %0d: %0d vs float %.3f", tag, k, res.c[k], cf[k]));
        if (k % seglen == seglen - 1) dseg[k/seglen] = int'(d);
        continue;
      end
      if (res.c[k] != longint'(cf[k]))
        fail($sformatf("%s bin %0d: %0d, expected %0d", tag, k, res.c[k], longint'(cf[k])));
    end
    if (!cfg.first_photon)
      foreach (h[k]) if (res.c[k] != 16 * h[k]) fail($sformatf("%s MULTI_EVENT bin %0d", tag, k));

    if (res.hsat != hsat) fail($sformatf("%s hsat %0d", tag, res.hsat));
    if (res.clamp != clamp || (clamp && res.clamp_bin != clamp_bin))
      fail($sformatf(
           "%s clamp %0d at %0d, expected %0d at %0d",
           tag,
           res.clamp,
           res.clamp_bin,
           clamp,
           clamp_bin
           ));
    if (res.dead != (first_dead >= 0) || (first_dead >= 0 && res.first_dead != first_dead))
      fail($sformatf(
           "%s dead %0d at %0d, expected first dead %0d", tag, res.dead, res.first_dead, first_dead
           ));
    foreach (dseg[s])
      if (res.dseg[s] != dseg[s])
        fail($sformatf("%s dseg[%0d] %0d, expected %0d", tag, s, res.dseg[s], dseg[s]));

    // lower median of the usable segment sums, per bin in U12.8
    for (int s = 0; s < 16; s++) begin
      real sum;
      bit  usable;
      sum = 0.0;
      usable = 1;
      for (int k = s * seglen; k < (s + 1) * seglen; k++) begin
        sum += cf[k];
        if ((first_dead >= 0 && k >= first_dead) || k == clamp_bin) usable = 0;
      end
      if (usable) sums.push_back(sum);
    end
    m = sums.size();
    if (res.nobg != (m == 0)) fail($sformatf("%s nobg %0d with %0d segments", tag, res.nobg, m));
    if (m > 0) begin
      sums.sort();
      bg_float = sums[(m-1)/2] * 16.0 / real'(seglen);
      if (abs_real(real'(res.bg) - bg_float) > 33.0)
        fail($sformatf("%s bg %0d vs float %.2f", tag, res.bg, bg_float));
    end else if (res.bg != 0) begin
      fail($sformatf("%s bg %0d with nobg", tag, res.bg));
    end
  endtask

  task automatic case_pil();
    lm_cfg cfg;
    longint h[];
    real rate[];
    int early;
    for (int size = 0; size < 4; size++) begin
      for (int trial = 0; trial < 12; trial++) begin
        int  n;
        real ambient;
        cfg = make_cfg(size, 0, 1, int'(rnd_range(1, 4095)));
        n = cfg.num_bins();
        rate = new[n];
        ambient = (trial < 4) ? 0.0005 : (trial < 8 ? 0.004 : 0.02);
        foreach (rate[k]) rate[k] = ambient;
        for (int echo = 0; echo < 3; echo++) begin
          int at;
          at = int'(rnd_range(0, n - 1));
          for (int k = at - 6; k <= at + 6; k++)
          if (k >= 0 && k < n) rate[k] += 0.3 * $exp(-real'((k - at) * (k - at)) / 4.0);
        end
        first_photon_hist(rate, cfg.shots, (trial % 3 == 0) ? 0.05 : 0.0, h, early);
        check_pil_channel(cfg, h, early, $sformatf("pil n=%0d trial %0d", n, trial));
        cfg.first_photon = 0;
        check_pil_channel(cfg, h, 0, $sformatf("pil multi n=%0d trial %0d", n, trial));
        @(posedge clk);
      end
    end

    // directed: clamp mid-channel, clamp at bin 0, every shot early, hsat
    cfg = make_cfg(0, 0, 1, 100);
    h   = new[256];
    foreach (h[k]) h[k] = 0;
    h[10] = 20;
    h[40] = 80;
    check_pil_channel(cfg, h, 0, "pil clamp mid");
    h[0] = 100;
    check_pil_channel(cfg, h, 0, "pil clamp bin 0");
    foreach (h[k]) h[k] = 0;
    check_pil_channel(cfg, h, 100, "pil all early");
    check_pil_channel(cfg, h, 130, "pil more early than shots");
    cfg  = make_cfg(0, 0, 0, 4095);
    h[7] = 4095;
    check_pil_channel(cfg, h, 0, "pil hsat");

    // the dseg check must notice a wrong entry
    begin
      lm_pil_result res;
      cfg = make_cfg(0, 0, 1, 100);
      foreach (h[k]) h[k] = (k % 50 == 0) ? 1 : 0;
      res = lm_pil(cfg, h, 0);
      if (res.dseg[15] != 100 - 6) fail($sformatf("dseg[15] %0d, expected 94", res.dseg[15]));
    end
  endtask

  // ==========================================================================
  // Case fir: exact integer filter against real arithmetic
  // ==========================================================================
  task automatic case_fir();
    lm_cfg cfg;
    longint x[];
    bit a[];
    lm_vec y;
    int sat_seen;
    sat_seen = 0;
    for (int trial = 0; trial < 40; trial++) begin
      int n;
      cfg = make_cfg(trial % 4, 0, 0, 400);
      cfg.fshift = int'(rnd_range(0, 31));
      if (trial < 8) cfg.fshift = trial;
      foreach (cfg.coef[j]) cfg.coef[j] = int'(rnd_range(-2048, 2047));
      n = cfg.num_bins();
      x = new[n];
      a = new[n];
      foreach (x[k]) begin
        x[k] = (trial % 5 == 0) ? 65535 : rnd_range(0, 65535);
        a[k] = 0;
      end
      y = lm_fir(cfg, x, a);
      for (int k = 0; k < n; k++) begin
        real acc, q;
        longint expect_value;
        acc = 0.0;
        for (int j = 0; j < 16; j++) if (k + j < n) acc += real'(cfg.coef[j]) * real'(x[k+j]);
        q = $floor(acc / $pow(2.0, real'(cfg.fshift)) + 0.5);
        expect_value = longint'(q);
        if (q > 131071.0) expect_value = 131071;
        if (q < -131072.0) expect_value = -131072;
        if (y.re[k] != expect_value)
          fail($sformatf("fir trial %0d k %0d: %0d expected %0d", trial, k, y.re[k], expect_value));
        if (expect_value != longint'(q)) sat_seen++;
        if (expect_value != longint'(q) && !y.asat[k])
          fail($sformatf("fir trial %0d k %0d saturated without asat", trial, k));
      end
      @(posedge clk);
    end
    if (sat_seen == 0) fail("fir cases never saturated");
  endtask

  // ==========================================================================
  // Case ffw: forward and inverse transform against the float DFT
  // ==========================================================================
  task automatic case_ffw();
    lm_cfg cfg;
    longint x[];
    bit a[];
    lm_vec v, w;
    real ore[], oim[];
    for (int size = 0; size < 4; size++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int n, l, sf;
        real err, worst, rms;
        cfg = make_cfg(size, 1, 0, 400);
        l   = cfg.log2n();
        n   = 1 << l;
        x   = new[n];
        a   = new[n];
        foreach (x[i]) begin
          case (kind)
            0: x[i] = rnd_range(0, 65535);
            1: x[i] = rnd_range(-131072, 131071);
            default: x[i] = 65535;
          endcase
          a[i] = 0;
        end
        // signed full scale needs every stage scaled
        if (kind == 1) cfg.sfwd = 11'h7FF;
        v  = lm_ffw(cfg, x, a, 0);
        sf = lm_pop(cfg.sfwd & ((1 << l) - 1), l);
        dft_real(x, l, 1.0 / $pow(2.0, real'(sf)), ore, oim);
        worst = 0.0;
        rms   = 0.0;
        foreach (ore[p]) begin
          err = abs_real(real'(v.re[p]) - ore[p]);
          if (abs_real(real'(v.im[p]) - oim[p]) > err) err = abs_real(real'(v.im[p]) - oim[p]);
          if (err > worst) worst = err;
          rms += err * err;
        end
        rms = $sqrt(rms / real'(n));
        $display("FFW N=%0d kind %0d worst %.2f rms %.3f asat %0d", n, kind, worst, rms,
                 v.any_asat());
        if (worst > 8.0 || rms > 2.0)
          fail($sformatf("ffw N=%0d kind %0d error worst %.2f rms %.3f", n, kind, worst, rms));
        if (v.any_asat()) fail($sformatf("ffw N=%0d kind %0d saturated", n, kind));

        // inverse of the same spectrum: fiv input is bit-reversed, output natural
        begin
          real xr[], yr[];
          int si;
          cfg.sinv = 11'h7FF;
          si = lm_pop(cfg.sinv & ((1 << l) - 1), l);
          w = lm_fiv(cfg, v);
          worst = 0.0;
          for (int i = 0; i < n; i++) begin
            real sr;
            sr = 0.0;
            for (int p = 0; p < n; p++) begin
              int f;
              f = lm_bitrev(p, l);
              sr += real'(v.re[p]) * $cos(
                  2.0 * LM_PI * real'(f * i % n) / real'(n)
              ) - real'(v.im[p]) * $sin(
                  2.0 * LM_PI * real'(f * i % n) / real'(n)
              );
            end
            sr  = sr / $pow(2.0, real'(si));
            err = abs_real(real'(w.re[i]) - sr);
            if (err > worst) worst = err;
          end
          $display("FIV N=%0d kind %0d worst %.2f", n, kind, worst);
          if (worst > 8.0) fail($sformatf("fiv N=%0d kind %0d worst %.2f", n, kind, worst));
        end
        @(posedge clk);
      end
    end

    // every scale bit clear on a constant full-scale block must saturate
    cfg = make_cfg(0, 1, 0, 400);
    cfg.sfwd = 0;
    x = new[256];
    a = new[256];
    foreach (x[i]) begin
      x[i] = 65535;
      a[i] = 0;
    end
    v = lm_ffw(cfg, x, a, 0);
    if (!v.any_asat()) fail("unscaled full-scale block did not set asat");
  endtask

  // ==========================================================================
  // Case sqnr: CODED correlation against the float circular correlation
  // ==========================================================================
  task automatic case_sqnr();
    lm_cfg cfg;
    longint t[], d[];
    bit a[];
    lm_template tpl;
    lm_vec y;
    real xf[], yf[];
    real worst_all;
    bit  below;
    below = 0;
    t = new[256];
    foreach (t[i]) t[i] = (rnd64() & 1) ? 32767 : -32767;
    for (int size = 0; size < 4; size++) begin
      real worst;
      cfg = make_cfg(size, 1, 0, 400);
      tpl = lm_template_job(cfg, t);
      if (tpl.weights.len != 256) fail($sformatf("template length %0d", tpl.weights.len));
      worst = 1000.0;
      for (int draw = 0; draw < 3; draw++) begin
        int  n;
        real db;
        n  = cfg.num_bins();
        d  = new[n];
        a  = new[n];
        xf = new[n];
        foreach (d[i]) begin
          d[i]  = 16 * rnd_range(0, 4095);
          a[i]  = 0;
          xf[i] = real'(d[i]);
        end
        y = lm_coded(cfg, d, a, tpl);
        corr_float(t, xf, $pow(2.0, real'(lm_gain_exp(cfg))), yf);
        db = sqnr_db(yf, y.re);
        $display("SQNR N=%0d draw %0d %.2f dB asat %0d", n, draw, db, y.any_asat());
        if (db < worst) worst = db;
        if (y.any_asat()) fail($sformatf("sqnr N=%0d draw %0d saturated", n, draw));
        @(posedge clk);
      end
      $display("SQNR N=%0d worst of three %.2f dB (target 55 dB)", cfg.num_bins(), worst);
      if (worst < 55.0) below = 1;
    end
    if (below) fail("correlation SQNR below 55 dB");

    // a wrong lag orientation must lose the SQNR check
    begin
      real shifted[];
      longint got[];
      cfg = make_cfg(0, 1, 0, 400);
      tpl = lm_template_job(cfg, t);
      d   = new[256];
      a   = new[256];
      xf  = new[256];
      foreach (d[i]) begin
        d[i]  = 16 * rnd_range(0, 4095);
        a[i]  = 0;
        xf[i] = real'(d[i]);
      end
      y = lm_coded(cfg, d, a, tpl);
      corr_float(t, xf, $pow(2.0, real'(lm_gain_exp(cfg))), yf);
      got = new[256];
      foreach (got[i]) got[i] = y.re[(i+1)%256];
      if (sqnr_db(yf, got) > 55.0) fail("SQNR check accepts a shifted result");
    end
  endtask

  // ==========================================================================
  // Case peak rules: directed correlation streams through lm_peak
  // ==========================================================================
  function automatic lm_pil_result flat_info(int bg, int shots);
    lm_pil_result info;
    info = new();
    info.bg = bg;
    info.dead = 0;
    info.first_dead = 0;
    info.clamp = 0;
    info.clamp_bin = 0;
    info.nobg = 0;
    info.hsat = 0;
    foreach (info.dseg[s]) info.dseg[s] = shots;
    return info;
  endfunction

  function automatic int rec_field(bit [127:0] rec, int lsb, int width);
    return int'((rec >> lsb) & ((128'd1 << width) - 1));
  endfunction

  task automatic expect_lags(lm_peak_result res, int lags[$], string tag);
    if (res.lags.size() != lags.size())
      fail($sformatf("%s: %0d echoes, expected %0d", tag, res.lags.size(), lags.size()));
    foreach (lags[i]) begin
      if (res.lags[i] != lags[i])
        fail($sformatf("%s: echo %0d at %0d, expected %0d", tag, i, res.lags[i], lags[i]));
      if (rec_field(res.records[i], 0, 4) != 1 || rec_field(res.records[i], 8, 2) != i)
        fail($sformatf("%s: echo %0d type or index", tag, i));
      if (rec_field(
              res.records[i], 64, 19
          ) / 256 < lags[i] - 1 || rec_field(
              res.records[i], 64, 19
          ) / 256 > lags[i])
        fail($sformatf("%s: echo %0d range %0d", tag, i, rec_field(res.records[i], 64, 19)));
    end
    if (lags.size() == 0 && (res.records.size() != 1 || rec_field(res.records[0], 0, 4) != 2))
      fail($sformatf("%s: no no-echo record", tag));
  endtask

  task automatic case_peak_rules();
    lm_cfg cfg;
    lm_pil_result info;
    lm_weights w;
    lm_peak_result res;
    longint c[];
    int lags[$];

    cfg = make_cfg(0, 0, 0, 400);
    cfg.fshift = 0;
    cfg.pk_sep = 4;
    cfg.pk_k = 0;
    cfg.frame = 16'hBEEF;
    foreach (cfg.coef[j]) cfg.coef[j] = 0;
    cfg.coef[0] = 1;
    w = lm_pulse_weights(cfg);
    info = flat_info(256, 400);  // one count a bin, 16 sample units: T = 16

    // separation, tie to the nearer, first four
    c = new[256];
    foreach (c[k]) c[k] = 0;
    c[20] = 100;
    c[22] = 150;
    c[40] = 90;
    c[42] = 90;
    c[60] = 50;
    c[100] = 17;
    c[130] = 16;
    c[160] = 300;
    c[200] = 300;
    res = lm_peak(cfg, info, w, c, 0, 3);
    lags = '{22, 40, 60, 100};
    expect_lags(res, lags, "separation");
    if (rec_field(res.records[0], 32, 16) != 16'hBEEF || rec_field(res.records[0], 4, 4) != 3)
      fail("frame or channel field");
    if (rec_field(res.records[1], 96, 18) != 90) fail("amplitude field");
    if (res.records[3][127:114] != 0 || res.records[3][95:83] != 0 || res.records[3][31:20] != 0
        || res.records[3][11:10] != 0)
      fail("unused record bits set");

    // plateau: c[k] >= c[k-1] and c[k] > c[k+1], so the right end of a plateau wins
    foreach (c[k]) c[k] = 0;
    c[50] = 70;
    c[51] = 70;
    res   = lm_peak(cfg, info, w, c, 0, 0);
    lags  = '{51};
    expect_lags(res, lags, "plateau");

    // edges at lag 0 and above N - 16 in PULSE, no interpolation
    foreach (c[k]) c[k] = 0;
    c[0] = 200;
    c[1] = 100;
    c[245] = 100;
    c[246] = 120;
    c[247] = 30;
    res = lm_peak(cfg, info, w, c, 0, 0);
    lags = '{0, 246};
    expect_lags(res, lags, "edges");
    if (rec_field(res.records[0], 12, 8) != 1 || rec_field(res.records[1], 12, 8) != 1)
      fail("edge flags");
    if (rec_field(res.records[1], 64, 19) != 246 * 256) fail("edge echo interpolated");

    // dead-bin window: k + 16 >= first_dead is dropped
    foreach (c[k]) c[k] = 0;
    c[100] = 80;
    c[104] = 80;
    info.dead = 1;
    info.first_dead = 120;
    res = lm_peak(cfg, info, w, c, 0, 0);
    lags = '{100};
    expect_lags(res, lags, "dead window");
    info.dead = 0;

    // CODED lag limit N - L
    cfg.coded = 1;
    cfg.sfwd = 0;
    cfg.sinv = 0;
    cfg.xshift = 8;  // gain 2^0
    w = new();
    w.w1 = 1;
    w.w2 = 1;
    w.len = 56;
    foreach (c[k]) c[k] = 0;
    c[199] = 90;
    c[200] = 100;
    c[203] = 40;
    c[210] = 300;
    res = lm_peak(cfg, info, w, c, 0, 0);
    lags = '{200};
    expect_lags(res, lags, "coded lag limit");

    // NOTPL and NOBG channels give one no-echo record with their flags
    cfg.notpl = 1;
    res = lm_peak(cfg, info, w, c, 1, 9);
    lags = {};
    expect_lags(res, lags, "notpl");
    // ASAT is 0 in a frame without a template, even with saturated input
    if (rec_field(res.records[0], 12, 8) != 8'h10) fail("notpl flags");
    cfg.notpl = 0;
    info.nobg = 1;
    info.bg = 0;
    res = lm_peak(cfg, info, w, c, 0, 9);
    expect_lags(res, lags, "nobg");
    if (rec_field(res.records[0], 12, 8) != 8'h24) fail("nobg flags");
    if (res.records[0][127:48] != 0) fail("no-echo record carries data");

    // threshold: 16 (bg W1 + K/16 sqrt(bg W2 S / D_s)) against float, gain 1
    info = flat_info(12345, 400);
    foreach (info.dseg[s]) info.dseg[s] = 400 - 20 * s;
    cfg.pk_k = 8'h50;
    for (int scale = 0; scale < 2; scale++) begin
      w.w1 = scale ? 20 : 50;
      w.w2 = scale ? 10000 : 4375;
      res  = lm_peak(cfg, info, w, c, 0, 0);
      foreach (res.thr[s]) begin
        real tf, mf, sf;
        mf = 16.0 * real'(12345) / 256.0 * real'(w.w1);
        sf = 80.0 * $sqrt(real'(12345) / 256.0 * real'(w.w2) * 400.0 / real'(info.dseg[s]));
        tf = (mf + sf > 131071.0) ? 131071.0 : mf + sf;
        if (abs_real(real'(res.thr[s]) - tf) > 1.0 + 0.01 * sf)
          fail($sformatf("threshold segment %0d: %0d vs float %.2f", s, res.thr[s], tf));
      end
    end
  endtask

  // ==========================================================================
  // Case peak_float: whole lane, ranges against float64 parabolic vertices
  // ==========================================================================
  int range_checked = 0;
  int range_missed = 0;

  task automatic compare_ranges(lm_cfg cfg, lm_peak_result res, real yf[], real thr_sigma[],
                                real mean_f, int win, string tag);
    int n;
    n = yf.size();
    foreach (res.lags[i]) begin
      int k, seg, got;
      real a, b, c0, v, vertex, snr_f;
      bit is_edge;
      k = res.lags[i];
      is_edge = (k == 0) || (k == n - 1) || (!cfg.coded && k > n - 16);
      seg = ((k + win - 1 < n - 1) ? k + win - 1 : n - 1) >> (cfg.log2n() - 4);
      c0 = yf[k];
      snr_f = (c0 - mean_f) / thr_sigma[seg];
      if (snr_f < 10.0 || is_edge) continue;
      a = yf[k-1];
      b = yf[k+1];
      v = a - 2.0 * c0 + b;
      vertex = real'(k) + ((v == 0.0) ? 0.0 : (a - b) / (2.0 * v));
      got = rec_field(res.records[i], 64, 19);
      range_checked++;
      if (abs_real(real'(got) / 256.0 - vertex) > 1.0 / 16.0) begin
        range_missed++;
        $display("RANGE MISS %s lag %0d: model %.4f float %.4f snr %.1f", tag, k,
                 real'(got) / 256.0, vertex, snr_f);
        $display("  float %.2f %.2f %.2f model amp %0d", a, c0, b, rec_field(res.records[i], 96, 18
                 ));
      end
    end
  endtask

  // Largest path gain without saturation, as firmware would tune it: PULSE
  // takes the smallest FIR shift, CODED the fewest forward halvings and then
  // the smallest product shift.
  function automatic lm_template tune_gain(lm_cfg cfg, longint h[], int early, longint t[]);
    lm_template tpl;
    lm_peak_result res;
    int fwd_masks[5];
    fwd_masks = '{11'h07F, 11'h0FF, 11'h1FF, 11'h5FF, 11'h7FF};
    if (!cfg.coded) begin
      for (int shift = 0; shift < 32; shift++) begin
        cfg.fshift = shift;
        res = lm_channel(cfg, h, early, 0, null);
        if (!res.asat) return null;
      end
      return null;
    end
    cfg.sinv = 11'h180;
    foreach (fwd_masks[i]) begin
      cfg.sfwd = fwd_masks[i];
      tpl = lm_template_job(cfg, t);
      if (tpl.tsat) continue;
      for (int shift = 0; shift < 32; shift++) begin
        cfg.xshift = shift;
        res = lm_channel(cfg, h, early, 0, tpl);
        if (!res.asat) return tpl;
      end
    end
    return tpl;
  endfunction

  task automatic case_peak_float(bit coded);
    lm_cfg cfg;
    longint h[], t[];
    real rate[], cf[], yf[], sigma_f[];
    lm_peak_result res;
    lm_pil_result info;
    lm_template tpl;
    lm_weights w;
    int early;

    // coded template: seven Gaussian pulses at random chip positions
    t = new[256];
    foreach (t[i]) t[i] = 0;
    for (int p = 0; p < 7; p++) begin
      int at;
      at = (p == 0) ? 4 : int'(rnd_range(4, 245));
      for (int i = at - 4; i <= at + 4; i++)
      t[i] = lm_sat(t[i] + longint'(20000.0 * $exp(-real'((i - at) * (i - at)) / 3.0)), 16);
    end

    for (int trial = 0; trial < 48; trial++) begin
      int n, l;
      real gain, bgf;
      bit first;
      first = trial % 2;
      cfg = make_cfg((trial / 2) % 4, coded, first, first ? 2000 : 400);
      n = cfg.num_bins();
      l = cfg.log2n();
      cfg.pk_k = 8'h50;
      cfg.pk_sep = 6;
      foreach (cfg.coef[j])
      cfg.coef[j] = int'($floor(2000.0 * $exp(-real'((2 * j - 15) * (2 * j - 15)) / 24.0) + 0.5));

      // arrival rate: ambient plus up to four echoes in the first half
      rate = new[n];
      foreach (rate[k]) rate[k] = first ? 0.0002 : 0.05;
      for (int echo = 0; echo < 4; echo++) begin
        int  at;
        real amp;
        at  = int'(rnd_range(20, n / 2 - 20));
        amp = (first ? 0.004 : 0.1) * (1.0 + 4.0 * rnd_unit());
        if (coded) begin
          foreach (t[i]) if (at + i < n) rate[at+i] += amp * real'(t[i]) / 20000.0;
        end else begin
          for (int k = at - 6; k <= at + 6; k++)
          rate[k] += amp * $exp(-real'((2 * (k - at) - 1) * (2 * (k - at) - 1)) / 24.0);
        end
      end
      if (first) begin
        first_photon_hist(rate, cfg.shots, 0.0, h, early);
      end else begin
        h = new[n];
        early = 0;
        foreach (h[k]) begin
          h[k] = rnd_poisson(rate[k] * 400.0);
          if (h[k] > 4095) h[k] = 4095;
        end
      end

      tpl  = tune_gain(cfg, h, early, t);
      res  = lm_channel(cfg, h, early, trial % 16, tpl);
      info = lm_pil(cfg, h, early);

      // float chain: corrected histogram, filter, gain
      cf   = new[n];
      begin
        real d;
        d = real'(cfg.shots - early);
        foreach (cf[k]) begin
          if (!first) cf[k] = 16.0 * real'(h[k]);
          else if (d - real'(h[k]) <= 0.0) cf[k] = 0.0;
          else begin
            cf[k] = 16.0 * real'(cfg.shots) * $ln(d / (d - real'(h[k])));
            d = d - real'(h[k]);
          end
        end
      end
      if (coded) begin
        corr_float(t, cf, $pow(2.0, real'(lm_gain_exp(cfg))), yf);
        w = tpl.weights;
      end else begin
        yf = new[n];
        foreach (yf[k]) begin
          yf[k] = 0.0;
          for (int j = 0; j < 16; j++) if (k + j < n) yf[k] += real'(cfg.coef[j]) * cf[k+j];
          yf[k] = yf[k] / $pow(2.0, real'(cfg.fshift));
        end
        w = lm_pulse_weights(cfg);
      end
      gain = $pow(2.0, real'(lm_gain_exp(cfg)));
      bgf = real'(info.bg) / 256.0;
      sigma_f = new[16];
      foreach (sigma_f[s])
      sigma_f[s] = gain * $sqrt(
          bgf * real'(w.w2) * real'(cfg.shots) / real'((info.dseg[s] > 0) ? info.dseg[s] : 1));
      $display("PEAK trial %0d N=%0d %s %s: %0d echoes, fshift %0d sfwd %03h xshift %0d", trial, n,
               coded ? "CODED" : "PULSE", first ? "FIRST" : "MULTI", res.lags.size(), cfg.fshift,
               cfg.sfwd, cfg.xshift);
      begin
        lm_vec chain;
        longint d[];
        d = info.c;
        chain = coded ? lm_coded(cfg, d, info.asat, tpl) : lm_fir(cfg, d, info.asat);
        $display("PEAK trial %0d chain SQNR %.1f dB, asat %0d", trial, sqnr_db(yf, chain.re),
                 res.asat);
      end
      if (res.asat) fail($sformatf("trial %0d saturated", trial));
      compare_ranges(cfg, res, yf, sigma_f, gain * bgf * real'(w.w1), coded ? w.len : 16, $sformatf(
                     "trial %0d", trial));
      @(posedge clk);
    end
    $display("RANGE checked %0d missed %0d (%.2f %%)", range_checked, range_missed,
             (range_checked == 0) ? 0.0 : 100.0 * real'(range_missed) / real'(range_checked));
    if (range_checked < 50) fail($sformatf("only %0d detections at SNR 10 or more", range_checked));
    if (real'(range_missed) > 0.01 * real'(range_checked))
      fail($sformatf("%0d of %0d ranges off by more than 1/16 bin", range_missed, range_checked));
  endtask

  // ==========================================================================
  // Case snapshot: settings round trip through the snapshot bus
  // ==========================================================================
  task automatic case_snapshot();
    lm_cfg a, b;
    bit [MDT_SNAP_W-1:0] snap;
    a = make_cfg(2, 1, 1, 1234);
    a.sfwd = 11'h2A5;
    a.sinv = 11'h14B;
    a.xshift = 17;
    a.fshift = 30;
    a.pk_k = 8'hC3;
    a.pk_sep = 200;
    a.frame = 16'hA5C3;
    a.notpl = 1;
    foreach (a.coef[j]) a.coef[j] = int'(rnd_range(-2048, 2047));
    snap = a.to_snap();
    b = new();
    b.from_snap(snap);
    if (b.size_code != 2 || !b.coded || !b.first_photon || b.shots != 1234 || b.sfwd != 11'h2A5
        || b.sinv != 11'h14B || b.xshift != 17 || b.fshift != 30 || b.pk_k != 8'hC3 ||
        b.pk_sep != 200 || b.frame != 16'hA5C3 || !b.notpl || b.coef != a.coef)
      fail("snapshot round trip");
    if (snap[MDT_CFG_SHOTS_LSB+:12] != 12'd1234 || snap[MDT_SNAP_FRAME_LSB+:16] != 16'hA5C3)
      fail("snapshot field offsets");
  endtask

  // ==========================================================================
  // Case selection
  // ==========================================================================
  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "coates";
    repeat (2) @(posedge clk);
    case (test)
      "coates": case_coates();
      "pil": case_pil();
      "fir": case_fir();
      "ffw": case_ffw();
      "sqnr": case_sqnr();
      "peak_rules": case_peak_rules();
      "peak_pulse": case_peak_float(0);
      "peak_coded": case_peak_float(1);
      "snapshot": case_snapshot();
      default: fail($sformatf("unknown case %s", test));
    endcase
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
