// ============================================================================
// mdt_ffw_ctl.v : forward transform input, plan table and peak
// ============================================================================

module mdt_ffw_ctl (
    clk,
    rst_n,
    fir_valid,
    fir_data,
    fir_sb,
    fir_tshift,
    sch_snap,
    plan_fwd_wr,
    plan_fwd_tag,
    plan_fwd_mask,
    plan_fwd_late,
    plan_rest_wr,
    plan_rest_tag,
    plan_rest_shift,
    plan_rest_mask,
    plan_shift_wr,
    plan_shift_tag,
    plan_shift,
    plan_inv_wr,
    plan_inv_tag,
    plan_inv_mask,
    core_out_valid,
    core_out_re,
    core_out_im,
    core_out_sb,
    ctl_start,
    ctl_tag,
    ctl_coded,
    ctl_auto,
    ctl_size,
    ctl_fwd_cfg,
    ctl_inv_cfg,
    ctl_xshift_cfg,
    ctl_fin_start,
    ctl_fin_peak,
    ctl_plan_mask,
    ctl_in_valid,
    ctl_in_re,
    ctl_in_sb,
    ctl_plan
);

  `include "mdt_defs.vh"

  parameter STAGES = MDT_STAGES;

  localparam DW = MDT_DATA_W;
  localparam SW = MDT_SB_W;
  localparam NW = STAGES;
  localparam TAG_W = 3;
  localparam TAGS = 1 << TAG_W;
  localparam CSW = SW + TAG_W;
  localparam SHIFT_W = 6;
  localparam PLAN_W = MDT_STAGES + SHIFT_W;
  localparam SH_W = MDT_XS_TSHIFT_W;
  localparam WIDE_W = DW + (1 << SH_W) - 1;
  localparam PEAK_W = DW + 1;
  localparam [SH_W-1:0] AUTO_OFF_TSHIFT = 2;

  input wire clk;
  input wire rst_n;
  input wire fir_valid;
  input wire [DW-1:0] fir_data;
  input wire [SW-1:0] fir_sb;
  input wire [SH_W-1:0] fir_tshift;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  input wire plan_fwd_wr;
  input wire [TAG_W-1:0] plan_fwd_tag;
  input wire [NW-1:0] plan_fwd_mask;
  input wire plan_fwd_late;
  input wire plan_rest_wr;
  input wire [TAG_W-1:0] plan_rest_tag;
  input wire [SHIFT_W-1:0] plan_rest_shift;
  input wire [NW-1:0] plan_rest_mask;
  input wire plan_shift_wr;
  input wire [TAG_W-1:0] plan_shift_tag;
  input wire [SHIFT_W-1:0] plan_shift;
  input wire plan_inv_wr;
  input wire [TAG_W-1:0] plan_inv_tag;
  input wire [NW-1:0] plan_inv_mask;
  input wire core_out_valid;
  input wire [DW-1:0] core_out_re;
  input wire [DW-1:0] core_out_im;
  input wire [CSW-1:0] core_out_sb;
  output wire ctl_start;
  output wire [TAG_W-1:0] ctl_tag;
  output wire ctl_coded;
  output wire ctl_auto;
  output wire [MDT_SIZE_W-1:0] ctl_size;
  output wire [NW-1:0] ctl_fwd_cfg;
  output wire [NW-1:0] ctl_inv_cfg;
  output wire [MDT_XSHIFT_W-1:0] ctl_xshift_cfg;
  output wire ctl_fin_start;
  output wire [PEAK_W-1:0] ctl_fin_peak;
  output wire [TAGS*NW-1:0] ctl_plan_mask;
  output wire ctl_in_valid;
  output wire [DW-1:0] ctl_in_re;
  output wire [CSW-1:0] ctl_in_sb;
  output wire [PLAN_W-1:0] ctl_plan;

  // --------------------------------------------------------------------------
  // Job settings and tag
  // --------------------------------------------------------------------------
  wire ctl_in_first = fir_sb[MDT_SB_FIRST];
  wire ctl_in_start = fir_valid & ctl_in_first;
  wire [MDT_SNAP_W-1:0] ctl_snap_sel = fir_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                             sch_snap[MDT_SNAP_W-1:0];
  wire ctl_snap_coded = ctl_snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
  wire ctl_snap_auto = ctl_snap_sel[MDT_CFG_AUTO];
  wire [SH_W-1:0] ctl_snap_tshift = ctl_snap_auto ? fir_tshift : AUTO_OFF_TSHIFT;

  reg ctl_cfg_coded;
  reg [SH_W-1:0] ctl_cfg_tshift;
  reg [TAG_W-1:0] ctl_tag_q;

  wire ctl_cur_coded = ctl_in_start ? ctl_snap_coded : ctl_cfg_coded;
  wire [SH_W-1:0] ctl_cur_tshift = ctl_in_start ? ctl_snap_tshift : ctl_cfg_tshift;
  wire [TAG_W-1:0] ctl_cur_tag = ctl_in_start ? ctl_tag_q + 1'b1 : ctl_tag_q;
  wire ctl_in_tpl = ctl_cur_coded & (fir_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_cfg_coded  <= 1'b0;
      ctl_cfg_tshift <= {SH_W{1'b0}};
      ctl_tag_q      <= {TAG_W{1'b0}};
    end else if (ctl_in_start) begin
      ctl_cfg_coded  <= ctl_cur_coded;
      ctl_cfg_tshift <= ctl_cur_tshift;
      ctl_tag_q      <= ctl_cur_tag;
    end
  end

  assign ctl_start      = ctl_in_start;
  assign ctl_tag        = ctl_cur_tag;
  assign ctl_coded      = ctl_snap_coded;
  assign ctl_auto       = ctl_snap_auto;
  assign ctl_size       = ctl_snap_sel[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  assign ctl_fwd_cfg    = ctl_snap_sel[MDT_CFG_SFWD_LSB+:NW];
  assign ctl_inv_cfg    = ctl_snap_sel[MDT_CFG_SINV_LSB+:NW];
  assign ctl_xshift_cfg = ctl_snap_sel[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W];

  // --------------------------------------------------------------------------
  // Input register, template shift
  // --------------------------------------------------------------------------
  wire [WIDE_W-1:0] ctl_tpl_wide = {{(WIDE_W - DW) {fir_data[DW-1]}}, fir_data} << ctl_cur_tshift;
  wire [WIDE_W-1:DW-1] ctl_tpl_top = ctl_tpl_wide[WIDE_W-1:DW-1];
  wire ctl_tpl_over = ~((&ctl_tpl_top) | ~(|ctl_tpl_top));
  wire [DW-1:0] ctl_tpl_data = ctl_tpl_over ? {fir_data[DW-1], {(DW - 1) {~fir_data[DW-1]}}} :
                                              ctl_tpl_wide[DW-1:0];

  reg ctl_in_valid_q;
  reg [DW-1:0] ctl_in_re_q;
  reg [CSW-1:0] ctl_in_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_in_valid_q <= 1'b0;
    else ctl_in_valid_q <= fir_valid;
  end

  always @(posedge clk) begin
    if (fir_valid) begin
      ctl_in_re_q <= ctl_in_tpl ? ctl_tpl_data : fir_data;
      ctl_in_sb_q <= {ctl_cur_tag, fir_sb};
      ctl_in_sb_q[MDT_SB_ASAT] <= fir_sb[MDT_SB_ASAT] | (ctl_in_tpl & ctl_tpl_over);
    end
  end

  assign ctl_in_valid = ctl_in_valid_q;
  assign ctl_in_re    = ctl_in_re_q;
  assign ctl_in_sb    = ctl_in_sb_q;

  // --------------------------------------------------------------------------
  // Plan table
  // --------------------------------------------------------------------------
  reg [NW-1:0] ctl_fwd_tab[0:TAGS-1];
  reg [TAGS-1:0] ctl_late_tab;
  reg [SHIFT_W-1:0] ctl_shift_tab[0:TAGS-1];
  reg [NW-1:0] ctl_inv_tab[0:TAGS-1];
  integer t;

  // a start and a completion never name the same tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_late_tab <= {TAGS{1'b0}};
      for (t = 0; t < TAGS; t = t + 1) begin
        ctl_fwd_tab[t]   <= {NW{1'b0}};
        ctl_shift_tab[t] <= {SHIFT_W{1'b0}};
        ctl_inv_tab[t]   <= {NW{1'b0}};
      end
    end else begin
      for (t = 0; t < TAGS; t = t + 1) begin
        if (plan_fwd_wr && plan_fwd_tag == t[TAG_W-1:0]) begin
          ctl_fwd_tab[t]  <= plan_fwd_mask;
          ctl_late_tab[t] <= plan_fwd_late;
        end
        if (plan_rest_wr && plan_rest_tag == t[TAG_W-1:0]) begin
          ctl_shift_tab[t] <= plan_rest_shift;
          ctl_inv_tab[t]   <= plan_rest_mask;
        end else begin
          if (plan_shift_wr && plan_shift_tag == t[TAG_W-1:0]) ctl_shift_tab[t] <= plan_shift;
          if (plan_inv_wr && plan_inv_tag == t[TAG_W-1:0]) ctl_inv_tab[t] <= plan_inv_mask;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < TAGS; g = g + 1) begin : g_tab
      assign ctl_plan_mask[g*NW+:NW] = ctl_fwd_tab[g];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Template spectrum peak T_pk and plan completion
  // --------------------------------------------------------------------------
  // |re| + |im| of the conjugate as mdt_xsp stores it, whose imaginary part
  // saturates at -131,072
  wire [TAG_W-1:0] ctl_out_tag = core_out_sb[CSW-1:SW];
  wire ctl_out_first = core_out_sb[MDT_SB_FIRST];
  wire [MDT_SNAP_W-1:0] ctl_out_snap = core_out_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                                 sch_snap[MDT_SNAP_W-1:0];
  wire ctl_out_tpl = ctl_out_snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED] &
      (core_out_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL);
  wire [DW-1:0] ctl_out_abs_re = core_out_re[DW-1] ? ~core_out_re + 1'b1 : core_out_re;
  wire ctl_im_min = (core_out_im == {1'b1, {(DW - 1) {1'b0}}});
  wire [DW-1:0] ctl_out_abs_im = ctl_im_min ? {1'b0, {(DW - 1) {1'b1}}} :
                                 core_out_im[DW-1] ? ~core_out_im + 1'b1 : core_out_im;
  wire [PEAK_W-1:0] ctl_out_level = {1'b0, ctl_out_abs_re} + {1'b0, ctl_out_abs_im};
  reg [PEAK_W-1:0] ctl_peak_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_peak_q <= {PEAK_W{1'b0}};
    else if (core_out_valid & ctl_out_tpl) begin
      if (ctl_out_first | (ctl_out_level > ctl_peak_q)) ctl_peak_q <= ctl_out_level;
    end
  end

  assign ctl_fin_start = core_out_valid & ctl_out_first & ctl_late_tab[ctl_out_tag];
  assign ctl_fin_peak  = ctl_peak_q;

  // The plan word keeps the lane width; masks of absent stages read zero
  generate
    if (NW < MDT_STAGES) begin : g_plan_pad
      assign ctl_plan = {
        ctl_shift_tab[ctl_out_tag], {(MDT_STAGES - NW) {1'b0}}, ctl_inv_tab[ctl_out_tag]
      };
    end else begin : g_plan_full
      assign ctl_plan = {ctl_shift_tab[ctl_out_tag], ctl_inv_tab[ctl_out_tag]};
    end
  endgenerate

endmodule
