// ============================================================================
// tb_mdt_hst.sv : mdt_hst unit testbench
// ============================================================================

module tb_mdt_hst #(
    parameter MAX_BINS = 2048
);

  `include "mdt_defs.vh"

  localparam NC = 16;
  localparam NL = 2;
  localparam TOP_SIZE = $clog2(MAX_BINS) - 8;
  localparam FIFO_DEPTH = MDT_TDC_FIFO_DEPTH;
  localparam FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam TAG_BIT = MDT_EVT_W - 1;
  localparam SWEEP_CYCLES = MAX_BINS / 2;
  localparam FIRST_BIN_LIMIT = 4;

  // Saturation case: channels 0 to 7 hit one bin, 8 to 15 both bins of a word
  localparam int SAT_QUOTA[NC] = '{
      4094,
      4095,
      4096,
      5000,
      8190,
      1,
      0,
      12000,
      8188,
      8190,
      8192,
      10000,
      2,
      0,
      9000,
      16000
  };

  typedef enum int {
    PAT_ONE,
    PAT_BIN0,
    PAT_LAST,
    PAT_ALT,
    PAT_RANDOM,
    PAT_PAIR
  } pattern_t;

  typedef enum int {
    RATE_BURST,
    RATE_BUCKET,
    RATE_FULL
  } rate_t;

  typedef struct {
    int chan;
    int buffer;
    int size;
  } job_t;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_limit = 2_000_000;

  always #5 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) fail("cycle watchdog expired");
  end

  // ==========================================================================
  // FIFOs standing in for the mdt_tdc channel FIFOs
  // ==========================================================================
  logic [NC-1:0] gen_push;
  logic [MDT_EVT_W-1:0] gen_data[NC];
  wire [NC-1:0] fifo_empty;
  wire [NC-1:0] fifo_full;
  wire [FIFO_CNT_W-1:0] fifo_count[NC];
  wire [NC*MDT_EVT_W-1:0] tdc_hst_data;
  wire [NC-1:0] tdc_hst_valid = ~fifo_empty;
  wire [NC-1:0] hst_tdc_pop;

  for (genvar c = 0; c < NC; c++) begin : g_fifo
    mdt_fifo #(
        .WIDTH(MDT_EVT_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .fifo_push (gen_push[c] && !fifo_full[c]),
        .fifo_wdata(gen_data[c]),
        .fifo_pop  (hst_tdc_pop[c]),
        .fifo_rdata(tdc_hst_data[c*MDT_EVT_W+:MDT_EVT_W]),
        .fifo_empty(fifo_empty[c]),
        .fifo_full (fifo_full[c]),
        .fifo_count(fifo_count[c])
    );
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic [NL-1:0] sch_rd_start;
  logic [NL*MDT_CHAN_W-1:0] sch_rd_chan;
  logic [NL-1:0] sch_rd_buf;
  logic [NL*MDT_SIZE_W-1:0] sch_rd_size;
  wire [NL-1:0] hst_rd_valid;
  wire [NL*MDT_CNT_W-1:0] hst_rd_count;
  wire [NL-1:0] hst_rd_last;
  wire [NL-1:0] hst_rd_done;
  wire [NL-1:0] hst_sat_inc;
  wire hst_sweep_busy;
  wire [1:0] hst_drained;

  mdt_hst #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL),
      .MAX_BINS    (MAX_BINS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tdc_hst_valid (tdc_hst_valid),
      .tdc_hst_data  (tdc_hst_data),
      .hst_tdc_pop   (hst_tdc_pop),
      .sch_rd_start  (sch_rd_start),
      .sch_rd_chan   (sch_rd_chan),
      .sch_rd_buf    (sch_rd_buf),
      .sch_rd_size   (sch_rd_size),
      .hst_rd_valid  (hst_rd_valid),
      .hst_rd_count  (hst_rd_count),
      .hst_rd_last   (hst_rd_last),
      .hst_rd_done   (hst_rd_done),
      .hst_sat_inc   (hst_sat_inc),
      .hst_sweep_busy(hst_sweep_busy),
      .hst_drained   (hst_drained)
  );

  // ==========================================================================
  // Event generator
  // ==========================================================================
  // A token bucket of four refilled every four cycles is the specified TDC
  // rate. RATE_FULL ignores it to overrun the FIFOs on purpose.
  bit gen_on = 1'b0;
  bit gen_polite = 1'b0;
  bit gen_tag = 1'b0;
  int gen_bins = MAX_BINS;
  int gen_one_bin = 0;
  int gen_word = 0;
  pattern_t gen_pattern = PAT_RANDOM;
  rate_t gen_rate = RATE_BUCKET;
  logic [NC-1:0] gen_mask = '1;
  int gen_quota[NC];
  int gen_count[NC];
  int tokens[NC];
  int refill[NC];
  bit bursting[NC];
  int burst_phase = 0;
  bit inject = 1'b0;
  int inject_chan = 0;
  logic [MDT_EVT_W-1:0] inject_data = '0;

  function automatic int pick_bin(int chan);
    case (gen_pattern)
      PAT_ONE:  return gen_one_bin;
      PAT_BIN0: return 0;
      PAT_LAST: return gen_bins - 1;
      PAT_ALT:  return 2 * ((gen_word + gen_count[chan]) % (gen_bins / 2)) + ($urandom % 2);
      PAT_PAIR: return 2 * gen_word + ((chan < NC / 2) ? (chan % 2) : (gen_count[chan] % 2));
      default:  return $urandom % gen_bins;
    endcase
  endfunction

  function automatic bit rate_allows(int chan);
    case (gen_rate)
      RATE_BURST: return (burst_phase % 16) < 4;
      RATE_FULL:  return 1'b1;
      default: begin
        if (tokens[chan] == 0) bursting[chan] = 1'b0;
        else if (tokens[chan] == 4 && ($urandom % 2 == 0)) bursting[chan] = 1'b1;
        return (tokens[chan] > 0) && (bursting[chan] || ($urandom % 8 == 0));
      end
    endcase
  endfunction

  always @(negedge clk) begin
    burst_phase = gen_on ? burst_phase + 1 : 0;
    for (int c = 0; c < NC; c++) begin
      gen_push[c] = 1'b0;
      refill[c]   = refill[c] + 1;
      if (refill[c] == 4) begin
        refill[c] = 0;
        if (tokens[c] < 4) tokens[c]++;
      end
      if (rst_n && gen_on && gen_mask[c] && (gen_quota[c] != 0)) begin
        if (rate_allows(c) && !(gen_polite && fifo_full[c])) begin
          gen_push[c] = 1'b1;
          gen_data[c] = {gen_tag, 11'(pick_bin(c))};
          gen_count[c]++;
          if (tokens[c] > 0) tokens[c]--;
          if (gen_quota[c] > 0) gen_quota[c]--;
        end
      end
    end
    if (inject) begin
      gen_push[inject_chan] = 1'b1;
      gen_data[inject_chan] = inject_data;
      inject = 1'b0;
    end
  end

  // ==========================================================================
  // Accepted-event model
  // ==========================================================================
  int model[NC][2][MAX_BINS];
  int drops[NC];
  longint accepted = 0;
  int worst_fifo = 0;
  longint backlog_cycles = 0;
  longint backlog_pops = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NC; c++) begin
        if (gen_push[c]) begin
          if (fifo_full[c]) begin
            drops[c]++;
          end else begin
            model[c][gen_data[c][TAG_BIT]][gen_data[c][MDT_BIN_W-1:0]]++;
            accepted++;
          end
        end
        if (fifo_count[c] > worst_fifo) worst_fifo = fifo_count[c];
        if (tdc_hst_valid[c] && !hst_sweep_busy) begin
          backlog_cycles++;
          if (hst_tdc_pop[c]) backlog_pops++;
        end
      end
    end
  end

  function automatic int total_drops();
    int sum = 0;
    for (int c = 0; c < NC; c++) sum += drops[c];
    return sum;
  endfunction

  // ==========================================================================
  // Readout driver and monitor
  // ==========================================================================
  job_t lane_queue[NL][$];
  bit lane_busy[NL];
  bit expect_active[NL];
  job_t expect_job[NL];
  job_t started_job[NL];
  int expect_index[NL];
  longint expect_start[NL];
  int readouts_done[NL];
  int done_pulses[NL];
  longint bins_read = 0;
  longint sat_expected = 0;
  longint sat_seen = 0;
  longint nonzero_bins = 0;

  // Drive at the falling edge so a start can sit in the cycle of hst_rd_last
  always @(negedge clk) begin
    for (int l = 0; l < NL; l++) begin
      sch_rd_start[l] = 1'b0;
      if (rst_n && (lane_queue[l].size() > 0) && (!lane_busy[l] || hst_rd_last[l])) begin
        job_t job;
        job = lane_queue[l].pop_front();
        sch_rd_start[l] = 1'b1;
        sch_rd_chan[l*MDT_CHAN_W+:MDT_CHAN_W] = job.chan[MDT_CHAN_W-1:0];
        sch_rd_buf[l] = job.buffer[0];
        sch_rd_size[l*MDT_SIZE_W+:MDT_SIZE_W] = job.size[MDT_SIZE_W-1:0];
        started_job[l] = job;
        lane_busy[l] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NL; l++) begin
        int count;
        count = hst_rd_count[l*MDT_CNT_W+:MDT_CNT_W];

        if (hst_rd_valid[l]) begin
          int   n;
          int   raw;
          int   expected;
          job_t job;
          if (!expect_active[l]) fail($sformatf("lane %0d bin outside a readout", l));
          job = expect_job[l];
          n   = 256 << job.size;
          if (expect_index[l] == 0 && (cycle - expect_start[l]) > FIRST_BIN_LIMIT)
            fail($sformatf("lane %0d first bin %0d cycles after start", l, cycle - expect_start[l]
                 ));
          raw = model[job.chan][job.buffer][expect_index[l]];
          expected = (raw > MDT_CNT_MAX) ? MDT_CNT_MAX : raw;
          if (count != expected)
            fail($sformatf(
                 "lane %0d chan %0d buf %0d bin %0d read %0d, expected %0d",
                 l,
                 job.chan,
                 job.buffer,
                 expect_index[l],
                 count,
                 expected
                 ));
          if (hst_sat_inc[l] != (expected == MDT_CNT_MAX))
            fail($sformatf(
                 "lane %0d bin %0d saturation pulse %0b", l, expect_index[l], hst_sat_inc[l]));
          if (hst_rd_last[l] != (expect_index[l] == n - 1))
            fail($sformatf("lane %0d last flag at bin %0d of %0d", l, expect_index[l], n));
          if (expected == MDT_CNT_MAX) sat_expected++;
          if (count != 0) nonzero_bins++;
          bins_read++;
          model[job.chan][job.buffer][expect_index[l]] = 0;
          expect_index[l]++;
          if (hst_rd_last[l]) begin
            expect_active[l] = 1'b0;
            readouts_done[l]++;
            if (!sch_rd_start[l]) lane_busy[l] = 1'b0;
          end
        end else if (expect_active[l]) begin
          if (expect_index[l] > 0) fail($sformatf("lane %0d gap in the bin stream", l));
          if ((cycle - expect_start[l]) > FIRST_BIN_LIMIT)
            fail($sformatf("lane %0d no bin within %0d cycles", l, FIRST_BIN_LIMIT));
        end

        if (hst_sat_inc[l]) sat_seen++;
        if (hst_rd_done[l]) begin
          done_pulses[l]++;
          if (done_pulses[l] != readouts_done[l])
            fail($sformatf("lane %0d done pulse without a finished readout", l));
        end

        if (sch_rd_start[l]) begin
          expect_job[l] = started_job[l];
          expect_active[l] = 1'b1;
          expect_index[l] = 0;
          expect_start[l] = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic clear_bench();
    for (int c = 0; c < NC; c++) begin
      for (int b = 0; b < 2; b++) begin
        for (int bin = 0; bin < MAX_BINS; bin++) model[c][b][bin] = 0;
      end
      gen_quota[c] = -1;
      gen_count[c] = 0;
      tokens[c] = 4;
      refill[c] = $urandom % 4;
      bursting[c] = 1'b0;
    end
    for (int l = 0; l < NL; l++) begin
      lane_queue[l].delete();
      lane_busy[l] = 1'b0;
      expect_active[l] = 1'b0;
      expect_index[l] = 0;
      readouts_done[l] = 0;
      done_pulses[l] = 0;
    end
  endtask

  // Reset applied at a falling edge, released just after a rising edge
  task automatic apply_reset(input int hold_cycles);
    @(negedge clk);
    rst_n  = 1'b0;
    gen_on = 1'b0;
    clear_bench();
    repeat (hold_cycles) @(negedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic check_sweep();
    int busy_cycles = 0;
    if (!hst_sweep_busy) fail("sweep not busy after reset");
    while (hst_sweep_busy) begin
      if (hst_tdc_pop != '0) fail("pop during the sweep");
      @(posedge clk);
      #1;
      busy_cycles++;
    end
    // The unit's reset stage releases one edge after rst_n, so the sweep of
    // SWEEP_CYCLES starts one cycle later than the bench's release
    if (busy_cycles != SWEEP_CYCLES + 1)
      fail($sformatf("sweep busy for %0d cycles, expected %0d", busy_cycles, SWEEP_CYCLES + 1));
    $display("sweep busy %0d cycles after reset release", busy_cycles);
  endtask

  task automatic wait_drained(input bit tag);
    longint limit;
    limit = cycle + 200;
    while (!hst_drained[tag]) begin
      @(posedge clk);
      #1;
      if (cycle > limit) fail($sformatf("buffer %0d never drained", tag));
    end
  endtask

  task automatic acquire(input bit tag, input int size, input pattern_t pattern, input rate_t rate,
                         input int cycles);
    @(negedge clk);
    gen_tag = tag;
    gen_bins = 256 << size;
    gen_pattern = pattern;
    gen_rate = rate;
    gen_one_bin = $urandom % gen_bins;
    gen_word = $urandom % (gen_bins / 2);
    gen_on = 1'b1;
    repeat (cycles) @(negedge clk);
    gen_on = 1'b0;
    @(posedge clk);
    #1;
    wait_drained(tag);
  endtask

  task automatic readout(input bit tag, input int size);
    for (int c = 0; c < NC; c++) begin
      job_t job;
      job.chan   = c;
      job.buffer = tag;
      job.size   = size;
      lane_queue[c%NL].push_back(job);
    end
    for (int l = 0; l < NL; l++) begin
      while (lane_queue[l].size() > 0 || lane_busy[l]) begin
        @(posedge clk);
        #1;
      end
    end
  endtask

  // Acquire each frame while the previous one is read out
  task automatic run_frames(input int frames, input int size, input pattern_t pattern,
                            input rate_t rate, input int cycles);
    bit tag = 1'b0;
    acquire(tag, size, pattern, rate, cycles);
    for (int f = 1; f < frames; f++) begin
      fork
        readout(tag, size);
        acquire(!tag, size, pattern, rate, cycles);
      join
      tag = !tag;
    end
    readout(tag, size);
  endtask

  task automatic expect_no_drops(input string what);
    if (total_drops() != 0) fail($sformatf("%0d events dropped during %s", total_drops(), what));
  endtask

  function automatic int model_nonzero(input int size);
    int sum = 0;
    for (int c = 0; c < NC; c++) begin
      for (int b = 0; b < 2; b++) begin
        for (int bin = 0; bin < (256 << size); bin++) begin
          if (model[c][b][bin] != 0) sum++;
        end
      end
    end
    return sum;
  endfunction

  // Read both buffers of every channel. Only bins the model holds may be set.
  task automatic read_everything(input int size);
    longint nonzero_before = nonzero_bins;
    int expected_nonzero = model_nonzero(size);
    readout(1'b0, size);
    readout(1'b1, size);
    if (nonzero_bins - nonzero_before != expected_nonzero)
      fail($sformatf(
           "%0d nonzero bins read, model holds %0d", nonzero_bins - nonzero_before, expected_nonzero
           ));
  endtask

  // ==========================================================================
  // Test cases
  // ==========================================================================
  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    sch_rd_start = '0;
    sch_rd_chan = '0;
    sch_rd_buf = '0;
    sch_rd_size = '0;
    gen_push = '0;
    for (int c = 0; c < NC; c++) gen_data[c] = '0;
    clear_bench();
    apply_reset(4);
    check_sweep();

    case (test_name)
      // Bank contents start random and must read zero after the sweep
      "sweep": begin
        read_everything(TOP_SIZE);
        if (hst_drained != 2'b11) fail("not drained when idle");
      end

      "one_bin": begin
        run_frames(3, TOP_SIZE, PAT_ONE, RATE_BURST, 4000);
        run_frames(3, MDT_SIZE_512, PAT_ONE, RATE_BUCKET, 4000);
        expect_no_drops("one-bin traffic");
      end

      "bin0": begin
        run_frames(3, TOP_SIZE, PAT_BIN0, RATE_BURST, 4000);
        run_frames(2, MDT_SIZE_256, PAT_BIN0, RATE_BUCKET, 4000);
        expect_no_drops("bin 0 traffic");
      end

      "last_bin": begin
        run_frames(3, TOP_SIZE, PAT_LAST, RATE_BURST, 4000);
        run_frames(2, TOP_SIZE - 1, PAT_LAST, RATE_BUCKET, 4000);
        run_frames(2, MDT_SIZE_256, PAT_LAST, RATE_BURST, 4000);
        expect_no_drops("last-bin traffic");
      end

      "alt_words": begin
        run_frames(3, TOP_SIZE, PAT_ALT, RATE_BURST, 4000);
        run_frames(3, MDT_SIZE_512, PAT_ALT, RATE_BUCKET, 4000);
        expect_no_drops("alternating-word traffic");
      end

      "random": begin
        run_frames(3, TOP_SIZE, PAT_RANDOM, RATE_BURST, 4000);
        for (int f = 0; f < 4; f++) begin
          run_frames(2, $urandom % (TOP_SIZE + 1), PAT_RANDOM, RATE_BUCKET, 1000 + $urandom % 4000);
        end
        expect_no_drops("random traffic");
      end

      // Every channel pushes every cycle, so the FIFOs overflow
      "fifo_full": begin
        run_frames(2, TOP_SIZE, PAT_RANDOM, RATE_FULL, 3000);
        if (total_drops() == 0) fail("overload produced no drop");
        $display("events dropped by full FIFOs: %0d", total_drops());
        $display("pops per cycle with a waiting event: %0.3f",
                 real'(backlog_pops) / backlog_cycles);
        if (2 * backlog_pops < backlog_cycles) fail("engines retire below one word per two cycles");
      end

      "saturate": begin
        gen_polite = 1'b1;
        for (int c = 0; c < NC; c++) gen_quota[c] = SAT_QUOTA[c];
        acquire(1'b0, TOP_SIZE, PAT_PAIR, RATE_FULL, 20000);
        for (int c = 0; c < NC; c++) begin
          if (gen_quota[c] != 0) fail($sformatf("channel %0d quota not reached", c));
        end
        readout(1'b0, TOP_SIZE);
        if (sat_seen != sat_expected) fail("saturation pulse count");
        if (sat_expected == 0) fail("no saturated bin");
        $display("saturated bins read: %0d", sat_seen);
        read_everything(TOP_SIZE);
      end

      // Every size, then a second readout that must find the clear
      "sizes": begin
        for (int size = 0; size <= TOP_SIZE; size++) begin
          longint nonzero_before;
          acquire(size % 2, size, PAT_RANDOM, RATE_BUCKET, 3000);
          nonzero_before = nonzero_bins;
          readout(size % 2, size);
          if (nonzero_bins == nonzero_before) fail($sformatf("size %0d read no count", size));
          nonzero_before = nonzero_bins;
          readout(size % 2, size);
          if (nonzero_bins != nonzero_before) fail($sformatf("size %0d bins not cleared", size));
        end
        expect_no_drops("size traffic");
        read_everything(TOP_SIZE);
      end

      // Reset hits traffic, merges and a readout in flight
      "reset_mid": begin
        acquire(1'b0, TOP_SIZE, PAT_RANDOM, RATE_BUCKET, 3000);
        fork
          readout(1'b0, TOP_SIZE);
          begin
            @(negedge clk);
            gen_tag = 1'b1;
            gen_pattern = PAT_ALT;
            gen_rate = RATE_BURST;
            gen_on = 1'b1;
            repeat (3000 + $urandom % 2000) @(negedge clk);
          end
        join_any
        disable fork;
        apply_reset(3);

        // A second reset lands inside the sweep, which starts over
        repeat (100 + $urandom % 800) @(posedge clk);
        apply_reset(2);

        // An event in the first cycle after reset waits for the sweep
        inject_chan = $urandom % NC;
        inject_data = {1'b1, 11'd5};
        inject = 1'b1;
        check_sweep();
        wait_drained(1'b1);
        if (model_nonzero(MDT_SIZE_256) != 1)
          fail("event in the first cycle after reset not taken");
        read_everything(MDT_SIZE_256);
        read_everything(TOP_SIZE);
        run_frames(2, TOP_SIZE, PAT_RANDOM, RATE_BURST, 4000);
        expect_no_drops("traffic after reset");
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (bins_read == 0) fail("no bin was read");
    $display("bins read %0d, nonzero %0d, events accepted %0d, dropped %0d", bins_read,
             nonzero_bins, accepted, total_drops());
    $display("worst FIFO occupancy %0d of %0d", worst_fifo, FIFO_DEPTH);
    $display("TEST PASSED");
    $finish;
  end

endmodule
