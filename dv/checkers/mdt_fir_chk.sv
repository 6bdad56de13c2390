// ============================================================================
// mdt_fir_chk.sv : mdt_fir stream and weight assertions
// ============================================================================

module mdt_fir_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pil_valid,
    input logic [ 9:0] pil_sb,
    input logic [49:0] pil_scale,
    input logic        fir_valid,
    input logic [ 9:0] fir_sb,
    input logic [49:0] fir_scale,
    input logic        fir_info_valid,
    input logic [88:0] fir_info,
    input logic        fir_coef_busy,
    input logic        fir_tpl_take
);

  localparam int SB_FIRST = 0;
  localparam int SB_LAST = 1;
  localparam int SB_JOB_LSB = 6;
  localparam logic [1:0] JOB_DATA = 2'd0;

  // --------------------------------------------------------------------------
  // Job framing on both sides
  // --------------------------------------------------------------------------
  logic       in_open;
  logic       out_open;
  logic [9:0] out_sb_job;
  int         in_count;
  int         out_count;
  int         in_lengths                                [$];
  logic       length_ok;

  wire        in_start = pil_valid && pil_sb[SB_FIRST];
  wire        in_end = pil_valid && pil_sb[SB_LAST];
  wire        out_start = fir_valid && fir_sb[SB_FIRST];
  wire        out_end = fir_valid && fir_sb[SB_LAST];

  a_in_first_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) pil_valid |-> (in_open != pil_sb[SB_FIRST]))
  else $error("TEST FAILED: mdt_fir input first/last pairing broken (%m)");

  a_out_first_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) fir_valid |-> (out_open != fir_sb[SB_FIRST]))
  else $error("TEST FAILED: mdt_fir output first/last pairing broken (%m)");

  a_out_job_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fir_valid && !fir_sb[SB_FIRST]) |-> (fir_sb[8:2] == out_sb_job[8:2]))
  else $error("TEST FAILED: mdt_fir side-band changed inside a job (%m)");

  a_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n) out_end |-> length_ok)
  else $error("TEST FAILED: mdt_fir job length changed (%m)");

  a_info_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fir_info_valid == (out_start && fir_sb[SB_JOB_LSB+:2] == JOB_DATA))
  else $error("TEST FAILED: fir_info_valid not with the first data output (%m)");

  // the shared squarer serves one job at a time
  a_squarer_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(fir_coef_busy && fir_tpl_take))
  else $error("TEST FAILED: coefficient and template squares collide (%m)");

  // --------------------------------------------------------------------------
  // Job bounds and largest weight
  // --------------------------------------------------------------------------
  logic [49:0] in_scales[$];
  logic        scale_ok;

  a_scale_follows :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> scale_ok)
  else $error("TEST FAILED: fir_scale differs from the bounds its job entered with (%m)");

  a_scale_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(fir_scale) |-> out_start)
  else $error("TEST FAILED: fir_scale changed away from a first output (%m)");

  a_cmax_range :
  assert property (@(posedge clk) disable iff (!rst_n) fir_info_valid |-> fir_info[88:73] <= 16'd32768)
  else $error("TEST FAILED: fir_info C_max above 32,768 (%m)");

  always_comb begin
    length_ok = in_lengths.size() > 0 && in_lengths[0] == out_count + 1;
    scale_ok  = in_scales.size() > 0 && in_scales[0] == fir_scale;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open    <= 1'b0;
      out_open   <= 1'b0;
      in_count   <= 0;
      out_count  <= 0;
      out_sb_job <= '0;
      in_lengths.delete();
      in_scales.delete();
    end else begin
      if (in_start) in_scales.push_back(pil_scale);
      if (out_start && in_scales.size() > 0) in_scales.pop_front();
      if (pil_valid) begin
        in_open  <= !in_end;
        in_count <= in_end ? 0 : (in_start ? 1 : in_count + 1);
        if (in_end) in_lengths.push_back(in_start ? 1 : in_count + 1);
      end
      if (fir_valid) begin
        out_open  <= !out_end;
        out_count <= out_end ? 0 : (out_start ? 1 : out_count + 1);
        if (out_start) out_sb_job <= fir_sb;
        if (out_end && in_lengths.size() > 0) in_lengths.pop_front();
      end
    end
  end

endmodule

bind mdt_fir mdt_fir_chk u_mdt_fir_chk (
    .clk           (clk),
    .rst_n         (rst_n && fir_rst_n),
    .pil_valid     (pil_valid),
    .pil_sb        (pil_sb),
    .pil_scale     (pil_scale),
    .fir_valid     (fir_valid),
    .fir_sb        (fir_sb),
    .fir_scale     (fir_scale),
    .fir_info_valid(fir_info_valid),
    .fir_info      (fir_info),
    .fir_coef_busy (fir_coef_busy),
    .fir_tpl_take  (fir_tpl_take)
);
