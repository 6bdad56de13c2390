// ============================================================================
// tb_mdt_fir.sv : mdt_fir unit testbench with filter model
// ============================================================================

`timescale 1ns / 1ps

module tb_mdt_fir;

  `include "mdt_defs.vh"

  localparam int LATENCY = 10;
  localparam int LOOKAHEAD = MDT_TAPS - 1;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  always #6.25 clk = ~clk;

  logic                          pil_valid = 1'b0;
  logic       [   MDT_PIL_W-1:0] pil_data = '0;
  logic       [    MDT_SB_W-1:0] pil_sb = '0;
  logic       [    MDT_XS_W-1:0] pil_scale = '0;
  logic       [2*MDT_SNAP_W-1:0] sch_snap = '0;
  wire                           fir_valid;
  wire signed [  MDT_DATA_W-1:0] fir_data;
  wire        [    MDT_SB_W-1:0] fir_sb;
  wire        [    MDT_XS_W-1:0] fir_scale;
  wire                           fir_info_valid;
  wire        [ MDT_FINFO_W-1:0] fir_info;

  mdt_fir dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pil_valid     (pil_valid),
      .pil_data      (pil_data),
      .pil_sb        (pil_sb),
      .pil_scale     (pil_scale),
      .sch_snap      (sch_snap),
      .fir_valid     (fir_valid),
      .fir_data      (fir_data),
      .fir_sb        (fir_sb),
      .fir_scale     (fir_scale),
      .fir_info_valid(fir_info_valid),
      .fir_info      (fir_info)
  );

  // --------------------------------------------------------------------------
  // Failure, cycle count and watchdog
  // --------------------------------------------------------------------------
  int cycle = 0;
  int watchdog = 1000000;

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  // --------------------------------------------------------------------------
  // Snapshot slots
  // --------------------------------------------------------------------------
  int coef  [2] [MDT_TAPS];
  bit coded [2];
  int fshift[2];

  task automatic set_slot(input int slot, input bit is_coded, input int shift,
                          input int taps[MDT_TAPS]);
    int base;
    base = slot * MDT_SNAP_W;
    wait_idle();
    coded[slot] = is_coded;
    fshift[slot] = shift;
    sch_snap[base+MDT_CFG_MODE_LSB+:MDT_MODE_W] = {2'b00, is_coded};
    sch_snap[base+MDT_CFG_FSHIFT_LSB+:MDT_FSHIFT_W] = shift[4:0];
    for (int j = 0; j < MDT_TAPS; j++) begin
      coef[slot][j] = taps[j];
      sch_snap[base+MDT_CFG_COEF_LSB+j*MDT_COEF_W+:MDT_COEF_W] = taps[j][11:0];
    end
  endtask

  // --------------------------------------------------------------------------
  // Stream model
  // --------------------------------------------------------------------------
  typedef struct {
    longint x;
    logic [MDT_SB_W-1:0] sb;
    logic [MDT_XS_W-1:0] scale;
  } in_t;

  typedef struct {
    int data;
    logic [MDT_SB_W-1:0] sb;
    int out_cycle;
    bit info;
    logic [MDT_FINFO_W-1:0] info_value;
    logic [MDT_XS_W-1:0] scale;
  } out_t;

  in_t hist[$];
  out_t exp_out[$];
  bit sticky = 0;
  longint tw1 = 0, tw2 = 0, tlen = 0, tcmax = 0;
  longint acc_w1 = 0, acc_w2 = 0, acc_len = 0, acc_cmax = 0;
  int tpl_index = 0;
  int saturated = 0;
  int outputs = 0;
  int infos = 0;
  int scales = 0;

  function automatic logic [MDT_FINFO_W-1:0] pack_info(input longint w1, input longint w2,
                                                       input longint len, input longint cmax);
    logic [MDT_FINFO_W-1:0] v;
    v = '0;
    v[23:0] = w1[23:0];
    v[63:24] = w2[39:0];
    v[72:64] = len[8:0];
    v[88:73] = cmax[15:0];
    return v;
  endfunction

  // output for the oldest sample of the 16 held, made when the newest arrives
  function automatic out_t model_output(input int out_cycle);
    out_t y;
    in_t  k;
    int   slot;
    longint acc, q;
    bit same, sat;
    k = hist[0];
    slot = k.sb[MDT_SB_SNAP];
    acc = 0;
    same = 1;
    for (int j = 0; j < MDT_TAPS; j++) begin
      if (same) acc += coef[slot][j] * hist[j].x;
      if (hist[j].sb[MDT_SB_LAST]) same = 0;
    end
    sat = 0;
    if (coded[slot]) begin
      q = k.x;
    end else begin
      q = (fshift[slot] == 0) ? acc : ((acc + (longint'(1) << (fshift[slot] - 1))) >>> fshift[slot]);
      if (q > 131071) begin
        q   = 131071;
        sat = 1;
      end
      if (q < -131072) begin
        q   = -131072;
        sat = 1;
      end
    end
    saturated += sat;
    y.data = int'(q);
    y.sb = k.sb;
    y.sb[MDT_SB_ASAT] = k.sb[MDT_SB_ASAT] | sat | (!k.sb[MDT_SB_FIRST] & sticky);
    sticky = y.sb[MDT_SB_ASAT];
    y.out_cycle = out_cycle;
    y.info = k.sb[MDT_SB_FIRST] && k.sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA;
    y.scale = k.scale;
    if (coded[slot]) begin
      y.info_value = pack_info(tw1, tw2, tlen, tcmax);
    end else begin
      longint w1, w2, cmax;
      w1   = 0;
      w2   = 0;
      cmax = 0;
      for (int j = 0; j < MDT_TAPS; j++) begin
        w1 += coef[slot][j];
        w2 += coef[slot][j] * coef[slot][j];
        if (coef[slot][j] > cmax) cmax = coef[slot][j];
        if (-coef[slot][j] > cmax) cmax = -coef[slot][j];
      end
      y.info_value = pack_info(w1, w2, MDT_TAPS, cmax);
    end
    return y;
  endfunction

  // template weights as the sample enters
  function automatic void model_template(input in_t s);
    if (s.sb[MDT_SB_JOB_LSB+:2] != MDT_JOB_TPL) return;
    if (s.sb[MDT_SB_FIRST]) begin
      acc_w1 = 0;
      acc_w2 = 0;
      acc_len = 0;
      acc_cmax = 0;
      tpl_index = 0;
    end
    acc_w1 += s.x;
    acc_w2 += s.x * s.x;
    if (s.x > acc_cmax) acc_cmax = s.x;
    if (-s.x > acc_cmax) acc_cmax = -s.x;
    if (s.x != 0) acc_len = (tpl_index + 1 > 511) ? 511 : tpl_index + 1;
    tpl_index++;
    if (s.sb[MDT_SB_LAST]) begin
      tw1   = acc_w1;
      tw2   = acc_w2;
      tlen  = acc_len;
      tcmax = acc_cmax;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  int gap_percent = 0;

  function automatic logic [MDT_SB_W-1:0] make_sb(input bit first, input bit last, input int chan,
                                                  input logic [1:0] job, input bit snap,
                                                  input bit asat);
    logic [MDT_SB_W-1:0] sb;
    sb = '0;
    sb[MDT_SB_FIRST] = first;
    sb[MDT_SB_LAST] = last;
    sb[MDT_SB_CHAN_LSB+:MDT_CHAN_W] = chan[3:0];
    sb[MDT_SB_JOB_LSB+:2] = job;
    sb[MDT_SB_SNAP] = snap;
    sb[MDT_SB_ASAT] = asat;
    return sb;
  endfunction

  // inputs change on the falling edge, so the DUT sees them at the next rising edge
  task automatic drive_sample(input int data, input logic [MDT_SB_W-1:0] sb);
    in_t s;
    while (gap_percent > 0 && $urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
      pil_valid = 1'b0;
      pil_data  = 16'($urandom);
      pil_sb    = 10'($urandom);
      pil_scale = {$urandom, $urandom};
    end
    @(negedge clk);
    pil_valid = 1'b1;
    pil_data = data[15:0];
    pil_sb = sb;
    // bounds of the job with its first sample, junk elsewhere
    pil_scale = {$urandom, $urandom};
    s.sb = sb;
    s.scale = sb[MDT_SB_FIRST] ? pil_scale : '0;
    s.x = (sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL) ? longint'($signed(data[15:0])) :
        longint'(data[15:0]);
    model_template(s);
    hist.push_back(s);
    if (hist.size() == MDT_TAPS) begin
      exp_out.push_back(model_output(cycle + LATENCY));
      void'(hist.pop_front());
    end
    @(posedge clk);
    #1 pil_valid = 1'b0;
  endtask

  task automatic send_job(input logic [1:0] job, input int values[$], input int slot,
                          input int chan, input bit asat);
    int n;
    n = values.size();
    for (int b = 0; b < n; b++)
      drive_sample(values[b], make_sb(b == 0, b == n - 1, chan, job, slot[0], asat));
  endtask

  task automatic send_flush(input int n, input int slot);
    int zeros[$];
    for (int b = 0; b < n; b++) zeros.push_back(0);
    send_job(MDT_JOB_FLUSH, zeros, slot, 0, 1'b0);
  endtask

  // settings change only once the look-ahead holds flush samples alone
  task automatic wait_idle();
    while (exp_out.size() != 0) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && fir_valid) begin
      out_t y;
      if (exp_out.size() == 0) fail("output sample with none expected");
      y = exp_out.pop_front();
      if (cycle != y.out_cycle)
        fail($sformatf("output at cycle %0d, expected %0d", cycle, y.out_cycle));
      if (fir_data !== y.data[17:0])
        fail($sformatf("data %0d, model %0d (sb %h)", fir_data, y.data, y.sb));
      if (fir_sb !== y.sb) fail($sformatf("side-band %h, model %h", fir_sb, y.sb));
      if (fir_info_valid !== y.info)
        fail($sformatf("fir_info_valid %b, model %b", fir_info_valid, y.info));
      if (y.info && fir_info !== y.info_value)
        fail($sformatf("fir_info %h, model %h", fir_info, y.info_value));
      if (fir_sb[MDT_SB_FIRST]) begin
        if (fir_scale !== y.scale) fail($sformatf("fir_scale %h, model %h", fir_scale, y.scale));
        scales++;
      end
      outputs++;
      infos += y.info;
    end else if (rst_n && fir_info_valid) begin
      fail("fir_info_valid without an output sample");
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  int vq[$];
  int taps[MDT_TAPS];

  // Taps span the signed 12-bit coefficient range
  function automatic void random_taps(input int range);
    for (int j = 0; j < MDT_TAPS; j++) taps[j] = $urandom_range(2 * range - 1) - range;
  endfunction

  function automatic void random_data(input int n, input int max_value);
    vq.delete();
    for (int b = 0; b < n; b++) vq.push_back($urandom_range(max_value));
  endfunction

  function automatic void random_template(input int length, input int amplitude, input int n);
    vq.delete();
    for (int b = 0; b < n; b++)
    vq.push_back((b < length) ? (int'($urandom_range(2 * amplitude)) - amplitude) & 'hFFFF : 0);
  endfunction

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

  `include "tb_mdt_fir_cases.svh"

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "random";
    seed_stimulus(name);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    run_case(name);
    wait_idle();
    repeat (20) @(posedge clk);
    if (outputs == 0) fail("no output checked");
    $display("fir: %0d outputs, %0d weight summaries and %0d job bounds checked, %0d saturated",
             outputs, infos, scales, saturated);
    if (scales == 0) fail("no job bound checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
