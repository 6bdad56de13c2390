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
    sch_snap,
    xsp_valid,
    xsp_re,
    xsp_im,
    xsp_sb
);

  `include "mdt_defs.vh"

  parameter MAX_BINS = 2048;

  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;
  localparam WORDS = MAX_BINS / 2;
  localparam WORD_AW = $clog2(WORDS);
  localparam PW = 2 * DW + 2;
  localparam SHIFT_W = 6;
  localparam [SHIFT_W-1:0] TPL_GAIN = 2;

  input wire clk;
  input wire rst_n;
  input wire ffw_valid;
  input wire [DW-1:0] ffw_re;
  input wire [DW-1:0] ffw_im;
  input wire [SW-1:0] ffw_sb;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire xsp_valid;
  output wire [DW-1:0] xsp_re;
  output wire [DW-1:0] xsp_im;
  output wire [SW-1:0] xsp_sb;

  // --------------------------------------------------------------------------
  // Settings and bin position
  // --------------------------------------------------------------------------
  wire in_first = ffw_sb[MDT_SB_FIRST];
  wire load = ffw_valid & in_first;
  wire [MDT_SNAP_W-1:0] snap_sel = ffw_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                         sch_snap[MDT_SNAP_W-1:0];
  reg cfg_coded;
  reg [SHIFT_W-1:0] cfg_shift;
  wire cur_coded = load ? snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED] : cfg_coded;
  wire [SHIFT_W-1:0] snap_shift = {1'b0, snap_sel[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W]} + TPL_GAIN;
  wire [SHIFT_W-1:0] cur_shift = load ? snap_shift : cfg_shift;

  reg [MDT_BIN_W-1:0] bin_q;
  wire [MDT_BIN_W-1:0] bin_cur = in_first ? {MDT_BIN_W{1'b0}} : bin_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_coded <= 1'b0;
      cfg_shift <= {SHIFT_W{1'b0}};
      bin_q     <= {MDT_BIN_W{1'b1}};
    end else if (ffw_valid) begin
      cfg_coded <= cur_coded;
      cfg_shift <= cur_shift;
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
  reg [SHIFT_W-1:0] shift_s1, shift_s2, shift_s3, shift_s4, shift_s5, shift_s6;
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
    x_s1     <= {ffw_im, ffw_re};
    sb_s1    <= in_sb_mark;
    mode_s1  <= in_mode;
    shift_s1 <= cur_shift;
    half_s1  <= bin_cur[0];
    x_s2     <= x_s1;
    sb_s2    <= sb_s1;
    mode_s2  <= mode_s1;
    shift_s2 <= shift_s1;
    half_s2  <= half_s1;
    x_s3     <= x_s2;
    sb_s3    <= sb_s2;
    mode_s3  <= mode_s2;
    shift_s3 <= shift_s2;
    x_s4     <= x_s3;
    sb_s4    <= sb_s3;
    mode_s4  <= mode_s3;
    shift_s4 <= shift_s3;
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
  // Sum, rounding, shift and saturation
  // --------------------------------------------------------------------------
  // the shift is at least TPL_GAIN, so the rounding bit always exists
  reg [PW-1:0] prod_re_s5, prod_im_s5;
  reg [PW-1:0] bias_re_s6, bias_im_s6;
  wire [PW-1:0] round_bit = {{(PW - 1) {1'b0}}, 1'b1} << (shift_s5 - 1'b1);

  always @(posedge clk) begin
    prod_re_s5 <= {m1[2*DW], m1} + {m3[2*DW], m3};
    prod_im_s5 <= {m2[2*DW], m2} + {m3[2*DW], m3};
    x_s5       <= x_s4;
    sb_s5      <= sb_s4;
    mode_s5    <= mode_s4;
    shift_s5   <= shift_s4;
    bias_re_s6 <= prod_re_s5 + round_bit;
    bias_im_s6 <= prod_im_s5 + round_bit;
    x_s6       <= x_s5;
    sb_s6      <= sb_s5;
    mode_s6    <= mode_s5;
    shift_s6   <= shift_s5;
  end

  function [DW:0] shift_sat;
    input [PW-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg [PW-1:0] shifted;
    reg [PW-1:DW-1] top;
    begin
      shifted = $unsigned($signed(value) >>> shift);
      top = shifted[PW-1:DW-1];
      if ((&top) | ~(|top)) shift_sat = {1'b0, shifted[DW-1:0]};
      else shift_sat = {1'b1, shifted[PW-1], {(DW - 1) {~shifted[PW-1]}}};
    end
  endfunction

  wire [DW:0] sat_re = shift_sat(bias_re_s6, shift_s6);
  wire [DW:0] sat_im = shift_sat(bias_im_s6, shift_s6);

  reg [2*DW-1:0] out_x_s7;
  reg [SW-1:0] out_sb_s7;

  always @(posedge clk) begin
    out_sb_s7 <= sb_s6;
    case (mode_s6)
      MODE_MULT: begin
        out_x_s7 <= {sat_im[DW-1:0], sat_re[DW-1:0]};
        out_sb_s7[MDT_SB_ASAT] <= sb_s6[MDT_SB_ASAT] | sat_re[DW] | sat_im[DW];
      end
      MODE_ZERO: out_x_s7 <= {2 * DW{1'b0}};
      default:   out_x_s7 <= x_s6;
    endcase
  end

  assign xsp_valid = valid_s[7];
  assign xsp_re = out_x_s7[DW-1:0];
  assign xsp_im = out_x_s7[2*DW-1:DW];
  assign xsp_sb = out_sb_s7;

endmodule
