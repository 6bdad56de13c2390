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
      latency is up to 7,234 cycles against 6,000 (``make top-latency``, case
      ``top.dark_tail_512``, seeds 3 to 6 on commit 590c61c, and seed 1 on
      commit 955dc2c, whose RTL is the release RTL). The figures of all
      four frames are the case's known-failure signature, which
      ``.ci/run`` matched with seeds 1 and 2 on commits 1205d3a and
      9ac81ef. No schedule can complete a frame before its last shot.
      Frames whose last shot takes an event stay within the target
      (``top.dark_last_512``).
K6    Layout covers part of the design. ``make pnr`` lays out one unit at a
      time, because the full design (838,124 cells, 20.66 mm2 with the SRAM
      macros, ``make synth`` on commit 6125930) is far above what the flow routes in a few
      hours. All twelve blocks of the transforms (plan engine, two
      control blocks, four feedback stages and four twiddle slots) meet
      every layout target, and their RTL has changed since only by the
      signal renames that ``make equiv-names`` proves equivalent (Layout
      document, sections 1.1 and 6). ``mdt_reg`` and ``mdt_sch`` meet every
      target on their present RTL (commit ff43497). Every unit has had a
      local reset stage since commit c79f218, and only ``mdt_tdc``,
      ``mdt_hst`` and ``mdt_wr`` were laid out again with it. The runs
      of the other units are on the RTL before it. ``mdt_wr`` meets every
      target in its sixth run (commit c79f218), with the flop-input class of its inputs
      and a 0.6 ns hold margin, after its fourth run (commit 6a198d8) had
      missed setup by 0.144 ns and hold by 0.339 ns. ``mdt_xsp`` meets every target in its second
      run (commit ff43497, 0.4 ns hold margin). ``mdt_tdc`` is listed after three
      missed runs. Its first two runs (commits 1e4b2ae and 4189a80) missed
      setup by 0.489 ns and 0.143 ns on the recovery of the unit reset,
      which then fanned out from the ``rst_n`` port to every flop. The
      third run (commit c79f218) has the unit reset stage, meets recovery
      by 6.84 ns, routes every net without a DRC violation and meets
      hold, and misses setup by 0.111 ns at the slow corner on an input
      path from ``seq_acq`` through hold buffers of the 0 ns input
      minimum. Its inputs from flip-flops of ``mdt_seq`` and ``mdt_hst``
      qualify for the flop-input class, which is not set for them yet
      (the flop-input checks of ``make sta`` do not cover ``mdt_tdc``), and no
      further run has been made. ``mdt_hst`` missed by 1.793 ns and 1.051 ns on the recovery of
      the unit reset in its first two runs. Its third run, with the reset
      stage, had -1.93 ns after global routing on the combinational drain
      status between its event and scheduler ports, which is now a
      register, and was stopped. The fourth run on that RTL (commit
      ec48143) routes every net without a DRC violation, meets hold and
      the reset recovery, and misses setup by 0.798 ns at the slow corner
      on the input path from ``tdc_hst_valid`` to the first engine stage,
      so ``mdt_hst`` is listed after four runs with that figure. ``mdt_pk``, ``mdt_fir``, ``mdt_seq`` and
      ``mdt_pil`` meet every target in their runs of commit ff43497. The peak unit has no size-dependent
      logic. The wires between the transform blocks are in no run. The
      block runs time every port against the unit budgets of 5 ns and 0 ns,
      which is pessimistic for the flop-to-flop paths that cross the blocks
      inside a transform. The flop-input class of ``mdt_reg`` and
      ``mdt_wr`` (3.2 ns maximum, 0.3 ns minimum) rests on a clock tree of
      ``mdt_top`` that keeps the skew between unit clock ports within 0.13
      ns (Layout document, section 3), and that tree is not built.
K8    CODED ranges at the top level miss the 99 % target with templates of
      equal chip heights. With seed 1 (``make run-top.<case>``, also run by
      ``make test-top``) the float detections at SNR 10 or more within 1/16
      bin are 201 of 215 (93.5 %) in ``top.coded_2048``, 270 of 281 (96.1
      %) in ``coded_512``, 182 of 185 (98.4 %) in ``coded_auto_2048_first``,
      189 of 192 (98.4 %) in ``coded_auto_1024_multi``, 252 of 256 (98.4 %)
      in ``coded_auto_512_first`` and 196 of 200 (98.0 %) in
      ``coded_auto_256_multi``, while a code with chips of random height
      reaches 191 of 192 (99.5 %, ``coded_auto_1024_graded``, seeds 3 to 6
      on commit 590c61c). The figures and miss classes of the six failing
      cases are their known-failure signatures, which ``.ci/run`` matched
      with seeds 1 and 2 on commits 1205d3a and 9ac81ef. The float
      check classes every miss against the error bound B of a correlation
      sample (Verification Plan, section 4). The classes (a, b, c) are 14, 0,
      0 in ``coded_2048``, 11, 0, 0 in ``coded_512``, 3, 0, 0 in
      ``coded_auto_2048_first``, 3, 0, 0 in ``coded_auto_1024_multi``, 4, 0,
      0 in ``coded_auto_512_first``, 4, 0, 0 in ``coded_auto_256_multi`` and
      1, 0, 0 in ``coded_auto_1024_graded``, so every miss is a selection
      that the chain error can turn. In 28 of the 40 misses (every one of
      the three MULTI_EVENT cases with chips of 0 and a positive height) the
      exact correlation has two maxima of exactly equal value, the
      specification keeps the nearer one, and the rounding of the transforms
      decides the hardware's choice. The other 12 differ by 0.4 to 35,207
      in correlation units, at most 24 % of the bound 2B of a difference.
      No miss points at the RTL or the model.

      A balanced code loaded as a zero-sum template (Interface
      Specification, section 10.3.1) has sidelobes near zero, but the
      float64 correlation of chips of one magnitude still takes integer
      values in MULTI_EVENT frames and nearly equal ones in FIRST_PHOTON
      frames. Every miss of the ``coded_zs`` cases is a maximum whose
      neighbour within CFG_PK_SEP, or whose rival for the fourth place,
      has the same or nearly the same float64 height. Four of the eight
      cases miss the target, with the same figures for seeds 1 and 2 on
      commit fc552d5 (``make run-top.<case> SEEDS="1 2"``) and again in
      ``.ci/run`` on commits 1205d3a and 9ac81ef, and every miss is of
      class (a):

      - ``top.coded_zs_512_first``: 64 of 65 (98.46 %), classes 1, 0, 0
      - ``top.coded_zs_512_multi``: 179 of 181 (98.90 %), classes 2, 0, 0
      - ``top.coded_zs_1024_multi``: 189 of 192 (98.44 %), classes 3, 0, 0
      - ``top.coded_zs_2048_multi``: 190 of 192 (98.96 %), classes 2, 0, 0

      The other four pass: ``coded_zs_256_multi`` 225 of 226 (99.56 %, one
      miss of class (a)), ``coded_zs_256_first`` 52 of 52,
      ``coded_zs_1024_first`` 141 of 141 and ``coded_zs_2048_first`` 158
      of 158. One miss of ``coded_zs_1024_multi`` (frame 0, channel 14) was
      first classed (c). Its rival at lag 483 is removed in float64 by the
      maximum at lag 480, which ties exactly with lag 479, and once the
      chain rounds that tie the other way lag 480 is no maximum and lag 483
      survives. The float check now counts a remover that the chain can
      take out of the candidates (Verification Plan, section 4).

      Rounding every sample of a MULTI_EVENT CODED channel to the grid of
      its exact values, Q = 2^(g + 4 + z), was worked out as a fix and is
      not built (Transforms datasheet, section 7.2). A grid step fixed per
      size must lie above twice the worst error bound over every plan the
      hardware can run, and ``make chain-bound`` (commit 4517482) finds that bound at about
      226,000 LSB at every size, so Q_min would be 2^19, above the range of
      the samples. In every miss of the seven MULTI_EVENT cases above, the
      channel's own bound (28.6 to 291 LSB) is also above Q / 2 (0.002 to
      16 LSB), so no grid taken from the channel's plan would recover the
      tie either. The misses are ties that the chain's rounding error
      decides, and the figures are the same before and after this release
      (seed 1 with ``make run-top.<case>``, and seeds 1 and 2 in the check
      run of ``.ci/run``). The 25 CODED top-level cases ran with seeds 3 to
      7 on commit ff43497 (``make test`` with ``SEEDS`` set to each seed in
      turn), and every float figure and miss class came out exactly as with
      seeds 1 and 2, with no failure line other than the float check. The
      seed sets the random initial state and the PPROT sequence and not the
      photon, memory or template stimulus (Verification Plan, section 6.1),
      so these runs show that the misses do not depend on the initial
      state. Seeds 8 to 10 were not run.

      The exact refinement of revision 4 of the architecture, which decides
      CODED selections on exact correlation values at nominated lags, was
      modelled in the lane model (Lane Model Notes, section 6). With every
      nominated lag refined it removes every tie miss of the MULTI_EVENT
      study cases, which reach 100 % (``make coded-study``). It is not
      built, because the candidate table rule must change first. The next
      design step must choose between deciding the lags beyond the table on
      their streaming values with C = 16 and dropping them with C = 32, and
      must keep templates longer than 64 samples within the cycle budget.
K9    The feedback delays of 32 and 64 samples of the transforms are still
      flops in the release RTL (commit cac5787, Transforms Datasheet,
      section 6). At 36 and 42 bits a sample they hold 1,152 to 2,688
      bits, below the RAM wrapper's 4,096-bit macro limit, and a RAM stage
      would add two cycles of latency each. Moving them needs a smaller macro rule in the
      wrapper and is not done. The bit counts follow from the sample
      widths, and no make target reports the area of these delays alone.
K10   The check run on two cores is close to its limit. On a fresh clone
      of commit 1669afe ``.ci/run`` under ``taskset -c 0,1`` took 96
      minutes (5,766 s in ``make check``) against the 100 allowed and
      ended with 345 passed, 0 failed, with another check run on the
      other six cores for its first 33 minutes. The same check
      took 82 minutes on commit f7fdbb3, with the other cores busy with
      layout runs. The top-level cases take most of it (5,757 s in the
      test step). On six cores (``taskset -c 2-7``) ``.ci/run`` on commit
      b6968cd took 35.5 minutes beside the two-core run, and on eight
      idle cores 22.5 minutes on commit ac1429a, against the aim of half
      an hour.
K13   The gate-level frames test passes only with random start values.
      On the netlist of commit 4517482 (``make synth``, 839,777 cells) the
      frames test of ``make gls`` started from X stops at cycle 2,494
      because ``m_axi_awvalid`` is unknown. The unknown value starts in the
      sorted-segment registers ``pil_sorted`` of ``mdt_pil_bg``, which have
      no reset. The RTL takes a slot at or above the kept count as larger
      whatever it holds, but the mapped logic merges that test into the
      comparator, so the cell models give an unknown write select. A
      three-valued evaluation of that cone on the simulated values gave
      the RTL's decision with each of 200 random fills of the unwritten
      slot. The value then runs through the background median into the
      threshold table of ``mdt_pk`` and out at the first channel end where
      only the threshold decides a candidate. ``make gls`` therefore starts
      the 82,926 flip-flops without reset and every SRAM word of the frames
      test from random values, as the RTL run does, and then passes with
      every record bit-exact (Gate-Level Simulation, section 3.1), on
      that netlist and on the netlist of commit 6125930. Seeds 1 and 2
      of these start values have run on the netlist of commit 6125930
      and seed 1 on the earlier one, and the reset test still starts
      from X. The frames test has not been run from X on the netlist of commit
      6125930.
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
- The plan engine of the transforms compares 76-bit bounds (about 7,000
  cells per transform pair). ``mdt_xsp`` reads a job's completed product
  shift in the first cycle it is available, so a pipeline stage added
  there breaks the hand-over.
- A TDC whose lone last-of-shot comes more than 1,024 cycles late on two
  shots in a row gets the second one taken as owed for the following shot,
  which then closes early. A last-of-shot in the fire cycle that is not
  owed counts for the new shot in ``mdt_seq`` but leaves the shot open in
  ``mdt_tdc``. The TDC contract excludes it.
- With AUTO clear, a change of a CFG_SCALE_FWD bit of a stage that is
  unused at the frame's N queues a template job that changes no result.
- The frame reference model takes the accepted count from the events it
  sends, so its scaling bounds are exact only in frames without FIFO drops.
- The lane model has no NumPy cross-check. Its float64 references are
  real-valued SystemVerilog in the lane-model bench (Lane Model Notes,
  section 5).
- ``lmodel.lowcount`` judges only the range of an echo that is reported at
  float SNR 10 or more and does not require the echo to be found. In the
  run of ``make test-lmodel`` at commit fc947cd it judged 7 echoes, and
  with the seven-pulse code the 50-photon echo was found in 6 of 12
  MULTI_EVENT channels and in none of the 12 FIRST_PHOTON channels.
- Hold is not met with ideal clocks before placement (``make sta`` on
  commits cac5787, 4517482 and 6125930: worst -0.981 ns at the slow corner
  and -0.524 ns at the fast corner, at SRAM data-in pins). It is left to
  the repair after clock-tree synthesis. For the same reason removal at the
  reset pins is below 0 ns at the fast corner (-0.083 ns worst on commit
  6125930, at the 18 unit reset stages and at every pin behind them), which
  is left to the layout runs, and the wires from the synchronizer to the
  unit reset stages in ``mdt_top`` are in no layout run (Synthesis and
  Timing, sections 3.3 and 3.7).
- The block's flops keep their random initial values up to the first rising
  edge in reset when the reset synchronizer's output starts low, so no check
  of the top-level testbench looks at that edge. Its TDC contract checker
  ignores fires while the block is in reset (``rst_n`` low and the first two
  edges after it rises), and the reset assertions of ``mdt_apb_chk``,
  ``mdt_reg_chk`` and ``mdt_wr_chk`` and the masked-write check of
  ``mdt_ram_chk`` keep the previous edge's reset in a flag that starts at 0
  instead of using ``$past``, whose register starts from a random value.
  With these changes the top-level cases passed with seeds 3 to 10 (commit
  fc552d5) except the listed known failures. CI runs seeds 1 and 2.
- The ring check of RING_BASE and RING_SIZE takes ``wr_busy`` from the
  cycle before the access phase, so a write whose access cycle is the
  writer's first busy cycle is taken (Interface Specification, section
  10.2). This is safe in ``mdt_top`` only while the writer turns busy in a
  cycle in which ``sch_busy`` is high. The assertion
  ``a_wr_busy_under_sch`` of the bound checker ``mdt_top_chk`` checks this
  in every top-level case, and ``top.ring_write_frame_end`` writes the ring
  registers back to back around frame ends, but no proof covers it, so it
  holds for the simulated stimulus only. The case judges a write from the
  STATUS reads before and after it, so a write made while the block turns
  idle may go either way and is counted, not judged (two such writes in
  each of the runs with seeds 1 and 2, all refused).
- A channel summary that reaches ``mdt_pk`` only after its channel has
  released its threshold bank leaves the bank marked ready. Every later
  channel on that bank reads another channel's thresholds and channel
  terms, and once a summary queue overflows the channels of both banks do,
  until reset (Peak Detection Datasheet, section 7). Only the bound
  checker reports it, and no status bit shows it. The lane sends every
  summary at least 192 cycles ahead of its channel's first sample, against
  the 120 cycles the unit needs.
- A job start that reaches the plan engine of a transform while the engine
  is busy is dropped without a flag. The job then uses the forward mask,
  late and rest entries that its tag held eight jobs earlier and gives no
  gain pulse, which shifts every later gain in ``mdt_pk`` by one job. The
  longest engine run is 186 cycles, with every operand at the full width
  of its port, and ``mdt_sch`` issues no job shorter than 256 samples.
  Only the simulation checks ``a_start_idle`` and ``a_bounded`` of the
  transform checker guard it.
- The equivalence proof of the waived mutant M16 compares the unit with
  its mutated copy from the 17th cycle after reset. Before that cycle the
  stages without a reset hold random values, and the waiver rests on the
  lane using samples only when they are valid (Verification Plan, section
  8.5.2).
- A ring that holds fewer records than one lane delivers in a burst drops
  records however fast firmware reads, because a record that reaches the
  head of the record FIFO while the ring is full is dropped and not held
  (Interface Specification, section 8). In ``top.ring_min`` (RING_SIZE 2,
  two channels, RING_HEAD read every 30 cycles) one record of each frame
  reached the ring and every frame record was dropped, so no FRAME_DONE was
  raised. This is the specified behaviour, and the specification gives no
  smallest ring that keeps every record.
- The wraps of the 16-bit shot ID and frame number and the saturation of the
  STAT_* counters at 2^32 - 1 and of CH_RATE, CH_OOG and the frame record's
  drops, stall and saturated fields at 65,535 are run at the top level only
  from a start value that the testbench forces into the counter register
  (``top.shot_id_wrap``, ``top.frame_wrap``, ``top.stat_saturate``,
  ``top.count_saturate``, Verification Plan, section 6). A case cannot count
  65,536 fires (about 43 minutes of simulation at the shortest period),
  65,536 frames or 2^32 events. The count up to the start value is not
  simulated, so a fault that shows only on the way to it is not caught. The
  saturated field cannot pass 32,768 in the shipped build (16 channels of
  2,048 bins), so its limit is reached only in this way. PPROT is random on every access of the top-level
  cases, but the gate-level testbench drives it at 2 on every access.
- The laser model checks every fire against one period that the testbench
  sets, across STOP and RUN. While a settings change is pending the
  testbench sets the smaller of the old and the new CFG_PERIOD, so the
  first shot of a frame with the larger period is checked only against the
  smaller one. The spacing check starts anew at reset, and the last-of-shot
  check skips the first fire after each RUN of the testbench (Verification
  Plan, section 2.1). Most cases write RUN once after reset, so the
  spacing across a RUN is checked only in the cases that write RUN again
  after a STOP. With seed 1 on commit 8757512 (the runner of ``make
  run-top.<case>``, two cases at a time) 35 of the 68 top-level cases ran
  before the time set for the run was up. 34 passed, and
  ``top.dark_tail_512`` failed with exactly its listed figures. The
  first fire after a RUN came exactly CFG_PERIOD (4,000 cycles) after the
  previous fire in ``top.stop_run_period``, and 5,528 to 21,176 cycles
  after it in ``regs_back_to_back``, ``ring_write_frame_end`` and
  ``coded_stop_2048``. The other 33 cases, ``long_random`` among them, have
  not run with these models.
- The cases of the concurrent-request tables (Interface Specification,
  section 12) find the edge of an internal event from the ports, on the
  read timing of section 10.4. The ring-full check of a record and the
  order of two lanes' records in one cycle are not seen at the ports and
  are not forced. For a setting or CFG_LOCK write, ``top.meet_prepare_next``
  checks that the switch lies between X + 1 and F - 6 of a frame, and the
  edge W <= X is not probed on its own. The cancelled-frame rows
  for a template job withdrawn or already started, NO_TPL, the discarded
  snapshot under CFG_LOCK and the dither LFSR have top-level cases
  (``top.ports_tpl_withdrawn``, ``top.ports_tpl_started``,
  ``top.ports_no_tpl``, ``top.ports_lock_discard``, ``top.ports_lfsr``).
  The LFSR is seen not to advance for a cancelled frame only when the RUN
  comes while the previous frame is still acquiring, because a RUN from
  idle reloads the seed. Several TDC events lost on one edge have no
  top-level case.
- STAT_STALL counts a held frame when its hold begins. A held frame that a
  STOP cancels has therefore counted on an edge that is not seen at the
  ports, and its held cycles are in no frame record.
  ``top.ports_stall_cancel`` places the STOP 16 edges either side of the
  hold start found by a scout run, so the count is checked on each side
  but not on its exact edge.
- Which TDC events are lost beyond the specified rates depends on the
  lanes' load, so the same stimulus loses events in some frames and not in
  others. ``top.ports_clr_steady`` therefore counts the events sent from
  its stimulus and the lost ones from CH_RATE and the frame records.
- A known failure passes only with the exact failure lines of its row, so
  a bench or model change that moves a listed figure, better or worse,
  makes the case fail until its row is updated.
- The top-level cases last ran with seeds 3 to 10 of the random initial
  state on commit fc552d5 (Verification Plan, section 6.1). Later RTL has
  run them with seeds 1 and 2 only, apart from the CODED top-level cases,
  which ran with seeds 3 to 7 on commit ff43497.
- Ten CODED top-level cases make no float comparison of their ranges
  (``coded_short``, ``saturate_coded``, the four ``coded_mask_*`` cases,
  ``coded_mixed_2048``, ``coded_switch_512``, ``coded_first_used_512`` and
  ``coded_stop_2048``). They check their records bit-exact against the
  frame reference model, and the 99 % range target is measured only in
  ``coded_2048``, ``coded_512`` and the ``coded_auto_*`` and
  ``coded_zs_*`` cases.
- The check run of ``.ci/run`` runs seed 1 of every case and seed 2 of the
  CODED top-level cases only. Seed 2 of the other cases runs in ``make
  check-seeds``, outside CI, so a fault that only the random initial state
  of seed 2 shows in those cases is not found by CI.
- The test runner ends a case after 1,200 s of wall time. On a heavily
  loaded machine the longest instrumented top-level cases (about 180 s of
  CPU time) can reach it, and they then fail.
