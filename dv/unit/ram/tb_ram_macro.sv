// ============================================================================
// tb_ram_macro.sv : SRAM macro wrappers against the PDK macro models
// ============================================================================

`timescale 1ns / 1ps

module tb_ram_macro;

  localparam DEPTH = 256;
  localparam WIDTH = 32;
  localparam AW = 8;
  localparam WORDS = 16;
  localparam real PERIOD = 12.5;

  reg clk;
  reg rst_n;

  reg two_wr_en;
  reg [AW-1:0] two_wr_addr;
  reg [WIDTH-1:0] two_wr_data;
  reg two_rd_en;
  reg [AW-1:0] two_rd_addr;
  wire [WIDTH-1:0] two_rd_data;

  reg one_en;
  reg one_we;
  reg [AW-1:0] one_addr;
  reg [WIDTH-1:0] one_wdata;
  wire [WIDTH-1:0] one_rdata;

  integer checks;
  integer errors;
  integer i;

  // --------------------------------------------------------------------------
  // Wrappers under test
  // --------------------------------------------------------------------------
  mdt_ram_2p_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_two (
      .clk        (clk),
      .rst_n      (rst_n),
      .ram_wr_en  (two_wr_en),
      .ram_wr_addr(two_wr_addr),
      .ram_wr_data(two_wr_data),
      .ram_rd_en  (two_rd_en),
      .ram_rd_addr(two_rd_addr),
      .ram_rd_data(two_rd_data)
  );

  mdt_ram_sp_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_one (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (one_en),
      .ram_we   (one_we),
      .ram_addr (one_addr),
      .ram_wdata(one_wdata),
      .ram_rdata(one_rdata)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2.0) clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus values, written and expected alike
  // --------------------------------------------------------------------------
  function [AW-1:0] word_addr;
    input integer index;
    begin
      word_addr = (index * 37 + 5) % DEPTH;
    end
  endfunction

  function [WIDTH-1:0] word_data;
    input integer index;
    input integer salt;
    begin
      word_data = {index[7:0] ^ 8'h5a, salt[7:0], ~index[7:0], 8'hc3 ^ salt[7:0]};
    end
  endfunction

  task expect_value;
    input [8*24-1:0] what;
    input [WIDTH-1:0] got;
    input [WIDTH-1:0] want;
    begin
      checks = checks + 1;
      if (got !== want) begin
        errors = errors + 1;
        $display("RAM FAIL %0s: got %h, expected %h", what, got, want);
      end
    end
  endtask

  // Inputs change on the falling edge
  task idle;
    begin
      two_wr_en = 1'b0;
      two_rd_en = 1'b0;
      one_en    = 1'b0;
      one_we    = 1'b0;
    end
  endtask

  task write_both;
    input [AW-1:0] addr;
    input [WIDTH-1:0] two_data;
    input [WIDTH-1:0] one_data;
    begin
      @(negedge clk);
      idle;
      two_wr_en   = 1'b1;
      two_wr_addr = addr;
      two_wr_data = two_data;
      one_en      = 1'b1;
      one_we      = 1'b1;
      one_addr    = addr;
      one_wdata   = one_data;
    end
  endtask

  task read_both;
    input [AW-1:0] addr;
    input [WIDTH-1:0] two_want;
    input [WIDTH-1:0] one_want;
    begin
      @(negedge clk);
      idle;
      two_rd_en   = 1'b1;
      two_rd_addr = addr;
      one_en      = 1'b1;
      one_addr    = addr;
      @(negedge clk);
      idle;
      expect_value("two-port read", two_rd_data, two_want);
      expect_value("single-port read", one_rdata, one_want);
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    rst_n  = 1'b0;
    idle;
    two_wr_addr = {AW{1'b0}};
    two_wr_data = {WIDTH{1'b0}};
    two_rd_addr = {AW{1'b0}};
    one_addr    = {AW{1'b0}};
    one_wdata   = {WIDTH{1'b0}};

    // Pin drivers in reset
    repeat (3) @(negedge clk);
    expect_value("two-port mask in reset", u_two.g_256x32.u_macro.A_BM, {WIDTH{1'b0}});
    expect_value("single-port mask", u_one.g_256x32.u_macro.A_BM, {WIDTH{1'b1}});
    rst_n = 1'b1;

    // Writes and reads after reset
    for (i = 0; i < WORDS; i = i + 1) begin
      write_both(word_addr(i), word_data(i, 1), word_data(i, 2));
    end
    for (i = 0; i < WORDS; i = i + 1) begin
      read_both(word_addr(i), word_data(i, 1), word_data(i, 2));
    end
    expect_value("two-port mask", u_two.g_256x32.u_macro.A_BM, {WIDTH{1'b1}});
    expect_value("two-port test data", u_two.g_256x32.u_macro.B_BIST_DIN, {WIDTH{1'b1}});
    expect_value("two-port test enable", {31'd0, u_two.g_256x32.u_macro.A_BIST_EN}, 32'd0);
    expect_value("single-port test data", u_one.g_256x32.u_macro.A_BIST_DIN, {WIDTH{1'b1}});

    // Writes in reset and in the first cycle after it. The two-port macro
    // must keep its words, the single-port macro takes the first-cycle write.
    @(negedge clk);
    idle;
    rst_n       = 1'b0;
    two_wr_en   = 1'b1;
    two_wr_addr = word_addr(0);
    two_wr_data = word_data(0, 3);
    repeat (3) @(negedge clk);
    rst_n       = 1'b1;
    two_wr_addr = word_addr(1);
    two_wr_data = word_data(1, 3);
    one_en      = 1'b1;
    one_we      = 1'b1;
    one_addr    = word_addr(2);
    one_wdata   = word_data(2, 3);
    @(negedge clk);
    idle;
    read_both(word_addr(0), word_data(0, 1), word_data(0, 2));
    read_both(word_addr(1), word_data(1, 1), word_data(1, 2));
    read_both(word_addr(2), word_data(2, 1), word_data(2, 3));

    // Writes after the second reset
    write_both(word_addr(3), word_data(3, 4), word_data(3, 5));
    read_both(word_addr(3), word_data(3, 4), word_data(3, 5));

    if (errors == 0 && checks == 2 * WORDS + 14) begin
      $display("RAM PASS %0d checks", checks);
    end else begin
      $display("RAM FAIL %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
