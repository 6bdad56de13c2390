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
  input wire signed [A_W-1:0] mul_a;
  input wire signed [B_W-1:0] mul_b;
  output wire signed [A_W+B_W-1:0] mul_p;

  reg signed [A_W-1:0] mul_a_s1;
  reg signed [B_W-1:0] mul_b_s1;
  reg signed [A_W+B_W-1:0] mul_p_s2;

  // Operand and product registers, no reset on the datapath
  always @(posedge clk) begin
    if (mul_en) begin
      mul_a_s1 <= mul_a;
      mul_b_s1 <= mul_b;
      mul_p_s2 <= mul_a_s1 * mul_b_s1;
    end
  end

  assign mul_p = mul_p_s2;

endmodule
