// ============================================================================
// sch_stage.v : scheduler flags behind its own reset stage
// ============================================================================

module mdt_sch (
    clk,
    rst_n,
    sch_go,
    sch_tpl_job,
    sch_running,
    sch_busy
);
  input clk;
  input rst_n;
  input sch_go;
  output sch_tpl_job;
  output sch_running;
  output sch_busy;
  wire sch_tpl_job_r;
  wire sch_run_r;
  wire sch_busy_r;
  wire sch_busy_d;
  wire [2:0] sch_unused_n;
  wire sch_rst_n;
  wire sch_rst_unused;

  sg13g2_dfrbp_1 u_rst_stage_rst_stage_r_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(1'b1),
      .Q(sch_rst_n),
      .Q_N(sch_rst_unused)
  );
  sg13g2_dfrbp_1 sch_tpl_job_r_reg (
      .CLK(clk),
      .RESET_B(sch_rst_n),
      .D(sch_go),
      .Q(sch_tpl_job_r),
      .Q_N(sch_unused_n[0])
  );
  sg13g2_dfrbp_1 sch_run_r_reg (
      .CLK(clk),
      .RESET_B(sch_rst_n),
      .D(sch_tpl_job_r),
      .Q(sch_run_r),
      .Q_N(sch_unused_n[1])
  );
  sg13g2_or2_1 sch_busy_or (
      .A(sch_run_r),
      .B(sch_tpl_job_r),
      .X(sch_busy_d)
  );
  sg13g2_dfrbp_1 sch_busy_r_reg (
      .CLK(clk),
      .RESET_B(sch_rst_n),
      .D(sch_busy_d),
      .Q(sch_busy_r),
      .Q_N(sch_unused_n[2])
  );
  assign sch_tpl_job = sch_tpl_job_r;
  assign sch_running = sch_run_r;
  assign sch_busy = sch_busy_r;
endmodule
