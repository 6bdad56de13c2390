// ============================================================================
// mdt_ffw.v : forward radix-2^2 SDF transform, DIF
// ============================================================================

module mdt_ffw (
    clk,
    rst_n,
    fir_valid,
    fir_data,
    fir_sb,
    sch_snap,
    ffw_valid,
    ffw_re,
    ffw_im,
    ffw_sb
);

  `include "mdt_defs.vh"

  parameter MAX_BINS = 2048;

  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;
  localparam TPL_GAIN = 2;

  input wire clk;
  input wire rst_n;
  input wire fir_valid;
  input wire [DW-1:0] fir_data;
  input wire [SW-1:0] fir_sb;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire ffw_valid;
  output wire [DW-1:0] ffw_re;
  output wire [DW-1:0] ffw_im;
  output wire [SW-1:0] ffw_sb;

  // --------------------------------------------------------------------------
  // Input register, template gain
  // --------------------------------------------------------------------------
  wire in_first = fir_sb[MDT_SB_FIRST];
  wire [MDT_SNAP_W-1:0] snap_sel = fir_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                         sch_snap[MDT_SNAP_W-1:0];
  reg cfg_coded;
  wire cur_coded = (fir_valid & in_first) ? snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED] : cfg_coded;
  wire in_tpl = cur_coded & (fir_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_coded <= 1'b0;
    else if (fir_valid & in_first) cfg_coded <= cur_coded;
  end

  // The template spectrum uses a quarter of the range otherwise; mdt_xsp
  // shifts its product two bits further to give the gain back.
  wire [TPL_GAIN:0] in_top = fir_data[DW-1:DW-TPL_GAIN-1];
  wire tpl_over = ~((&in_top) | ~(|in_top));
  wire [DW-1:0] tpl_data = tpl_over ? {fir_data[DW-1], {(DW - 1) {~fir_data[DW-1]}}} :
                                      {fir_data[DW-TPL_GAIN-1:0], {TPL_GAIN{1'b0}}};

  reg in_valid_q;
  reg [DW-1:0] in_re_q;
  reg [SW-1:0] in_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= fir_valid;
  end

  always @(posedge clk) begin
    if (fir_valid) begin
      in_re_q <= in_tpl ? tpl_data : fir_data;
      in_sb_q <= fir_sb;
      in_sb_q[MDT_SB_ASAT] <= fir_sb[MDT_SB_ASAT] | (in_tpl & tpl_over);
    end
  end

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  mdt_sdf_core #(
      .INVERSE(0)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .sch_snap      (sch_snap),
      .core_in_valid (in_valid_q),
      .core_in_re    (in_re_q),
      .core_in_im    ({DW{1'b0}}),
      .core_in_sb    (in_sb_q),
      .core_out_valid(ffw_valid),
      .core_out_re   (ffw_re),
      .core_out_im   (ffw_im),
      .core_out_sb   (ffw_sb)
  );

endmodule
