==============================
Meerschaum-DTOF Design Review
==============================

1 Findings
==========

Each finding below is a case that an earlier form of the specification
handled wrongly: requests meeting on one state, full queues, errors and
resets in mid-operation, and the latency and accuracy budgets. The fix
column gives the rule that the specification now states. The last column
names the unit (``bench.case``) and top-level (``top.case``) tests that
cover the finding. ``make test`` runs all of them, and the known-issues
list names those that fail.

The following table lists the first set of findings.

===== ============================================= ============ =========================================== =============================================================================
Id    Failing case                                  Severity     Fix                                         Test or run
===== ============================================= ============ =========================================== =============================================================================
DR-1  A frame starts between the writes of a        data         Snapshot per frame. CFG_LOCK makes a        ``sch.lock``, ``top.mode_switch``
      multi-register change and runs with half-old  corruption   preparation reuse the previous snapshot
      and half-new settings
DR-2  A template job started by LOAD_TPL delays a   missed       Template jobs attach to a CODED frame at    ``sch.tpl_rules``, ``top.coded_short``, ``top.coded_mask_512_multi``,
      running frame past the latency bound, or runs target, data its preparation and are always a full       ``top.coded_mask_2048_multi`` (the three top-level cases hold every
      through transforms held as delays in PULSE    corruption   transform at that frame's N                 frame, the first with its template job, to the latency bound)
      mode and stores a time-domain template
DR-3  A re-transform reads the template buffer      data         Two template buffers. TPL_DATA writes the   ``reg.tpl``, ``sch.tpl_rules``, ``top.no_template``
      while firmware rewrites it, or transforms     corruption   staging one and LOAD_TPL swaps them and
      undefined data after reset                                 sets a valid bit that reset clears
DR-4  Every bin after the Coates denominator        data         Clamp only the bin where D - h reaches      ``pil.clamp``, ``pil.dead``, ``pk.dead``, ``top.pileup``
      reaches zero is clamped to full scale, which  corruption   zero with h > 0. Later bins are dead, left
      inflates the background and makes a phantom                out of the background, and no maximum
      echo                                                       touching them is reported
DR-5  Circular correlation folds a return at bin 0  data         No CODED maximum is reported above lag      ``pk.coded_lag``, ``pk.coded_plateau``, ``top.coded_mixed_2048``
      into lags near N, a false far point           corruption   N - L                                       (channel 0 with every event on bin 0)
DR-6  A latency hold on the last shot counts its    missed       Admission rule at the frame's first shot:   ``sch.backlog``, ``seq.admit``, ``top.dark_last_2048``, ``top.dark_last_512``
      own waiting time when that shot is dark       target       backlog at most (CFG_SHOTS - 1) x
                                                                 CFG_PERIOD
DR-7  Frame end waits for a last-of-shot that may   missed       A channel's shot closes at the gate end     ``tdc.gate_close``, ``top.foreign_late_2048``, ``top.foreign_late_512``
      come at the end of the 16-bit TDC range       target       plus CFG_TDC_LAT for the histogram
DR-8  Coates through 1 - h/D loses about 12 LSB at  missed       Form D - h exactly, then y = h/(D - h) and  ``pil.dr8``, ``pil.sweep``
      D - h = 1                                     target       c = S ln(1 + y)
DR-9  The template spectrum RAM gets the last       data         Two bins per word with alternating access   ``sdf.bitexact`` with the RAM access assertion, ``top.coded_2048``
      template write and the first data read in     corruption   or a two-port RAM, with an assertion        (known issue K8)
      adjacent cycles
DR-10 The flush of 2(N - 1) leaves the FIR          hang,        Flush of 2(N - 1) + 16 samples              ``fir.flush``, ``sch.stop_mid``, ``top.stop``
      look-ahead of the last PULSE channel in the   missed
      lane, so the frame record never comes after   target
      STOP
DR-11 A mean of the smallest segments is inflated   missed       Lower median of the segment sums without    ``pil.bg`` (median against the model with returns over 0 to 7
      by wide coded returns and hides a third echo  target       dead bins                                   of 16 segments); no case runs two coded returns with a third
                                                                                                             echo at SNR 10
===== ============================================= ============ =========================================== =============================================================================

2 Further Findings
==================

The following table lists six more cases of the same kind.

===== ============================================= ============ =========================================== =============================================
Id    Failing case                                  Severity     Fix                                         Test or run
===== ============================================= ============ =========================================== =============================================
R2-1  After Coates correction late bins carry a     data         The noise term of the threshold is scaled   ``pk.formula``, ``pil.bg`` (segment D values)
      variance about S/D times the counts, so one   corruption   by sqrt(S / D_s) of the segment under the
      ambient photon late in a 400-shot first-                   filter window, and no maximum whose window
      PHOTON histogram passes the threshold                      covers the clamped bin is reported
R2-2  The default forward schedule, chosen for      missed       Every job gets its own halving plan from    ``sdf.lowcount``, ``lmodel.lowcount``
      full-scale histograms, reduces a 400-shot     target       bounds known before its first sample
      histogram to a few LSBs                                    (revision 2, RV-1 below)
R2-3  A short CODED frame waits at admission for    hang         The template job is queued at preparation,  ``sch.short_coded``, ``top.coded_short``
      its own template job, which only starts at                 not at admission, and counts in the
      admission                                                  backlog until fed
R2-4  A changed forward schedule reuses a template  data         A template job is also attached when the    ``sch.tpl_rules``
      spectrum made with the old gain, so the       corruption   forward schedule differs from the one of
      threshold is off by a power of two                         the stored spectrum
R2-5  With every segment holding a dead bin the     data         No threshold is defined. The channel        ``pil.nobg``, ``pk.nobg``
      background is undefined and single photons    corruption   reports one no-echo record with the CLAMP
      pass a zero threshold                                      and NOBG flags
R2-6  A completely full ring looks empty to         hang         Equal pointers mean empty and the ring is   ``wr.ring_full``, ``top.ring_full``
      firmware, which then never frees it                        full at RING_SIZE - 1 records, counting
                                                                 writes in flight
===== ============================================= ============ =========================================== =============================================

3 Findings of Revision 2
========================

The specification was revised for a per-job transform schedule, a
detection floor and a new separation rule, because the first build missed
the SQNR target at 2,048 points, kept little precision at realistic counts
under one fixed forward schedule and reported single ambient photons at
very low background. The figures of the failing cases below (53.5 dB and
17 dB) describe the earlier rules, and no test or make target of the
repository prints them. The tests of the last column check the revised
rules.

The following table lists the findings of the revision.

===== ============================================= ============ =========================================== ==============================================================
Id    Failing case                                  Severity     Fix                                         Test or run
===== ============================================= ============ =========================================== ==============================================================
RV-1  At 2,048 points with a 4-sample template, a   data         Each inverse transform gets its own         ``sdf.edge``, ``sdf.sqnr``, ``lmodel.sqnr``, ``lvm.mixed``,
      channel with every event on bin 0 needs at    corruption,  schedule from the output bound              ``top.coded_mixed_2048``
      least 7 inverse halvings, and a full-scale    missed       min(S max abs(t), M sum abs(t)); the
      random channel of the same frame falls to     target       inverse mask applies only with AUTO clear
      53.5 dB with 7, so no frame inverse mask
      serves both
RV-2  A 32-chip code written as 0/1 values can      missed       The template job shifts the template up     ``sdf.tpl_range``, ``lmodel.sqnr``, ``top.coded_auto_512_first``
      only be halved, so its spectrum keeps about   target       to the stage limit and stores the spectrum  (known issue K8)
      4 bits and the SQNR falls to 17 dB                         with its exponent
RV-3  The distance rule of find_peaks in a chain    data         A maximum is removed by any larger one      ``pk.chains``, ``pk.random_sep``, ``lmodel.peak_rules``
      of rising maxima depends on the parity of     corruption,  within CFG_PK_SEP, whether or not that one
      the chain, so a bounded candidate window      missed       survives, and of two equal ones the later
      cannot reproduce it, and resolving it costs   target       is removed; the float model applies the
      up to 1,024 cycles past the latency bound                  same rule
RV-4  A CODED frame with AUTO set makes the         data         The stored spectrum records N, AUTO and     ``sdf.auto_toggle``, ``lvm.auto``, ``top.coded_switch_512``
      spectrum, AUTO is then cleared with a         corruption   the forward mask, and any difference in a
      10-halving mask, and the next CODED frame at               CODED frame's snapshot queues a template
      the same N gets no template job and mixes                  job
      gains by 2^5
RV-5  FIRST_PHOTON with every armed shot used       data         The bound uses max(D_last, 1), rounds the   ``sdf.bound_edge``, ``top.coded_first_used_512``
      divides by zero in ln(D_first / D_last), and  corruption   logarithm up and adds 2 LSB per bin
      the rounding of the pile-up correction (2
      LSB a bin) can lift the sum above a bound
      just under 2^17
===== ============================================= ============ =========================================== ==============================================================

The top-level cases compare every record bit-exactly with the reference
model and, for RV-1, RV-2 and RV-5, also require that no record carries the
ASAT flag. A full-scale random histogram (every bin near 4,095) cannot be
built through the TDC ports within a frame, so at the top level RV-1 uses
random channels at the TDC rate limit next to a saturated bin-0 channel, and
the full-scale case is left to the transform and lane model cases.

4 Changes Found by Measurement and Test
=======================================

Four rules were changed after the design was built, each because a
measurement or a test case showed a fault. The following table
lists them.

===== ============================================= ============ =========================================== ==============================================================
Id    Failing case                                  Severity     Fix                                         Test or run
===== ============================================= ============ =========================================== ==============================================================
C-1   With worst-case bounds alone, a template of   missed       The product is bounded by the peak of the   ``sdf.sqnr``, ``sdf.edge``, ``lmodel.sqnr``
      both signs leaves the product and the         target       stored template spectrum, and the inverse
      correlation far below their bounds, and the                transform keeps three fraction bits
      SQNR at 2,048 points falls to 36.5 dB
C-2   The exact separation rule needs every         missed       CFG_PK_SEP is limited to 1 to 63 bins and   ``pk.chains``, ``pk.random_sep``, ``reg.limits``,
      candidate of the last CFG_PK_SEP - 1 lags,    target       a ring of 32 candidates is compared in      ``top.regs_limits``
      not one pending maximum (SEP 4, maxima 10,                 parallel
      13, 16 of heights 9, 8, 7)
C-3   With a unipolar code of equal chips, nearer   data         The four largest surviving maxima are       ``pk.largest``, ``pk.tie_small``, ``lvm.select``,
      sidelobe maxima fill the four echo slots and  corruption   reported, in range order                    ``top.coded_auto_1024_graded``; the residual miss is known
      the main return is not reported                                                                        issue K8
C-4   Back-to-back events of one channel on         spec         The specification gives the drain rate of   ``top.tdc_distinct_rate``, ``top.rate_burst``
      distinct 2-bin words lose events, while       error        single-port banks (one distinct word every
      the specification promised one event per                   two cycles). The required rate of one event
      cycle (446 of 5,120 lost)                                  per 4 cycles with bursts of 4 is unchanged
===== ============================================= ============ =========================================== ==============================================================

5 Code and Layout Findings
==========================

The following table lists faults of the RTL, the testbench and the
constraints found after every unit ran at the top level, two of them by the
first layout runs and CR-8 to CR-19 by a line-by-line reading of the RTL and
the testbench against the specification. Each is tied to the test or run
that shows it.

===== ============================================= ============ =========================================== ==============================================================
Id    Failing case                                  Severity     Fix                                         Test or run
===== ============================================= ============ =========================================== ==============================================================
CR-1  The ASAT flag of a NOTPL record had no rule,  spec gap     ASAT is 0 in every NOTPL record (Interface  ``pk.notpl_asat`` (ASAT driven on NOTPL channels),
      and a flag formed from template spectrum RAM               Specification, section 7); the peak unit    ``top.no_template`` with ASAT compared, assertions
      that reset leaves undefined would have                     masks it and its checker asserts it         ``a_rec_notpl_asat`` and ``a_rec_none_fields``
      reached the record
CR-2  A build with MAX_BINS 512 accepted CFG_BINS   data         CFG_BINS above MAX_BINS gets PSLVERR and    ``reg512.bins_max``, ``reg512.reset_values``
      2,048 and ran frames larger than its          corruption   changes nothing, and CFG_BINS resets to
      transforms                                                 MAX_BINS
CR-3  A lint waiver of UNUSEDSIGNAL for the whole   review       The unread flag bit was removed with the    ``make lint``
      of ``mdt_fir`` hid any new unused signal                   waiver
CR-4  ``mdt_pil`` carried the 40-bit job            area         A 1-bit slot index selects one of two job   ``pil.*``, ``make formal-pil``, the slot assertions of
      information through its 16-cycle side                      entries written at a job's first sample     ``mdt_pil_chk``, ``top.pileup``, ``top.pulse_first_512``
      pipeline (640 flops a lane)
CR-5  The top-level cases had run with seeds 3 to   coverage     Every top-level case runs with seeds 3 to   ``make test-top SEEDS="3 4 5 6 7 8 9 10"`` on commit fc552d5
      6 of the random initial state only once                    10 once before a release; CI keeps seeds    (Verification Plan, section 6.1); not yet run on the release
                                                                 1 and 2                                     RTL (Known Issues, section 2)
CR-6  The layout of ``mdt_reg`` missed setup on the timing       Unit inputs driven straight from a          ``make pnr`` of ``mdt_reg`` (fourth run, commit cac5787, met), ``make sta`` of the whole top
      path from the busy inputs to ``pslverr``,                  flip-flop of another unit get an input      (Layout document, sections 3 and 6)
      because every unit input had the 5 ns budget               budget of their own class, and the
      of a block port                                            writer's decoded busy flag is registered
CR-7  Global routing of ``mdt_wr`` overflowed in    layout       Test inputs (and in the two-port wrapper    ``make pnr`` of ``mdt_wr`` (fourth run routed without overflow or DRC violation, timing missed), ``make ram-check``
      the channels in front of the SRAM pin edges,               the masks and the unused port-B inputs)     (Layout document, section 4)
      on one tie net per constant macro pin                      are driven by one register per pin group
CR-8  A write with PSTRB = 0 to RING_BASE or        spec         A write with no byte strobe is no write, on ``reg.strb_zero``
      RING_SIZE cleared RING_TAIL and RING_HEAD     mismatch     every writable register
      while idle and got PSLVERR while running
CR-9  A RING_HEAD read right after an accepted ring spec         RING_HEAD reads 0 in the cycle of the clear ``reg.back_to_back``, ``top.regs_back_to_back``
      write returned the old head, and              mismatch     pulse, and RUNNING shows the state after
      STATUS.RUNNING lagged an accepted RUN or STOP              the next edge
      by one transfer
CR-10 TPL_DATA accepted a sign-extended sample that spec gap     The specification allows a zero- or sign-   ``reg.tpl_sign``, ``reg.legal``
      the specification called illegal                           extended 16-bit sample (Interface
                                                                 Specification, section 10)
CR-11 The specification gave the record FIFO as 65  spec gap     Interface Specification, section 8, gives   none: specification only, no test measures the depth
      records, while the writer holds 128 and a                  the depths and the drop rule of the RTL
      4-record queue per lane
CR-12 The CODED lag limit used N - L, which wraps   data         The limit is tested as k + L <= N           ``pk.long_len``
      when L is above N, so every lag passed        corruption
                                                    (latent, L
                                                    <= N in the
                                                    lane)
CR-13 The scheduler's feeder indexed the counts as  robustness   Counts are indexed by buffer times NC plus  ``make elab``, ``sch.*``; the stops were shown by probes
      if there were 16 channels, and lane dealing   (other       channel; other lane or channel counts stop  outside the suite
      needs a power-of-two lane count               parameters)  elaboration
CR-14 A RAM shape deeper than the largest macro     robustness   Such a shape stops elaboration in both      ``make ram-check`` for the shipped shapes; the stop was shown
      dropped address bits in the macro build       (other       builds                                      by a probe outside the suite
                                                    parameters)
CR-15 A twiddle table width that was not generated  robustness   The generator writes a branch that stops    the generator reproduces the committed table
      gave zeros after synthesis                    (other       elaboration
                                                    parameters)
CR-16 The known-failure list accepted any failure   testbench    A listed case is a known failure only with  ``dv/tests/run_tests_test.py`` (part of ``make check``)
      of a listed case, even a missing bench binary              the failure lines of its row and no other
                                                                 failure
CR-17 A mutant counted as killed without a run of   testbench    Each unit runs its cases on an unmutated    ``make mutants`` (Verification Plan, section 8.5)
      the unmutated unit                                         copy first, and a kill needs a case that
                                                                 passed there
CR-18 CODED latency was never enforced, the fire    testbench    CODED latency cases with a quiet memory,    ``make top-latency``, ``top.coded_short``,
      count rounded down, irq low was never checked              exact fire count, irq low after clearing,   ``top.coded_mask_2048_multi``, ``make test-sdf``
      and a transforms replay of no sample passed                replay fails on no sample
CR-19 The unit benches drew their stimulus from the testbench    Each case is seeded from a hash of its name ``make test-fir``, ``test-pil``, ``test-reg``, ``test-wr``,
      length of the case name, so cases of equal                 and the simulator seed; this found a fir    ``SEEDS="1 2"``
      name length had equal stimulus and the seed                bench tap draw above the 12-bit range,
      changed nothing                                            which was fixed
CR-20 Checks that could not fail: the writer bench  testbench    Each phase of the writer bench needs        ``wr.wrap4k``, ``wr.random``, ``hst.sizes``, ``hst512.*``,
      with no written record, the histogram bench's              written records, hst counts what the unit   ``pil.reset``, ``make antecedents`` on commit cc60fb4
      nonzero-bin count from its own model,                      read, pil.reset fails on output during      (Verification Plan, section 8.6)
      ``pil.reset`` checking its own queue, and the              reset, the range checks exist only for
      RAM range assertions on power-of-two depths                other depths; a ``hst512`` bench elaborates
                                                                 the size checks of ``mdt_hst_chk``
CR-21 The top-level APB driver never issued         testbench    A back-to-back mode of the APB driver and   ``top.regs_back_to_back``, ``top.ring_write_frame_end``,
      back-to-back transfers, and no check tied the              the bound checker ``mdt_top_chk``           ``dvself.apb``
      writer's busy flag to the scheduler's                      (``a_wr_busy_under_sch``,
                                                                 ``a_ring_write_idle``)
CR-22 Register offsets and reset values at the top  testbench    Cases with values typed in from the         ``top.regs_spec``, ``top.irq_causes``, ``top.axi_decerr``,
      level came from the header that the RTL                    Interface Specification and cases for       ``top.axi_exokay``, ``top.ring_base_4k``,
      reads, and several interface rules had no                  interrupt causes, AXI error codes, the      ``top.stop_run_period``, ``top.chen_silent``,
      top-level case                                             4 KB boundary, STOP and RUN spacing,        ``top.axi_stall_long``, ``top.tpl_signext``,
                                                                 silent disabled channels, long stalls,      ``top.ring_min``, ``top.tdc_lost_last``
                                                                 the smallest ring and a lost last-of-shot
CR-23 ``make sta`` did not time the synchronized    timing       Recovery and removal from the reset         ``make sta``, ``make sta-selftest`` (part of ``make
      reset, matched SRAM test-input waivers by pin              synchronizer on an ideal reset net,         check``), Synthesis and Timing, section 3
      name alone, and traced no bus of a flop-input              waivers by lib cell and pin, every bit of
      class                                                      a flop input traced through buffers and
                                                                 inverters
CR-24 The inputs of ``mdt_wr`` from flip-flops of   layout       A flop-input class with a 3.2 ns maximum    ``make sta`` (every class bit traced), ``make pnr`` of the
      other units had the 0 ns minimum and 5 ns                  and 0.3 ns minimum, and a larger hold       RAM stages with the margin (met); the run of
      maximum of a block port, which stacked hold                margin for units with SRAM data inputs      ``mdt_wr`` has not finished (known issue K6)
      buffers on setup paths
CR-25 A CODED frame with one enabled channel fed    data         The feeder of an empty lane flushes the     ``sch.tpl_one_channel``, ``a_tpl_followed`` of
      its template job to both lanes, and the empty              template job fed to it, and the lane        ``mdt_sch_chk``, ``top.tpl_one_channel_a`` and
      lane had no flush behind it, so lane 1 stored              amount of such a frame is that flush        ``top.tpl_one_channel_b`` (fail before the fix)
      a template spectrum formed with the next
      job's settings
CR-26 The reset of every unit came from the         layout       Each unit has a local reset stage that      make pnr of mdt_tdc, mdt_hst and mdt_wr (Layout, section 6),
      synchronizer and reached every flop of the                 asserts with the synchronized reset,        top.reset_port_* and top.reset_* cases, unit benches with the
      unit, so mdt_tdc and mdt_hst missed recovery               releases on the next edge and drives the    release one edge later
      by 0.143 ns and 1.051 ns                                   unit's own flops
CR-27 hst_drained was combinational from the FIFO   layout       The drain status is a register. The last    make pnr of mdt_hst, the hst cases, a_start_drained of
      heads, so the unit's layout had a path from                event of a frame enters its FIFO three      mdt_hst_chk, every top-level case
      tdc_hst_data to hst_drained with 2.25 ns left              cycles before the scheduler sees the frame
      by the port budgets (-2.03 ns after the clock              closed, so the delay never shows a drained
      tree of its third run)                                     tag with an event left
CR-28 A RUN written during the reset sweep left one status       A RUN taken in the sweep is held in mdt_reg top.reset_port_apb (failed before the fix)
      read of STATUS after the sweep with neither                and shown as RUNNING until the scheduler
      SWEEP nor RUNNING set                                      runs
===== ============================================= ============ =========================================== ==============================================================

6 Findings of Revision 3
========================

The specification was revised because CODED ranging at the top level
missed the 99 % target on selections between equal or nearly equal
heights, a counter increment could be lost against CLR_STAT, and a STOP
could let a prepared frame run or not depending on its preparation time. A
first draft used a selection tolerance, a clear rule stated inside the
block and a STOP window against the preparation, and was reviewed against
the requirements.

The following table lists the findings of the revision.

===== ============================================= ============ =========================================== ==============================================================
Id    Failing case                                  Severity     Fix                                         Test or run
===== ============================================= ============ =========================================== ==============================================================
R3-1  0/1 code at 2,048 bins in MULTI_EVENT, g =    missed       Grid rounding to Q = 2^(g + 4 + z) was      ``make chain-bound`` (worst bound and Q_min per size against
      -1: exact heights are multiples of 8 LSB, so  target       worked out and is not built: a step fixed   the stated table), the float check of the seven cases (``make
      a tolerance or quantum of 8 puts every tie or              per size is 2^19, above the sample range,   run-top.<case>``)
      one-count difference on its boundary, and the              and in every miss of the seven MULTI_EVENT
      chain's error bound varies seven-fold between              cases of known issue K8 the channel's own
      channels                                                   bound is above Q / 2 (Transforms datasheet,
                                                                 section 7.2). The ties stay listed (K8)
R3-2  SEP 8, candidates at lags 300, 302 and 304    missed       No margin. The total order (larger height   ``pk.chain3``, ``pk.chains``, ``pk.random_sep``
      with heights 1,000, 1,006 and 1,012 and a     target       first, then the nearer lag) decides, as
      margin of 8: each removes the next and                     before
      nothing survives
R3-3  Float c[500] = c[501] = 1,600, hardware 1,602 missed       Plateau rule unchanged (the last sample of  ``pk.plateau_sep``, ``pk.coded_plateau``
      and 1,599: the candidate moves from lag 501   target       a flat top). Without a grid the hardware's
      to 500, and a sidelobe at 497 falls inside                 choice stays with the chain's rounding (K8)
      the separation in hardware only
R3-4  SLVERR counted one edge after a CLR_STAT: the statistics   CLR_STAT copies every STAT_* counter into   ``top.ports_clr_drop``, ``top.ports_clr_steady``,
      count was lost, and a read followed by a      corrupted    its SNAP_* register on the edge it clears   ``top.ports_clr_frames``, ``top.ports_clr_tmo``,
      CLR_STAT ten cycles later lost the drops in                it, the increment in flight included, and   ``top.ports_clr_stall``, ``top.ports_clr_sat``,
      between                                                    each counter's boundary against the         ``top.ports_clr_rdrop``, ``top.meet_response``,
                                                                 CLR_STAT access phase is given in port      ``reg.stat``, ``a_clear_keeps_increment`` of ``mdt_reg_chk``
                                                                 edges (Interface Specification, section
                                                                 10.4)
R3-5  With 16 events queued, or with the buffer     extra frame  A STOP seen on edge A cancels every frame   ``top.ports_stop_empty``, ``top.ports_stop_full``,
      still being processed, the next preparation                whose first fire strobe is not seen by edge ``top.ports_stop_busy``, ``top.ports_stall_cancel``,
      moves by tens to thousands of cycles, so a                 A + 1, and what a cancelled frame leaves at ``top.ports_tpl_withdrawn``, ``top.ports_tpl_started``,
      STOP at a fixed offset stops the frame in one              the ports is stated item by item            ``top.ports_lock_discard``, ``top.ports_lfsr``,
      case and not in the other                                  (Interface Specification, section 6.3)      ``top.meet_prepare_first``, ``top.meet_prepare_next``,
                                                                                                             ``sch.random``, ``make formal-sch``
===== ============================================= ============ =========================================== ==============================================================


7 Findings of Revision 4
========================

Revision 4 moves CODED selection to exact correlation values at nominated
lags. A first draft refined only the decisions that the streaming pass
left open, held the threshold bank until the refined records left and
stored 16-bit corrected values, and was reviewed against the
requirements. The refinement is not built, and its constants were studied
with the lane model first (Lane Model Notes, section 6).

The following table lists the findings of the revision.

===== ============================================= ============ =========================================== ==============================================================
Id    Failing case                                  Severity     Fix                                         Test or run
===== ============================================= ============ =========================================== ==============================================================
R4-1  512 points, CODED, eight channels a lane back data         At the channel end the refinement and       None yet. The RTL is not built, and this scheduling fault of
      to back and a refinement of 360 cycles. The   corrupted    record stages copy what they need from the  the RTL cannot be shown by a model case. It needs back-to-back
      threshold bank of channel c is released only               threshold bank into their own registers,    CODED channels at 256 and 512 points with the longest
      about 48 cycles before channel c + 2 needs                 and the bank and the weight queue are       refinement, every record against the model, and the
      it, and the weight set of channel c + 4                    released on the present schedule. Every     queue-depth assertions
      overflows the two-entry queue, so every later              queue depth carries an assertion
      channel uses another channel's thresholds and
      weights until reset. The overflow starts once
      a refinement passes about N - 160 cycles
R4-2  coded_zs_1024_multi, frame 0, channel 14, SEP missed       The candidate table holds every possible    The RTL is not built. ``lmodel.refine`` covers the rules (a
      4. Exact c[479] = c[480], the chain makes 479 target       maximum, remover and reported echo under    tie inside SEP, a tie for the fourth place, a plateau, a table
      the maximum and 483 survives as the fourth                 the nomination bound, survivors below the   overflow, the bound). In ``make coded-study``
      echo. Refining only 479 and 480 makes 480 the              fourth included, and the rules run again    coded_zs_1024_multi reaches 192 of 192 at every F (Lane Model
      maximum, which would remove 483, but that                  over the whole table on exact values        Notes, section 6.3). The directed and cascade cases wait for
      comparison was never open in the streaming                                                             the RTL
      pass, and the float fourth echo was a fifth
      streaming survivor that was not kept
R4-3  FIRST_PHOTON, 4,000 shots, 5 photons a bin at missed       The history carries F extra fraction bits   The RTL is not built. The F figures of ``make coded-study``
      D of 3,990, 3,985 and 3,980. Float64 gives    target       taken before the final rounding, with F     (Lane Model Notes, section 6.3) give F = 4 with the history
      80.25, 80.35 and 80.45 LSB and the 16-bit                  chosen with the lane model on the           value within 1 LSB, and ``lmodel.refine`` checks the history
      corrected value is 80 for each, so rivals                  FIRST_PHOTON stimulus as the smallest that  values of this case
      with equal raw counts tie exactly in a 16-bit              reaches 99 % in every case
      history while float64 ranks the farther one
      higher. coded_zs_512_first fails on one
===== ============================================= ============ =========================================== ==============================================================
