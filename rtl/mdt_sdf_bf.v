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
  wire in_first = bf_in_sb[MDT_SB_FIRST];
  wire in_slot = bf_in_sb[MDT_SB_SNAP];
  wire [MDT_SNAP_W-1:0] snap_sel = in_slot ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                             sch_snap[MDT_SNAP_W-1:0];
  wire [MDT_SIZE_W-1:0] snap_size = snap_sel[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  wire snap_coded = snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED];

  reg [MDT_SIZE_W-1:0] cfg_size;
  reg cfg_coded;
  reg cfg_active;

  wire load = bf_in_valid & in_first;
  wire [MDT_SIZE_W-1:0] cur_size = load ? snap_size : cfg_size;
  wire cur_coded = load ? snap_coded : cfg_coded;
  wire [TAG_W-1:0] in_tag = bf_in_sb[SW-1-:TAG_W];
  wire cur_scale = bf_scale_tab[in_tag];
  wire [3:0] cur_log = 4'd8 + {2'b00, cur_size};
  wire cur_active = (cur_log > STAGE_NUM);
  wire activate = load & cur_active & ~cfg_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_size   <= MDT_SIZE_2048;
      cfg_coded  <= 1'b0;
      cfg_active <= 1'b0;
    end else if (load) begin
      cfg_size   <= snap_size;
      cfg_coded  <= snap_coded;
      cfg_active <= cur_active;
    end
  end

  // --------------------------------------------------------------------------
  // Position, address, priming and job counters
  // --------------------------------------------------------------------------
  // pos_next_q holds the position of the next sample, so the phase controls
  // leave a register through one multiplexer.
  reg [POS_W-1:0] pos_next_q;
  reg [ADDR_W-1:0] addr_q;
  reg [CNT_W-1:0] fill_q;
  reg [CNT_W-1:0] since_q;

  wire [POS_W-1:0] pos_cur = in_first ? {POS_W{1'b0}} : pos_next_q;
  wire [ADDR_W-1:0] addr_cur = activate ? {ADDR_W{1'b0}} : addr_q;
  wire [CNT_W-1:0] fill_cur = activate ? {CNT_W{1'b0}} : fill_q;
  wire primed = (fill_cur == DELAY[CNT_W-1:0]);
  wire step = bf_in_valid & cur_active;

  // Samples since the job's first, held at D + 1. The output is the sample
  // D inputs back, so it belongs to the current job from count D on.
  wire [CNT_W-1:0] since_cur = in_first ? {CNT_W{1'b0}} : since_q;
  wire since_full = (since_cur > DELAY[CNT_W-1:0]);
  wire tag_out_cur = (since_cur >= DELAY[CNT_W-1:0]);
  wire tag_out_first = (since_cur == DELAY[CNT_W-1:0]);
  wire tag_out_last = (since_cur == DELAY_LESS[CNT_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_next_q <= {POS_W{1'b0}};
      addr_q <= {ADDR_W{1'b0}};
      fill_q <= {CNT_W{1'b0}};
      since_q <= {CNT_W{1'b0}};
    end else if (bf_in_valid) begin
      pos_next_q <= pos_cur + 1'b1;
      if (cur_active) begin
        addr_q <= (addr_cur == LAST_ADDR) ? {ADDR_W{1'b0}} : addr_cur + 1'b1;
        if (!primed) fill_q <= fill_cur + 1'b1;
        since_q <= since_full ? since_cur : since_cur + 1'b1;
      end
    end
  end

  // PULSE holds the stage in its fill phase
  wire ctl_compute = cur_coded & pos_cur[STAGE];
  wire ctl_rotate;
  generate
    if (INVERSE) begin : g_rot_inv
      if (STAGE >= 1) begin : g_rot
        assign ctl_rotate = (cur_size[0] != STAGE_ODD) & pos_cur[STAGE-1];
      end else begin : g_norot
        assign ctl_rotate = 1'b0;
      end
    end else begin : g_rot_fwd
      if (STAGE + 1 < POS_W) begin : g_rot
        assign ctl_rotate = (cur_size[0] == STAGE_ODD) & pos_cur[STAGE+1];
      end else begin : g_norot
        assign ctl_rotate = 1'b0;
      end
    end
  endgenerate
  wire ctl_scale = cur_coded & cur_scale;
  wire ctl_emit = ~cur_active | primed;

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
  reg [SW-1:0] job_cur_q, job_prev_q;
  reg asat_cur_q, asat_prev_q;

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
  wire job_x_step;
  wire [SW-1:0] job_x_sb;
  wire job_x_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cur_q   <= {SW{1'b0}};
      job_prev_q  <= {SW{1'b0}};
      asat_cur_q  <= 1'b0;
      asat_prev_q <= 1'b0;
    end else if (job_x_step) begin
      if (job_x_sb[MDT_SB_FIRST]) begin
        job_prev_q  <= job_cur_q;
        asat_prev_q <= asat_cur_q;
        job_cur_q   <= job_x_sb;
        asat_cur_q  <= job_x_sb[MDT_SB_ASAT];
      end else begin
        asat_cur_q <= asat_cur_q | job_x_sb[MDT_SB_ASAT] | job_x_sat;
      end
    end
  end

  wire [KW-1:0] in_word = {bf_in_sb, bf_in_im, bf_in_re};

  reg out_valid_q;
  reg [KW-1:0] out_word_q;

  // RAM requests, seen by the bound checker
  wire fb_rd_req;
  wire fb_wr_now;
  wire fb_wr_held;
  wire fb_wr_ready;
  reg [CFG_W-1:0] out_cfg_q;

  generate
    if (!USE_RAM) begin : g_flop

      // ----------------------------------------------------------------------
      // Feedback shift register
      // ----------------------------------------------------------------------
      // The memory is not reset. Its tail is only used once the stage is
      // primed, so before that zero is fed in to keep unknowns out of the
      // kept sample of a gate netlist.
      reg [XW-1:0] fb_mem[0:DELAY-1];
      wire [XW-1:0] fb_tail = primed ? fb_mem[DELAY-1] : {XW{1'b0}};
      wire [2*XW:0] fb_result = butterfly(
          fb_tail, in_word[XW-1:0], ctl_compute, ctl_rotate, ctl_scale
      );
      wire fb_sat = fb_result[2*XW];
      wire [SW-1:0] fb_out_sb = job_sb(
          bf_in_sb,
          job_cur_q,
          job_prev_q,
          asat_cur_q,
          asat_prev_q,
          tag_out_cur,
          tag_out_first,
          tag_out_last,
          fb_sat
      );

      assign job_x_step = step;
      assign job_x_sb   = bf_in_sb;
      assign job_x_sat  = fb_sat;
      integer i;

      always @(posedge clk) begin
        if (step) begin
          fb_mem[0] <= fb_result[2*XW-1:XW];
          for (i = 1; i < DELAY; i = i + 1) fb_mem[i] <= fb_mem[i-1];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) out_valid_q <= 1'b0;
        else out_valid_q <= bf_in_valid & ctl_emit;
      end

      always @(posedge clk) begin
        if (bf_in_valid) begin
          out_word_q <= cur_active ? {fb_out_sb, fb_result[XW-1:0]} : in_word;
          out_cfg_q  <= {cur_coded, cur_size};
        end
      end

      assign fb_rd_req   = 1'b0;
      assign fb_wr_now   = 1'b0;
      assign fb_wr_held  = 1'b0;
      assign fb_wr_ready = 1'b0;

    end else begin : g_ram

      // ----------------------------------------------------------------------
      // Feedback RAM, two samples a word, even reads and odd writes
      // ----------------------------------------------------------------------
      wire [WORD_AW-1:0] word_cur = addr_cur[ADDR_W-1:1];
      wire rd_req = step & ~addr_cur[0];

      reg s1_valid, s2_valid;
      reg [KW-1:0] s1_word, s2_word;
      reg [CFG_W-1:0] s1_cfg, s2_cfg;
      reg s1_active, s1_emit, s1_compute, s1_rotate, s1_scale, s1_half;
      reg s2_active, s2_emit, s2_compute, s2_rotate, s2_scale, s2_half;
      reg s1_out_cur, s1_out_first, s1_out_last;
      reg s2_out_cur, s2_out_first, s2_out_last;
      reg s1_primed, s2_primed;
      reg [WORD_AW-1:0] s1_addr, s2_addr;
      reg rd_back;
      reg [2*XW-1:0] rd_word_q;
      reg [XW-1:0] wr_low_q;
      reg wr_pend_q;
      reg [WORD_AW-1:0] wr_pend_addr_q;
      reg [2*XW-1:0] wr_pend_data_q;
      wire [2*XW-1:0] ram_rdata;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid <= 1'b0;
          s2_valid <= 1'b0;
          rd_back  <= 1'b0;
        end else begin
          s1_valid <= bf_in_valid;
          s2_valid <= s1_valid;
          rd_back  <= rd_req;
        end
      end

      always @(posedge clk) begin
        s1_word      <= in_word;
        s1_cfg       <= {cur_coded, cur_size};
        s1_active    <= cur_active;
        s1_emit      <= ctl_emit;
        s1_compute   <= ctl_compute;
        s1_rotate    <= ctl_rotate;
        s1_scale     <= ctl_scale;
        s1_half      <= addr_cur[0];
        s1_addr      <= word_cur;
        s1_out_cur   <= tag_out_cur;
        s1_out_first <= tag_out_first;
        s1_out_last  <= tag_out_last;
        s1_primed    <= primed;
        s2_word      <= s1_word;
        s2_cfg       <= s1_cfg;
        s2_active    <= s1_active;
        s2_emit      <= s1_emit;
        s2_compute   <= s1_compute;
        s2_rotate    <= s1_rotate;
        s2_scale     <= s1_scale;
        s2_half      <= s1_half;
        s2_addr      <= s1_addr;
        s2_out_cur   <= s1_out_cur;
        s2_out_first <= s1_out_first;
        s2_out_last  <= s1_out_last;
        s2_primed    <= s1_primed;
        if (rd_back) rd_word_q <= ram_rdata;
      end

      // RAM words of a stage that is not yet primed were never written
      wire [XW-1:0] s2_read = s2_half ? rd_word_q[2*XW-1:XW] : rd_word_q[XW-1:0];
      wire [XW-1:0] s2_kept = s2_primed ? s2_read : {XW{1'b0}};
      wire [2*XW:0] s2_result = butterfly(
          s2_kept, s2_word[XW-1:0], s2_compute, s2_rotate, s2_scale
      );
      wire s2_step = s2_valid & s2_active;
      wire s2_sat = s2_result[2*XW];
      wire [SW-1:0] s2_out_sb = job_sb(
          s2_word[KW-1:XW],
          job_cur_q,
          job_prev_q,
          asat_cur_q,
          asat_prev_q,
          s2_out_cur,
          s2_out_first,
          s2_out_last,
          s2_sat
      );

      assign job_x_step = s2_step;
      assign job_x_sb   = s2_word[KW-1:XW];
      assign job_x_sat  = s2_sat;
      wire wr_ready = s2_step & s2_half;

      // A write meeting a read waits one cycle; the next read is two samples away
      wire wr_now = wr_pend_q | (wr_ready & ~rd_req);
      wire [WORD_AW-1:0] wr_addr = wr_pend_q ? wr_pend_addr_q : s2_addr;
      wire [2*XW-1:0] wr_data = wr_pend_q ? wr_pend_data_q : {s2_result[2*XW-1:XW], wr_low_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) wr_pend_q <= 1'b0;
        else wr_pend_q <= wr_ready & rd_req;
      end

      always @(posedge clk) begin
        if (s2_step & ~s2_half) wr_low_q <= s2_result[2*XW-1:XW];
        if (wr_ready & rd_req) begin
          wr_pend_addr_q <= s2_addr;
          wr_pend_data_q <= {s2_result[2*XW-1:XW], wr_low_q};
        end
      end

      assign fb_rd_req   = rd_req;
      assign fb_wr_now   = wr_now;
      assign fb_wr_held  = wr_pend_q;
      assign fb_wr_ready = wr_ready;

      mdt_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(2 * XW)
      ) u_fb_ram (
          .clk      (clk),
          .rst_n    (rst_n),
          .ram_en   (rd_req | wr_now),
          .ram_we   (wr_now),
          .ram_addr (wr_now ? wr_addr : word_cur),
          .ram_wdata(wr_data),
          .ram_rdata(ram_rdata)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) out_valid_q <= 1'b0;
        else out_valid_q <= s2_valid & s2_emit;
      end

      always @(posedge clk) begin
        if (s2_valid) begin
          out_word_q <= s2_active ? {s2_out_sb, s2_result[XW-1:0]} : s2_word;
          out_cfg_q  <= s2_cfg;
        end
      end

    end
  endgenerate

  assign bf_out_valid = out_valid_q;
  assign bf_out_re = out_word_q[DW-1:0];
  assign bf_out_im = out_word_q[2*DW-1:DW];
  assign bf_out_sb = out_word_q[KW-1:2*DW];
  assign bf_out_cfg = out_cfg_q;

endmodule
