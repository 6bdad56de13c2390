// ============================================================================
// top_stage_glue.v : top, a reset stage outside the units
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
  wire glue_rst_n;
  wire glue_rst_unused;
  wire sch_tpl_job;
  wire sch_running;
  wire sch_busy;
  wire pk_rec_valid;
  wire [1:0] pk_rec_data;
  wire sch_wr_frame_valid;
  wire [1:0] sch_wr_frame;
  wire [1:0] reg_ring_base;
  wire reg_ring_size;
  wire reg_ring_tail;
  wire reg_ring_cfg_wr;

  mdt_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );
  sg13g2_dfrbp_1 glue_stage_reg (
      .CLK(clk),
      .RESET_B(rst_sync_n),
      .D(1'b1),
      .Q(glue_rst_n),
      .Q_N(glue_rst_unused)
  );
  mdt_sch u_sch (
      .clk(clk),
      .rst_n(glue_rst_n),
      .sch_go(sch_go),
      .sch_tpl_job(sch_tpl_job),
      .sch_running(sch_running),
      .sch_busy(sch_busy)
  );
  mdt_reg u_reg (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .pslverr(pslverr),
      .sch_tpl_job(sch_tpl_job),
      .sch_running(sch_running),
      .sch_busy(sch_busy)
  );
  mdt_pk u_pk (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sch_go(sch_go),
      .pk_rec_valid(pk_rec_valid),
      .pk_rec_data(pk_rec_data),
      .sch_wr_frame_valid(sch_wr_frame_valid),
      .sch_wr_frame(sch_wr_frame),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_tail(reg_ring_tail),
      .reg_ring_cfg_wr(reg_ring_cfg_wr)
  );
  mdt_wr u_wr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pk_rec_valid(pk_rec_valid),
      .pk_rec_data(pk_rec_data),
      .sch_wr_frame_valid(sch_wr_frame_valid),
      .sch_wr_frame(sch_wr_frame),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_tail(reg_ring_tail),
      .reg_ring_cfg_wr(reg_ring_cfg_wr),
      .wr_busy()
  );
endmodule
