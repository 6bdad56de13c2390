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
===== ======================================================================
