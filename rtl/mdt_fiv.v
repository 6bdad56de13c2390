// ============================================================================
// mdt_fiv.v : inverse radix-2^2 SDF transform, DIT
// ============================================================================

module mdt_fiv (
    clk,
    rst_n,
    xsp_valid,
    xsp_re,
    xsp_im,
    xsp_sb,
    sch_snap,
    fiv_valid,
    fiv_data,
    fiv_sb
);

  `include "mdt_defs.vh"

  parameter MAX_BINS = 2048;

  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;

  input wire clk;
  input wire rst_n;
  input wire xsp_valid;
  input wire [DW-1:0] xsp_re;
  input wire [DW-1:0] xsp_im;
  input wire [SW-1:0] xsp_sb;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire fiv_valid;
  output wire [DW-1:0] fiv_data;
  output wire [SW-1:0] fiv_sb;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  reg in_valid_q;
  reg [DW-1:0] in_re_q, in_im_q;
  reg [SW-1:0] in_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= xsp_valid;
  end

  always @(posedge clk) begin
    if (xsp_valid) begin
      in_re_q <= xsp_re;
      in_im_q <= xsp_im;
      in_sb_q <= xsp_sb;
    end
  end

  // --------------------------------------------------------------------------
  // Stages, real part out
  // --------------------------------------------------------------------------
  // the imaginary part of the inverse transform is dropped
  wire [DW-1:0] unused_out_im;

  mdt_sdf_core #(
      .INVERSE(1)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .sch_snap      (sch_snap),
      .core_in_valid (in_valid_q),
      .core_in_re    (in_re_q),
      .core_in_im    (in_im_q),
      .core_in_sb    (in_sb_q),
      .core_out_valid(fiv_valid),
      .core_out_re   (fiv_data),
      .core_out_im   (unused_out_im),
      .core_out_sb   (fiv_sb)
  );

endmodule
