// ============================================================================
// equiv_top.v : reset wrapper of a mutant equivalence proof
// ============================================================================

module equiv_top (
    clk,
    rst_n_free
);

  input wire clk;
  input wire rst_n_free;

  // Reset in the first cycle, free afterwards
  reg equiv_in_reset = 1'b1;

  always @(posedge clk) equiv_in_reset <= 1'b0;

  // Other inputs of the unit are left open and become free inputs
  equiv u_equiv (
      .clk  (clk),
      .rst_n(!equiv_in_reset && rst_n_free)
  );

endmodule
