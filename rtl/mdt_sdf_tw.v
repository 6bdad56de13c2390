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

  wire [3:0] up_log = 4'd8 + {2'b00, tw_up_in_cfg[1:0]};
  wire [3:0] dn_log = 4'd8 + {2'b00, tw_dn_in_cfg[1:0]};
  wire up_use = (HAS_UP != 0) & tw_up_in_valid & tw_up_in_cfg[2] & (up_log[0] == UP_ODD) &
                (up_log >= UP_MIN_LOG);
  wire dn_want = (HAS_DN != 0) & tw_dn_in_valid & tw_dn_in_cfg[2] & (dn_log[0] == DN_ODD) &
                 (dn_log >= DN_MIN_LOG);

  // The multiplier takes one sample a cycle and the pass delay another. A
  // sample without a twiddle goes through the multiplier with w = 1, which
  // is exact, whenever the multiplier is free, so one pass delay serves both
  // positions. Both positions want the slot only while a frame of the other
  // parity drains; the downstream sample is then a flush sample and passes
  // without its twiddle.
  wire up_in = (HAS_UP != 0) & tw_up_in_valid;
  wire dn_in = (HAS_DN != 0) & tw_dn_in_valid;
  wire mult_up_in = up_in & (up_use | ~(dn_in & dn_want));
  wire mult_dn_in = dn_in & ~mult_up_in;
  wire twiddle_on = mult_up_in ? up_use : dn_want;

  // --------------------------------------------------------------------------
  // Position counters, one per position
  // --------------------------------------------------------------------------
  reg [POS_W-1:0] up_pos_next_q, dn_pos_next_q;
  wire [POS_W-1:0] up_pos = tw_up_in_sb[MDT_SB_FIRST] ? {POS_W{1'b0}} : up_pos_next_q;
  wire [POS_W-1:0] dn_pos = tw_dn_in_sb[MDT_SB_FIRST] ? {POS_W{1'b0}} : dn_pos_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_pos_next_q <= {POS_W{1'b0}};
      dn_pos_next_q <= {POS_W{1'b0}};
    end else begin
      if (tw_up_in_valid) up_pos_next_q <= up_pos + 1'b1;
      if (tw_dn_in_valid) dn_pos_next_q <= dn_pos + 1'b1;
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

  wire [10:0] c0_pick = mult_up_in ? tw_index(up_pos, S_UP_INDEX) : tw_index(dn_pos, S_DN_INDEX);
  wire [10:0] c0_index = twiddle_on ? c0_pick : 11'd0;
  wire c0_valid = mult_up_in | mult_dn_in;
  wire [KW-1:0] c0_word = mult_up_in ? {tw_up_in_sb, tw_up_in_im, tw_up_in_re} :
                                       {tw_dn_in_sb, tw_dn_in_im, tw_dn_in_re};

  // --------------------------------------------------------------------------
  // Twiddle lookup
  // --------------------------------------------------------------------------
  reg [6:1] valid_s;
  reg [6:1] route_up_s;
  reg [KW-1:0] word_s1, word_s2;
  reg [SW-1:0] sb_s3, sb_s4;
  reg [10:0] index_s1;
  reg [ 2:0] octant_s2;
  reg [TW_W-1:0] cos_s2, sin_s2, sum_s2, diff_s2;

  wire [8:0] fold_s1 = index_s1[8] ? 9'd256 - {1'b0, index_s1[7:0]} : {1'b0, index_s1[7:0]};
  wire [TW_W-1:0] rom_cos, rom_sin;

  // the folded index is a multiple of 2^(9 - ROM_W), its low bits are zero
  wire [ROM_W-1:0] rom_index = fold_s1[8:9-ROM_W];
  generate
    if (ROM_W < 9) begin : g_fold_low
      wire [8-ROM_W:0] unused_fold_low = fold_s1[8-ROM_W:0];
    end
  endgenerate

  mdt_twiddle_rom #(
      .INDEX_W(ROM_W)
  ) u_rom (
      .rom_index(rom_index),
      .rom_cos  (rom_cos),
      .rom_sin  (rom_sin)
  );

  wire [TW_W-1:0] rom_sum = rom_cos + rom_sin;
  wire [TW_W-1:0] rom_diff = rom_cos - rom_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s    <= 6'd0;
      route_up_s <= 6'd0;
    end else begin
      valid_s    <= {valid_s[5:1], c0_valid};
      route_up_s <= {route_up_s[5:1], mult_up_in};
    end
  end

  always @(posedge clk) begin
    index_s1  <= c0_index;
    word_s1   <= c0_word;
    octant_s2 <= index_s1[10:8];
    cos_s2    <= rom_cos;
    sin_s2    <= rom_sin;
    sum_s2    <= rom_sum;
    diff_s2   <= rom_diff;
    word_s2   <= word_s1;
    sb_s3     <= word_s2[KW-1:2*DW];
    sb_s4     <= sb_s3;
  end

  // --------------------------------------------------------------------------
  // Octant mapping, operands of the three multipliers
  // --------------------------------------------------------------------------
  // C, S of the angle from the first octant. Forward w = C - jS, inverse
  // w = C + jS; w_diff = w_re - w_im comes from the table sum or difference.
  reg signed [TW_W:0] w_re, w_im, w_diff;
  wire signed [TW_W:0] c_pos = $signed({1'b0, cos_s2});
  wire signed [TW_W:0] s_pos = $signed({1'b0, sin_s2});
  wire signed [TW_W:0] a_pos = $signed({1'b0, sum_s2});
  wire signed [TW_W:0] b_pos = $signed({1'b0, diff_s2});
  wire signed [TW_W:0] c_neg = -c_pos;
  wire signed [TW_W:0] s_neg = -s_pos;
  wire signed [TW_W:0] a_neg = -a_pos;
  wire signed [TW_W:0] b_neg = -b_pos;

  always @(*) begin
    case ({
      INVERSE != 0, octant_s2
    })
      4'h0: {w_re, w_im, w_diff} = {c_pos, s_neg, a_pos};
      4'h1: {w_re, w_im, w_diff} = {s_pos, c_neg, a_pos};
      4'h2: {w_re, w_im, w_diff} = {s_neg, c_neg, b_pos};
      4'h3: {w_re, w_im, w_diff} = {c_neg, s_neg, b_neg};
      4'h4: {w_re, w_im, w_diff} = {c_neg, s_pos, a_neg};
      4'h5: {w_re, w_im, w_diff} = {s_neg, c_pos, a_neg};
      4'h6: {w_re, w_im, w_diff} = {s_pos, c_pos, b_neg};
      4'h7: {w_re, w_im, w_diff} = {c_pos, s_pos, b_pos};
      4'h8: {w_re, w_im, w_diff} = {c_pos, s_pos, b_pos};
      4'h9: {w_re, w_im, w_diff} = {s_pos, c_pos, b_neg};
      4'hA: {w_re, w_im, w_diff} = {s_neg, c_pos, a_neg};
      4'hB: {w_re, w_im, w_diff} = {c_neg, s_pos, a_neg};
      4'hC: {w_re, w_im, w_diff} = {c_neg, s_neg, b_neg};
      4'hD: {w_re, w_im, w_diff} = {s_neg, c_neg, b_pos};
      4'hE: {w_re, w_im, w_diff} = {s_pos, c_neg, a_pos};
      default: {w_re, w_im, w_diff} = {c_pos, s_neg, a_pos};
    endcase
  end

  wire signed [DW-1:0] x2_re = $signed(word_s2[DW-1:0]);
  wire signed [DW-1:0] x2_im = $signed(word_s2[2*DW-1:DW]);
  wire signed [  DW:0] a1 = $signed({x2_re[DW-1], x2_re}) - $signed({x2_im[DW-1], x2_im});
  wire signed [  DW:0] a2 = $signed({x2_re[DW-1], x2_re}) + $signed({x2_im[DW-1], x2_im});

  wire signed [DW+TW_W+1:0] m1, m2;
  wire signed [DW+TW_W:0] m3;

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(TW_W + 1)
  ) u_mul_re (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (a1),
      .mul_b (w_re),
      .mul_p (m1)
  );

  mdt_mul2 #(
      .A_W(DW + 1),
      .B_W(TW_W + 1)
  ) u_mul_im (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (a2),
      .mul_b (w_im),
      .mul_p (m2)
  );

  mdt_mul2 #(
      .A_W(DW),
      .B_W(TW_W + 1)
  ) u_mul_common (
      .clk   (clk),
      .mul_en(1'b1),
      .mul_a (x2_im),
      .mul_b (w_diff),
      .mul_p (m3)
  );

  // --------------------------------------------------------------------------
  // Sums, rounding and saturation
  // --------------------------------------------------------------------------
  localparam PW = DW + TW_W + 3;

  reg [PW-1:0] prod_re_s5, prod_im_s5;
  reg [SW-1:0] sb_s5;
  reg [DW-1:0] out_re_s6, out_im_s6;
  reg [SW-1:0] out_sb_s6;

  always @(posedge clk) begin
    prod_re_s5 <= {m1[DW+TW_W+1], m1} + {{2{m3[DW+TW_W]}}, m3};
    prod_im_s5 <= {m2[DW+TW_W+1], m2} + {{2{m3[DW+TW_W]}}, m3};
    sb_s5      <= sb_s4;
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

  wire [DW:0] round_re = round_sat(prod_re_s5);
  wire [DW:0] round_im = round_sat(prod_im_s5);

  always @(posedge clk) begin
    out_re_s6 <= round_re[DW-1:0];
    out_im_s6 <= round_im[DW-1:0];
    out_sb_s6 <= sb_s5;
    out_sb_s6[MDT_SB_ASAT] <= sb_s5[MDT_SB_ASAT] | round_re[DW] | round_im[DW];
  end

  wire mult_valid = valid_s[6];
  wire mult_up = route_up_s[6];
  wire [KW-1:0] mult_word = {out_sb_s6, out_im_s6, out_re_s6};

  // --------------------------------------------------------------------------
  // Shared pass delay of the same latency, positions without a slot wired
  // --------------------------------------------------------------------------
  wire pass_valid;
  wire [KW:0] pass_word;

  generate
    if (HAS_UP && HAS_DN) begin : g_pass
      wire pass_up_in = up_in & ~mult_up_in;
      wire pass_dn_in = dn_in & ~mult_dn_in;

      mdt_sdf_dly #(
          .WIDTH  (KW + 1),
          .LATENCY(LATENCY)
      ) u_pass (
          .clk(clk),
          .rst_n(rst_n),
          .dly_in_valid(pass_up_in | pass_dn_in),
          .dly_in_word  (pass_up_in ? {1'b1, tw_up_in_sb, tw_up_in_im, tw_up_in_re} :
                                      {1'b0, tw_dn_in_sb, tw_dn_in_im, tw_dn_in_re}),
          .dly_out_valid(pass_valid),
          .dly_out_word(pass_word)
      );
    end else begin : g_no_pass
      assign pass_valid = 1'b0;
      assign pass_word  = {(KW + 1) {1'b0}};
    end
  endgenerate

  wire take_up = mult_valid & mult_up;
  wire take_dn = mult_valid & ~mult_up;
  wire pass_up = pass_valid & pass_word[KW];
  wire pass_dn = pass_valid & ~pass_word[KW];
  wire [KW-1:0] up_wire = {tw_up_in_sb, tw_up_in_im, tw_up_in_re};
  wire [KW-1:0] dn_wire = {tw_dn_in_sb, tw_dn_in_im, tw_dn_in_re};
  wire [KW-1:0] up_word = !HAS_UP ? up_wire : take_up ? mult_word : pass_word[KW-1:0];
  wire [KW-1:0] dn_word = !HAS_DN ? dn_wire : take_dn ? mult_word : pass_word[KW-1:0];

  assign tw_up_out_valid = HAS_UP ? (take_up | pass_up) : tw_up_in_valid;
  assign tw_up_out_re = up_word[DW-1:0];
  assign tw_up_out_im = up_word[2*DW-1:DW];
  assign tw_up_out_sb = up_word[KW-1:2*DW];
  assign tw_dn_out_valid = HAS_DN ? (take_dn | pass_dn) : tw_dn_in_valid;
  assign tw_dn_out_re = dn_word[DW-1:0];
  assign tw_dn_out_im = dn_word[2*DW-1:DW];
  assign tw_dn_out_sb = dn_word[KW-1:2*DW];

endmodule
