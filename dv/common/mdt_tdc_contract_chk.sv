// ============================================================================
// mdt_tdc_contract_chk.sv : checks of the TDC port contract
// ============================================================================

module mdt_tdc_contract_chk (
    clk,
    laser_fire,
    laser_dither,
    tdc_valid,
    tdc_time,
    tdc_last
);

  import mdt_dv_pkg::*;

  parameter NC = 16;

  input wire clk;
  input wire laser_fire;
  input wire [7:0] laser_dither;
  input wire [NC-1:0] tdc_valid;
  input wire [NC*16-1:0] tdc_time;
  input wire [NC-1:0] tdc_last;

  int              lat_max = 16;
  bit              check_rate = 1;
  logic   [NC-1:0] silent_ok = '0;

  int              cycle = 0;
  int              fire_at = -1;
  int              dither = 0;
  logic   [NC-1:0] open_shot = '0;
  longint          tat            [NC];
  int              events = 0;
  int              lasts = 0;
  int              shots = 0;

  initial for (int c = 0; c < NC; c++) tat[c] = 0;

  always @(posedge clk) begin
    cycle = cycle + 1;
    for (int c = 0; c < NC; c++) begin
      if (tdc_valid[c]) begin
        int ts, photon;
        if (!open_shot[c]) dv_fail($sformatf("tdc ch%0d: event outside a shot at %0d", c, cycle));
        ts     = int'(tdc_time[c*16+:16]);
        photon = fire_at + (8 * dither + ts) / 100;
        if (cycle <= photon || cycle > photon + lat_max)
          dv_fail($sformatf(
                  "tdc ch%0d: ts %0d at cycle %0d, photon cycle %0d, latency limit %0d",
                  c,
                  ts,
                  cycle,
                  photon,
                  lat_max
                  ));
        if (check_rate) begin
          if (longint'(cycle) < tat[c] - 11)
            dv_fail($sformatf("tdc ch%0d: above one event per 4 cycles with bursts of 4", c));
          tat[c] = ((longint'(cycle) > tat[c]) ? longint'(cycle) : tat[c]) + 4;
        end
        events++;
      end
      if (tdc_last[c]) begin
        if (!open_shot[c]) dv_fail($sformatf("tdc ch%0d: last-of-shot outside a shot", c));
        open_shot[c] = 1'b0;
        lasts++;
      end
    end

    // a fire at this edge opens the next shot, events come from the next edge on
    if (laser_fire) begin
      if ((open_shot & ~silent_ok) != '0)
        dv_fail($sformatf("tdc: fire with shots still open on %h", open_shot));
      open_shot = '1;
      fire_at   = cycle;
      dither    = int'(laser_dither);
      shots++;
    end
  end

endmodule
