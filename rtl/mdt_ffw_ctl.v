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
  wire in_first = fir_sb[MDT_SB_FIRST];
  wire start = fir_valid & in_first;
  wire [MDT_SNAP_W-1:0] snap_sel = fir_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                         sch_snap[MDT_SNAP_W-1:0];
  wire snap_coded = snap_sel[MDT_CFG_MODE_LSB+MDT_MODE_CODED];
  wire snap_auto = snap_sel[MDT_CFG_AUTO];
  wire [SH_W-1:0] snap_tshift = snap_auto ? fir_tshift : AUTO_OFF_TSHIFT;

  reg cfg_coded;
  reg [SH_W-1:0] cfg_tshift;
  reg [TAG_W-1:0] tag_q;

  wire cur_coded = start ? snap_coded : cfg_coded;
  wire [SH_W-1:0] cur_tshift = start ? snap_tshift : cfg_tshift;
  wire [TAG_W-1:0] cur_tag = start ? tag_q + 1'b1 : tag_q;
  wire in_tpl = cur_coded & (fir_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_coded  <= 1'b0;
      cfg_tshift <= {SH_W{1'b0}};
      tag_q      <= {TAG_W{1'b0}};
    end else if (start) begin
      cfg_coded  <= cur_coded;
      cfg_tshift <= cur_tshift;
      tag_q      <= cur_tag;
    end
  end

  assign ctl_start      = start;
  assign ctl_tag        = cur_tag;
  assign ctl_coded      = snap_coded;
  assign ctl_auto       = snap_auto;
  assign ctl_size       = snap_sel[MDT_CFG_SIZE_LSB+:MDT_SIZE_W];
  assign ctl_fwd_cfg    = snap_sel[MDT_CFG_SFWD_LSB+:NW];
  assign ctl_inv_cfg    = snap_sel[MDT_CFG_SINV_LSB+:NW];
  assign ctl_xshift_cfg = snap_sel[MDT_CFG_XSHIFT_LSB+:MDT_XSHIFT_W];

  // --------------------------------------------------------------------------
  // Input register, template shift
  // --------------------------------------------------------------------------
  wire [WIDE_W-1:0] tpl_wide = {{(WIDE_W - DW) {fir_data[DW-1]}}, fir_data} << cur_tshift;
  wire [WIDE_W-1:DW-1] tpl_top = tpl_wide[WIDE_W-1:DW-1];
  wire tpl_over = ~((&tpl_top) | ~(|tpl_top));
  wire [DW-1:0] tpl_data = tpl_over ? {fir_data[DW-1], {(DW - 1) {~fir_data[DW-1]}}} :
                                      tpl_wide[DW-1:0];

  reg in_valid_q;
  reg [DW-1:0] in_re_q;
  reg [CSW-1:0] in_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= fir_valid;
  end

  always @(posedge clk) begin
    if (fir_valid) begin
      in_re_q <= in_tpl ? tpl_data : fir_data;
      in_sb_q <= {cur_tag, fir_sb};
      in_sb_q[MDT_SB_ASAT] <= fir_sb[MDT_SB_ASAT] | (in_tpl & tpl_over);
    end
  end

  assign ctl_in_valid = in_valid_q;
  assign ctl_in_re    = in_re_q;
  assign ctl_in_sb    = in_sb_q;

  // --------------------------------------------------------------------------
  // Plan table
  // --------------------------------------------------------------------------
  reg [NW-1:0] fwd_tab[0:TAGS-1];
  reg [TAGS-1:0] late_tab;
  reg [SHIFT_W-1:0] shift_tab[0:TAGS-1];
  reg [NW-1:0] inv_tab[0:TAGS-1];
  integer t;

  // a start and a completion never name the same tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_tab <= {TAGS{1'b0}};
      for (t = 0; t < TAGS; t = t + 1) begin
        fwd_tab[t]   <= {NW{1'b0}};
        shift_tab[t] <= {SHIFT_W{1'b0}};
        inv_tab[t]   <= {NW{1'b0}};
      end
    end else begin
      for (t = 0; t < TAGS; t = t + 1) begin
        if (plan_fwd_wr && plan_fwd_tag == t[TAG_W-1:0]) begin
          fwd_tab[t]  <= plan_fwd_mask;
          late_tab[t] <= plan_fwd_late;
        end
        if (plan_rest_wr && plan_rest_tag == t[TAG_W-1:0]) begin
          shift_tab[t] <= plan_rest_shift;
          inv_tab[t]   <= plan_rest_mask;
        end else begin
          if (plan_shift_wr && plan_shift_tag == t[TAG_W-1:0]) shift_tab[t] <= plan_shift;
          if (plan_inv_wr && plan_inv_tag == t[TAG_W-1:0]) inv_tab[t] <= plan_inv_mask;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < TAGS; g = g + 1) begin : g_tab
      assign ctl_plan_mask[g*NW+:NW] = fwd_tab[g];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Template spectrum peak T_pk and plan completion
  // --------------------------------------------------------------------------
  // |re| + |im| of the conjugate as mdt_xsp stores it, whose imaginary part
  // saturates at -131,072
  wire [TAG_W-1:0] out_tag = core_out_sb[CSW-1:SW];
  wire out_first = core_out_sb[MDT_SB_FIRST];
  wire [MDT_SNAP_W-1:0] out_snap = core_out_sb[MDT_SB_SNAP] ? sch_snap[2*MDT_SNAP_W-1:MDT_SNAP_W] :
                                                             sch_snap[MDT_SNAP_W-1:0];
  wire out_tpl = out_snap[MDT_CFG_MODE_LSB+MDT_MODE_CODED] &
      (core_out_sb[MDT_SB_JOB_LSB+:2] == MDT_JOB_TPL);
  wire [DW-1:0] out_abs_re = core_out_re[DW-1] ? ~core_out_re + 1'b1 : core_out_re;
  wire im_min = (core_out_im == {1'b1, {(DW - 1) {1'b0}}});
  wire [DW-1:0] out_abs_im = im_min ? {1'b0, {(DW - 1) {1'b1}}} :
                             core_out_im[DW-1] ? ~core_out_im + 1'b1 : core_out_im;
  wire [PEAK_W-1:0] out_level = {1'b0, out_abs_re} + {1'b0, out_abs_im};
  reg [PEAK_W-1:0] peak_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) peak_q <= {PEAK_W{1'b0}};
    else if (core_out_valid & out_tpl) begin
      if (out_first | (out_level > peak_q)) peak_q <= out_level;
    end
  end

  assign ctl_fin_start = core_out_valid & out_first & late_tab[out_tag];
  assign ctl_fin_peak  = peak_q;

  // The plan word keeps the lane width; masks of absent stages read zero
  generate
    if (NW < MDT_STAGES) begin : g_plan_pad
      assign ctl_plan = {shift_tab[out_tag], {(MDT_STAGES - NW) {1'b0}}, inv_tab[out_tag]};
    end else begin : g_plan_full
      assign ctl_plan = {shift_tab[out_tag], inv_tab[out_tag]};
    end
  endgenerate

endmodule
