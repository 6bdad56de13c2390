// ============================================================================
// mdt_rst_stage.v : unit reset stage, asynchronous assert
// ============================================================================

module mdt_rst_stage (
    clk,
    rst_n,
    rst_stage_n
);

  input wire clk;
  input wire rst_n;
  output wire rst_stage_n;

  reg rst_stage_r;

  // Release one edge after the synchronized reset, so the unit's reset tree
  // starts at this flop and has a whole cycle for its buffers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_stage_r <= 1'b0;
    else rst_stage_r <= 1'b1;
  end

  assign rst_stage_n = rst_stage_r;

endmodule
