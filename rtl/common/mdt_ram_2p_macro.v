// ============================================================================
// mdt_ram_2p_macro.v : IHP SG13G2 two-port SRAM macro selection
// ============================================================================

module mdt_ram_2p_macro (
    clk,
    rst_n,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    ram_rd_en,
    ram_rd_addr,
    ram_rd_data
);

  parameter DEPTH = 1024;
  parameter WIDTH = 32;

  localparam AW = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire ram_wr_en;
  input wire [AW-1:0] ram_wr_addr;
  input wire [WIDTH-1:0] ram_wr_data;
  input wire ram_rd_en;
  input wire [AW-1:0] ram_rd_addr;
  output wire [WIDTH-1:0] ram_rd_data;

  // --------------------------------------------------------------------------
  // Pin-group drivers
  // --------------------------------------------------------------------------
  // Every macro pin lies on one edge, so a tie cell per constant pin crowds
  // the channel in front of it. The masks, the unused data inputs of port B
  // and the test inputs are driven by one register per pin group instead.
  // Each register is low in reset and high from the first edge after it, so
  // a write in that first cycle is masked off. The test inputs are ignored
  // while BIST_EN is low. Keep stops synthesis from merging the registers.
  reg ram_wr_mask_on;
  reg ram_wr_test_on;
  reg ram_wr_test_mask_on;
  reg ram_rd_data_on;
  reg ram_rd_mask_on;
  reg ram_rd_test_on;
  reg ram_rd_test_mask_on;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_mask_on      <= 1'b0;
      ram_wr_test_on      <= 1'b0;
      ram_wr_test_mask_on <= 1'b0;
      ram_rd_data_on      <= 1'b0;
      ram_rd_mask_on      <= 1'b0;
      ram_rd_test_on      <= 1'b0;
      ram_rd_test_mask_on <= 1'b0;
    end else begin
      ram_wr_mask_on      <= 1'b1;
      ram_wr_test_on      <= 1'b1;
      ram_wr_test_mask_on <= 1'b1;
      ram_rd_data_on      <= 1'b1;
      ram_rd_mask_on      <= 1'b1;
      ram_rd_test_on      <= 1'b1;
      ram_rd_test_mask_on <= 1'b1;
    end
  end

  // Port A writes, port B reads
  generate
    if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
      wire [7:0] unused_dout;

      RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({8{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_wr_test_on}}),
          .A_BIST_DIN ({8{ram_wr_test_on}}),
          .A_BIST_BM  ({8{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({8{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({8{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({8{ram_rd_test_on}}),
          .B_BIST_DIN ({8{ram_rd_test_on}}),
          .B_BIST_BM  ({8{ram_rd_test_mask_on}})
      );
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      wire [15:0] unused_dout;

      RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({16{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_wr_test_on}}),
          .A_BIST_DIN ({16{ram_wr_test_on}}),
          .A_BIST_BM  ({16{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({16{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({16{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({8{ram_rd_test_on}}),
          .B_BIST_DIN ({16{ram_rd_test_on}}),
          .B_BIST_BM  ({16{ram_rd_test_mask_on}})
      );
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      wire [31:0] unused_dout;

      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({32{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_wr_test_on}}),
          .A_BIST_DIN ({32{ram_wr_test_on}}),
          .A_BIST_BM  ({32{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({32{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({32{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({8{ram_rd_test_on}}),
          .B_BIST_DIN ({32{ram_rd_test_on}}),
          .B_BIST_BM  ({32{ram_rd_test_mask_on}})
      );
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      wire [7:0] unused_dout;

      RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({8{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{ram_wr_test_on}}),
          .A_BIST_DIN ({8{ram_wr_test_on}}),
          .A_BIST_BM  ({8{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({8{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({8{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({9{ram_rd_test_on}}),
          .B_BIST_DIN ({8{ram_rd_test_on}}),
          .B_BIST_BM  ({8{ram_rd_test_mask_on}})
      );
    end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
      wire [15:0] unused_dout;

      RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({16{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{ram_wr_test_on}}),
          .A_BIST_DIN ({16{ram_wr_test_on}}),
          .A_BIST_BM  ({16{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({16{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({16{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({9{ram_rd_test_on}}),
          .B_BIST_DIN ({16{ram_rd_test_on}}),
          .B_BIST_BM  ({16{ram_rd_test_mask_on}})
      );
    end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
      wire [31:0] unused_dout;

      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({32{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{ram_wr_test_on}}),
          .A_BIST_DIN ({32{ram_wr_test_on}}),
          .A_BIST_BM  ({32{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({32{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({32{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({9{ram_rd_test_on}}),
          .B_BIST_DIN ({32{ram_rd_test_on}}),
          .B_BIST_BM  ({32{ram_rd_test_mask_on}})
      );
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      wire [15:0] unused_dout;

      RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({16{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{ram_wr_test_on}}),
          .A_BIST_DIN ({16{ram_wr_test_on}}),
          .A_BIST_BM  ({16{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({16{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({16{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({10{ram_rd_test_on}}),
          .B_BIST_DIN ({16{ram_rd_test_on}}),
          .B_BIST_BM  ({16{ram_rd_test_mask_on}})
      );
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      wire [31:0] unused_dout;

      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_wr_en),
          .A_WEN      (ram_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (ram_wr_addr),
          .A_DIN      (ram_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_dout),
          .A_BM       ({32{ram_wr_mask_on}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{ram_wr_test_on}}),
          .A_BIST_DIN ({32{ram_wr_test_on}}),
          .A_BIST_BM  ({32{ram_wr_test_mask_on}}),
          .B_CLK      (clk),
          .B_MEN      (ram_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (ram_rd_en),
          .B_ADDR     (ram_rd_addr),
          .B_DIN      ({32{ram_rd_data_on}}),
          .B_DLY      (1'b1),
          .B_DOUT     (ram_rd_data),
          .B_BM       ({32{ram_rd_mask_on}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({10{ram_rd_test_on}}),
          .B_BIST_DIN ({32{ram_rd_test_on}}),
          .B_BIST_BM  ({32{ram_rd_test_mask_on}})
      );
    end else begin : g_unmapped
      // No macro of this shape exists; elaboration stops on the missing module
      mdt_ram_shape_not_available u_missing ();
    end
  endgenerate

endmodule
