=========================================
Meerschaum-DTOF Synthesis and Timing
=========================================

1 Flow
======

The design is synthesized by the OpenROAD flow scripts with the IHP SG13G2
platform from ``syn/config.mk``. Yosys reads the shipped file list through
the slang frontend and keeps every module as its own level of hierarchy, so
the netlist and its reports can be split by unit. RAMs above 4,096 bits are
IHP SG13G2 SRAM macros instantiated by the RAM wrappers, and the remaining
memories are mapped to flip-flops and logic. The clock constraint is
``syn/mdt_top.sdc``: one clock of 12.5 ns (80 MHz) with 0.25 ns of
uncertainty, and 40 % of the period outside the block on every data port.

Figures are taken from a clean export of one commit (``git archive``), so
that they belong to that commit, with ``FLOW_DIR`` outside the source tree.
The following table lists the targets.

===================== =======================================================
Target                Action
===================== =======================================================
``make synth``        Yosys synthesis of ``mdt_top`` into ``FLOW_DIR``
``make synth-report`` area per unit from the flow's ``synth_stat.txt``, or
                      the totals of a run of one unit or block
``make sta``          OpenSTA at the slow and fast corners on the synthesized
                      netlist, before placement
``make mul-study``    area and timing of one multiplier for each mapping
                      option (section 4)
===================== =======================================================

``make synth-report`` and ``make sta`` read the run in ``FLOW_DIR`` (by
default ``$TMPDIR/mdt_flow``, or ``BUILD/mdt_flow`` when TMPDIR is not set),
and ``make sta`` writes to ``BUILD``. Both fail on a missing report, a
missing section or a line they cannot parse.

A run of ``make synth`` with ``MDT_UNIT`` set to a unit or a layout block
(Layout, section 5.1) synthesizes that module alone. ``make synth-report``
with the same ``MDT_UNIT`` and ``FLOW_DIR`` reads that run's statistics
(``reports/ihp-sg13g2/<MDT_UNIT>/base/synth_stat.txt``) and prints one row
of totals: cells (macros included), cell area, flip-flops, macros and the
Liberty area of the SRAM macros. The totals must agree with the chip area
and cell count of the statistics, or the target fails. A self-test on
hand-written statistics (``dv/tests/syn_report_test.py``, part of ``make
check``) checks the totals of a block with two macro instances and of a
single module, and the failure on a missing file, a missing figure or a
line that cannot be parsed.

2 Area per Unit
===============

The following table gives the area of commit 1a2accd, measured by
``make synth`` and then ``make synth-report``. The two lanes are summed in
the rows of the lane units. Cell area is that of the standard cells, from
the typical Liberty views. Macro area is the Liberty area of the SRAM
macros. The row ``top glue`` holds the cells of ``mdt_top``, ``mdt_lane``
and ``mdt_rst_sync`` outside the units.

======== ========= ======= =============== ========== ====== ================
Unit     Instances   Cells Cell area (um2) Flip-flops Macros Macro area (um2)
======== ========= ======= =============== ========== ====== ================
mdt_tdc          1  26,339         564,402      6,316      0                0
mdt_hst          1  18,821         335,967      2,899     32        4,485,846
mdt_seq          1     963          17,951        197      0                0
mdt_sch          1  10,624         165,803      1,476      0                0
mdt_pil          2  40,329         635,557      4,978      0                0
mdt_fir          2  90,184       1,196,970      6,128      0                0
mdt_ffw          2 233,167       3,530,544     26,710     16        1,232,277
mdt_xsp          2  27,540         359,851      1,762      4          626,731
mdt_fiv          2 231,852       3,526,472     26,734     16        1,232,277
mdt_pk           2  84,920       1,633,456     17,812      0                0
mdt_wr           1   7,737         198,149      2,243      4          385,067
mdt_reg          1  30,466         804,100      8,982      0                0
top glue         -       3             105          2      0                0
total            - 802,945      12,969,328    106,239     72        7,962,198
======== ========= ======= =============== ========== ====== ================

The whole block is 20.93 mm2 before placement, of which 12.97 mm2 are
standard cells and 7.96 mm2 are SRAM macros. The two transforms
(``mdt_ffw`` and ``mdt_fiv``) take 54 % of the standard-cell area. The
script checks that the rows add up to the totals of the flow's report.

2.1 After the Rework
--------------------

The following table gives the area of commit bfeea76, measured the same way
(``make synth``, then ``make synth-report``). It holds the per-job
transform plans, the leaner transform storage, the template buffers in one
two-port macro, the selection of the four largest echoes in peak detection
and the owed last-of-shot rule of the acquisition.

======== ========= ======= =============== ========== ====== ================
Unit     Instances   Cells Cell area (um2) Flip-flops Macros Macro area (um2)
======== ========= ======= =============== ========== ====== ================
mdt_tdc          1  30,182         633,612      7,052      0                0
mdt_hst          1  19,445         347,821      2,899     32        4,485,846
mdt_seq          1   1,090          20,201        229      0                0
mdt_sch          1  11,329         196,650      1,603      0                0
mdt_pil          2  57,203         885,870      6,904      0                0
mdt_fir          2  92,516       1,240,020      6,564      0                0
mdt_ffw          2 235,643       3,464,050     25,254     16          997,347
mdt_xsp          2  28,724         374,829      1,780      4          626,731
mdt_fiv          2 239,430       3,534,209     25,240     16        1,232,277
mdt_pk           2  93,023       1,701,131     16,998      0                0
mdt_wr           1   7,991         200,616      2,243      4          385,067
mdt_reg          1   5,699          99,711        837      1           88,482
top glue         -       3             105          2      0                0
total            - 822,278      12,698,825     97,605     73        7,815,749
======== ========= ======= =============== ========== ====== ================

The block is 20.51 mm2, of which 12.70 mm2 are standard cells and 7.82 mm2
are SRAM macros. Against commit 1a2accd, the standard cells are 0.27 mm2
smaller and the flip-flops 8,634 fewer, although the design has 19,333
more cells. The template buffers moved from 8,100 flip-flops of
``mdt_reg`` into one 512 x 16 two-port macro, which saves 0.62 mm2 with the
macro. The transforms lost about 2,950 flip-flops with the side-band out of
the feedback memories but gained the plan engine, so their cell area is
almost unchanged. The bound pipeline of ``mdt_pil`` added 0.25 mm2. The
selection of the four largest echoes makes ``mdt_pk`` 4 % larger than
before the rework, and the later changes of the acquisition add 32
flip-flops to ``mdt_seq``.

2.2 Primed Transform Stages
---------------------------

Commit 590c61c feeds zero as the kept sample of a butterfly stage before
the stage is primed (Gate-Level Simulation document, section 4.1). The
following table gives the units that changed, measured by ``make synth``
and ``make synth-report`` on that commit. Every other unit is as in
section 2.1.

======== ========= ======= =============== ========== ====== ================
Unit     Instances   Cells Cell area (um2) Flip-flops Macros Macro area (um2)
======== ========= ======= =============== ========== ====== ================
mdt_ffw          2 244,055       3,555,083     25,266     16          997,347
mdt_fiv          2 248,554       3,628,184     25,252     16        1,232,277
total            - 839,814      12,883,832     97,629     73        7,815,749
======== ========= ======= =============== ========== ====== ================

The block is 20.70 mm2, of which 12.88 mm2 are standard cells. Only the
44 ``mdt_sdf_bf`` modules changed, by 77 to 692 cells each, which is more
than the one gate a bit of the change, so synthesis has rebuilt the
rounding and saturation logic around it. ``make sta`` on that netlist
gives the setup figures of section 3 unchanged (worst register path
3.672 ns slow and 9.008 ns fast) and hold of -0.981 ns slow and -0.524 ns
fast. The later register-block and scheduler changes (registered template
read data, one more template stage in ``mdt_sch``) have not been through
``make synth`` on their own.

2.3 Current Design
------------------

The following table gives every unit of commit ee5c25d, measured by ``make
synth`` and ``make synth-report``. Since section 2.2 the register block
registers its template read data and the writer's busy flag and limits
CFG_BINS to MAX_BINS, the scheduler takes template data one cycle later,
``mdt_pil`` keeps its job information in a two-slot table and the SRAM
wrappers drive the macros' test pins (and the masks of the two-port
macros) from pin-group registers.

======== ========= ======= =============== ========== ====== ================
Unit     Instances   Cells Cell area (um2) Flip-flops Macros Macro area (um2)
======== ========= ======= =============== ========== ====== ================
mdt_tdc          1  30,336         635,157      7,052      0                0
mdt_hst          1  19,086         341,104      2,963     32        4,485,846
mdt_seq          1   1,082          20,221        229      0                0
mdt_sch          1  10,621         195,082      1,608      0                0
mdt_pil          2  56,965         843,709      5,906      0                0
mdt_fir          2  92,171       1,236,132      6,564      0                0
mdt_ffw          2 243,634       3,551,841     25,298     16          997,347
mdt_xsp          2  28,771         373,966      1,788      4          626,731
mdt_fiv          2 247,727       3,623,869     25,284     16        1,232,277
mdt_pk           2  94,806       1,725,078     16,998      0                0
mdt_wr           1   7,797         199,902      2,271      4          385,067
mdt_reg          1   5,169          95,157        864      1           88,482
top glue         -       3             105          2      0                0
total            - 838,168      12,841,323     96,827     73        7,815,749
======== ========= ======= =============== ========== ====== ================

The block is 20.66 mm2, of which 12.84 mm2 are standard cells. ``make sta``
on this netlist gives a worst register path of 3.695 ns at the slow corner
(template macro read into ``reg_scan_abs_s2``) and 9.014 ns at the fast
corner, so no register path is under 3 ns. The worst port path is 1.822 ns
slow and 2.069 ns fast (``penable`` to ``pslverr``). Hold is -0.981 ns slow
and -0.524 ns fast before the clock tree, at SRAM data pins, as before. The
netlist holds every unit, so the paths between units, among them the busy
flags of ``mdt_sch`` into the access checks of ``mdt_reg``, are timed as
register paths with the top's port budgets only at the block's ports.
Section 3.4 gives the check for untimed paths on this netlist. ``make gls``
passed on this netlist (Gate-Level Simulation, section 4).

The logic of the transforms outside the core and the plan engine then moved
into the control modules ``mdt_ffw_ctl`` and ``mdt_fiv_ctl`` (Layout,
section 5.1). ``make synth`` and ``make synth-report`` of commit 4565536
give 243,476 cells and 3,549,873 um2 for ``mdt_ffw`` and 247,711 cells and
3,623,706 um2 for ``mdt_fiv``, with every other unit as in the table, so
the block has 837,994 cells, 12,839,192 um2 of standard cells, 96,827
flip-flops and the same 73 macros. Only these end figures of that run were
kept.

2.4 Release RTL
---------------

Commit cac5787 changes the write and read-back rules of ``mdt_reg`` (a
write with PSTRB = 0 is no write, RING_HEAD and STATUS.RUNNING right after
their commands) and the CODED lag test of ``mdt_pk``, and adds elaboration
stops for parameters the block does not support. Later commits change no
RTL. The following table gives every unit of commit cac5787, measured by
``make synth`` and ``make synth-report`` on a clean export of the commit.

======== ========= ======= =============== ========== ====== ================
Unit     Instances   Cells Cell area (um2) Flip-flops Macros Macro area (um2)
======== ========= ======= =============== ========== ====== ================
mdt_tdc          1  30,427         635,322      7,052      0                0
mdt_hst          1  19,365         343,971      2,963     32        4,485,846
mdt_seq          1   1,090          20,350        229      0                0
mdt_sch          1  11,514         198,306      1,608      0                0
mdt_pil          2  56,807         843,829      5,906      0                0
mdt_fir          2  92,060       1,235,420      6,564      0                0
mdt_ffw          2 242,468       3,539,797     25,298     16          997,347
mdt_xsp          2  28,566         373,246      1,788      4          626,731
mdt_fiv          2 248,193       3,630,368     25,284     16        1,232,277
mdt_pk           2  93,638       1,706,002     16,998      0                0
mdt_wr           1   7,810         200,086      2,271      4          385,067
mdt_reg          1   5,075          95,627        863      1           88,482
top glue         -       3             105          2      0                0
total            - 837,016      12,822,429     96,826     73        7,815,749
======== ========= ======= =============== ========== ====== ================

The block is 20.64 mm2, of which 12.82 mm2 are standard cells. The
register block has one flip-flop less than in section 2.3 (the strobe flag
of TPL_DATA). Since section 2.3 the RTL of the other units changed only by
the control-module split of the transforms, elaboration stops, the channel
index of ``mdt_sch_feed`` (which a Yosys equivalence check proves
unchanged at 16 channels) and the 13-bit lag test of ``mdt_pk``. The other
differences, up to 893 cells in ``mdt_sch``, therefore come from the
mapping and not from the logic. The synthesis took 100 minutes on the
shared machine. Section 3.6 gives the timing of this netlist.

2.5 Present RTL
---------------

Since commit cac5787 the RTL has changed in ``mdt_sch`` and ``mdt_seq``
(a STOP cancels every prepared frame not yet fired, and a template job on
a lane with no channel is flushed), in ``mdt_reg`` and ``mdt_reg_stat``
(CLR_STAT copies every counter into its SNAP_* register, and a RUN taken
in the reset sweep is held), in ``mdt_hst`` (the drain status is a
register), by a local reset stage in every unit (``mdt_rst_stage``), and
by signal renames that ``make equiv-names`` proves equivalent. The
following table gives every unit of commit 6125930, whose RTL is the
present RTL, measured by ``make synth`` and ``make synth-report`` on a
clean export of the commit. The synthesis took 30 minutes.

======== ========= ======= =============== ========== ====== ================
Unit     Instances   Cells Cell area (um2) Flip-flops Macros Macro area (um2)
======== ========= ======= =============== ========== ====== ================
mdt_tdc          1  30,136         629,164      7,053      0                0
mdt_hst          1  18,769         336,303      2,966     32        4,485,846
mdt_seq          1   1,089          20,426        230      0                0
mdt_sch          1  11,194         200,331      1,617      0                0
mdt_pil          2  56,604         840,895      5,908      0                0
mdt_fir          2  92,180       1,236,811      6,566      0                0
mdt_ffw          2 242,707       3,543,035     25,300     16          997,347
mdt_xsp          2  28,515         370,979      1,790      4          626,731
mdt_fiv          2 248,727       3,638,216     25,286     16        1,232,277
mdt_pk           2  94,091       1,716,909     17,000      0                0
mdt_wr           1   7,919         199,846      2,272      4          385,067
mdt_reg          1   6,190         116,259      1,089      1           88,482
top glue         -       3             105          2      0                0
total            - 838,124      12,849,279     97,079     73        7,815,749
======== ========= ======= =============== ========== ====== ================

The block is 20.66 mm2, of which 12.85 mm2 are standard cells. Against
commit 4517482 (839,777 cells, 97,058 flip-flops) it has 1,653 cells
fewer and 21 flip-flops more. The 18 flip-flops of the unit reset stages
(one per unit, six units in each lane) account for most of the flip-flops,
and the cell counts differ mainly by the mapping (``mdt_sch`` has 2,090
cells fewer at the same flip-flop count plus one).

3 Timing before Placement
=========================

``make sta`` times the netlist written by Yosys (``1_2_yosys.v``) with
OpenSTA at two corners, before placement and with ideal clocks. The data
paths of this section are timed with recovery and removal checks turned
off, and the reset pins are timed afterwards on an ideal reset net
(section 3.3). No wire load or parasitics are applied. The following table
lists the views of each corner.

====== ===================================== ================================
Corner Standard cells                        SRAM macros
====== ===================================== ================================
slow   ``sg13g2_stdcell_slow_1p08V_125C``    ``*_slow_1p08V_125C``
fast   ``sg13g2_stdcell_fast_1p32V_m40C``    ``*_fast_1p32V_m55C``
====== ===================================== ================================

Paths are split into four disjoint groups by their start and end points:
``in2out``, ``in2reg``, ``reg2out`` and ``reg2reg``. The SRAM macros count as
registers. A register path is one of group ``reg2reg``, and it must keep at
least 3 ns of setup slack before placement so that wires and the clock tree
fit in the period. ``make sta`` prints the worst twenty endpoints with their
units and logic depth (cells between the start and end points), and every
register path under the margin grouped by start and end register
(``STA_MARGIN``, 3 ns by default). The target fails when a register path
is under the margin at either corner.

The following table gives the results for commit bfeea76, measured by
``make sta`` on the netlist of section 2.1. Slacks are in ns.

==================================== ======== ======== ======================
Figure                               Slow     Fast     Worst path (depth)
==================================== ======== ======== ======================
setup, ``in2out``                    1.640    1.998    ``penable`` to
                                                       ``pslverr`` (3)
setup, ``in2reg``                    3.726    5.781    ``paddr`` to
                                                       ``mdt_reg``
                                                       ``reg_err_s1`` (19)
setup, ``reg2out``                   4.855    6.258    ``mdt_wr``
                                                       ``wr_fifo_wptr`` to
                                                       ``pslverr`` (10)
setup, ``reg2reg``                   3.672    9.008    ``mdt_reg`` template
                                                       macro read data to
                                                       ``reg_scan_abs_s2``
                                                       (13)
register paths under 3 ns            none     none
hold, worst                          -0.981   -0.524   ``mdt_xsp``
                                                       ``tpl_low_q`` to the
                                                       template macro
                                                       ``A_DIN``
hold, endpoints below zero           3,027    85,379
==================================== ======== ======== ======================

Every register path keeps the 3 ns margin at both corners, with 0.672 ns
to spare at the slow corner. The worst register paths all start at SRAM
read data. A run with ``STA_MARGIN=5.0`` lists four kinds under 5 ns at
the slow corner: the statistics scan of the template macro in ``mdt_reg``
into ``reg_scan_abs_s2`` (3.672 ns), the histogram bank read into the
readout register ``word_s2`` (4.027 ns), the bank read into the increment
engine register ``add_word_s2`` (4.430 ns), and the template RAM read into
the cross-spectrum register ``rd_word_q`` (4.595 ns). No path between
flip-flops is under 5 ns.

At commit 1a2accd the same run gave 4.029 ns (slow) and 9.197 ns (fast)
on register paths and 1.749 ns on the port path. The worst register path
has moved from the histogram readout to the statistics scan of the
template macro, which holds the template buffers since the rework.

The worst data path overall is the combinational APB response from
``penable`` to ``pslverr``. It is a port path, and its slack depends on the
40 % budgets of the SDC on both sides.

Hold is not met with ideal clocks. The clock uncertainty of 0.25 ns applies
to hold as well, and at the fast corner it exceeds the delay of most direct
flip-flop to flip-flop paths. The SRAM data inputs also require about
0.4 ns of hold at the fast corner. Hold is repaired by the layout flow after
clock-tree synthesis, so these figures are listed only for tracking.

3.1 Untimed Paths
-----------------

``make sta`` also fails when part of ``mdt_top`` is not timed. At each
corner OpenSTA ``check_setup -verbose`` lists the items of the following
table, on the whole netlist with every unit in place, so that the paths
between units are included.

=========================== ================================================
Category                    Item listed by ``check_setup``
=========================== ================================================
``no_input_delay``          input port without an input delay
``no_output_delay``         output port without an output delay
``unclocked``               register clock pin that no clock reaches
``unconstrained``           endpoint without a check against a clock
``multiple_clock``          register clock pin reached by several clocks
``loops``                   combinational loop
``generated_clocks``        generated clock without a source
=========================== ================================================

Every listed item fails the target unless a waiver in
``syn/sta_waivers.txt`` matches it. A waiver gives the category, the item
and a written reason. The item is either the full name of one pin or port,
or a cell set and a pin name (``sram:A_BIST_ADDR[*]``, where ``*`` matches
any text). The second form matches only a pin with that name on the lib
cell (Liberty ``cell``) of an instance whose lib cell is in the set, and
the sets are defined in the same file by ``cells`` lines. A pin of a
standard cell, of a hierarchical instance or of a macro outside the set is
never waived by it, whatever its instance path. A waiver of the first form
that contains ``*`` is rejected. A waiver that matches nothing at any
corner fails the target, and so does a lib cell of its set that matches no
item, so the list cannot outlive the items it covers.

The SDC declares every path from ``rst_n`` false. The target therefore
lists the loads of ``rst_n`` and fails unless each one is an asynchronous
pin of ``mdt_rst_sync``. The synchronized reset from ``mdt_rst_sync`` to
the units is timed as described in section 3.3.

3.2 Flop-Driven Unit Inputs
---------------------------

In the layout runs of single units the SDC gives the unit inputs named in
``flop_inputs`` a maximum input delay of 3.2 ns instead of 5.0 ns. This is
valid only while ``mdt_top`` drives each of them straight from a flip-flop
of another unit. The netlist keeps every module as its own level of
hierarchy, so each unit port is a hierarchical pin. ``make sta`` takes the
list from the SDC, finds every instance of the unit, traces each bit of
each listed input back to the pin that drives it and fails unless that pin
is the output of an edge-triggered flip-flop on ``clk`` in another unit.
Buffers and inverters (cells marked ``is_buffer`` or ``is_inverter`` in
Liberty) may sit between and are listed with the result. Such a cell only
adds delay, so the 0.3 ns minimum stays valid, and its delay is part of
the 1.0 ns that the maximum allows for the wire between the units (Layout,
section 3). Synthesis keeps a register bit that resets to 1 in a flip-flop
that resets to 0 with an inverter on its output, and this is how bit 12 of
``reg_ring_size`` (RING_SIZE resets to 4,096) reaches ``mdt_wr``. A bit tied to a constant or read by nothing inside
the unit has no timing path, so it passes and is counted separately. Any other cell between fails the check,
and so does an input that is missing from the netlist.

3.3 Reset Tree
--------------

``mdt_rst_sync`` in ``mdt_top`` releases the reset from its second
flip-flop. That flip-flop drives the local reset stage of every unit
(``mdt_rst_stage``, one flip-flop with its data input tied high), and each
stage drives the reset pins of its own unit, so a unit leaves reset one
edge after the synchronizer. The 18 stages (six units at the top and six
in each lane) are the only loads of the synchronizer output. Every reset
pin is therefore timed against ``clk`` like a data pin, in two parts: from
the synchronizer to the stages, and from each stage to the pins of its
unit. After the reports of section 3, ``make sta`` turns on recovery and
removal checks and times both parts at both corners.

The tree is traced from its root, the output flip-flop of
``mdt_rst_sync``. A unit reset stage is an edge-triggered flip-flop on
``clk`` whose asynchronous pin is reached from the root and whose output
reaches other asynchronous pins. A latch in that place is no stage, so the
pins behind it fail. The rules of the following table apply to every
asynchronous pin of a clocked register.

=================================== =========================================
Item                                Rule
=================================== =========================================
source of each reset pin            the root directly (the stages among
                                    them) or the output of exactly one
                                    stage, and no other source. A pin reset
                                    from a port, from logic or from a
                                    flip-flop that is not a stage fails, and
                                    so does a pin behind two stages in a row
                                    or with two sources
stage data input                    tied high, any other driver fails
stage reset                         the root reaches a clear pin of the stage
                                    (``RESET_B``), a set pin fails
stage unit                          at the top the stage lies in a unit and
                                    every pin behind it in the same unit
                                    instance, any other fails
sense                               with the root and every stage output held
                                    at its asserted value (0 on ``Q``, 1 on
                                    ``Q_N``), each pin they drive is at its
                                    active level, and with them held at the
                                    released value each pin is at its
                                    inactive level, any other value fails
recovery at every reset pin         slack at least ``STA_MARGIN`` (3 ns) at
                                    both corners, from the root to the pins
                                    it reaches and from each stage to the
                                    pins behind it
removal at the same pins            worst slack and pins below 0 ns listed,
                                    no rule before placement
recovery and removal checks         one of each at every reset pin reached,
                                    counted per source, unless its flip-flop
                                    has no clock (that pin is listed by
                                    section 3.1)
asynchronous pins reached from no   inside ``mdt_rst_sync`` or tied to the
source                              inactive level, any other fails
=================================== =========================================

Before placement each reset net is one net with no buffer. The load of a
stage output (up to 3,092 pins, in ``mdt_tdc``) is far beyond the 0.3 pF at
which the Liberty tables of ``sg13g2_dfrbpq_1`` end, so the delay that
OpenSTA would extrapolate says nothing about the logic. These nets are
therefore made ideal, as the clock net is before the tree is built. The
synchronizer output and every stage output are given the clock-to-output
delay and output transition of the synchronizer's first flip-flop, which is
the same cell driving one flip-flop input. A stage of another lib cell
takes the flip-flop of its own lib cell with the smallest load in the
design, and the check stops if there is none. That flip-flop can be the
stage itself, whose loaded output then gives a pessimistic figure. No net has a wire delay
because no parasitics are read. OpenSTA ignores ``set_ideal_network``, so
the values are set with ``set_assigned_delay`` and
``set_assigned_transition``. A cell between a source and its reset pins
keeps its own delay and load, and each one is listed in the output. The
check therefore times the logic and the clock relation of every reset path
and not the missing buffer trees.

The margin is that of the register paths because the reset trees, like the
clock tree, must fit in the period after placement. Removal has no rule
for the same reason as hold in section 3. With ideal clocks the 0.25 ns
uncertainty is larger than the clock-to-output delay of a stage minus the
removal time at the fast corner, and the missing trees can only add delay
to these paths.

With ``MDT_UNIT`` set to a unit, ``make sta`` times the netlist of ``make
synth`` for that unit alone (``results/ihp-sg13g2/<MDT_UNIT>/base`` in
``FLOW_DIR``). The root is then the unit's ``rst_n`` port, with the input
delay that the SDC gives it, and the same rules apply. The flop-driven
inputs of section 3.2 are not checked in such a run, because their drivers
lie outside the netlist, and the false path from ``rst_n`` of section 3.1
belongs to the top only. A layout block of the transforms, whose top module
has another name, is refused.

The check takes one driver on each net, as ``make elab`` requires of the
RTL, and follows a driver back only through buffers and inverters, so a
longer chain of them stops the target. A stage must have every data input
at 1, so a scan flip-flop with its scan enable tied low would fail, and the
design has none. A stage clocked through logic is accepted like one on
``clk``.

The check does not cover the reset trees themselves: their insertion delay
and transition, their skew against the clock tree and removal with both
trees built. These are timed only in the layout run of each unit (Layout
document, section 3), and ``mdt_top`` itself, with the wires from the
synchronizer to the stages, has no layout run.

3.4 Check Cases
---------------

``make sta-selftest`` runs the checks of sections 3.1 to 3.3 on small
gate-level cases in ``dv/tests/cases/sta`` with the shipped SDC, at the slow
corner. The cases hold stand-ins of ``mdt_sch``, ``mdt_reg``, ``mdt_wr``,
``mdt_pk`` (flip-flops for every flop input of ``mdt_wr``) and the RAM
wrappers, with and without unit reset stages, and the ``unit_*`` cases
read one stand-in alone as in a run with ``MDT_UNIT`` set. ``make sta`` runs it first and stops if any case gives another
result than the one in the following table, and ``make check`` runs it on
its own. It needs OpenSTA and the Liberty views of the PDK and fails
without them.

================= =========================================== ======
Case              Change from the straight wiring             Result
================= =========================================== ======
clean             none                                        pass
unread            none, bit 1 of ``sch_wr_frame`` is tied low
                  and not read by ``mdt_wr``                  pass
buffered          buffer in ``mdt_top`` before ``sch_busy``   pass
gated             AND gate in ``mdt_top`` before ``sch_busy`` fail
bus_gated         AND gate in ``mdt_top`` before bit 1 of
                  ``reg_ring_base``                           fail
tied              one bit of ``pk_rec_data`` from a tie cell
                  through a buffer, ``reg_ring_size`` tied to
                  1                                           pass
inverted          ``sch_running`` from an inverter in
                  ``mdt_sch``                                 pass
unclocked         one ``mdt_reg`` flip-flop clocked by
                  ``psel``                                    fail
loop              combinational loop in ``mdt_reg``           fail
raw_reset         ``mdt_reg`` takes ``rst_n`` directly        fail
reset             none, recovery checked                      pass
reset_delay       18 delay cells before the reset of
                  ``mdt_reg``, recovery 1.7 ns                fail
reset_other       ``mdt_reg`` takes ``psel`` as its reset     fail
waived            as unclocked, with two waivers              pass
stale             as clean, with a waiver that matches
                  nothing                                     fail
reset_no_stage    none, the count line and no pin behind a
                  stage                                       pass
stage             ``mdt_reg`` behind its own stage
                  (``sg13g2_dfrbp_1``)                        pass
stage_q           as stage, with ``sg13g2_dfrbpq_1`` and D
                  from a tie cell                             pass
stage_every_unit  every unit behind its own stage, four
                  stages and 15 pins behind them              pass
stage_inverted    ``mdt_sch`` reset from ``Q_N`` of its stage
                  through an inverter                         pass
stage_qn          ``mdt_reg`` reset straight from ``Q_N`` of
                  its stage                                   fail
stage_q_inverted  ``mdt_reg`` reset from ``Q`` of its stage
                  through an inverter                         fail
stage_set         the stage set, not cleared, by the
                  synchronizer (``sg13g2_sdfbbp_1``)          fail
stage_held        a reset pin from an AND of the stage output
                  and its inverse, never released             fail
stage_latch       a latch (``sg13g2_dlhr_1``) in place of the
                  stage                                       fail
stage_cross       ``mdt_sch`` reset from the stage of
                  ``mdt_reg``                                 fail
stage_glue        a stage in ``mdt_top`` outside every unit   fail
stage_chain       two stages in a row in ``mdt_reg``          fail
stage_data        stage D from a gate of two ports            fail
stage_low         stage D from a tie-low cell                 fail
stage_two_sources a reset pin from a gate of the stage and
                  the synchronizer                            fail
stage_pair        a reset pin from a gate of two stages       fail
stage_delay       18 delay cells between the stage and one
                  reset pin, recovery 1.7 ns                  fail
flop_reset        a reset pin from a flip-flop whose own
                  reset is tied high                          fail
stage_unclocked   the stage clocked by ``psel``, so it is no
                  stage                                       fail
unit_stage        ``mdt_reg`` with its stage as the top of a
                  unit run                                    pass
unit_no_stage     ``mdt_reg`` without a stage in a unit run   pass
unit_stage_chain  two stages in a row in a unit run           fail
unit_port_reset   a reset pin from ``psel`` in a unit run     fail
unit_two_sources  a reset pin from a gate of ``rst_n`` and
                  the stage in a unit run                     fail
bist_waived       one single-port and one two-port SRAM
                  macro, BIST inputs from a flip-flop, waived
                  by cell set                                 pass
bist_other_cell   as bist_waived, the set of the ``A_BIST``
                  waivers without the two-port macro, whose
                  pins of the same names stay unwaived        fail
bist_stale        as bist_waived, the set also names a macro
                  that is not in the netlist                  fail
wildcard          a waiver without a cell set that uses ``*`` error
================= =========================================== ======

3.5 Results of Commit ee5c25d
-----------------------------

The following table gives the checks of sections 3.1 and 3.2 on the
netlist of section 2.3, measured by ``make sta``. Both corners give the
same items.

=========================================== ===============================
Figure                                      Result
=========================================== ===============================
register input pins checked                 207,406
ports without a delay                       0 of 353 inputs and 201 outputs
unclocked register pins                     0
unconstrained endpoints                     6,642, all waived
registers with several clocks, loops        0
loads of ``rst_n``                          2, both in ``mdt_rst_sync``
flop-driven inputs of ``mdt_reg``           3 of 3 pass, no cell between
=========================================== ===============================

The 6,642 unconstrained endpoints are the test inputs of the SRAM macros
(address, write data and bit mask of the BIST port). The Liberty views
check these pins only against the BIST clock, which the RAM wrappers tie
low together with the BIST enables. The macro ignores them, so no path
into them is a timing path, and ``syn/sta_waivers.txt`` lists them with this
reason. They are driven from the pin-group registers of the wrappers only
to avoid tie cells along the macro edge. The BIST enables and the
``A_DLY`` and ``B_DLY`` pins have no timing check in Liberty and are tied
to constants in the RTL of both wrappers (read, not checked by the target).

The three inputs ``sch_tpl_job``, ``sch_running`` and ``sch_busy`` of
``u_reg`` are each driven by the ``Q`` pin of a ``sg13g2_dfrbpq_1`` in
``u_sch``, with no cell between. On a copy of this netlist with an AND gate
placed in ``mdt_top`` before ``u_reg/sch_busy``, the check failed as
expected. That copy was edited outside the flow, is not kept in the
repository and is not part of any make target.

3.6 Results of Commit cac5787
-----------------------------

The following table gives ``make sta`` on the netlist of section 2.4, the
release RTL. Slacks are in ns. The target took 97 s for both corners.

==================================== ======== ======== ======================
Figure                               Slow     Fast     Worst path (depth)
==================================== ======== ======== ======================
setup, ``in2out``                    1.552    1.963    ``penable`` to
                                                       ``pslverr`` (2)
setup, ``in2reg``                    4.127    5.960    ``paddr[2]`` to
                                                       ``mdt_reg``
                                                       ``reg_wv[14]`` (11)
setup, ``reg2out``                   4.620    6.148    ``mdt_reg``
                                                       ``reg_wv[12]`` to
                                                       ``pslverr`` (12)
setup, ``reg2reg``                   3.669    9.007    ``mdt_reg`` template
                                                       macro read data to
                                                       ``reg_scan_abs_s2``
                                                       (13)
register paths under 3 ns            none     none
hold, worst                          -0.981   -0.524   ``mdt_xsp``
                                                       ``tpl_low_q`` to the
                                                       template macro
                                                       ``A_DIN``
hold, endpoints below zero           3,377    85,564
==================================== ======== ======== ======================

Every register path keeps the 3 ns margin at both corners. The checks of
sections 3.1 and 3.2, as they were at that commit, gave the items of
section 3.5 on this netlist, with 207,404 register input pins checked: no
port without a delay, no unclocked register pin, 6,642 unconstrained
endpoints (the BIST inputs of the SRAM macros, all waived), no register
with several clocks, no loop, two loads of ``rst_n`` in ``mdt_rst_sync``,
and the three flop-driven inputs of ``mdt_reg`` each driven straight from a
flip-flop of ``mdt_sch``. The port path from ``penable`` to ``pslverr`` has
0.27 ns less than on commit ee5c25d. It is a path between two ports of the
block, whose budgets the SDC sets, and the layout of ``mdt_reg`` times it
again with placement and wires (Layout, section 6).

The same netlist was timed again by ``make sta`` with the checks of
sections 3.1 to 3.3 and with the SDC that also lists the flop inputs of
``mdt_wr``, with the flop-input trace that accepts inverters (section
3.2). The RTL has not changed since commit cac5787. Every slack and count
of the table above came out the same. The target took 346 s for
both corners on the shared machine, against 97 s for the run above. The
following table gives the checks of that run.

======================================= ================ ================
Figure                                  Slow             Fast
======================================= ================ ================
register input pins checked             207,404          207,404
ports without a delay                   0                0
unclocked pins, multiple clocks, loops  0                0
unconstrained endpoints                 6,642, waived    6,642, waived
loads of ``rst_n``                      2, in            2, in
                                        ``mdt_rst_sync`` ``mdt_rst_sync``
flop inputs of ``mdt_reg``              3 of 3 pass      3 of 3 pass
flop input bits of ``mdt_wr``           452 of 452 pass  452 of 452 pass
asynchronous pins from the synchronizer 13,898           13,898
asynchronous pins tied inactive         82,926           82,926
recovery, worst slack (ns)              11.806           12.068
reset pins under the 3 ns margin        none             none
removal, worst slack (ns)               0.157            -0.083
reset pins with removal below 0 ns      none             13,898
======================================= ================ ================

The 6,642 waived endpoints are the same SRAM test inputs as in section 3.5,
now matched by lib cell and pin name. Of the 452 input bits of ``mdt_wr``,
323 are driven straight or through buffers or inverters from flip-flops
of ``mdt_pk``,
``mdt_sch`` and ``mdt_reg``, 121 are tied low (unused record and frame
fields) and 8 bits of ``sch_wr_frame`` are read by nothing in ``mdt_wr``.
Only the two synchronizer flip-flops take ``rst_n``, and no other
asynchronous pin is driven from anywhere else. No cell sits between the
synchronizer and any reset pin. The worst recovery and removal paths end
at ``dn_pos_next_q[0]`` in a twiddle slot of the forward transform.
Removal is below 0 ns at every reset pin at the fast corner for the reason
given in section 3.3 (0.100 ns clock to output, -0.067 ns removal time,
0.25 ns uncertainty).

Bit 12 of ``reg_ring_size`` reaches ``mdt_wr`` through an
``sg13g2_inv_1`` in ``mdt_reg`` (``u_reg/_3130_``), because the reset
value of RING_SIZE (4,096) sets that bit (section 3.2). Before the check
accepted inverters it failed on this bit alone.

3.7 Results of Commit 6125930
-----------------------------

The following table gives ``make sta`` with the checks of sections 3.1 to
3.3 on the netlist of section 2.5, whose RTL is the present RTL, with the
checks of commit 78fc202. Slacks are in ns. The target took 98 s for both
corners, its self-test included.

======================================= ================ ================
Figure                                  Slow             Fast
======================================= ================ ================
setup, ``in2out`` (``penable`` to       1.827            2.073
``pslverr``)
setup, ``in2reg`` (``paddr[2]`` to      4.127            5.961
``mdt_reg`` ``reg_wv``)
setup, ``reg2out`` (``mdt_reg``         4.618            6.142
``reg_wv`` to ``pslverr``)
setup, ``reg2reg`` (``mdt_reg``         3.707            9.015
template macro to ``reg_scan_abs_s2``)
register paths under 3 ns               none             none
hold, worst (``mdt_xsp`` ``tpl_low_q``  -0.981           -0.524
to the template macro ``A_DIN``)
hold, endpoints below zero              3,337            85,342
register input pins checked             207,910          207,910
ports without a delay                   0                0
unclocked pins, multiple clocks, loops  0                0
unconstrained endpoints                 6,642, waived    6,642, waived
loads of ``rst_n``                      2, in            2, in
                                        ``mdt_rst_sync`` ``mdt_rst_sync``
flop inputs of ``mdt_reg`` and          3 and 452 bits,  3 and 452 bits,
``mdt_wr``                              pass             pass
reset pins from the synchronizer        18, the unit     18, the unit
                                        reset stages     reset stages
reset pins behind the 18 stages         14,133           14,133
reset pins from elsewhere, inverted     0                0
asynchronous pins tied inactive         82,926           82,926
recovery from the synchronizer, worst   11.806           12.068
recovery behind the stages, worst       11.806           12.068
removal from the synchronizer, worst    0.157            -0.083
removal behind the stages, worst        0.157            -0.083
======================================= ================ ================

Every register path keeps the 3 ns margin at both corners, and every
check passes. Each stage is an ``sg13g2_dfrbpq_1`` with its data input
tied high, the same cell as the synchronizer's first flip-flop, which
therefore models every ideal net (0.233 ns clock to output at the slow
corner and 0.100 ns at the fast one). The stages drive from 48 reset pins
(``mdt_xsp``) to 3,092 (``mdt_tdc``), with no cell between a stage and
its pins and no pin taking a reset as data. Hold and removal before
placement are as on commit cac5787, for the reasons of sections 3.3 and
3.6, and removal is below 0 ns at every reset pin at the fast corner. The
recovery and removal figures behind the stages equal those from the
synchronizer because every net is modelled by the same cell and has no
wire.

The following table gives two unit runs of ``make sta`` with ``MDT_UNIT``
set, each on the netlist of ``make synth`` for that unit alone at commit
6125930, timed with the checks of commit 78fc202. Slacks are in ns, slow
corner first. Both runs pass every check.

=========== =========== ============== ============== ==============
Unit        Pins behind Recovery from  Recovery       Removal
            the stage   ``rst_n``      behind the     behind the
                                       stage          stage
=========== =========== ============== ============== ==============
``mdt_reg`` 1,088       8.851, 8.972   11.806, 12.068 0.157, -0.083
``mdt_tdc`` 3,092       8.851, 8.972   11.806, 12.068 0.157, -0.083
=========== =========== ============== ============== ==============

The recovery from ``rst_n`` starts from the input delay of 3.2 ns that the
SDC gives that port in a unit run (section 3.2).

4 Multiplier Mapping
====================

``mdt_mul2`` is a signed multiplier with registered operands and a
registered product. The build of section 2.1 contains 117 of them, so their
mapping decides a large part of the logic area. ``make mul-study``
synthesizes one 19 x 18 instance in the study wrapper ``syn/mul`` alone,
through the flow's Yosys step with the settings of ``syn/config.mk`` and
each mapping option, every option in its own folder under
``FLOW_DIR/mul``. Each netlist is then timed by ``syn/sta.tcl`` at both
corners with the clock and port budgets of the block, and the target
prints the table. Every variant holds the same 74 flip-flops, and its
register path is the product itself. The target is not part of CI.

The following table gives the results of ``make mul-study`` with the
``mdt_mul2`` of commit bfeea76. The slack is that of the worst register path before
placement, and the depth is that of the slow corner.

===================================== ===== ========== ========== ========== =====
Mapping                               Cells Area (um2) Slack slow Slack fast Depth
                                                       (ns)       (ns)
===================================== ===== ========== ========== ========== =====
default (shipped)                     3,414     38,595      6.159      9.713    29
Booth (``synth -booth``)              3,730     43,296      6.421      9.797    29
Booth, no carry-lookahead map         3,243     36,585      5.593      9.449    31
wrapped operators, Han-Carlson adders 2,729     31,584      5.673      9.463    21
wrapped operators, Kogge-Stone adders 2,827     32,504      5.871      9.553    21
wrapped operators, Sklansky adders    2,737     31,738      5.357      9.329    21
wrapped operators, Brent-Kung adders  2,675     31,084      5.308      9.304    22
Booth and wrapped, Han-Carlson adders 2,305     28,039      4.704      9.017    22
Booth and wrapped, Kogge-Stone adders 2,396     28,873      4.932      9.120    21
Booth and wrapped, Sklansky adders    2,260     27,543      4.672      9.027    23
Booth and wrapped, Brent-Kung adders  2,209     27,182      4.328      8.862    25
ABC area script (``ABC_AREA``)        4,164     41,620      7.583     10.260    29
===================================== ===== ========== ========== ========== =====

Every row except the one without the carry-lookahead map equals the
earlier study, which was made with wrapper settings outside the
repository.

Booth encoding is obtained with ``-booth`` in ``SYNTH_OPERATIONS_ARGS``.
Setting this variable drops the flow's default Kogge-Stone carry-lookahead
map, so the Booth rows pass that map again beside ``-booth``. The row
without the map shows what a bare ``-booth`` gives (5 % smaller than the
default, 0.6 ns less slack). The Booth choice of
``SYNTH_WRAPPED_MULTIPLIERS`` has no effect with the Yosys of the flow,
because the flow wraps ``$macc`` cells only and Yosys now creates
``$macc_v2``. The Booth and wrapped rows therefore take their Booth
encoding from ``SYNTH_OPERATIONS_ARGS``.

The wrapped-operator flow maps the rest of the logic with ``abc_new``
instead of ``abc``, and its database step requires
``OPENROAD_HIERARCHICAL``, which changes the layout flow.

No option is smaller at the same timing. Booth alone is 12 % larger, and
every smaller variant loses 0.3 to 1.8 ns of slack on the product. The
default mapping is therefore kept in ``syn/config.mk``. The Booth and
Kogge-Stone variant (25 % smaller, 1.2 ns less slack) is the candidate for
a full-design run.

The netlists of the default, Booth, wrapped Han-Carlson, wrapped Brent-Kung,
Booth with Han-Carlson and Booth with Kogge-Stone variants were simulated at
gate level (Icarus Verilog with the IHP SG13G2 cell models) against the
signed product on 39,998 random and extreme operand pairs without a
mismatch. No make target runs this simulation, and it was not repeated on
the netlists of ``make mul-study``. The other variants were not simulated.
