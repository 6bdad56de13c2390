// ============================================================================
// mdt_watchdog.sv : cycle watchdog that fails a hung test
// ============================================================================

module mdt_watchdog (
    clk
);

  import mdt_dv_pkg::*;

  input wire clk;

  int    limit  = 1000000;
  int    cycle  = 0;
  string reason = "test did not finish";

  task automatic set_limit(input int cycles, input string why);
    limit  = cycles;
    reason = why;
  endtask

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle >= limit) dv_fail($sformatf("watchdog at cycle %0d: %s", cycle, reason));
  end

endmodule
