// ============================================================================
// reg_stage_held.v : register block whose reset never releases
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
  wire reg_rst_q;
  wire reg_rst_q_n;
  wire reg_rst_unused;
  wire reg_busy;
  wire reg_run_d;
  wire reg_run;
  wire reg_run_n;

  sg13g2_dfrbp_1 u_rst_stage_rst_stage_r_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(1'b1),
      .Q(reg_rst_q),
      .Q_N(reg_rst_unused)
  );
  sg13g2_inv_1 reg_rst_inv (
      .A(reg_rst_q),
      .Y(reg_rst_q_n)
  );
  sg13g2_and2_1 reg_rst_and (
      .A(reg_rst_q),
      .B(reg_rst_q_n),
      .X(reg_rst_n)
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
      .RESET_B(reg_rst_n),
      .D(reg_run_d),
      .Q(reg_run),
      .Q_N(reg_run_n)
  );
endmodule
