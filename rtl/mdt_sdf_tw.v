// ============================================================================
// mdt_sdf_tw.v : twiddle slot shared by two stage positions
// ============================================================================

module mdt_sdf_tw (
    clk,
    rst_n,
    tw_up_in_valid,
    tw_up_in_re,
    tw_up_in_im,
    tw_up_in_sb,
    tw_up_in_cfg,
    tw_up_out_valid,
    tw_up_out_re,
    tw_up_out_im,
    tw_up_out_sb,
    tw_dn_in_valid,
    tw_dn_in_re,
    tw_dn_in_im,
    tw_dn_in_sb,
    tw_dn_in_cfg,
    tw_dn_out_valid,
    tw_dn_out_re,
    tw_dn_out_im,
    tw_dn_out_sb
);

  `include "mdt_defs.vh"

  parameter SLOT = 0;
  parameter STAGES = MDT_STAGES;
  parameter INVERSE = 0;
  parameter SW = MDT_SB_W;

  parameter DW = MDT_DATA_W;
  localparam KW = 2 * DW + SW;
  localparam POS_W = STAGES;
  localparam CFG_W = 3;
  localparam LATENCY = 6;
  localparam TW_W = 17;
  localparam TW_FRAC = 15;
  localparam S_UP = INVERSE ? 2 * SLOT + 1 : 2 * SLOT + 2;
  localparam S_DN = INVERSE ? 2 * SLOT + 2 : 2 * SLOT + 1;
  localparam HAS_UP = (S_UP + 2 <= STAGES) ? 1 : 0;
  localparam HAS_DN = (S_DN + 2 <= STAGES) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire tw_up_in_valid;
  input wire [DW-1:0] tw_up_in_re;
  input wire [DW-1:0] tw_up_in_im;
  input wire [SW-1:0] tw_up_in_sb;
  input wire [CFG_W-1:0] tw_up_in_cfg;
  output wire tw_up_out_valid;
  output wire [DW-1:0] tw_up_out_re;
  output wire [DW-1:0] tw_up_out_im;
  output wire [SW-1:0] tw_up_out_sb;
  input wire tw_dn_in_valid;
  input wire [DW-1:0] tw_dn_in_re;
  input wire [DW-1:0] tw_dn_in_im;
  input wire [SW-1:0] tw_dn_in_sb;
  input wire [CFG_W-1:0] tw_dn_in_cfg;
  output wire tw_dn_out_valid;
  output wire [DW-1:0] tw_dn_out_re;
  output wire [DW-1:0] tw_dn_out_im;
  output wire [SW-1:0] tw_dn_out_sb;

  // --------------------------------------------------------------------------
  // Slot use per position
  // --------------------------------------------------------------------------
  // cfg = {coded, size}; position s multiplies when L has the parity of s and
  // the pair ending at s is active
  localparam [3:0] UP_MIN_LOG = S_UP + 2;
  localparam [3:0] DN_MIN_LOG = S_DN + 2;
  localparam UP_ODD = (S_UP % 2) == 1;
  localparam DN_ODD = (S_DN % 2) == 1;

  wire [3:0] tw_up_log = 4'd8 + {2'b00, tw_up_in_cfg[1:0]};
  wire [3:0] tw_dn_log = 4'd8 + {2'b00, tw_dn_in_cfg[1:0]};
  wire tw_up_use = (HAS_UP != 0) & tw_up_in_valid & tw_up_in_cfg[2] & (tw_up_log[0] == UP_ODD) &
                   (tw_up_log >= UP_MIN_LOG);
  wire tw_dn_want = (HAS_DN != 0) & tw_dn_in_valid & tw_dn_in_cfg[2] & (tw_dn_log[0] == DN_ODD) &
                    (tw_dn_log >= DN_MIN_LOG);

  // The multiplier takes one sample a cycle and the pass delay another. A
  // sample without a twiddle goes through the multiplier with w = 1, which
  // is exact, whenever the multiplier is free, so one pass delay serves both
  // positions. Both positions want the slot only while a frame of the other
  // parity drains; the downstream sample is then a flush sample and passes
  // without its twiddle.
  wire tw_up_in = (HAS_UP != 0) & tw_up_in_valid;
  wire tw_dn_in = (HAS_DN != 0) & tw_dn_in_valid;
  wire tw_mult_up_in = tw_up_in & (tw_up_use | ~(tw_dn_in & tw_dn_want));
  wire tw_mult_dn_in = tw_dn_in & ~tw_mult_up_in;
  wire tw_twiddle_on = tw_mult_up_in ? tw_up_use : tw_dn_want;

  // --------------------------------------------------------------------------
  // Position counters, one per position
  // --------------------------------------------------------------------------
  reg [POS_W-1:0] tw_up_pos_next_q, tw_dn_pos_next_q;
  wire [POS_W-1:0] tw_up_pos = tw_up_in_sb[MDT_SB_FIRST] ? {POS_W{1'b0}} : tw_up_pos_next_q;
  wire [POS_W-1:0] tw_dn_pos = tw_dn_in_sb[MDT_SB_FIRST] ? {POS_W{1'b0}} : tw_dn_pos_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_up_pos_next_q <= {POS_W{1'b0}};
      tw_dn_pos_next_q <= {POS_W{1'b0}};
    end else begin
      if (tw_up_in_valid) tw_up_pos_next_q <= tw_up_pos + 1'b1;
      if (tw_dn_in_valid) tw_dn_pos_next_q <= tw_dn_pos + 1'b1;
    end
  end

  // the shifted product needs 11 bits whatever the stage count
  localparam PROD_W = (POS_W + 2 > 11) ? POS_W + 2 : 11;

  // e = beta(q) n 2^(9-s), beta the bit reverse of the quarter q
  function [10:0] tw_index;
    input [POS_W-1:0] pos;
    input integer s;
    reg [1:0] quarter;
    reg [POS_W-1:0] n;
    reg [PROD_W-1:0] product;
    begin
      quarter = pos[s+:2];
      n = pos & ~({POS_W{1'b1}} << s);
      product = {{(PROD_W - POS_W) {1'b0}}, n} * {{(PROD_W - 2) {1'b0}}, quarter[0], quarter[1]};
      product = product << (9 - s);
      tw_index = product[10:0];
    end
  endfunction

  // An unused position gets a legal index to keep the selects in range
  localparam S_UP_INDEX = HAS_UP ? S_UP : 1;
  localparam S_DN_INDEX = HAS_DN ? S_DN : 1;

  // The table holds the first octant at the step of the finer position
  localparam S_MAX = (HAS_UP && (!HAS_DN || S_UP > S_DN)) ? S_UP : S_DN;
  localparam ROM_W = S_MAX;

  wire [10:0] tw_c0_pick = tw_mult_up_in ? tw_index(
      tw_up_pos, S_UP_INDEX
  ) : tw_index(
      tw_dn_pos, S_DN_INDEX
  );
  wire [10:0] tw_c0_index = tw_twiddle_on ? tw_c0_pick : 11'd0;
  wire tw_c0_valid = tw_mult_up_in | tw_mult_dn_in;
  wire [KW-1:0] tw_c0_word = tw_mult_up_in ? {tw_up_in_sb, tw_up_in_im, tw_up_in_re} :
                                             {tw_dn_in_sb, tw_dn_in_im, tw_dn_in_re};

  // --------------------------------------------------------------------------
  // Twiddle lookup
  // --------------------------------------------------------------------------
  reg [6:1] tw_valid_s;
  reg [6:1] tw_route_up_s;
  reg [KW-1:0] tw_word_s1, tw_word_s2;
  reg [SW-1:0] tw_sb_s3, tw_sb_s4;
  reg [10:0] tw_index_s1;
  reg [ 2:0] tw_octant_s2;
  reg [TW_W-1:0] tw_cos_s2, tw_sin_s2, tw_sum_s2, tw_diff_s2;

  wire [8:0] tw_fold_s1 = tw_index_s1[8] ? 9'd256 - {1'b0, tw_index_s1[7:0]} : {1'b0, tw_index_s1[7:0]};
  wire [TW_W-1:0] rom_cos, rom_sin;

  // the folded index is a multiple of 2^(9 - ROM_W), its low bits are zero
  wire [ROM_W-1:0] tw_rom_index = tw_fold_s1[8:9-ROM_W];
  generate
    if (ROM_W < 9) begin : g_fold_low
      wire [8-ROM_W:0] tw_unused_fold_low = tw_fold_s1[8-ROM_W:0];
    end
  endgenerate

  mdt_twiddle_rom #(
      .INDEX_W(ROM_W)
  ) u_rom (
      .rom_index(tw_rom_index),
      .rom_cos  (rom_cos),
      .rom_sin  (rom_sin)
  );

  wire [TW_W-1:0] tw_rom_sum = rom_cos + rom_sin;
  wire [TW_W-1:0] tw_rom_diff = rom_cos - rom_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_valid_s    <= 6'd0;
      tw_route_up_s <= 6'd0;
    end else begin
      tw_valid_s    <= {tw_valid_s[5:1], tw_c0_valid};
      tw_route_up_s <= {tw_route_up_s[5:1], tw_mult_up_in};
    end
  end

  always @(posedge clk) begin
    tw_index_s1  <= tw_c0_index;
    tw_word_s1   <= tw_c0_word;
    tw_octant_s2 <= tw_index_s1[10:8];
    tw_cos_s2    <= rom_cos;
    tw_sin_s2    <= rom_sin;
    tw_sum_s2    <= tw_rom_sum;
    tw_diff_s2   <= tw_rom_diff;
    tw_word_s2   <= tw_word_s1;
    tw_sb_s3     <= tw_word_s2[KW-1:2*DW];
    tw_sb_s4     <= tw_sb_s3;
  end

  // --------------------------------------------------------------------------
  // Octant mapping, operands of the three multipliers
  // --------------------------------------------------------------------------
  // C, S of the angle from the first octant. Forward w = C - jS, inverse
  // w = C + jS; tw_w_diff = tw_w_re - tw_w_im comes from the table sum or difference.
  reg signed [TW_W:0] tw_w_re, tw_w_im, tw_w_diff;
  wire signed [TW_W:0] tw_c_pos = $signed({1'b0, tw_cos_s2});
  wire signed [TW_W:0] tw_s_pos = $signed({1'b0, tw_sin_s2});
  wire signed [TW_W:0] tw_a_pos = $signed({1'b0, tw_sum_s2});
  wire signed [TW_W:0] tw_b_pos = $signed({1'b0, tw_diff_s2});
  wire signed [TW_W:0] tw_c_neg = -tw_c_pos;
  wire signed [TW_W:0] tw_s_neg = -tw_s_pos;
  wire signed [TW_W:0] tw_a_neg = -tw_a_pos;
  wire signed [TW_W:0] tw_b_neg = -tw_b_pos;

  always @(*) begin
    case ({
      INVERSE != 0, tw_octant_s2
    })
      4'h0: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_pos, tw_s_neg, tw_a_pos};
      4'h1: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_pos, tw_c_neg, tw_a_pos};
      4'h2: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_neg, tw_c_neg, tw_b_pos};
      4'h3: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_neg, tw_s_neg, tw_b_neg};
      4'h4: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_neg, tw_s_pos, tw_a_neg};
      4'h5: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_neg, tw_c_pos, tw_a_neg};
      4'h6: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_pos, tw_c_pos, tw_b_neg};
      4'h7: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_pos, tw_s_pos, tw_b_pos};
      4'h8: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_pos, tw_s_pos, tw_b_pos};
      4'h9: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_pos, tw_c_pos, tw_b_neg};
      4'hA: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_neg, tw_c_pos, tw_a_neg};
      4'hB: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_neg, tw_s_pos, tw_a_neg};
      4'hC: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_neg, tw_s_neg, tw_b_neg};
      4'hD: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_neg, tw_c_neg, tw_b_pos};
      4'hE: {tw_w_re, tw_w_im, tw_w_diff} = {tw_s_pos, tw_c_neg, tw_a_pos};
      default: {tw_w_re, tw_w_im, tw_w_diff} = {tw_c_pos, tw_s_neg, tw_a_pos};
    endcase
  end

  wire signed [DW-1:0] tw_x2_re = $signed(tw_word_s2[DW-1:0]);
  wire signed [DW-1:0] tw_x2_im = $signed(tw_word_s2[2*DW-1:DW]);
  wire signed [DW:0] tw_a1 = $signed(
      {tw_x2_re[DW-1], tw_x2_re}
  ) - $signed(
      {tw_x2_im[DW-1], tw_x2_im}
  );
  wire signed [DW:0] tw_a2 = $signed(
      {tw_x2_re[DW-1], tw_x2_re}
  ) + $signed(
      {tw_x2_im[DW-1], tw_x2_im}
  );

  wire signed [DW+TW_W+1:0] tw_m1, tw_m2;
  wire signed [DW+TW_W:0] tw_m3;

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(TW_W + 1)
  ) u_mul_re (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (tw_a1),
      .mul_b (tw_w_re),
      .mul_p (tw_m1)
  );

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(TW_W + 1)
  ) u_mul_im (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (tw_a2),
      .mul_b (tw_w_im),
      .mul_p (tw_m2)
  );

  mdt_mul2 #(
      .A_W(DW),
      .B_W(TW_W + 1)
  ) u_mul_common (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (tw_x2_im),
      .mul_b (tw_w_diff),
      .mul_p (tw_m3)
  );

  // --------------------------------------------------------------------------
  // Sums, rounding and saturation
  // --------------------------------------------------------------------------
  localparam PW = DW + TW_W + 3;

  reg [PW-1:0] tw_prod_re_s5, tw_prod_im_s5;
  reg [SW-1:0] tw_sb_s5;
  reg [DW-1:0] tw_out_re_s6, tw_out_im_s6;
  reg [SW-1:0] tw_out_sb_s6;

  always @(posedge clk) begin
    tw_prod_re_s5 <= {tw_m1[DW+TW_W+1], tw_m1} + {{2{tw_m3[DW+TW_W]}}, tw_m3};
    tw_prod_im_s5 <= {tw_m2[DW+TW_W+1], tw_m2} + {{2{tw_m3[DW+TW_W]}}, tw_m3};
    tw_sb_s5      <= tw_sb_s4;
  end

  localparam [PW-1:0] ROUND_BIAS = (1 << (TW_FRAC - 1)) - 1;
  localparam TOP_LSB = TW_FRAC + DW - 1;

  // P / 2^15 with ties to even, saturated when the bits above the result disagree
  function [DW:0] round_sat;
    input [PW-1:0] value;
    reg [PW-1:0] total;
    reg [PW-1:TOP_LSB] top;
    begin
      total = value + ROUND_BIAS + {{(PW - 1) {1'b0}}, value[TW_FRAC]};
      top   = total[PW-1:TOP_LSB];
      if ((&top) | ~(|top)) round_sat = {1'b0, total[TOP_LSB:TW_FRAC]};
      else round_sat = {1'b1, total[PW-1], {(DW - 1) {~total[PW-1]}}};
    end
  endfunction

  wire [DW:0] tw_round_re = round_sat(tw_prod_re_s5);
  wire [DW:0] tw_round_im = round_sat(tw_prod_im_s5);

  always @(posedge clk) begin
    tw_out_re_s6 <= tw_round_re[DW-1:0];
    tw_out_im_s6 <= tw_round_im[DW-1:0];
    tw_out_sb_s6 <= tw_sb_s5;
    tw_out_sb_s6[MDT_SB_ASAT] <= tw_sb_s5[MDT_SB_ASAT] | tw_round_re[DW] | tw_round_im[DW];
  end

  wire tw_mult_valid = tw_valid_s[6];
  wire tw_mult_up = tw_route_up_s[6];
  wire [KW-1:0] tw_mult_word = {tw_out_sb_s6, tw_out_im_s6, tw_out_re_s6};

  // --------------------------------------------------------------------------
  // Shared pass delay of the same latency, positions without a slot wired
  // --------------------------------------------------------------------------
  wire tw_pass_valid;
  wire [KW:0] tw_pass_word;

  generate
    if (HAS_UP && HAS_DN) begin : g_pass
      wire tw_pass_up_in = tw_up_in & ~tw_mult_up_in;
      wire tw_pass_dn_in = tw_dn_in & ~tw_mult_dn_in;

      mdt_sdf_dly #(
          .WIDTH  (KW + 1),
          .LATENCY(LATENCY)
      ) u_pass (
          .clk(clk),
          .rst_n(rst_n),
          .dly_in_valid(tw_pass_up_in | tw_pass_dn_in),
          .dly_in_word  (tw_pass_up_in ? {1'b1, tw_up_in_sb, tw_up_in_im, tw_up_in_re} :
                                      {1'b0, tw_dn_in_sb, tw_dn_in_im, tw_dn_in_re}),
          .dly_out_valid(tw_pass_valid),
          .dly_out_word(tw_pass_word)
      );
    end else begin : g_no_pass
      assign tw_pass_valid = 1'b0;
      assign tw_pass_word  = {(KW + 1) {1'b0}};
    end
  endgenerate

  wire tw_take_up = tw_mult_valid & tw_mult_up;
  wire tw_take_dn = tw_mult_valid & ~tw_mult_up;
  wire tw_pass_up = tw_pass_valid & tw_pass_word[KW];
  wire tw_pass_dn = tw_pass_valid & ~tw_pass_word[KW];
  wire [KW-1:0] tw_up_wire = {tw_up_in_sb, tw_up_in_im, tw_up_in_re};
  wire [KW-1:0] tw_dn_wire = {tw_dn_in_sb, tw_dn_in_im, tw_dn_in_re};
  wire [KW-1:0] tw_up_word = !HAS_UP ? tw_up_wire : tw_take_up ? tw_mult_word : tw_pass_word[KW-1:0];
  wire [KW-1:0] tw_dn_word = !HAS_DN ? tw_dn_wire : tw_take_dn ? tw_mult_word : tw_pass_word[KW-1:0];

  assign tw_up_out_valid = HAS_UP ? (tw_take_up | tw_pass_up) : tw_up_in_valid;
  assign tw_up_out_re = tw_up_word[DW-1:0];
  assign tw_up_out_im = tw_up_word[2*DW-1:DW];
  assign tw_up_out_sb = tw_up_word[KW-1:2*DW];
  assign tw_dn_out_valid = HAS_DN ? (tw_take_dn | tw_pass_dn) : tw_dn_in_valid;
  assign tw_dn_out_re = tw_dn_word[DW-1:0];
  assign tw_dn_out_im = tw_dn_word[2*DW-1:DW];
  assign tw_dn_out_sb = tw_dn_word[KW-1:2*DW];

endmodule
