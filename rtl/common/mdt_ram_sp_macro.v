// ============================================================================
// mdt_ram_sp_macro.v : IHP SG13G2 single-port SRAM macro selection
// ============================================================================

module mdt_ram_sp_macro (
    clk,
    rst_n,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  parameter DEPTH = 1024;
  parameter WIDTH = 32;

  localparam AW = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire ram_en;
  input wire ram_we;
  input wire [AW-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  wire ram_ren = ram_en && !ram_we;
  wire ram_wen = ram_en && ram_we;

  // --------------------------------------------------------------------------
  // Pin-group drivers
  // --------------------------------------------------------------------------
  // The test inputs are driven by one register per pin group rather than a
  // tie cell per pin, which would crowd the channel at the macro's pin edge.
  // They are ignored while BIST_EN is low. The bit masks stay tied high,
  // because a register here is low in the first cycle after reset and the
  // reset sweep of the histogram banks writes its first word in that cycle.
  // Keep stops synthesis from merging the registers.
  reg ram_test_on;
  reg ram_test_mask_on;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_test_on      <= 1'b0;
      ram_test_mask_on <= 1'b0;
    end else begin
      ram_test_on      <= 1'b1;
      ram_test_mask_on <= 1'b1;
    end
  end

  generate
    if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({6{ram_test_on}}),
          .A_BIST_DIN ({64{ram_test_on}}),
          .A_BIST_BM  ({64{ram_test_mask_on}})
      );
    end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
      RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({8{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_test_on}}),
          .A_BIST_DIN ({8{ram_test_on}}),
          .A_BIST_BM  ({8{ram_test_mask_on}})
      );
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_test_on}}),
          .A_BIST_DIN ({16{ram_test_on}}),
          .A_BIST_BM  ({16{ram_test_mask_on}})
      );
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({32{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_test_on}}),
          .A_BIST_DIN ({32{ram_test_on}}),
          .A_BIST_BM  ({32{ram_test_mask_on}})
      );
    end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({48{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_test_on}}),
          .A_BIST_DIN ({48{ram_test_on}}),
          .A_BIST_BM  ({48{ram_test_mask_on}})
      );
    end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({8{ram_test_on}}),
          .A_BIST_DIN ({64{ram_test_on}}),
          .A_BIST_BM  ({64{ram_test_mask_on}})
      );
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({8{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{ram_test_on}}),
          .A_BIST_DIN ({8{ram_test_on}}),
          .A_BIST_BM  ({8{ram_test_mask_on}})
      );
    end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{ram_test_on}}),
          .A_BIST_DIN ({16{ram_test_on}}),
          .A_BIST_BM  ({16{ram_test_mask_on}})
      );
    end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({32{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{ram_test_on}}),
          .A_BIST_DIN ({32{ram_test_on}}),
          .A_BIST_BM  ({32{ram_test_mask_on}})
      );
    end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({9{ram_test_on}}),
          .A_BIST_DIN ({64{ram_test_on}}),
          .A_BIST_BM  ({64{ram_test_mask_on}})
      );
    end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({8{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{ram_test_on}}),
          .A_BIST_DIN ({8{ram_test_on}}),
          .A_BIST_BM  ({8{ram_test_mask_on}})
      );
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{ram_test_on}}),
          .A_BIST_DIN ({16{ram_test_on}}),
          .A_BIST_BM  ({16{ram_test_mask_on}})
      );
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({32{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{ram_test_on}}),
          .A_BIST_DIN ({32{ram_test_on}}),
          .A_BIST_BM  ({32{ram_test_mask_on}})
      );
    end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{ram_test_on}}),
          .A_BIST_DIN ({64{ram_test_on}}),
          .A_BIST_BM  ({64{ram_test_mask_on}})
      );
    end else if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({64{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({11{ram_test_on}}),
          .A_BIST_DIN ({64{ram_test_on}}),
          .A_BIST_BM  ({64{ram_test_mask_on}})
      );
    end else if (DEPTH == 4096 && WIDTH == 8) begin : g_4096x8
      RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({8{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({12{ram_test_on}}),
          .A_BIST_DIN ({8{ram_test_on}}),
          .A_BIST_BM  ({8{ram_test_mask_on}})
      );
    end else if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (ram_en),
          .A_WEN      (ram_wen),
          .A_REN      (ram_ren),
          .A_ADDR     (ram_addr),
          .A_DIN      (ram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (ram_rdata),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({12{ram_test_on}}),
          .A_BIST_DIN ({16{ram_test_on}}),
          .A_BIST_BM  ({16{ram_test_mask_on}})
      );
    end else begin : g_unmapped
      // No macro of this shape exists; elaboration stops on the missing module
      mdt_ram_shape_not_available u_missing ();
    end
  endgenerate

endmodule
