// ============================================================================
// mdt_ring_reader.svh : firmware-style record extraction from the ring
// ============================================================================

// Included inside a testbench module that has an APB BFM named u_apb and an
// AXI memory named u_mem.

logic [127:0] ring_recs[$];
int ring_bcycle[$];
int ring_tail = 0;
int ring_size_q = 0;
logic [31:0] ring_base_q = 32'h0;
int ring_total = 0;

task automatic ring_setup(input logic [31:0] base, input int size);
  u_apb.wr(MDT_ADDR_RING_BASE, base);
  u_apb.wr(MDT_ADDR_RING_SIZE, size);
  ring_base_q     = base;
  ring_size_q     = size;
  ring_tail       = 0;
  u_mem.ring_base = base;
  u_mem.ring_size = size;
  u_mem.slot_unread.delete();
endtask

// Reads every record between the tail and RING_HEAD, then frees them
task automatic ring_poll(output int count);
  logic [31:0] head;
  u_apb.rd(MDT_ADDR_RING_HEAD, head);
  if (int'(head) >= ring_size_q)
    dv_fail($sformatf("RING_HEAD %0d outside a ring of %0d", head, ring_size_q));
  count = 0;
  while (ring_tail != int'(head)) begin
    logic [ 31:0] addr;
    logic [127:0] rec;
    addr        = ring_base_q + 32'(ring_tail) * 16;
    rec[63:0]   = u_mem.peek(addr);
    rec[127:64] = u_mem.peek(addr + 8);
    if (!u_mem.slot_unread.exists(ring_tail) || !u_mem.slot_unread[ring_tail])
      dv_fail($sformatf("RING_HEAD %0d passed slot %0d before its write response", head, ring_tail
              ));
    ring_recs.push_back(rec);
    ring_bcycle.push_back(u_mem.slot_bcycle[ring_tail]);
    u_mem.release_slot(ring_tail);
    ring_tail = (ring_tail + 1 == ring_size_q) ? 0 : ring_tail + 1;
    count++;
    ring_total++;
  end
  if (count > 0) u_apb.wr(MDT_ADDR_RING_TAIL, ring_tail);
endtask
