// ============================================================================
// rst_sync.v : reset synchronizer, two flops
// ============================================================================

module mdt_rst_sync (
    clk,
    rst_n,
    rst_sync_n
);
  input clk;
  input rst_n;
  output rst_sync_n;
  wire rst_meta_s1;
  wire rst_meta_n;
  wire rst_sync_s2;
  wire rst_sync_n_unused;

  sg13g2_dfrbp_1 rst_meta_s1_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(1'b1),
      .Q(rst_meta_s1),
      .Q_N(rst_meta_n)
  );
  sg13g2_dfrbp_1 rst_sync_s2_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(rst_meta_s1),
      .Q(rst_sync_s2),
      .Q_N(rst_sync_n_unused)
  );
  assign rst_sync_n = rst_sync_s2;
endmodule
