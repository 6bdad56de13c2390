// ============================================================================
// mdt_laser_bfm.sv : laser driver model and fire checks
// ============================================================================

module mdt_laser_bfm (
    clk,
    rst_n,
    laser_fire,
    laser_dither,
    laser_shot_id,
    tdc_last,
    shot_go,
    shot_cycle,
    shot_dither,
    shot_id
);

  import mdt_dv_pkg::*;

  parameter NC = 16;

  input wire clk;
  input wire rst_n;
  input wire laser_fire;
  input wire [7:0] laser_dither;
  input wire [15:0] laser_shot_id;
  input wire [NC-1:0] tdc_last;
  output logic shot_go;
  output logic [31:0] shot_cycle;
  output logic [7:0] shot_dither;
  output logic [15:0] shot_id;

  // ==========================================================================
  // Settings, written by the testbench
  // ==========================================================================
  int            period = 1000;
  logic [NC-1:0] chen = '1;
  logic [NC-1:0] no_last_ok = '0;
  int            dither_check = 0;
  logic [  15:0] lfsr = 16'hACE1;
  bit            spacing_check = 1;

  // ==========================================================================
  // State
  // ==========================================================================
  int            cycle = 0;
  int            last_fire = -1;
  int            fires = 0;
  logic [  15:0] next_id = 16'd0;
  logic [NC-1:0] got_last = '0;
  logic          fire_prev = 1'b0;
  logic [   7:0] held_dither = 8'd0;
  logic [  15:0] held_id = 16'd0;
  int            min_gap = 1 << 30;
  int            reset_edges = 0;
  bit            run_start = 0;
  int            run_fires = 0;
  int            run_min_gap = 1 << 30;

  task automatic seed_lfsr(input logic [15:0] seed);
    lfsr = seed;
  endtask

  // The spacing check runs on across STOP and RUN, because no command
  // shortens the period. The last-of-shot check skips the first fire after
  // a RUN, because the enabled channels of the previous shot's frame are
  // no longer known here once the testbench has written new settings.
  task automatic restart();
    run_start = 1;
  endtask

  initial begin
    shot_go     = 1'b0;
    shot_cycle  = '0;
    shot_dither = '0;
    shot_id     = '0;
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    shot_go <= 1'b0;
    if (!rst_n) begin
      // from the second edge in reset, see the APB model
      if (laser_fire && reset_edges > 0) dv_fail("laser_fire high in reset");
      reset_edges++;
      next_id   <= 16'd0;
      last_fire <= -1;
      got_last  <= '0;
      fire_prev <= 1'b0;
      fires     <= 0;
    end else begin
      reset_edges = 0;
      got_last <= got_last | tdc_last;

      // held values between fires
      if (!laser_fire && fires > 0) begin
        if (laser_dither !== held_dither || laser_shot_id !== held_id)
          dv_fail("laser_dither or laser_shot_id changed between fires");
      end

      if (laser_fire) begin
        if (fire_prev) dv_fail("laser_fire longer than one cycle");
        if (laser_shot_id !== next_id)
          dv_fail($sformatf("shot ID %0d, expected %0d", laser_shot_id, next_id));
        if (last_fire >= 0) begin
          if (spacing_check && cycle - last_fire < period)
            dv_fail($sformatf(
                    "fire spacing %0d below period %0d%s",
                    cycle - last_fire,
                    period,
                    run_start ? " at the first fire after RUN" : ""
                    ));
          if (!run_start && ((chen & ~no_last_ok) & ~(got_last | tdc_last)) != '0)
            dv_fail($sformatf("fire before last-of-shot, channels %h", chen & ~(got_last | tdc_last)
                    ));
          if (cycle - last_fire < min_gap) min_gap = cycle - last_fire;

          // first fire of a run
          if (run_start) begin
            $display(
                "LASER first fire after RUN at cycle %0d, %0d cycles after the previous fire, period %0d",
                cycle, cycle - last_fire, period);
            run_fires++;
            if (cycle - last_fire < run_min_gap) run_min_gap = cycle - last_fire;
          end
        end
        run_start = 0;
        case (dither_check)
          1: if (laser_dither !== 8'd0) dv_fail("dither not zero with DITHER clear");
          2:
          if (laser_dither !== lfsr[7:0])
            dv_fail($sformatf("dither %02h, expected %02h", laser_dither, lfsr[7:0]));
          default: ;
        endcase
        lfsr = lfsr_next(lfsr);
        next_id     <= laser_shot_id + 16'd1;
        last_fire   <= cycle;
        got_last    <= '0;
        held_dither <= laser_dither;
        held_id     <= laser_shot_id;
        fires       <= fires + 1;
        shot_go     <= 1'b1;
        shot_cycle  <= cycle;
        shot_dither <= laser_dither;
        shot_id     <= laser_shot_id;
      end
      fire_prev <= laser_fire;
    end
  end

endmodule
