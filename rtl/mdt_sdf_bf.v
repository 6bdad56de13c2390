// ============================================================================
// mdt_sdf_bf.v : SDF butterfly stage with feedback memory
// ============================================================================

module mdt_sdf_bf (
    clk,
    rst_n,
    sch_snap,
    bf_scale_tab,
    bf_in_valid,
    bf_in_re,
    bf_in_im,
    bf_in_sb,
    bf_out_valid,
    bf_out_re,
    bf_out_im,
    bf_out_sb,
    bf_out_cfg
);

  `include "mdt_defs.vh"

  parameter STAGE = 0;
  parameter STAGES = MDT_STAGES;
  parameter INVERSE = 0;
  parameter SW = MDT_SB_W;
  parameter TAG_W = 3;

  localparam DELAY = 1 << STAGE;
  localparam USE_RAM = (DELAY >= 128) ? 1 : 0;
  parameter DW = MDT_DATA_W;
  localparam TAGS = 1 << TAG_W;
  localparam XW = 2 * DW;
  localparam KW = XW + SW;
  localparam POS_W = STAGES;
  localparam CNT_W = STAGE + 2;
  localparam WORDS = (DELAY >= 2) ? DELAY / 2 : 1;
  localparam WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam ADDR_W = (STAGE >= 1) ? STAGE : 1;
  localparam CFG_W = 3;
  localparam [3:0] STAGE_NUM = STAGE;
  localparam [ADDR_W-1:0] LAST_ADDR = DELAY - 1;
  localparam DELAY_LESS = DELAY - 1;
  localparam STAGE_ODD = (STAGE % 2) == 1;

  input wire clk;
  input wire rst_n;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  input wire [TAGS-1:0] bf_scale_tab;
  input wire bf_in_valid;
  input wire [DW-1:0] bf_in_re;
  input wire [DW-1:0] bf_in_im;
  input wire [SW-1:0] bf_in_sb;
  output wire bf_out_valid;
  output wire [DW-1:0] bf_out_re;
  output wire [DW-1:0] bf_out_im;
  output wire [SW-1:0] bf_out_sb;
  output wire [CFG_W-1:0] bf_out_cfg;

  // --------------------------------------------------------------------------
  // Settings, loaded by a sample with first set; scale from the job's plan
  // --------------------------------------------------------------------------
  wire bf_in_first = bf_in_sb[MDT_SB_FIRST];
  wire bf_in_slot = bf_in_sb[MDT_SB_SNAP];
  wire [MDT_SNAP_W-1:0] bf_snap_sel = bf_in_slot ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                   sch_snap[MDT_SNAP_W-1:0];
  wire [MDT_SIZE_W-1:0] bf_snap_size = bf_snap_sel[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  wire bf_snap_coded = bf_snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED];

  reg [MDT_SIZE_W-1:0] bf_cfg_size;
  reg bf_cfg_coded;
  reg bf_cfg_active;

  wire bf_load = bf_in_valid & bf_in_first;
  wire [MDT_SIZE_W-1:0] bf_cur_size = bf_load ? bf_snap_size : bf_cfg_size;
  wire bf_cur_coded = bf_load ? bf_snap_coded : bf_cfg_coded;
  wire [TAG_W-1:0] bf_in_tag = bf_in_sb[SW-1-:TAG_W];
  wire bf_cur_scale = bf_scale_tab[bf_in_tag];
  wire [3:0] bf_cur_log = 4'd8 + {2'b00, bf_cur_size};
  wire bf_cur_active = (bf_cur_log > STAGE_NUM);
  wire bf_activate = bf_load & bf_cur_active & ~bf_cfg_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_cfg_size   <= MDT_SIZE_2048;
      bf_cfg_coded  <= 1'b0;
      bf_cfg_active <= 1'b0;
    end else if (bf_load) begin
      bf_cfg_size   <= bf_snap_size;
      bf_cfg_coded  <= bf_snap_coded;
      bf_cfg_active <= bf_cur_active;
    end
  end

  // --------------------------------------------------------------------------
  // Position, address, priming and job counters
  // --------------------------------------------------------------------------
  // bf_pos_next_q holds the position of the next sample, so the phase controls
  // leave a register through one multiplexer.
  reg [POS_W-1:0] bf_pos_next_q;
  reg [ADDR_W-1:0] bf_addr_q;
  reg [CNT_W-1:0] bf_fill_q;
  reg [CNT_W-1:0] bf_since_q;

  wire [POS_W-1:0] bf_pos_cur = bf_in_first ? {POS_W{1'b0}} : bf_pos_next_q;
  wire [ADDR_W-1:0] bf_addr_cur = bf_activate ? {ADDR_W{1'b0}} : bf_addr_q;
  wire [CNT_W-1:0] bf_fill_cur = bf_activate ? {CNT_W{1'b0}} : bf_fill_q;
  wire bf_primed = (bf_fill_cur == DELAY[CNT_W-1:0]);
  wire bf_step = bf_in_valid & bf_cur_active;

  // Samples since the job's first, held at D + 1. The output is the sample
  // D inputs back, so it belongs to the current job from count D on.
  wire [CNT_W-1:0] bf_since_cur = bf_in_first ? {CNT_W{1'b0}} : bf_since_q;
  wire bf_since_full = (bf_since_cur > DELAY[CNT_W-1:0]);
  wire bf_tag_out_cur = (bf_since_cur >= DELAY[CNT_W-1:0]);
  wire bf_tag_out_first = (bf_since_cur == DELAY[CNT_W-1:0]);
  wire bf_tag_out_last = (bf_since_cur == DELAY_LESS[CNT_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_pos_next_q <= {POS_W{1'b0}};
      bf_addr_q <= {ADDR_W{1'b0}};
      bf_fill_q <= {CNT_W{1'b0}};
      bf_since_q <= {CNT_W{1'b0}};
    end else if (bf_in_valid) begin
      bf_pos_next_q <= bf_pos_cur + 1'b1;
      if (bf_cur_active) begin
        bf_addr_q <= (bf_addr_cur == LAST_ADDR) ? {ADDR_W{1'b0}} : bf_addr_cur + 1'b1;
        if (!bf_primed) bf_fill_q <= bf_fill_cur + 1'b1;
        bf_since_q <= bf_since_full ? bf_since_cur : bf_since_cur + 1'b1;
      end
    end
  end

  // PULSE holds the stage in its fill phase
  wire bf_ctl_compute = bf_cur_coded & bf_pos_cur[STAGE];
  wire bf_ctl_rotate;
  generate
    if (INVERSE) begin : g_rot_inv
      if (STAGE >= 1) begin : g_rot
        assign bf_ctl_rotate = (bf_cur_size[0] != STAGE_ODD) & bf_pos_cur[STAGE-1];
      end else begin : g_norot
        assign bf_ctl_rotate = 1'b0;
      end
    end else begin : g_rot_fwd
      if (STAGE + 1 < POS_W) begin : g_rot
        assign bf_ctl_rotate = (bf_cur_size[0] == STAGE_ODD) & bf_pos_cur[STAGE+1];
      end else begin : g_norot
        assign bf_ctl_rotate = 1'b0;
      end
    end
  endgenerate
  wire bf_ctl_scale = bf_cur_coded & bf_cur_scale;
  wire bf_ctl_emit = ~bf_cur_active | bf_primed;

  // --------------------------------------------------------------------------
  // Butterfly arithmetic
  // --------------------------------------------------------------------------
  // m +/- b exactly, halved with ties to even, then saturated
  function [DW:0] add_round;
    input [DW-1:0] m;
    input [DW-1:0] b;
    input sub;
    input scale;
    reg [DW+1:0] op_m, op_b, total;
    reg [DW:0] value;
    begin
      op_m  = {{2{m[DW-1]}}, m};
      op_b  = {{2{b[DW-1]}}, b} ^ {(DW + 2) {sub}};
      total = op_m + op_b + {{(DW + 1) {1'b0}}, sub};
      value = scale ? total[DW+1:1] + {{DW{1'b0}}, total[1] & total[0]} : total[DW:0];
      if (value[DW] != value[DW-1]) add_round = {1'b1, value[DW], {(DW - 1) {~value[DW]}}};
      else add_round = {1'b0, value[DW-1:0]};
    end
  endfunction

  // m is the kept sample, x the new one; returns {saturated, kept, output}
  function [2*XW:0] butterfly;
    input [XW-1:0] m;
    input [XW-1:0] x;
    input compute;
    input rotate;
    input scale;
    reg [DW-1:0] b_re, b_im;
    reg sub_re, sub_im;
    reg [DW:0] out_re, out_im, keep_re, keep_im;
    begin
      b_re = rotate ? x[2*DW-1:DW] : x[DW-1:0];
      b_im = rotate ? x[DW-1:0] : x[2*DW-1:DW];
      sub_re = rotate & (INVERSE != 0);
      sub_im = rotate & (INVERSE == 0);
      out_re = add_round(m[DW-1:0], b_re, sub_re, scale);
      out_im = add_round(m[2*DW-1:DW], b_im, sub_im, scale);
      keep_re = add_round(m[DW-1:0], b_re, ~sub_re, scale);
      keep_im = add_round(m[2*DW-1:DW], b_im, ~sub_im, scale);
      if (compute)
        butterfly = {
          out_re[DW] | out_im[DW] | keep_re[DW] | keep_im[DW],
          keep_im[DW-1:0],
          keep_re[DW-1:0],
          out_im[DW-1:0],
          out_re[DW-1:0]
        };
      else butterfly = {1'b0, x, m};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Job side-band beside the memory
  // --------------------------------------------------------------------------
  // Only the sample values are kept. The side-band of the current and the
  // previous job is held here, with asat as the OR over each job.
  reg [SW-1:0] bf_job_cur_q, bf_job_prev_q;
  reg bf_asat_cur_q, bf_asat_prev_q;

  // x at the butterfly with its side-band, the output's job and position
  // flags from the input, and the saturation of this butterfly
  function [SW-1:0] job_sb;
    input [SW-1:0] x_sb;
    input [SW-1:0] cur_sb;
    input [SW-1:0] prev_sb;
    input cur_asat;
    input prev_asat;
    input out_cur;
    input out_first;
    input out_last;
    input sat;
    reg [SW-1:0] word;
    reg asat;
    begin
      if (x_sb[MDT_SB_FIRST]) begin
        word = cur_sb;
        asat = cur_asat;
      end else if (out_cur) begin
        word = cur_sb;
        asat = cur_asat | x_sb[MDT_SB_ASAT] | sat;
      end else begin
        word = prev_sb;
        asat = prev_asat;
      end
      word[MDT_SB_FIRST] = out_first;
      word[MDT_SB_LAST] = out_last;
      word[MDT_SB_ASAT] = asat;
      job_sb = word;
    end
  endfunction

  // job registers as seen after a butterfly sample x
  wire bf_job_x_step;
  wire [SW-1:0] bf_job_x_sb;
  wire bf_job_x_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_job_cur_q   <= {SW{1'b0}};
      bf_job_prev_q  <= {SW{1'b0}};
      bf_asat_cur_q  <= 1'b0;
      bf_asat_prev_q <= 1'b0;
    end else if (bf_job_x_step) begin
      if (bf_job_x_sb[MDT_SB_FIRST]) begin
        bf_job_prev_q  <= bf_job_cur_q;
        bf_asat_prev_q <= bf_asat_cur_q;
        bf_job_cur_q   <= bf_job_x_sb;
        bf_asat_cur_q  <= bf_job_x_sb[MDT_SB_ASAT];
      end else begin
        bf_asat_cur_q <= bf_asat_cur_q | bf_job_x_sb[MDT_SB_ASAT] | bf_job_x_sat;
      end
    end
  end

  wire [KW-1:0] bf_in_word = {bf_in_sb, bf_in_im, bf_in_re};

  reg bf_out_valid_q;
  reg [KW-1:0] bf_out_word_q;

  // RAM requests, seen by the bound checker
  wire bf_fb_rd_req;
  wire bf_fb_wr_now;
  wire bf_fb_wr_held;
  wire bf_fb_wr_ready;
  reg [CFG_W-1:0] bf_out_cfg_q;

  generate
    if (!USE_RAM) begin : g_flop

      // ----------------------------------------------------------------------
      // Feedback shift register
      // ----------------------------------------------------------------------
      // The memory is not reset. Its tail is only used once the stage is
      // primed, so before that zero is fed in to keep unknowns out of the
      // kept sample of a gate netlist.
      reg [XW-1:0] bf_fb_mem[0:DELAY-1];
      wire [XW-1:0] bf_fb_tail = bf_primed ? bf_fb_mem[DELAY-1] : {XW{1'b0}};
      wire [2*XW:0] bf_fb_result = butterfly(
          bf_fb_tail, bf_in_word[XW-1:0], bf_ctl_compute, bf_ctl_rotate, bf_ctl_scale
      );
      wire bf_fb_sat = bf_fb_result[2*XW];
      wire [SW-1:0] bf_fb_out_sb = job_sb(
          bf_in_sb,
          bf_job_cur_q,
          bf_job_prev_q,
          bf_asat_cur_q,
          bf_asat_prev_q,
          bf_tag_out_cur,
          bf_tag_out_first,
          bf_tag_out_last,
          bf_fb_sat
      );

      assign bf_job_x_step = bf_step;
      assign bf_job_x_sb   = bf_in_sb;
      assign bf_job_x_sat  = bf_fb_sat;
      integer i;

      always @(posedge clk) begin
        if (bf_step) begin
          bf_fb_mem[0] <= bf_fb_result[2*XW-1:XW];
          for (i = 1; i < DELAY; i = i + 1) bf_fb_mem[i] <= bf_fb_mem[i-1];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) bf_out_valid_q <= 1'b0;
        else bf_out_valid_q <= bf_in_valid & bf_ctl_emit;
      end

      always @(posedge clk) begin
        if (bf_in_valid) begin
          bf_out_word_q <= bf_cur_active ? {bf_fb_out_sb, bf_fb_result[XW-1:0]} : bf_in_word;
          bf_out_cfg_q  <= {bf_cur_coded, bf_cur_size};
        end
      end

      assign bf_fb_rd_req   = 1'b0;
      assign bf_fb_wr_now   = 1'b0;
      assign bf_fb_wr_held  = 1'b0;
      assign bf_fb_wr_ready = 1'b0;

    end else begin : g_ram

      // ----------------------------------------------------------------------
      // Feedback RAM, two samples a word, even reads and odd writes
      // ----------------------------------------------------------------------
      wire [WORD_AW-1:0] bf_word_cur = bf_addr_cur[ADDR_W-1:1];
      wire bf_rd_req = bf_step & ~bf_addr_cur[0];

      reg bf_valid_s1, bf_valid_s2;
      reg [KW-1:0] bf_word_s1, bf_word_s2;
      reg [CFG_W-1:0] bf_cfg_s1, bf_cfg_s2;
      reg bf_active_s1, bf_emit_s1, bf_compute_s1, bf_rotate_s1, bf_scale_s1, bf_half_s1;
      reg bf_active_s2, bf_emit_s2, bf_compute_s2, bf_rotate_s2, bf_scale_s2, bf_half_s2;
      reg bf_out_cur_s1, bf_out_first_s1, bf_out_last_s1;
      reg bf_out_cur_s2, bf_out_first_s2, bf_out_last_s2;
      reg bf_primed_s1, bf_primed_s2;
      reg [WORD_AW-1:0] bf_addr_s1, bf_addr_s2;
      reg bf_rd_back;
      reg [2*XW-1:0] bf_rd_word_q;
      reg [XW-1:0] bf_wr_low_q;
      reg bf_wr_pend_q;
      reg [WORD_AW-1:0] bf_wr_pend_addr_q;
      reg [2*XW-1:0] bf_wr_pend_data_q;
      wire [2*XW-1:0] bf_ram_rdata;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bf_valid_s1 <= 1'b0;
          bf_valid_s2 <= 1'b0;
          bf_rd_back  <= 1'b0;
        end else begin
          bf_valid_s1 <= bf_in_valid;
          bf_valid_s2 <= bf_valid_s1;
          bf_rd_back  <= bf_rd_req;
        end
      end

      always @(posedge clk) begin
        bf_word_s1      <= bf_in_word;
        bf_cfg_s1       <= {bf_cur_coded, bf_cur_size};
        bf_active_s1    <= bf_cur_active;
        bf_emit_s1      <= bf_ctl_emit;
        bf_compute_s1   <= bf_ctl_compute;
        bf_rotate_s1    <= bf_ctl_rotate;
        bf_scale_s1     <= bf_ctl_scale;
        bf_half_s1      <= bf_addr_cur[0];
        bf_addr_s1      <= bf_word_cur;
        bf_out_cur_s1   <= bf_tag_out_cur;
        bf_out_first_s1 <= bf_tag_out_first;
        bf_out_last_s1  <= bf_tag_out_last;
        bf_primed_s1    <= bf_primed;
        bf_word_s2      <= bf_word_s1;
        bf_cfg_s2       <= bf_cfg_s1;
        bf_active_s2    <= bf_active_s1;
        bf_emit_s2      <= bf_emit_s1;
        bf_compute_s2   <= bf_compute_s1;
        bf_rotate_s2    <= bf_rotate_s1;
        bf_scale_s2     <= bf_scale_s1;
        bf_half_s2      <= bf_half_s1;
        bf_addr_s2      <= bf_addr_s1;
        bf_out_cur_s2   <= bf_out_cur_s1;
        bf_out_first_s2 <= bf_out_first_s1;
        bf_out_last_s2  <= bf_out_last_s1;
        bf_primed_s2    <= bf_primed_s1;
        if (bf_rd_back) bf_rd_word_q <= bf_ram_rdata;
      end

      // RAM words of a stage that is not yet primed were never written
      wire [XW-1:0] bf_read_s2 = bf_half_s2 ? bf_rd_word_q[2*XW-1:XW] : bf_rd_word_q[XW-1:0];
      wire [XW-1:0] bf_kept_s2 = bf_primed_s2 ? bf_read_s2 : {XW{1'b0}};
      wire [2*XW:0] bf_result_s2 = butterfly(
          bf_kept_s2, bf_word_s2[XW-1:0], bf_compute_s2, bf_rotate_s2, bf_scale_s2
      );
      wire bf_step_s2 = bf_valid_s2 & bf_active_s2;
      wire bf_sat_s2 = bf_result_s2[2*XW];
      wire [SW-1:0] bf_out_sb_s2 = job_sb(
          bf_word_s2[KW-1:XW],
          bf_job_cur_q,
          bf_job_prev_q,
          bf_asat_cur_q,
          bf_asat_prev_q,
          bf_out_cur_s2,
          bf_out_first_s2,
          bf_out_last_s2,
          bf_sat_s2
      );

      assign bf_job_x_step = bf_step_s2;
      assign bf_job_x_sb   = bf_word_s2[KW-1:XW];
      assign bf_job_x_sat  = bf_sat_s2;
      wire bf_wr_ready = bf_step_s2 & bf_half_s2;

      // A write meeting a read waits one cycle; the next read is two samples away
      wire bf_wr_now = bf_wr_pend_q | (bf_wr_ready & ~bf_rd_req);
      wire [WORD_AW-1:0] bf_wr_addr = bf_wr_pend_q ? bf_wr_pend_addr_q : bf_addr_s2;
      wire [2*XW-1:0] bf_wr_data = bf_wr_pend_q ? bf_wr_pend_data_q : {bf_result_s2[2*XW-1:XW], bf_wr_low_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) bf_wr_pend_q <= 1'b0;
        else bf_wr_pend_q <= bf_wr_ready & bf_rd_req;
      end

      always @(posedge clk) begin
        if (bf_step_s2 & ~bf_half_s2) bf_wr_low_q <= bf_result_s2[2*XW-1:XW];
        if (bf_wr_ready & bf_rd_req) begin
          bf_wr_pend_addr_q <= bf_addr_s2;
          bf_wr_pend_data_q <= {bf_result_s2[2*XW-1:XW], bf_wr_low_q};
        end
      end

      assign bf_fb_rd_req   = bf_rd_req;
      assign bf_fb_wr_now   = bf_wr_now;
      assign bf_fb_wr_held  = bf_wr_pend_q;
      assign bf_fb_wr_ready = bf_wr_ready;

      mdt_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(2 * XW)
      ) u_fb_ram (
          .clk      (clk),
          .rst_n    (rst_n),
          .ram_en   (bf_rd_req | bf_wr_now),
          .ram_we   (bf_wr_now),
          .ram_addr (bf_wr_now ? bf_wr_addr : bf_word_cur),
          .ram_wdata(bf_wr_data),
          .ram_rdata(bf_ram_rdata)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) bf_out_valid_q <= 1'b0;
        else bf_out_valid_q <= bf_valid_s2 & bf_emit_s2;
      end

      always @(posedge clk) begin
        if (bf_valid_s2) begin
          bf_out_word_q <= bf_active_s2 ? {bf_out_sb_s2, bf_result_s2[XW-1:0]} : bf_word_s2;
          bf_out_cfg_q  <= bf_cfg_s2;
        end
      end

    end
  endgenerate

  assign bf_out_valid = bf_out_valid_q;
  assign bf_out_re = bf_out_word_q[DW-1:0];
  assign bf_out_im = bf_out_word_q[2*DW-1:DW];
  assign bf_out_sb = bf_out_word_q[KW-1:2*DW];
  assign bf_out_cfg = bf_out_cfg_q;

endmodule
