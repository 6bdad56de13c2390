// ============================================================================
// mdt_sqrt.v : pipelined integer square root, one root bit a stage
// ============================================================================

module mdt_sqrt (
    clk,
    rst_n,
    sqrt_in_valid,
    sqrt_radicand,
    sqrt_in_tag,
    sqrt_out_valid,
    sqrt_root,
    sqrt_out_tag
);

  parameter RADICAND_W = 28;
  parameter TAG_W = 1;

  localparam ROOT_W = RADICAND_W / 2;
  localparam REM_W = ROOT_W + 2;
  localparam TRIAL_W = REM_W + 2;

  input wire clk;
  input wire rst_n;
  input wire sqrt_in_valid;
  input wire [RADICAND_W-1:0] sqrt_radicand;
  input wire [TAG_W-1:0] sqrt_in_tag;
  output wire sqrt_out_valid;
  output wire [ROOT_W-1:0] sqrt_root;
  output wire [TAG_W-1:0] sqrt_out_tag;

  // --------------------------------------------------------------------------
  // Stage signals, index 0 is the input
  // --------------------------------------------------------------------------
  wire [ROOT_W:0] sqrt_valid_s;
  wire [REM_W-1:0] sqrt_rem_s[0:ROOT_W];
  wire [ROOT_W-1:0] sqrt_part_s[0:ROOT_W];
  wire [RADICAND_W-1:0] sqrt_bits_s[0:ROOT_W];
  wire [TAG_W-1:0] sqrt_tag_s[0:ROOT_W];

  assign sqrt_valid_s[0] = sqrt_in_valid;
  assign sqrt_rem_s[0]   = {REM_W{1'b0}};
  assign sqrt_part_s[0]  = {ROOT_W{1'b0}};
  assign sqrt_bits_s[0]  = sqrt_radicand;
  assign sqrt_tag_s[0]   = sqrt_in_tag;

  // --------------------------------------------------------------------------
  // Root stages
  // --------------------------------------------------------------------------
  // Each stage brings down the next two radicand bits and tries the root bit
  // one: the remainder must cover 4 root + 1.
  genvar stage;
  generate
    for (stage = 0; stage < ROOT_W; stage = stage + 1) begin : g_stage
      reg sqrt_valid_q;
      reg [REM_W-1:0] sqrt_rem_q;
      reg [ROOT_W-1:0] sqrt_part_q;
      reg [RADICAND_W-1:0] sqrt_bits_q;
      reg [TAG_W-1:0] sqrt_tag_q;

      wire [TRIAL_W-1:0] sqrt_shifted = {
        sqrt_rem_s[stage], sqrt_bits_s[stage][RADICAND_W-1:RADICAND_W-2]
      };
      wire [TRIAL_W-1:0] sqrt_subtrahend = {
        {(TRIAL_W - ROOT_W - 2) {1'b0}}, sqrt_part_s[stage], 2'b01
      };
      wire [TRIAL_W:0] sqrt_trial = {1'b0, sqrt_shifted} - {1'b0, sqrt_subtrahend};
      wire sqrt_fits = !sqrt_trial[TRIAL_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sqrt_valid_q <= 1'b0;
        end else begin
          sqrt_valid_q <= sqrt_valid_s[stage];
        end
      end

      always @(posedge clk) begin
        sqrt_rem_q  <= sqrt_fits ? sqrt_trial[REM_W-1:0] : sqrt_shifted[REM_W-1:0];
        sqrt_part_q <= {sqrt_part_s[stage][ROOT_W-2:0], sqrt_fits};
        sqrt_bits_q <= {sqrt_bits_s[stage][RADICAND_W-3:0], 2'b00};
        sqrt_tag_q  <= sqrt_tag_s[stage];
      end

      assign sqrt_valid_s[stage+1] = sqrt_valid_q;
      assign sqrt_rem_s[stage+1]   = sqrt_rem_q;
      assign sqrt_part_s[stage+1]  = sqrt_part_q;
      assign sqrt_bits_s[stage+1]  = sqrt_bits_q;
      assign sqrt_tag_s[stage+1]   = sqrt_tag_q;
    end
  endgenerate

  assign sqrt_out_valid = sqrt_valid_s[ROOT_W];
  assign sqrt_root      = sqrt_part_s[ROOT_W];
  assign sqrt_out_tag   = sqrt_tag_s[ROOT_W];

endmodule
