// ============================================================================
// tb_mdt_sdf.sv : mdt_ffw, mdt_xsp and mdt_fiv against float and bit-exact models
// ============================================================================

`timescale 1ns / 1ps

module tb_mdt_sdf #(
    parameter int MAX_BINS = 2048
);

  `include "mdt_defs.vh"

  // frame sizes 256 << code up to MAX_BINS
  localparam int MAX_CODE = $clog2(MAX_BINS) - 8;
  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;
  localparam MAXN = 2048;
  localparam real PI = 3.14159265358979323846;
  localparam int WATCHDOG = 4_000_000;

  // --------------------------------------------------------------------------
  // Clock, reset, snapshots
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  always #6.25 clk = ~clk;

  localparam PLAN_W = MDT_STAGES + 6;

  logic [2*MDT_SNAP_W-1:0] sch_snap;
  logic fir_valid;
  logic [DW-1:0] fir_data;
  logic [SW-1:0] fir_sb;
  logic [MDT_XS_W-1:0] fir_scale;
  wire ffw_valid, xsp_valid, fiv_valid;
  localparam IW = MDT_IDATA_W;

  wire [DW-1:0] ffw_re, ffw_im, fiv_data;
  wire [IW-1:0] xsp_re, xsp_im;
  wire [SW-1:0] ffw_sb, xsp_sb, fiv_sb;
  wire [PLAN_W-1:0] ffw_plan, xsp_plan;
  wire ffw_gain_valid;
  wire [MDT_GAIN_W-1:0] ffw_gain;

  mdt_ffw #(
      .MAX_BINS(MAX_BINS)
  ) u_ffw (
      .clk           (clk),
      .rst_n         (rst_n),
      .fir_valid     (fir_valid),
      .fir_data      (fir_data),
      .fir_sb        (fir_sb),
      .fir_scale     (fir_scale),
      .sch_snap      (sch_snap),
      .ffw_valid     (ffw_valid),
      .ffw_re        (ffw_re),
      .ffw_im        (ffw_im),
      .ffw_sb        (ffw_sb),
      .ffw_plan      (ffw_plan),
      .ffw_gain_valid(ffw_gain_valid),
      .ffw_gain      (ffw_gain)
  );

  mdt_xsp #(
      .MAX_BINS(MAX_BINS)
  ) u_xsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .ffw_valid(ffw_valid),
      .ffw_re   (ffw_re),
      .ffw_im   (ffw_im),
      .ffw_sb   (ffw_sb),
      .ffw_plan (ffw_plan),
      .sch_snap (sch_snap),
      .xsp_valid(xsp_valid),
      .xsp_re   (xsp_re),
      .xsp_im   (xsp_im),
      .xsp_sb   (xsp_sb),
      .xsp_plan (xsp_plan)
  );

  mdt_fiv #(
      .MAX_BINS(MAX_BINS)
  ) u_fiv (
      .clk      (clk),
      .rst_n    (rst_n),
      .xsp_valid(xsp_valid),
      .xsp_re   (xsp_re),
      .xsp_im   (xsp_im),
      .xsp_sb   (xsp_sb),
      .xsp_plan (xsp_plan),
      .sch_snap (sch_snap),
      .fiv_valid(fiv_valid),
      .fiv_data (fiv_data),
      .fiv_sb   (fiv_sb)
  );

  // Stand-alone inverse transform for the bit-exact case
  logic solo_valid;
  logic [IW-1:0] solo_re, solo_im;
  logic [SW-1:0] solo_sb;
  logic [PLAN_W-1:0] solo_plan;
  wire solo_out_valid;
  wire [DW-1:0] solo_out_data;
  wire [SW-1:0] solo_out_sb;

  mdt_fiv #(
      .MAX_BINS(MAX_BINS)
  ) u_fiv_solo (
      .clk      (clk),
      .rst_n    (rst_n),
      .xsp_valid(solo_valid),
      .xsp_re   (solo_re),
      .xsp_im   (solo_im),
      .xsp_sb   (solo_sb),
      .xsp_plan (solo_plan),
      .sch_snap (sch_snap),
      .fiv_valid(solo_out_valid),
      .fiv_data (solo_out_data),
      .fiv_sb   (solo_out_sb)
  );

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
    $fatal(1);
  endtask

  task automatic set_snap(input int slot, input int size_code, input bit coded, input int sfwd,
                          input int sinv, input int xshift, input bit auto_on = 1'b1);
    logic [MDT_SNAP_W-1:0] s;
    s = '0;
    s[MDT_CFG_AUTO] = auto_on;
    s[MDT_CFG_SIZE_LSB+:MDT_SIZE_W] = size_code[1:0];
    s[MDT_CFG_MODE_LSB+MDT_MODE_CODED] = coded;
    s[MDT_CFG_SFWD_LSB+:MDT_SCALE_W] = sfwd[10:0];
    s[MDT_CFG_SINV_LSB+:MDT_SCALE_W] = sinv[10:0];
    s[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W] = xshift[4:0];
    sch_snap[slot*MDT_SNAP_W+:MDT_SNAP_W] = s;
  endtask

  // --------------------------------------------------------------------------
  // Job bounds of the Interface Specification, section 9.1
  // --------------------------------------------------------------------------
  localparam longint LIM = MDT_SCALE_LIM;

  function automatic int template_shift(input longint tmax);
    int e = 0;
    if (tmax == 0) return 0;
    while (e < 17 && (tmax << (e + 1)) <= LIM) e++;
    return e;
  endfunction

  // S = sum |d|, M = 65,535 for data; S = TSUM 2^e, M = TMAX 2^e for a template
  function automatic logic [MDT_XS_W-1:0] job_scale(input int job, input int n, input int data[]);
    logic [MDT_XS_W-1:0] w = '0;
    longint total = 0, peak = 0;
    int e = 0;
    for (int i = 0; i < n; i++) begin
      longint a = data[i] < 0 ? -longint'(data[i]) : longint'(data[i]);
      total += a;
      if (a > peak) peak = a;
    end
    if (job == MDT_JOB_DATA) begin
      if (total > (1 << MDT_XS_SUM_W) - 1) total = (1 << MDT_XS_SUM_W) - 1;
      w[MDT_XS_SUM_LSB+:MDT_XS_SUM_W] = total[MDT_XS_SUM_W-1:0];
      w[MDT_XS_MAX_LSB+:MDT_XS_MAX_W] = MDT_DATA_FULL;
    end else if (job == MDT_JOB_TPL) begin
      e = template_shift(peak);
      total = total << e;
      peak = peak << e;
      w[MDT_XS_SUM_LSB+:MDT_XS_SUM_W] = total[MDT_XS_SUM_W-1:0];
      w[MDT_XS_MAX_LSB+:MDT_XS_MAX_W] = peak[MDT_XS_MAX_W-1:0];
      w[MDT_XS_TSHIFT_LSB+:MDT_XS_TSHIFT_W] = e[MDT_XS_TSHIFT_W-1:0];
    end
    return w;
  endfunction

  // H_n of the forward plan
  function automatic int forward_exponent(input longint total, input longint full, input int log_n);
    int h = 0;
    for (int i = 1; i <= log_n; i++) begin
      longint bound = (full << i) < total ? (full << i) : total;
      while (bound > (LIM << h)) h++;
    end
    return h;
  endfunction

  // --------------------------------------------------------------------------
  // Stream driver, gap probability in percent
  // --------------------------------------------------------------------------
  int gap_pct = 0;
  // a data bound S other than the exact sum
  bit bound_given = 1'b0;
  longint bound_total = 0;

  // Valid stays high across job boundaries; drain() ends a stream
  task automatic send_job(input int job, input int slot, input int chan, input int n,
                          input int data[]);
    logic [MDT_XS_W-1:0] word = job_scale(job, n, data);
    if (bound_given && job == MDT_JOB_DATA) word[MDT_XS_SUM_LSB+:MDT_XS_SUM_W] = bound_total;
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
      fir_scale <= (i == 0) ? word : '0;
      @(posedge clk);
    end
  endtask

  task automatic send_flush(input int slot, input int n);
    int zeros[];
    zeros = new[2 * (n - 1) + 16];
    foreach (zeros[i]) zeros[i] = 0;
    send_job(MDT_JOB_FLUSH, slot, 0, zeros.size(), zeros);
  endtask

  // The stand-alone mdt_fiv gets the snapshot's inverse mask with every
  // data job, and the dump carries it
  task automatic send_solo_job(input int job, input int slot, input int chan, input int n,
                               input int re[], input int im[]);
    logic [MDT_SNAP_W-1:0] snap = sch_snap[slot*MDT_SNAP_W+:MDT_SNAP_W];
    logic [PLAN_W-1:0] plan = '0;
    if (job == MDT_JOB_DATA) plan[MDT_STAGES-1:0] = snap[MDT_CFG_SINV_LSB+:MDT_SCALE_W];
    for (int i = 0; i < n; i++) begin
      while (gap_pct > 0 && $urandom_range(
          99
      ) < gap_pct) begin
        solo_valid <= 1'b0;
        @(posedge clk);
      end
      solo_valid <= 1'b1;
      solo_re <= re[i][IW-1:0];
      solo_im <= im[i][IW-1:0];
      solo_sb <= '0;
      solo_sb[MDT_SB_FIRST] <= (i == 0);
      solo_sb[MDT_SB_LAST] <= (i == n - 1);
      solo_sb[MDT_SB_CHAN_LSB+:4] <= chan[3:0];
      solo_sb[MDT_SB_JOB_LSB+:2] <= job[1:0];
      solo_sb[MDT_SB_SNAP] <= slot[0];
      solo_plan <= (i == 0) ? plan : '0;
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
  int gains[$];

  always @(posedge clk) begin
    if (ffw_gain_valid) gains.push_back(int'($signed(ffw_gain)));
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
  int fd_solo_in = 0, fd_solo_out = 0, fd_gain = 0;

  function automatic int value(input logic [DW-1:0] word);
    return int'($signed(word));
  endfunction

  // inverse transform samples, 1/8 LSB
  function automatic int ivalue(input logic [IW-1:0] word);
    return int'($signed(word));
  endfunction

  always @(posedge clk) begin
    if (fd_ffw_in != 0 && fir_valid)
      $fdisplay(fd_ffw_in, "%0d %0d %0d", value(fir_data), fir_sb, fir_scale);
    if (fd_gain != 0 && ffw_gain_valid) $fdisplay(fd_gain, "%0d", $signed(ffw_gain));
    if (fd_ffw_out != 0 && ffw_valid)
      $fdisplay(fd_ffw_out, "%0d %0d %0d", value(ffw_re), value(ffw_im), ffw_sb);
    if (fd_xsp_out != 0 && xsp_valid)
      $fdisplay(fd_xsp_out, "%0d %0d %0d", ivalue(xsp_re), ivalue(xsp_im), xsp_sb);
    if (fd_fiv_out != 0 && fiv_valid) $fdisplay(fd_fiv_out, "%0d %0d", value(fiv_data), fiv_sb);
    if (fd_solo_in != 0 && solo_valid)
      $fdisplay(
          fd_solo_in,
          "%0d %0d %0d %0d",
          ivalue(
              solo_re
          ),
          ivalue(
              solo_im
          ),
          solo_sb,
          solo_plan[MDT_STAGES-1:0]
      );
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
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", snap[MDT_CFG_SIZE_LSB+:MDT_SIZE_W],
                snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED], snap[MDT_CFG_SFWD_LSB+:MDT_SCALE_W],
                snap[MDT_CFG_SINV_LSB+:MDT_SCALE_W], snap[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W],
                snap[MDT_CFG_AUTO]);
    end
    $fclose(fd);
    if (chain) begin
      open_dump(folder, run, "ffw_in", fd_ffw_in);
      open_dump(folder, run, "ffw_out", fd_ffw_out);
      open_dump(folder, run, "xsp_out", fd_xsp_out);
      open_dump(folder, run, "fiv_out", fd_fiv_out);
      open_dump(folder, run, "gain", fd_gain);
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
    if (fd_gain != 0) $fclose(fd_gain);
    {fd_ffw_in, fd_ffw_out, fd_xsp_out, fd_fiv_out, fd_solo_in, fd_solo_out, fd_gain} = '0;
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
  task automatic check_ffw(input block_t b, input int data[], input int log_n, input int halvings,
                           input bit auto_on, input string what);
    int n = 1 << log_n;
    real x[], xr[], xi[];
    real scale, err, err_max = 0.0, err_sum = 0.0, sig_sum = 0.0, sqnr, limit;
    if (b.re.size() != n)
      fail($sformatf("%s: block has %0d samples, expected %0d", what, b.re.size(), n));
    x = new[n];
    foreach (x[i]) x[i] = data[i];
    tables(n);
    dft(n, x, xr, xi);
    scale = 2.0 ** (-halvings);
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
    // Error bound: 0.5 LSB rounding per stage and twiddle, grown by at most 2
    // per stage. An AUTO plan leaves the last stages unhalved, and each of
    // them doubles the error power in output LSB, so the bound grows by
    // sqrt(2) per unhalved stage.
    limit = auto_on ? 2.0 ** ((log_n - halvings) / 2.0) : 1.0;
    if (err_max > 8.0 * limit)
      fail($sformatf("%s: spectrum error %.2f LSB above %.2f", what, err_max, 8.0 * limit));
    if ($sqrt(err_sum / n) > 2.0 * limit)
      fail($sformatf("%s: rms error above %.2f LSB", what, 2.0 * limit));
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
    fir_scale = '0;
    solo_plan = '0;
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
    gains.delete();
  endtask

  task automatic drain(input int cycles);
    fir_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset values of the settings; +sfwd=, +sinv=, +xshift= measure others
  // with AUTO clear
  int SFWD_DEF = MDT_RST_SFWD;
  int SINV_DEF = MDT_RST_SINV;
  int XSH_DEF = MDT_RST_XSHIFT;

  function automatic longint abs_sum(input int data[]);
    longint total = 0;
    foreach (data[i]) total += data[i] < 0 ? -longint'(data[i]) : longint'(data[i]);
    return total;
  endfunction

  function automatic int auto_halvings(input int data[], input int log_n);
    return forward_exponent(abs_sum(data), MDT_DATA_FULL, log_n);
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  // Forward transform: random and full-scale blocks back to back, then
  // flush, with the register schedule and with AUTO
  task automatic case_ffw(input int gaps);
    gap_pct = gaps;
    for (int pass = 0; pass < 2 * (MAX_CODE + 1); pass++) begin
      int code = pass % (MAX_CODE + 1);
      bit auto_on = pass > MAX_CODE;
      int log_n = 8 + code;
      int n = 1 << log_n;
      int blocks[$][];
      int d[];
      reset_dut();
      set_snap(0, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF, auto_on);
      set_snap(1, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF, auto_on);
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
        check_ffw(ffw_blocks[b], blocks[b], log_n, auto_on ? auto_halvings(blocks[b], log_n
                  ) : bits_set(SFWD_DEF, log_n), auto_on, $sformatf(
                  "ffw %s block %0d", auto_on ? "AUTO" : "fixed", b));
      end
      if (gains.size() != 3) fail($sformatf("ffw: %0d gain pulses for 3 data jobs", gains.size()));
    end
  endtask

  // Size change after a flush: frames of every size in a row, no reset
  task automatic case_size_change();
    int codes[] = '{3, 0, 2, 1, 3, 1, 0};
    int sent[$][];
    int logs[$];
    int d[];
    if (MAX_CODE < 3) fail("size_change needs every frame size up to 2,048 points");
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
          check_ffw(ffw_blocks[b], sent[f], logs[f], auto_halvings(sent[f], logs[f]), 1'b1,
                    $sformatf("frame %0d", f));
        end
      end
      if (found != 1) fail($sformatf("frame %0d: %0d data blocks at the output", f, found));
    end
  endtask

  // Delay mode: ffw and the whole chain are exact delays, gain 0
  task automatic case_delay();
    gap_pct = 20;
    for (int code = 0; code <= MAX_CODE; code++) begin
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
      if (gains.size() != 3) fail("delay: one gain pulse per data job expected");
      foreach (gains[i]) if (gains[i] != 0) fail("delay: gain not 0 in PULSE mode");
      $display("  delay N=%0d exact over %0d samples", n, expect_q.size());
    end
  endtask

  // Template job, one data job and a flush from reset; SQNR of the
  // correlation in dB against 2^g times the float64 correlation
  task automatic run_chain(input int code, input int h[], input int t[], input bit auto_on,
                           input int sfwd, input int sinv, input int xsh, output real sqnr,
                           output bit asat);
    int log_n = 8 + code;
    int n = 1 << log_n;
    int tpl[];
    real c[], g, err = 0.0, sig = 0.0;
    reset_dut();
    set_snap(0, code, 1'b1, sfwd, sinv, xsh, auto_on);
    tpl = new[n];
    foreach (tpl[i]) tpl[i] = (i < t.size()) ? t[i] : 0;
    send_job(MDT_JOB_TPL, 0, 0, n, tpl);
    send_job(MDT_JOB_DATA, 0, 5, n, h);
    send_flush(0, n);
    drain(300);
    if (fiv_blocks.size() < 1 || fiv_blocks[0].job != MDT_JOB_DATA || fiv_blocks[0].re.size() != n)
      fail("chain: data block missing at fiv output");
    if (gains.size() != 1) fail($sformatf("chain: %0d gain pulses for one data job", gains.size()));
    if (!auto_on && gains[0] != log_n - 2 * bits_set(sfwd, log_n) - xsh - bits_set(sinv, log_n))
      fail($sformatf("chain: gain %0d differs from the register schedule", gains[0]));
    c = new[n];
    for (int k = 0; k < n; k++) begin
      real s = 0.0;
      for (int i = 0; i < n; i++) s += real'(tpl[i]) * real'(h[(i+k)%n]);
      c[k] = s;
    end
    g = 2.0 ** gains[0];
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

  // Correlation SQNR on full-scale random histograms, AUTO set, worst of five
  task automatic case_sqnr();
    int reps = 5;
    int missed = 0;
    void'($value$plusargs("reps=%d", reps));
    gap_pct = 5;
    for (int code = 0; code <= MAX_CODE; code++) begin
      int n = 256 << code;
      real worst = 1000.0, q;
      bit asat;
      for (int rep = 0; rep < reps; rep++) begin
        int h[], t[];
        histogram(n, 0, h);
        binary_template(t);
        run_chain(code, h, t, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF, q, asat);
        if (asat) fail($sformatf("sqnr N=%0d: asat on a full-scale random histogram", n));
        $display("  sqnr N=%0d histogram %0d: %.1f dB, gain %0d", n, rep, q, gains[0]);
        if (q < worst) worst = q;
      end
      $display("SQNR N=%0d %.1f dB (worst of %0d, target 55)", n, worst, reps);
      missed += worst < 55.0;
    end
    if (missed > 0) fail($sformatf("SQNR below 55 dB at %0d of %0d sizes", missed, MAX_CODE + 1));
  endtask

  // 256(m + 1/256 ...) bounds of 256 log2 x, Interface Specification 9.1
  function automatic int log_parts(input longint x, output int m);
    int p = 0;
    while ((x >> (p + 1)) != 0) p++;
    if (p <= 8) m = int'(x << (8 - p)) - 256;
    else m = int'(x >> (p - 8)) - 256;
    return p;
  endfunction

  function automatic longint lgd(input longint x);
    int m, p;
    p = log_parts(x, m);
    return 256 * p + longint'($floor(256.0 * $ln(1.0 + m / 256.0) / $ln(2.0)));
  endfunction

  function automatic longint lgu(input longint x);
    int m, p;
    if (x == 0) return 0;
    p = log_parts(x, m);
    return 256 * p + longint'($ceil(256.0 * $ln(1.0 + (m + 1) / 256.0) / $ln(2.0)));
  endfunction

  // MAX_BINS bins, 400 shots, ambient 0.01 photons a bin and shot, a
  // 50-photon echo on the positive chips of the template at bin 700 of 2,048
  task automatic lowcount_histogram(input bit first_photon, input int t[], output int h[],
                                    output longint total);
    int shots = 400;
    int echo_bin = 700 * MAX_BINS / 2048;
    int counts[] = new[MAX_BINS];
    real rate[] = new[MAX_BINS];
    int positive = 0;
    longint events = 0, armed, d1, d2;
    foreach (t[i]) positive += t[i] > 0;
    foreach (rate[i]) rate[i] = 0.01;
    foreach (t[i]) if (t[i] > 0) rate[echo_bin+i] += 50.0 / (shots * positive);
    foreach (counts[i]) counts[i] = 0;
    for (int s = 0; s < shots; s++) begin
      for (int b = 0; b < MAX_BINS; b++) begin
        if ($urandom() / 4294967296.0 < 1.0 - $exp(-rate[b])) begin
          counts[b]++;
          events++;
          if (first_photon) break;
        end
      end
    end
    h = new[MAX_BINS];
    if (!first_photon) begin
      foreach (h[i]) h[i] = counts[i] > 4095 ? 65520 : 16 * counts[i];
      total = 16 * events;
      return;
    end

    // pile-up correction, clamp and dead bins
    armed = shots;
    foreach (h[i]) begin
      if (armed <= 0) h[i] = 0;
      else if (counts[i] > 0 && armed - counts[i] == 0) h[i] = 65535;
      else begin
        real c = -16.0 * shots * $ln(1.0 - real'(counts[i]) / armed);
        h[i] = c > 65535.0 ? 65535 : int'($floor(c + 0.5));
      end
      armed -= counts[i];
    end
    d1 = shots;
    d2 = d1 - events > 0 ? d1 - events : 0;
    total = (16 * shots * (lgu(d1) - lgd(d2 > 1 ? d2 : 1)) * MDT_LN2_Q16) >> 24;
    total += 1 + 2 * MAX_BINS + (d2 == 0 ? 65535 : 0);
  endtask

  // run_chain with a data bound S given instead of the exact sum
  task automatic run_chain_bounded(input int code, input int h[], input int t[],
                                   input longint total, output real sqnr, output bit asat);
    bound_total = total;
    bound_given = 1'b1;
    run_chain(code, h, t, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF, sqnr, asat);
    bound_given = 1'b0;
  endtask

  task automatic case_lowcount();
    gap_pct = 0;
    for (int mode = 0; mode < 2; mode++) begin
      real q;
      bit  asat;
      int h[], t[];
      longint total;
      string  name;
      binary_template(t);
      lowcount_histogram(mode == 1, t, h, total);
      if (abs_sum(h) > total) fail("low-count: bound S below the sum of the histogram");
      run_chain_bounded(MAX_CODE, h, t, total, q, asat);
      name = mode ? "FIRST_PHOTON" : "MULTI_EVENT";
      $display("SQNR low-count N=%0d %s, AUTO, S=%0d: %.1f dB, gain %0d, asat %0d", MAX_BINS, name,
               total, q, gains[0], asat);
      if (asat) fail("low-count histogram saturates with AUTO set");
    end
  endtask

  // A saturated histogram overflowing the FFT scaling: AUTO clear, no halving
  task automatic case_saturate();
    int d[];
    gap_pct = 0;
    reset_dut();
    set_snap(0, MAX_CODE, 1'b1, 'h000, 'h000, 0, 1'b0);
    histogram(MAX_BINS, 1, d);
    send_job(MDT_JOB_DATA, 0, 1, MAX_BINS, d);
    send_flush(0, MAX_BINS);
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
  // through the stand-alone mdt_fiv, all from reset. Variant 0: AUTO on
  // histograms, 1: AUTO clear with a random schedule on signed full-scale
  // data (saturating), 2: PULSE mode.
  task automatic bitexact_run(input string folder, input int code, input int variant);
    int n = 256 << code;
    int sfwd = SFWD_DEF, sinv = SINV_DEF, xsh = XSH_DEF;
    bit coded = (variant != 2);
    bit auto_on = (variant == 0);
    int tpl[], d1[], d2[], s1_re[], s1_im[], s2_re[], s2_im[], zeros[];
    reset_dut();
    if (variant == 1) begin
      sfwd = $urandom_range(11'h7FF);
      sinv = $urandom_range(11'h7FF);
      xsh  = $urandom_range(31);
    end
    set_snap(0, code, coded, sfwd, sinv, xsh, auto_on);
    set_snap(1, code, coded, sfwd, sinv, xsh, auto_on);
    tpl = new[n];
    foreach (tpl[i]) tpl[i] = (i < MDT_TPL_LEN) ? ($signed($urandom()) >>> 16) : 0;
    if (variant == 0) begin
      histogram(n, 0, d1);
      histogram(n, 0, d2);
      random_block(n, 16, s1_re);
      random_block(n, 16, s1_im);
    end else begin
      random_block(n, DW, d1);
      random_block(n, DW, d2);
      random_block(n, IW, s1_re);
      random_block(n, IW, s1_im);
    end
    random_block(n, 19, s2_re);
    random_block(n, 19, s2_im);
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

  task automatic case_bitexact();
    void'($system("rm -rf bitexact && mkdir -p bitexact"));
    gap_pct = 20;
    for (int code = 0; code <= MAX_CODE; code++)
      for (int variant = 0; variant < 3; variant++) bitexact_run("bitexact", code, variant);
    run_model("bitexact");
  endtask

  // Local reset stages of the units
  wire [3:0] unit_rst_n = {
    u_ffw.ffw_rst_n, u_xsp.xsp_rst_n, u_fiv.fiv_rst_n, u_fiv_solo.fiv_rst_n
  };

  // Reset in mid-traffic, then a clean frame from the first cycle after reset
  task automatic case_reset_mid();
    void'($system("rm -rf reset_mid && mkdir -p reset_mid"));
    gap_pct = 10;
    for (int c = 0; c < 2; c++) begin
      int code = c == 0 ? MAX_CODE : 0;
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
      if (unit_rst_n != '0) fail("unit left reset with rst_n, not on the next edge");

      // The units leave reset on the next edge and must drop a sample taken
      // there. A stray job start is driven on that edge and kept out of the
      // dump, so a unit released one edge early or late fails the comparison.
      fir_valid <= 1'b1;
      fir_data  <= DW'($urandom);
      fir_sb    <= '0;
      fir_sb[MDT_SB_FIRST] <= 1'b1;
      fir_sb[MDT_SB_JOB_LSB+:2] <= MDT_JOB_TPL;
      fir_scale <= MDT_XS_W'({$urandom, $urandom});
      @(posedge clk);
      @(negedge clk);
      if (unit_rst_n != '1) fail("unit still in reset after the edge that follows rst_n");

      // The template job starts on the first edge after the units' release
      open_run("reset_mid", $sformatf("r%0d_n%0d", c, n), 1'b1, 1'b0);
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

  // A template job that saturates marks the next data job with asat, and a
  // clean template job of the next frame clears it
  task automatic case_tpl_asat();
    int n = 256;
    int hot[], clean[], quiet[], d[];
    gap_pct = 5;
    void'($system("rm -rf tpl_asat && mkdir -p tpl_asat"));
    reset_dut();
    set_snap(0, 0, 1'b1, 'h000, SINV_DEF, XSH_DEF, 1'b0);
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
      $display("  tpl_asat block %0d (channel %0d): asat %0d", b, fiv_blocks[b].chan,
               fiv_blocks[b].asat);
      if (fiv_blocks[b].job == MDT_JOB_DATA && fiv_blocks[b].chan == 1 && !fiv_blocks[b].asat)
        fail("tpl_asat: product after a saturated template without asat");
      if (fiv_blocks[b].job == MDT_JOB_DATA && fiv_blocks[b].chan == 2 && fiv_blocks[b].asat)
        fail("tpl_asat: asat kept after a clean template job");
    end
    run_model("tpl_asat");
  endtask

  // Only the product saturates: AUTO clear, every stage halves, product
  // shift 2. The OR of asat over the job must show it.
  task automatic case_product_sat();
    int n = 256;
    int tpl[], d[];
    gap_pct = 5;
    void'($system("rm -rf product_sat && mkdir -p product_sat"));
    reset_dut();
    set_snap(0, 0, 1'b1, 'h0FF, 'h0FF, 0, 1'b0);
    set_snap(1, 0, 1'b1, 'h0FF, 'h0FF, 0, 1'b0);
    binary_template(tpl);
    tpl = new[n] (tpl);
    histogram(n, 0, d);
    open_run("product_sat", "n256", 1'b1, 1'b0);
    send_job(MDT_JOB_TPL, 0, 0, n, tpl);
    send_job(MDT_JOB_DATA, 0, 1, n, d);
    send_flush(0, n);
    drain(300);
    close_run();
    if (ffw_blocks.size() < 2 || fiv_blocks.size() < 1) fail("product_sat: blocks missing");
    if (ffw_blocks[0].asat || ffw_blocks[1].asat) fail("product_sat: asat already at mdt_ffw");
    if (!fiv_blocks[0].asat) fail("product_sat: saturated product without asat");
    $display("  product_sat: asat only from the product");
    run_model("product_sat");
  endtask

  // --------------------------------------------------------------------------
  // Per-job scaling cases
  // --------------------------------------------------------------------------
  task automatic check_no_asat(input string what);
    foreach (ffw_blocks[b])
      if (ffw_blocks[b].asat) fail($sformatf("%s: asat at mdt_ffw, job %0d", what, b));
    foreach (fiv_blocks[b])
      if (fiv_blocks[b].asat) fail($sformatf("%s: asat at mdt_fiv, job %0d", what, b));
  endtask

  // Full scale on bin 0 and a full-scale random channel, with a 4-sample and
  // a 256-sample template, every size
  task automatic case_edge();
    void'($system("rm -rf edge && mkdir -p edge"));
    gap_pct = 10;
    for (int code = 0; code <= MAX_CODE; code++) begin
      int n = 256 << code;
      for (int len = 4; len <= 256; len += 252) begin
        int tpl[], spike[], d[];
        reset_dut();
        set_snap(0, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
        set_snap(1, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
        tpl = new[n];
        foreach (tpl[i]) tpl[i] = (i < len) ? ($urandom_range(1) ? 32767 : -32768) : 0;
        spike = new[n];
        foreach (spike[i]) spike[i] = (i == 0) ? MDT_DATA_FULL : 0;
        d = new[n];
        foreach (d[i]) d[i] = $urandom_range(MDT_DATA_FULL);
        open_run("edge", $sformatf("n%0d_t%0d", n, len), 1'b1, 1'b0);
        send_job(MDT_JOB_TPL, 0, 0, n, tpl);
        send_job(MDT_JOB_DATA, 0, 1, n, spike);
        send_job(MDT_JOB_DATA, 0, 2, n, d);
        send_flush(0, n);
        drain(300);
        close_run();
        check_no_asat($sformatf("edge N=%0d template %0d", n, len));
        $display("  edge N=%0d template %0d: gains %0d %0d, no asat", n, len, gains[0], gains[1]);
      end
    end
    run_model("edge");
  endtask

  // 0/1 and full-range templates on full-scale random histograms
  task automatic case_tpl_range();
    gap_pct = 5;
    for (int code = 0; code <= MAX_CODE; code++) begin
      int n = 256 << code;
      for (int kind = 0; kind < 2; kind++) begin
        real q;
        bit  asat;
        int h[], t[];
        string name;
        t = new[256];
        foreach (t[i]) t[i] = kind == 0 ? $urandom_range(1) : int'($urandom_range(65535)) - 32768;
        histogram(n, 0, h);
        run_chain(code, h, t, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF, q, asat);
        name = kind == 0 ? "0/1" : "full-range";
        $display("SQNR template %s N=%0d: %.1f dB, gain %0d, asat %0d", name, n, q, gains[0], asat);
        if (asat) fail($sformatf("template range N=%0d: asat with AUTO set", n));
      end
    end
  endtask

  // AUTO toggled, then the masks changed, between CODED frames at N = 512
  // (256 when that is the largest size).
  // A run holds two snapshot slots, so the frames alternate between them.
  // The template job runs whenever N, AUTO or the forward mask of the stored
  // spectrum differ, as the scheduler does.
  task automatic toggle_run(input string run, input bit auto0, input int fwd0, input int inv0,
                            input int xsh0, input bit auto1, input int fwd1, input int inv1,
                            input int xsh1);
    int code = MAX_CODE > 0 ? 1 : 0;
    int n = 256 << code;
    int tpl[], d[];
    bit stored_auto = 1'b0;
    int stored_fwd = -1;
    reset_dut();
    set_snap(0, code, 1'b1, fwd0, inv0, xsh0, auto0);
    set_snap(1, code, 1'b1, fwd1, inv1, xsh1, auto1);
    open_run("auto_toggle", run, 1'b1, 1'b0);
    binary_template(tpl);
    tpl = new[n] (tpl);
    for (int i = MDT_TPL_LEN; i < n; i++) tpl[i] = 0;
    for (int f = 0; f < 4; f++) begin
      int slot = f % 2;
      bit auto_on = slot ? auto1 : auto0;
      int fwd = slot ? fwd1 : fwd0;
      if (f == 0 || auto_on != stored_auto || (!auto_on && fwd != stored_fwd)) begin
        send_job(MDT_JOB_TPL, slot, 0, n, tpl);
        stored_auto = auto_on;
        stored_fwd  = fwd;
      end
      for (int c = 0; c < 2; c++) begin
        histogram(n, 0, d);
        send_job(MDT_JOB_DATA, slot, 2 * f + c, n, d);
      end
      send_flush(slot, n);
    end
    drain(300);
    close_run();
    if (gains.size() != 8) fail($sformatf("auto_toggle: %0d gain pulses for 8 jobs", gains.size()));
    $display("  auto_toggle %s: gains %p", run, gains);
  endtask

  task automatic case_auto_toggle();
    void'($system("rm -rf auto_toggle && mkdir -p auto_toggle"));
    gap_pct = 10;
    toggle_run("auto", 1'b1, 'h5FF, 'h180, 11, 1'b0, 'h1FF, 'h181, 9);
    toggle_run("mask", 1'b0, 'h1FF, 'h180, 11, 1'b0, 'h0F7, 'h1C0, 12);
    run_model("auto_toggle");
  endtask

  // A channel whose bound S is LIM 2^k - 1, the largest below a power of two
  // times LIM that the size allows
  task automatic case_bound_edge();
    void'($system("rm -rf bound_edge && mkdir -p bound_edge"));
    gap_pct = 5;
    for (int code = 0; code <= MAX_CODE; code++) begin
      int n = 256 << code;
      int tpl[], d[];
      longint target, have;
      int k = 0;
      while ((LIM << (k + 1)) - 1 <= longint'(n) * 60000) k++;
      target = (LIM << k) - 1;
      reset_dut();
      set_snap(0, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
      set_snap(1, code, 1'b1, SFWD_DEF, SINV_DEF, XSH_DEF);
      binary_template(tpl);
      tpl = new[n] (tpl);
      for (int i = MDT_TPL_LEN; i < n; i++) tpl[i] = 0;

      // random counts scaled to the target sum, the remainder spread by one
      d = new[n];
      foreach (d[i]) d[i] = $urandom_range(MDT_DATA_FULL);
      have = abs_sum(d);
      foreach (d[i]) d[i] = int'((longint'(d[i]) * target) / have);
      have = abs_sum(d);
      for (int i = 0; have < target; i = (i + 1) % n)
      if (d[i] < MDT_DATA_FULL) begin
        d[i]++;
        have++;
      end
      if (abs_sum(d) != target) fail("bound_edge: sum not reached");
      open_run("bound_edge", $sformatf("n%0d", n), 1'b1, 1'b0);
      send_job(MDT_JOB_TPL, 0, 0, n, tpl);
      send_job(MDT_JOB_DATA, 0, 1, n, d);
      send_flush(0, n);
      drain(300);
      close_run();
      check_no_asat($sformatf("bound_edge N=%0d", n));
      $display("  bound_edge N=%0d S=%0d (LIM 2^%0d - 1): gain %0d, no asat", n, target, k,
               gains[0]);
    end
    run_model("bound_edge");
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
      "edge": case_edge();
      "tpl_range": case_tpl_range();
      "auto_toggle": case_auto_toggle();
      "bound_edge": case_bound_edge();
      "product_sat": case_product_sat();
      default: fail($sformatf("unknown test %s", test));
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
