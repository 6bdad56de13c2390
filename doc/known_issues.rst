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
K3    The latency target is measured from the last accepted timestamp, so
      dark shots at the end of a frame add their periods to it. With three
      dark shots of 600 cycles at the end of 512-bin frames the measured
      latency is 7,226 cycles against 6,000 (``make top-latency``, case
      ``top.dark_tail_512``). No schedule can complete a frame before its
      last shot; frames whose last shot takes an event stay within the
      target (``top.dark_last_512``).
K6    Layout covers part of the design. ``make pnr`` lays out one unit at a
      time, because the full design (839,814 cells, 20.70 mm2 with the SRAM
      macros, commit 590c61c) is far above what the flow routes in a few
      hours. ``mdt_seq``, ``mdt_sch`` and ``mdt_pil`` meet every layout
      target (Layout document, section 6); the RTL of ``mdt_sch`` has
      changed since its run. ``mdt_wr`` misses: both of its runs stopped in
      global routing on the channels in front of its four macros' pin edges,
      the better with 43 overflows (setup 0.133 ns and hold 0.200 ns after
      the clock tree). Each macro has 254 tied pins, and every tie net runs
      along the channel; a wrapper that drove them from the enables was
      taken back, because it left the read enable with 528 sinks. The first
      layout of ``mdt_reg`` missed setup by 0.143 ns after global routing,
      because the template read data left the unit straight from the macro.
      The RTL now registers ``reg_tpl_rd_data``, which adds one cycle of
      template read latency inside ``mdt_sch``, and decides the write
      legality in the access phase, which shortens the path to the other
      failing endpoint (``reg_err_s1``, -0.10 ns). Its second run meets on
      those paths but misses by 0.432 ns after global routing on the
      combinational path from the busy inputs (``sch_tpl_job``,
      ``wr_busy``) to ``pslverr``, which the unit's 5 ns input and 5 ns
      output budgets leave 2.25 ns. ``mdt_reg`` therefore misses after two
      runs, the better one at -0.143 ns. A budget for such through paths
      in the unit SDC (the busy inputs come from flip-flops of ``mdt_sch``
      and ``mdt_wr``) has not been tried. ``mdt_xsp``, ``mdt_hst``,
      ``mdt_tdc``, ``mdt_fir`` and ``mdt_pk`` have not been laid out. The
      peak unit has no size parameter. The transforms are laid out as ten
      blocks at 2,048 points (Layout document, section 5.1), because at
      256 points they are still 83,074 and 81,330 cells. The plan engine
      (``sdf_plan``, commit 915bd48) meets every layout target. The other
      nine blocks have not been laid out. The input register, tag counter,
      plan table and template peak of ``mdt_ffw`` and the tag counter,
      plan table and output rounding of ``mdt_fiv`` lie in no block (2,205
      and 355 cells) and have not been laid out at any size. Laying them
      out needs an RTL change that moves them into modules of their own,
      or a whole run of a transform. The block runs time every port
      against the unit budgets of 5 ns, which is pessimistic for the
      flop-to-flop paths that cross the blocks inside a transform.
K8    CODED ranges at the top level miss the 99 % target with templates of
      equal chip heights: 93.5 % to 98.4 % of the float64 detections at SNR
      10 or more are within 1/16 bin (``top.coded_2048``, ``coded_512`` and
      four ``coded_auto`` cases of ``make test-top``), while a code with
      chips of random height reaches 99.5 % (``top.coded_auto_1024_graded``)
      and the lane model 150 of 150 (``lmodel.peak_coded``). Neighbouring
      lags of the float64 correlation of equal chips tie exactly, the
      fixed-point chain breaks the tie by rounding, and the moved maximum
      changes which maxima survive the separation and which four are the
      largest. Two attempts were made: the first four surviving maxima gave
      82.4 % to 98.1 %, and the four largest give the figures above.
K9    The feedback delays of 32 and 64 samples of the transforms are still
      flops. At 36 and 42 bits a sample they hold 1,152 to 2,688 bits, below
      the RAM wrapper's 4,096-bit macro limit, and a RAM stage would add two
      cycles of latency each. Moving them needs a smaller macro rule in the
      wrapper and is not done.
===== ======================================================================

2 Limitations
=============

The following list gives weaknesses found by tests, probes or reasoning
that are not failures of a stated target.

- The FIRST_PHOTON sum bound is loose when every armed shot is used
  (D_last = 0): it counts the whole 16 CFG_SHOTS ln D_first although the
  channel ends in a clamp bin. With all 4,095 shots on bin 0 the bound is
  about nine times the true sum, which costs about three forward halvings
  on such a channel.
- ``mdt_pil`` carries the 40-bit job information through its 16-cycle side
  pipeline (about 1,000 flops per lane), although it is a per-job value.
- The plan engine of the transforms compares 76-bit bounds (about 7,000
  cells per transform pair). ``mdt_xsp`` reads a job's completed product
  shift in the first cycle it is available, so a pipeline stage added
  there breaks the hand-over.
- A TDC whose lone last-of-shot comes more than 1,024 cycles late on two
  shots in a row gets the second one taken as owed for the following shot,
  which then closes early. A last-of-shot in the fire cycle that is not
  owed counts for the new shot in ``mdt_seq`` but leaves the shot open in
  ``mdt_tdc``; the TDC contract excludes it.
- With AUTO clear, a change of a CFG_SCALE_FWD bit of a stage that is
  unused at the frame's N queues a template job that changes no result.
- The frame reference model takes the accepted count from the events it
  sends, so its scaling bounds are exact only in frames without FIFO drops.
- Hold is not met with ideal clocks before placement (``make sta`` at
  commit 590c61c: worst -0.981 ns at the slow corner and -0.524 ns at the
  fast corner, at SRAM data-in pins); it is left to the repair after
  clock-tree synthesis.
- The block's flops keep their random initial values up to the first rising
  edge in reset when the reset synchronizer's output starts low, so no check
  of the top-level testbench looks at that edge. Its TDC contract checker
  ignores fires while the block is in reset (``rst_n`` low and the first two
  edges after it rises), and the reset assertions of ``mdt_apb_chk``,
  ``mdt_reg_chk`` and ``mdt_wr_chk`` keep the previous edge's reset in a
  flag that starts at 0 instead of using ``$past``, whose register starts
  from a random value. With these changes the top-level cases passed with
  seeds 3 to 6 except the listed known failures. CI runs seeds 1 and 2.
- The register block accepts every CFG_BINS size whatever ``MAX_BINS`` is,
  and CFG_BINS resets to 2,048. A reduced build must be given frame sizes
  up to ``MAX_BINS`` only. A bound checker of the transforms flags a larger
  frame in simulation.
- The ASAT flag of a NOTPL record depends on template spectrum RAM that
  reset leaves undefined. The specification gives no rule for it, and the
  testbenches do not compare it.
