// ============================================================================
// tb_mdt_sdf.sv : mdt_ffw, mdt_xsp and mdt_fiv against float64 models
// ============================================================================

`timescale 1ns / 1ps

module tb_mdt_sdf;

  `include "mdt_defs.vh"

  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;
  localparam MAXN = 2048;
  localparam real PI = 3.14159265358979323846;
  localparam int WATCHDOG = 4_000_000;

  // --------------------------------------------------------------------------
  // Clock, reset, snapshots
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  logic [2*MDT_SNAP_W-1:0] sch_snap;
  logic fir_valid;
  logic [DW-1:0] fir_data;
  logic [SW-1:0] fir_sb;
  wire ffw_valid, xsp_valid, fiv_valid;
  wire [DW-1:0] ffw_re, ffw_im, xsp_re, xsp_im, fiv_data;
  wire [SW-1:0] ffw_sb, xsp_sb, fiv_sb;

  mdt_ffw u_ffw (
      .clk      (clk),
      .rst_n    (rst_n),
      .fir_valid(fir_valid),
      .fir_data (fir_data),
      .fir_sb   (fir_sb),
      .sch_snap (sch_snap),
      .ffw_valid(ffw_valid),
      .ffw_re   (ffw_re),
      .ffw_im   (ffw_im),
      .ffw_sb   (ffw_sb)
  );

  mdt_xsp u_xsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .ffw_valid(ffw_valid),
      .ffw_re   (ffw_re),
      .ffw_im   (ffw_im),
      .ffw_sb   (ffw_sb),
      .sch_snap (sch_snap),
      .xsp_valid(xsp_valid),
      .xsp_re   (xsp_re),
      .xsp_im   (xsp_im),
      .xsp_sb   (xsp_sb)
  );

  mdt_fiv u_fiv (
      .clk      (clk),
      .rst_n    (rst_n),
      .xsp_valid(xsp_valid),
      .xsp_re   (xsp_re),
      .xsp_im   (xsp_im),
      .xsp_sb   (xsp_sb),
      .sch_snap (sch_snap),
      .fiv_valid(fiv_valid),
      .fiv_data (fiv_data),
      .fiv_sb   (fiv_sb)
  );

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    errors++;
    $fatal(1);
  endtask

  task automatic set_snap(input int slot, input int size_code, input bit coded, input int sfwd,
                          input int sinv, input int xshift);
    logic [MDT_SNAP_W-1:0] s;
    s = '0;
    s[MDT_CFG_SIZE_LSB+:MDT_SIZE_W] = size_code[1:0];
    s[MDT_CFG_MODE_LSB+MDT_MODE_CODED] = coded;
    s[MDT_CFG_SFWD_LSB+:MDT_SCALE_W] = sfwd[10:0];
    s[MDT_CFG_SINV_LSB+:MDT_SCALE_W] = sinv[10:0];
    s[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W] = xshift[4:0];
    sch_snap[slot*MDT_SNAP_W+:MDT_SNAP_W] = s;
  endtask

  // --------------------------------------------------------------------------
  // Stream driver, gap probability in percent
  // --------------------------------------------------------------------------
  int gap_pct = 0;

  // Valid stays high across job boundaries; drain() ends a stream
  task automatic send_job(input int job, input int slot, input int chan, input int n,
                          input int data[]);
    for (int i = 0; i < n; i++) begin
      while (gap_pct > 0 && $urandom_range(
          99
      ) < gap_pct) begin
        fir_valid <= 1'b0;
        @(posedge clk);
      end
      fir_valid <= 1'b1;
      fir_data <= data[i][DW-1:0];
      fir_sb <= '0;
      fir_sb[MDT_SB_FIRST] <= (i == 0);
      fir_sb[MDT_SB_LAST] <= (i == n - 1);
      fir_sb[MDT_SB_CHAN_LSB+:4] <= chan[3:0];
      fir_sb[MDT_SB_JOB_LSB+:2] <= job[1:0];
      fir_sb[MDT_SB_SNAP] <= slot[0];
      @(posedge clk);
    end
  endtask

  task automatic send_flush(input int slot, input int n);
    int zeros[];
    zeros = new[2 * (n - 1) + 16];
    foreach (zeros[i]) zeros[i] = 0;
    send_job(MDT_JOB_FLUSH, slot, 0, zeros.size(), zeros);
  endtask

  // --------------------------------------------------------------------------
  // Output capture, one record per job seen at the output
  // --------------------------------------------------------------------------
  typedef struct {
    int job;
    int chan;
    bit asat;
    int re[$];
    int im[$];
    logic [SW-1:0] sb[$];
  } block_t;

  block_t ffw_blocks[$];
  block_t fiv_blocks[$];
  int ffw_count = 0;
  logic [SW+DW-1:0] ffw_stream[$];

  always @(posedge clk) begin
    if (ffw_valid) begin
      if (ffw_sb[MDT_SB_FIRST]) begin
        block_t b;
        b.job  = ffw_sb[MDT_SB_JOB_LSB+:2];
        b.chan = ffw_sb[MDT_SB_CHAN_LSB+:4];
        b.asat = 1'b0;
        ffw_blocks.push_back(b);
      end
      if (ffw_blocks.size() > 0) begin
        ffw_blocks[$].re.push_back($signed(ffw_re));
        ffw_blocks[$].im.push_back($signed(ffw_im));
        ffw_blocks[$].sb.push_back(ffw_sb);
        ffw_blocks[$].asat |= ffw_sb[MDT_SB_ASAT];
      end
      ffw_stream.push_back({ffw_sb, ffw_re});
    end
    if (fiv_valid) begin
      if (fiv_sb[MDT_SB_FIRST]) begin
        block_t b;
        b.job  = fiv_sb[MDT_SB_JOB_LSB+:2];
        b.chan = fiv_sb[MDT_SB_CHAN_LSB+:4];
        b.asat = 1'b0;
        fiv_blocks.push_back(b);
      end
      if (fiv_blocks.size() > 0) begin
        fiv_blocks[$].re.push_back($signed(fiv_data));
        fiv_blocks[$].sb.push_back(fiv_sb);
        fiv_blocks[$].asat |= fiv_sb[MDT_SB_ASAT];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Float64 references
  // --------------------------------------------------------------------------
  real cos_tab[MAXN];
  real sin_tab[MAXN];

  function automatic int bitrev(input int value, input int bits);
    int r = 0;
    for (int i = 0; i < bits; i++) r = (r << 1) | ((value >> i) & 1);
    return r;
  endfunction

  function automatic void tables(input int n);
    for (int i = 0; i < n; i++) begin
      cos_tab[i] = $cos(2.0 * PI * i / n);
      sin_tab[i] = $sin(2.0 * PI * i / n);
    end
  endfunction

  // X[k] = sum x[i] exp(-j 2 pi i k / n)
  function automatic void dft(input int n, input real x[], output real xr[], output real xi[]);
    xr = new[n];
    xi = new[n];
    for (int k = 0; k < n; k++) begin
      real sr = 0.0, si = 0.0;
      for (int i = 0; i < n; i++) begin
        int idx = (i * k) % n;
        sr += x[i] * cos_tab[idx];
        si -= x[i] * sin_tab[idx];
      end
      xr[k] = sr;
      xi[k] = si;
    end
  endfunction

  function automatic int bits_set(input int value, input int log_n);
    int c = 0;
    for (int i = 0; i < log_n; i++) c += (value >> i) & 1;
    return c;
  endfunction

  // Spectrum check: block b of the ffw output against the DFT
  task automatic check_ffw(input block_t b, input int data[], input int log_n, input int sfwd,
                           input string what);
    int n = 1 << log_n;
    real x[], xr[], xi[];
    real scale, err, err_max = 0.0, err_sum = 0.0, sig_sum = 0.0, sqnr;
    if (b.re.size() != n)
      fail($sformatf("%s: block has %0d samples, expected %0d", what, b.re.size(), n));
    x = new[n];
    foreach (x[i]) x[i] = data[i];
    tables(n);
    dft(n, x, xr, xi);
    scale = 2.0 ** (-bits_set(sfwd, log_n));
    for (int k = 0; k < n; k++) begin
      int  f = bitrev(k, log_n);
      real er = b.re[k] - xr[f] * scale;
      real ei = b.im[k] - xi[f] * scale;
      err = $sqrt(er * er + ei * ei);
      if (err > err_max) err_max = err;
      err_sum += er * er + ei * ei;
      sig_sum += (xr[f] * xr[f] + xi[f] * xi[f]) * scale * scale;
      if (b.sb[k][MDT_SB_FIRST] != (k == 0) || b.sb[k][MDT_SB_LAST] != (k == n - 1))
        fail($sformatf("%s: first/last wrong at output %0d", what, k));
    end
    sqnr = 10.0 * $log10(sig_sum / (err_sum + 1e-30));
    $display("  %s N=%0d max error %.2f LSB, rms %.3f LSB, SQNR %.1f dB", what, n, err_max,
             $sqrt(err_sum / n), sqnr);
    // Error bound: 0.5 LSB rounding per stage and twiddle, grown by at most 2 per stage
    if (err_max > 8.0) fail($sformatf("%s: spectrum error %.2f LSB above 8", what, err_max));
    if ($sqrt(err_sum / n) > 2.0) fail($sformatf("%s: rms error above 2 LSB", what));
    if (b.asat) fail($sformatf("%s: unexpected asat", what));
  endtask

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  function automatic void histogram(input int n, input int full, output int data[]);
    data = new[n];
    foreach (data[i]) data[i] = full ? 4095 * 16 : $urandom_range(4095) * 16;
  endfunction

  function automatic void signed_full(input int n, output int data[]);
    data = new[n];
    foreach (data[i]) data[i] = $signed($urandom_range(65535)) - 32768;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    fir_valid = 1'b0;
    fir_data = '0;
    fir_sb = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    ffw_blocks.delete();
    fiv_blocks.delete();
    ffw_stream.delete();
  endtask

  task automatic drain(input int cycles);
    fir_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset values of the settings; +sfwd=, +sinv=, +xshift= measure others
  int SFWD_DEF = MDT_RST_SFWD;
  int SINV_DEF = MDT_RST_SINV;
  int XSH_DEF = MDT_RST_XSHIFT;

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  // Forward transform: random and full-scale blocks back to back, then flush
  task automatic case_ffw(input int gaps);
    gap_pct = gaps;
    for (int code = 0; code < 4; code++) begin
      int log_n = 8 + code;
      int n = 1 << log_n;
      int blocks[$][];
      int d[];
      reset_dut();
      set_snap(0, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
      set_snap(1, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
      histogram(n, 0, d);
      blocks.push_back(d);
      send_job(MDT_JOB_DATA, 0, 1, n, d);
      signed_full(n, d);
      blocks.push_back(d);
      send_job(MDT_JOB_DATA, 0, 2, n, d);
      histogram(n, 1, d);
      blocks.push_back(d);
      send_job(MDT_JOB_DATA, 0, 3, n, d);
      send_flush(0, n);
      drain(200);
      if (ffw_blocks.size() < 3) fail("ffw: blocks missing");
      for (int b = 0; b < 3; b++) begin
        if (ffw_blocks[b].job != MDT_JOB_DATA || ffw_blocks[b].chan != b + 1)
          fail("ffw: block order or side-band wrong");
        check_ffw(ffw_blocks[b], blocks[b], log_n, SFWD_DEF, $sformatf("ffw block %0d", b));
      end
    end
  endtask

  // Size change after a flush: frames of every size in a row, no reset
  task automatic case_size_change();
    int codes[] = '{3, 0, 2, 1, 3, 1, 0};
    int sent[$][];
    int logs[$];
    int d[];
    gap_pct = 10;
    reset_dut();
    foreach (codes[f]) begin
      int slot = f % 2;
      int n = 256 << codes[f];
      set_snap(slot, codes[f], 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
      histogram(n, 0, d);
      sent.push_back(d);
      logs.push_back(8 + codes[f]);
      send_job(MDT_JOB_DATA, slot, f, n, d);
      send_flush(slot, n);
    end
    drain(200);
    foreach (codes[f]) begin
      int found = 0;
      foreach (ffw_blocks[b]) begin
        if (ffw_blocks[b].job == MDT_JOB_DATA && ffw_blocks[b].chan == f) begin
          found++;
          check_ffw(ffw_blocks[b], sent[f], logs[f], SFWD_DEF, $sformatf("frame %0d", f));
        end
      end
      if (found != 1) fail($sformatf("frame %0d: %0d data blocks at the output", f, found));
    end
  endtask

  // Delay mode: ffw and the whole chain are exact delays
  task automatic case_delay();
    gap_pct = 20;
    for (int code = 0; code < 4; code++) begin
      int n = 256 << code;
      int d[];
      int total;
      logic [SW+DW-1:0] expect_q[$];
      reset_dut();
      set_snap(0, code, 1'b0, 'h7FF, 'h7FF, 0);
      for (int b = 0; b < 3; b++) begin
        d = new[n];
        foreach (d[i]) d[i] = $signed($urandom()) >>> 14;
        send_job(MDT_JOB_DATA, 0, b, n, d);
        for (int i = 0; i < n; i++) begin
          logic [SW-1:0] sb = '0;
          sb[MDT_SB_FIRST] = (i == 0);
          sb[MDT_SB_LAST] = (i == n - 1);
          sb[MDT_SB_CHAN_LSB+:4] = b;
          expect_q.push_back({sb, d[i][DW-1:0]});
        end
      end
      send_flush(0, n);
      drain(300);
      total = 3 * n + 2 * (n - 1) + 16;
      foreach (expect_q[i])
      if (ffw_stream[i] !== expect_q[i])
        fail($sformatf(
             "delay N=%0d: ffw sample %0d is %h, expected %h", n, i, ffw_stream[i], expect_q[i]));
      if (ffw_stream.size() != total - (n - 1))
        fail($sformatf(
             "delay N=%0d: %0d ffw outputs, expected %0d", n, ffw_stream.size(), total - (n - 1)));
      for (int b = 0; b < 3; b++) begin
        if (fiv_blocks[b].re.size() != n) fail("delay: fiv block size");
        for (int i = 0; i < n; i++)
        if (fiv_blocks[b].re[i] != $signed(
                expect_q[b*n+i][DW-1:0]
            ) || fiv_blocks[b].sb[i] !== expect_q[b*n+i][SW+DW-1:DW])
          fail($sformatf("delay N=%0d: fiv block %0d sample %0d differs", n, b, i));
      end
      $display("  delay N=%0d exact over %0d samples", n, expect_q.size());
    end
  endtask

  // Chain after a template job; returns SQNR of the correlation in dB
  task automatic run_chain(input int code, input int h[], input int t[], input int sfwd,
                           input int sinv, input int xsh, output real sqnr, output bit asat);
    int log_n = 8 + code;
    int n = 1 << log_n;
    int tpl[];
    real c[], g, err = 0.0, sig = 0.0;
    reset_dut();
    set_snap(0, code, 1'b1, sfwd, sinv, xsh);
    tpl = new[n];
    foreach (tpl[i]) tpl[i] = (i < 256) ? t[i] : 0;
    send_job(MDT_JOB_TPL, 0, 0, n, tpl);
    send_job(MDT_JOB_DATA, 0, 5, n, h);
    send_flush(0, n);
    drain(300);
    if (fiv_blocks.size() < 1 || fiv_blocks[0].job != MDT_JOB_DATA || fiv_blocks[0].re.size() != n)
      fail("chain: data block missing at fiv output");
    c = new[n];
    for (int k = 0; k < n; k++) begin
      real s = 0.0;
      for (int i = 0; i < n; i++) s += real'(tpl[i]) * real'(h[(i+k)%n]);
      c[k] = s;
    end
    g = 2.0 ** (log_n - 2 * bits_set(sfwd, log_n) - xsh - bits_set(sinv, log_n));
    for (int k = 0; k < n; k++) begin
      real e = fiv_blocks[0].re[k] - g * c[k];
      err += e * e;
      sig += g * g * c[k] * c[k];
    end
    sqnr = 10.0 * $log10(sig / (err + 1e-30));
    asat = fiv_blocks[0].asat;
  endtask

  function automatic void binary_template(output int t[]);
    t = new[256];
    foreach (t[i]) t[i] = $urandom_range(1) ? 32767 : -32767;
  endfunction

  task automatic case_sqnr();
    gap_pct = 5;
    for (int code = 0; code < 4; code++) begin
      int n = 256 << code;
      real worst = 1000.0, q;
      bit asat;
      for (int rep = 0; rep < 3; rep++) begin
        int h[], t[];
        histogram(n, 0, h);
        binary_template(t);
        run_chain(code, h, t, SFWD_DEF, SINV_DEF, XSH_DEF, q, asat);
        if (asat) fail($sformatf("sqnr N=%0d: asat on a full-scale random histogram", n));
        if (q < worst) worst = q;
      end
      $display("SQNR N=%0d %.1f dB (worst of 3, target 55)", n, worst);
      if (worst < 55.0) fail($sformatf("SQNR at N=%0d is %.1f dB, below 55", n, worst));
    end
  endtask

  // 400-shot FIRST_PHOTON-like histogram: 50-photon echo, 0.003 photons per bin
  task automatic case_lowcount();
    int sched[2][3];
    sched   = '{'{SFWD_DEF, SINV_DEF, XSH_DEF}, '{'h0FF, 'h180, 5}};
    gap_pct = 0;
    for (int s = 0; s < 2; s++) begin
      real q;
      bit  asat;
      int h[], t[];
      h = new[2048];
      foreach (h[i]) h[i] = ($urandom_range(999) < 3 ? 1 : 0) * 16;
      for (int i = 700; i < 700 + 256; i++) if ($urandom_range(255) < 50) h[i] += 16;
      binary_template(t);
      run_chain(3, h, t, sched[s][0], sched[s][1], sched[s][2], q, asat);
      $display("SQNR low-count N=2048 schedule fwd=%03h inv=%03h xsp=%0d: %.1f dB%s", sched[s][0],
               sched[s][1], sched[s][2], q, asat ? " (asat)" : "");
      if (s > 0 && asat) fail("low-count schedule saturates");
    end
  endtask

  // A saturated histogram overflows a weak schedule and raises asat
  task automatic case_saturate();
    int d[];
    gap_pct = 0;
    reset_dut();
    set_snap(0, 3, 1'b1, 'h000, 'h000, 0);
    histogram(2048, 1, d);
    send_job(MDT_JOB_DATA, 0, 1, 2048, d);
    send_flush(0, 2048);
    drain(300);
    if (!ffw_blocks[0].asat) fail("saturate: ffw asat not set under a weak schedule");
    if (!fiv_blocks[0].asat) fail("saturate: asat not carried to the fiv output");
    $display("  saturated histogram with schedule 0: asat set at ffw and fiv");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "ffw";
    void'($value$plusargs("sfwd=%h", SFWD_DEF));
    void'($value$plusargs("sinv=%h", SINV_DEF));
    void'($value$plusargs("xshift=%d", XSH_DEF));
    $display("schedule fwd=%03h inv=%03h xsp=%0d", SFWD_DEF, SINV_DEF, XSH_DEF);
    sch_snap = '0;
    reset_dut();
    case (test)
      "ffw": case_ffw(0);
      "gaps": case_ffw(30);
      "size_change": case_size_change();
      "delay": case_delay();
      "sqnr": case_sqnr();
      "lowcount": case_lowcount();
      "saturate": case_saturate();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
