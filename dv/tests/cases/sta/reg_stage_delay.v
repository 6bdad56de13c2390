// ============================================================================
// reg_stage_delay.v : delay cells between the reset stage and a flop
// ============================================================================

module mdt_reg (
    clk,
    rst_n,
    psel,
    pslverr,
    sch_tpl_job,
    sch_running,
    sch_busy
);
  input clk;
  input rst_n;
  input psel;
  output pslverr;
  input sch_tpl_job;
  input sch_running;
  input sch_busy;
  wire reg_rst_n;
  wire reg_rst_unused;
  wire [17:0] reg_rst_delay;
  wire reg_busy;
  wire reg_run_d;
  wire reg_run;
  wire reg_run_n;

  sg13g2_dfrbp_1 u_rst_stage_rst_stage_r_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(1'b1),
      .Q(reg_rst_n),
      .Q_N(reg_rst_unused)
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_0_cell (
      .A(reg_rst_n),
      .X(reg_rst_delay[0])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_1_cell (
      .A(reg_rst_delay[0]),
      .X(reg_rst_delay[1])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_2_cell (
      .A(reg_rst_delay[1]),
      .X(reg_rst_delay[2])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_3_cell (
      .A(reg_rst_delay[2]),
      .X(reg_rst_delay[3])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_4_cell (
      .A(reg_rst_delay[3]),
      .X(reg_rst_delay[4])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_5_cell (
      .A(reg_rst_delay[4]),
      .X(reg_rst_delay[5])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_6_cell (
      .A(reg_rst_delay[5]),
      .X(reg_rst_delay[6])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_7_cell (
      .A(reg_rst_delay[6]),
      .X(reg_rst_delay[7])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_8_cell (
      .A(reg_rst_delay[7]),
      .X(reg_rst_delay[8])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_9_cell (
      .A(reg_rst_delay[8]),
      .X(reg_rst_delay[9])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_10_cell (
      .A(reg_rst_delay[9]),
      .X(reg_rst_delay[10])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_11_cell (
      .A(reg_rst_delay[10]),
      .X(reg_rst_delay[11])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_12_cell (
      .A(reg_rst_delay[11]),
      .X(reg_rst_delay[12])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_13_cell (
      .A(reg_rst_delay[12]),
      .X(reg_rst_delay[13])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_14_cell (
      .A(reg_rst_delay[13]),
      .X(reg_rst_delay[14])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_15_cell (
      .A(reg_rst_delay[14]),
      .X(reg_rst_delay[15])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_16_cell (
      .A(reg_rst_delay[15]),
      .X(reg_rst_delay[16])
  );
  sg13g2_dlygate4sd3_1 reg_rst_delay_17_cell (
      .A(reg_rst_delay[16]),
      .X(reg_rst_delay[17])
  );
  sg13g2_or3_1 reg_busy_or (
      .A(sch_tpl_job),
      .B(sch_running),
      .C(sch_busy),
      .X(reg_busy)
  );
  sg13g2_and2_1 reg_err_and (
      .A(psel),
      .B(reg_busy),
      .X(pslverr)
  );
  sg13g2_nor2b_1 reg_run_nor (
      .A(sch_running),
      .B_N(psel),
      .Y(reg_run_d)
  );
  sg13g2_dfrbp_1 reg_run_reg (
      .CLK(clk),
      .RESET_B(reg_rst_delay[17]),
      .D(reg_run_d),
      .Q(reg_run),
      .Q_N(reg_run_n)
  );
endmodule
