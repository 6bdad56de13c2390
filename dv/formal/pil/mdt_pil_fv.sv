// ============================================================================
// mdt_pil_fv.sv : pile-up datapath invariants under free stimulus
// ============================================================================

module mdt_pil_fv (
    clk,
    rst_n_free,
    lane_valid,
    lane_data,
    lane_sb,
    lane_early,
    lane_info,
    sch_snap
);

  `include "mdt_defs.vh"

  localparam int WARM_CYCLES = 16;

  input logic clk;
  input logic rst_n_free;
  input logic lane_valid;
  input logic [MDT_PIL_W-1:0] lane_data;
  input logic [MDT_SB_W-1:0] lane_sb;
  input logic [MDT_CNT_W-1:0] lane_early;
  input logic [MDT_JINFO_W-1:0] lane_info;
  input logic [2*MDT_SNAP_W-1:0] sch_snap;

  // ==========================================================================
  // Reset in the first cycle, free afterwards
  // ==========================================================================
  logic in_reset = 1'b1;
  logic [4:0] warm = 5'd0;
  logic rst_n;

  always @(posedge clk) begin
    in_reset <= 1'b0;
    if (warm != 5'd31) warm <= warm + 5'd1;
  end

  assign rst_n = !in_reset && rst_n_free;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic pil_valid;
  logic [MDT_PIL_W-1:0] pil_data;
  logic [MDT_SB_W-1:0] pil_sb;
  logic [MDT_XS_W-1:0] pil_scale;
  logic pil_info_valid;
  logic [MDT_PINFO_W-1:0] pil_info;

  mdt_pil u_pil (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_valid    (lane_valid),
      .lane_data     (lane_data),
      .lane_sb       (lane_sb),
      .lane_early    (lane_early),
      .lane_info     (lane_info),
      .sch_snap      (sch_snap),
      .pil_valid     (pil_valid),
      .pil_data      (pil_data),
      .pil_sb        (pil_sb),
      .pil_scale     (pil_scale),
      .pil_info_valid(pil_info_valid),
      .pil_info      (pil_info)
  );

  // ==========================================================================
  // Probes
  // ==========================================================================
  wire signed [13:0] d_run = u_pil.pil_d_run;
  // z from bit 3 up: integer part in bits 32:21
  wire [32:0] z_s8 = u_pil.pil_z_s8;
  wire live_s15 = u_pil.pil_live_s15;
  wire csat_s15 = u_pil.pil_csat_s15;
  wire fp_s15 = u_pil.pil_fp_s15;
  wire clamp_s15 = u_pil.pil_carry_s15[u_pil.C_CLAMP];
  wire dead_s15 = u_pil.pil_carry_s15[u_pil.C_DEAD];

  // live term with && turned into ||, as in the mutant table row
  wire mutant_live_s15 = fp_s15 || !clamp_s15 && !dead_s15;

  wire warm_done = warm >= WARM_CYCLES;

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!in_reset) begin
      // armed shots stay within the shot count
      assert (d_run >= 0 && d_run <= 14'sd4095);
    end
    if (warm_done) begin
      // 1 + y never wraps, so the integer part of z is nonzero
      assert (z_s8[32:21] != 12'd0);

      // saturation only on live bins
      assert (live_s15 || !csat_s15);

      // the mutated live term gives the same asat
      assert ((live_s15 && csat_s15) == (mutant_live_s15 && csat_s15));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(posedge clk) begin
    if (warm_done) begin
      cover (live_s15 && csat_s15);
      cover (fp_s15 && clamp_s15);
      cover (fp_s15 && dead_s15 && !clamp_s15);
      cover (!fp_s15 && mutant_live_s15);
    end
  end

endmodule
