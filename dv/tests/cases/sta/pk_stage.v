// ============================================================================
// pk_stage.v : record flops behind a reset stage and buffers
// ============================================================================

module mdt_pk (
    clk,
    rst_n,
    sch_go,
    pk_rec_valid,
    pk_rec_data,
    sch_wr_frame_valid,
    sch_wr_frame,
    reg_ring_base,
    reg_ring_size,
    reg_ring_tail,
    reg_ring_cfg_wr
);
  input clk;
  input rst_n;
  input sch_go;
  output pk_rec_valid;
  output [1:0] pk_rec_data;
  output sch_wr_frame_valid;
  output [1:0] sch_wr_frame;
  output [1:0] reg_ring_base;
  output reg_ring_size;
  output reg_ring_tail;
  output reg_ring_cfg_wr;
  wire [9:0] pk_unused_n;
  wire pk_low;
  wire pk_rst_n;
  wire pk_rst_unused;
  wire [1:0] pk_rst_buf_n;

  sg13g2_dfrbp_1 u_rst_stage_rst_stage_r_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(1'b1),
      .Q(pk_rst_n),
      .Q_N(pk_rst_unused)
  );
  sg13g2_buf_4 pk_rst_0_buf (
      .A(pk_rst_n),
      .X(pk_rst_buf_n[0])
  );
  sg13g2_buf_4 pk_rst_1_buf (
      .A(pk_rst_n),
      .X(pk_rst_buf_n[1])
  );
  sg13g2_tielo pk_low_cell (
      .L_LO(pk_low)
  );
  sg13g2_buf_1 sch_wr_frame_1_buf (
      .A(pk_low),
      .X(sch_wr_frame[1])
  );
  sg13g2_dfrbp_1 pk_rec_valid_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[0]),
      .D(sch_go),
      .Q(pk_rec_valid),
      .Q_N(pk_unused_n[0])
  );
  sg13g2_dfrbp_1 pk_rec_data_0_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[0]),
      .D(pk_rec_valid),
      .Q(pk_rec_data[0]),
      .Q_N(pk_unused_n[1])
  );
  sg13g2_dfrbp_1 pk_rec_data_1_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[0]),
      .D(pk_rec_data[0]),
      .Q(pk_rec_data[1]),
      .Q_N(pk_unused_n[2])
  );
  sg13g2_dfrbp_1 sch_wr_frame_valid_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[0]),
      .D(pk_rec_data[1]),
      .Q(sch_wr_frame_valid),
      .Q_N(pk_unused_n[3])
  );
  sg13g2_dfrbp_1 sch_wr_frame_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[0]),
      .D(sch_wr_frame_valid),
      .Q(sch_wr_frame[0]),
      .Q_N(pk_unused_n[4])
  );
  sg13g2_dfrbp_1 reg_ring_base_0_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[1]),
      .D(sch_wr_frame[0]),
      .Q(reg_ring_base[0]),
      .Q_N(pk_unused_n[5])
  );
  sg13g2_dfrbp_1 reg_ring_base_1_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[1]),
      .D(reg_ring_base[0]),
      .Q(reg_ring_base[1]),
      .Q_N(pk_unused_n[6])
  );
  sg13g2_dfrbp_1 reg_ring_size_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[1]),
      .D(reg_ring_base[1]),
      .Q(reg_ring_size),
      .Q_N(pk_unused_n[7])
  );
  sg13g2_dfrbp_1 reg_ring_tail_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[1]),
      .D(reg_ring_size),
      .Q(reg_ring_tail),
      .Q_N(pk_unused_n[8])
  );
  sg13g2_dfrbp_1 reg_ring_cfg_wr_reg (
      .CLK(clk),
      .RESET_B(pk_rst_buf_n[1]),
      .D(reg_ring_tail),
      .Q(reg_ring_cfg_wr),
      .Q_N(pk_unused_n[9])
  );
endmodule
