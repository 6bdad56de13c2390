// ============================================================================
// mdt_xsp.v : product with the conjugate template spectrum
// ============================================================================

module mdt_xsp (
    clk,
    rst_n,
    ffw_valid,
    ffw_re,
    ffw_im,
    ffw_sb,
    ffw_plan,
    sch_snap,
    xsp_valid,
    xsp_re,
    xsp_im,
    xsp_sb,
    xsp_plan
);

  `include "mdt_defs.vh"

  parameter MAX_BINS = 2048;

  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;
  localparam WORDS = MAX_BINS / 2;
  localparam WORD_AW = $clog2(WORDS);
  localparam IW = MDT_IDATA_W;
  localparam FW = MDT_IFRAC_W;
  localparam PW = 2 * DW + 2;
  localparam BW = PW + FW + 2;
  localparam NW = MDT_STAGES;
  localparam SHIFT_W = 6;
  localparam PLAN_W = NW + SHIFT_W;
  localparam [SHIFT_W-1:0] SHIFT_MAX = BW - 1;

  input wire clk;
  input wire rst_n;
  input wire ffw_valid;
  input wire [DW-1:0] ffw_re;
  input wire [DW-1:0] ffw_im;
  input wire [SW-1:0] ffw_sb;
  input wire [PLAN_W-1:0] ffw_plan;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire xsp_valid;
  output wire [IW-1:0] xsp_re;
  output wire [IW-1:0] xsp_im;
  output wire [SW-1:0] xsp_sb;
  output wire [PLAN_W-1:0] xsp_plan;

  // --------------------------------------------------------------------------
  // Settings and bin position
  // --------------------------------------------------------------------------
  wire in_first = ffw_sb[MDT_SB_FIRST];
  wire load = ffw_valid & in_first;
  wire [MDT_SNAP_W-1:0] snap_sel = ffw_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                         sch_snap[MDT_SNAP_W-1:0];
  reg cfg_coded;
  reg [SHIFT_W-1:0] cfg_shift;
  reg [PLAN_W-1:0] cfg_plan;
  wire cur_coded = load ? snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED] : cfg_coded;

  reg [MDT_BIN_W-1:0] bin_q;
  wire [MDT_BIN_W-1:0] bin_cur = in_first ? {MDT_BIN_W{1'b0}} : bin_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_coded <= 1'b0;
      bin_q     <= {MDT_BIN_W{1'b1}};
    end else if (ffw_valid) begin
      cfg_coded <= cur_coded;
      bin_q     <= bin_cur;
    end
  end

  wire [1:0] in_job = ffw_sb[MDT_SB_JOB_LSB+:2];
  wire is_tpl = ffw_valid & cur_coded & (in_job == MDT_JOB_TPL);
  wire is_data = ffw_valid & cur_coded & (in_job == MDT_JOB_DATA);
  wire is_flush = ffw_valid & cur_coded & (in_job == MDT_JOB_FLUSH);

  // --------------------------------------------------------------------------
  // Template store: conjugate, two bins a word, written by the odd bin
  // --------------------------------------------------------------------------
  wire neg_over = (ffw_im == {1'b1, {(DW - 1) {1'b0}}});
  wire [DW-1:0] conj_im = neg_over ? {1'b0, {(DW - 1) {1'b1}}} : (~ffw_im + 1'b1);
  wire [2*DW-1:0] conj_bin = {conj_im, ffw_re};

  reg [2*DW-1:0] tpl_low_q;
  reg tpl_sat_q;
  wire tpl_sat_bin = ffw_sb[MDT_SB_ASAT] | neg_over;

  always @(posedge clk) begin
    if (is_tpl & ~bin_cur[0]) tpl_low_q <= conj_bin;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tpl_sat_q <= 1'b0;
    else if (is_tpl) tpl_sat_q <= (in_first ? 1'b0 : tpl_sat_q) | tpl_sat_bin;
  end

  wire tpl_wr = is_tpl & bin_cur[0];
  wire tpl_rd = is_data & ~bin_cur[0];
  wire [4*DW-1:0] ram_rdata;

  mdt_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(4 * DW)
  ) u_tpl_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (tpl_wr | tpl_rd),
      .ram_we   (tpl_wr),
      .ram_addr (bin_cur[WORD_AW:1]),
      .ram_wdata({conj_bin, tpl_low_q}),
      .ram_rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Sample pipeline
  // --------------------------------------------------------------------------
  localparam MODE_PASS = 2'd0;
  localparam MODE_MULT = 2'd1;
  localparam MODE_ZERO = 2'd2;

  wire [1:0] in_mode = is_data ? MODE_MULT : is_flush ? MODE_ZERO : MODE_PASS;
  wire in_out_valid = ffw_valid & ~is_tpl;
  wire [SW-1:0] in_sb_mark = ffw_sb | ({{(SW - 1) {1'b0}}, is_data & tpl_sat_q} << MDT_SB_ASAT);

  reg [7:1] valid_s;
  reg [2*DW-1:0] x_s1, x_s2, x_s3, x_s4, x_s5, x_s6;
  reg [SW-1:0] sb_s1, sb_s2, sb_s3, sb_s4, sb_s5, sb_s6;
  reg [1:0] mode_s1, mode_s2, mode_s3, mode_s4, mode_s5, mode_s6;
  reg [SHIFT_W-1:0] shift_s5, shift_s6;
  reg half_s1, half_s2, rd_back;
  reg [4*DW-1:0] rd_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= 7'd0;
      rd_back <= 1'b0;
    end else begin
      valid_s <= {valid_s[6:1], in_out_valid};
      rd_back <= tpl_rd;
    end
  end

  always @(posedge clk) begin
    x_s1    <= {ffw_im, ffw_re};
    sb_s1   <= in_sb_mark;
    mode_s1 <= in_mode;
    half_s1 <= bin_cur[0];
    x_s2    <= x_s1;
    sb_s2   <= sb_s1;
    mode_s2 <= mode_s1;
    half_s2 <= half_s1;
    x_s3    <= x_s2;
    sb_s3   <= sb_s2;
    mode_s3 <= mode_s2;
    x_s4    <= x_s3;
    sb_s4   <= sb_s3;
    mode_s4 <= mode_s3;
    if (rd_back) rd_word_q <= ram_rdata;
  end

  // --------------------------------------------------------------------------
  // Three-multiplier product
  // --------------------------------------------------------------------------
  wire [2*DW-1:0] tpl_bin = half_s2 ? rd_word_q[4*DW-1:2*DW] : rd_word_q[2*DW-1:0];
  wire signed [DW-1:0] c_re = $signed(tpl_bin[DW-1:0]);
  wire signed [DW-1:0] c_im = $signed(tpl_bin[2*DW-1:DW]);
  wire signed [DW-1:0] x_re = $signed(x_s2[DW-1:0]);
  wire signed [DW-1:0] x_im = $signed(x_s2[2*DW-1:DW]);
  wire signed [DW:0] a1 = $signed({x_re[DW-1], x_re}) - $signed({x_im[DW-1], x_im});
  wire signed [DW:0] a2 = $signed({x_re[DW-1], x_re}) + $signed({x_im[DW-1], x_im});
  wire signed [DW:0] c_diff = $signed({c_re[DW-1], c_re}) - $signed({c_im[DW-1], c_im});
  wire signed [2*DW:0] m1, m2, m3;

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(DW)
  ) u_mul_re (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (a1),
      .mul_b (c_re),
      .mul_p (m1)
  );

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(DW)
  ) u_mul_im (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (a2),
      .mul_b (c_im),
      .mul_p (m2)
  );

  mdt_mul2 #(
      .A_W(DW),
      .B_W(DW + 1)
  ) u_mul_common (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (x_im),
      .mul_b (c_diff),
      .mul_p (m3)
  );

  // --------------------------------------------------------------------------
  // Plan word, taken late
  // --------------------------------------------------------------------------
  // The product shift of a data job may depend on the template spectrum
  // that has just left mdt_ffw, so mdt_ffw completes it a few cycles after
  // the job's first sample. The shift is read when that sample reaches s4
  // and the inverse mask when it reaches s6; ffw_plan then still shows the
  // same job. Shifts past the product width all give zero and are clamped.
  wire [SHIFT_W-1:0] plan_shift = ffw_plan[PLAN_W-1:NW];
  wire [SHIFT_W-1:0] late_shift = (plan_shift > SHIFT_MAX) ? SHIFT_MAX : plan_shift;
  wire [SHIFT_W-1:0] shift_s4 = sb_s4[MDT_SB_FIRST] ? late_shift : cfg_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shift <= {SHIFT_W{1'b0}};
      cfg_plan  <= {PLAN_W{1'b0}};
    end else begin
      if (valid_s[4] & sb_s4[MDT_SB_FIRST]) cfg_shift <= late_shift;
      if (valid_s[6] & sb_s6[MDT_SB_FIRST]) cfg_plan <= ffw_plan;
    end
  end

  // --------------------------------------------------------------------------
  // Sum, rounding, shift and saturation
  // --------------------------------------------------------------------------
  // 8 P / 2^s with ties to even: add 2^(s-1) - 1 and bit s; no rounding at s = 0
  reg [PW-1:0] prod_re_s5, prod_im_s5;
  reg [BW-1:0] bias_re_s6, bias_im_s6;
  wire shift_some = (shift_s5 != {SHIFT_W{1'b0}});
  wire [BW-1:0] round_base = ({{(BW - 1) {1'b0}}, shift_some} << shift_s5) >> 1;
  wire [BW-1:0] round_less = round_base - {{(BW - 1) {1'b0}}, shift_some};
  wire [BW-1:0] wide_re_s5 = {{2{prod_re_s5[PW-1]}}, prod_re_s5, {FW{1'b0}}};
  wire [BW-1:0] wide_im_s5 = {{2{prod_im_s5[PW-1]}}, prod_im_s5, {FW{1'b0}}};
  wire odd_re = shift_some & wide_re_s5[shift_s5];
  wire odd_im = shift_some & wide_im_s5[shift_s5];

  always @(posedge clk) begin
    prod_re_s5 <= {m1[2*DW], m1} + {m3[2*DW], m3};
    prod_im_s5 <= {m2[2*DW], m2} + {m3[2*DW], m3};
    x_s5       <= x_s4;
    sb_s5      <= sb_s4;
    mode_s5    <= mode_s4;
    shift_s5   <= shift_s4;
    bias_re_s6 <= wide_re_s5 + round_less + {{(BW - 1) {1'b0}}, odd_re};
    bias_im_s6 <= wide_im_s5 + round_less + {{(BW - 1) {1'b0}}, odd_im};
    x_s6       <= x_s5;
    sb_s6      <= sb_s5;
    mode_s6    <= mode_s5;
    shift_s6   <= shift_s5;
  end

  function [IW:0] shift_sat;
    input [BW-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg [BW-1:0] shifted;
    reg [BW-1:IW-1] top;
    begin
      shifted = $unsigned($signed(value) >>> shift);
      top = shifted[BW-1:IW-1];
      if ((&top) | ~(|top)) shift_sat = {1'b0, shifted[IW-1:0]};
      else shift_sat = {1'b1, shifted[BW-1], {(IW - 1) {~shifted[BW-1]}}};
    end
  endfunction

  wire [IW:0] sat_re = shift_sat(bias_re_s6, shift_s6);
  wire [IW:0] sat_im = shift_sat(bias_im_s6, shift_s6);

  // passed samples get the three fraction bits exactly
  wire [IW-1:0] pass_re = {x_s6[DW-1:0], {FW{1'b0}}};
  wire [IW-1:0] pass_im = {x_s6[2*DW-1:DW], {FW{1'b0}}};

  reg [2*IW-1:0] out_x_s7;
  reg [SW-1:0] out_sb_s7;

  always @(posedge clk) begin
    out_sb_s7 <= sb_s6;
    case (mode_s6)
      MODE_MULT: begin
        out_x_s7 <= {sat_im[IW-1:0], sat_re[IW-1:0]};
        out_sb_s7[MDT_SB_ASAT] <= sb_s6[MDT_SB_ASAT] | sat_re[IW] | sat_im[IW];
      end
      MODE_ZERO: out_x_s7 <= {2 * IW{1'b0}};
      default:   out_x_s7 <= {pass_im, pass_re};
    endcase
  end

  assign xsp_valid = valid_s[7];
  assign xsp_re = out_x_s7[IW-1:0];
  assign xsp_im = out_x_s7[2*IW-1:IW];
  assign xsp_sb = out_sb_s7;
  assign xsp_plan = cfg_plan;

endmodule
