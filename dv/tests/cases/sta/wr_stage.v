// ============================================================================
// wr_stage.v : record writer behind its own reset stage
// ============================================================================

module mdt_wr (
    clk,
    rst_n,
    pk_rec_valid,
    pk_rec_data,
    sch_wr_frame_valid,
    sch_wr_frame,
    reg_ring_base,
    reg_ring_size,
    reg_ring_tail,
    reg_ring_cfg_wr,
    wr_busy
);
  input clk;
  input rst_n;
  input pk_rec_valid;
  input [1:0] pk_rec_data;
  input sch_wr_frame_valid;
  input [1:0] sch_wr_frame;
  input [1:0] reg_ring_base;
  input reg_ring_size;
  input reg_ring_tail;
  input reg_ring_cfg_wr;
  output wr_busy;
  wire wr_rec_any;
  wire wr_frame_any;
  wire wr_ring_any;
  wire wr_busy_d;
  wire wr_busy_n;
  wire wr_rst_n;
  wire wr_rst_unused;

  sg13g2_dfrbp_1 u_rst_stage_rst_stage_r_reg (
      .CLK(clk),
      .RESET_B(rst_n),
      .D(1'b1),
      .Q(wr_rst_n),
      .Q_N(wr_rst_unused)
  );
  sg13g2_or4_1 wr_rec_or (
      .A(pk_rec_valid),
      .B(pk_rec_data[0]),
      .C(pk_rec_data[1]),
      .D(sch_wr_frame_valid),
      .X(wr_rec_any)
  );
  sg13g2_or4_1 wr_ring_or (
      .A(reg_ring_base[0]),
      .B(reg_ring_base[1]),
      .C(reg_ring_size),
      .D(reg_ring_tail),
      .X(wr_ring_any)
  );
  sg13g2_or2_1 wr_frame_or (
      .A(sch_wr_frame[0]),
      .B(reg_ring_cfg_wr),
      .X(wr_frame_any)
  );
  sg13g2_or3_1 wr_busy_or (
      .A(wr_rec_any),
      .B(wr_ring_any),
      .C(wr_frame_any),
      .X(wr_busy_d)
  );
  sg13g2_dfrbp_1 wr_busy_reg (
      .CLK(clk),
      .RESET_B(wr_rst_n),
      .D(wr_busy_d),
      .Q(wr_busy),
      .Q_N(wr_busy_n)
  );
endmodule
