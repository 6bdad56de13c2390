// ============================================================================
// tb_wr.sv : record writer testbench with AXI4 slave memory
// ============================================================================

module tb_wr;

  `include "mdt_defs.vh"

  localparam int NL = 2;
  localparam int AXI_ID_W = 4;
  localparam int REC_FIFO_MIN = 65;
  localparam int FRAME_APART = 256;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned watchdog = 200000;

  always #5 clk = ~clk;

  // Reset starts with an edge so that the asynchronous reset takes effect
  // before the first clock
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) fail("cycle watchdog expired");
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic [NL-1:0] pk_rec_valid = '0;
  logic [NL*MDT_REC_W-1:0] pk_rec_data = '0;
  logic sch_wr_frame_valid = 1'b0;
  logic [MDT_REC_W-1:0] sch_wr_frame = '0;
  logic [31:0] reg_ring_base = '0;
  logic [MDT_RING_W-1:0] reg_ring_size = 16'(MDT_RST_RING_SIZE);
  logic [MDT_RING_W-1:0] reg_ring_tail = '0;
  logic reg_ring_cfg_wr = 1'b0;

  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire [3:0] m_axi_awregion;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;

  wire [MDT_RING_W-1:0] wr_ring_head;
  wire wr_frame_done;
  wire wr_rec_drop;
  wire wr_axi_err;
  wire wr_busy;

  mdt_wr #(
      .NUM_LANES(NL),
      .AXI_ID_W (AXI_ID_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .pk_rec_valid      (pk_rec_valid),
      .pk_rec_data       (pk_rec_data),
      .sch_wr_frame_valid(sch_wr_frame_valid),
      .sch_wr_frame      (sch_wr_frame),
      .reg_ring_base     (reg_ring_base),
      .reg_ring_size     (reg_ring_size),
      .reg_ring_tail     (reg_ring_tail),
      .reg_ring_cfg_wr   (reg_ring_cfg_wr),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awregion    (m_axi_awregion),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .wr_ring_head      (wr_ring_head),
      .wr_frame_done     (wr_frame_done),
      .wr_rec_drop       (wr_rec_drop),
      .wr_axi_err        (wr_axi_err),
      .wr_busy           (wr_busy)
  );

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_delay_max = 0;
  int err_pct = 0;
  bit b_hold = 1'b0;
  int consume_pct = 100;
  bit consume_on = 1'b1;
  int rate_pct = 100;
  int frame_chans = 4;
  int chan_gap = 10;
  int frame_gap = 0;
  bit lane_paced = 1'b0;

  // --------------------------------------------------------------------------
  // Scoreboard state
  // --------------------------------------------------------------------------
  typedef struct {
    logic [127:0] data;
    int lane;
    int seq;
    int window;
    int pos;
  } rec_t;

  rec_t recs[int unsigned];
  int unsigned next_id = 1;
  int window_count[int];
  int window_cur = 0;
  int lane_seq[NL];
  int unsigned out_ids[$];
  int presented = 0;
  int both_offered = 0;
  int n_drop_pulse = 0;
  int n_frame_held_drop = 0;
  int n_frame_done = 0;
  int n_axi_err = 0;
  int n_err_sent = 0;
  int n_frame_b = 0;
  int written = 0;
  int consumed = 0;
  int max_outstanding = 0;
  int outstanding = 0;
  int ring_wraps = 0;
  int page_ends = 0;
  int unsigned exp_slot = 0;
  int unsigned exp_head = 0;
  bit head_check_due = 1'b0;
  int unsigned tail = 0;
  bit frame_flag[int unsigned];

  task automatic sb_clear();
    recs.delete();
    window_count.delete();
    window_cur = 0;
    for (int l = 0; l < NL; l++) lane_seq[l] = 0;
    out_ids.delete();
    presented = 0;
    n_drop_pulse = 0;
    n_frame_done = 0;
    n_axi_err = 0;
    n_err_sent = 0;
    n_frame_b = 0;
    written = 0;
    consumed = 0;
    max_outstanding = 0;
    outstanding = 0;
    ring_wraps = 0;
    page_ends = 0;
    exp_slot = 0;
    exp_head = 0;
    head_check_due = 1'b0;
    tail = 0;
    reg_ring_tail = 0;
  endtask

  // The reset check skips the first edge of the simulation. A reset stage
  // that starts at 0 gives the unit no falling reset edge, so its other
  // flops only clear on that edge.
  always @(posedge clk) begin
    if (rst_n) begin
      n_drop_pulse += int'(wr_rec_drop);
      n_frame_held_drop += int'(dut.wr_frame_drop);
      n_frame_done += int'(wr_frame_done);
      n_axi_err += int'(wr_axi_err);
      if (n_frame_done > n_frame_b) fail("frame done before the frame record's response");
    end else if (cycle != 0 && (m_axi_awvalid || m_axi_wvalid)) begin
      fail("AXI request in reset");
    end
  end

  // --------------------------------------------------------------------------
  // Record sources
  // --------------------------------------------------------------------------
  function automatic logic [127:0] make_rec(input bit frame);
    logic [127:0] r = {$urandom, $urandom, $urandom, $urandom};
    r[127:96] = next_id;
    r[3:0] = frame ? MDT_REC_TYPE_FRAME : 4'($urandom_range(1, 2));
    return r;
  endfunction

  // Offers one cycle of records; records offered with the frame record
  // belong in front of it
  task automatic offer(input logic [NL-1:0] lanes, input bit frame);
    logic [127:0] r;
    @(negedge clk);
    pk_rec_valid = lanes;
    both_offered += int'(&lanes);
    for (int l = 0; l < NL; l++) begin
      if (lanes[l]) begin
        r = make_rec(1'b0);
        pk_rec_data[l*128+:128] = r;
        recs[next_id] = '{data: r, lane: l, seq: lane_seq[l]++, window: window_cur, pos: -1};
        window_count[window_cur]++;
        next_id++;
        presented++;
      end
    end
    sch_wr_frame_valid = frame;
    if (frame) begin
      r = make_rec(1'b1);
      sch_wr_frame = r;
      recs[next_id] = '{data: r, lane: -1, seq: 0, window: window_cur, pos: -1};
      next_id++;
      presented++;
      window_cur++;
    end
    @(posedge clk);
    #1;
    pk_rec_valid = '0;
    sch_wr_frame_valid = 1'b0;
  endtask

  // Paced traffic stays inside what the writer takes without loss. A lane
  // starts a channel no sooner than two cycles per record of its previous
  // channel, so both lanes offer one record a cycle on average and 8 in one
  // burst, and frame records come one channel job apart (N = 256) as from
  // mdt_sch. Cases that expect no drop run paced.
  int unsigned lane_free[NL] = '{default: 0};
  int unsigned frame_free = 0;

  function automatic bit lane_ready(input int lane);
    return !lane_paced || cycle >= lane_free[lane];
  endfunction

  // One frame: each lane offers up to frame_chans channels, a channel being
  // a burst of 1 to 4 records, then the frame record
  task automatic run_frame();
    int chans[NL];
    int burst[NL];
    int gap[NL];
    logic [NL-1:0] lanes;
    for (int l = 0; l < NL; l++) begin
      chans[l] = $urandom_range(0, frame_chans);
      burst[l] = 0;
      gap[l]   = $urandom_range(0, chan_gap);
    end
    while (chans.sum() + burst.sum() > 0) begin
      lanes = '0;
      for (int l = 0; l < NL; l++) begin
        if (burst[l] == 0 && chans[l] > 0 && gap[l] == 0 && lane_ready(l)) begin
          burst[l] = $urandom_range(1, 4);
          chans[l]--;
          lane_free[l] = cycle + 2 * burst[l];
        end
        if (burst[l] > 0) begin
          if ($urandom_range(0, 99) < rate_pct) begin
            lanes[l] = 1'b1;
            burst[l]--;
            if (burst[l] == 0) gap[l] = $urandom_range(0, chan_gap);
          end
        end else if (gap[l] > 0) begin
          gap[l]--;
        end
      end
      if (lanes != 0) offer(lanes, 1'b0);
      else @(negedge clk);
    end
    repeat ($urandom_range(0, 3)) @(negedge clk);
    while (lane_paced && cycle < frame_free) @(negedge clk);
    frame_free = cycle + FRAME_APART;
    offer(($urandom_range(0, 9) == 0) ? NL'($urandom) : '0, 1'b1);
    repeat ($urandom_range(0, frame_gap)) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // AXI4 slave memory
  // --------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int beats;
    int done;
    int frames;
  } burst_t;
  typedef struct {
    logic [1:0] resp;
    int unsigned due;
    int recs;
    int frames;
    int unsigned slot;
  } bresp_t;

  logic [63:0] mem[longint unsigned];
  burst_t aw_q[$];
  logic [64:0] w_buf[$];
  bresp_t b_q[$];
  int unsigned last_due = 0;
  bit b_taken = 1'b0;

  always @(negedge clk) begin
    m_axi_awready = rst_n && ($urandom_range(0, 99) < aw_ready_pct);
    m_axi_wready  = rst_n && ($urandom_range(0, 99) < w_ready_pct);
    if (b_taken) begin
      b_taken = 1'b0;
      m_axi_bvalid = 1'b0;
    end
    if (!m_axi_bvalid && b_q.size() != 0 && cycle >= b_q[0].due && !b_hold && rst_n) begin
      m_axi_bvalid = 1'b1;
      m_axi_bresp  = b_q[0].resp;
    end
    if (head_check_due) begin
      head_check_due = 1'b0;
      if (wr_ring_head != exp_head)
        fail($sformatf("RING_HEAD %0d after a response, expected %0d", wr_ring_head, exp_head));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        int unsigned slot;
        int nrec;
        if ((m_axi_awaddr - reg_ring_base) % 16 != 0) fail("burst not on a record slot");
        slot = (m_axi_awaddr - reg_ring_base) / 16;
        nrec = (m_axi_awlen + 1) / 2;
        if (slot != exp_slot)
          fail($sformatf("burst at slot %0d, expected the next slot %0d", slot, exp_slot));
        exp_slot = (slot + nrec) % reg_ring_size;
        if (exp_slot == 0) ring_wraps++;
        else if ((m_axi_awaddr + 16 * nrec) % 4096 == 0) page_ends++;
        written += nrec;
        if (written - consumed > reg_ring_size - 1)
          fail($sformatf("%0d records in a ring of %0d", written - consumed, reg_ring_size));
        aw_q.push_back('{addr: m_axi_awaddr, beats: m_axi_awlen + 1, done: 0, frames: 0});
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (m_axi_wvalid && m_axi_wready) w_buf.push_back({m_axi_wlast, m_axi_wdata});
      while (aw_q.size() != 0 && w_buf.size() != 0) begin
        logic [64:0] w;
        longint unsigned a;
        w = w_buf.pop_front();
        a = longint'(aw_q[0].addr) + 8 * aw_q[0].done;
        mem[a] = w[63:0];
        if (aw_q[0].done % 2 == 0 && w[3:0] == MDT_REC_TYPE_FRAME) aw_q[0].frames++;
        aw_q[0].done++;
        if (w[64] != (aw_q[0].done == aw_q[0].beats)) fail("WLAST on the wrong beat");
        if (aw_q[0].done == aw_q[0].beats) begin
          bresp_t b;
          b.resp = ($urandom_range(0, 99) < err_pct) ? 2'($urandom_range(2, 3)) : 2'b00;
          b.due  = cycle + $urandom_range(1, b_delay_max + 1);
          if (b.due < last_due) b.due = last_due;
          last_due = b.due;
          b.recs   = aw_q[0].beats / 2;
          b.frames = aw_q[0].frames;
          b.slot   = (aw_q[0].addr - reg_ring_base) / 16;
          b_q.push_back(b);
          void'(aw_q.pop_front());
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (b_q.size() != 0) begin
          bresp_t b;
          b = b_q.pop_front();
          n_err_sent += int'(b.resp != 2'b00);
          n_frame_b += b.frames;
          exp_head = (b.slot + b.recs) % reg_ring_size;
          head_check_due = 1'b1;
          outstanding--;
        end
        b_taken = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Firmware: reads records from the ring and returns slots
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n && consume_on && tail != wr_ring_head && $urandom_range(0, 99) < consume_pct) begin
      longint unsigned a;
      logic [127:0] r;
      int unsigned id;
      a = longint'(reg_ring_base) + 16 * tail;
      if (!mem.exists(a) || !mem.exists(a + 8))
        fail($sformatf("slot %0d read before written", tail));
      r  = {mem[a+8], mem[a]};
      id = r[127:96];
      if (!recs.exists(id)) fail($sformatf("slot %0d holds an unknown record 0x%0h", tail, r));
      if (recs[id].pos >= 0) fail($sformatf("record %0d written twice", id));
      recs[id].pos = out_ids.size();
      out_ids.push_back(id);
      if (recs[id].lane < 0) begin
        logic [127:0] e;
        int count;
        e = recs[id].data;
        count = window_count.exists(recs[id].window) ? window_count[recs[id].window] : 0;
        e[MDT_FREC_COUNT_LSB+:7] = (count > 127) ? 7'd127 : 7'(count);
        // The drop flag is checked at the end, when every record is settled
        e[MDT_FREC_FLAGS_LSB+MDT_FFLAG_REC_DROP] = r[MDT_FREC_FLAGS_LSB+MDT_FFLAG_REC_DROP];
        frame_flag[id] = r[MDT_FREC_FLAGS_LSB+MDT_FFLAG_REC_DROP];
        if (r !== e) fail($sformatf("frame record 0x%0h, expected 0x%0h", r, e));
      end else if (r !== recs[id].data) begin
        fail($sformatf("record 0x%0h changed to 0x%0h", recs[id].data, r));
      end
      tail = (tail + 1) % reg_ring_size;
      reg_ring_tail = 16'(tail);
      consumed++;
    end
  end

  // --------------------------------------------------------------------------
  // Checks at the end of a phase
  // --------------------------------------------------------------------------
  task automatic drain(input int limit = 20000);
    int n = 0;
    consume_on = 1'b1;
    b_hold = 1'b0;
    while (wr_busy || tail != wr_ring_head || m_axi_bvalid || b_q.size() != 0) begin
      @(negedge clk);
      if (++n > limit) fail("writer did not drain");
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic check_final(input bit expect_no_drop);
    int lane_last[NL];
    int n_written = out_ids.size();
    int n_frames = 0;
    int frame_pos[int];
    bit window_lost[int];
    for (int l = 0; l < NL; l++) lane_last[l] = -1;
    foreach (out_ids[i]) begin
      rec_t r = recs[out_ids[i]];
      if (r.lane >= 0) begin
        if (r.seq <= lane_last[r.lane]) fail($sformatf("lane %0d records out of order", r.lane));
        lane_last[r.lane] = r.seq;
      end else begin
        frame_pos[r.window] = i;
        n_frames++;
      end
    end
    foreach (recs[id])
      if (recs[id].pos < 0 && recs[id].lane >= 0) window_lost[recs[id].window] = 1'b1;
    foreach (recs[id]) begin
      rec_t r = recs[id];
      if (r.lane < 0 || r.pos < 0) continue;
      foreach (frame_pos[w]) begin
        if (r.window <= w && r.pos > frame_pos[w])
          fail($sformatf("record of window %0d after frame record %0d", r.window, w));
        if (r.window > w && r.pos < frame_pos[w])
          fail($sformatf("record of window %0d before frame record %0d", r.window, w));
      end
    end
    foreach (frame_pos[w]) begin
      int unsigned id = out_ids[frame_pos[w]];
      bit flag = frame_flag[id];
      if (flag != window_lost.exists(w))
        fail($sformatf("frame record %0d REC_DROP %b, expected %b", w, flag, window_lost.exists(w)
             ));
    end
    // A writer that drops every record would pass the checks above
    if (presented != 0 && (n_written == 0 || n_frames == 0))
      fail($sformatf("%0d records and %0d frame records written of %0d presented", n_written,
                     n_frames, presented));
    if (n_drop_pulse != presented - n_written)
      fail($sformatf(
           "%0d drop pulses for %0d records presented and %0d written",
           n_drop_pulse,
           presented,
           n_written
           ));
    if (expect_no_drop && n_drop_pulse != 0) fail($sformatf("%0d records dropped", n_drop_pulse));
    if (n_frame_done != n_frames)
      fail($sformatf("%0d frame done pulses for %0d frame records written", n_frame_done, n_frames
           ));
    if (n_axi_err != n_err_sent)
      fail($sformatf("%0d AXI error pulses for %0d error responses", n_axi_err, n_err_sent));
    $display(
        "phase: %0d presented, %0d written, %0d frames, %0d dropped, %0d errors, %0d max outstanding, %0d frame records dropped behind a held one, %0d ring wraps, %0d bursts ending at a 4 KB boundary",
        presented, n_written, n_frames, n_drop_pulse, n_err_sent, max_outstanding,
        n_frame_held_drop, ring_wraps, page_ends);
  endtask

  // --------------------------------------------------------------------------
  // Setup helpers
  // --------------------------------------------------------------------------
  task automatic set_ring(input logic [31:0] base, input int size);
    @(negedge clk);
    reg_ring_base = base;
    reg_ring_size = 16'(size);
    reg_ring_cfg_wr = 1'b1;
    tail = 0;
    reg_ring_tail = 0;
    exp_slot = 0;
    @(negedge clk);
    reg_ring_cfg_wr = 1'b0;
  endtask

  // A new ring after a drained phase, with a fresh scoreboard
  task automatic new_phase(input logic [31:0] base, input int size);
    consume_on = 1'b0;
    @(negedge clk);
    sb_clear();
    mem.delete();
    frame_flag.delete();
    set_ring(base, size);
    consume_on = 1'b1;
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    aw_q.delete();
    w_buf.delete();
    b_q.delete();
    m_axi_bvalid  = 1'b0;
    reg_ring_base = '0;
    reg_ring_size = 16'(MDT_RST_RING_SIZE);
    repeat (cycles) begin
      @(negedge clk);
      if (m_axi_awvalid || m_axi_wvalid || m_axi_bready) fail("AXI active in reset");
    end
    sb_clear();
    mem.delete();
    frame_flag.delete();
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Test cases
  // --------------------------------------------------------------------------
  task automatic t_basic();
    lane_paced = 1'b1;
    set_ring(32'h8000_0000, 64);
    for (int f = 0; f < 20; f++) run_frame();
    drain();
    check_final(1'b1);
  endtask

  task automatic t_both_lanes();
    lane_paced = 1'b1;
    set_ring(32'h0010_0000, 4096);
    aw_ready_pct = 60;
    w_ready_pct = 60;
    b_delay_max = 20;
    frame_chans = 8;
    chan_gap = 8;
    frame_gap = 200;
    for (int f = 0; f < 40; f++) run_frame();
    drain();
    check_final(1'b1);
    if (both_offered == 0) fail("the lanes never offered in the same cycle");
  endtask

  // Both rings cross a 4 KB boundary inside the ring
  task automatic check_wrap_reached();
    if (ring_wraps == 0 || page_ends == 0)
      fail($sformatf("%0d ring wraps and %0d bursts ending at a 4 KB boundary", ring_wraps,
                     page_ends));
  endtask

  task automatic t_wrap4k();
    set_ring(32'h1234_0F80, 21);
    aw_ready_pct = 70;
    w_ready_pct = 80;
    b_delay_max = 6;
    frame_chans = 3;
    chan_gap = 5;
    rate_pct = 70;
    for (int f = 0; f < 60; f++) run_frame();
    drain();
    check_final(1'b0);
    check_wrap_reached();
    new_phase(32'h0000_0FF0, 300);
    for (int f = 0; f < 60; f++) run_frame();
    drain();
    check_final(1'b0);
    check_wrap_reached();
  endtask

  task automatic t_ring_full();
    set_ring(32'h4000_0000, 16);
    consume_on = 1'b0;
    frame_chans = 4;
    chan_gap = 3;
    for (int f = 0; f < 6; f++) run_frame();
    repeat (200) @(negedge clk);
    if (written != 15) fail($sformatf("%0d records written to a full ring of 16", written));
    if (n_drop_pulse != presented - 15)
      fail($sformatf("%0d drops counted, expected %0d", n_drop_pulse, presented - 15));
    // Firmware frees the ring and traffic goes on
    consume_on = 1'b1;
    for (int f = 0; f < 6; f++) run_frame();
    drain();
    check_final(1'b0);
  endtask

  task automatic t_fifo_full();
    set_ring(32'h0200_0000, 4096);
    aw_ready_pct = 0;
    frame_chans = 8;
    chan_gap = 2;
    for (int f = 0; f < 12; f++) run_frame();
    repeat (50) @(negedge clk);
    if (n_drop_pulse == 0) fail("no record dropped with the address channel stalled");
    if (presented - n_drop_pulse < REC_FIFO_MIN)
      fail($sformatf(
           "only %0d records held with the address channel stalled", presented - n_drop_pulse));
    aw_ready_pct = 100;
    drain();
    check_final(1'b0);
  endtask

  task automatic t_outstanding();
    lane_paced = 1'b1;
    set_ring(32'h0300_0000, 4096);
    b_hold = 1'b1;
    rate_pct = 50;
    frame_chans = 3;
    chan_gap = 20;
    for (int f = 0; f < 6; f++) run_frame();
    repeat (100) @(negedge clk);
    if (max_outstanding != 8)
      fail($sformatf("%0d writes outstanding with responses held, expected 8", max_outstanding));
    b_hold = 1'b0;
    b_delay_max = 30;
    for (int f = 0; f < 20; f++) run_frame();
    drain();
    check_final(1'b1);
  endtask

  task automatic t_axi_err();
    lane_paced = 1'b1;
    set_ring(32'h0400_0000, 100);
    err_pct = 30;
    frame_gap = 60;
    b_delay_max = 5;
    aw_ready_pct = 80;
    w_ready_pct = 80;
    for (int f = 0; f < 40; f++) run_frame();
    drain();
    check_final(1'b1);
    if (n_err_sent == 0) fail("no error response sent");
  endtask

  task automatic t_reset_mid();
    set_ring(32'h0500_0000, 50);
    aw_ready_pct = 50;
    w_ready_pct = 50;
    b_delay_max = 10;
    frame_chans = 8;
    chan_gap = 2;
    fork
      begin
        for (int f = 0; f < 10; f++) run_frame();
      end
      begin
        repeat ($urandom_range(150, 250)) @(negedge clk);
      end
    join_any
    disable fork;
    pk_rec_valid = '0;
    sch_wr_frame_valid = 1'b0;
    if (!wr_busy) fail("reset test did not reset in mid-traffic");
    do_reset(4);

    // A response left over from before the reset is taken and ignored.
    // BREADY stays low through the first edge after rst_n, which the reset
    // stage spends, and rises on the second, so the response offered from
    // the first cycle is taken on the third edge.
    @(negedge clk);
    if (m_axi_bready) fail("BREADY high in the first cycle after reset");
    m_axi_bvalid = 1'b1;
    m_axi_bresp  = 2'b10;
    @(negedge clk);
    if (!m_axi_bready) fail("BREADY low in the second cycle after reset");
    @(negedge clk);
    m_axi_bvalid = 1'b0;
    repeat (4) @(negedge clk);
    if (wr_ring_head != 0 || n_axi_err != 0 || n_frame_done != 0) fail("stale response was taken");
    set_ring(32'h0600_0000, 50);
    lane_paced = 1'b1;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 2;
    frame_chans = 4;
    chan_gap = 15;
    for (int f = 0; f < 20; f++) run_frame();
    drain();
    check_final(1'b1);
  endtask

  task automatic t_random();
    watchdog = 600000;
    for (int phase = 0; phase < 6; phase++) begin
      logic [31:0] base;
      base = $urandom_range(0, 32'hEFFF_FFFF) & 32'hFFFF_FFF0;
      if ($urandom_range(0, 1)) base = (base | 32'hFFF) - 32'(16 * $urandom_range(0, 40)) - 32'hF;
      new_phase(base, $urandom_range(2, 200));
      aw_ready_pct = $urandom_range(20, 100);
      w_ready_pct = $urandom_range(20, 100);
      b_delay_max = $urandom_range(0, 40);
      err_pct = $urandom_range(0, 10);
      consume_pct = $urandom_range(5, 100);
      rate_pct = $urandom_range(20, 100);
      frame_chans = $urandom_range(1, 8);
      chan_gap = $urandom_range(0, 30);
      frame_gap = $urandom_range(0, 100);
      for (int f = 0; f < 40; f++) run_frame();
      drain(100000);
      check_final(1'b0);
      consume_pct = 100;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus seed
  // --------------------------------------------------------------------------
  // FNV-1a hash of the case name, then of the simulator seed
  function automatic int unsigned stimulus_seed(input string name);
    int unsigned seed = 32'h811C_9DC5;
    int unsigned sim_seed = 1;
    void'($value$plusargs("verilator+seed+%d", sim_seed));
    for (int i = 0; i < name.len(); i++) seed = (seed ^ name[i]) * 32'h0100_0193;
    seed = (seed ^ sim_seed) * 32'h0100_0193;
    return (seed == 0) ? 1 : seed;
  endfunction

  // $urandom(seed) reseeds only the generator that untracked processes share.
  // A process that Verilator tracks (fork, disable fork, process::self) keeps
  // its own generator, so both are seeded.
  task automatic seed_stimulus(input string name);
    int unsigned seed = stimulus_seed(name);
    void'($urandom(seed));
    process::self().srandom(seed);
    $display("stimulus seed %0d", seed);
  endtask

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    seed_stimulus(test);
    sb_clear();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (test)
      "basic": t_basic();
      "both_lanes": t_both_lanes();
      "wrap4k": t_wrap4k();
      "ring_full": t_ring_full();
      "fifo_full": t_fifo_full();
      "outstanding": t_outstanding();
      "axi_err": t_axi_err();
      "reset_mid": t_reset_mid();
      "random": t_random();
      default: fail({"unknown test ", test});
    endcase
    $display("TEST PASSED: %s", test);
    $finish;
  end

endmodule
