// ============================================================================
// mdt_ram_sp.v : single-port RAM wrapper
// ============================================================================

module mdt_ram_sp (
    clk,
    rst_n,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  parameter DEPTH = 1024;
  parameter WIDTH = 24;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire rst_n;
  input wire ram_en;
  input wire ram_we;
  input wire [AW-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  // --------------------------------------------------------------------------
  // Macro shapes
  // --------------------------------------------------------------------------
  function integer macro_depth;
    input integer depth;
    begin
      if (depth <= 64) macro_depth = 64;
      else if (depth <= 256) macro_depth = 256;
      else if (depth <= 512) macro_depth = 512;
      else if (depth <= 1024) macro_depth = 1024;
      else if (depth <= 2048) macro_depth = 2048;
      else macro_depth = 4096;
    end
  endfunction

  function integer macro_max_width;
    input integer depth;
    begin
      macro_max_width = (depth == 4096) ? 16 : 64;
    end
  endfunction

  function integer macro_fit_width;
    input integer depth;
    input integer width;
    begin
      if (depth == 64 || depth == 2048) macro_fit_width = 64;
      else if (width <= 8) macro_fit_width = 8;
      else if (width <= 16) macro_fit_width = 16;
      else if (width <= 32 && depth != 4096) macro_fit_width = 32;
      else if (width <= 48 && depth == 256) macro_fit_width = 48;
      else macro_fit_width = macro_max_width(depth);
    end
  endfunction

  localparam MACRO_DEPTH = macro_depth(DEPTH);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam MACRO_MAX_W = macro_max_width(MACRO_DEPTH);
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
      wire [MACRO_AW-1:0] macro_addr;

      if (MACRO_AW > AW) begin : g_pad_macro_addr
        assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, ram_addr};
      end else begin : g_same_macro_addr
        assign macro_addr = ram_addr;
      end

      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
        localparam LOW = chunk * MACRO_MAX_W;
        localparam CHUNK_W = ((WIDTH - LOW) < MACRO_MAX_W) ? (WIDTH - LOW) : MACRO_MAX_W;
        localparam MACRO_W = macro_fit_width(MACRO_DEPTH, CHUNK_W);

        wire [MACRO_W-1:0] chunk_wdata;

        if (MACRO_W > CHUNK_W) begin : g_pad
          assign chunk_wdata = {{(MACRO_W - CHUNK_W) {1'b0}}, ram_wdata[LOW+:CHUNK_W]};
        end else begin : g_same
          assign chunk_wdata = ram_wdata[LOW+:CHUNK_W];
        end
        wire [MACRO_W-1:0] chunk_rdata;

        mdt_ram_sp_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_W)
        ) u_macro (
            .clk      (clk),
            .rst_n    (rst_n),
            .ram_en   (ram_en),
            .ram_we   (ram_we),
            .ram_addr (macro_addr),
            .ram_wdata(chunk_wdata),
            .ram_rdata(chunk_rdata)
        );

        assign ram_rdata[LOW+:CHUNK_W] = chunk_rdata[CHUNK_W-1:0];
      end
    end else begin : g_array
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_s1;

      // Contents are not reset; the simulation build starts them random
      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            ram_mem[ram_addr] <= ram_wdata;
          end else begin
            ram_rdata_s1 <= ram_mem[ram_addr];
          end
        end
      end

      assign ram_rdata = ram_rdata_s1;
    end
  endgenerate

endmodule
