// ============================================================================
// mdt_sdf_dly.v : valid-qualified pipeline delay
// ============================================================================

module mdt_sdf_dly (
    clk,
    rst_n,
    dly_in_valid,
    dly_in_word,
    dly_out_valid,
    dly_out_word
);

  parameter WIDTH = 8;
  parameter LATENCY = 1;

  input wire clk;
  input wire rst_n;
  input wire dly_in_valid;
  input wire [WIDTH-1:0] dly_in_word;
  output wire dly_out_valid;
  output wire [WIDTH-1:0] dly_out_word;

  reg [LATENCY-1:0] dly_valid_q;
  reg [WIDTH-1:0] dly_word_q[0:LATENCY-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dly_valid_q <= {LATENCY{1'b0}};
    else begin
      dly_valid_q[0] <= dly_in_valid;
      for (i = 1; i < LATENCY; i = i + 1) dly_valid_q[i] <= dly_valid_q[i-1];
    end
  end

  always @(posedge clk) begin
    dly_word_q[0] <= dly_in_word;
    for (i = 1; i < LATENCY; i = i + 1) dly_word_q[i] <= dly_word_q[i-1];
  end

  assign dly_out_valid = dly_valid_q[LATENCY-1];
  assign dly_out_word  = dly_word_q[LATENCY-1];

endmodule
