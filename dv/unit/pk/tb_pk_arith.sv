// ============================================================================
// tb_pk_arith.sv : mdt_div and mdt_sqrt against integer arithmetic
// ============================================================================

module tb_pk_arith;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  string test_name;
  int checked = 0;

  always #5 clk = ~clk;

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400_000) fail("cycle watchdog expired");
  end

  // ==========================================================================
  // Units under test
  // ==========================================================================
  // The unit's shared divider (B), the interpolation and ratio shapes the
  // divider serves (A, C) on their own, and a wide dividend with a narrow
  // divisor.
  localparam A_N = 27, A_D = 21, A_Q = 8;
  localparam B_N = 36, B_D = 28, B_Q = 28;
  localparam C_N = 28, C_D = 12, C_Q = 28;
  localparam D_N = 40, D_D = 9, D_Q = 34;
  localparam TAG_W = 16;

  logic             in_valid = 1'b0;
  logic [TAG_W-1:0] in_tag = '0;
  logic [  A_N-1:0] a_dividend;
  logic [  A_D-1:0] a_divisor;
  logic [  B_N-1:0] b_dividend;
  logic [  B_D-1:0] b_divisor;
  logic [  C_N-1:0] c_dividend;
  logic [  C_D-1:0] c_divisor;
  logic [  D_N-1:0] d_dividend;
  logic [  D_D-1:0] d_divisor;
  logic [     27:0] s_radicand;
  logic [     59:0] w_radicand;

  wire a_valid, b_valid, c_valid, d_valid, s_valid, w_valid;
  wire [A_Q-1:0] a_q;
  wire [A_D-1:0] a_r;
  wire [B_Q-1:0] b_q;
  wire [B_D-1:0] b_r;
  wire [C_Q-1:0] c_q;
  wire [C_D-1:0] c_r;
  wire [D_Q-1:0] d_q;
  wire [D_D-1:0] d_r;
  wire [   13:0] s_root;
  wire [   29:0] w_root;
  wire [TAG_W-1:0] a_tag, b_tag, c_tag, d_tag, s_tag, w_tag;

  mdt_div #(
      .DIVIDEND_W(A_N),
      .DIVISOR_W(A_D),
      .QUOTIENT_W(A_Q),
      .TAG_W(TAG_W)
  ) u_div_a (
      .clk(clk),
      .rst_n(rst_n),
      .div_in_valid(in_valid),
      .div_dividend(a_dividend),
      .div_divisor(a_divisor),
      .div_in_tag(in_tag),
      .div_out_valid(a_valid),
      .div_quotient(a_q),
      .div_remainder(a_r),
      .div_out_tag(a_tag)
  );

  mdt_div #(
      .DIVIDEND_W(B_N),
      .DIVISOR_W(B_D),
      .QUOTIENT_W(B_Q),
      .TAG_W(TAG_W)
  ) u_div_b (
      .clk(clk),
      .rst_n(rst_n),
      .div_in_valid(in_valid),
      .div_dividend(b_dividend),
      .div_divisor(b_divisor),
      .div_in_tag(in_tag),
      .div_out_valid(b_valid),
      .div_quotient(b_q),
      .div_remainder(b_r),
      .div_out_tag(b_tag)
  );

  mdt_div #(
      .DIVIDEND_W(C_N),
      .DIVISOR_W(C_D),
      .QUOTIENT_W(C_Q),
      .TAG_W(TAG_W)
  ) u_div_c (
      .clk(clk),
      .rst_n(rst_n),
      .div_in_valid(in_valid),
      .div_dividend(c_dividend),
      .div_divisor(c_divisor),
      .div_in_tag(in_tag),
      .div_out_valid(c_valid),
      .div_quotient(c_q),
      .div_remainder(c_r),
      .div_out_tag(c_tag)
  );

  mdt_div #(
      .DIVIDEND_W(D_N),
      .DIVISOR_W(D_D),
      .QUOTIENT_W(D_Q),
      .TAG_W(TAG_W)
  ) u_div_d (
      .clk(clk),
      .rst_n(rst_n),
      .div_in_valid(in_valid),
      .div_dividend(d_dividend),
      .div_divisor(d_divisor),
      .div_in_tag(in_tag),
      .div_out_valid(d_valid),
      .div_quotient(d_q),
      .div_remainder(d_r),
      .div_out_tag(d_tag)
  );

  mdt_sqrt #(
      .RADICAND_W(28),
      .TAG_W(TAG_W)
  ) u_sqrt_s (
      .clk(clk),
      .rst_n(rst_n),
      .sqrt_in_valid(in_valid),
      .sqrt_radicand(s_radicand),
      .sqrt_in_tag(in_tag),
      .sqrt_out_valid(s_valid),
      .sqrt_root(s_root),
      .sqrt_out_tag(s_tag)
  );

  mdt_sqrt #(
      .RADICAND_W(60),
      .TAG_W(TAG_W)
  ) u_sqrt_w (
      .clk(clk),
      .rst_n(rst_n),
      .sqrt_in_valid(in_valid),
      .sqrt_radicand(w_radicand),
      .sqrt_in_tag(in_tag),
      .sqrt_out_valid(w_valid),
      .sqrt_root(w_root),
      .sqrt_out_tag(w_tag)
  );

  // ==========================================================================
  // Operand store, indexed by tag
  // ==========================================================================
  longint unsigned op_num[4][int];
  longint unsigned op_den[4][int];
  longint unsigned op_rad[2][int];
  int next_tag[6] = '{default: 0};
  int sent = 0;

  function automatic longint unsigned rand_below(longint unsigned limit);
    longint unsigned value = {$urandom(), $urandom()};
    if (limit == 0) return 0;
    return value % limit;
  endfunction

  // dividend below divisor * 2^q, with a bias to the edges of that range
  function automatic void pick(int n_w, int d_w, int q_w, output longint unsigned num,
                               output longint unsigned den);
    longint unsigned d_max = (d_w >= 64) ? '1 : ((64'd1 << d_w) - 1);
    longint unsigned limit;
    int style = $urandom_range(0, 5);
    den = (style == 0) ? 1 : (style == 1) ? d_max : 1 + rand_below(d_max);
    if (style == 2) den = 1 + rand_below(64'd1 << $urandom_range(0, d_w - 1));
    limit = den << q_w;
    if (n_w < 64 && limit > (64'd1 << n_w)) limit = 64'd1 << n_w;
    case ($urandom_range(
        0, 3
    ))
      0: num = limit - 1;
      1: num = rand_below(den);
      default: num = rand_below(limit);
    endcase
  endfunction

  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned root = 0;
    for (int b = 31; b >= 0; b--) begin
      longint unsigned trial = root | (64'd1 << b);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  task automatic check_div(int unit, logic valid, longint unsigned q, longint unsigned r, int tag);
    longint unsigned num;
    longint unsigned den;
    if (!valid) return;
    if (tag != next_tag[unit])
      fail($sformatf("divider %0d tag %0d, expected %0d", unit, tag, next_tag[unit]));
    num = op_num[unit][tag];
    den = op_den[unit][tag];
    if (q != num / den || r != num % den) begin
      fail($sformatf("divider %0d: %0d / %0d gave %0d rem %0d", unit, num, den, q, r));
    end
    op_num[unit].delete(tag);
    op_den[unit].delete(tag);
    next_tag[unit] = (tag + 1) % (1 << TAG_W);
    checked++;
  endtask

  task automatic check_sqrt(int unit, logic valid, longint unsigned root, int tag);
    longint unsigned rad;
    if (!valid) return;
    if (tag != next_tag[4+unit]) fail($sformatf("sqrt %0d tag %0d", unit, tag));
    rad = op_rad[unit][tag];
    if (root != isqrt(rad)) fail($sformatf("sqrt %0d of %0d gave %0d", unit, rad, root));
    op_rad[unit].delete(tag);
    next_tag[4+unit] = (tag + 1) % (1 << TAG_W);
    checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_div(0, a_valid, a_q, a_r, a_tag);
      check_div(1, b_valid, b_q, b_r, b_tag);
      check_div(2, c_valid, c_q, c_r, c_tag);
      check_div(3, d_valid, d_q, d_r, d_tag);
      check_sqrt(0, s_valid, s_root, s_tag);
      check_sqrt(1, w_valid, w_root, w_tag);
    end
  end

  task automatic drive(int count, int idle_percent);
    for (int i = 0; i < count; i++) begin
      int tag = sent % (1 << TAG_W);
      longint unsigned num;
      longint unsigned den;
      @(negedge clk);
      if ($urandom_range(0, 99) < idle_percent) begin
        in_valid   = 1'b0;
        a_dividend = $urandom();
        continue;
      end
      in_valid = 1'b1;
      in_tag   = tag[TAG_W-1:0];
      pick(A_N, A_D, A_Q, num, den);
      a_dividend = num;
      a_divisor = den;
      op_num[0][tag] = num;
      op_den[0][tag] = den;
      pick(B_N, B_D, B_Q, num, den);
      b_dividend = num;
      b_divisor = den;
      op_num[1][tag] = num;
      op_den[1][tag] = den;
      pick(C_N, C_D, C_Q, num, den);
      c_dividend = num;
      c_divisor = den;
      op_num[2][tag] = num;
      op_den[2][tag] = den;
      pick(D_N, D_D, D_Q, num, den);
      d_dividend = num;
      d_divisor = den;
      op_num[3][tag] = num;
      op_den[3][tag] = den;
      s_radicand = ($urandom_range(0, 3) == 0) ? 28'hFFFFFFF : 28'(rand_below(64'd1 << 28));
      w_radicand = ($urandom_range(0, 3) == 0) ? 60'hFFFFFFFFFFFFFFF :
          60'(rand_below(64'd1 << $urandom_range(1, 60)));
      op_rad[0][tag] = s_radicand;
      op_rad[1][tag] = w_radicand;
      sent++;
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "div";
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    case (test_name)
      "div": begin
        drive(20000, 0);
        drive(20000, 50);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (80) @(posedge clk);
    if (checked != 6 * sent) fail($sformatf("%0d results for %0d operations", checked, 6 * sent));
    $display("  %0d quotients and roots checked", checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
