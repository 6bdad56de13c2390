// ============================================================================
// mdt_apb_chk.sv : APB4 protocol checks at the top-level ports
// ============================================================================

module mdt_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  logic setup;
  logic access;
  logic done;

  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign done   = access && pready;

  // --------------------------------------------------------------------------
  // Requester sequencing
  // --------------------------------------------------------------------------
  a_enable_with_select :
  assert property (@(posedge clk) penable |-> psel)
  else $error("TEST FAILED: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) setup |=> access)
  else $error("TEST FAILED: setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) $rose(penable) |-> $past(setup))
  else $error("TEST FAILED: access phase without a setup phase");

  a_enable_drops_after_done :
  assert property (@(posedge clk) done |=> !penable)
  else $error("TEST FAILED: PENABLE held after the transfer completed");

  // --------------------------------------------------------------------------
  // Stable request from the setup phase to the end of the access phase
  // --------------------------------------------------------------------------
  a_stable_into_access :
  assert property (@(posedge clk) setup |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ) && (!pwrite || ($stable(
      pwdata
  ) && $stable(
      pstrb
  ))))
  else $error("TEST FAILED: APB request changed between setup and access phases");

  a_stable_while_waiting :
  assert property (@(posedge clk) (access && !pready) |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ) && (!pwrite || ($stable(
      pwdata
  ) && $stable(
      pstrb
  ))))
  else $error("TEST FAILED: APB request changed or withdrawn during wait states");

  a_read_strobes_low :
  assert property (@(posedge clk) (psel && !pwrite) |-> pstrb == 4'h0)
  else $error("TEST FAILED: PSTRB set on a read");

  // --------------------------------------------------------------------------
  // Completer
  // --------------------------------------------------------------------------
  // Only the access phase is checked: outside it PSLVERR carries no meaning
  // under APB4, but the block is expected to keep it low there.
  a_slverr_with_ready :
  assert property (@(posedge clk) pslverr |-> (access && pready))
  else $error("TEST FAILED: PSLVERR outside the completing access phase");

  a_ready_known :
  assert property (@(posedge clk) !$isunknown(pready) && !$isunknown(pslverr))
  else $error("TEST FAILED: PREADY or PSLVERR unknown");

  a_rdata_known :
  assert property (@(posedge clk) (done && !pwrite) |-> !$isunknown(prdata))
  else $error("TEST FAILED: PRDATA unknown in a read access phase");

  // From the second edge in reset, as in the other reset checks. The block
  // leaves reset on the third edge after rst_n rises and PREADY is a flop
  // behind the unit's reset stage, so PREADY is high from the fifth.
  // The previous edge is kept in a flag with a declared start, because the
  // register behind $past starts from a random value, which enabled the
  // check on the very first edge.
  bit reset_before = 1'b0;

  always @(posedge clk) reset_before <= !rst_n;

  a_ready_low_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_before) |-> !pready)
  else $error("TEST FAILED: PREADY high in reset");

  a_no_wait_outside_reset :
  assert property (@(posedge clk) (rst_n && $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) && $past(
      rst_n, 4
  )) |-> pready)
  else $error("TEST FAILED: PREADY low after the block left reset");

  // --------------------------------------------------------------------------
  // Coverage of the phases the cases reach
  // --------------------------------------------------------------------------
  c_wait_state :
  cover property (@(posedge clk) access && !pready);

  c_error_response :
  cover property (@(posedge clk) done && pslverr);

  c_back_to_back :
  cover property (@(posedge clk) done ##1 setup ##1 access);

endmodule

bind mdt_top mdt_apb_chk u_mdt_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);
