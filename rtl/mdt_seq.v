// ============================================================================
// mdt_seq.v : shot sequencer, dither LFSR and laser hold
// ============================================================================

module mdt_seq (
    clk,
    rst_n,
    tdc_last,
    reg_run,
    reg_seed,
    sch_acq_snap,
    sch_seq_pending,
    sch_seq_admit,
    sch_seq_buf,
    laser_fire,
    laser_dither,
    laser_shot_id,
    seq_fire,
    seq_dither,
    seq_acq,
    seq_buf,
    seq_last_shot,
    seq_frame_start,
    seq_shots_done,
    seq_shot_timeout,
    seq_stall,
    seq_stall_cycles,
    seq_owed
);

  parameter NUM_CHANNELS = 16;

  `include "mdt_defs.vh"

  localparam NC = NUM_CHANNELS;
  localparam TIMER_W = $clog2(MDT_SHOT_TIMEOUT) + 1;
  localparam [TIMER_W-1:0] TIMER_LAST = MDT_SHOT_TIMEOUT - 1;
  localparam [TIMER_W-1:0] TIMER_STOP = MDT_SHOT_TIMEOUT;
  localparam [MDT_PERIOD_W-1:0] GAP_MAX = {MDT_PERIOD_W{1'b1}};
  localparam [MDT_STALL_W-1:0] STALL_MAX = {MDT_STALL_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire seq_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(seq_rst_n)
  );

  input wire [NC-1:0] tdc_last;
  input wire reg_run;
  input wire [MDT_SEED_W-1:0] reg_seed;
  input wire [MDT_SNAP_W-1:0] sch_acq_snap;
  input wire sch_seq_pending;
  input wire sch_seq_admit;
  input wire sch_seq_buf;

  output wire laser_fire;
  output wire [MDT_DITHER_W-1:0] laser_dither;
  output wire [MDT_SHOTID_W-1:0] laser_shot_id;
  output wire seq_fire;
  output wire [MDT_DITHER_W-1:0] seq_dither;
  output reg seq_acq;
  output reg seq_buf;
  output reg seq_last_shot;
  output reg seq_frame_start;
  output reg seq_shots_done;
  output reg seq_shot_timeout;
  output reg seq_stall;
  output reg [MDT_STALL_W-1:0] seq_stall_cycles;
  output reg [NC-1:0] seq_owed;

  // --------------------------------------------------------------------------
  // Snapshot fields of the pending frame
  // --------------------------------------------------------------------------
  wire [MDT_SHOTS_W-1:0] seq_snap_shots = sch_acq_snap[MDT_CFG_SHOTS_LSB+:MDT_SHOTS_W];
  wire [MDT_PERIOD_W-1:0] seq_snap_period = sch_acq_snap[MDT_CFG_PERIOD_LSB+:MDT_PERIOD_W];
  wire [NC-1:0] seq_snap_chen = sch_acq_snap[MDT_CFG_CHEN_LSB+:NC];
  wire seq_snap_dither = sch_acq_snap[MDT_CFG_MODE_LSB+MDT_MODE_DITHER];

  // --------------------------------------------------------------------------
  // Frame settings, latched at the first fire
  // --------------------------------------------------------------------------
  reg [MDT_SHOTS_W-1:0] seq_frm_shots;
  reg [MDT_PERIOD_W-1:0] seq_frm_period;
  reg [NC-1:0] seq_frm_chen;
  reg seq_frm_dither;

  // --------------------------------------------------------------------------
  // Shot state
  // --------------------------------------------------------------------------
  reg [MDT_SHOTS_W-1:0] seq_shot_count;
  reg [MDT_PERIOD_W-1:0] seq_gap;
  reg [NC-1:0] seq_wait;
  reg [TIMER_W-1:0] seq_timer;
  reg [NC-1:0] seq_paid;
  reg seq_held;
  reg [MDT_STALL_W-1:0] seq_stall_count;

  // A channel whose shot timed out owes the TDC its late last-of-shot. That
  // last is swallowed so it cannot close the shot fired after it, and
  // mdt_tdc discards it with the events before it through seq_owed.
  wire [NC-1:0] seq_last_owed = tdc_last & seq_owed;
  wire [NC-1:0] seq_last_own = tdc_last & ~seq_owed;
  wire [NC-1:0] seq_paid_now = seq_paid | seq_last_owed;

  wire seq_clear = ~|seq_wait;
  wire [NC-1:0] seq_wait_next = seq_wait & ~seq_last_own;
  wire seq_expire = (seq_timer == TIMER_LAST) & (|seq_wait_next);

  // A channel that paid a debt during the shot and still times out is
  // taken to have lost a last-of-shot, so it owes nothing new.
  wire [NC-1:0] seq_owed_next = seq_expire ?
      (seq_owed & ~seq_last_owed) | (seq_wait_next & ~seq_paid_now) :
      seq_owed & ~seq_last_owed;

  // seq_gap counts cycles since the visible fire, starting at 1 in that
  // cycle, so a fire decided now is exactly seq_gap cycles after the last.
  wire                    seq_first_due = ~seq_acq & sch_seq_pending & seq_clear & ~reg_run &
                                          (seq_gap >= seq_snap_period);
  wire seq_first_go = seq_first_due & sch_seq_admit;
  wire seq_hold = seq_first_due & ~sch_seq_admit;
  wire                    seq_next_go = seq_acq & (seq_shot_count != seq_frm_shots) & seq_clear &
                                        (seq_gap >= seq_frm_period);
  wire seq_go = seq_first_go | seq_next_go;
  wire seq_done = seq_acq & (seq_shot_count == seq_frm_shots) & seq_clear;

  wire [ MDT_SHOTS_W-1:0] seq_count_next = seq_first_go ? {{(MDT_SHOTS_W - 1) {1'b0}}, 1'b1} :
                                           seq_shot_count + 1'b1;
  wire [MDT_SHOTS_W-1:0] seq_shots_sel = seq_first_go ? seq_snap_shots : seq_frm_shots;
  wire seq_dither_sel = seq_first_go ? seq_snap_dither : seq_frm_dither;
  wire [NC-1:0] seq_chen_sel = seq_first_go ? seq_snap_chen : seq_frm_chen;

  // --------------------------------------------------------------------------
  // Dither LFSR, x^16 + x^14 + x^13 + x^11 + 1
  // --------------------------------------------------------------------------
  reg [MDT_SEED_W-1:0] seq_lfsr;
  wire [MDT_SEED_W-1:0] seq_lfsr_next = {
    seq_lfsr[14:0], seq_lfsr[15] ^ seq_lfsr[13] ^ seq_lfsr[12] ^ seq_lfsr[10]
  };

  always @(posedge clk or negedge seq_rst_n) begin
    if (!seq_rst_n) begin
      seq_lfsr <= MDT_RST_SEED;
    end else if (reg_run && !seq_acq) begin
      seq_lfsr <= reg_seed;
    end else if (seq_go) begin
      seq_lfsr <= seq_lfsr_next;
    end
  end

  // --------------------------------------------------------------------------
  // Fire outputs
  // --------------------------------------------------------------------------
  reg                    seq_fire_q;
  reg [MDT_DITHER_W-1:0] seq_dither_q;
  reg [MDT_SHOTID_W-1:0] seq_shot_id_q;
  reg [MDT_SHOTID_W-1:0] seq_next_id;

  always @(posedge clk or negedge seq_rst_n) begin
    if (!seq_rst_n) begin
      seq_fire_q      <= 1'b0;
      seq_frame_start <= 1'b0;
      seq_dither_q    <= {MDT_DITHER_W{1'b0}};
      seq_shot_id_q   <= {MDT_SHOTID_W{1'b0}};
      seq_next_id     <= {MDT_SHOTID_W{1'b0}};
    end else begin
      seq_fire_q      <= seq_go;
      seq_frame_start <= seq_first_go;
      if (seq_go) begin
        seq_dither_q  <= seq_dither_sel ? seq_lfsr[MDT_DITHER_W-1:0] : {MDT_DITHER_W{1'b0}};
        seq_shot_id_q <= seq_next_id;
        seq_next_id   <= seq_next_id + 1'b1;
      end
    end
  end

  assign laser_fire    = seq_fire_q;
  assign seq_fire      = seq_fire_q;
  assign laser_dither  = seq_dither_q;
  assign seq_dither    = seq_dither_q;
  assign laser_shot_id = seq_shot_id_q;

  // --------------------------------------------------------------------------
  // Frame and shot control
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge seq_rst_n) begin
    if (!seq_rst_n) begin
      seq_acq        <= 1'b0;
      seq_buf        <= 1'b0;
      seq_last_shot  <= 1'b0;
      seq_shots_done <= 1'b0;
      seq_frm_shots  <= {MDT_SHOTS_W{1'b0}};
      seq_frm_period <= {MDT_PERIOD_W{1'b0}};
      seq_frm_chen   <= {NC{1'b0}};
      seq_frm_dither <= 1'b0;
      seq_shot_count <= {MDT_SHOTS_W{1'b0}};
    end else begin
      seq_shots_done <= seq_done;
      if (seq_first_go) begin
        seq_acq        <= 1'b1;
        seq_buf        <= sch_seq_buf;
        seq_frm_shots  <= seq_snap_shots;
        seq_frm_period <= seq_snap_period;
        seq_frm_chen   <= seq_snap_chen;
        seq_frm_dither <= seq_snap_dither;
      end else if (seq_done) begin
        seq_acq <= 1'b0;
      end
      if (seq_go) begin
        seq_shot_count <= seq_count_next;
        seq_last_shot  <= (seq_count_next == seq_shots_sel);
      end else if (seq_done) begin
        seq_last_shot <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Period, last-of-shot wait and timeout
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge seq_rst_n) begin
    if (!seq_rst_n) begin
      seq_gap          <= GAP_MAX;
      seq_wait         <= {NC{1'b0}};
      seq_timer        <= TIMER_STOP;
      seq_shot_timeout <= 1'b0;
    end else begin
      seq_shot_timeout <= seq_expire;
      if (seq_go) begin
        seq_gap <= {{(MDT_PERIOD_W - 1) {1'b0}}, 1'b1};
      end else if (seq_gap != GAP_MAX) begin
        seq_gap <= seq_gap + 1'b1;
      end
      if (seq_go) begin
        seq_wait <= seq_chen_sel;
      end else if (seq_expire) begin
        seq_wait <= {NC{1'b0}};
      end else begin
        seq_wait <= seq_wait_next;
      end
      if (seq_go) begin
        seq_timer <= {TIMER_W{1'b0}};
      end else if (seq_timer != TIMER_STOP) begin
        seq_timer <= seq_timer + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Owed last-of-shot after a timeout
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge seq_rst_n) begin
    if (!seq_rst_n) begin
      seq_owed <= {NC{1'b0}};
      seq_paid <= {NC{1'b0}};
    end else begin
      seq_owed <= seq_owed_next;
      if (seq_go) begin
        seq_paid <= {NC{1'b0}};
      end else begin
        seq_paid <= seq_paid_now;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Admission hold
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge seq_rst_n) begin
    if (!seq_rst_n) begin
      seq_held         <= 1'b0;
      seq_stall        <= 1'b0;
      seq_stall_count  <= {MDT_STALL_W{1'b0}};
      seq_stall_cycles <= {MDT_STALL_W{1'b0}};
    end else begin
      seq_stall <= seq_hold & ~seq_held;
      if (seq_first_go) begin
        seq_held         <= 1'b0;
        seq_stall_count  <= {MDT_STALL_W{1'b0}};
        seq_stall_cycles <= seq_stall_count;
      end else if (seq_hold) begin
        seq_held <= 1'b1;
        if (seq_stall_count != STALL_MAX) begin
          seq_stall_count <= seq_stall_count + 1'b1;
        end
      end else if (!sch_seq_pending) begin
        // A pending frame that leaves without a fire was cancelled by STOP
        seq_held        <= 1'b0;
        seq_stall_count <= {MDT_STALL_W{1'b0}};
      end
    end
  end

endmodule
