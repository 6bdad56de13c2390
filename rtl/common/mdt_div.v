// ============================================================================
// mdt_div.v : pipelined restoring divider, one quotient bit a stage
// ============================================================================

module mdt_div (
    clk,
    rst_n,
    div_in_valid,
    div_dividend,
    div_divisor,
    div_in_tag,
    div_out_valid,
    div_quotient,
    div_remainder,
    div_out_tag
);

  parameter DIVIDEND_W = 24;
  parameter DIVISOR_W = 16;
  parameter QUOTIENT_W = 8;
  parameter TAG_W = 1;

  // The caller keeps dividend >> QUOTIENT_W below the divisor, so the
  // quotient fits QUOTIENT_W bits and the remainder DIVISOR_W bits.
  localparam HIGH_W = DIVIDEND_W - QUOTIENT_W;
  localparam STAGES = QUOTIENT_W;

  input wire clk;
  input wire rst_n;
  input wire div_in_valid;
  input wire [DIVIDEND_W-1:0] div_dividend;
  input wire [DIVISOR_W-1:0] div_divisor;
  input wire [TAG_W-1:0] div_in_tag;
  output wire div_out_valid;
  output wire [QUOTIENT_W-1:0] div_quotient;
  output wire [DIVISOR_W-1:0] div_remainder;
  output wire [TAG_W-1:0] div_out_tag;

  // --------------------------------------------------------------------------
  // Stage registers, index 0 is the input
  // --------------------------------------------------------------------------
  wire [STAGES:0] div_valid_s;
  wire [DIVISOR_W-1:0] div_rem_s[0:STAGES];
  wire [QUOTIENT_W-1:0] div_bits_s[0:STAGES];
  wire [DIVISOR_W-1:0] div_den_s[0:STAGES];
  wire [TAG_W-1:0] div_tag_s[0:STAGES];

  generate
    if (HIGH_W >= DIVISOR_W) begin : g_trim
      assign div_rem_s[0] = div_dividend[QUOTIENT_W+:DIVISOR_W];
    end else if (HIGH_W > 0) begin : g_pad
      assign div_rem_s[0] = {{(DIVISOR_W - HIGH_W) {1'b0}}, div_dividend[DIVIDEND_W-1:QUOTIENT_W]};
    end else begin : g_none
      assign div_rem_s[0] = {DIVISOR_W{1'b0}};
    end
  endgenerate

  assign div_valid_s[0] = div_in_valid;
  assign div_bits_s[0]  = div_dividend[QUOTIENT_W-1:0];
  assign div_den_s[0]   = div_divisor;
  assign div_tag_s[0]   = div_in_tag;

  // --------------------------------------------------------------------------
  // Quotient stages
  // --------------------------------------------------------------------------
  // div_bits holds the dividend bits still to come in its upper part and the
  // quotient bits found so far in its lower part.
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      reg div_valid_q;
      reg [DIVISOR_W-1:0] div_rem_q;
      reg [QUOTIENT_W-1:0] div_bits_q;
      reg [DIVISOR_W-1:0] div_den_q;
      reg [TAG_W-1:0] div_tag_q;

      wire [DIVISOR_W:0] div_shifted = {div_rem_s[stage], div_bits_s[stage][QUOTIENT_W-1]};
      wire [DIVISOR_W:0] div_trial = div_shifted - {1'b0, div_den_s[stage]};
      wire div_fits = !div_trial[DIVISOR_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          div_valid_q <= 1'b0;
        end else begin
          div_valid_q <= div_valid_s[stage];
        end
      end

      always @(posedge clk) begin
        div_rem_q  <= div_fits ? div_trial[DIVISOR_W-1:0] : div_shifted[DIVISOR_W-1:0];
        div_bits_q <= {div_bits_s[stage][QUOTIENT_W-2:0], div_fits};
        div_den_q  <= div_den_s[stage];
        div_tag_q  <= div_tag_s[stage];
      end

      assign div_valid_s[stage+1] = div_valid_q;
      assign div_rem_s[stage+1]   = div_rem_q;
      assign div_bits_s[stage+1]  = div_bits_q;
      assign div_den_s[stage+1]   = div_den_q;
      assign div_tag_s[stage+1]   = div_tag_q;
    end
  endgenerate

  assign div_out_valid = div_valid_s[STAGES];
  assign div_quotient  = div_bits_s[STAGES];
  assign div_remainder = div_rem_s[STAGES];
  assign div_out_tag   = div_tag_s[STAGES];

endmodule
