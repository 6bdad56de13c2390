// ============================================================================
// ram.v : SRAM wrappers, test inputs from their own flop
// ============================================================================

module mdt_ram_sp_macro (
    clk,
    rst_n
);
  input clk;
  input rst_n;
  wire ram_high;
  wire ram_low;
  wire ram_bist_q;
  wire ram_bist_n;
  wire ram_cmd_q;
  wire ram_cmd_n;

  sg13g2_tiehi ram_high_cell (
      .L_HI(ram_high)
  );
  sg13g2_tielo ram_low_cell (
      .L_LO(ram_low)
  );
  sg13g2_dfrbp_1 ram_bist_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(ram_low),
      .Q(ram_bist_q),
      .Q_N(ram_bist_n)
  );
  sg13g2_dfrbp_1 ram_cmd_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(ram_bist_q),
      .Q(ram_cmd_q),
      .Q_N(ram_cmd_n)
  );
  RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
      .A_DLY(ram_high),
      .A_CLK(clk),
      .A_MEN(ram_cmd_q),
      .A_WEN(ram_cmd_q),
      .A_REN(ram_cmd_q),
      .A_ADDR({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q
      }),
      .A_DIN({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q
      }),
      .A_BM({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q
      }),
      .A_BIST_CLK(ram_low),
      .A_BIST_EN(ram_low),
      .A_BIST_MEN(ram_low),
      .A_BIST_WEN(ram_low),
      .A_BIST_REN(ram_low),
      .A_BIST_ADDR({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q
      }),
      .A_BIST_DIN({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q
      }),
      .A_BIST_BM({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q
      })
  );
endmodule

module mdt_ram_2p_macro (
    clk,
    rst_n
);
  input clk;
  input rst_n;
  wire ram_high;
  wire ram_low;
  wire ram_bist_q;
  wire ram_bist_n;
  wire ram_cmd_q;
  wire ram_cmd_n;

  sg13g2_tiehi ram_high_cell (
      .L_HI(ram_high)
  );
  sg13g2_tielo ram_low_cell (
      .L_LO(ram_low)
  );
  sg13g2_dfrbp_1 ram_bist_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(ram_low),
      .Q(ram_bist_q),
      .Q_N(ram_bist_n)
  );
  sg13g2_dfrbp_1 ram_cmd_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(ram_bist_q),
      .Q(ram_cmd_q),
      .Q_N(ram_cmd_n)
  );
  RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
      .A_DLY(ram_high),
      .A_CLK(clk),
      .A_MEN(ram_cmd_q),
      .A_WEN(ram_cmd_q),
      .A_REN(ram_cmd_q),
      .A_ADDR({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q
      }),
      .A_DIN({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q
      }),
      .A_BM({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q
      }),
      .A_BIST_CLK(ram_low),
      .A_BIST_EN(ram_low),
      .A_BIST_MEN(ram_low),
      .A_BIST_WEN(ram_low),
      .A_BIST_REN(ram_low),
      .A_BIST_ADDR({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q
      }),
      .A_BIST_DIN({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q
      }),
      .A_BIST_BM({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q
      }),
      .B_DLY(ram_high),
      .B_CLK(clk),
      .B_MEN(ram_cmd_q),
      .B_WEN(ram_cmd_q),
      .B_REN(ram_cmd_q),
      .B_ADDR({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q
      }),
      .B_DIN({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q
      }),
      .B_BM({
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q,
          ram_cmd_q, ram_cmd_q, ram_cmd_q, ram_cmd_q
      }),
      .B_BIST_CLK(ram_low),
      .B_BIST_EN(ram_low),
      .B_BIST_MEN(ram_low),
      .B_BIST_WEN(ram_low),
      .B_BIST_REN(ram_low),
      .B_BIST_ADDR({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q
      }),
      .B_BIST_DIN({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q
      }),
      .B_BIST_BM({
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q,
          ram_bist_q, ram_bist_q, ram_bist_q, ram_bist_q
      })
  );
endmodule
