// ============================================================================
// mdt_latency_mon.sv : frame latency against the specified bounds
// ============================================================================

module mdt_latency_mon;

  import mdt_dv_pkg::*;

  localparam LIMIT_2048 = 21500;
  localparam LIMIT_512 = 6000;

  int last_accept [int];
  int bins_of     [int];
  int worst       [int];
  int frames = 0;
  bit enforce = 1;

  function automatic int limit_of(int size_bins);
    case (size_bins)
      2048:    return LIMIT_2048;
      512:     return LIMIT_512;
      default: return 0;
    endcase
  endfunction

  // Last accepted timestamp of a frame, from the reference model
  task automatic accepted(input int frame, input int size_bins, input int cycle);
    last_accept[frame] = cycle;
    bins_of[frame]     = size_bins;
  endtask

  // Write response of the frame record, from the AXI memory
  task automatic frame_done(input int frame, input int bresp_cycle);
    int latency, limit;
    if (!last_accept.exists(frame)) begin
      $display("LATENCY frame=%0d no accepted event, not measured", frame);
      return;
    end
    latency = bresp_cycle - last_accept[frame];
    limit   = limit_of(bins_of[frame]);
    frames++;
    if (!worst.exists(bins_of[frame]) || latency > worst[bins_of[frame]])
      worst[bins_of[frame]] = latency;
    $display("LATENCY frame=%0d bins=%0d cycles=%0d limit=%0d", frame, bins_of[frame], latency,
             limit);
    if (enforce && limit > 0 && latency > limit)
      dv_fail_late($sformatf("frame %0d latency %0d above %0d", frame, latency, limit));
    last_accept.delete(frame);
  endtask

  task automatic report();
    foreach (worst[b])
      $display(
          "LATENCY-MAX bins=%0d cycles=%0d limit=%0d frames=%0d", b, worst[b], limit_of(b), frames
      );
  endtask

endmodule
