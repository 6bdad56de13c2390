// ============================================================================
// top_stage_cross.v : top, mdt_sch reset by the stage of mdt_reg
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
  wire reg_rst_out;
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
  mdt_sch u_sch (
      .clk(clk),
      .rst_n(reg_rst_out),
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
      .sch_busy(sch_busy),
      .reg_rst_out(reg_rst_out)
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
