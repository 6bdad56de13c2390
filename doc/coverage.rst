==============================
Meerschaum-DTOF Code Coverage
==============================

1 Measurement
=============

Coverage is collected by Verilator from every unit and top-level bench. Each
bench is built with line and user coverage (``--coverage-line
--coverage-user``, no toggle coverage) in a folder of its own, every test
case of the suite runs once and writes its own coverage file, and
``verilator_coverage`` merges the files. The report counts the line and
branch points of the files of the shipped file list ``rtl/mdt_top.f`` only,
so testbench, model and checker code is left out. A point in a module with
several instances counts as hit when any instance hits it, and a file tested
by a unit bench and by the top bench is counted once, with the hits of both.

Verilator places a line point on each straight-line block of statements and
a branch point on each arm of an ``if``, ``case`` or conditional operator.
The line figures are therefore counts of blocks, as in the summary of
``verilator_coverage``, not of source lines.

The cover points of the test plan are collected by ``mdt_top_cov``, which is
bound into ``mdt_top``. It observes the top-level ports and the unit ports of
the Microarchitecture document (section 4), and decodes every written record
from the first beat of its AXI4 burst data. A frame's settings are sampled
from the snapshot when its first shot is fired.

2 Running
=========

The following table lists the targets.

========================= ====================================================
Target                    Action
========================= ====================================================
``make coverage``         builds every bench instrumented in
                          ``$(BUILD)/cov``, runs every case, merges and
                          reports
``make coverage-report``  merges and reports the coverage files already in
                          ``COVERAGE_DIR``
========================= ====================================================

``COVERAGE_DIR`` defaults to ``$(BUILD)/cov/dat``. Each case writes
``<bench>.<case>.seed<N>.dat`` there for every seed it runs with, and the merged file is ``merged.dat`` in the
same folder. The report is written by ``scripts/coverage_report.py``.

Both targets fail, with a ``FAIL`` line, when any of the following holds:

- line or branch coverage of the shipped RTL as a whole or of one unit is
  below 90 %,
- a cover point of ``dv/cover/cover_points.txt`` has a count of 0 or is
  missing from the merged file,
- the coverage file of a case is missing, unless the case is a listed known
  failure (a case that stops on its failure writes no file),
- a shipped file has no coverage point and no exclusion, an exclusion
  matches no point, or a line of a coverage file or of the lists cannot be
  parsed.

``make coverage`` also fails when the instrumented test run fails.

3 Results
=========

The following table gives the figures of ``make coverage-report`` after the
instrumented runs of ``make check`` (every case of every bench with seeds 1
and 2), measured on an export of the repository before the last changes to
the scheduler bench and to the top-level cases. A unit passes at 90 % of its
line points and of its branch points. Units and files are those of section
1 of the Microarchitecture document, with the transforms (``mdt_ffw``,
``mdt_xsp``, ``mdt_fiv``, the ``mdt_sdf_*`` files and the twiddle tables) in
one row and the peak detection files with ``mdt_sqrt`` in ``mdt_pk``.

============ ========== ======== ========== ======== ======
Unit         Lines      Line %   Branches   Branch % Result
============ ========== ======== ========== ======== ======
mdt_tdc      44/44      100.0    29/30      96.7     pass
mdt_hst      30/30      100.0    66/66      100.0    pass
mdt_seq      16/16      100.0    40/40      100.0    pass
mdt_sch      100/100    100.0    154/156    98.7     pass
mdt_pil      845/845    100.0    94/94      100.0    pass
mdt_fir      34/34      100.0    82/82      100.0    pass
transforms   545/552    98.7     274/276    99.3     pass
mdt_pk       69/69      100.0    226/226    100.0    pass
mdt_wr       37/38      97.4     70/70      100.0    pass
mdt_reg      57/57      100.0    140/140    100.0    pass
common       9/9        100.0    28/28      100.0    pass
top          -          -        -          -        n/a
total        1786/1794  99.6     1203/1208  99.6     pass
============ ========== ======== ========== ======== ======

The ``top`` row has no points, because ``mdt_top`` and ``mdt_lane`` hold
only instances and continuous assignments (section 4). The listed known
failures stop before writing a coverage file and are skipped.

The top-level bench is built with ``-O0`` when coverage is on, because GCC
needs more than 40 minutes at ``-O1`` for the coverage set-up function of
the top bench (about 35,000 points in one function) and about 2 minutes at
``-O0``. The other benches keep ``-O1``.

Five cover points were not hit by those runs. They are listed in
``dv/cover/known_misses.txt`` with their reason and reported as known misses
(known issue K10), so the report does not fail on them, and a hit of one of
them is reported too. The following table gives them with the stimulus that
reaches them.

============================= ===============================================
Point                         Stimulus that reaches it
============================= ===============================================
c_irq_tdc_drop                a TDC FIFO filled at the top level (events
                              faster than one per cycle of drain on one
                              channel)
c_tpl_job_new_size            a change of N between CODED frames with one
                              committed template
c_apb_err_undefined           an APB access to an undefined offset at the
                              top level
c_apb_err_read_only           a write to a read-only register at the top
                              level
c_apb_err_ring_busy           a RING_BASE or RING_SIZE write while running
============================= ===============================================

4 Exclusions
============

The following table lists the code left out of the figures. Every entry is
in ``dv/cover/exclusions.txt`` with its reason, and an entry that matches no
point fails the report.

============================= ====== ==========================================
File                          Lines  Reason
============================= ====== ==========================================
rtl/common/mdt_ram_sp.v       29-57  constant functions of the macro shapes,
                                     evaluated at elaboration only
rtl/common/mdt_ram_2p.v       31-46  as above
rtl/mdt_pk_thr.v              59-67  constant function of the normalization
                                     table, evaluated at elaboration only
rtl/common/mdt_ram_sp_macro.v all    SRAM macro wrapper of the synthesis build;
                                     every bench defines ``MDT_RAM_MODEL`` and
                                     simulates the RAM model instead
rtl/common/mdt_ram_2p_macro.v all    as above
rtl/mdt_top.v                 all    instances and continuous assignments only,
                                     which carry no point
rtl/mdt_lane.v                all    as above
rtl/mdt_sdf_core.v            all    as above
rtl/common/mdt_mul2.v         29     hold arm; ``mul_en`` is tied high at every
                                     instance
rtl/mdt_sch.v                 880    default arm of the buffer state (codes 5
                                     to 7 are never assigned)
rtl/mdt_sch_feed.v            201    default arm of the feed state (as above)
rtl/mdt_reg.v                 285,   word beyond the channels in CH_RATE and
                              291    CH_OOG; the 16 channels fill the 4-bit
                                     word index
rtl/mdt_sch.v                 734    saturation of the saturated-bin count; at
                                     most 16 x 2,048 bins can saturate in a
                                     frame
rtl/mdt_wr.v                  188    saturation of the 7-bit record count; a
                                     frame has at most 64 records
rtl/mdt_twiddle_rom.v         280    default arm; ``mdt_sdf_tw`` folds the
                                     index to 0 to 256
============================= ====== ==========================================

The SRAM macro wrappers are therefore not measured in simulation. They are
read by the synthesis build of ``make lint`` and by ``make elab``. A line or
branch exclusion removes every point of its kind on the listed lines.

5 Cover Points
==============

The following table gives the cover points of ``mdt_top_cov`` and their
counts in the merged top-level cases of section 3. A frame point counts
frames at their first fire, a record point counts written records, and an
event point counts the cycles in which it holds.

==================================== ======== ==================================================
Point                                Count    Meaning
==================================== ======== ==================================================
cg_frame.cp_coded.pulse              80       PULSE frame started
cg_frame.cp_coded.coded              18       CODED frame started
cg_frame.cp_first.multi_event        79       MULTI_EVENT frame started
cg_frame.cp_first.first_photon       19       FIRST_PHOTON frame started
cg_frame.x_mode.pulse_x_multi_event  61       PULSE and MULTI_EVENT
cg_frame.x_mode.pulse_x_first_photon 19       PULSE and FIRST_PHOTON
cg_frame.x_mode.coded_x_multi_event  18       CODED and MULTI_EVENT
cg_frame.x_mode.coded_x_first_photon 0        CODED and FIRST_PHOTON
cg_frame.cp_size.n256                16       frame of 256 bins
cg_frame.cp_size.n512                61       frame of 512 bins
cg_frame.cp_size.n1024               0        frame of 1,024 bins
cg_frame.cp_size.n2048               21       frame of 2,048 bins
cg_frame.cp_binw.w1                  0        bins of 1 TDC LSB
cg_frame.cp_binw.w2                  90       bins of 2 TDC LSB
cg_frame.cp_binw.w4                  8        bins of 4 TDC LSB
cg_frame.cp_binw.w8                  0        bins of 8 TDC LSB
cg_frame.cp_coded_auto.auto_clear    18       CODED frame with CFG_SCALE_FWD.AUTO clear
cg_frame.cp_coded_auto.auto_set      0        CODED frame with CFG_SCALE_FWD.AUTO set
cg_record.cp_edge.set                194      EDGE in a written record
cg_record.cp_hsat.set                0        HSAT in a written record
cg_record.cp_clamp.set               230      CLAMP in a written record
cg_record.cp_asat.set                226      ASAT in a written record
cg_record.cp_notpl.set               48       NOTPL in a written record
cg_record.cp_nobg.set                4        NOBG in a written record
cg_record.cp_echo_index.first        1356     first echo of a channel written
cg_record.cp_echo_index.fourth       728      fourth echo of a channel written
cg_frame_record.cp_coded.set         18       frame record with CODED
cg_frame_record.cp_first.set         19       frame record with FIRST_PHOTON
cg_frame_record.cp_notpl.set         3        frame record with NOTPL
cg_frame_record.cp_shot_tmo.set      3        frame record with SHOT_TMO
cg_frame_record.cp_rec_drop.set      1        frame record with REC_DROP
cg_frame_record.cp_buffer.buffer0    52       frame record of buffer 0
cg_frame_record.cp_buffer.buffer1    40       frame record of buffer 1
c_hsat_auto_no_asat                  0        HSAT without ASAT in a CODED frame with AUTO set
c_frame_record_dropped               1        frame record dropped (gap in written frame numbers)
c_irq_frame_done                     92       cause FRAME_DONE
c_irq_tdc_drop                       0        cause TDC_DROP
c_irq_shot_tmo                       12       cause SHOT_TMO
c_irq_no_tpl                         3        cause NO_TPL
c_irq_rec_drop                       241      cause REC_DROP
c_irq_axi_err                        3        cause AXI_ERR
c_irq_line                           640281   irq asserted
c_buf0_free_acq                      55       buffer 0 FREE to ACQ
c_buf0_acq_drain                     55       buffer 0 ACQ to DRAIN
c_buf0_drain_ready                   55       buffer 0 DRAIN to READY
c_buf0_ready_proc                    55       buffer 0 READY to PROC
c_buf0_proc_free                     55       buffer 0 PROC to FREE
c_buf1_free_acq                      43       buffer 1 FREE to ACQ
c_buf1_acq_drain                     42       buffer 1 ACQ to DRAIN
c_buf1_drain_ready                   42       buffer 1 DRAIN to READY
c_buf1_ready_proc                    42       buffer 1 READY to PROC
c_buf1_proc_free                     42       buffer 1 PROC to FREE
cg_job.cp_lane0.data                 776      data job on lane 0
cg_job.cp_lane0.template             3        template job on lane 0
cg_job.cp_lane0.flush                97       flush job on lane 0
cg_job.cp_lane1.data                 776      data job on lane 1
cg_job.cp_lane1.template             3        template job on lane 1
cg_job.cp_lane1.flush                97       flush job on lane 1
c_tpl_job_new_size                   0        template job at a new size
c_tpl_job_auto_change                0        template job after a change of AUTO
c_tpl_job_mask_change                0        template job after a change of the forward mask
c_tpl_job_after_load                 0        template job after LOAD_TPL
c_dead_bins                          34       channel with dead bins (lane 0)
c_first_segment_used_auto            0        every armed shot used in the first segment, CODED with AUTO (lane 0)
c_ring_wrap                          3        RING_HEAD wraps to slot 0
c_ring_full                          30753    ring holds RING_SIZE - 1 records
c_axi_error_response                 3        non-OKAY write response
c_axi_aw_stall                       329      AW stalled
c_axi_w_stall                        2721     W stalled
c_axi_response_behind                114      response with another burst outstanding
c_apb_err_undefined                  0        PSLVERR, undefined address
c_apb_err_read_only                  0        PSLVERR, write to a read-only register
c_apb_err_illegal_value              0        PSLVERR, illegal value
c_apb_err_load_tpl_scan              0        PSLVERR, LOAD_TPL during the statistics scan
c_apb_err_load_tpl_job               0        PSLVERR, LOAD_TPL during a template job
c_apb_err_ring_busy                  0        PSLVERR, RING_BASE or RING_SIZE while running or busy
c_reset_mid_traffic                  1        reset asserted while busy
c_apb_after_reset                    42       APB access in the first cycles after reset
c_cfg_write_in_frame                 19       CFG_* or FIR_COEF written while acquiring
c_frame_under_lock                   1        frame started with CFG_LOCK set
c_stop_in_flight                     21       STOP with a frame in flight
c_admission_stall                    19       first shot held at admission
c_stat_sat                           0        histogram bin read at 4,095 (STAT_SAT)
c_event_bin0                         103      event into bin 0
c_event_last_bin                     95       event into bin N - 1
c_event_before_gate                  44       event one LSB before the gate
c_event_after_gate                   87       event one LSB after the last bin
c_event_early_shot                   3008     early shot in FIRST_PHOTON
c_event_burst4                       0        four events of one timestamp back to back
==================================== ======== ==================================================

The points of count 0 need these cases in the top-level bench:

- a CODED FIRST_PHOTON frame, a frame of 1,024 bins, bins of 1 and 8 LSB and
  CODED frames with AUTO set (the bench of that commit writes
  CFG_SCALE_FWD without AUTO),
- a histogram bin at 4,095 in a written record and in STAT_SAT, with AUTO
  set and no ASAT, and four events of one timestamp back to back (the
  cases that drive them, ``saturate_coded`` and ``rate_burst``, failed),
- a TDC event lost on a full FIFO,
- template jobs after a size change, an AUTO change, a forward mask change
  and a LOAD_TPL within one run of frames,
- an even channel that uses every armed shot in the first segment of a
  CODED FIRST_PHOTON frame with AUTO set,
- APB accesses to an undefined address, a write to a read-only register, an
  illegal value, LOAD_TPL during the statistics scan and during a template
  job, and a RING_BASE write while running.

The cases added to the test plan for the transform schedule, the detection
floor and the template buffer (section 6 of the Verification Plan) are
written to reach most of them.

The cover point of the test plan for an event on the last cycle of a shot
is a check of the reference model and is not collected. The point for
every armed shot used in the first segment observes lane 0 only, which
processes the even channels.
