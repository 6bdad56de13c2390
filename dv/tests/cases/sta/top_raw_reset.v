// ============================================================================
// top_raw_reset.v : top, rst_n straight into mdt_reg
// ============================================================================

module mdt_top (
    clk,
    rst_n,
    sch_go,
    psel,
    pslverr
);
  input clk;
  input rst_n;
  input sch_go;
  input psel;
  output pslverr;
  wire rst_sync_n;
  wire sch_tpl_job;
  wire sch_running;
  wire sch_busy;

  mdt_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );
  mdt_sch u_sch (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sch_go(sch_go),
      .sch_tpl_job(sch_tpl_job),
      .sch_running(sch_running),
      .sch_busy(sch_busy)
  );
  mdt_reg u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .pslverr(pslverr),
      .sch_tpl_job(sch_tpl_job),
      .sch_running(sch_running),
      .sch_busy(sch_busy)
  );
endmodule
