// ============================================================================
// tb_lane_model.sv : lane model against float64 computations
// ============================================================================

`timescale 1ns / 1ps

module tb_lane_model;

  import mdt_lane_model_pkg::*;

  localparam int WATCHDOG = 2_000_000;
  localparam string DV_ROOT = `MDT_DV_ROOT;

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
        v  = lm_ffw(cfg, x, a, 0, cfg.sfwd);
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
          // the inverse takes its input with three fraction bits
          w = v.copy();
          foreach (w.re[p]) begin
            w.re[p] = v.re[p] <<< LM_INV_FRAC;
            w.im[p] = v.im[p] <<< LM_INV_FRAC;
          end
          w = lm_fiv(cfg, w, cfg.sinv);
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
    v = lm_ffw(cfg, x, a, 0, cfg.sfwd);
    if (!v.any_asat()) fail("unscaled full-scale block did not set asat");

    // the per-job plan of the same block halves just enough
    begin
      lm_plan plan;
      plan = lm_forward_plan(8, 256 * 65535, 65535);
      v = lm_ffw(cfg, x, a, 0, plan.fwd);
      $display("FFW plan for a constant full-scale block: mask %03h exponent %0d, asat %0d",
               plan.fwd, plan.fwd_exp, v.any_asat());
      if (v.any_asat()) fail("planned full-scale block saturated");
      if (v.re[0] != lm_round_even(256 * 65535, plan.fwd_exp))
        fail($sformatf("planned DC bin %0d", v.re[0]));
    end

    // convergent rounding: ties go to the even neighbour
    if (lm_round_even(
            3, 1
        ) != 2 || lm_round_even(
            1, 1
        ) != 0 || lm_round_even(
            -1, 1
        ) != 0 || lm_round_even(
            -3, 1
        ) != -2 || lm_round_even(
            5, 1
        ) != 2 || lm_round_even(
            49152, 15
        ) != 2 || lm_round_even(
            16384, 15
        ) != 0 || lm_round_even(
            16385, 15
        ) != 1 || lm_round_even(
            -16384, 15
        ) != 0 || lm_round_even(
            -49152, 15
        ) != -2)
      fail("round half to even");
  endtask

  // ==========================================================================
  // Case sqnr: CODED correlation against the float circular correlation
  // ==========================================================================
  task automatic case_sqnr();
    lm_cfg cfg;
    longint t[], d[];
    bit a[];
    lm_template tpl;
    lm_plan plan;
    lm_vec y;
    real xf[], yf[];
    bit below;
    below = 0;
    t = new[256];
    foreach (t[i]) t[i] = (rnd64() & 1) ? 32767 : -32767;
    for (int size = 0; size < 4; size++) begin
      real worst;
      cfg = make_cfg(size, 1, 0, 400);
      tpl = lm_template_job(cfg, t);
      if (tpl.weights.len != 256) fail($sformatf("template length %0d", tpl.weights.len));
      if (tpl.tsat) fail($sformatf("template spectrum saturated at N=%0d", cfg.num_bins()));
      worst = 1000.0;
      for (int draw = 0; draw < 5; draw++) begin
        int n;
        real db;
        longint accepted;
        n = cfg.num_bins();
        d = new[n];
        a = new[n];
        xf = new[n];
        accepted = 0;
        foreach (d[i]) begin
          d[i]  = 16 * rnd_range(0, 4095);
          a[i]  = 0;
          xf[i] = real'(d[i]);
          accepted += d[i] / 16;
        end
        plan = lm_data_plan(cfg, lm_data_bound(cfg, accepted, 0), tpl);
        y = lm_coded(cfg, d, a, tpl, plan);
        corr_float(t, xf, $pow(2.0, real'(plan.gain)), yf);
        db = sqnr_db(yf, y.re);
        $display("SQNR N=%0d draw %0d %.2f dB, fwd %03h/%03h inv %03h shift %0d gain %0d asat %0d",
                 n, draw, db, tpl.plan.fwd, plan.fwd, plan.inv, plan.shift, plan.gain,
                 y.any_asat());
        if (db < worst) worst = db;
        if (y.any_asat()) fail($sformatf("sqnr N=%0d draw %0d saturated", n, draw));
        @(posedge clk);
      end
      $display("SQNR N=%0d worst of five %.2f dB (target 55 dB)", cfg.num_bins(), worst);
      if (worst < 55.0) below = 1;
    end
    if (below) fail("correlation SQNR below 55 dB");

    // the bounds of the plan are worst cases: constant full-scale data
    // against constant full-scale templates of either sign, and a single
    // full-scale bin, never saturate
    for (int size = 0; size < 4; size++) begin
      for (int kind = 0; kind < 4; kind++) begin
        longint tw[];
        int n;
        longint accepted;
        cfg = make_cfg(size, 1, 0, 4095);
        n   = cfg.num_bins();
        tw  = new[256];
        foreach (tw[i]) tw[i] = (kind == 1) ? -32768 : ((kind == 3 && i > 0) ? 0 : 32767);
        tpl = lm_template_job(cfg, tw);
        d = new[n];
        a = new[n];
        accepted = 0;
        foreach (d[i]) begin
          d[i] = (kind == 2 && i > 0) ? 0 : 65520;
          a[i] = 0;
          accepted += d[i] / 16;
        end
        plan = lm_data_plan(cfg, lm_data_bound(cfg, accepted, 0), tpl);
        y = lm_coded(cfg, d, a, tpl, plan);
        $display(
            "SQNR worst case N=%0d kind %0d: template fwd %03h, data fwd %03h inv %03h shift %0d gain %0d, asat %0d tsat %0d",
            n, kind, tpl.plan.fwd, plan.fwd, plan.inv, plan.shift, plan.gain, y.any_asat(),
            tpl.tsat);
        if (y.any_asat() || tpl.tsat)
          fail($sformatf("worst-case input saturates at N=%0d kind %0d", n, kind));
      end
      @(posedge clk);
    end

    // a wrong lag orientation must lose the SQNR check
    begin
      longint got[];
      longint accepted;
      cfg = make_cfg(0, 1, 0, 400);
      tpl = lm_template_job(cfg, t);
      d = new[256];
      a = new[256];
      xf = new[256];
      accepted = 0;
      foreach (d[i]) begin
        d[i]  = 16 * rnd_range(0, 4095);
        a[i]  = 0;
        xf[i] = real'(d[i]);
        accepted += d[i] / 16;
      end
      plan = lm_data_plan(cfg, lm_data_bound(cfg, accepted, 0), tpl);
      y = lm_coded(cfg, d, a, tpl, plan);
      corr_float(t, xf, $pow(2.0, real'(plan.gain)), yf);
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

  // Separation chains: spikes of the given heights at the given lags on a
  // zero background, CODED with a one-sample window and unit gain, so every
  // spike is a candidate and only the separation rule decides
  typedef struct {
    string name;
    int    sep;
    int    lags[$];
    int    heights[$];
    int    survivors[$];
  } chain_t;

  chain_t chains[$];

  function automatic string list_text(int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  function automatic void add_chain(string name, int sep, int lags[$], int heights[$],
                                    int survivors[$]);
    chain_t ch;
    ch.name = name;
    ch.sep = sep;
    ch.lags = lags;
    ch.heights = heights;
    ch.survivors = survivors;
    chains.push_back(ch);
  endfunction

  // Monotone chains: rising keeps the last, falling and equal keep the
  // first, when the spacing is below SEP; otherwise every maximum stays and
  // the four largest are kept, the last four of a rising chain
  function automatic void add_monotone(int sep, int count, int spacing, int start, string shape);
    int lags[$], heights[$], survivors[$];
    for (int i = 0; i < count; i++) begin
      lags.push_back(start + i * spacing);
      if (shape == "rising") heights.push_back(100 + 10 * i);
      else if (shape == "falling") heights.push_back(200 - 10 * i);
      else heights.push_back(150);
    end
    if (spacing >= sep) survivors = lags;
    else if (shape == "rising") survivors.push_back(lags[count-1]);
    else survivors.push_back(lags[0]);
    while (survivors.size() > 4) begin
      if (shape == "rising") void'(survivors.pop_front());
      else void'(survivors.pop_back());
    end
    add_chain($sformatf("%s n%0d sep%0d d%0d at%0d", shape, count, sep, spacing, start), sep, lags,
              heights, survivors);
  endfunction

  function automatic void build_chains();
    int starts[3];
    chains.delete();
    starts = '{40, 0, -1};
    foreach (starts[p]) begin
      for (int count = 2; count <= 6; count++) begin
        int seps[3];
        seps = '{3, 4, 9};
        foreach (seps[q]) begin
          for (int spacing = seps[q] - 1; spacing <= seps[q] + 1; spacing++) begin
            int start;
            start = (starts[p] >= 0) ? starts[p] : 255 - (count - 1) * spacing;
            add_monotone(seps[q], count, spacing, start, "rising");
            add_monotone(seps[q], count, spacing, start, "falling");
            add_monotone(seps[q], count, spacing, start, "equal");
          end
        end
      end
    end
    add_chain("sep1 d2", 1, '{20, 22, 24}, '{50, 60, 50}, '{20, 22, 24});
    add_chain("example 10 13 16", 4, '{10, 13, 16}, '{9, 8, 7}, '{10});
    add_chain("valley", 4, '{10, 13, 16}, '{9, 5, 8}, '{10, 16});
    add_chain("hill", 4, '{10, 13, 16}, '{5, 9, 5}, '{13});
    add_chain("removed still removes", 4, '{10, 13, 16, 19}, '{9, 8, 7, 6}, '{10});
    add_chain("wide separation", 63, '{10, 72, 134}, '{5, 9, 7}, '{72});
    add_chain("five apart", 4, '{10, 20, 30, 40, 50}, '{5, 6, 7, 8, 9}, '{20, 30, 40, 50});

    // more than four survivors: the four largest in range order
    add_chain("six, largest farthest", 4, '{20, 40, 60, 80, 100, 120}, '{90, 30, 80, 40, 70, 200},
              '{20, 60, 100, 120});
    add_chain("six, rising to the far end", 9, '{10, 30, 50, 70, 90, 110},
              '{10, 20, 30, 40, 50, 60}, '{50, 70, 90, 110});
    add_chain("six, tie at the smallest kept", 4, '{20, 40, 60, 80, 100, 120},
              '{100, 50, 50, 90, 50, 120}, '{20, 40, 80, 120});
    add_chain("six, tie ahead of the largest", 4, '{20, 40, 60, 80, 100, 120},
              '{60, 90, 60, 95, 60, 99}, '{20, 40, 80, 120});
    add_chain("six, five equal after the largest", 4, '{20, 40, 60, 80, 100, 120},
              '{300, 70, 70, 70, 70, 70}, '{20, 40, 60, 80});
    add_chain("six, largest last, five equal", 4, '{20, 40, 60, 80, 100, 120},
              '{70, 70, 70, 70, 70, 300}, '{20, 40, 60, 120});
    add_chain("six, three pairs", 4, '{20, 40, 60, 80, 100, 120}, '{50, 80, 50, 80, 50, 80},
              '{20, 40, 80, 120});
    add_chain("removed maxima take no place", 4, '{10, 12, 30, 50, 70, 90},
              '{200, 250, 20, 30, 40, 50}, '{12, 50, 70, 90});
    add_chain("separation then selection", 4, '{10, 13, 30, 50, 70, 90, 110},
              '{5, 100, 6, 7, 8, 9, 10}, '{13, 70, 90, 110});
    add_chain("edges count", 4, '{0, 40, 80, 120, 160, 255}, '{10, 20, 30, 40, 50, 60},
              '{80, 120, 160, 255});
    add_chain("edge at lag 0 kept", 4, '{0, 40, 80, 120, 160, 255}, '{60, 20, 30, 10, 50, 40},
              '{0, 80, 160, 255});
  endfunction

  task automatic run_chain(chain_t ch, ref longint got_lags[$], output string seen);
    lm_cfg cfg;
    lm_pil_result info;
    lm_weights w;
    lm_peak_result res;
    longint c[];
    cfg = make_cfg(0, 1, 0, 400);
    cfg.pk_k = 0;
    cfg.pk_min = 0;
    cfg.pk_sep = ch.sep;
    w = new();
    w.w1 = 1;
    w.w2 = 1;
    w.len = 1;
    w.cmax = 1;
    info = flat_info(0, 400);
    c = new[256];
    foreach (c[k]) c[k] = 0;
    foreach (ch.lags[i]) c[ch.lags[i]] = ch.heights[i];
    res = lm_peak(cfg, info, w, c, 0, 0, 0);
    got_lags.delete();
    seen = "";
    foreach (res.lags[i]) begin
      got_lags.push_back(res.lags[i]);
      seen = {seen, $sformatf(" %0d", res.lags[i])};
    end
  endtask

  // The float model's detection on the same chains, through a small driver
  // that adapts to the parameters of its detection function
  task automatic chains_against_float();
    int fd, rc, compared, disagreed;
    string line, cmd;
    fd = $fopen("chains.txt", "w");
    if (fd == 0) fail("cannot write chains.txt");
    foreach (chains[i]) begin
      longint c[256];
      foreach (c[k]) c[k] = 0;
      foreach (chains[i].lags[j]) c[chains[i].lags[j]] = chains[i].heights[j];
      $fwrite(fd, "%0d %0d", i, chains[i].sep);
      foreach (c[k]) $fwrite(fd, " %0d", c[k]);
      $fwrite(fd, "\n");
    end
    $fclose(fd);
    fd = $fopen("chains.py", "w");
    $fwrite(fd, "import inspect, sys\nimport numpy as np\n");
    $fwrite(fd, "sys.path.insert(0, '%s/dv/model')\nimport mdt_float_model as fm\n", DV_ROOT);
    $fwrite(fd, "params = inspect.signature(fm.detections).parameters\n");
    $fwrite(fd, "out = open('chains_float.txt', 'w')\n");
    $fwrite(fd, "for line in open('chains.txt'):\n");
    $fwrite(fd, "    w = line.split()\n");
    $fwrite(fd, "    name, sep = w[0], int(w[1])\n");
    $fwrite(fd, "    y = np.array([float(v) for v in w[2:]])\n");
    $fwrite(fd, "    n = len(y)\n");
    $fwrite(fd, "    cfg = {'mode': 1, 'pkk': 0, 'pksep': sep, 'pkmin': 0, 'shots': 400,\n");
    $fwrite(fd, "           'bins': n, 'fshift': 0, 'sfwd': 0, 'sinv': 0, 'xshift': 0,\n");
    $fwrite(fd, "           'coef': [0] * 16}\n");
    $fwrite(fd, "    values = {'cfg': cfg, 'y': y, 'gain': 1.0, 'w1': 1.0, 'w2': 1.0,\n");
    $fwrite(fd, "              'width': 1, 'bg': 0.0, 'armed': np.full(n, 400.0),\n");
    $fwrite(fd, "              'dead_from': None, 'cmax': 1.0, 'c_max': 1.0}\n");
    $fwrite(fd, "    args = {}\n");
    $fwrite(fd, "    for p in params.values():\n");
    $fwrite(fd, "        if p.name in values:\n");
    $fwrite(fd, "            args[p.name] = values[p.name]\n");
    $fwrite(fd, "        elif p.default is inspect.Parameter.empty:\n");
    $fwrite(fd, "            print('FLOAT DRIVER: unknown parameter ' + p.name)\n");
    $fwrite(fd, "            sys.exit(2)\n");
    $fwrite(fd, "    found = fm.detections(**args)\n");
    $fwrite(fd, "    lags = [int(round(r[0])) for r in found]\n");
    $fwrite(fd, "    out.write(name + ' ' + ' '.join(str(k) for k in lags) + ' END\\n')\n");
    $fwrite(fd, "out.close()\n");
    $fclose(fd);
    rc = $system("python3 chains.py");
    if (rc != 0) fail($sformatf("float model chain driver failed (exit %0d)", rc));
    fd = $fopen("chains_float.txt", "r");
    if (fd == 0) fail("no float chain results");
    compared  = 0;
    disagreed = 0;
    while ($fgets(
        line, fd
    )) begin
      int idx, pos, value;
      string word, model_text, float_text;
      longint got[$];
      int float_lags[$], model_lags[$];
      if ($sscanf(line, "%d", idx) != 1 || idx < 0 || idx >= chains.size())
        fail($sformatf("unparsed float chain line '%s'", line));
      // words after the index up to END
      pos = 0;
      while (pos < line.len() && line[pos] != " ") pos++;
      float_text = "";
      forever begin
        int first;
        while (pos < line.len() && line[pos] == " ") pos++;
        first = pos;
        while (pos < line.len() && line[pos] != " " && line[pos] != "\n") pos++;
        if (pos == first) fail($sformatf("float chain line without END '%s'", line));
        word = line.substr(first, pos - 1);
        if (word == "END") break;
        if ($sscanf(word, "%d", value) != 1) fail($sformatf("unparsed float lag '%s'", word));
        float_lags.push_back(value);
        float_text = {float_text, " ", word};
      end
      run_chain(chains[idx], got, model_text);
      // the float model reports no edge echo, so edges are left out of both
      foreach (got[i]) if (got[i] != 0 && got[i] != 255) model_lags.push_back(int'(got[i]));
      compared++;
      if (model_lags != float_lags) begin
        disagreed++;
        $display("FLOAT CHAIN DISAGREES %s: spikes at%s heights%s sep %0d, model%s, float%s",
                 chains[idx].name, list_text(chains[idx].lags), list_text(chains[idx].heights),
                 chains[idx].sep, model_text, float_text);
      end
    end
    $fclose(fd);
    $display("CHAINS against the float model: %0d compared, %0d disagree", compared, disagreed);
    if (compared != chains.size())
      fail($sformatf("float model answered %0d of %0d chains", compared, chains.size()));
    if (disagreed != 0) fail($sformatf("float model disagrees on %0d chains", disagreed));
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
    cfg.pk_min = 0;
    cfg.frame = 16'hBEEF;
    foreach (cfg.coef[j]) cfg.coef[j] = 0;
    cfg.coef[0] = 1;
    w = lm_pulse_weights(cfg);
    info = flat_info(256, 400);  // one count a bin, 16 sample units: T = 16

    // separation, tie to the nearer, four largest in range order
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
    lags = '{22, 40, 160, 200};
    expect_lags(res, lags, "separation");
    if (rec_field(res.records[0], 32, 16) != 16'hBEEF || rec_field(res.records[0], 4, 4) != 3)
      fail("frame or channel field");
    if (rec_field(res.records[1], 96, 18) != 90) fail("amplitude field");
    if (res.records[3][127:114] != 0 || res.records[3][95:83] != 0 || res.records[3][31:28] != 0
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

    // dead-bin window: k + 16 >= first_dead is dropped and removes nothing
    foreach (c[k]) c[k] = 0;
    c[100] = 80;
    c[103] = 95;
    info.dead = 1;
    info.first_dead = 119;
    res = lm_peak(cfg, info, w, c, 0, 0);
    lags = '{100};
    expect_lags(res, lags, "dead window");
    info.dead  = 0;

    // gain field: -CFG_FIR_SHIFT in PULSE echo records, 0 in no-echo records
    cfg.fshift = 3;
    foreach (c[k]) c[k] = 0;
    c[30] = 40;
    res   = lm_peak(cfg, info, w, c, 0, 0, 77);
    if (rec_field(res.records[0], 20, 8) != 8'hFD || res.gain_exp != -3)
      fail($sformatf("PULSE gain field %02h", rec_field(res.records[0], 20, 8)));
    foreach (c[k]) c[k] = 0;
    res = lm_peak(cfg, info, w, c, 0, 0, 77);
    if (rec_field(res.records[0], 0, 4) != 2 || rec_field(res.records[0], 20, 8) != 0)
      fail("no-echo record gain field");
    cfg.fshift = 0;

    // detection floor: photons on a zero background with unit gain, 16
    // sample units a photon; PK_MIN = 3 keeps out 1 to 3 photons
    begin
      lm_pil_result dark;
      dark = flat_info(0, 400);
      foreach (c[k]) c[k] = 0;
      c[20] = 16;
      c[40] = 32;
      c[60] = 48;
      c[80] = 64;
      cfg.pk_min = 3;
      res = lm_peak(cfg, dark, w, c, 0, 0);
      lags = '{80};
      expect_lags(res, lags, "floor");
      if (res.floor_value != 3 * 4096 || res.thr[0] != 48)
        fail($sformatf("floor %0d threshold %0d", res.floor_value, res.thr[0]));
      // SNR against the floor: 256 * 64 * 256 / 12,288
      if (rec_field(res.records[0], 48, 16) != 341)
        fail($sformatf("SNR over the floor %0d, expected 341", rec_field(res.records[0], 48, 16)));
      cfg.pk_min = 0;
      res = lm_peak(cfg, dark, w, c, 0, 0);
      lags = '{20, 40, 60, 80};
      expect_lags(res, lags, "floor off");
      if (rec_field(res.records[0], 48, 16) != 65535) fail("SNR with a zero denominator");
      // the floor follows the gain: fshift 4 makes a photon one unit
      cfg.pk_min = 3;
      cfg.fshift = 4;
      foreach (c[k]) c[k] = 0;
      c[20] = 3;
      c[40] = 4;
      res   = lm_peak(cfg, dark, w, c, 0, 0);
      lags  = '{40};
      expect_lags(res, lags, "floor with gain");
      // a negative threshold stays when the floor is off
      cfg.pk_min = 0;
      w.w1 = -4;
      res = lm_peak(cfg, info, w, c, 0, 0);
      if (res.thr[0] >= 0) fail($sformatf("negative threshold %0d lost", res.thr[0]));
      w = lm_pulse_weights(cfg);
      cfg.fshift = 0;
    end

    // CODED lag limit N - L, channel gain from the plan
    cfg.coded = 1;
    w = new();
    w.w1 = 1;
    w.w2 = 1;
    w.len = 56;
    w.cmax = 1;
    foreach (c[k]) c[k] = 0;
    c[199] = 90;
    c[200] = 100;
    c[203] = 40;
    c[210] = 300;
    res = lm_peak(cfg, info, w, c, 0, 0, 0);
    lags = '{200};
    expect_lags(res, lags, "coded lag limit");
    res = lm_peak(cfg, info, w, c, 0, 0, -5);
    if (rec_field(res.records[0], 20, 8) != 8'hFB) fail("CODED gain field");

    // NOTPL and NOBG channels give one no-echo record with their flags
    cfg.notpl = 1;
    res = lm_peak(cfg, info, w, c, 1, 9, 0);
    lags = {};
    expect_lags(res, lags, "notpl");
    // ASAT is 0 in a frame without a template, even with saturated input
    if (rec_field(res.records[0], 12, 8) != 8'h10) fail("notpl flags");
    cfg.notpl = 0;
    info.nobg = 1;
    info.bg = 0;
    res = lm_peak(cfg, info, w, c, 0, 9, 0);
    expect_lags(res, lags, "nobg");
    if (rec_field(res.records[0], 12, 8) != 8'h24) fail("nobg flags");
    if (res.records[0][127:48] != 0 || res.records[0][27:20] != 0)
      fail("no-echo record carries data");

    // threshold: 16 (bg W1 + K/16 sqrt(bg W2 S / D_s)) against float, gain 1
    info = flat_info(12345, 400);
    foreach (info.dseg[s]) info.dseg[s] = 400 - 20 * s;
    cfg.pk_k = 8'h50;
    for (int scale = 0; scale < 2; scale++) begin
      w.w1 = scale ? 20 : 50;
      w.w2 = scale ? 10000 : 4375;
      res  = lm_peak(cfg, info, w, c, 0, 0, 0);
      foreach (res.thr[s]) begin
        real tf, mf, sf;
        mf = 16.0 * real'(12345) / 256.0 * real'(w.w1);
        sf = 80.0 * $sqrt(real'(12345) / 256.0 * real'(w.w2) * 400.0 / real'(info.dseg[s]));
        tf = (mf + sf > 131071.0) ? 131071.0 : mf + sf;
        if (abs_real(real'(res.thr[s]) - tf) > 1.0 + 0.01 * sf)
          fail($sformatf("threshold segment %0d: %0d vs float %.2f", s, res.thr[s], tf));
      end
    end

    // separation chains: hand-derived survivors, then the float model
    build_chains();
    foreach (chains[i]) begin
      longint got[$];
      string seen;
      bit same;
      run_chain(chains[i], got, seen);
      same = (got.size() == chains[i].survivors.size());
      foreach (got[j]) if (same && got[j] != chains[i].survivors[j]) same = 0;
      if (!same)
        fail($sformatf("chain %s: model%s, expected %p", chains[i].name, seen, chains[i].survivors
             ));
    end
    $display("CHAINS %0d separation chains match their hand-derived survivors", chains.size());
    chains_against_float();
  endtask

  // ==========================================================================
  // Case peak_float: whole lane, ranges against float64 detections
  // ==========================================================================
  int range_checked = 0;
  int range_missed = 0;

  // Float64 chain of one channel: corrected values, filter, background,
  // thresholds with the floor, separation, SNR. Every float detection at
  // peak SNR 10 or more that is no edge needs a model echo within 1/16 bin.
  task automatic float_compare(lm_cfg cfg, longint h[], int early, longint t[], lm_peak_result res,
                               lm_pil_result info, string tag, output real chain_sqnr);
    int n, l, seglen, win, wlen;
    real cf[], yf[], sums[$], gain, b, mean_f, sigma_f[16], floor_f, w1, w2, cmax;
    int cand[$], kept[$];
    longint model_corr[];
    lm_weights w;
    lm_vec chain;
    n = cfg.num_bins();
    l = cfg.log2n();
    seglen = n / 16;
    gain = $pow(2.0, real'(res.gain_exp));

    // corrected histogram in U12.4 units
    cf = new[n];
    begin
      real d;
      d = real'(cfg.shots - early);
      foreach (cf[k]) begin
        if (!cfg.first_photon) cf[k] = 16.0 * real'(h[k]);
        else if (info.clamp && k >= info.clamp_bin) cf[k] = (k == info.clamp_bin) ? 65535.0 : 0.0;
        else if (info.dead && k >= info.first_dead) cf[k] = 0.0;
        else begin
          cf[k] = 16.0 * real'(cfg.shots) * $ln(d / (d - real'(h[k])));
          if (cf[k] > 65535.0) cf[k] = 65535.0;
          d = d - real'(h[k]);
        end
      end
    end

    // filter, weights and gain
    yf = new[n];
    if (cfg.coded) begin
      real tf[];
      tf = new[n];
      foreach (tf[i]) tf[i] = (i < t.size()) ? real'(t[i]) : 0.0;
      foreach (yf[k]) begin
        yf[k] = 0.0;
        foreach (t[i]) if (t[i] != 0) yf[k] += tf[i] * cf[(i+k)%n];
        yf[k] = yf[k] * gain;
      end
      w = lm_template_weights(t);
    end else begin
      foreach (yf[k]) begin
        yf[k] = 0.0;
        for (int j = 0; j < 16; j++) if (k + j < n) yf[k] += real'(cfg.coef[j]) * cf[k+j];
        yf[k] = yf[k] * gain;
      end
      w = lm_pulse_weights(cfg);
    end
    w1   = real'(w.w1);
    w2   = real'(w.w2);
    cmax = real'(w.cmax);
    wlen = cfg.coded ? w.len : 16;
    win  = (wlen < 1) ? 1 : wlen;

    // background in counts a bin: lower median of the clean segment sums
    for (int s = 0; s < 16; s++) begin
      real sum;
      bit  usable;
      sum = 0.0;
      usable = 1;
      for (int k = s * seglen; k < (s + 1) * seglen; k++) begin
        sum += cf[k];
        if ((info.dead && k >= info.first_dead) || (info.clamp && k == info.clamp_bin)) usable = 0;
      end
      if (usable) sums.push_back(sum);
    end
    if (sums.size() == 0) begin
      chain_sqnr = 0.0;
      return;
    end
    sums.sort();
    b = sums[(sums.size()-1)/2] / real'(seglen) / 16.0;
    mean_f = 16.0 * gain * b * w1;
    floor_f = 16.0 * gain * real'(cfg.pk_min) * cmax;
    foreach (sigma_f[s])
      sigma_f[s] = (info.dseg[s] > 0) ?
          16.0 * gain * $sqrt(b * w2 * real'(cfg.shots) / real'(info.dseg[s])) : 1.0e30;

    // candidates, separation, four largest with the nearer of equal ones
    for (int k = 0; k < n; k++) begin
      int  seg;
      real thr;
      seg = ((k + win - 1 < n - 1) ? k + win - 1 : n - 1) >> (l - 4);
      thr = mean_f + real'(cfg.pk_k) / 16.0 * sigma_f[seg];
      if (cfg.pk_min > 0 && floor_f > thr) thr = floor_f;
      if (!(yf[k] > thr)) continue;
      if (k > 0 && yf[k] < yf[k-1]) continue;
      if (k < n - 1 && yf[k] <= yf[k+1]) continue;
      if (cfg.coded && k > n - wlen) continue;
      if (info.dead && k + win >= info.first_dead) continue;
      cand.push_back(k);
    end
    foreach (cand[i]) begin
      bit removed;
      removed = 0;
      foreach (cand[j]) begin
        int gap;
        gap = (cand[j] > cand[i]) ? cand[j] - cand[i] : cand[i] - cand[j];
        if (i == j || gap >= cfg.pk_sep) continue;
        if (yf[cand[j]] > yf[cand[i]] || (yf[cand[j]] == yf[cand[i]] && cand[j] < cand[i]))
          removed = 1;
      end
      if (!removed) kept.push_back(cand[i]);
    end
    while (kept.size() > 4) begin
      int drop;
      drop = 0;
      foreach (kept[i]) if (yf[kept[i]] <= yf[kept[drop]]) drop = i;
      kept.delete(drop);
    end

    foreach (kept[i]) begin
      int k, seg;
      real a, c0, bb, v, vertex, snr_f, den, best;
      bit is_edge;
      k = kept[i];
      is_edge = (k == 0) || (k == n - 1) || (!cfg.coded && k > n - 16);
      if (is_edge) continue;
      seg = ((k + win - 1 < n - 1) ? k + win - 1 : n - 1) >> (l - 4);
      den = (floor_f > sigma_f[seg]) ? floor_f : sigma_f[seg];
      c0 = yf[k];
      snr_f = (den == 0.0) ? 1.0e30 : (c0 - mean_f) / den;
      if (snr_f < 10.0) continue;
      a = yf[k-1];
      bb = yf[k+1];
      v = a - 2.0 * c0 + bb;
      vertex = real'(k) + ((v == 0.0) ? 0.0 : 0.5 * (a - bb) / v);
      best = 1.0e30;
      foreach (res.lags[j]) begin
        real got;
        got = real'(rec_field(res.records[j], 64, 19)) / 256.0;
        if (abs_real(got - vertex) < best) best = abs_real(got - vertex);
      end
      range_checked++;
      if (best > 1.0 / 16.0) begin
        range_missed++;
        $display("RANGE MISS %s: float range %.4f (SNR %.1f), model echoes at %p, off %.4f", tag,
                 vertex, snr_f, res.lags, best);
      end
    end

    // correlation SQNR of the model chain against float64
    model_corr = info.c;
    if (cfg.coded) chain = lm_coded(cfg, model_corr, info.asat, lm_template_job(cfg, t), res.plan);
    else chain = lm_fir(cfg, model_corr, info.asat);
    begin
      real yf_model[];
      yf_model = new[n];
      // the float filter of the model's own corrected values isolates the
      // transform arithmetic from the pile-up table error
      foreach (yf_model[k]) begin
        yf_model[k] = 0.0;
        if (cfg.coded) begin
          foreach (t[i]) if (t[i] != 0) yf_model[k] += real'(t[i]) * real'(model_corr[(i+k)%n]);
        end else begin
          for (int j = 0; j < 16; j++)
          if (k + j < n) yf_model[k] += real'(cfg.coef[j]) * real'(model_corr[k+j]);
        end
        yf_model[k] = yf_model[k] * gain;
      end
      chain_sqnr = sqnr_db(yf_model, chain.re);
    end
  endtask

  // Largest PULSE gain without saturation, as firmware would tune the FIR
  // shift; CODED frames are scaled per job
  function automatic void tune_fir_shift(lm_cfg cfg, longint h[], int early);
    lm_peak_result res;
    for (int shift = 0; shift < 32; shift++) begin
      cfg.fshift = shift;
      res = lm_channel(cfg, h, early, 0, null);
      if (!res.asat) return;
    end
  endfunction

  function automatic void coded_template(ref longint t[]);
    t = new[256];
    foreach (t[i]) t[i] = 0;
    for (int p = 0; p < 7; p++) begin
      int at;
      at = (p == 0) ? 4 : int'(rnd_range(4, 245));
      for (int i = at - 4; i <= at + 4; i++)
      t[i] = lm_sat(t[i] + longint'(20000.0 * $exp(-real'((i - at) * (i - at)) / 3.0)), 16);
    end
  endfunction

  function automatic void draw_hist(lm_cfg cfg, real rate[], ref longint h[], output int early);
    if (cfg.first_photon) begin
      first_photon_hist(rate, cfg.shots, 0.0, h, early);
    end else begin
      h = new[rate.size()];
      early = 0;
      foreach (h[k]) begin
        h[k] = rnd_poisson(rate[k] * real'(cfg.shots));
        if (h[k] > 4095) h[k] = 4095;
      end
    end
  endfunction

  task automatic case_peak_float(bit coded);
    lm_cfg cfg;
    longint h[], t[];
    real rate[];
    lm_peak_result res;
    lm_pil_result info;
    lm_template tpl;
    int early;
    real worst_sqnr;

    coded_template(t);
    worst_sqnr = 1000.0;
    for (int trial = 0; trial < 48; trial++) begin
      int  n;
      real db;
      bit  first;
      first = trial % 2;
      cfg = make_cfg((trial / 2) % 4, coded, first, first ? 2000 : 400);
      n = cfg.num_bins();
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
      draw_hist(cfg, rate, h, early);

      tpl = null;
      if (coded) tpl = lm_template_job(cfg, t);
      else tune_fir_shift(cfg, h, early);
      res  = lm_channel(cfg, h, early, trial % 16, tpl);
      info = lm_pil(cfg, h, early);
      float_compare(cfg, h, early, t, res, info, $sformatf("trial %0d", trial), db);
      if (db < worst_sqnr) worst_sqnr = db;
      $display("PEAK trial %0d N=%0d %s %s: %0d echoes, gain %0d, chain SQNR %.1f dB, asat %0d",
               trial, n, coded ? "CODED" : "PULSE", first ? "FIRST" : "MULTI", res.lags.size(),
               res.gain_exp, db, res.asat);
      if (res.asat) fail($sformatf("trial %0d saturated", trial));
      @(posedge clk);
    end
    $display("RANGE checked %0d missed %0d (%.2f %%), worst chain SQNR %.1f dB", range_checked,
             range_missed,
             (range_checked == 0) ? 0.0 : 100.0 * real'(range_missed) / real'(range_checked),
             worst_sqnr);
    if (range_checked < 50) fail($sformatf("only %0d detections at SNR 10 or more", range_checked));
    if (real'(range_missed) > 0.01 * real'(range_checked))
      fail($sformatf("%0d of %0d ranges off by more than 1/16 bin", range_missed, range_checked));
  endtask

  // ==========================================================================
  // Case lowcount: CODED, 2,048 bins, 400 shots, ambient 0.01 photons a bin
  // and shot, one 50-photon echo, both acquisition modes, AUTO set
  // ==========================================================================
  task automatic case_lowcount();
    longint seven[], single[];
    coded_template(seven);
    // a code of one chip: the laser pulse alone
    single = new[256];
    foreach (single[i]) single[i] = 0;
    for (int i = 0; i <= 8; i++)
      single[i] = longint'(20000.0 * $exp(-real'((i - 4) * (i - 4)) / 3.0));
    for (int code = 0; code < 2; code++) begin
      for (int mode = 0; mode < 2; mode++) begin
        real worst, sum_db;
        int checked_before, missed_before, found;
        longint t[];
        string name;
        t = code ? single : seven;
        name = $sformatf(
            "%s %s",
            mode ? "FIRST_PHOTON" : "MULTI_EVENT",
            code ? "one-chip code" : "seven-pulse code"
        );
        worst = 1000.0;
        sum_db = 0.0;
        found = 0;
        checked_before = range_checked;
        missed_before = range_missed;
        for (int trial = 0; trial < 12; trial++) begin
          lm_cfg cfg;
          lm_template tpl;
          lm_peak_result res;
          lm_pil_result info;
          longint h[];
          real rate[], shape_sum, db;
          int early, at, n;
          cfg = make_cfg(3, 1, mode, 400);
          n = cfg.num_bins();
          rate = new[n];
          foreach (rate[k]) rate[k] = 0.01;
          // FIRST_PHOTON shots are used up within a few hundred bins
          at = mode ? int'(rnd_range(20, 120)) : int'(rnd_range(20, 1700));
          shape_sum = 0.0;
          foreach (t[i]) shape_sum += real'(t[i]);
          foreach (t[i]) rate[at+i] += 50.0 / real'(cfg.shots) * real'(t[i]) / shape_sum;
          draw_hist(cfg, rate, h, early);
          tpl  = lm_template_job(cfg, t);
          res  = lm_channel(cfg, h, early, 0, tpl);
          info = lm_pil(cfg, h, early);
          float_compare(cfg, h, early, t, res, info, $sformatf("lowcount %s trial %0d", name, trial
                        ), db);
          foreach (res.lags[i]) if (res.lags[i] >= at - 2 && res.lags[i] <= at + 2) found++;
          $display(
              "LOWCOUNT %s trial %0d: echo at %0d, echoes %p, fwd %03h inv %03h shift %0d gain %0d, SQNR %.1f dB",
              name, trial, at, res.lags, res.plan.fwd, res.plan.inv, res.plan.shift, res.gain_exp,
              db);
          if (res.asat) fail($sformatf("lowcount trial %0d saturated", trial));
          if (tpl.tsat) fail("lowcount template spectrum saturated");
          if (db < worst) worst = db;
          sum_db += db;
          @(posedge clk);
        end
        $display(
            "LOWCOUNT %s: SQNR worst %.1f dB, mean %.1f dB; echo found in %0d of 12; ranges checked %0d missed %0d",
            name, worst, sum_db / 12.0, found, range_checked - checked_before,
            range_missed - missed_before);
      end
    end
    if (range_checked == 0) fail("no low-count detection at SNR 10 or more");
    if (real'(range_missed) > 0.01 * real'(range_checked))
      fail($sformatf(
           "%0d of %0d low-count ranges off by more than 1/16 bin", range_missed, range_checked));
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
    a.pk_sep = 63;
    a.auto_scale = 0;
    a.pk_min = 201;
    a.frame = 16'hA5C3;
    a.notpl = 1;
    foreach (a.coef[j]) a.coef[j] = int'(rnd_range(-2048, 2047));
    snap = a.to_snap();
    b = new();
    b.from_snap(snap);
    if (b.size_code != 2 || !b.coded || !b.first_photon || b.shots != 1234 || b.sfwd != 11'h2A5
        || b.sinv != 11'h14B || b.xshift != 17 || b.fshift != 30 || b.pk_k != 8'hC3 ||
        b.pk_sep != 63 || b.frame != 16'hA5C3 || !b.notpl || b.coef != a.coef ||
        b.auto_scale || b.pk_min != 201)
      fail("snapshot round trip");
    if (snap[MDT_CFG_SHOTS_LSB+:12] != 12'd1234 || snap[MDT_SNAP_FRAME_LSB+:16] != 16'hA5C3 ||
        snap[MDT_CFG_AUTO] || snap[MDT_CFG_PKMIN_LSB+:8] != 8'd201)
      fail("snapshot field offsets");
    a = new();
    if (!a.auto_scale || a.pk_min != 3 || a.to_snap() != a.to_snap() || !a.to_snap() [MDT_CFG_AUTO])
      fail("reset values of AUTO and CFG_PK_MIN");
  endtask

  // ==========================================================================
  // Case selection
  // ==========================================================================


  // ==========================================================================
  // Case refine: exact refinement rules on hand-made histories
  // ==========================================================================
  // A one-sample template (t[0] = 1, L = 1) makes X[k] = h'[k], and a gain
  // of F makes the amplitude X itself. With zero background the thresholds
  // are 0, so every expectation below follows from the values by hand.
  function automatic lm_history unit_history(longint x[], int frac, int cap, longint nomb);
    lm_history hist;
    hist = new();
    hist.h = x;
    hist.t = new[MDT_TPL_LEN];
    foreach (hist.t[i]) hist.t[i] = (i == 0);
    hist.frac = frac;
    hist.cap = cap;
    hist.nomb = nomb;
    hist.nomb_gain = -64;
    hist.bn_override = -1;
    return hist;
  endfunction

  task automatic expect_echo(lm_peak_result res, int index, int range, int amp, bit covf,
                             string tag);
    if (rec_field(res.records[index], 64, 19) != range)
      fail($sformatf("%s: echo %0d range %0d, expected %0d", tag, index,
                     rec_field(res.records[index], 64, 19), range));
    if (rec_field(res.records[index], 96, 18) != amp)
      fail($sformatf("%s: echo %0d amplitude %0d, expected %0d", tag, index,
                     rec_field(res.records[index], 96, 18), amp));
    if (rec_field(res.records[index], 12 + LM_RFLAG_COVF, 1) != covf)
      fail($sformatf("%s: echo %0d COVF %0d, expected %0d", tag, index,
                     rec_field(res.records[index], 12 + LM_RFLAG_COVF, 1), covf));
  endtask

  task automatic case_refine();
    lm_cfg cfg;
    lm_pil_result info;
    lm_weights w;
    lm_peak_result res;
    lm_history hist;
    lm_refine_set rs;
    longint c[], x[];
    int lags[$];
    int frac;

    frac = 4;
    cfg = make_cfg(0, 1, 0, 400);
    cfg.pk_sep = 4;
    cfg.pk_k = 0;
    cfg.pk_min = 0;
    w = new();
    w.w1 = 1;
    w.w2 = 1;
    w.len = 1;
    w.cmax = 1;
    info = flat_info(0, 400);
    c = new[256];
    x = new[256];

    // exact tie inside SEP: the chain ranks lag 102 higher, the exact values
    // tie and the later one goes; a = 20, b = 30 give q = 26
    foreach (c[k]) c[k] = -100;
    foreach (x[k]) x[k] = 0;
    x[99] = 20;
    x[100] = 50;
    x[101] = 30;
    x[102] = 50;
    c[99] = 20;
    c[100] = 49;
    c[101] = 30;
    c[102] = 51;
    res = lm_peak(cfg, info, w, c, 0, 0, frac);
    lags = '{102};
    expect_lags(res, lags, "tie, streaming");
    hist = unit_history(x, frac, 8, 4);
    res = lm_peak(cfg, info, w, c, 0, 0, frac, hist);
    lags = '{100};
    expect_lags(res, lags, "tie, exact");
    expect_echo(res, 0, 100 * 256 + 26, 50, 0, "tie, exact");
    if (res.nominated != 2) fail($sformatf("tie: %0d nominated, expected 2", res.nominated));

    // tie for the fourth place: 300, 250 and 200 lead, and of the equal
    // 100 at lags 100 and 140 the nearer is kept
    foreach (c[k]) c[k] = -100;
    foreach (x[k]) x[k] = 0;
    x[20] = 300;
    x[60] = 200;
    x[100] = 100;
    x[140] = 100;
    x[180] = 250;
    foreach (c[k]) c[k] = (x[k] == 0) ? -100 : x[k];
    c[100] = 99;
    c[140] = 101;
    res = lm_peak(cfg, info, w, c, 0, 0, frac);
    lags = '{20, 60, 140, 180};
    expect_lags(res, lags, "fourth place, streaming");
    res = lm_peak(cfg, info, w, c, 0, 0, frac, unit_history(x, frac, 8, 4));
    lags = '{20, 60, 100, 180};
    expect_lags(res, lags, "fourth place, exact");
    expect_echo(res, 2, 100 * 256, 100, 0, "fourth place, exact");

    // plateau of three equal values: only its last sample is a candidate,
    // and a = c0 = 80, b = 10 give q = 128 toward the earlier side
    foreach (c[k]) c[k] = -100;
    foreach (x[k]) x[k] = 0;
    x[49] = 10;
    x[50] = 80;
    x[51] = 80;
    x[52] = 80;
    x[53] = 10;
    foreach (c[k]) c[k] = (x[k] == 0) ? -100 : x[k];
    c[50] = 81;
    c[52] = 79;
    res = lm_peak(cfg, info, w, c, 0, 0, frac);
    lags = '{50};
    expect_lags(res, lags, "plateau, streaming");
    res = lm_peak(cfg, info, w, c, 0, 0, frac, unit_history(x, frac, 8, 4));
    lags = '{52};
    expect_lags(res, lags, "plateau, exact");
    expect_echo(res, 0, 52 * 256 - 128, 80, 0, "plateau, exact");
    if (res.nominated != 3) fail($sformatf("plateau: %0d nominated, expected 3", res.nominated));

    // table overflow at C = 4: of the equal smallest streaming values at
    // lags 60 and 90 the later leaves, and every record carries COVF
    foreach (c[k]) c[k] = -100;
    foreach (x[k]) x[k] = 0;
    x[30] = 40;
    x[60] = 10;
    x[90] = 10;
    x[120] = 50;
    x[150] = 60;
    foreach (c[k]) c[k] = (x[k] == 0) ? -100 : x[k];
    res = lm_peak(cfg, info, w, c, 0, 0, frac, unit_history(x, frac, 4, 4));
    lags = '{30, 60, 120, 150};
    expect_lags(res, lags, "overflow");
    if (!res.covf || res.nominated != 5) fail("overflow: COVF or nomination count");
    for (int i = 0; i < 4; i++) expect_echo(res, i, lags[i] * 256, x[lags[i]], 1, "overflow");
    res = lm_peak(cfg, info, w, c, 0, 0, frac, unit_history(x, frac, 5, 4));
    if (res.covf) fail("five nominations in a table of five set COVF");

    // nomination bound: a lag more than Bn below the threshold is not
    // nominated, one within Bn is, and the exact value then decides
    foreach (c[k]) c[k] = -100;
    foreach (x[k]) x[k] = 0;
    x[40] = 3;
    x[80] = 3;
    c[40] = -4;
    c[80] = -3;
    res = lm_peak(cfg, info, w, c, 0, 0, frac, unit_history(x, frac, 8, 4));
    lags = '{80};
    expect_lags(res, lags, "bound");

    // exact threshold: the floor makes T = 64 at g = F - 2, and
    // X 2^(g - F) > T then needs X > 256
    cfg.pk_min = 1;
    foreach (c[k]) c[k] = -100;
    foreach (x[k]) x[k] = 0;
    x[40] = 256;
    x[80] = 257;
    c[40] = 64;
    c[80] = 64;
    res = lm_peak(cfg, info, w, c, 0, 0, frac - 2, unit_history(x, frac, 8, 4));
    lags = '{80};
    expect_lags(res, lags, "exact threshold");
    expect_echo(res, 0, 80 * 256, 64, 0, "exact threshold");
    cfg.pk_min = 0;

    // nomination bound of a channel: 3 W2 = 3,000 gives r = 6
    // and without forward halving the term 2^(g - e_t + 22) takes over from
    // B_N = 256 above g - e_t = -14
    cfg.first_photon = 1;
    if (lm_nom_bound(cfg, 1000, -13, 256, 22, 0, 2) != 257) fail("Bn at g = -13");
    if (lm_nom_bound(cfg, 1000, -12, 256, 22, 0, 2) != 257) fail("Bn at g = -12");
    if (lm_nom_bound(cfg, 1000, -10, 256, 22, 0, 2) != 1024 + 1) fail("Bn at g = -10");
    if (lm_nom_bound(cfg, 1000, -5, 256, 22, 0, 2) != 32768 + 2) fail("Bn at g = -5");
    if (lm_nom_bound(cfg, 1000, -3, 256, 22, 0, 2) != 131071) fail("Bn saturation");
    if (lm_nom_bound(cfg, 1000, -3, 256, 22, 0, 16) != 256 + 8) fail("Bn with e_t = 16");
    cfg.first_photon = 0;
    if (lm_nom_bound(cfg, 1000, -10, 256, 22, 0, 2) != 1024) fail("Bn in MULTI_EVENT");
    if (lm_nom_bound(cfg, 1000, -3, 256, 22, 1, 2) != 256) fail("Bn with a forward halving");

    // history values: 5 photons at D = 3,990, 3,985 and 3,980 of 4,000 shots
    // are 80.25, 80.35 and 80.45 counts, 80 each on 16 bits
    if (lm_hist_ideal(5, 3985, 4000, 4) != 1284 || lm_hist_ideal(5, 3980, 4000, 4) != 1286 ||
        lm_hist_ideal(5, 3975, 4000, 4) != 1287)
      fail("ideal history values");
    if (lm_coates_hist(5, 3985, 4000) - 1284 > 1 || lm_coates_hist(5, 3985, 4000) - 1284 < -1 ||
        lm_coates_hist(5, 3980, 4000) - 1286 > 1 || lm_coates_hist(5, 3980, 4000) - 1286 < -1 ||
        lm_coates_hist(5, 3975, 4000) - 1287 > 1 || lm_coates_hist(5, 3975, 4000) - 1287 < -1)
      fail("table-based history values beyond 1 LSB of the ideal values");
    rs = new();
    rs.frac = 4;
    cfg.first_photon = 0;
    begin
      longint h[];
      lm_history mh;
      h = new[256];
      foreach (h[k]) h[k] = k % 7;
      mh = lm_history_job(cfg, h, 0, null, rs);
      foreach (h[k]) if (mh.h[k] != h[k] * 256) fail("MULTI_EVENT history is not 2^F times the sample");
    end
    $display("REFINE directed cases passed");
  endtask

  // ==========================================================================
  // Case study: refinement constants on the channels of a job file
  // ==========================================================================
  // The job file holds refinement sets and frames (written by coded_study.py
  // from the stimulus of the top-level cases). Every channel gives its
  // records under every set, and the statistics set adds the exact
  // correlation at every lag.
  typedef struct {
    int     id;
    bit     refine;
    bit     per_channel;
    bit     stats;
    lm_refine_set rs;
  } study_set_t;

  task automatic study_stats(int fo, int id, int frame, int chan, lm_cfg cfg, lm_pil_result info,
                             lm_template tpl, longint c[], lm_peak_result res, lm_history hist);
    int nb, n, win, seg, exact, missing;
    longint x[];
    real worst, err;
    bit nominated, candidate;
    nb = cfg.num_bins();
    n = cfg.log2n();
    win = (tpl.weights.len < 1) ? 1 : tpl.weights.len;
    x = new[nb];
    foreach (x[k]) x[k] = lm_xcorr(hist, k, tpl.weights.len);
    worst = 0.0;
    foreach (x[k]) begin
      err = real'(c[k]) - real'(x[k]) * (2.0 ** (res.gain_exp - hist.frac));
      if (err < 0.0) err = -err;
      if (err > worst) worst = err;
    end
    exact = 0;
    missing = 0;
    for (int k = 0; k < nb; k++) begin
      if (k > nb - tpl.weights.len) continue;
      if (info.dead && k + win >= info.first_dead) continue;
      seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
      candidate = lm_exact_above(x[k], res.gain_exp, hist.frac, res.thr[seg]) &&
          (k == 0 || x[k] >= x[k-1]) && (k == nb - 1 || x[k] > x[k+1]);
      nominated = (c[k] + res.bn > res.thr[seg]) && (k == 0 || c[k] + 2 * res.bn >= c[k-1]) &&
          (k == nb - 1 || c[k] + 2 * res.bn > c[k+1]);
      exact += candidate;
      if (candidate && !nominated) begin
        missing++;
        $fdisplay(fo, "UNNOMINATED %0d %0d %0d %0d c %0d X %0d Bn %0d", id, frame, chan, k, c[k],
                  x[k], res.bn);
      end
    end
    $fdisplay(fo, "ERR %0d %0d %0d %0d %.3f %0d %0d %0d", id, frame, chan, res.gain_exp, worst,
              res.bn, exact, missing);
    $fwrite(fo, "TAB %0d %0d %0d %0d %0d", id, frame, chan, cfg.pk_sep, res.table_lags.size());
    foreach (res.table_lags[i]) begin
      int k;
      k = res.table_lags[i];
      seg = ((k + win - 1 < nb - 1) ? k + win - 1 : nb - 1) >> (n - 4);
      $fwrite(fo, " %0d:%0d:%0d:%0d", k, c[k], lm_shift(x[k], res.gain_exp - hist.frac), res.thr[seg]);
    end
    $fwrite(fo, "\n");
  endtask

  task automatic case_study();
    string in_path, out_path, word;
    int fi, fo, code, frames_done, channels_done;
    study_set_t sets[$];
    lm_cfg cfg;
    longint t[];
    bit have_tpl;

    if (!$value$plusargs("study_in=%s", in_path)) fail("study needs +study_in=<job file>");
    if (!$value$plusargs("study_out=%s", out_path)) fail("study needs +study_out=<result file>");
    fi = $fopen(in_path, "r");
    if (fi == 0) fail($sformatf("cannot open %s", in_path));
    fo = $fopen(out_path, "w");
    if (fo == 0) fail($sformatf("cannot open %s", out_path));
    t = new[MDT_TPL_LEN];
    have_tpl = 0;
    frames_done = 0;
    channels_done = 0;

    while ($fscanf(fi, "%s", word) == 1) begin
      if (word == "SET") begin
        study_set_t set;
        int frac, cap, mode;
        longint unsigned seed;
        set.rs = new();
        code = $fscanf(fi, "%d %d %d %d %d %d %d %d %d %d", set.id, frac, cap, set.rs.nomb[0],
                       set.rs.nomb[1], set.rs.nomb[2], set.rs.nomb[3], set.rs.nomb_gain, seed,
                       mode);
        if (code != 10) fail("unparsed SET line");
        set.rs.enable = (frac >= 0);
        set.rs.frac = frac;
        set.rs.cap = cap;
        set.rs.perturb = seed;
        set.refine = (frac >= 0);
        set.per_channel = (mode & 1) != 0;
        set.stats = (mode & 2) != 0;
        set.rs.keep_streaming = (mode & 4) != 0;
        set.rs.ideal = (mode & 8) == 0;
        sets.push_back(set);
      end else if (word == "FRAME") begin
        int frame, size_code, mode, shots, pkk, pksep, pkmin, auto_scale, sfwd, sinv, xshift;
        int fshift;
        code = $fscanf(fi, "%d %d %d %d %d %d %d %d %d %d %d %d", frame, size_code, mode, shots,
                       pkk, pksep, pkmin, auto_scale, sfwd, sinv, xshift, fshift);
        if (code != 12) fail("unparsed FRAME line");
        cfg = new();
        cfg.frame = frame;
        cfg.size_code = size_code;
        cfg.coded = mode[MDT_MODE_CODED];
        cfg.first_photon = mode[MDT_MODE_FIRST];
        cfg.dither = mode[MDT_MODE_DITHER];
        cfg.shots = shots;
        cfg.pk_k = pkk;
        cfg.pk_sep = pksep;
        cfg.pk_min = pkmin;
        cfg.auto_scale = auto_scale[0];
        cfg.sfwd = sfwd;
        cfg.sinv = sinv;
        cfg.xshift = xshift;
        cfg.fshift = fshift;
        foreach (cfg.coef[j]) if ($fscanf(fi, "%d", cfg.coef[j]) != 1) fail("unparsed coefficient");
        frames_done++;
      end else if (word == "TPL") begin
        foreach (t[i]) if ($fscanf(fi, "%d", t[i]) != 1) fail("unparsed template");
        have_tpl = 1;
      end else if (word == "CH") begin
        int chan, early, nb;
        longint accepted, bn_chan;
        longint h[];
        lm_pil_result info;
        lm_template tpl;
        lm_plan plan;
        lm_vec corr;
        lm_peak_result res;
        lm_history hist;
        code = $fscanf(fi, "%d %d %d %d", chan, early, accepted, bn_chan);
        if (code != 4) fail("unparsed CH line");
        nb = cfg.num_bins();
        h = new[nb];
        foreach (h[k]) if ($fscanf(fi, "%d", h[k]) != 1) fail("unparsed histogram");
        channels_done++;
        if (!cfg.coded) begin
          res = lm_channel(cfg, h, early, chan, null, accepted);
          foreach (sets[i])
          foreach (res.records[r])
          $fdisplay(fo, "REC %0d %0d %0d %032h", sets[i].id, cfg.frame, chan, res.records[r]);
          continue;
        end
        if (!have_tpl) fail("CODED channel before any template");

        // transforms once, then every set
        tpl  = lm_template_job(cfg, t);
        info = lm_pil(cfg, h, early, chan, 0);
        plan = lm_data_plan(cfg, lm_data_bound(cfg, accepted, early), tpl);
        corr = lm_coded(cfg, info.c, info.asat, tpl, plan);
        foreach (sets[i]) begin
          hist = null;
          if (sets[i].refine) begin
            sets[i].rs.bn_override = sets[i].per_channel ? bn_chan : -1;
            hist = lm_history_job(cfg, h, early, tpl, sets[i].rs);
            hist.halvings = plan.fwd_exp;
          end
          res = lm_peak(cfg, info, tpl.weights, corr.re, corr.any_asat(), chan, plan.gain, hist);
          foreach (res.records[r])
          $fdisplay(fo, "REC %0d %0d %0d %032h", sets[i].id, cfg.frame, chan, res.records[r]);
          if (hist != null)
            $fdisplay(fo, "NOM %0d %0d %0d %0d %0d %0d %0d %0d", sets[i].id, cfg.frame, chan,
                      res.nominated, res.covf, res.bn, plan.gain, tpl.weights.len);
          if (hist != null && sets[i].stats)
            study_stats(fo, sets[i].id, cfg.frame, chan, cfg, info, tpl, corr.re, res, hist);
        end
      end else begin
        fail($sformatf("unknown job file word %s", word));
      end
    end
    $fclose(fi);
    $fclose(fo);
    $display("STUDY %0d sets, %0d frames, %0d channels", sets.size(), frames_done, channels_done);
    if (channels_done == 0) fail("study job file without channels");
  endtask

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
      "lowcount": case_lowcount();
      "snapshot": case_snapshot();
      "refine": case_refine();
      "study": case_study();
      default: fail($sformatf("unknown case %s", test));
    endcase
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
