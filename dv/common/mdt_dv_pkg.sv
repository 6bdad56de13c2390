// ============================================================================
// mdt_dv_pkg.sv : testbench types, settings and helper functions
// ============================================================================

package mdt_dv_pkg;

  `include "mdt_defs.vh"

  // --------------------------------------------------------------------------
  // Frame settings as firmware writes them
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0] size;
    logic [1:0] binw;
    logic [15:0] gate;
    logic [2:0] mode;
    logic [11:0] shots;
    logic [15:0] period;
    logic [7:0] lat;
    logic [15:0] chen;
    logic [15:0] seed;
    logic [10:0] sfwd;
    logic scale_auto;
    logic [10:0] sinv;
    logic [4:0] xshift;
    logic [4:0] fshift;
    logic [7:0] pkk;
    logic [7:0] pksep;
    logic [7:0] pkmin;
    logic [MDT_TAPS*MDT_COEF_W-1:0] coef;
  } mdt_cfg_t;

  // One event as driven on the TDC ports. For a lone last-of-shot the valid
  // bit is clear and the timestamp is meaningless.
  typedef struct packed {
    logic        valid;
    logic        last;
    logic [3:0]  chan;
    logic [15:0] shot;
    logic [15:0] ts;
    logic [31:0] cycle;
    logic [31:0] rel;
  } mdt_evt_t;

  typedef int int_q_t[$];

  typedef struct packed {
    logic [15:0] id;
    logic [7:0]  dither;
    logic [31:0] cycle;
  } mdt_shot_t;

  // --------------------------------------------------------------------------
  // Settings helpers
  // --------------------------------------------------------------------------
  function automatic mdt_cfg_t cfg_default();
    mdt_cfg_t cfg;
    cfg.size   = MDT_RST_SIZE;
    cfg.binw   = MDT_RST_BINW;
    cfg.gate   = MDT_RST_GATE;
    cfg.mode   = MDT_RST_MODE;
    cfg.shots  = MDT_RST_SHOTS;
    cfg.period = MDT_RST_PERIOD;
    cfg.lat    = MDT_RST_LAT;
    cfg.chen   = MDT_RST_CHEN;
    cfg.seed   = MDT_RST_SEED;
    cfg.sfwd   = MDT_RST_SFWD;
    cfg.scale_auto = MDT_RST_AUTO;
    cfg.sinv   = MDT_RST_SINV;
    cfg.xshift = MDT_RST_XSHIFT;
    cfg.fshift = MDT_RST_FSHIFT;
    cfg.pkk    = MDT_RST_PKK;
    cfg.pksep  = MDT_RST_PKSEP;
    cfg.pkmin  = MDT_RST_PKMIN;
    cfg.coef   = '0;
    return cfg;
  endfunction

  function automatic int cfg_bins(mdt_cfg_t cfg);
    return 256 << cfg.size;
  endfunction

  function automatic int cfg_log2_bins(mdt_cfg_t cfg);
    return 8 + cfg.size;
  endfunction

  function automatic int cfg_binw_lsb(mdt_cfg_t cfg);
    return 1 << cfg.binw;
  endfunction

  function automatic int cfg_coef(mdt_cfg_t cfg, int tap);
    logic signed [MDT_COEF_W-1:0] c;
    c = cfg.coef[tap*MDT_COEF_W+:MDT_COEF_W];
    return int'(c);
  endfunction

  function automatic mdt_cfg_t cfg_with_coef(mdt_cfg_t cfg, int tap, int value);
    cfg.coef[tap*MDT_COEF_W+:MDT_COEF_W] = value[MDT_COEF_W-1:0];
    return cfg;
  endfunction

  function automatic bit cfg_coded(mdt_cfg_t cfg);
    return cfg.mode[MDT_MODE_CODED];
  endfunction

  function automatic bit cfg_first(mdt_cfg_t cfg);
    return cfg.mode[MDT_MODE_FIRST];
  endfunction

  // Histogram close of one channel shot, in cycles after the fire strobe
  function automatic int cfg_close_cycles(mdt_cfg_t cfg, int dither);
    int span;
    span = 8 * dither + int'(cfg.gate) + cfg_bins(cfg) * cfg_binw_lsb(cfg);
    return int'(cfg.lat) + (span + 99) / 100;
  endfunction

  function automatic string cfg_image(mdt_cfg_t cfg);
    string s;
    s = $sformatf(
        "bins=%0d binw=%0d gate=%0d mode=%0d shots=%0d period=%0d lat=%0d chen=%04h",
        cfg_bins(
            cfg
        ),
        cfg_binw_lsb(
            cfg
        ),
        cfg.gate,
        cfg.mode,
        cfg.shots,
        cfg.period,
        cfg.lat,
        cfg.chen
    );
    s = {
      s,
      $sformatf(
          " sfwd=%0d auto=%0d sinv=%0d xshift=%0d fshift=%0d pkk=%0d pksep=%0d pkmin=%0d coef=",
          cfg.sfwd,
          cfg.scale_auto,
          cfg.sinv,
          cfg.xshift,
          cfg.fshift,
          cfg.pkk,
          cfg.pksep,
          cfg.pkmin
      )
    };
    for (int j = 0; j < MDT_TAPS; j++)
    s = {s, $sformatf("%0d%s", cfg_coef(cfg, j), (j < MDT_TAPS - 1) ? "," : "")};
    return s;
  endfunction

  // --------------------------------------------------------------------------
  // Dither LFSR, x^16 + x^14 + x^13 + x^11 + 1
  // --------------------------------------------------------------------------
  function automatic logic [15:0] lfsr_next(logic [15:0] lfsr);
    return {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  endfunction

  // --------------------------------------------------------------------------
  // Seeded generator (xorshift64*), independent of the simulator's own
  // --------------------------------------------------------------------------
  class mdt_rng;
    longint unsigned state;

    function new(longint unsigned seed_value = 64'h9E37_79B9_7F4A_7C15);
      seed(seed_value);
    endfunction

    function void seed(longint unsigned seed_value);
      state = (seed_value == 0) ? 64'h9E37_79B9_7F4A_7C15 : seed_value;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function real uniform();
      longint unsigned r;
      r = next();
      return (real'(r >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function int below(int limit);
      longint unsigned r;
      if (limit <= 1) return 0;
      r = next();
      return int'((r >> 33) % longint'(limit));
    endfunction

    function real gauss();
      real u1, u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    // Knuth for small means, normal approximation above 30
    function int poisson(real mean);
      real limit, prod;
      int k;
      if (mean <= 0.0) return 0;
      if (mean > 30.0) begin
        k = int'($floor(mean + $sqrt(mean) * gauss() + 0.5));
        return (k < 0) ? 0 : k;
      end
      limit = $exp(-mean);
      prod  = uniform();
      k     = 0;
      while (prod > limit) begin
        k++;
        prod = prod * uniform();
      end
      return k;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Record fields
  // --------------------------------------------------------------------------
  function automatic int rec_type(logic [127:0] rec);
    return int'(rec[MDT_REC_TYPE_LSB+:4]);
  endfunction

  function automatic int rec_chan(logic [127:0] rec);
    return int'(rec[MDT_REC_CHAN_LSB+:4]);
  endfunction

  function automatic int rec_index(logic [127:0] rec);
    return int'(rec[MDT_REC_INDEX_LSB+:2]);
  endfunction

  function automatic logic [7:0] rec_flags(logic [127:0] rec);
    return rec[MDT_REC_FLAGS_LSB+:8];
  endfunction

  function automatic int rec_frame(logic [127:0] rec);
    return int'(rec[MDT_REC_FRAME_LSB+:16]);
  endfunction

  function automatic int rec_snr(logic [127:0] rec);
    return int'(rec[MDT_REC_SNR_LSB+:16]);
  endfunction

  function automatic int rec_range(logic [127:0] rec);
    return int'(rec[MDT_REC_RANGE_LSB+:19]);
  endfunction

  function automatic int rec_amp(logic [127:0] rec);
    logic signed [17:0] a;
    a = rec[MDT_REC_AMP_LSB+:18];
    return int'(a);
  endfunction

  function automatic string rec_image(logic [127:0] rec);
    if (rec_type(rec) == MDT_REC_TYPE_FRAME)
      return $sformatf(
          "frame-record frame=%0d flags=%02h count=%0d drops=%0d stall=%0d sat=%0d",
          rec[MDT_FREC_FRAME_LSB+:16],
          rec[MDT_FREC_FLAGS_LSB+:8],
          rec[MDT_FREC_COUNT_LSB+:7],
          rec[MDT_FREC_DROP_LSB+:16],
          rec[MDT_FREC_STALL_LSB+:16],
          rec[MDT_FREC_SAT_LSB+:16]
      );
    return $sformatf(
        "record type=%0d chan=%0d index=%0d flags=%02h frame=%0d snr=%0d range=%0d amp=%0d",
        rec_type(
            rec
        ),
        rec_chan(
            rec
        ),
        rec_index(
            rec
        ),
        rec_flags(
            rec
        ),
        rec_frame(
            rec
        ),
        rec_snr(
            rec
        ),
        rec_range(
            rec
        ),
        rec_amp(
            rec
        )
    );
  endfunction

  // --------------------------------------------------------------------------
  // Failure report
  // --------------------------------------------------------------------------
  // A self-test arms expect_fail with part of a message to show that a
  // check fires. The matching failure is counted instead of ending the run.
  string expect_fail = "";
  int expect_hits = 0;

  function automatic bit dv_expected(string msg);
    if (expect_fail == "" || !dv_contains(msg, expect_fail)) return 0;
    $display("EXPECTED FAILURE: %s", msg);
    expect_hits++;
    return 1;
  endfunction

  function automatic void dv_fail(string msg);
    if (dv_expected(msg)) return;
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endfunction

  // A measured figure against its target (frame latency, float ranges) fails
  // the case at its end rather than at once. The case then runs its whole
  // stimulus and still writes its coverage file before it stops.
  int late_failures = 0;

  function automatic void dv_fail_late(string msg);
    if (dv_expected(msg)) return;
    $display("TEST FAILED: %s", msg);
    late_failures++;
  endfunction

  // End of a case, called before TEST PASSED
  function automatic void dv_case_end();
    if (late_failures == 0) return;
`ifdef MDT_COVERAGE
    // $fatal leaves without the coverage write of the generated main
    $c("Verilated::threadContextp()->coveragep()->write();");
`endif
    $fatal(1, "%0d late failures", late_failures);
  endfunction

  function automatic bit dv_contains(string text, string part);
    if (part.len() > text.len()) return 0;
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  function automatic int sat16(longint value);
    return (value > 65535) ? 65535 : int'(value);
  endfunction

endpackage
