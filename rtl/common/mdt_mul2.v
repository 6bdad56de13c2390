// ============================================================================
// mdt_mul2.v : signed multiplier with two pipeline stages
// ============================================================================

module mdt_mul2 (
    clk,
    mul_en,
    mul_a,
    mul_b,
    mul_p
);

  parameter A_W = 18;
  parameter B_W = 18;

  input wire clk;
  input wire mul_en;
  input wire [A_W-1:0] mul_a;
  input wire [B_W-1:0] mul_b;
  output wire [A_W+B_W-1:0] mul_p;

  reg signed [A_W-1:0] mul_a_s1;
  reg signed [B_W-1:0] mul_b_s1;
  reg signed [A_W+B_W-1:0] mul_p_s2;

  // The operands are two's complement. The ports are plain vectors because
  // Verible cannot format signed non-ANSI port declarations.
  always @(posedge clk) begin
    if (mul_en) begin
      mul_a_s1 <= mul_a;
      mul_b_s1 <= mul_b;
      mul_p_s2 <= mul_a_s1 * mul_b_s1;
    end
  end

  assign mul_p = mul_p_s2;

endmodule
