// ============================================================================
// mdt_ram_2p.v : two-port RAM wrapper, one write and one read
// ============================================================================

module mdt_ram_2p (
    clk,
    rst_n,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    ram_rd_en,
    ram_rd_addr,
    ram_rd_data
);

  parameter DEPTH = 1024;
  parameter WIDTH = 32;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire rst_n;
  input wire ram_wr_en;
  input wire [AW-1:0] ram_wr_addr;
  input wire [WIDTH-1:0] ram_wr_data;
  input wire ram_rd_en;
  input wire [AW-1:0] ram_rd_addr;
  output wire [WIDTH-1:0] ram_rd_data;

  // --------------------------------------------------------------------------
  // Macro shapes
  // --------------------------------------------------------------------------
  function integer macro_depth;
    input integer depth;
    begin
      if (depth <= 256) macro_depth = 256;
      else if (depth <= 512) macro_depth = 512;
      else macro_depth = 1024;
    end
  endfunction

  function integer macro_fit_width;
    input integer depth;
    input integer width;
    begin
      if (width <= 8 && depth != 1024) macro_fit_width = 8;
      else if (width <= 16) macro_fit_width = 16;
      else macro_fit_width = 32;
    end
  endfunction

  localparam MACRO_DEPTH = macro_depth(DEPTH);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam MACRO_MAX_W = 32;
  localparam CHUNKS = (WIDTH + MACRO_MAX_W - 1) / MACRO_MAX_W;

  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_LIMIT = 4096;
  localparam NEEDS_MACRO = (BITS > FLOP_LIMIT) ? 1 : 0;

`ifdef MDT_RAM_MODEL
  localparam USE_MACRO = 0;
`else
  localparam USE_MACRO = NEEDS_MACRO;
`endif

  genvar chunk;
  generate
    // A shape deeper than the largest macro stops elaboration in both builds,
    // because the macro build would otherwise drop the top address bits
    if (NEEDS_MACRO && (DEPTH > MACRO_DEPTH)) begin : g_too_deep
      mdt_ram_shape_not_available u_missing ();
    end

    if (USE_MACRO) begin : g_macro
      wire [MACRO_AW-1:0] macro_wr_addr;

      if (MACRO_AW > AW) begin : g_pad_macro_wr_addr
        assign macro_wr_addr = {{(MACRO_AW - AW) {1'b0}}, ram_wr_addr};
      end else begin : g_same_macro_wr_addr
        assign macro_wr_addr = ram_wr_addr;
      end
      wire [MACRO_AW-1:0] macro_rd_addr;

      if (MACRO_AW > AW) begin : g_pad_macro_rd_addr
        assign macro_rd_addr = {{(MACRO_AW - AW) {1'b0}}, ram_rd_addr};
      end else begin : g_same_macro_rd_addr
        assign macro_rd_addr = ram_rd_addr;
      end

      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
        localparam LOW = chunk * MACRO_MAX_W;
        localparam CHUNK_W = ((WIDTH - LOW) < MACRO_MAX_W) ? (WIDTH - LOW) : MACRO_MAX_W;
        localparam MACRO_W = macro_fit_width(MACRO_DEPTH, CHUNK_W);

        wire [MACRO_W-1:0] chunk_wr_data;

        if (MACRO_W > CHUNK_W) begin : g_pad
          assign chunk_wr_data = {{(MACRO_W - CHUNK_W) {1'b0}}, ram_wr_data[LOW+:CHUNK_W]};
        end else begin : g_same
          assign chunk_wr_data = ram_wr_data[LOW+:CHUNK_W];
        end
        wire [MACRO_W-1:0] chunk_rd_data;

        mdt_ram_2p_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_W)
        ) u_macro (
            .clk        (clk),
            .rst_n      (rst_n),
            .ram_wr_en  (ram_wr_en),
            .ram_wr_addr(macro_wr_addr),
            .ram_wr_data(chunk_wr_data),
            .ram_rd_en  (ram_rd_en),
            .ram_rd_addr(macro_rd_addr),
            .ram_rd_data(chunk_rd_data)
        );

        assign ram_rd_data[LOW+:CHUNK_W] = chunk_rd_data[CHUNK_W-1:0];
      end
    end else begin : g_array
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_s1;

      always @(posedge clk) begin
        if (ram_wr_en) begin
          ram_mem[ram_wr_addr] <= ram_wr_data;
        end
        if (ram_rd_en) begin
          ram_rd_data_s1 <= ram_mem[ram_rd_addr];
        end
      end

      assign ram_rd_data = ram_rd_data_s1;
    end
  endgenerate

endmodule
