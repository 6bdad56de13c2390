// ============================================================================
// tb_mdt_sdf.sv : mdt_ffw, mdt_xsp and mdt_fiv against float and bit-exact models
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

  // Stand-alone inverse transform for the bit-exact case
  logic solo_valid;
  logic [DW-1:0] solo_re, solo_im;
  logic [SW-1:0] solo_sb;
  wire solo_out_valid;
  wire [DW-1:0] solo_out_data;
  wire [SW-1:0] solo_out_sb;

  mdt_fiv u_fiv_solo (
      .clk      (clk),
      .rst_n    (rst_n),
      .xsp_valid(solo_valid),
      .xsp_re   (solo_re),
      .xsp_im   (solo_im),
      .xsp_sb   (solo_sb),
      .sch_snap (sch_snap),
      .fiv_valid(solo_out_valid),
      .fiv_data (solo_out_data),
      .fiv_sb   (solo_out_sb)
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

  task automatic send_solo_job(input int job, input int slot, input int chan, input int n,
                               input int re[], input int im[]);
    for (int i = 0; i < n; i++) begin
      while (gap_pct > 0 && $urandom_range(
          99
      ) < gap_pct) begin
        solo_valid <= 1'b0;
        @(posedge clk);
      end
      solo_valid <= 1'b1;
      solo_re <= re[i][DW-1:0];
      solo_im <= im[i][DW-1:0];
      solo_sb <= '0;
      solo_sb[MDT_SB_FIRST] <= (i == 0);
      solo_sb[MDT_SB_LAST] <= (i == n - 1);
      solo_sb[MDT_SB_CHAN_LSB+:4] <= chan[3:0];
      solo_sb[MDT_SB_JOB_LSB+:2] <= job[1:0];
      solo_sb[MDT_SB_SNAP] <= slot[0];
      @(posedge clk);
    end
    solo_valid <= 1'b0;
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
  // Dumps for the bit-exact model
  // --------------------------------------------------------------------------
  int fd_ffw_in = 0, fd_ffw_out = 0, fd_xsp_out = 0, fd_fiv_out = 0;
  int fd_solo_in = 0, fd_solo_out = 0;

  function automatic int value(input logic [DW-1:0] word);
    return int'($signed(word));
  endfunction

  always @(posedge clk) begin
    if (fd_ffw_in != 0 && fir_valid) $fdisplay(fd_ffw_in, "%0d %0d", value(fir_data), fir_sb);
    if (fd_ffw_out != 0 && ffw_valid)
      $fdisplay(fd_ffw_out, "%0d %0d %0d", value(ffw_re), value(ffw_im), ffw_sb);
    if (fd_xsp_out != 0 && xsp_valid)
      $fdisplay(fd_xsp_out, "%0d %0d %0d", value(xsp_re), value(xsp_im), xsp_sb);
    if (fd_fiv_out != 0 && fiv_valid) $fdisplay(fd_fiv_out, "%0d %0d", value(fiv_data), fiv_sb);
    if (fd_solo_in != 0 && solo_valid)
      $fdisplay(fd_solo_in, "%0d %0d %0d", value(solo_re), value(solo_im), solo_sb);
    if (fd_solo_out != 0 && solo_out_valid)
      $fdisplay(fd_solo_out, "%0d %0d", value(solo_out_data), solo_out_sb);
  end

  // No unit may present a sample while it is in reset. Checked from the
  // second edge in reset, because the first reset at time zero has no
  // falling edge and takes effect at the first clock.
  logic rst_seen_q = 1'b1;
  always @(posedge clk) begin
    rst_seen_q <= rst_n;
    if (!rst_n && !rst_seen_q && (ffw_valid || xsp_valid || fiv_valid || solo_out_valid))
      fail("output valid during reset");
  end

  task automatic open_dump(input string folder, input string run, input string kind, output int fd);
    fd = $fopen({folder, "/", run, ".", kind}, "w");
    if (fd == 0) fail($sformatf("cannot write %s/%s.%s", folder, run, kind));
  endtask

  task automatic open_run(input string folder, input string run, input bit chain, input bit solo);
    int fd;
    open_dump(folder, run, "snap", fd);
    for (int slot = 0; slot < 2; slot++) begin
      logic [MDT_SNAP_W-1:0] snap = sch_snap[slot*MDT_SNAP_W+:MDT_SNAP_W];
      $fdisplay(fd, "%0d %0d %0d %0d %0d", snap[MDT_CFG_SIZE_LSB+:MDT_SIZE_W],
                snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED], snap[MDT_CFG_SFWD_LSB+:MDT_SCALE_W],
                snap[MDT_CFG_SINV_LSB+:MDT_SCALE_W], snap[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W]);
    end
    $fclose(fd);
    if (chain) begin
      open_dump(folder, run, "ffw_in", fd_ffw_in);
      open_dump(folder, run, "ffw_out", fd_ffw_out);
      open_dump(folder, run, "xsp_out", fd_xsp_out);
      open_dump(folder, run, "fiv_out", fd_fiv_out);
    end
    if (solo) begin
      open_dump(folder, run, "solo_in", fd_solo_in);
      open_dump(folder, run, "solo_out", fd_solo_out);
    end
  endtask

  task automatic close_run();
    if (fd_ffw_in != 0) $fclose(fd_ffw_in);
    if (fd_ffw_out != 0) $fclose(fd_ffw_out);
    if (fd_xsp_out != 0) $fclose(fd_xsp_out);
    if (fd_fiv_out != 0) $fclose(fd_fiv_out);
    if (fd_solo_in != 0) $fclose(fd_solo_in);
    if (fd_solo_out != 0) $fclose(fd_solo_out);
    {fd_ffw_in, fd_ffw_out, fd_xsp_out, fd_fiv_out, fd_solo_in, fd_solo_out} = '0;
  endtask

  // The model prints one line per run and a summary; any mismatch fails
  task automatic run_model(input string folder);
    int rc;
`ifdef SDF_MODEL
    rc = $system({"python3 ", `SDF_MODEL, " ", folder});
`else
    rc = -1;
    $display("bit-exact model path not defined at build time");
`endif
    if (rc != 0) fail($sformatf("bit-exact comparison of %s failed (status %0d)", folder, rc));
  endtask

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
    solo_valid = 1'b0;
    solo_re = '0;
    solo_im = '0;
    solo_sb = '0;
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

  // --------------------------------------------------------------------------
  // Bit-exact cases against dv/model/sdf_fixed.py
  // --------------------------------------------------------------------------
  function automatic void random_block(input int n, input int bits, output int data[]);
    data = new[n];
    foreach (data[i]) data[i] = $signed($urandom()) >>> (32 - bits);
  endfunction

  // Template job and two data jobs through the chain, two complex blocks
  // through the stand-alone mdt_fiv, all from reset
  task automatic bitexact_run(input string folder, input int code, input int variant);
    int n = 256 << code;
    int sfwd = SFWD_DEF, sinv = SINV_DEF, xsh = XSH_DEF;
    bit coded = (variant != 2);
    int tpl[], d1[], d2[], s1_re[], s1_im[], s2_re[], s2_im[], zeros[];
    reset_dut();
    if (variant == 1) begin
      sfwd = $urandom_range(11'h7FF);
      sinv = $urandom_range(11'h7FF);
      xsh  = $urandom_range(31);
    end
    set_snap(0, code, coded, sfwd, sinv, xsh);
    set_snap(1, code, coded, sfwd, sinv, xsh);
    tpl = new[n];
    foreach (tpl[i]) tpl[i] = (i < MDT_TPL_LEN) ? ($signed($urandom()) >>> 16) : 0;
    if (variant == 0) begin
      histogram(n, 0, d1);
      histogram(n, 0, d2);
      random_block(n, 13, s1_re);
      random_block(n, 13, s1_im);
    end else begin
      random_block(n, DW, d1);
      random_block(n, DW, d2);
      random_block(n, DW, s1_re);
      random_block(n, DW, s1_im);
    end
    random_block(n, 16, s2_re);
    random_block(n, 16, s2_im);
    zeros = new[2 * (n - 1) + 16];
    foreach (zeros[i]) zeros[i] = 0;
    open_run(folder, $sformatf("n%0d_v%0d", n, variant), 1'b1, 1'b1);
    fork
      begin
        if (coded) send_job(MDT_JOB_TPL, 0, 0, n, tpl);
        send_job(MDT_JOB_DATA, 0, 1, n, d1);
        send_job(MDT_JOB_DATA, 0, 2, n, d2);
        send_flush(0, n);
      end
      begin
        send_solo_job(MDT_JOB_DATA, 0, 1, n, s1_re, s1_im);
        send_solo_job(MDT_JOB_DATA, 0, 2, n, s2_re, s2_im);
        send_solo_job(MDT_JOB_FLUSH, 0, 0, zeros.size(), zeros, zeros);
      end
    join
    drain(400);
    close_run();
  endtask

  // Every size: default schedule on histograms, random schedule on signed
  // full-scale data (saturating), and delay mode
  task automatic case_bitexact();
    void'($system("rm -rf bitexact && mkdir -p bitexact"));
    gap_pct = 20;
    for (int code = 0; code < 4; code++)
      for (int variant = 0; variant < 3; variant++) bitexact_run("bitexact", code, variant);
    run_model("bitexact");
  endtask

  // Reset in mid-traffic, then a clean frame from the first cycle after reset
  task automatic case_reset_mid();
    void'($system("rm -rf reset_mid && mkdir -p reset_mid"));
    gap_pct = 10;
    for (int c = 0; c < 2; c++) begin
      int code = c == 0 ? 3 : 0;
      int n = 256 << code;
      int tpl[], d[];
      reset_dut();
      set_snap(0, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
      set_snap(1, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
      binary_template(tpl);
      tpl = new[n] (tpl);
      for (int i = MDT_TPL_LEN; i < n; i++) tpl[i] = 0;
      histogram(n, 0, d);
      fork
        begin
          send_job(MDT_JOB_TPL, 0, 0, n, tpl);
          send_job(MDT_JOB_DATA, 0, 1, n, d);
        end
        begin
          repeat (n + n / 2 + 37) @(posedge clk);
        end
      join_any
      disable fork;

      // Reset lands between clock edges while mdt_ffw and mdt_xsp hold samples
      #3 rst_n = 1'b0;
      fir_valid = 1'b0;
      repeat (4) @(posedge clk);
      #3 rst_n = 1'b1;
      if (ffw_valid || xsp_valid || fiv_valid) fail("output valid right after reset");

      // The template job starts on the first edge after reset
      open_run("reset_mid", $sformatf("n%0d", n), 1'b1, 1'b0);
      histogram(n, 0, d);
      gap_pct = 0;
      send_job(MDT_JOB_TPL, 0, 0, n, tpl);
      gap_pct = 10;
      send_job(MDT_JOB_DATA, 0, 3, n, d);
      send_flush(0, n);
      drain(300);
      close_run();
    end
    run_model("reset_mid");
  endtask

  // A template job that saturates marks every later product until the next
  // clean template job
  task automatic case_tpl_asat();
    int n = 256;
    int hot[], clean[], quiet[], d[];
    gap_pct = 5;
    void'($system("rm -rf tpl_asat && mkdir -p tpl_asat"));
    reset_dut();
    set_snap(0, 0, 1'b1, 'h000, SINV_DEF, XSH_DEF);
    set_snap(1, 0, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
    hot = new[n];
    foreach (hot[i]) hot[i] = (i < MDT_TPL_LEN) ? 32767 : 0;
    quiet = new[n];
    foreach (quiet[i]) quiet[i] = $urandom_range(15);
    binary_template(clean);
    clean = new[n] (clean);
    histogram(n, 0, d);
    open_run("tpl_asat", "n256", 1'b1, 1'b0);
    send_job(MDT_JOB_TPL, 0, 0, n, hot);
    send_job(MDT_JOB_DATA, 0, 1, n, quiet);
    send_flush(0, n);
    send_job(MDT_JOB_TPL, 1, 0, n, clean);
    send_job(MDT_JOB_DATA, 1, 2, n, d);
    send_flush(1, n);
    drain(300);
    close_run();
    if (ffw_blocks.size() < 4) fail("tpl_asat: blocks missing at the mdt_ffw output");
    if (!ffw_blocks[0].asat) fail("tpl_asat: saturating template spectrum without asat");
    if (ffw_blocks[1].asat) fail("tpl_asat: quiet data block saturated in mdt_ffw");
    if (fiv_blocks.size() < 2) fail("tpl_asat: data blocks missing at the mdt_fiv output");
    foreach (fiv_blocks[b]) begin
      int marked = 0;
      foreach (fiv_blocks[b].sb[i]) marked += fiv_blocks[b].sb[i][MDT_SB_ASAT];
      $display("  tpl_asat block %0d (channel %0d): %0d of %0d samples carry asat", b,
               fiv_blocks[b].chan, marked, fiv_blocks[b].sb.size());
      if (fiv_blocks[b].job == MDT_JOB_DATA && fiv_blocks[b].chan == 1 && marked != n)
        fail("tpl_asat: product after a saturated template without asat");
      if (fiv_blocks[b].job == MDT_JOB_DATA && fiv_blocks[b].chan == 2 && marked != 0)
        fail("tpl_asat: asat kept after a clean template job");
    end
    run_model("tpl_asat");
  endtask

  initial begin
    string test;
    int seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "ffw";

    // Seed the stimulus here so that the draws of a case do not move when
    // the bench gains state (random initial values use the same generator)
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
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
      "bitexact": case_bitexact();
      "reset_mid": case_reset_mid();
      "tpl_asat": case_tpl_asat();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
