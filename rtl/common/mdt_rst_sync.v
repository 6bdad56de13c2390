// ============================================================================
// mdt_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

module mdt_rst_sync (
    clk,
    rst_n,
    rst_sync_n
);

  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;

  reg rst_meta_s1;
  reg rst_sync_s2;

  // The first flop can go metastable on release; only the second drives logic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta_s1 <= 1'b0;
      rst_sync_s2 <= 1'b0;
    end else begin
      rst_meta_s1 <= 1'b1;
      rst_sync_s2 <= rst_meta_s1;
    end
  end

  assign rst_sync_n = rst_sync_s2;

endmodule
