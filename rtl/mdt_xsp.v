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
  // Local reset stage
  // --------------------------------------------------------------------------
  wire xsp_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(xsp_rst_n)
  );

  // --------------------------------------------------------------------------
  // Settings and bin position
  // --------------------------------------------------------------------------
  wire xsp_in_first = ffw_sb[MDT_SB_FIRST];
  wire xsp_load = ffw_valid & xsp_in_first;
  wire [MDT_SNAP_W-1:0] xsp_snap_sel = ffw_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                             sch_snap[MDT_SNAP_W-1:0];
  reg xsp_cfg_coded;
  reg [SHIFT_W-1:0] xsp_cfg_shift;
  reg [PLAN_W-1:0] xsp_cfg_plan;
  wire xsp_cur_coded = xsp_load ? xsp_snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED] : xsp_cfg_coded;

  reg [MDT_BIN_W-1:0] xsp_bin_q;
  wire [MDT_BIN_W-1:0] xsp_bin_cur = xsp_in_first ? {MDT_BIN_W{1'b0}} : xsp_bin_q + 1'b1;

  always @(posedge clk or negedge xsp_rst_n) begin
    if (!xsp_rst_n) begin
      xsp_cfg_coded <= 1'b0;
      xsp_bin_q     <= {MDT_BIN_W{1'b1}};
    end else if (ffw_valid) begin
      xsp_cfg_coded <= xsp_cur_coded;
      xsp_bin_q     <= xsp_bin_cur;
    end
  end

  wire [1:0] xsp_in_job = ffw_sb[MDT_SB_JOB_LSB+:2];
  wire xsp_is_tpl = ffw_valid & xsp_cur_coded & (xsp_in_job == MDT_JOB_TPL);
  wire xsp_is_data = ffw_valid & xsp_cur_coded & (xsp_in_job == MDT_JOB_DATA);
  wire xsp_is_flush = ffw_valid & xsp_cur_coded & (xsp_in_job == MDT_JOB_FLUSH);

  // --------------------------------------------------------------------------
  // Template store: conjugate, two bins a word, written by the odd bin
  // --------------------------------------------------------------------------
  wire xsp_neg_over = (ffw_im == {1'b1, {(DW - 1) {1'b0}}});
  wire [DW-1:0] xsp_conj_im = xsp_neg_over ? {1'b0, {(DW - 1) {1'b1}}} : (~ffw_im + 1'b1);
  wire [2*DW-1:0] xsp_conj_bin = {xsp_conj_im, ffw_re};

  reg [2*DW-1:0] xsp_tpl_low_q;
  reg xsp_tpl_sat_q;
  wire xsp_tpl_sat_bin = ffw_sb[MDT_SB_ASAT] | xsp_neg_over;

  always @(posedge clk) begin
    if (xsp_is_tpl & ~xsp_bin_cur[0]) xsp_tpl_low_q <= xsp_conj_bin;
  end

  always @(posedge clk or negedge xsp_rst_n) begin
    if (!xsp_rst_n) xsp_tpl_sat_q <= 1'b0;
    else if (xsp_is_tpl) xsp_tpl_sat_q <= (xsp_in_first ? 1'b0 : xsp_tpl_sat_q) | xsp_tpl_sat_bin;
  end

  wire xsp_tpl_wr = xsp_is_tpl & xsp_bin_cur[0];
  wire xsp_tpl_rd = xsp_is_data & ~xsp_bin_cur[0];
  wire [4*DW-1:0] xsp_ram_rdata;

  mdt_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(4 * DW)
  ) u_tpl_ram (
      .clk      (clk),
      .rst_n    (xsp_rst_n),
      .ram_en   (xsp_tpl_wr | xsp_tpl_rd),
      .ram_we   (xsp_tpl_wr),
      .ram_addr (xsp_bin_cur[WORD_AW:1]),
      .ram_wdata({xsp_conj_bin, xsp_tpl_low_q}),
      .ram_rdata(xsp_ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Sample pipeline
  // --------------------------------------------------------------------------
  localparam MODE_PASS = 2'd0;
  localparam MODE_MULT = 2'd1;
  localparam MODE_ZERO = 2'd2;

  wire [1:0] xsp_in_mode = xsp_is_data ? MODE_MULT : xsp_is_flush ? MODE_ZERO : MODE_PASS;
  wire xsp_in_out_valid = ffw_valid & ~xsp_is_tpl;
  wire [SW-1:0] xsp_in_sb_mark = ffw_sb | ({{(SW - 1) {1'b0}}, xsp_is_data & xsp_tpl_sat_q} << MDT_SB_ASAT);

  reg [7:1] xsp_valid_s;
  reg [2*DW-1:0] xsp_x_s1, xsp_x_s2, xsp_x_s3, xsp_x_s4, xsp_x_s5, xsp_x_s6;
  reg [SW-1:0] xsp_sb_s1, xsp_sb_s2, xsp_sb_s3, xsp_sb_s4, xsp_sb_s5, xsp_sb_s6;
  reg [1:0] xsp_mode_s1, xsp_mode_s2, xsp_mode_s3, xsp_mode_s4, xsp_mode_s5, xsp_mode_s6;
  reg [SHIFT_W-1:0] xsp_shift_s5, xsp_shift_s6;
  reg xsp_half_s1, xsp_half_s2, xsp_rd_back;
  reg [4*DW-1:0] xsp_rd_word_q;

  always @(posedge clk or negedge xsp_rst_n) begin
    if (!xsp_rst_n) begin
      xsp_valid_s <= 7'd0;
      xsp_rd_back <= 1'b0;
    end else begin
      xsp_valid_s <= {xsp_valid_s[6:1], xsp_in_out_valid};
      xsp_rd_back <= xsp_tpl_rd;
    end
  end

  always @(posedge clk) begin
    xsp_x_s1    <= {ffw_im, ffw_re};
    xsp_sb_s1   <= xsp_in_sb_mark;
    xsp_mode_s1 <= xsp_in_mode;
    xsp_half_s1 <= xsp_bin_cur[0];
    xsp_x_s2    <= xsp_x_s1;
    xsp_sb_s2   <= xsp_sb_s1;
    xsp_mode_s2 <= xsp_mode_s1;
    xsp_half_s2 <= xsp_half_s1;
    xsp_x_s3    <= xsp_x_s2;
    xsp_sb_s3   <= xsp_sb_s2;
    xsp_mode_s3 <= xsp_mode_s2;
    xsp_x_s4    <= xsp_x_s3;
    xsp_sb_s4   <= xsp_sb_s3;
    xsp_mode_s4 <= xsp_mode_s3;
    if (xsp_rd_back) xsp_rd_word_q <= xsp_ram_rdata;
  end

  // --------------------------------------------------------------------------
  // Three-multiplier product
  // --------------------------------------------------------------------------
  wire [2*DW-1:0] xsp_tpl_bin = xsp_half_s2 ? xsp_rd_word_q[4*DW-1:2*DW] : xsp_rd_word_q[2*DW-1:0];
  wire signed [DW-1:0] xsp_c_re = $signed(xsp_tpl_bin[DW-1:0]);
  wire signed [DW-1:0] xsp_c_im = $signed(xsp_tpl_bin[2*DW-1:DW]);
  wire signed [DW-1:0] xsp_x_re = $signed(xsp_x_s2[DW-1:0]);
  wire signed [DW-1:0] xsp_x_im = $signed(xsp_x_s2[2*DW-1:DW]);
  wire signed [DW:0] xsp_a1 = $signed(
      {xsp_x_re[DW-1], xsp_x_re}
  ) - $signed(
      {xsp_x_im[DW-1], xsp_x_im}
  );
  wire signed [DW:0] xsp_a2 = $signed(
      {xsp_x_re[DW-1], xsp_x_re}
  ) + $signed(
      {xsp_x_im[DW-1], xsp_x_im}
  );
  wire signed [DW:0] xsp_c_diff = $signed(
      {xsp_c_re[DW-1], xsp_c_re}
  ) - $signed(
      {xsp_c_im[DW-1], xsp_c_im}
  );
  wire signed [2*DW:0] xsp_m1, xsp_m2, xsp_m3;

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(DW)
  ) u_mul_re (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (xsp_a1),
      .mul_b (xsp_c_re),
      .mul_p (xsp_m1)
  );

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(DW)
  ) u_mul_im (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (xsp_a2),
      .mul_b (xsp_c_im),
      .mul_p (xsp_m2)
  );

  mdt_mul2 #(
      .A_W(DW),
      .B_W(DW + 1)
  ) u_mul_common (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (xsp_x_im),
      .mul_b (xsp_c_diff),
      .mul_p (xsp_m3)
  );

  // --------------------------------------------------------------------------
  // Plan word, taken late
  // --------------------------------------------------------------------------
  // The product shift of a data job may depend on the template spectrum
  // that has just left mdt_ffw, so mdt_ffw completes it a few cycles after
  // the job's first sample. The shift is read when that sample reaches s4
  // and the inverse mask when it reaches s6; ffw_plan then still shows the
  // same job. Shifts past the product width all give zero and are clamped.
  wire [SHIFT_W-1:0] xsp_plan_shift = ffw_plan[PLAN_W-1:NW];
  wire [SHIFT_W-1:0] xsp_late_shift = (xsp_plan_shift > SHIFT_MAX) ? SHIFT_MAX : xsp_plan_shift;
  wire [SHIFT_W-1:0] xsp_shift_s4 = xsp_sb_s4[MDT_SB_FIRST] ? xsp_late_shift : xsp_cfg_shift;

  always @(posedge clk or negedge xsp_rst_n) begin
    if (!xsp_rst_n) begin
      xsp_cfg_shift <= {SHIFT_W{1'b0}};
      xsp_cfg_plan  <= {PLAN_W{1'b0}};
    end else begin
      if (xsp_valid_s[4] & xsp_sb_s4[MDT_SB_FIRST]) xsp_cfg_shift <= xsp_late_shift;
      if (xsp_valid_s[6] & xsp_sb_s6[MDT_SB_FIRST]) xsp_cfg_plan <= ffw_plan;
    end
  end

  // --------------------------------------------------------------------------
  // Sum, rounding, shift and saturation
  // --------------------------------------------------------------------------
  // 8 P / 2^s with ties to even: add 2^(s-1) - 1 and bit s; no rounding at s = 0
  reg [PW-1:0] xsp_prod_re_s5, xsp_prod_im_s5;
  reg [BW-1:0] xsp_bias_re_s6, xsp_bias_im_s6;
  wire xsp_shift_some = (xsp_shift_s5 != {SHIFT_W{1'b0}});
  wire [BW-1:0] xsp_round_base = ({{(BW - 1) {1'b0}}, xsp_shift_some} << xsp_shift_s5) >> 1;
  wire [BW-1:0] xsp_round_less = xsp_round_base - {{(BW - 1) {1'b0}}, xsp_shift_some};
  wire [BW-1:0] xsp_wide_re_s5 = {{2{xsp_prod_re_s5[PW-1]}}, xsp_prod_re_s5, {FW{1'b0}}};
  wire [BW-1:0] xsp_wide_im_s5 = {{2{xsp_prod_im_s5[PW-1]}}, xsp_prod_im_s5, {FW{1'b0}}};
  wire xsp_odd_re = xsp_shift_some & xsp_wide_re_s5[xsp_shift_s5];
  wire xsp_odd_im = xsp_shift_some & xsp_wide_im_s5[xsp_shift_s5];

  always @(posedge clk) begin
    xsp_prod_re_s5 <= {xsp_m1[2*DW], xsp_m1} + {xsp_m3[2*DW], xsp_m3};
    xsp_prod_im_s5 <= {xsp_m2[2*DW], xsp_m2} + {xsp_m3[2*DW], xsp_m3};
    xsp_x_s5       <= xsp_x_s4;
    xsp_sb_s5      <= xsp_sb_s4;
    xsp_mode_s5    <= xsp_mode_s4;
    xsp_shift_s5   <= xsp_shift_s4;
    xsp_bias_re_s6 <= xsp_wide_re_s5 + xsp_round_less + {{(BW - 1) {1'b0}}, xsp_odd_re};
    xsp_bias_im_s6 <= xsp_wide_im_s5 + xsp_round_less + {{(BW - 1) {1'b0}}, xsp_odd_im};
    xsp_x_s6       <= xsp_x_s5;
    xsp_sb_s6      <= xsp_sb_s5;
    xsp_mode_s6    <= xsp_mode_s5;
    xsp_shift_s6   <= xsp_shift_s5;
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

  wire [IW:0] xsp_sat_re = shift_sat(xsp_bias_re_s6, xsp_shift_s6);
  wire [IW:0] xsp_sat_im = shift_sat(xsp_bias_im_s6, xsp_shift_s6);

  // passed samples get the three fraction bits exactly
  wire [IW-1:0] xsp_pass_re = {xsp_x_s6[DW-1:0], {FW{1'b0}}};
  wire [IW-1:0] xsp_pass_im = {xsp_x_s6[2*DW-1:DW], {FW{1'b0}}};

  reg [2*IW-1:0] xsp_out_x_s7;
  reg [SW-1:0] xsp_out_sb_s7;

  always @(posedge clk) begin
    xsp_out_sb_s7 <= xsp_sb_s6;
    case (xsp_mode_s6)
      MODE_MULT: begin
        xsp_out_x_s7 <= {xsp_sat_im[IW-1:0], xsp_sat_re[IW-1:0]};
        xsp_out_sb_s7[MDT_SB_ASAT] <= xsp_sb_s6[MDT_SB_ASAT] | xsp_sat_re[IW] | xsp_sat_im[IW];
      end
      MODE_ZERO: xsp_out_x_s7 <= {2 * IW{1'b0}};
      default:   xsp_out_x_s7 <= {xsp_pass_im, xsp_pass_re};
    endcase
  end

  assign xsp_valid = xsp_valid_s[7];
  assign xsp_re = xsp_out_x_s7[IW-1:0];
  assign xsp_im = xsp_out_x_s7[2*IW-1:IW];
  assign xsp_sb = xsp_out_sb_s7;
  assign xsp_plan = xsp_cfg_plan;

endmodule
