==============================
Meerschaum-DTOF Known Issues
==============================

1 Open Issues
=============

The following table lists every missed target, failing test and feature not
yet built, with its reason. A test listed here stays in the suite and is
reported as a known failure by ``make test``.

===== ======================================================================
Id    Issue
===== ======================================================================
K1    Correlation SQNR at 2,048 points is 54.8 dB against the 55 dB target
      on the fixed seed of ``make sdf-sqnr`` (worst of three draws; 67.2,
      58.7 and 68.0 dB at 256, 512 and 1,024 points). Two schedule and
      datapath iterations did not close the gap. Test ``sdf.sqnr``.
K2    Low-count histograms lose most of their precision in the forward
      transform: a 400-shot histogram with a 50-photon echo reaches -13.9 dB
      SQNR with the reset schedule and -3.0 dB with a low-count schedule
      (``make sdf-sqnr``, case ``sdf.lowcount``). The template job uses the
      same forward schedule as the data, so no single CFG_SCALE_FWD serves
      both. No automatic per-frame schedule exists.
K3    The latency target is measured from the last accepted timestamp, so
      dark shots at the end of a frame add their periods to it. With three
      dark shots of 600 cycles at the end of 512-bin frames the measured
      latency is 7,211 cycles against 6,000 (``make top-latency``, case
      ``top.dark_tail_512``). No schedule can complete a frame before its
      last shot; frames whose last shot takes an event stay within the
      target (``top.dark_last_512``, 5,832 cycles).
K4    At very low background the threshold of k Poisson standard deviations
      falls below the response to one photon, so single ambient photons in
      2,048-bin FIRST_PHOTON frames are reported and take the four echo
      slots nearest in range. Ranges agree with the float model on 85.5 % of
      detections against 99 % (case ``top.pulse_first_2048``; the 512-bin
      and MULTI_EVENT cases pass). A floor on the threshold in photons or a
      Poisson quantile instead of the Gaussian term is not built.
K5    In the lane model, CODED ranges miss the float64 vertex by more than
      1/16 bin on 3 of 146 detections (case ``lmodel.peak_coded``), because
      the correlation chain reaches only 37 to 61 dB against float at
      realistic counts (see K2).
K6    No layout has been run. ``make synth`` maps the full design to
      802,019 cells and 20.9 mm2 including 7.6 mm2 of SRAM macros, above the
      size at which the flow routes in a session, and ``make pnr`` at reduced
      size was not run. No timing figure exists for 80 MHz.
K7    Coverage collection (90 % lines and branches, with the test plan's
      cover points) is not set up, so CI runs no coverage check although
      every unit runs at the top level. The formal proofs run in CI.
===== ======================================================================
