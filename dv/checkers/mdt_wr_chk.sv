// ============================================================================
// mdt_wr_chk.sv : AXI4 write master and ring checks
// ============================================================================

module mdt_wr_chk #(
    parameter int AXI_ID_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [AXI_ID_W-1:0] m_axi_awid,
    input logic [        31:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic [         2:0] m_axi_awsize,
    input logic [         1:0] m_axi_awburst,
    input logic                m_axi_awlock,
    input logic [         3:0] m_axi_awcache,
    input logic [         2:0] m_axi_awprot,
    input logic [         3:0] m_axi_awqos,
    input logic [         3:0] m_axi_awregion,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [        63:0] m_axi_wdata,
    input logic [         7:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [        31:0] reg_ring_base,
    input logic [        15:0] reg_ring_size,
    input logic                reg_ring_cfg_wr,
    input logic [        15:0] wr_ring_head,
    input logic                wr_frame_done,
    input logic                wr_rec_drop,
    input logic                wr_axi_err,
    input logic [         3:0] wr_out_count,
    input logic [         7:0] wr_fifo_used,
    input logic                sch_wr_frame_valid,
    input logic                wr_frame_take,
    input logic                wr_fifo_room,
    input logic                wr_do_drop,
    input logic                wr_is_frame,
    input logic                wr_ring_full
);

  localparam int MAX_OUT = 8;
  localparam int FIFO_DEPTH = 128;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // From the second edge in reset: a simulation that starts with reset low
  // has no falling edge, so the flops only clear on the first clock edge.
  // The previous edge is kept in a flag with a declared start, because the
  // register behind $past starts from a random value.
  bit reset_before = 1'b0;

  always @(posedge clk) reset_before <= !rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_before) |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("TEST FAILED: AXI valid or ready in reset");

  // --------------------------------------------------------------------------
  // Handshakes: valid held until ready, payload stable
  // --------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
      && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ))
  else $error("TEST FAILED: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
      && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wstrb
  ))
  else $error("TEST FAILED: W dropped or changed before WREADY");

  // --------------------------------------------------------------------------
  // Burst shape
  // --------------------------------------------------------------------------
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01
      && m_axi_awlock == 1'b0 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0
      && m_axi_awqos == 4'd0 && m_axi_awregion == 4'd0)
  else $error("TEST FAILED: AW constant field wrong");

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen <= 8'd15 && m_axi_awlen[0] == 1'b1
      && m_axi_awaddr[3:0] == 4'd0)
  else $error("TEST FAILED: burst not whole records or longer than 16 beats");

  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd8 <= 13'd4096)
  else $error("TEST FAILED: burst crosses a 4 KB boundary");

  a_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr >= reg_ring_base
      && {1'b0, m_axi_awaddr} + ({25'd0, m_axi_awlen} + 33'd1) * 33'd8
         <= {1'b0, reg_ring_base} + {13'd0, reg_ring_size, 4'd0})
  else $error("TEST FAILED: burst outside the ring or across its end");

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 8'hFF)
  else $error("TEST FAILED: partial write strobe");

  // --------------------------------------------------------------------------
  // WLAST on the last beat, data after address, outstanding limit
  // --------------------------------------------------------------------------
  int unsigned aw_len_q[$];
  int unsigned beat = 0;
  int outstanding = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_q.delete();
      beat = 0;
      outstanding = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_len_q.push_back(m_axi_awlen);
        outstanding++;
      end
      if (m_axi_wvalid) begin
        a_w_after_aw :
        assert (aw_len_q.size() != 0)
        else $error("TEST FAILED: write data before its address");
      end
      if (m_axi_wvalid && m_axi_wready && aw_len_q.size() != 0) begin
        a_wlast :
        assert (m_axi_wlast == (beat == aw_len_q[0]))
        else $error("TEST FAILED: WLAST on beat %0d of a %0d-beat burst", beat, aw_len_q[0] + 1);
        if (m_axi_wlast) begin
          beat = 0;
          void'(aw_len_q.pop_front());
        end else begin
          beat++;
        end
      end
      if (m_axi_bvalid && m_axi_bready && outstanding > 0) outstanding--;
      a_outstanding :
      assert (outstanding <= MAX_OUT)
      else $error("TEST FAILED: %0d writes outstanding", outstanding);
    end
  end

  // --------------------------------------------------------------------------
  // Internal invariants
  // --------------------------------------------------------------------------
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out_count <= MAX_OUT)
  else $error("TEST FAILED: burst count above the limit");

  a_fifo_used :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fifo_used <= FIFO_DEPTH)
  else $error("TEST FAILED: record FIFO over-full");

  // A new ring size is already in place in the cycle of reg_ring_cfg_wr,
  // which returns the head to 0
  a_head_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reg_ring_cfg_wr |-> wr_ring_head < reg_ring_size)
  else $error("TEST FAILED: RING_HEAD outside the ring");

  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) wr_frame_done |-> $past(
      m_axi_bvalid && m_axi_bready
  ))
  else $error("TEST FAILED: frame done without a write response");

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wr_axi_err |-> $past(
      m_axi_bvalid && m_axi_bready
  ))
  else $error("TEST FAILED: AXI error without a write response");

  // --------------------------------------------------------------------------
  // Frame records are kept while the ring has room
  // --------------------------------------------------------------------------
  // A frame record that arrives while the previous one is still held is
  // lost. The hold only outlasts a few cycles if the record FIFO filled up
  // behind stalled writes, so a loss is legal only after that.
  logic fifo_full_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fifo_full_seen <= 1'b0;
    else if (wr_frame_take) fifo_full_seen <= !wr_fifo_room;
    else if (!wr_fifo_room) fifo_full_seen <= 1'b1;
  end

  a_frame_head_kept :
  assert property (@(posedge clk) disable iff (!rst_n) wr_do_drop && wr_is_frame |-> wr_ring_full)
  else $error("TEST FAILED: frame record dropped at the FIFO head while the ring had room");

  // The writer bench offers frame records back to back to exercise the
  // drop, which mdt_sch never does, and builds with this define
`ifndef MDT_WR_FRAMES_UNSPACED
  a_frame_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_wr_frame_valid && !wr_frame_take |-> fifo_full_seen || !wr_fifo_room)
  else $error("TEST FAILED: frame record dropped behind a held one while the record FIFO had room");
`endif

endmodule

bind mdt_wr mdt_wr_chk #(
    .AXI_ID_W(AXI_ID_W)
) u_mdt_wr_chk (
    .clk               (clk),
    .rst_n             (rst_n && wr_rst_n),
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
    .reg_ring_base     (reg_ring_base),
    .reg_ring_size     (reg_ring_size),
    .reg_ring_cfg_wr   (reg_ring_cfg_wr),
    .wr_ring_head      (wr_ring_head),
    .wr_frame_done     (wr_frame_done),
    .wr_rec_drop       (wr_rec_drop),
    .wr_axi_err        (wr_axi_err),
    .wr_out_count      (wr_out_count),
    .wr_fifo_used      (wr_fifo_used),
    .sch_wr_frame_valid(sch_wr_frame_valid),
    .wr_frame_take     (wr_frame_take),
    .wr_fifo_room      (wr_fifo_room),
    .wr_do_drop        (wr_do_drop),
    .wr_is_frame       (wr_is_frame),
    .wr_ring_full      (wr_ring_full)
);
