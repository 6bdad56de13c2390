// ============================================================================
// mdt_reg_chk.sv : APB4 slave and register file checks
// ============================================================================

module mdt_reg_chk #(
    parameter int NUM_CHANNELS = 16,
    parameter int NUM_LANES = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [            11:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [            31:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    reg_run,
    input logic                    reg_stop,
    input logic                    reg_clr_stat,
    input logic                    reg_tpl_load,
    input logic                    reg_ring_cfg_wr,
    input logic                    sch_tpl_job,
    input logic                    sch_tpl_rd_en,
    input logic [            15:0] reg_tpl_rd_data,
    input logic                    reg_scan_busy,
    input logic                    reg_scan_rd,
    input logic                    reg_tpl_scan,
    input logic                    sch_running,
    input logic                    sch_busy,
    input logic                    wr_busy,
    input logic [            31:0] reg_ring_base,
    input logic [            15:0] reg_ring_size,
    input logic [            15:0] reg_ring_tail,
    input logic [             1:0] reg_cfg_size,
    input logic [            11:0] reg_cfg_shots,
    input logic [            15:0] reg_cfg_period,
    input logic [            15:0] reg_cfg_chen,
    input logic [            15:0] reg_cfg_seed,
    input logic [             7:0] reg_cfg_pksep,
    input logic [             7:0] reg_cfg_lat,
    input logic [             5:0] reg_irq_status,
    input logic [             5:0] reg_irq_enable,
    input logic                    irq,
    input logic                    reg_cmd_clr,
    input logic [NUM_CHANNELS-1:0] tdc_drop,
    input logic                    seq_stall,
    input logic [   NUM_LANES-1:0] hst_sat_inc,
    input logic                    wr_frame_done,
    input logic                    wr_rec_drop,
    input logic                    wr_axi_err,
    input logic                    seq_shot_timeout,
    input logic [        7*32-1:0] reg_stat_value,
    input logic [        7*32-1:0] reg_stat_snap
);

  `include "mdt_defs.vh"

  // --------------------------------------------------------------------------
  // APB4 slave
  // --------------------------------------------------------------------------
  // From the second edge in reset: a simulation that starts with reset low
  // has no falling edge, so the flops only clear on the first clock edge.
  // The previous edge is kept in a flag with a declared start, because the
  // register behind $past starts from a random value.
  bit reset_before = 1'b0;

  always @(posedge clk) reset_before <= !rst_n;

  a_ready_low_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_before) |-> !pready)
  else $error("TEST FAILED: PREADY high in reset");

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready)
  else $error("TEST FAILED: PREADY low outside reset");

  a_slverr_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("TEST FAILED: PSLVERR outside the completing access phase");

  // Master rules, so that a bench fault is not taken for a design fault
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && $past(
      rst_n
  ) |-> $past(
      psel
  ))
  else $error("TEST FAILED: access phase without setup phase");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && $past(
      psel && rst_n
  ) |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("TEST FAILED: APB payload changed during the transfer");

  // --------------------------------------------------------------------------
  // Command pulses
  // --------------------------------------------------------------------------
  a_run_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_run |=> !reg_run)
  else $error("TEST FAILED: reg_run longer than one cycle");

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_stop |=> !reg_stop)
  else $error("TEST FAILED: reg_stop longer than one cycle");

  a_clr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_clr_stat |=> !reg_clr_stat)
  else $error("TEST FAILED: reg_clr_stat longer than one cycle");

  a_run_stop_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_run && reg_stop))
  else $error("TEST FAILED: RUN and STOP issued together");

  a_load_not_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) reg_tpl_load |-> $past(
      !sch_tpl_job && !reg_scan_busy
  ))
  else $error("TEST FAILED: LOAD_TPL taken while a template job or the statistics scan ran");

  // --------------------------------------------------------------------------
  // Template statistics scan
  // --------------------------------------------------------------------------
  a_scan_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) reg_tpl_load |-> reg_scan_busy)
  else $error("TEST FAILED: no statistics scan after LOAD_TPL");

  a_scan_port_own :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_scan_rd && sch_tpl_rd_en))
  else $error("TEST FAILED: template job read during the statistics scan");

  a_scan_flag :
  assert property (@(posedge clk) disable iff (!rst_n) reg_scan_busy |-> reg_tpl_scan)
  else $error("TEST FAILED: reg_tpl_scan low during the statistics scan");

  // The flag is taken from the setup phase, so it must still cover the
  // access phase of every LOAD_TPL write
  a_scan_load_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pready && pwrite && paddr == MDT_ADDR_CMD && pstrb[0]
      && pwdata[MDT_CMD_LOAD_TPL]) |-> reg_tpl_scan)
  else $error("TEST FAILED: reg_tpl_scan low in the access phase of LOAD_TPL");

  a_scan_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      reg_scan_busy
  ) |-> reg_scan_busy [* 258] ##1 !reg_scan_busy)
  else $error("TEST FAILED: statistics scan not 258 cycles long");

  // The writer's flag is checked in the cycle before the access phase
  a_ring_cfg_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ring_cfg_wr |-> $past(
      !sch_running && !sch_busy
  ) && $past(
      !wr_busy, 2
  ))
  else $error("TEST FAILED: ring settings changed while busy");

  // --------------------------------------------------------------------------
  // Template read data
  // --------------------------------------------------------------------------
  a_tpl_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      reg_tpl_rd_data
  ) |-> $past(
      sch_tpl_rd_en, 2
  ))
  else $error("TEST FAILED: reg_tpl_rd_data changed other than two cycles after a read");

  // --------------------------------------------------------------------------
  // Settings never hold an illegal value
  // --------------------------------------------------------------------------
  a_legal_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cfg_shots != 0 && reg_cfg_period >= 32 && reg_cfg_chen != 0
      && reg_cfg_seed != 0 && reg_cfg_pksep != 0 && reg_cfg_pksep <= 63 && reg_cfg_lat <= 184)
  else $error("TEST FAILED: a setting holds an illegal value");

  a_legal_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_ring_base[3:0] == 4'd0 && reg_ring_size >= 2 && reg_ring_tail < reg_ring_size)
  else $error("TEST FAILED: ring register holds an illegal value");

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(reg_irq_status & reg_irq_enable)
  ))
  else $error("TEST FAILED: irq does not follow IRQ_STATUS & IRQ_ENABLE");

  // --------------------------------------------------------------------------
  // Statistics clear and snapshots
  // --------------------------------------------------------------------------
  // The inputs, counts and clears of the last two edges are kept here as
  // plain registers. The checks in the generate loop below do not use
  // $past, because Verilator 5.052 mixed up the sampled values of the loop
  // copies.
  localparam int STAT_NUM = 7;

  logic [STAT_NUM*32-1:0] stat_pending;
  logic [STAT_NUM*32-1:0] stat_pending_q;
  logic [STAT_NUM*32-1:0] stat_live_q;
  logic [STAT_NUM*32-1:0] stat_snap_q;
  logic                   stat_clear_q;
  logic                   stat_clear_q2;
  logic                   stat_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_pending   <= '0;
      stat_pending_q <= '0;
      stat_live_q    <= '0;
      stat_snap_q    <= '0;
      stat_clear_q   <= 1'b0;
      stat_clear_q2  <= 1'b0;
      stat_started   <= 1'b0;
    end else begin
      stat_pending <= {
        32'(seq_shot_timeout),
        32'(wr_axi_err),
        32'(wr_rec_drop),
        32'(wr_frame_done),
        32'($countones(hst_sat_inc)),
        32'(seq_stall),
        32'($countones(tdc_drop))
      };
      stat_pending_q <= stat_pending;
      stat_live_q <= reg_stat_value;
      stat_snap_q <= reg_stat_snap;
      stat_clear_q <= reg_cmd_clr;
      stat_clear_q2 <= stat_clear_q;
      stat_started <= 1'b1;
    end
  end

  function automatic logic [31:0] stat_saturated(input logic [31:0] count, input logic [31:0] add);
    logic [32:0] sum = {1'b0, count} + {1'b0, add};
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  for (genvar i = 0; i < STAT_NUM; i++) begin : g_stat_chk
    wire [31:0] live = reg_stat_value[i*32+:32];
    wire [31:0] snap = reg_stat_snap[i*32+:32];
    wire [31:0] snap_before = stat_snap_q[i*32+:32];
    wire [31:0] live_before = stat_live_q[i*32+:32];
    wire [31:0] pending_before = stat_pending_q[i*32+:32];

    a_snap_on_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        stat_started && snap != snap_before |-> stat_clear_q)
    else $error("TEST FAILED: statistics snapshot %0d changed without CLR_STAT", i);

    a_snap_value :
    assert property (@(posedge clk) disable iff (!rst_n) stat_clear_q |-> snap == stat_saturated(
        live_before, pending_before
    ))
    else $error("TEST FAILED: statistics snapshot %0d is not the count at CLR_STAT", i);

    a_clear_zero :
    assert property (@(posedge clk) disable iff (!rst_n) stat_clear_q |-> live == 32'd0)
    else $error("TEST FAILED: statistic %0d not cleared by CLR_STAT", i);

    // The increment taken on the clear edge is the first one after it
    a_clear_keeps_increment :
    assert property (@(posedge clk) disable iff (!rst_n)
        stat_clear_q2 && !stat_clear_q |-> live == pending_before)
    else $error("TEST FAILED: statistic %0d lost the increment of the CLR_STAT edge", i);
  end

endmodule

bind mdt_reg mdt_reg_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES   (NUM_LANES)
) u_mdt_reg_chk (
    .clk             (clk),
    .rst_n           (rst_n && reg_rst_n),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .reg_run         (reg_run),
    .reg_stop        (reg_stop),
    .reg_clr_stat    (reg_clr_stat),
    .reg_tpl_load    (reg_tpl_load),
    .reg_ring_cfg_wr (reg_ring_cfg_wr),
    .sch_tpl_job     (sch_tpl_job),
    .sch_tpl_rd_en   (sch_tpl_rd_en),
    .reg_tpl_rd_data (reg_tpl_rd_data),
    .reg_scan_busy   (reg_scan_busy),
    .reg_scan_rd     (reg_scan_rd),
    .reg_tpl_scan    (reg_tpl_scan),
    .sch_running     (sch_running),
    .sch_busy        (sch_busy),
    .wr_busy         (wr_busy),
    .reg_ring_base   (reg_ring_base),
    .reg_ring_size   (reg_ring_size),
    .reg_ring_tail   (reg_ring_tail),
    .reg_cfg_size    (reg_cfg_size),
    .reg_cfg_shots   (reg_cfg_shots),
    .reg_cfg_period  (reg_cfg_period),
    .reg_cfg_chen    (reg_cfg_chen),
    .reg_cfg_seed    (reg_cfg_seed),
    .reg_cfg_pksep   (reg_cfg_pksep),
    .reg_cfg_lat     (reg_cfg_lat),
    .reg_irq_status  (reg_irq_status),
    .reg_irq_enable  (reg_irq_enable),
    .irq             (irq),
    .reg_cmd_clr     (reg_cmd_clr),
    .tdc_drop        (tdc_drop),
    .seq_stall       (seq_stall),
    .hst_sat_inc     (hst_sat_inc),
    .wr_frame_done   (wr_frame_done),
    .wr_rec_drop     (wr_rec_drop),
    .wr_axi_err      (wr_axi_err),
    .seq_shot_timeout(seq_shot_timeout),
    .reg_stat_value  (reg_stat_value),
    .reg_stat_snap   (reg_stat_snap)
);
