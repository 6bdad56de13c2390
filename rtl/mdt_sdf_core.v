// ============================================================================
// mdt_sdf_core.v : chain of SDF stages and twiddle slots
// ============================================================================

module mdt_sdf_core (
    clk,
    rst_n,
    sch_snap,
    core_plan_mask,
    core_in_valid,
    core_in_re,
    core_in_im,
    core_in_sb,
    core_out_valid,
    core_out_re,
    core_out_im,
    core_out_sb
);

  `include "mdt_defs.vh"

  parameter INVERSE = 0;
  parameter SW = MDT_SB_W;
  parameter TAG_W = 3;
  parameter STAGES = MDT_STAGES;

  parameter DW = MDT_DATA_W;
  localparam TAGS = 1 << TAG_W;
  localparam CFG_W = 3;
  localparam SLOTS = (STAGES - 1) / 2;
  localparam FIRST_STAGE = INVERSE ? 0 : STAGES - 1;
  localparam LAST_STAGE = INVERSE ? STAGES - 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  input wire [TAGS*STAGES-1:0] core_plan_mask;
  input wire core_in_valid;
  input wire [DW-1:0] core_in_re;
  input wire [DW-1:0] core_in_im;
  input wire [SW-1:0] core_in_sb;
  output wire core_out_valid;
  output wire [DW-1:0] core_out_re;
  output wire [DW-1:0] core_out_im;
  output wire [SW-1:0] core_out_sb;

  // --------------------------------------------------------------------------
  // Stage inputs and outputs
  // --------------------------------------------------------------------------
  wire             core_st_in_valid [0:STAGES-1];
  wire [   DW-1:0] core_st_in_re    [0:STAGES-1];
  wire [   DW-1:0] core_st_in_im    [0:STAGES-1];
  wire [   SW-1:0] core_st_in_sb    [0:STAGES-1];
  wire             core_st_out_valid[0:STAGES-1];
  wire [   DW-1:0] core_st_out_re   [0:STAGES-1];
  wire [   DW-1:0] core_st_out_im   [0:STAGES-1];
  wire [   SW-1:0] core_st_out_sb   [0:STAGES-1];
  wire [CFG_W-1:0] core_st_out_cfg  [0:STAGES-1];

  assign core_st_in_valid[FIRST_STAGE] = core_in_valid;
  assign core_st_in_re[FIRST_STAGE] = core_in_re;
  assign core_st_in_im[FIRST_STAGE] = core_in_im;
  assign core_st_in_sb[FIRST_STAGE] = core_in_sb;

  genvar k, j, t;
  generate
    for (k = 0; k < STAGES; k = k + 1) begin : g_stage

      // bit k of every plan entry
      wire [TAGS-1:0] core_scale_tab;
      for (t = 0; t < TAGS; t = t + 1) begin : g_tag
        assign core_scale_tab[t] = core_plan_mask[t*STAGES+k];
      end

      mdt_sdf_bf #(
          .STAGE  (k),
          .STAGES (STAGES),
          .INVERSE(INVERSE),
          .DW     (DW),
          .SW     (SW),
          .TAG_W  (TAG_W)
      ) u_bf (
          .clk         (clk),
          .rst_n       (rst_n),
          .sch_snap    (sch_snap),
          .bf_scale_tab(core_scale_tab),
          .bf_in_valid (core_st_in_valid[k]),
          .bf_in_re    (core_st_in_re[k]),
          .bf_in_im    (core_st_in_im[k]),
          .bf_in_sb    (core_st_in_sb[k]),
          .bf_out_valid(core_st_out_valid[k]),
          .bf_out_re   (core_st_out_re[k]),
          .bf_out_im   (core_st_out_im[k]),
          .bf_out_sb   (core_st_out_sb[k]),
          .bf_out_cfg  (core_st_out_cfg[k])
      );
    end

    // Slot j sits behind the stage before it on the up position and behind
    // stage 2j+1 on the down position
    for (j = 0; j < SLOTS; j = j + 1) begin : g_slot
      localparam UP_FROM = INVERSE ? 2 * j : 2 * j + 2;
      localparam DN_TO = INVERSE ? 2 * j + 2 : 2 * j;

      mdt_sdf_tw #(
          .SLOT   (j),
          .STAGES (STAGES),
          .INVERSE(INVERSE),
          .DW     (DW),
          .SW     (SW)
      ) u_tw (
          .clk            (clk),
          .rst_n          (rst_n),
          .tw_up_in_valid (core_st_out_valid[UP_FROM]),
          .tw_up_in_re    (core_st_out_re[UP_FROM]),
          .tw_up_in_im    (core_st_out_im[UP_FROM]),
          .tw_up_in_sb    (core_st_out_sb[UP_FROM]),
          .tw_up_in_cfg   (core_st_out_cfg[UP_FROM]),
          .tw_up_out_valid(core_st_in_valid[2*j+1]),
          .tw_up_out_re   (core_st_in_re[2*j+1]),
          .tw_up_out_im   (core_st_in_im[2*j+1]),
          .tw_up_out_sb   (core_st_in_sb[2*j+1]),
          .tw_dn_in_valid (core_st_out_valid[2*j+1]),
          .tw_dn_in_re    (core_st_out_re[2*j+1]),
          .tw_dn_in_im    (core_st_out_im[2*j+1]),
          .tw_dn_in_sb    (core_st_out_sb[2*j+1]),
          .tw_dn_in_cfg   (core_st_out_cfg[2*j+1]),
          .tw_dn_out_valid(core_st_in_valid[DN_TO]),
          .tw_dn_out_re   (core_st_in_re[DN_TO]),
          .tw_dn_out_im   (core_st_in_im[DN_TO]),
          .tw_dn_out_sb   (core_st_in_sb[DN_TO])
      );
    end

    // An even stage count leaves the position behind the top stage, which
    // never multiplies, without a slot
    if (STAGES % 2 == 0) begin : g_top_wire
      localparam TOP_FROM = INVERSE ? STAGES - 2 : STAGES - 1;
      localparam TOP_TO = INVERSE ? STAGES - 1 : STAGES - 2;

      assign core_st_in_valid[TOP_TO] = core_st_out_valid[TOP_FROM];
      assign core_st_in_re[TOP_TO] = core_st_out_re[TOP_FROM];
      assign core_st_in_im[TOP_TO] = core_st_out_im[TOP_FROM];
      assign core_st_in_sb[TOP_TO] = core_st_out_sb[TOP_FROM];
      wire [CFG_W-1:0] core_unused_top_cfg = core_st_out_cfg[TOP_FROM];
    end
  endgenerate

  assign core_out_valid = core_st_out_valid[LAST_STAGE];
  assign core_out_re = core_st_out_re[LAST_STAGE];
  assign core_out_im = core_st_out_im[LAST_STAGE];
  assign core_out_sb = core_st_out_sb[LAST_STAGE];

endmodule
