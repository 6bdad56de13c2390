// ============================================================================
// mdt_axi_mem.sv : AXI4 write slave memory with stalls and checks
// ============================================================================

module mdt_axi_mem (
    clk,
    rst_n,
    awvalid,
    awready,
    awid,
    awaddr,
    awlen,
    awsize,
    awburst,
    awlock,
    awcache,
    awprot,
    awqos,
    awregion,
    wvalid,
    wready,
    wdata,
    wstrb,
    wlast,
    bvalid,
    bready,
    bid,
    bresp
);

  import mdt_dv_pkg::*;

  parameter ID_W = 4;
  parameter MAX_OUTSTANDING = 8;
  parameter MAX_BEATS = 16;

  input wire clk;
  input wire rst_n;
  input wire awvalid;
  output logic awready;
  input wire [ID_W-1:0] awid;
  input wire [31:0] awaddr;
  input wire [7:0] awlen;
  input wire [2:0] awsize;
  input wire [1:0] awburst;
  input wire awlock;
  input wire [3:0] awcache;
  input wire [2:0] awprot;
  input wire [3:0] awqos;
  input wire [3:0] awregion;
  input wire wvalid;
  output logic wready;
  input wire [63:0] wdata;
  input wire [7:0] wstrb;
  input wire wlast;
  output logic bvalid;
  input wire bready;
  output logic [ID_W-1:0] bid;
  output logic [1:0] bresp;

  // ==========================================================================
  // Settings, written by the testbench
  // ==========================================================================
  int            aw_stall_pct = 0;
  int            w_stall_pct = 0;
  int            b_delay_max = 0;
  int            b_delay_min = 0;
  int            err_pct = 0;
  int            err_next = 0;
  logic   [ 1:0] err_resp = 2'b10;
  logic   [31:0] ring_base = 32'h0;
  int            ring_size = 0;
  bit            strict_ring = 1;
  bit            trace = 0;
  mdt_rng        rng = new(64'h1234_5678_9ABC_DEF1);

  // A response of a burst abandoned by a reset, offered until it is taken
  // or for stale_hold edges. It is driven in reset too, and never counted.
  bit            stale_on = 0;
  int            stale_hold = 0;
  logic   [ 1:0] stale_resp = 2'b10;
  int            stale_taken = 0;
  int            stale_dropped = 0;
  bit            stale_edge = 0;

  // ==========================================================================
  // State
  // ==========================================================================
  typedef struct {
    logic [31:0]     addr;
    int              beats;
    int              got;
    logic [ID_W-1:0] id;
    bit              err;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    bit          last;
  } beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    int              due;
    logic [31:0]     addr;
    int              beats;
  } resp_t;

  logic   [63:0] mem             [longint];
  int            slot_bcycle     [int];
  bit            slot_unread     [int];
  burst_t        aw_q            [$];
  beat_t         w_q             [$];
  resp_t         b_q             [$];
  int            outstanding = 0;
  int            max_seen = 0;
  int            bursts = 0;
  int            beats_total = 0;
  int            errors_sent = 0;
  int            cycle = 0;
  int pick_aw, pick_w, pick_err;
  int reset_edges = 0;

  // previous-edge copies for the stability checks
  logic aw_hold, w_hold;
  logic [31:0] aw_addr_q;
  logic [ 7:0] aw_len_q;
  logic [63:0] w_data_q;
  logic [ 7:0] w_strb_q;
  logic        w_last_q;

  // +axi_trace prints every address, beat and response
  initial begin
    trace   = $test$plusargs("axi_trace");
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = 2'b00;
    aw_hold = 1'b0;
    w_hold  = 1'b0;
  end

  task automatic offer_stale(input logic [1:0] resp, input int edges);
    stale_resp = resp;
    stale_hold = edges;
    stale_on   = 1;
  endtask

  function automatic logic [63:0] peek(logic [31:0] addr);
    longint key;
    key = longint'(addr >> 3);
    return mem.exists(key) ? mem[key] : 64'h0;
  endfunction

  function automatic void poke(logic [31:0] addr, logic [63:0] data);
    mem[longint'(addr>>3)] = data;
  endfunction

  function automatic int slot_of(logic [31:0] addr);
    return int'((addr - ring_base) >> 4);
  endfunction

  task automatic release_slot(input int slot);
    slot_unread[slot] = 0;
  endtask

  // ==========================================================================
  // Burst completion
  // ==========================================================================
  function automatic void finish_burst(burst_t b);
    resp_t r;
    int delay;
    for (int i = 0; i < b.beats; i++) begin
      beat_t beat;
      logic [63:0] old;
      beat = w_q.pop_front();
      if (beat.last != (i == b.beats - 1))
        dv_fail($sformatf("WLAST %0d on beat %0d of %0d at %08h", beat.last, i, b.beats, b.addr));
      if (strict_ring && beat.strb != 8'hFF)
        dv_fail($sformatf("partial WSTRB %02h at %08h", beat.strb, b.addr + 8 * i));
      old = peek(b.addr + 8 * i);
      for (int k = 0; k < 8; k++) if (beat.strb[k]) old[8*k+:8] = beat.data[8*k+:8];
      poke(b.addr + 8 * i, old);
    end
    r.id    = b.id;
    r.resp  = b.err ? err_resp : 2'b00;
    delay   = b_delay_min + rng.below(b_delay_max + 1);
    r.due   = cycle + 1 + delay;
    r.addr  = b.addr;
    r.beats = b.beats;
    b_q.push_back(r);
  endfunction

  function automatic void check_aw();
    int bytes;
    bytes = (int'(awlen) + 1) * 8;
    if (awsize != 3'd3) dv_fail($sformatf("AWSIZE %0d", awsize));
    if (awburst != 2'b01) dv_fail($sformatf("AWBURST %0d, INCR expected", awburst));
    if (awid != '0) dv_fail($sformatf("AWID %0d, 0 expected", awid));
    if (int'(awlen) + 1 > MAX_BEATS) dv_fail($sformatf("burst of %0d beats", awlen + 1));
    if (awaddr[2:0] != 3'b000) dv_fail($sformatf("unaligned AWADDR %08h", awaddr));
    if ((awaddr & 32'hFFF) + bytes > 32'h1000)
      dv_fail($sformatf("burst at %08h of %0d beats crosses 4 KB", awaddr, awlen + 1));
    if (strict_ring && ring_size > 0) begin
      if (awaddr < ring_base || awaddr + bytes > ring_base + 16 * ring_size)
        dv_fail($sformatf("burst at %08h of %0d beats outside the ring", awaddr, awlen + 1));
      if (awaddr[3:0] != 4'h0 || bytes % 16 != 0)
        dv_fail($sformatf("burst at %08h of %0d beats splits a record", awaddr, awlen + 1));
      for (int a = 0; a < bytes; a += 16) begin
        int slot;
        slot = slot_of(awaddr + a);
        if (slot_unread.exists(slot) && slot_unread[slot])
          dv_fail($sformatf("slot %0d overwritten before firmware read it", slot));
      end
    end
  endfunction

  // ==========================================================================
  // Channel handshakes, sampled on the rising edge
  // ==========================================================================
  always @(posedge clk) begin
    cycle = cycle + 1;
    stale_edge = stale_on;
    if (stale_on) begin
      if (bvalid && bready === 1'b1) begin
        stale_on = 0;
        stale_taken++;
        if (trace) $display("%0d B stale response taken", cycle);
      end else if (stale_hold <= 0) begin
        stale_on = 0;
        stale_dropped++;
      end else begin
        stale_hold--;
      end
    end
    if (!rst_n) begin
      // from the second edge in reset, see the APB model
      if (reset_edges > 0 && (awvalid === 1'b1 || wvalid === 1'b1))
        dv_fail("AWVALID or WVALID high in reset");
      reset_edges++;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      outstanding = 0;
      aw_hold     = 1'b0;
      w_hold      = 1'b0;
    end else if (!stale_edge) begin
      reset_edges = 0;
      // stability while stalled
      if (aw_hold && (awvalid !== 1'b1 || awaddr !== aw_addr_q || awlen !== aw_len_q))
        dv_fail("AW request changed or dropped while stalled");
      if (w_hold && (wvalid !== 1'b1 || wdata !== w_data_q || wstrb !== w_strb_q ||
                     wlast !== w_last_q))
        dv_fail("W beat changed or dropped while stalled");

      if (awvalid === 1'b1 && awready) begin
        burst_t b;
        pick_err = rng.below(100);
        check_aw();
        if (trace) $display("%0d AW %h len %0d", cycle, awaddr, awlen);
        b.addr  = awaddr;
        b.beats = int'(awlen) + 1;
        b.got   = 0;
        b.id    = awid;
        b.err   = 0;
        if (err_next > 0) begin
          b.err = 1;
          err_next--;
        end else if (err_pct > 0 && pick_err < err_pct) begin
          b.err = 1;
        end
        aw_q.push_back(b);
        outstanding++;
        bursts++;
        if (outstanding > max_seen) max_seen = outstanding;
        if (outstanding > MAX_OUTSTANDING)
          dv_fail($sformatf("%0d writes outstanding", outstanding));
      end
      aw_hold   = (awvalid === 1'b1) && !awready;
      aw_addr_q = awaddr;
      aw_len_q  = awlen;

      if (wvalid === 1'b1 && wready) begin
        beat_t beat;
        if (^wdata === 1'bx) dv_fail("WDATA unknown");
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        if (trace) $display("%0d W beat %h last %0d", cycle, wdata, wlast);
        w_q.push_back(beat);
        beats_total++;
      end
      w_hold   = (wvalid === 1'b1) && !wready;
      w_data_q = wdata;
      w_strb_q = wstrb;
      w_last_q = wlast;

      // W beats before their AW are legal and wait in w_q
      while (aw_q.size() > 0 && w_q.size() >= aw_q[0].beats) begin
        burst_t b;
        b = aw_q.pop_front();
        finish_burst(b);
      end
      if (bvalid && bready === 1'b1) begin
        resp_t r;
        r = b_q.pop_front();
        if (trace) $display("%0d B %h resp %0d", cycle, r.addr, r.resp);
        outstanding--;
        if (r.resp != 2'b00) errors_sent++;
        if (ring_size > 0)
          for (int a = 0; a < r.beats * 8; a += 16) begin
            slot_bcycle[slot_of(r.addr+a)] = cycle;
            slot_unread[slot_of(r.addr+a)] = 1;
          end
      end
    end
  end

  // ==========================================================================
  // Ready and response drive on the falling edge
  // ==========================================================================
  always @(negedge clk) begin
    if (stale_on) begin
      awready = 1'b0;
      wready  = 1'b0;
      bvalid  = 1'b1;
      bid     = '0;
      bresp   = stale_resp;
    end else if (!rst_n) begin
      awready = 1'b0;
      wready  = 1'b0;
      bvalid  = 1'b0;
    end else begin
      pick_aw = rng.below(100);
      pick_w  = rng.below(100);
      awready = (pick_aw >= aw_stall_pct);
      wready  = (pick_w >= w_stall_pct);
      if (b_q.size() > 0 && b_q[0].due <= cycle + 1) begin
        bvalid = 1'b1;
        bid    = b_q[0].id;
        bresp  = b_q[0].resp;
      end else begin
        bvalid = 1'b0;
        bresp  = 2'b00;
      end
    end
  end

endmodule
