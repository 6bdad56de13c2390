// ============================================================================
// top_reset_delay.v : top, delay cells before the reset of mdt_reg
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
  wire [17:0] rst_delay;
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
      .rst_n(rst_sync_n),
      .sch_go(sch_go),
      .sch_tpl_job(sch_tpl_job),
      .sch_running(sch_running),
      .sch_busy(sch_busy)
  );
  sg13g2_dlygate4sd3_1 rst_delay_0_cell (
      .A(rst_sync_n),
      .X(rst_delay[0])
  );
  sg13g2_dlygate4sd3_1 rst_delay_1_cell (
      .A(rst_delay[0]),
      .X(rst_delay[1])
  );
  sg13g2_dlygate4sd3_1 rst_delay_2_cell (
      .A(rst_delay[1]),
      .X(rst_delay[2])
  );
  sg13g2_dlygate4sd3_1 rst_delay_3_cell (
      .A(rst_delay[2]),
      .X(rst_delay[3])
  );
  sg13g2_dlygate4sd3_1 rst_delay_4_cell (
      .A(rst_delay[3]),
      .X(rst_delay[4])
  );
  sg13g2_dlygate4sd3_1 rst_delay_5_cell (
      .A(rst_delay[4]),
      .X(rst_delay[5])
  );
  sg13g2_dlygate4sd3_1 rst_delay_6_cell (
      .A(rst_delay[5]),
      .X(rst_delay[6])
  );
  sg13g2_dlygate4sd3_1 rst_delay_7_cell (
      .A(rst_delay[6]),
      .X(rst_delay[7])
  );
  sg13g2_dlygate4sd3_1 rst_delay_8_cell (
      .A(rst_delay[7]),
      .X(rst_delay[8])
  );
  sg13g2_dlygate4sd3_1 rst_delay_9_cell (
      .A(rst_delay[8]),
      .X(rst_delay[9])
  );
  sg13g2_dlygate4sd3_1 rst_delay_10_cell (
      .A(rst_delay[9]),
      .X(rst_delay[10])
  );
  sg13g2_dlygate4sd3_1 rst_delay_11_cell (
      .A(rst_delay[10]),
      .X(rst_delay[11])
  );
  sg13g2_dlygate4sd3_1 rst_delay_12_cell (
      .A(rst_delay[11]),
      .X(rst_delay[12])
  );
  sg13g2_dlygate4sd3_1 rst_delay_13_cell (
      .A(rst_delay[12]),
      .X(rst_delay[13])
  );
  sg13g2_dlygate4sd3_1 rst_delay_14_cell (
      .A(rst_delay[13]),
      .X(rst_delay[14])
  );
  sg13g2_dlygate4sd3_1 rst_delay_15_cell (
      .A(rst_delay[14]),
      .X(rst_delay[15])
  );
  sg13g2_dlygate4sd3_1 rst_delay_16_cell (
      .A(rst_delay[15]),
      .X(rst_delay[16])
  );
  sg13g2_dlygate4sd3_1 rst_delay_17_cell (
      .A(rst_delay[16]),
      .X(rst_delay[17])
  );
  mdt_reg u_reg (
      .clk(clk),
      .rst_n(rst_delay[17]),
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
