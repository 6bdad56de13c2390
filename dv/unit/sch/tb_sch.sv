// ============================================================================
// tb_sch.sv : scheduler unit testbench with acquisition and lane models
// ============================================================================

module tb_sch;

  `include "mdt_defs.vh"

  localparam int NC = 16;
  localparam int NL = 2;
  localparam int SWEEP_CYCLES = MDT_SWEEP_WORDS;
  localparam int PK_LATENCY = 12;
  localparam int RECORD_SLACK = 8;
  localparam int ADMIT_SLACK = 10;
  localparam int PREP_SLACK = 4;
  localparam int DATA_GAP_MAX = 4;
  localparam int SCAN_CYCLES = 259;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // An edge on the asynchronous reset before the first clock edge, so the
  // unit's reset stage leaves its random start value at once
  initial #1 rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 3_000_000;
  string test_name;

  always #5 clk = ~clk;

  // Reset sweep of the histogram banks
  int   sweep_left;
  logic hst_sweep_busy;
  assign hst_sweep_busy = (sweep_left != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_left <= SWEEP_CYCLES;
    else if (sweep_left != 0) sweep_left <= sweep_left - 1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired after %0d cycles", cycle));
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED");
  endtask

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic [MDT_CFG_W-1:0] reg_cfg;
  logic reg_cfg_lock;
  logic reg_run;
  logic reg_stop;
  logic reg_tpl_load;
  logic reg_tpl_valid;
  logic [MDT_TPL_W-1:0] reg_tpl_rd_data;
  logic [1:0] hst_drained;
  logic [NL-1:0] hst_rd_valid;
  logic [NL*MDT_CNT_W-1:0] hst_rd_count;
  logic [NL-1:0] hst_rd_last;
  logic [NL-1:0] hst_rd_done;
  logic [NL-1:0] hst_sat_inc;
  logic seq_frame_start;
  logic seq_shots_done;
  logic seq_shot_timeout;
  logic [MDT_STALL_W-1:0] seq_stall_cycles;
  logic tdc_frame_closed;
  logic [15:0] tdc_frame_drops;
  logic [2*NC*MDT_CNT_W-1:0] tdc_early;
  logic [2*NC*MDT_ACC_W-1:0] tdc_accepted;
  logic reg_tpl_scan;
  logic [MDT_TMAX_W-1:0] reg_tpl_tmax;
  logic [MDT_TSUM_W-1:0] reg_tpl_tsum;
  logic [NL-1:0] pk_rec_valid;
  logic [NL-1:0] pk_rec_last;

  wire [MDT_SNAP_W-1:0] sch_acq_snap;
  wire [2*MDT_SNAP_W-1:0] sch_snap;
  wire sch_seq_pending;
  wire sch_seq_admit;
  wire sch_seq_buf;
  wire [NL-1:0] sch_rd_start;
  wire [NL-1:0] sch_rd_buf;
  wire [NL*MDT_CHAN_W-1:0] sch_rd_chan;
  wire [NL*MDT_SIZE_W-1:0] sch_rd_size;
  wire sch_tpl_rd_en;
  wire [MDT_TPL_AW-1:0] sch_tpl_rd_addr;
  wire sch_tpl_job;
  wire [NL-1:0] sch_lane_valid;
  wire [NL*MDT_PIL_W-1:0] sch_lane_data;
  wire [NL*MDT_SB_W-1:0] sch_lane_sb;
  wire [NL*MDT_CNT_W-1:0] sch_lane_early;
  wire [NL*MDT_JINFO_W-1:0] sch_lane_info;
  wire sch_wr_frame_valid;
  wire [MDT_REC_W-1:0] sch_wr_frame;
  wire sch_running;
  wire sch_busy;
  wire [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
  wire sch_no_template;

  mdt_sch #(
      .NUM_CHANNELS(NC),
      .NUM_LANES   (NL),
      .MAX_BINS    (2048)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_cfg           (reg_cfg),
      .reg_cfg_lock      (reg_cfg_lock),
      .reg_run           (reg_run),
      .reg_stop          (reg_stop),
      .reg_tpl_load      (reg_tpl_load),
      .reg_tpl_valid     (reg_tpl_valid),
      .reg_tpl_rd_data   (reg_tpl_rd_data),
      .hst_sweep_busy    (hst_sweep_busy),
      .hst_drained       (hst_drained),
      .hst_rd_valid      (hst_rd_valid),
      .hst_rd_count      (hst_rd_count),
      .hst_rd_last       (hst_rd_last),
      .hst_rd_done       (hst_rd_done),
      .hst_sat_inc       (hst_sat_inc),
      .seq_frame_start   (seq_frame_start),
      .seq_shots_done    (seq_shots_done),
      .seq_shot_timeout  (seq_shot_timeout),
      .seq_stall_cycles  (seq_stall_cycles),
      .tdc_frame_closed  (tdc_frame_closed),
      .tdc_frame_drops   (tdc_frame_drops),
      .tdc_early         (tdc_early),
      .tdc_accepted      (tdc_accepted),
      .reg_tpl_scan      (reg_tpl_scan),
      .reg_tpl_tmax      (reg_tpl_tmax),
      .reg_tpl_tsum      (reg_tpl_tsum),
      .pk_rec_valid      (pk_rec_valid),
      .pk_rec_last       (pk_rec_last),
      .sch_acq_snap      (sch_acq_snap),
      .sch_snap          (sch_snap),
      .sch_seq_pending   (sch_seq_pending),
      .sch_seq_admit     (sch_seq_admit),
      .sch_seq_buf       (sch_seq_buf),
      .sch_rd_start      (sch_rd_start),
      .sch_rd_chan       (sch_rd_chan),
      .sch_rd_buf        (sch_rd_buf),
      .sch_rd_size       (sch_rd_size),
      .sch_tpl_rd_en     (sch_tpl_rd_en),
      .sch_tpl_rd_addr   (sch_tpl_rd_addr),
      .sch_tpl_job       (sch_tpl_job),
      .sch_lane_valid    (sch_lane_valid),
      .sch_lane_data     (sch_lane_data),
      .sch_lane_sb       (sch_lane_sb),
      .sch_lane_early    (sch_lane_early),
      .sch_lane_info     (sch_lane_info),
      .sch_wr_frame_valid(sch_wr_frame_valid),
      .sch_wr_frame      (sch_wr_frame),
      .sch_running       (sch_running),
      .sch_busy          (sch_busy),
      .sch_buf_state     (sch_buf_state),
      .sch_no_template   (sch_no_template)
  );

  // ==========================================================================
  // Settings helpers
  // ==========================================================================
  typedef logic [MDT_CFG_W-1:0] cfg_t;

  function automatic int size_bins(input logic [1:0] code);
    return 256 << code;
  endfunction

  function automatic logic [1:0] cfg_size(input cfg_t cfg);
    return cfg[MDT_CFG_SIZE_LSB+:2];
  endfunction
  function automatic logic [2:0] cfg_mode(input cfg_t cfg);
    return cfg[MDT_CFG_MODE_LSB+:3];
  endfunction
  function automatic int cfg_shots(input cfg_t cfg);
    return cfg[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
  endfunction
  function automatic int cfg_period(input cfg_t cfg);
    return cfg[MDT_CFG_PERIOD_LSB+:MDT_PERIOD_W];
  endfunction
  function automatic logic [15:0] cfg_chen(input cfg_t cfg);
    return cfg[MDT_CFG_CHEN_LSB+:16];
  endfunction
  function automatic logic [10:0] cfg_sfwd(input cfg_t cfg);
    return cfg[MDT_CFG_SFWD_LSB+:11];
  endfunction

  task automatic set_field(input int lsb, input int width, input longint unsigned value);
    for (int i = 0; i < width; i++) reg_cfg[lsb+i] = value[i];
  endtask

  task automatic set_size(input int num_bins);
    case (num_bins)
      256: set_field(MDT_CFG_SIZE_LSB, 2, 0);
      512: set_field(MDT_CFG_SIZE_LSB, 2, 1);
      1024: set_field(MDT_CFG_SIZE_LSB, 2, 2);
      default: set_field(MDT_CFG_SIZE_LSB, 2, 3);
    endcase
  endtask

  task automatic set_mode(input logic [2:0] mode);
    set_field(MDT_CFG_MODE_LSB, 3, mode);
  endtask
  task automatic set_shots(input int shots);
    set_field(MDT_CFG_SHOTS_LSB, MDT_SHOTS_W, shots);
  endtask
  task automatic set_period(input int period);
    set_field(MDT_CFG_PERIOD_LSB, MDT_PERIOD_W, period);
  endtask
  task automatic set_chen(input logic [15:0] chen);
    set_field(MDT_CFG_CHEN_LSB, 16, chen);
  endtask
  task automatic set_sfwd(input logic [10:0] sfwd);
    set_field(MDT_CFG_SFWD_LSB, 11, sfwd);
  endtask
  task automatic set_auto(input bit auto_scale);
    reg_cfg[MDT_CFG_AUTO] = auto_scale;
  endtask
  function automatic bit cfg_auto(input cfg_t cfg);
    return cfg[MDT_CFG_AUTO];
  endfunction
  task automatic set_coef(input int tap, input logic [11:0] coef);
    set_field(MDT_CFG_COEF_LSB + 12 * tap, 12, coef);
  endtask

  // ==========================================================================
  // Template buffers of the register block
  // ==========================================================================
  logic [15:0] tpl_mem[2][256];
  logic tpl_commit;
  logic [15:0] tpl_capture[256];
  int tpl_loads_refused;

  // Read data is valid only in the second cycle after the request, and
  // random in every other cycle
  logic tpl_rd_s1;
  logic [15:0] tpl_word_s1;

  always @(posedge clk) begin
    tpl_rd_s1 <= sch_tpl_rd_en;
    if (sch_tpl_rd_en) begin
      tpl_word_s1 <= tpl_mem[tpl_commit][sch_tpl_rd_addr];
      tpl_capture[sch_tpl_rd_addr] <= tpl_mem[tpl_commit][sch_tpl_rd_addr];
    end
    reg_tpl_rd_data <= tpl_rd_s1 ? tpl_word_s1 : 16'($urandom);
  end

  // Template job timing, counted from the start cycle (the one before
  // sch_tpl_job rises): 256 reads on consecutive cycles from the next one,
  // N joint lane samples on consecutive cycles from the fourth, and
  // sch_tpl_job high for 258 cycles, until the word of address 255 is in
  localparam int TPL_FIRST_SAMPLE = 4;
  localparam int TPL_JOB_CYCLES = 258;

  logic tpl_job_prev;
  bit tpl_timed;
  longint tpl_start;
  int tpl_reads;
  int tpl_samples;
  int tpl_jobs_timed = 0;
  int tpl_last_len;
  int tpl_last_span;

  always @(posedge clk) begin
    if (!rst_n) begin
      tpl_job_prev = 1'b0;
      tpl_timed    = 0;
    end else begin
      if (sch_tpl_job && !tpl_job_prev) begin
        tpl_timed   = 1;
        tpl_start   = cycle - 1;
        tpl_reads   = 0;
        tpl_samples = 0;
      end
      if (tpl_timed) begin
        if (sch_tpl_rd_en) begin
          if (cycle != tpl_start + 1 + tpl_reads || sch_tpl_rd_addr != 8'(tpl_reads))
            fail($sformatf(
                 "template read %0d at +%0d, address %0d",
                 tpl_reads,
                 cycle - tpl_start,
                 sch_tpl_rd_addr
                 ));
          tpl_reads++;
        end
        if (!sch_tpl_job && tpl_job_prev && cycle != tpl_start + 1 + TPL_JOB_CYCLES)
          fail(
              $sformatf(
              "sch_tpl_job high for %0d cycles, expected %0d", cycle - tpl_start - 1, TPL_JOB_CYCLES
              ));
        if (sch_lane_valid[0] && sch_lane_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL) begin
          if (cycle != tpl_start + TPL_FIRST_SAMPLE + tpl_samples)
            fail($sformatf(
                 "template sample %0d at +%0d, expected +%0d",
                 tpl_samples,
                 cycle - tpl_start,
                 TPL_FIRST_SAMPLE + tpl_samples
                 ));
          tpl_samples++;
          if (sch_lane_sb[MDT_SB_LAST]) begin
            if (tpl_reads != 256) fail($sformatf("%0d template reads in a job", tpl_reads));
            tpl_timed = 0;
            tpl_jobs_timed++;
            tpl_last_len  = tpl_samples;
            tpl_last_span = int'(cycle - tpl_start);
          end
        end
      end
      tpl_job_prev = sch_tpl_job;
    end
  end

  // Statistics scan of the register block: the flag is high from the cycle
  // of the load for SCAN_CYCLES, and TMAX and TSUM are garbage until it ends
  int tpl_scan_left;
  logic [15:0] tpl_tmax_m;
  logic [23:0] tpl_tsum_m;

  assign reg_tpl_scan = (tpl_scan_left != 0);

  always @(posedge clk) begin
    if (tpl_scan_left > 1) begin
      tpl_scan_left <= tpl_scan_left - 1;
      reg_tpl_tmax  <= 16'($urandom);
      reg_tpl_tsum  <= 24'($urandom);
    end else if (tpl_scan_left == 1) begin
      tpl_scan_left <= 0;
      reg_tpl_tmax  <= tpl_tmax_m;
      reg_tpl_tsum  <= tpl_tsum_m;
    end
  end

  // Stage a new template and commit it, refused while a job or the scan
  // reads the committed buffer
  task automatic load_template(input int seed, input int kind = 0);
    int s = seed;
    for (int i = 0; i < 256; i++) begin
      s = s * 1103515245 + 12345;
      case (kind)
        1: tpl_mem[~tpl_commit][i] = 16'h8000;
        2: tpl_mem[~tpl_commit][i] = 16'd0;
        default: tpl_mem[~tpl_commit][i] = s[30:15];
      endcase
    end
    @(negedge clk);
    if (sch_tpl_job || reg_tpl_scan) begin
      tpl_loads_refused++;
      return;
    end
    tpl_tmax_m = '0;
    tpl_tsum_m = '0;
    for (int i = 0; i < 256; i++) begin
      int v = int'($signed(tpl_mem[~tpl_commit][i]));
      if (v < 0) v = -v;
      if (v > int'(tpl_tmax_m)) tpl_tmax_m = 16'(v);
      tpl_tsum_m = tpl_tsum_m + 24'(v);
    end
    reg_tpl_load  = 1'b1;
    tpl_scan_left = SCAN_CYCLES;
    @(posedge clk);
    #1;
    reg_tpl_load  = 1'b0;
    tpl_commit    = ~tpl_commit;
    reg_tpl_valid = 1'b1;
  endtask

  // ==========================================================================
  // Histogram contents
  // ==========================================================================
  function automatic logic [11:0] hist_value(input int frame, input int chan, input int bin);
    logic [31:0] h;
    h = frame * 32'h9E37_79B1 ^ chan * 32'h85EB_CA77 ^ bin * 32'hC2B2_AE3D;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    if (h[31:26] == 6'd0) return 12'hFFF;
    return h[11:0];
  endfunction

  // ==========================================================================
  // Reference model state
  // ==========================================================================
  typedef struct {
    int kind;
    int frame;
    int buffer;
    int chan;
    int len;
  } job_t;

  typedef struct {
    int     frame;
    int     buffer;
    cfg_t   cfg;
    bit     notpl;
    bit     tpl;
    int     nch[NL];
    bit     started;
    bit     closed;
    bit     shots_done;
    bit     tmo;
    int     drops;
    int     stall;
    int     sat;
    int     chan_records[NL];
    int     reads_done;
    longint ready_since;
  } frame_t;

  frame_t frames[$];

  function automatic job_t make_job(input int kind, input int frame, input int buffer,
                                    input int chan, input int len);
    job_t job;
    job.kind = kind;
    job.frame = frame;
    job.buffer = buffer;
    job.chan = chan;
    job.len = len;
    return job;
  endfunction
  job_t expect_q[NL][$];
  int job_pos[NL];

  bit m_running;
  longint m_stop_cycle;
  bit m_run_wait;
  int m_state[2];
  bit m_have_snap;
  cfg_t m_last_cfg;
  int m_frame_no;
  bit m_stale;
  logic [1:0] m_tpl_size;
  bit m_tpl_auto;
  logic [10:0] m_tpl_sfwd;
  int m_pending_frame;
  longint m_pending_since;
  longint m_prep_ready_since;
  longint m_admit_ready_since;
  int m_next_buf;
  bit m_prev_have_snap;
  cfg_t m_prev_cfg;
  int m_tpl_queued;
  int m_tpl_started;
  logic m_tpl_job_d;
  logic m_seq_buf_d;
  bit m_cancelled;
  int m_cancel_frame;
  int m_cancel_check;
  int m_cancel_buf;
  int count_cancels;
  int count_tpl_kept;
  int count_tpl_withdrawn;

  cfg_t cfg_d;
  logic lock_d;
  logic tpl_valid_d;
  logic load_d;
  logic [2*MDT_SNAP_W-1:0] snap_d;

  int count_records;
  int count_tpl_jobs;
  int count_notpl;
  int count_no_template;
  int count_flush[NL];
  int count_data_jobs[NL];
  int count_info_data;
  int count_info_tpl;
  int count_info_flush;
  int count_info_big;
  int count_stalled_frames;
  int count_admit_checks;
  int count_tmo_frames;
  int max_data_gap;

  // ==========================================================================
  // Sequencer, TDC and drain models
  // ==========================================================================
  bit seq_acq;
  int seq_buf_m;
  int seq_shots_left;
  int seq_period;
  longint seq_last_fire;
  bit seq_fired_since_run;
  int seq_stall_count;
  longint seq_close_at;
  longint seq_done_at;
  int close_delay_max = 60;
  int done_delay_max = 200;
  int drain_delay_max = 40;
  int timeout_per_mille = 0;
  longint drain_at[2];
  logic [MDT_CNT_W-1:0] early_m[2][NC];
  logic [MDT_ACC_W-1:0] accepted_m[2][NC];

  always_comb begin
    for (int b = 0; b < 2; b++)
    for (int c = 0; c < NC; c++) begin
      tdc_early[(b*NC+c)*MDT_CNT_W+:MDT_CNT_W] = early_m[b][c];
      tdc_accepted[(b*NC+c)*MDT_ACC_W+:MDT_ACC_W] = accepted_m[b][c];
    end
  end

  // Accepted counts of a closed frame, the saturated value among them
  function automatic logic [MDT_ACC_W-1:0] pick_accepted();
    case ($urandom_range(
        0, 7
    ))
      0: return {MDT_ACC_W{1'b1}};
      1: return '0;
      2: return MDT_ACC_W'($urandom_range(0, 4095));
      default: return MDT_ACC_W'($urandom);
    endcase
  endfunction

  task automatic models_reset();
    seq_frame_start = 0;
    seq_shots_done = 0;
    seq_shot_timeout = 0;
    seq_stall_cycles = 0;
    tdc_frame_closed = 0;
    tdc_frame_drops = 0;
    hst_drained = 2'b11;
    seq_acq = 0;
    seq_shots_left = 0;
    seq_fired_since_run = 0;
    seq_stall_count = 0;
    seq_close_at = -1;
    seq_done_at = -1;
    drain_at[0] = -1;
    drain_at[1] = -1;
    for (int b = 0; b < 2; b++)
      for (int c = 0; c < NC; c++) begin
        early_m[b][c] = 0;
        accepted_m[b][c] = 0;
      end
    frames.delete();
    for (int l = 0; l < NL; l++) begin
      expect_q[l].delete();
      job_pos[l] = 0;
    end
    m_running = 0;
    m_run_wait = 0;
    m_stop_cycle = -10;
    m_state[0] = MDT_BUF_FREE;
    m_state[1] = MDT_BUF_FREE;
    m_have_snap = 0;
    m_frame_no = 0;
    m_stale = 1;
    m_tpl_size = 0;
    m_tpl_auto = 0;
    m_tpl_sfwd = 0;
    m_pending_frame = -1;
    m_prep_ready_since = -1;
    m_admit_ready_since = -1;
    m_next_buf = 0;
    m_prev_have_snap = 0;
    m_tpl_queued = 0;
    m_tpl_started = 0;
    m_tpl_job_d = 0;
    m_seq_buf_d = 1;
    m_cancelled = 0;
    m_cancel_frame = -1;
    m_cancel_check = -1;
    reg_tpl_valid = 0;
  endtask

  function automatic int find_frame(input int frame_no);
    foreach (frames[i]) if (frames[i].frame == frame_no) return i;
    return -1;
  endfunction

  function automatic int frame_on_buffer(input int buffer);
    for (int i = frames.size() - 1; i >= 0; i--) if (frames[i].buffer == buffer) return i;
    return -1;
  endfunction

  // Sequencer: fires a prepared frame when admitted, then its shots
  always @(posedge clk) begin
    if (rst_n) begin
      seq_frame_start  <= 1'b0;
      seq_shots_done   <= 1'b0;
      seq_shot_timeout <= 1'b0;
      tdc_frame_closed <= 1'b0;

      if (reg_run && !sch_running) seq_fired_since_run <= 1'b0;

      if (!seq_acq && sch_seq_pending && !seq_frame_start &&
          (!seq_fired_since_run || (cycle - seq_last_fire >= seq_period))) begin
        if (sch_seq_admit) begin
          int f;
          seq_frame_start     <= 1'b1;
          seq_acq             <= 1'b1;
          seq_buf_m           <= sch_seq_buf;
          seq_period          <= cfg_period(sch_acq_snap[MDT_CFG_W-1:0]);
          seq_shots_left      <= cfg_shots(sch_acq_snap[MDT_CFG_W-1:0]) - 1;
          seq_last_fire       <= cycle;
          seq_fired_since_run <= 1'b1;
          seq_stall_cycles    <= (seq_stall_count > 65535) ? 16'hFFFF : seq_stall_count[15:0];
          if (seq_stall_count > 0) count_stalled_frames++;
          seq_stall_count <= 0;
          for (int c = 0; c < NC; c++) begin
            early_m[sch_seq_buf][c] <= '0;
            accepted_m[sch_seq_buf][c] <= '0;
          end
          drain_at[sch_seq_buf] <= -1;
          hst_drained[sch_seq_buf] <= 1'b0;
          if (cfg_shots(sch_acq_snap[MDT_CFG_W-1:0]) == 1) begin
            seq_close_at <= cycle + 1 + $urandom_range(0, close_delay_max);
            seq_done_at  <= cycle + 1 + $urandom_range(0, done_delay_max);
          end
          f = find_frame(sch_acq_snap[MDT_SNAP_FRAME_LSB+:16]);
          if (f < 0) fail("started frame unknown to the model");
          else begin
            frames[f].started = 1;
            frames[f].stall   = (seq_stall_count > 65535) ? 65535 : seq_stall_count;
          end
        end else begin
          seq_stall_count <= seq_stall_count + 1;
        end
      end

      if (seq_acq && seq_shots_left > 0 && (cycle - seq_last_fire >= seq_period)) begin
        seq_shots_left <= seq_shots_left - 1;
        seq_last_fire  <= cycle;
        if (seq_shots_left == 1) begin
          seq_close_at <= cycle + 1 + $urandom_range(0, close_delay_max);
          seq_done_at  <= cycle + 1 + $urandom_range(0, done_delay_max);
        end
      end

      if (seq_acq && timeout_per_mille > 0 && ($urandom_range(0, 999) < timeout_per_mille)) begin
        int f;
        f = frame_on_buffer(seq_buf_m);
        seq_shot_timeout <= 1'b1;
        if (f >= 0) frames[f].tmo = 1;
      end

      if (cycle == seq_close_at) begin
        int f;
        logic [15:0] drops;
        f = frame_on_buffer(seq_buf_m);
        drops = 16'($urandom());
        tdc_frame_closed <= 1'b1;
        tdc_frame_drops <= drops;
        drain_at[seq_buf_m] <= cycle + $urandom_range(0, drain_delay_max);
        if (f >= 0) begin
          frames[f].drops  = drops;
          frames[f].closed = 1;
          for (int c = 0; c < NC; c++) begin
            early_m[seq_buf_m][c] <= cfg_chen(frames[f].cfg) [c] ? 12'($urandom()) : 12'd0;
            accepted_m[seq_buf_m][c] <= cfg_chen(frames[f].cfg) [c] ? pick_accepted() : '0;
          end
        end
      end

      if (cycle == seq_done_at) begin
        int f;
        f = frame_on_buffer(seq_buf_m);
        seq_shots_done <= 1'b1;
        seq_acq        <= 1'b0;
        if (f >= 0) frames[f].shots_done = 1;
      end

      for (int b = 0; b < 2; b++)
      if (drain_at[b] >= 0 && cycle >= drain_at[b]) begin
        hst_drained[b] <= 1'b1;
        drain_at[b]    <= -1;
      end
    end
  end

  // ==========================================================================
  // Histogram readout model
  // ==========================================================================
  int rd_mode[NL];
  int rd_wait[NL];
  int rd_index[NL];
  int rd_len[NL];
  int rd_chan_m[NL];
  int rd_buf_m[NL];
  int rd_frame_m[NL];
  int rd_done_delay_max = 2;

  typedef struct {
    longint due;
    int     buffer;
  } clear_t;
  clear_t clear_q[NL][$];
  bit clear_now[NL];

  task automatic emit_bin(input int l);
    logic [11:0] value = hist_value(rd_frame_m[l], rd_chan_m[l], rd_index[l]);
    hst_rd_valid[l] <= 1'b1;
    hst_rd_count[l*MDT_CNT_W+:MDT_CNT_W] <= value;
    hst_rd_last[l] <= (rd_index[l] == rd_len[l] - 1);
    hst_sat_inc[l] <= (value == 12'hFFF);
    if (rd_index[l] == rd_len[l] - 1) begin
      clear_t clr;
      int f;
      // The clear may come with the last bin, as the bank readout gives it
      if (clear_q[l].size() == 0 && !clear_now[l] && $urandom_range(0, 1) == 0) begin
        f = frame_on_buffer(rd_buf_m[l]);
        hst_rd_done[l] <= 1'b1;
        if (f >= 0) frames[f].reads_done++;
      end else begin
        clr.due = cycle + 1 + $urandom_range(0, rd_done_delay_max);
        clr.buffer = rd_buf_m[l];
        if (clear_q[l].size() > 0 && clear_q[l][$].due >= clr.due) clr.due = clear_q[l][$].due + 1;
        clear_q[l].push_back(clr);
      end
      rd_mode[l] <= 0;
    end else begin
      rd_mode[l] <= 2;
    end
    rd_index[l] <= rd_index[l] + 1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NL; l++) begin
        hst_rd_valid[l] <= 1'b0;
        hst_rd_last[l]  <= 1'b0;
        hst_sat_inc[l]  <= 1'b0;
        hst_rd_done[l]  <= 1'b0;
        clear_now[l] = 1'b0;
        if (clear_q[l].size() > 0 && clear_q[l][0].due <= cycle) begin
          clear_t clr;
          int f;
          clear_now[l] = 1'b1;
          clr = clear_q[l].pop_front();
          f = frame_on_buffer(clr.buffer);
          hst_rd_done[l] <= 1'b1;
          if (f >= 0) frames[f].reads_done++;
        end
        if (rd_mode[l] == 2) emit_bin(l);
        else if (rd_mode[l] == 1) begin
          if (rd_wait[l] == 0) emit_bin(l);
          else rd_wait[l] <= rd_wait[l] - 1;
        end
        if (sch_rd_start[l]) begin
          int delay;
          int b;
          int c;
          delay = $urandom_range(1, 4);
          b = sch_rd_buf[l];
          c = sch_rd_chan[l*MDT_CHAN_W+:MDT_CHAN_W];
          if (rd_mode[l] != 0)
            fail($sformatf("lane %0d: readout started before the previous one ended", l));
          if (sch_rd_start[1-l] && sch_rd_chan[(1-l)*MDT_CHAN_W+:MDT_CHAN_W] == c && sch_rd_buf[1-l] == b)
            fail("both lanes read the same channel");
          if (m_state[b] != MDT_BUF_PROC)
            fail($sformatf("lane %0d reads buffer %0d in state %0d", l, b, m_state[b]));
          rd_chan_m[l]  <= c;
          rd_buf_m[l]   <= b;
          rd_frame_m[l] <= sch_snap[b*MDT_SNAP_W+MDT_SNAP_FRAME_LSB+:16];
          rd_len[l]     <= size_bins(sch_rd_size[l*MDT_SIZE_W+:MDT_SIZE_W]);
          rd_index[l]   <= 0;
          if (size_bins(
                  sch_rd_size[l*MDT_SIZE_W+:MDT_SIZE_W]
              ) != size_bins(
                  cfg_size(sch_snap[b*MDT_SNAP_W+:MDT_CFG_W])
              ))
            fail("readout size differs from the frame's size");
          rd_mode[l] <= 1;
          rd_wait[l] <= delay - 1;
        end
      end
    end
  end

  // ==========================================================================
  // Lane back end: records a fixed number of samples after each channel
  // ==========================================================================
  typedef struct {
    longint end_sample;
    int     depth;
    int     frame;
    int     records;
  } chan_done_t;

  typedef struct {
    longint due;
    int     frame;
    bit     last;
  } rec_t;

  chan_done_t pk_wait[NL][$];
  rec_t pk_out[NL][$];
  longint lane_samples[NL];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NL; l++) begin
        logic [9:0] sb;
        sb = sch_lane_sb[l*MDT_SB_W+:MDT_SB_W];
        pk_rec_valid[l] <= 1'b0;
        pk_rec_last[l]  <= 1'b0;
        if (sch_lane_valid[l]) begin
          lane_samples[l] = lane_samples[l] + 1;
          if (sb[MDT_SB_LAST] && sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_DATA) begin
            chan_done_t d;
            int f;
            f            = frame_on_buffer(sb[MDT_SB_SNAP]);
            d.end_sample = lane_samples[l];
            d.depth      = 2 * (size_bins(cfg_size(frames[f].cfg)) - 1) + 16;
            d.frame      = frames[f].frame;
            d.records    = $urandom_range(1, 4);
            pk_wait[l].push_back(d);
          end
        end
        while (pk_wait[l].size() > 0 && lane_samples[l] - pk_wait[l][0].end_sample >= pk_wait[l][0].depth) begin
          chan_done_t d;
          d = pk_wait[l].pop_front();
          for (int r = 0; r < d.records; r++) begin
            rec_t rec;
            rec.due   = cycle + PK_LATENCY;
            rec.frame = d.frame;
            rec.last  = (r == d.records - 1);
            pk_out[l].push_back(rec);
          end
        end
        if (pk_out[l].size() > 0 && pk_out[l][0].due <= cycle) begin
          rec_t rec;
          int   f;
          rec = pk_out[l].pop_front();
          f   = find_frame(rec.frame);
          pk_rec_valid[l] <= 1'b1;
          pk_rec_last[l]  <= rec.last;
          if (rec.last && f >= 0) frames[f].chan_records[l]++;
        end
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  function automatic int lane_count(input logic [15:0] chen, input int lane);
    int rank = 0;
    int count = 0;
    for (int c = 0; c < NC; c++)
    if (chen[c]) begin
      if (rank % NL == lane) count++;
      rank++;
    end
    return count;
  endfunction

  function automatic int frame_sat(input int frame, input cfg_t cfg);
    int total = 0;
    for (int c = 0; c < NC; c++)
    if (cfg_chen(cfg) [c])
      for (int i = 0; i < size_bins(cfg_size(cfg)); i++)
      if (hist_value(frame, c, i) == 12'hFFF) total++;
    return (total > 65535) ? 65535 : total;
  endfunction

  // Feed cycles still owed by a lane, not counting the given frame's own channels
  function automatic longint backlog_of(input int l, input int skip_frame);
    longint total = 0;
    foreach (expect_q[l][j]) begin
      if (!(expect_q[l][j].frame == skip_frame && expect_q[l][j].kind != MDT_JOB_TPL)) begin
        total += expect_q[l][j].len;
      end
    end
    return total - job_pos[l];
  endfunction

  task automatic drop_jobs(input int frame_no, input bit keep_tpl);
    for (int l = 0; l < NL; l++) begin
      job_t kept[$];
      foreach (expect_q[l][j])
      if (expect_q[l][j].frame != frame_no || (keep_tpl && expect_q[l][j].kind == MDT_JOB_TPL))
        kept.push_back(expect_q[l][j]);
      expect_q[l] = kept;
    end
  endtask

  task automatic cancel_frame();
    int f = find_frame(m_pending_frame);
    if (f < 0) fail("cancelled frame not in the model");
    count_cancels++;
    m_frame_no = (m_frame_no - 1) & 16'hFFFF;
    m_next_buf = frames[f].buffer;
    m_have_snap = m_prev_have_snap;
    m_last_cfg = m_prev_cfg;
    m_cancelled = 1;
    m_cancel_buf = frames[f].buffer;
    drop_jobs(m_pending_frame, 1);
    if (frames[f].tpl) begin
      m_cancel_frame = m_pending_frame;
      m_cancel_check = f;
    end
    frames.delete(f);
    m_pending_frame = -1;
  endtask

  // The frame's template job is the newest one, so it has started when
  // every queued job has
  task automatic cancel_template(input int unused);
    int frame_no = m_cancel_frame;
    int n = -1;
    foreach (expect_q[0][j]) if (expect_q[0][j].frame == frame_no) n = expect_q[0][j].len;
    if (n < 0) fail("template job of the cancelled frame not in the model");
    if (m_tpl_started >= m_tpl_queued) begin
      count_tpl_kept++;
      for (int l = 0; l < NL; l++)
        expect_q[l].push_back(make_job(MDT_JOB_FLUSH, frame_no, m_cancel_buf, 0, 2 * (n - 1) + 16));
    end else begin
      count_tpl_withdrawn++;
      m_tpl_queued--;
      m_stale = 1;
      drop_jobs(frame_no, 0);
    end
  endtask

  task automatic prepare_frame(input int b);
    frame_t fr;
    cfg_t sel;
    bit coded;
    logic [MDT_SNAP_W-1:0] slot = sch_snap[b*MDT_SNAP_W+:MDT_SNAP_W];
    logic [MDT_SNAP_W-1:0] expect_slot;
    int n;

    // No preparation in the cycle of a STOP. A preparation of the cycle
    // before shows together with the STOP, before the model stops.
    if (!m_running) fail("frame prepared while not running");
    if (m_state[b] != MDT_BUF_FREE)
      fail($sformatf("frame prepared on buffer %0d in state %0d", b, m_state[b]));
    if (!(m_state[1-b] == MDT_BUF_FREE || m_state[1-b] == MDT_BUF_READY || m_state[1-b] == MDT_BUF_PROC))
      fail("frame prepared before the previous frame was READY");
    if (m_pending_frame >= 0) fail("frame prepared while another one is pending");
    if (b != m_next_buf) fail("buffers do not alternate");

    sel = (lock_d && m_have_snap) ? m_last_cfg : cfg_d;
    coded = cfg_mode(sel) [MDT_MODE_CODED];
    fr.frame = m_frame_no;
    fr.buffer = b;
    fr.cfg = sel;
    fr.notpl = coded && !tpl_valid_d;
    fr.tpl = coded && tpl_valid_d &&
        (m_stale || cfg_size(sel) != m_tpl_size || cfg_auto(sel) != m_tpl_auto ||
         (!cfg_auto(sel) && cfg_sfwd(sel) != m_tpl_sfwd));
    expect_slot = {16'(m_frame_no), fr.notpl, sel};
    if (slot !== expect_slot)
      fail($sformatf("snapshot of frame %0d differs from the model", m_frame_no));
    if (fr.tpl) begin
      m_tpl_size = cfg_size(sel);
      m_tpl_auto = cfg_auto(sel);
      m_tpl_sfwd = cfg_sfwd(sel);
      if (!load_d) m_stale = 0;
    end
    fr.started = 0;
    fr.closed = 0;
    fr.shots_done = 0;
    fr.tmo = 0;
    fr.drops = 0;
    fr.stall = 0;
    fr.sat = frame_sat(m_frame_no, sel);
    fr.reads_done = 0;
    fr.ready_since = -1;
    for (int l = 0; l < NL; l++) begin
      fr.nch[l] = lane_count(cfg_chen(sel), l);
      fr.chan_records[l] = 0;
    end
    frames.push_back(fr);

    n = size_bins(cfg_size(sel));
    for (int l = 0; l < NL; l++) begin
      int rank = 0;
      if (fr.tpl) expect_q[l].push_back(make_job(MDT_JOB_TPL, m_frame_no, b, 0, n));
      for (int c = 0; c < NC; c++)
      if (cfg_chen(sel) [c]) begin
        if (rank % NL == l) expect_q[l].push_back(make_job(MDT_JOB_DATA, m_frame_no, b, c, n));
        rank++;
      end
      if (fr.nch[l] > 0 || fr.tpl)
        expect_q[l].push_back(make_job(MDT_JOB_FLUSH, m_frame_no, b, 0, 2 * (n - 1) + 16));
    end

    if (fr.notpl) count_notpl++;
    if (fr.tpl) m_tpl_queued++;
    m_prev_have_snap = m_have_snap;
    m_prev_cfg = m_last_cfg;
    m_last_cfg = sel;
    m_have_snap = 1;
    m_frame_no = (m_frame_no + 1) & 16'hFFFF;
    m_pending_frame = fr.frame;
    m_pending_since = cycle;
    m_next_buf = 1 - b;
  endtask

  task automatic check_sample(input int l);
    logic [9:0] sb = sch_lane_sb[l*MDT_SB_W+:MDT_SB_W];
    logic [15:0] data = sch_lane_data[l*MDT_PIL_W+:MDT_PIL_W];
    logic [15:0] expect_data;
    job_t job;
    int idx;
    if (expect_q[l].size() == 0) fail($sformatf("lane %0d: sample with no job expected", l));
    job = expect_q[l][0];
    idx = job_pos[l];
    case (job.kind)
      MDT_JOB_DATA: expect_data = {4'd0, hist_value(job.frame, job.chan, idx)};
      MDT_JOB_TPL: expect_data = (idx < 256) ? tpl_capture[idx] : 16'd0;
      default: expect_data = 16'd0;
    endcase
    if (sb[MDT_SB_JOB_LSB+:2] != job.kind[1:0])
      fail($sformatf(
           "lane %0d: job type %0d, expected %0d (frame %0d)",
           l,
           sb[MDT_SB_JOB_LSB+:2],
           job.kind,
           job.frame
           ));
    if (sb[MDT_SB_CHAN_LSB+:4] != job.chan[3:0])
      fail($sformatf("lane %0d: channel %0d, expected %0d", l, sb[MDT_SB_CHAN_LSB+:4], job.chan));
    if (sb[MDT_SB_SNAP] != job.buffer[0]) fail($sformatf("lane %0d: snapshot bit wrong", l));
    if (sb[MDT_SB_FIRST] != (idx == 0))
      fail($sformatf("lane %0d: first flag wrong at %0d", l, idx));
    if (sb[MDT_SB_LAST] != (idx == job.len - 1))
      fail($sformatf("lane %0d: last flag wrong at %0d of %0d", l, idx, job.len));
    if (sb[MDT_SB_ASAT]) fail("asat set at the lane input");
    if (data !== expect_data)
      fail($sformatf(
           "lane %0d: data %h, expected %h (job %0d chan %0d idx %0d)",
           l,
           data,
           expect_data,
           job.kind,
           job.chan,
           idx
           ));
    if (job.kind == MDT_JOB_DATA && idx == 0) begin
      if (sch_lane_early[l*MDT_CNT_W+:MDT_CNT_W] !== early_m[job.buffer][job.chan])
        fail($sformatf("lane %0d: early count of channel %0d wrong", l, job.chan));
      count_data_jobs[l]++;
    end
    if (idx == 0) begin
      logic [MDT_JINFO_W-1:0] info = sch_lane_info[l*MDT_JINFO_W+:MDT_JINFO_W];
      logic [MDT_JINFO_W-1:0] expect_info = '0;
      case (job.kind)
        MDT_JOB_DATA: begin
          expect_info[MDT_JINFO_ACC_LSB+:MDT_ACC_W] = accepted_m[job.buffer][job.chan];
          count_info_data++;
          if (accepted_m[job.buffer][job.chan] == {MDT_ACC_W{1'b1}}) count_info_big++;
        end
        MDT_JOB_TPL: begin
          expect_info[MDT_JINFO_TMAX_LSB+:MDT_TMAX_W] = tpl_tmax_m;
          expect_info[MDT_JINFO_TSUM_LSB+:MDT_TSUM_W] = tpl_tsum_m;
          if (reg_tpl_scan) fail($sformatf("lane %0d: template job during the scan", l));
          count_info_tpl++;
        end
        default: count_info_flush++;
      endcase
      if (info !== expect_info)
        fail($sformatf(
             "lane %0d: job information %h, expected %h (job %0d)", l, info, expect_info, job.kind
             ));
    end
    if (job.kind == MDT_JOB_FLUSH && idx == 0) count_flush[l]++;
    if (job.kind == MDT_JOB_TPL && idx == 0 && l == 0) count_tpl_jobs++;
    if (idx == job.len - 1) begin
      void'(expect_q[l].pop_front());
      job_pos[l] = 0;
    end else begin
      job_pos[l] = idx + 1;
    end
  endtask

  task automatic check_record();
    int f;
    logic [127:0] rec = sch_wr_frame;
    logic [127:0] expect_rec = '0;
    if (frames.size() == 0) fail("frame record with no frame in flight");
    f = 0;
    if (!frames[f].started || !frames[f].closed || !frames[f].shots_done)
      fail("frame record before the frame ended");
    for (int l = 0; l < NL; l++) begin
      if (frames[f].chan_records[l] != frames[f].nch[l])
        fail($sformatf(
             "frame record of frame %0d before all records of lane %0d", frames[f].frame, l));
      foreach (expect_q[l][j])
      if (expect_q[l][j].frame == frames[f].frame && expect_q[l][j].kind != MDT_JOB_TPL)
        fail("frame record before its jobs were fed");
    end
    if (frames[f].reads_done != frames[f].nch[0] + frames[f].nch[1])
      fail("frame record before every readout was cleared");
    expect_rec[3:0] = MDT_REC_TYPE_FRAME;
    expect_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_CODED] = cfg_mode(frames[f].cfg) [MDT_MODE_CODED];
    expect_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_FIRST] = cfg_mode(frames[f].cfg) [MDT_MODE_FIRST];
    expect_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_NOTPL] = frames[f].notpl;
    expect_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_SHOT_TMO] = frames[f].tmo;
    expect_rec[MDT_FREC_FLAGS_LSB+MDT_FFLAG_BUF] = frames[f].buffer[0];
    expect_rec[MDT_FREC_FRAME_LSB+:16] = frames[f].frame[15:0];
    expect_rec[MDT_FREC_DROP_LSB+:16] = frames[f].drops[15:0];
    expect_rec[MDT_FREC_STALL_LSB+:16] = frames[f].stall[15:0];
    expect_rec[MDT_FREC_SAT_LSB+:16] = frames[f].sat[15:0];
    if (rec !== expect_rec) fail($sformatf("frame record %h, expected %h", rec, expect_rec));
    if (frames[f].tmo) count_tmo_frames++;
    m_state[frames[f].buffer] = MDT_BUF_FREE;
    void'(frames.pop_front());
    count_records++;
  endtask

  longint last_sample_cycle[NL];
  int last_kind[NL];

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_d <= reg_cfg;
    end else begin
      // Preparation, seen as a step of sch_seq_buf. A cancelled frame's
      // buffer is prepared again with the same number, and maybe the same
      // snapshot, so the slot alone does not show it.
      if (sch_seq_buf !== m_seq_buf_d && !m_cancelled) prepare_frame(int'(sch_seq_buf));
      m_cancelled  = 0;
      m_seq_buf_d  = sch_seq_buf;

      // Template job starts, one cycle after the start decision
      if (sch_tpl_job && !m_tpl_job_d) m_tpl_started++;
      m_tpl_job_d = sch_tpl_job;

      // A cancelled frame's template job: kept if it started by the cancel
      if (m_cancel_check >= 0) begin
        cancel_template(m_cancel_check);
        m_cancel_check = -1;
      end

      // Spectra go stale on a load the model has not consumed yet
      if (load_d) m_stale = 1;

      // Buffer states, stepped by the events the models drive
      if (sch_wr_frame_valid) check_record();
      for (int b = 0; b < 2; b++) begin
        case (m_state[b])
          MDT_BUF_FREE:
          if (seq_frame_start && sch_seq_buf == b) begin
            m_state[b] = MDT_BUF_ACQ;
            if (m_pending_frame < 0) fail("frame started without a prepared frame");
            m_pending_frame = -1;
          end
          MDT_BUF_ACQ: if (tdc_frame_closed && seq_buf_m == b) m_state[b] = MDT_BUF_DRAIN;
          MDT_BUF_DRAIN: if (hst_drained[b]) m_state[b] = MDT_BUF_READY;
          MDT_BUF_READY: m_state[b] = MDT_BUF_PROC;
          default: ;
        endcase
      end

      // Lane stream
      for (int l = 0; l < NL; l++) begin
        if (sch_lane_valid[l]) begin
          logic [9:0] sb;
          int kind;
          sb   = sch_lane_sb[l*MDT_SB_W+:MDT_SB_W];
          kind = int'(sb[MDT_SB_JOB_LSB+:2]);
          if (sb[MDT_SB_FIRST] && kind != MDT_JOB_TPL && last_sample_cycle[l] > 0) begin
            longint gap;
            gap = cycle - last_sample_cycle[l] - 1;
            if (kind == MDT_JOB_FLUSH && last_kind[l] == MDT_JOB_DATA && gap != 0)
              fail($sformatf("lane %0d: gap of %0d before the flush", l, gap));
            if (kind == MDT_JOB_DATA && last_kind[l] == MDT_JOB_DATA) begin
              if (gap > DATA_GAP_MAX)
                fail($sformatf("lane %0d: gap of %0d between channel jobs", l, gap));
              if (gap > max_data_gap) max_data_gap = gap;
            end
          end
          if (!sb[MDT_SB_FIRST] && cycle != last_sample_cycle[l] + 1)
            fail($sformatf("lane %0d: gap inside a job", l));
          check_sample(l);
          last_sample_cycle[l] = cycle;
          last_kind[l] = kind;
        end
      end

      if (sch_no_template) count_no_template++;

      // Admission against the model backlog
      if (m_pending_frame >= 0) begin
        int f;
        longint limit;
        longint worst;
        f = find_frame(m_pending_frame);
        limit = longint'(cfg_shots(frames[f].cfg) - 1) * cfg_period(frames[f].cfg);
        worst = 0;
        for (int l = 0; l < NL; l++)
        if (backlog_of(l, m_pending_frame) > worst) worst = backlog_of(l, m_pending_frame);
        if (sch_seq_admit) begin
          count_admit_checks++;
          if (worst > limit)
            fail($sformatf(
                 "frame %0d admitted at backlog %0d above %0d", m_pending_frame, worst, limit));
        end
        if (worst <= limit) begin
          if (m_admit_ready_since < 0) m_admit_ready_since = cycle;
          if (!sch_seq_admit && cycle - m_admit_ready_since > ADMIT_SLACK && cycle - m_pending_since > ADMIT_SLACK)
            fail($sformatf(
                 "frame %0d not admitted at backlog %0d within %0d", m_pending_frame, worst, limit
                 ));
        end else begin
          m_admit_ready_since = -1;
        end
      end else begin
        m_admit_ready_since = -1;
      end

      // Preparation must follow its conditions closely
      if (m_running && !hst_sweep_busy && m_pending_frame < 0 && m_state[m_next_buf] == MDT_BUF_FREE &&
          (m_state[1-m_next_buf] == MDT_BUF_FREE || m_state[1-m_next_buf] == MDT_BUF_PROC)) begin
        if (m_prep_ready_since < 0) m_prep_ready_since = cycle;
        else if (cycle - m_prep_ready_since > PREP_SLACK)
          fail("frame not prepared although every condition holds");
      end else begin
        m_prep_ready_since = -1;
      end

      // Frame records come promptly once a frame is complete
      if (frames.size() > 0) begin
        bit done;
        done = frames[0].started && frames[0].closed && frames[0].shots_done &&
            frames[0].reads_done == frames[0].nch[0] + frames[0].nch[1] && m_state[frames[0].buffer] == MDT_BUF_PROC;
        for (int l = 0; l < NL; l++) if (frames[0].chan_records[l] != frames[0].nch[l]) done = 0;
        if (done) begin
          if (frames[0].ready_since < 0) frames[0].ready_since = cycle;
          else if (cycle - frames[0].ready_since > RECORD_SLACK)
            fail($sformatf("frame record of frame %0d overdue", frames[0].frame));
        end
      end

      // STOP cancels a prepared frame that is not starting now
      if (reg_stop && m_pending_frame >= 0 && !seq_frame_start) cancel_frame();

      // Run control
      if (reg_stop) begin
        m_running    = 0;
        m_run_wait   = 0;
        m_stop_cycle = cycle;
      end else if (reg_run && !m_running) begin
        if (hst_sweep_busy) m_run_wait = 1;
        else m_running = 1;
      end else if (m_run_wait && !hst_sweep_busy) begin
        m_running  = 1;
        m_run_wait = 0;
      end

      cfg_d       <= reg_cfg;
      lock_d      <= reg_cfg_lock;
      tpl_valid_d <= reg_tpl_valid;
      load_d      <= reg_tpl_load;
    end
    snap_d <= sch_snap;
  end

  // Cycle-exact comparison of the visible state
  always @(negedge clk) begin
    if (rst_n && cycle > 2) begin
      // A buffer is FREE in the cycle its frame record is handed over
      for (int b = 0; b < 2; b++) begin
        int expect_state;
        expect_state = m_state[b];
        if (sch_wr_frame_valid && sch_wr_frame[MDT_FREC_FLAGS_LSB+MDT_FFLAG_BUF] == b)
          expect_state = MDT_BUF_FREE;
        if (sch_buf_state[b*3+:3] != expect_state[2:0])
          fail($sformatf("buffer %0d state %0d, model %0d", b, sch_buf_state[b*3+:3], expect_state
               ));
      end
      if (sch_running != m_running)
        fail($sformatf("running %0d, model %0d", sch_running, m_running));
    end
  end

  // ==========================================================================
  // Reset and idle checks
  // ==========================================================================
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    reg_run = 0;
    reg_stop = 0;
    reg_tpl_load = 0;
    tpl_scan_left = 0;
    models_reset();
    for (int l = 0; l < NL; l++) begin
      rd_mode[l] = 0;
      clear_q[l].delete();
      pk_wait[l].delete();
      pk_out[l].delete();
      lane_samples[l] = 0;
      last_sample_cycle[l] = 0;
      hst_rd_valid[l] = 0;
      hst_rd_last[l] = 0;
      hst_rd_done[l] = 0;
      hst_sat_inc[l] = 0;
      pk_rec_valid[l] = 0;
      pk_rec_last[l] = 0;
    end
    hst_rd_count = '0;
    lock_d = 0;
    load_d = 0;
    tpl_valid_d = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (sch_lane_valid !== '0 || sch_rd_start !== '0 || sch_wr_frame_valid !== 1'b0 || sch_seq_pending !== 1'b0 ||
          sch_seq_admit !== 1'b0 || sch_tpl_rd_en !== 1'b0 || sch_running !== 1'b0 || sch_busy !== 1'b0 ||
          sch_buf_state !== '0)
        fail("outputs active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic pulse_run();
    @(negedge clk);
    reg_run = 1'b1;
    @(negedge clk);
    reg_run = 1'b0;
  endtask

  task automatic pulse_stop();
    @(negedge clk);
    reg_stop = 1'b1;
    @(negedge clk);
    reg_stop = 1'b0;
  endtask

  task automatic wait_sweep();
    while (hst_sweep_busy) @(posedge clk);
  endtask

  task automatic wait_frames(input int n);
    int target = count_records + n;
    while (count_records < target) @(posedge clk);
  endtask

  task automatic wait_prepared(input int n);
    int target = m_frame_no + n;
    while (m_frame_no < target) @(posedge clk);
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (!sch_busy && frames.size() == 0) quiet++;
      else quiet = 0;
    end
    for (int l = 0; l < NL; l++)
      if (expect_q[l].size() != 0) fail($sformatf("lane %0d: jobs never fed", l));
    if (m_state[0] != MDT_BUF_FREE || m_state[1] != MDT_BUF_FREE) fail("buffers not FREE at idle");
  endtask

  // One frame: run until it has started, then stop and let it finish
  task automatic single_frame();
    int target = m_frame_no + 1;
    pulse_run();
    while (m_frame_no < target || m_pending_frame >= 0) @(posedge clk);
    pulse_stop();
    wait_idle();
  endtask

  task automatic expect_equal(input string what, input int got, input int want);
    if (got != want) fail($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  task automatic default_config();
    reg_cfg = '0;
    set_size(256);
    set_field(MDT_CFG_BINW_LSB, 2, 0);
    set_mode(3'b000);
    set_shots(8);
    set_period(200);
    set_field(MDT_CFG_LAT_LSB, 8, 16);
    set_chen(16'hFFFF);
    set_sfwd(11'h7FF);
    set_field(MDT_CFG_XSHIFT_LSB, 5, 17);
    set_field(MDT_CFG_FSHIFT_LSB, 5, 8);
    set_field(MDT_CFG_PKK_LSB, 8, 8'h50);
    set_field(MDT_CFG_PKSEP_LSB, 8, 4);
    set_field(MDT_CFG_PKMIN_LSB, 8, 3);
    for (int j = 0; j < MDT_TAPS; j++) set_coef(j, 12'(j * 37));
    reg_cfg_lock = 0;
  endtask

  // ==========================================================================
  // Test cases
  // ==========================================================================
  cfg_t seen_cfgs[$];
  always @(posedge clk)
    if (rst_n)
      for (int b = 0; b < 2; b++)
        if (sch_snap[b*MDT_SNAP_W+:MDT_SNAP_W] !== snap_d[b*MDT_SNAP_W+:MDT_SNAP_W])
          seen_cfgs.push_back(sch_snap[b*MDT_SNAP_W+:MDT_CFG_W]);

  task automatic test_pingpong();
    int seen_states[2][8];
    default_config();
    pulse_run();
    for (int i = 0; i < 400000 && count_records < 12; i++) begin
      @(posedge clk);
      for (int b = 0; b < 2; b++) seen_states[b][sch_buf_state[b*3+:3]]++;
    end
    pulse_stop();
    wait_idle();
    if (count_records < 12) fail("fewer than 12 frames completed");
    for (int b = 0; b < 2; b++)
      for (int s = MDT_BUF_FREE; s <= MDT_BUF_PROC; s++)
        if (seen_states[b][s] == 0) fail($sformatf("buffer %0d never in state %0d", b, s));
    expect_equal("flush jobs lane 0", count_flush[0], count_records);
    expect_equal("flush jobs lane 1", count_flush[1], count_records);
    expect_equal("data jobs lane 0", count_data_jobs[0], 8 * count_records);
    expect_equal("data jobs lane 1", count_data_jobs[1], 8 * count_records);
    expect_equal("template jobs", count_tpl_jobs, 0);
  endtask

  // A multi-register change under CFG_LOCK crossing frame boundaries
  task automatic test_lock();
    cfg_t old_cfg;
    cfg_t new_cfg;
    int   frames_in_change;
    int   old_count = 0;
    int   new_count = 0;
    int   first_frame;
    default_config();
    set_chen(16'h0303);
    set_shots(4);
    set_period(64);
    old_cfg = reg_cfg;
    pulse_run();
    wait_prepared(3);
    first_frame = m_frame_no;
    @(negedge clk);
    reg_cfg_lock = 1'b1;
    repeat (3) @(negedge clk);
    set_mode(3'b010);
    for (int j = 0; j < MDT_TAPS; j++) begin
      repeat (150) @(negedge clk);
      set_coef(j, 12'(2047 - j * 91));
    end
    repeat (200) @(negedge clk);
    set_size(512);
    repeat (300) @(negedge clk);
    set_field(MDT_CFG_BINW_LSB, 2, 2);
    set_chen(16'h0C0C);
    new_cfg = reg_cfg;
    frames_in_change = m_frame_no - first_frame;
    repeat (100) @(negedge clk);
    reg_cfg_lock = 1'b0;
    wait_prepared(3);
    pulse_stop();
    wait_idle();
    if (frames_in_change < 2) fail("no frame boundary inside the locked change");
    // Every frame of the run carries all-old or all-new settings
    foreach (seen_cfgs[i]) begin
      if (seen_cfgs[i] == old_cfg) old_count++;
      else if (seen_cfgs[i] == new_cfg) new_count++;
      else fail($sformatf("frame %0d used mixed settings", i));
    end
    if (old_count < 3 + frames_in_change || new_count < 3)
      fail("lock test did not cover both settings");
    $display("lock: %0d frames inside the change, %0d old, %0d new", frames_in_change, old_count,
             new_count);
  endtask

  // Attach rules of the template job, one frame at a time
  task automatic tpl_step(input string what, input bit want_job, input bit want_notpl);
    int jobs = count_tpl_jobs;
    int notpl = count_notpl;
    int nt = count_no_template;
    single_frame();
    expect_equal({what, ": template jobs"}, count_tpl_jobs - jobs, want_job);
    expect_equal({what, ": NOTPL frames"}, count_notpl - notpl, want_notpl);
    expect_equal({what, ": no-template pulses"}, count_no_template - nt, want_notpl);
  endtask

  task automatic test_tpl_rules();
    default_config();
    set_chen(16'h00F0);
    set_shots(3);
    set_period(100);
    set_mode(3'b001);
    tpl_step("CODED without a template", 0, 1);
    load_template(11);
    tpl_step("CODED after LOAD_TPL", 1, 0);
    tpl_step("CODED, spectra current", 0, 0);
    set_size(512);
    tpl_step("CODED, new N", 1, 0);
    tpl_step("CODED, same N", 0, 0);
    set_sfwd(11'h3F5);
    tpl_step("CODED, new schedule", 1, 0);
    set_mode(3'b000);
    load_template(12);
    tpl_step("PULSE after LOAD_TPL", 0, 0);
    tpl_step("PULSE again", 0, 0);
    set_mode(3'b011);
    tpl_step("CODED after PULSE with a stale template", 1, 0);
    set_size(256);
    set_mode(3'b000);
    tpl_step("PULSE at another N", 0, 0);
    set_mode(3'b001);
    tpl_step("CODED back at the other N", 1, 0);
    // LOAD_TPL while the frame is being acquired
    fork
      single_frame();
      begin
        while (!seq_acq) @(posedge clk);
        load_template(13);
      end
    join
    tpl_step("CODED after a load during acquisition", 1, 0);
    // AUTO and the forward mask
    set_auto(1);
    tpl_step("CODED, AUTO set", 1, 0);
    tpl_step("CODED, AUTO set again", 0, 0);
    set_sfwd(11'h0A3);
    tpl_step("CODED, AUTO set, new mask", 0, 0);
    set_size(1024);
    tpl_step("CODED, AUTO set, new N", 1, 0);
    set_auto(0);
    tpl_step("CODED, AUTO cleared", 1, 0);
    set_sfwd(11'h7FF);
    tpl_step("CODED, AUTO clear, new mask", 1, 0);
    tpl_step("CODED, AUTO clear, same mask", 0, 0);
    set_auto(1);
    set_sfwd(11'h000);
    tpl_step("CODED, AUTO set with another mask", 1, 0);
    set_auto(0);
    set_sfwd(11'h7FF);
    tpl_step("CODED, AUTO cleared, mask as before AUTO", 1, 0);
    set_field(MDT_CFG_PKMIN_LSB, 8, 200);
    set_field(MDT_CFG_PKSEP_LSB, 8, 63);
    tpl_step("CODED, other peak settings", 0, 0);
    if (count_info_tpl == 0 || count_info_data == 0 || count_info_flush == 0)
      fail("job information not checked for every job type");
  endtask

  // Template jobs held behind the statistics scan
  task automatic test_tpl_scan();
    int jobs;
    default_config();
    set_chen(16'h0303);
    set_shots(1);
    set_period(40);
    set_mode(3'b001);
    for (int k = 0; k < 3; k++) begin
      load_template(90 + k, k);
      // The frame is prepared at once, so its job waits for the scan
      jobs = count_tpl_jobs;
      pulse_run();
      while (count_tpl_jobs == jobs) begin
        @(posedge clk);
        if (sch_tpl_job && reg_tpl_scan) fail("template job during the scan");
      end
      if (tpl_scan_left != 0) fail("template job before the scan ended");
      pulse_stop();
      wait_idle();
    end
    // Loads refused while a job reads the template, then taken after it
    set_size(2048);
    pulse_run();
    while (!sch_tpl_job) @(posedge clk);
    jobs = tpl_loads_refused;
    load_template(95);
    if (tpl_loads_refused != jobs + 1) fail("load during a template job not refused");
    while (sch_tpl_job) @(posedge clk);
    load_template(96, 1);
    load_template(97);
    if (tpl_loads_refused != jobs + 2) fail("load during the scan not refused");
    wait_frames(3);
    pulse_stop();
    wait_idle();
    if (count_info_tpl < 4) fail("too few template jobs with information");
    $display("tpl_scan: %0d template jobs, %0d data jobs with accepted counts", count_info_tpl,
             count_info_data);
  endtask

  // Short CODED frames whose own template job is the backlog
  task automatic test_short_coded();
    default_config();
    set_mode(3'b001);
    set_size(512);
    set_shots(10);
    set_period(40);
    load_template(21);
    pulse_run();
    for (int i = 0; i < 4; i++) begin
      wait_frames(1);
      load_template(30 + i);
    end
    @(negedge clk);
    set_shots(1);
    set_period(32);
    for (int i = 0; i < 4; i++) begin
      wait_frames(1);
      load_template(40 + i);
      if (i == 1) set_size(1024);
    end
    wait_frames(2);
    pulse_stop();
    wait_idle();
    if (count_tpl_jobs < 4) fail($sformatf("only %0d template jobs", count_tpl_jobs));
  endtask

  // Acquisition much shorter than processing
  task automatic test_backlog();
    default_config();
    set_size(1024);
    set_shots(4);
    set_period(100);
    pulse_run();
    wait_frames(5);
    @(negedge clk);
    set_shots(60);
    set_period(100);
    wait_frames(4);
    pulse_stop();
    wait_idle();
    if (count_stalled_frames < 3) fail("acquisition never outran processing");
    if (count_admit_checks == 0) fail("no admission observed");
  endtask

  // STOP during acquisition and during processing
  task automatic test_stop_mid();
    int records_before;
    default_config();
    set_shots(20);
    set_period(100);
    pulse_run();
    while (m_state[0] != MDT_BUF_ACQ) @(posedge clk);
    repeat (50) @(posedge clk);
    pulse_stop();
    records_before = count_records;
    wait_idle();
    if (count_records != records_before + 1)
      fail("frame stopped mid-acquisition did not deliver its record");
    if (sch_seq_pending) fail("frame prepared after STOP");
    pulse_run();
    wait_frames(1);
    while (m_state[0] != MDT_BUF_PROC && m_state[1] != MDT_BUF_PROC) @(posedge clk);
    pulse_stop();
    wait_idle();
    repeat (3000) @(posedge clk);
    if (frames.size() != 0 || sch_busy) fail("activity after STOP");
  endtask

  task automatic test_run_sweep();
    default_config();
    apply_reset(5);
    repeat (100) @(posedge clk);
    if (!hst_sweep_busy) fail("sweep not running");
    pulse_run();
    repeat (20) @(posedge clk);
    if (sch_running || sch_seq_pending) fail("running during the sweep");
    wait_sweep();
    repeat (3) @(posedge clk);
    if (!sch_running) fail("RUN during the sweep was lost");
    wait_frames(2);
    // STOP during the sweep cancels a remembered RUN
    apply_reset(5);
    repeat (50) @(posedge clk);
    pulse_run();
    repeat (50) @(posedge clk);
    pulse_stop();
    wait_sweep();
    repeat (200) @(posedge clk);
    if (sch_running || sch_seq_pending) fail("RUN survived a STOP during the sweep");
    pulse_run();
    pulse_run();
    wait_frames(2);
    pulse_stop();
    wait_idle();
  endtask

  task automatic test_flush_order();
    int sizes[4] = '{256, 512, 1024, 2048};
    default_config();
    set_shots(3);
    set_period(50);
    for (int i = 0; i < 4; i++) begin
      set_size(sizes[i]);
      set_chen(16'($urandom()) | 16'h0001);
      single_frame();
    end
    set_size(256);
    pulse_run();
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      set_chen(16'($urandom()) | 16'h0100);
      set_size(256 << (i % 3));
      wait_frames(1);
    end
    pulse_stop();
    wait_idle();
    $display("largest gap between channel jobs: %0d cycles", max_data_gap);
  endtask

  task automatic test_odd_channels();
    int flush1;
    default_config();
    set_shots(2);
    set_period(64);
    set_chen(16'h0001);
    flush1 = count_flush[1];
    single_frame();
    expect_equal("lane 1 flushes for one channel", count_flush[1] - flush1, 0);
    expect_equal("lane 0 flushes for one channel", count_flush[0], 1);
    set_chen(16'h8000);
    single_frame();
    set_chen(16'h1F00);
    single_frame();
    set_chen(16'h8421);
    set_size(512);
    pulse_run();
    wait_frames(2);
    set_chen(16'h0007);
    wait_frames(2);
    set_chen(16'h0001);
    wait_frames(3);
    pulse_stop();
    wait_idle();
  endtask

  // One channel in CODED frames: the empty lane flushes its template job
  task automatic test_tpl_one_channel();
    int flush0;
    int flush1;
    int jobs;
    default_config();
    set_shots(2);
    set_period(64);
    set_mode(3'b001);
    set_size(512);
    set_chen(16'h0001);
    load_template(21);
    flush0 = count_flush[0];
    flush1 = count_flush[1];
    jobs = count_tpl_jobs;
    single_frame();
    expect_equal("template jobs, one channel", count_tpl_jobs - jobs, 1);
    expect_equal("lane 0 flushes, one channel", count_flush[0] - flush0, 1);
    expect_equal("lane 1 flushes of the template job", count_flush[1] - flush1, 1);
    flush1 = count_flush[1];
    single_frame();
    expect_equal("lane 1 flushes, no template job", count_flush[1] - flush1, 0);
    set_chen(16'h000F);
    set_mode(3'b000);
    single_frame();
    set_mode(3'b001);
    flush1 = count_flush[1];
    jobs = count_tpl_jobs;
    single_frame();
    expect_equal("template jobs, spectra current", count_tpl_jobs - jobs, 0);
    expect_equal("lane 1 flushes, two channels", count_flush[1] - flush1, 1);
    // Continuous frames with a new N each time one channel is enabled
    set_chen(16'h0100);
    set_size(1024);
    pulse_run();
    wait_frames(2);
    set_size(256);
    wait_frames(2);
    set_chen(16'h0300);
    wait_frames(2);
    pulse_stop();
    wait_idle();
  endtask

  task automatic test_reset_mid();
    default_config();
    set_mode(3'b001);
    set_shots(4);
    set_period(80);
    load_template(5);
    pulse_run();
    while (!sch_tpl_job) @(posedge clk);
    repeat ($urandom_range(1, 200)) @(posedge clk);
    if (!sch_tpl_job) fail("template job ended before the reset");
    apply_reset(7);
    default_config();
    set_mode(3'b001);
    set_shots(4);
    set_period(80);
    wait_sweep();
    pulse_run();
    wait_frames(2);
    if (count_notpl < 2) fail("template valid survived reset");
    if (count_no_template < 2) fail("no-template pulse missing after reset");
    load_template(6);
    while (m_state[1] != MDT_BUF_ACQ) @(posedge clk);
    repeat (20) @(posedge clk);
    apply_reset(3);
    default_config();
    set_mode(3'b000);
    wait_sweep();
    pulse_run();
    while (!sch_lane_valid[0]) @(posedge clk);
    repeat (100) @(posedge clk);
    apply_reset(2);
    default_config();
    wait_sweep();
    pulse_run();
    wait_frames(3);
    pulse_stop();
    wait_idle();
  endtask

  // Readout clears and shot completion arriving after the lane work ends
  task automatic test_slow_ends();
    default_config();
    set_shots(3);
    set_period(64);
    timeout_per_mille = 1;

    // Shot completion after the lane work
    done_delay_max = 1100;
    set_chen(16'h0001);
    single_frame();
    single_frame();
    set_chen(16'h0003);
    pulse_run();
    wait_frames(4);
    pulse_stop();
    wait_idle();

    // Readout clears after the lane work
    done_delay_max = 20;
    rd_done_delay_max = 2500;
    set_chen(16'h0001);
    single_frame();
    set_chen(16'h0421);
    pulse_run();
    wait_frames(4);
    rd_done_delay_max = 2;
    wait_frames(2);
    pulse_stop();
    wait_idle();
    if (count_tmo_frames == 0) fail("no frame saw a shot timeout");
  endtask

  task automatic test_random();
    default_config();
    timeout_per_mille = 2;
    close_delay_max = 150;
    done_delay_max = 400;
    set_mode(3'b001);
    load_template(77);
    pulse_run();
    for (int i = 0; i < 24; i++) begin
      int pause = $urandom_range(200, 6000);
      repeat (pause) @(negedge clk);
      case ($urandom_range(
          0, 9
      ))
        0: set_mode(3'($urandom()));
        1: set_size(256 << $urandom_range(0, 2));
        2: set_chen(16'($urandom()) | 16'h0010);
        3: set_shots($urandom_range(1, 30));
        4: set_period($urandom_range(32, 400));
        5: begin
          set_sfwd(11'($urandom()));
          set_auto($urandom_range(0, 1));
          set_field(MDT_CFG_PKMIN_LSB, 8, $urandom_range(0, 255));
        end
        6: load_template(i);
        7: reg_cfg_lock = ~reg_cfg_lock;
        8: begin
          pulse_stop();
          repeat ($urandom_range(0, 3000)) @(negedge clk);
          pulse_run();
        end
        default: set_coef($urandom_range(0, 15), 12'($urandom()));
      endcase
    end
    reg_cfg_lock = 0;
    pulse_stop();
    wait_idle();
    if (count_records < 10) fail("random run completed too few frames");
    if (count_info_big == 0) fail("no data job carried a saturated accepted count");
    if (count_tpl_jobs == 0) fail("random run had no template job");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    reg_cfg = '0;
    reg_cfg_lock = 0;
    reg_run = 0;
    reg_stop = 0;
    reg_tpl_load = 0;
    reg_tpl_valid = 0;
    reg_tpl_rd_data = '0;
    tpl_scan_left = 0;
    reg_tpl_tmax = '0;
    reg_tpl_tsum = '0;
    count_info_data = 0;
    count_info_tpl = 0;
    count_info_flush = 0;
    count_info_big = 0;
    tpl_commit = 0;
    tpl_loads_refused = 0;
    snap_d = '0;
    count_records = 0;
    count_cancels = 0;
    count_tpl_kept = 0;
    count_tpl_withdrawn = 0;
    count_tpl_jobs = 0;
    count_notpl = 0;
    count_no_template = 0;
    count_stalled_frames = 0;
    count_admit_checks = 0;
    count_tmo_frames = 0;
    max_data_gap = 0;
    for (int l = 0; l < NL; l++) begin
      count_flush[l] = 0;
      count_data_jobs[l] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "pingpong";
    default_config();
    apply_reset(5);
    wait_sweep();
    case (test_name)
      "pingpong":     test_pingpong();
      "lock":         test_lock();
      "tpl_rules":    test_tpl_rules();
      "tpl_scan":     test_tpl_scan();
      "short_coded":  test_short_coded();
      "backlog":      test_backlog();
      "stop_mid":     test_stop_mid();
      "run_sweep":    test_run_sweep();
      "flush_order":  test_flush_order();
      "odd_channels": test_odd_channels();
      "tpl_one_channel": test_tpl_one_channel();
      "reset_mid":    test_reset_mid();
      "random":       test_random();
      "slow_ends":    test_slow_ends();
      default:        fail({"unknown test ", test_name});
    endcase
    $display(
        "%s: %0d frame records, %0d template jobs, %0d NOTPL frames, %0d stalled frames, %0d refused loads, %0d cycles",
        test_name, count_records, count_tpl_jobs, count_notpl, count_stalled_frames,
        tpl_loads_refused, cycle);
    $display("%s: %0d frames cancelled by STOP, %0d of their template jobs kept, %0d withdrawn",
             test_name, count_cancels, count_tpl_kept, count_tpl_withdrawn);
    if (tpl_jobs_timed != 0)
      $display(
          "template job timing: %0d jobs, last N = %0d, first sample +%0d, last sample +%0d cycles from the start",
          tpl_jobs_timed,
          tpl_last_len,
          TPL_FIRST_SAMPLE,
          tpl_last_span
      );
    $display("TEST PASSED");
    $finish;
  end

endmodule
