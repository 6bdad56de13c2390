// ============================================================================
// mdt_apb_bfm.sv : APB4 requester tasks and PREADY checks
// ============================================================================

module mdt_apb_bfm (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr
);

  import mdt_dv_pkg::*;

  input wire clk;
  input wire rst_n;
  output logic [11:0] paddr;
  output logic psel;
  output logic penable;
  output logic pwrite;
  output logic [31:0] pwdata;
  output logic [3:0] pstrb;
  output logic [2:0] pprot;
  input wire [31:0] prdata;
  input wire pready;
  input wire pslverr;

  // The reset release is synchronized inside the block, so PREADY may stay
  // low for a few edges after rst_n rises.
  localparam RELEASE_EDGES = 3;
  localparam READY_TIMEOUT = 64;

  bit zero_wait = 1;
  int waits = 0;
  int transfers = 0;
  int since_reset = 0;

  // With back_to_back set, a transfer is handed back on the rising edge that
  // ends its access phase, so a caller that asks for the next one in that
  // time step gets its setup phase in the following cycle. joined counts the
  // setup phases that followed an access phase with no idle cycle, and
  // joined_ticket marks the tickets of those transfers.
  bit back_to_back = 0;
  int joined = 0;
  bit joined_ticket[int];
  bit select_held = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ==========================================================================
  // PREADY while in reset and right after it
  // ==========================================================================
  // since_reset counts edges since the release, and negative edges in reset.
  // PREADY is checked from the second edge in reset, because flops start from
  // random values and the first rising edge clears them if rst_n never fell.
  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= (since_reset >= 0) ? -1 : since_reset - 1;
      if (pready === 1'b1 && since_reset < 0) dv_fail("PREADY high in reset");
    end else if (since_reset < 1000000) begin
      since_reset <= (since_reset < 0) ? 1 : since_reset + 1;
    end
  end

  // ==========================================================================
  // PPROT, random on every access
  // ==========================================================================
  // PPROT has its own generator, so the stimulus streams of a case stay as
  // they were. It is seeded from the run's seed and the case name when the
  // first transfer starts, so every case and seed gets its own sequence.
  mdt_rng prot_rng = new();
  bit prot_seeded = 0;
  longint unsigned prot_seed = 0;

  function automatic longint unsigned name_hash(input string text);
    longint unsigned hash;
    hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < text.len(); i++) hash = (hash ^ longint'(text[i])) * 64'h100_0000_01B3;
    return hash;
  endfunction

  function automatic logic [2:0] next_prot();
    if (!prot_seeded) begin
      longint unsigned run_seed;
      string           test_name;
      run_seed  = 0;
      test_name = "";
      void'($value$plusargs("verilator+seed+%d", run_seed));
      void'($value$plusargs("test=%s", test_name));
      prot_seed = (run_seed * 64'h9E37_79B9_7F4A_7C15) ^ name_hash(test_name);
      prot_rng.seed(prot_seed);
      prot_seeded = 1;
      $display("APB PPROT seed %016h (run seed %0d, case %s)", prot_seed, run_seed, test_name);
    end
    next_prot = 3'(prot_rng.next() >> 61);
  endfunction

  // ==========================================================================
  // Transfer server
  // ==========================================================================
  // Callers queue a request and wait for its ticket, so that the timing
  // code exists once and not at every call site.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } req_t;

  req_t        req_q         [$];
  logic [31:0] rsp_data      [int];
  bit          rsp_err       [int];
  int          issued = 0;
  int          completed = 0;

  initial begin
    forever begin
      req_t req;
      int   wait_edges;
      bit   handed;
      while (req_q.size() == 0) @(negedge clk);
      req = req_q.pop_front();
      if (select_held) joined_ticket[completed] = 1;

      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= req.write;
      paddr   <= req.addr;
      pwdata  <= req.write ? req.data : 32'hDEAD_BEEF;
      pstrb   <= req.write ? req.strb : 4'h0;
      pprot   <= next_prot();

      @(negedge clk);
      penable <= 1'b1;
      wait_edges = 0;
      forever begin
        @(posedge clk);
        if (pready === 1'b1) break;
        wait_edges++;
        if (wait_edges > READY_TIMEOUT) dv_fail($sformatf("PREADY timeout at %03h", req.addr));
      end
      if (zero_wait && wait_edges > 0 && since_reset > RELEASE_EDGES + wait_edges)
        dv_fail($sformatf("wait state on zero-wait APB at %03h", req.addr));
      if (^pslverr === 1'bx) dv_fail("PSLVERR unknown");
      if (!req.write && ^prdata === 1'bx) dv_fail($sformatf("PRDATA unknown at %03h", req.addr));
      rsp_data[completed] = prdata;
      rsp_err[completed]  = pslverr;
      waits += wait_edges;
      transfers++;
      // the mode is taken once, because a caller may change it on handover
      handed = back_to_back;
      if (handed) completed++;

      // Back to back, the next setup phase follows at once. psel is driven
      // once per edge, because two nonblocking writes of it in one time step
      // left it low in the access phase under Verilator.
      @(negedge clk);
      if (!handed) completed++;
      select_held = req_q.size() != 0;
      if (!select_held) begin
        psel    <= 1'b0;
        penable <= 1'b0;
      end else begin
        joined++;
      end
    end
  end

  // Every ticket after the first of a run went out back to back
  function automatic bit joined_run(input int first, input int count);
    for (int t = first + 1; t < first + count; t++) if (!joined_ticket.exists(t)) return 0;
    return 1;
  endfunction

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    req_t req;
    int   ticket;
    req.write = write;
    req.addr  = addr;
    req.data  = data;
    req.strb  = strb;
    ticket    = issued++;
    req_q.push_back(req);
    wait (completed > ticket);
    rdata = rsp_data[ticket];
    err   = rsp_err[ticket];
    rsp_data.delete(ticket);
    rsp_err.delete(ticket);
  endtask

  // ==========================================================================
  // Convenience tasks
  // ==========================================================================
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, 4'hF, err);
    if (err) dv_fail($sformatf("PSLVERR on write %03h = %08h", addr, data));
  endtask

  task automatic wr_err(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, 4'hF, err);
    if (!err) dv_fail($sformatf("no PSLVERR on write %03h = %08h", addr, data));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) dv_fail($sformatf("PSLVERR on read %03h", addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask);
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) !== (expected & mask))
      dv_fail($sformatf("read %03h = %08h, expected %08h (mask %08h)", addr, data, expected, mask));
  endtask

endmodule
