=========================================
Meerschaum-DTOF Layout
=========================================

1 Flow
======

The design is laid out unit by unit with the stock OpenROAD flow scripts
and the IHP SG13G2 platform. The whole block (837,016 cells after ``make
synth`` on the release RTL of commit cac5787, Synthesis and Timing, section
2.4) is far above the size that the flow places and routes in a few hours
(about 30,000 cells an hour on eight cores), so every unit of
``mdt_top`` is a run of its own, from the same ``syn/config.mk`` and the
same ``syn/mdt_top.sdc``. The variable ``MDT_UNIT`` names the top module
of the run. Without it the configuration is that of ``make synth`` for
``mdt_top``, which is unchanged.

A run takes the unit from synthesis to the finished layout: floorplan,
macro placement, power grid, placement, clock tree, timing repair, global
and detailed routing, fill and the final report with parasitics extracted
by OpenRCX. Lane units are laid out as one instance.

The following table lists the targets.

=================== ==========================================================
Target              Action
=================== ==========================================================
``make pnr``        one flow run per unit of ``PNR_UNITS`` (by default every
                    unit, smallest first) into ``FLOW_DIR/pnr/<unit>``, with
                    the flow's log in ``flow.log`` of that folder
``make pnr-report`` cells, area, utilization, worst setup and hold slack at
                    the slow and fast corners, unrouted nets, router DRC
                    violations and power-grid connection of every unit of
                    ``PNR_UNITS``
=================== ==========================================================

``make pnr`` runs the units one after another with ``PNR_CORES`` threads
(4 by default). A unit that fails does not stop the next one, but the
target fails at the end. A dry run (``make -n pnr``) prints the folder and
flow command of each unit and starts no flow. ``make pnr-report`` fails on
a missing report, a missing figure or a line it cannot parse, and on any
unit that misses a target.

The report reads the flow's own files of each unit. Cells, area and
utilization are the final metrics (``6_report.json``). Cells are the
standard cells of the finished layout, including clock and repair buffers
and excluding fill. Worst slack per corner and unrouted nets are written by
a hook at the end of the final report (``6_corners.rpt``), from the
extracted parasitics. DRC violations are counted in the detailed router's
report (``5_route_drc.rpt``) and checked against the router's own count.
The power grid must be connected on ``VDD`` and ``VSS`` by the check of
the final report (``6_report.log``).

Figures are taken from a clean export of one commit (``git archive``) with
``FLOW_DIR`` outside the source tree.

1.1 Rename Proof
----------------

The internal signals of the transform, cross-spectrum and histogram modules
were renamed to the prefix of their unit after their blocks were laid out.
A rename does not change the netlist, and this is proved with Yosys rather
than by a new layout run. ``make equiv-names BASE=<commit> MODULES="..."``
(``syn/equiv_names.py``, outside CI) takes each module as it is at the base
commit (gold) and in the work tree (gate) and reads both with
``read_slang``. Every other module of ``rtl/mdt_top.f`` is a blackbox, so
the RAM wrappers, multipliers, the twiddle ROM and the submodules are
compared only at their pins. The module is elaborated at every parameter
set with which ``mdt_top`` and the layout runs of ``syn/pnr.mk`` and
``syn/config.mk`` instantiate it. The rename list is derived from the two
texts: the gate must be the gold text token for token, with names replaced
one for one and the port list unchanged, or the target fails. The gold
netlist takes the new names, and ``equiv_make``, ``equiv_simple -seq 4``,
``equiv_induct -seq 4`` and ``equiv_status -assert`` must prove every
``$equiv`` cell. An unproven cell, an error, a module missing on either
side or a module with no instance fails the target.

Each module was proved against the commit before its rename (for example
``make equiv-names BASE=c58667e MODULES=mdt_ffw_ctl``), with the following
results. A point is one proven ``$equiv`` bit, summed over the
parameter sets. The ``mdt_xsp`` count includes its layout run with default
parameters, which is the same set as its instances in ``mdt_top``.

============== ======= ======= ============== ======= =============
Module         Base    Renamed Parameter sets Names   Points proven
============== ======= ======= ============== ======= =============
mdt_ffw_ctl    c58667e 6c7a1c5 2              33      2,614
mdt_ffw        6c7a1c5 c640394 2              15      607
mdt_sdf_dly    c640394 e67e0ec 2              2       968
mdt_sdf_core   e67e0ec 07b98db 4              11      4,664
mdt_fiv_ctl    07b98db 1f6014d 2              14      611
mdt_fiv        1f6014d e3526f7 2              4       328
mdt_hst_rd     27bce5a dc30424 1              21      132
mdt_hst_eng    dc30424 2e11a8f 1              35      306
mdt_xsp        2e11a8f bc07c0c 2              81      3,824
mdt_sdf_tw     bc07c0c bb92fd6 16             75      26,276
mdt_sdf_bf     7815fd6 f16a115 38             101     69,434
mdt_sdf_plan   f16a115 02bc12c 2              110     3,456
============== ======= ======= ============== ======= =============

The text of ``mdt_ffw_ctl``, ``mdt_fiv_ctl``, ``mdt_sdf_plan``,
``mdt_sdf_bf``, ``mdt_sdf_tw``, ``mdt_sdf_dly`` and ``mdt_xsp`` at each base
is the text of the commits of their layout runs in section 6 (``git diff``
shows no change to these files). These modules are therefore proved
equivalent to the RTL that was laid out, and the figures of the transform
blocks (section 5.1 and section 6) and of ``mdt_xsp`` stand. Paths in the
figures of sections 5 and 6 and of Synthesis and Timing keep the names
under which they were measured.

2 Targets
=========

Every run must meet the following targets.

================================= ===========================================
Figure                            Target
================================= ===========================================
Clock                             12.5 ns (80 MHz) on ``clk``
Corners                           slow (1.08 V, 125 C) and fast (1.32 V,
                                  -40 C)
Worst setup slack, each corner    0 ns or more
Worst hold slack, each corner     0 ns or more (the flow repairs to 0.2 ns)
Unrouted nets                     none
Router DRC violations             none
================================= ===========================================

Setup and hold include recovery and removal on the asynchronous reset
pins, timed from the clock tree after it is built.

3 Constraints
=============

One clock of 12.5 ns is defined on ``clk`` with 0.25 ns of uncertainty for
setup and hold. Every other port has separate minimum and maximum delays,
given in the following table.

================ ============ ============ ===================================
Ports            Maximum (ns) Minimum (ns) Note
================ ============ ============ ===================================
data inputs      5.0          0.0          driven by ``sg13g2_buf_4``
flop inputs      3.2          0.3          unit runs only, ports listed below
``rst_n``        5.0          0.0          false path at ``mdt_top`` only
outputs          5.0          0.0          0.02 pF load
================ ============ ============ ===================================

The maximum leaves 40 % of the period to the logic outside the block. The
minimum is 0 ns because a driving flip-flop on the same clock can change
its output right after the edge at the fast corner, and the clock latency
of the driver is not known to the unit. This is the pessimistic choice for
hold, so every port path of a unit gets hold buffers.

A flop input is a unit input that ``mdt_top`` wires straight from a
flip-flop of another unit, with no logic between. Its maximum is the sum of
a clock insertion allowance of 1.5 ns at the driver (the clock tree of
``mdt_top`` is not built, and the unit run does not see it), the clock-to-Q
delay of ``sg13g2_dfrbp_1`` at the slow corner (0.70 ns with a 0.33 ns
clock transition and a 0.065 pF load, Liberty view
``sg13g2_stdcell_slow_1p08V_125C``) and 1.0 ns for the wire and buffers
between the units. Its minimum of 0.3 ns is the earliest such an input
can change after the receiving unit's clock port sees the edge at the fast
corner. It is the clock insertion delay at the driving flip-flops inside
their unit (0.27 ns in the finished layout of ``mdt_reg``, fast corner)
plus the clock-to-Q delay of ``sg13g2_dfrbpq_1`` at the fast corner (0.16
ns), less 0.13 ns of skew between the clock ports of two units. The clock
tree of ``mdt_top`` must keep that skew, and the 1.5 ns insertion
allowance of the maximum, for these ports. The class applies only when
``MDT_UNIT`` names a unit, so the constraints of ``mdt_top`` are unchanged.
Each port was checked in the RTL of its driver, and the following table
lists them.

======== ======================== ======== ================================================
Unit     Port                     Driver   Flip-flop in the driver
======== ======================== ======== ================================================
mdt_reg  ``sch_tpl_job``          mdt_sch  ``sch_tpl_job_r``
mdt_reg  ``sch_running``          mdt_sch  ``sch_run_r``
mdt_reg  ``sch_busy``             mdt_sch  ``sch_busy_r``
mdt_wr   ``pk_rec_valid``         mdt_pk   ``pk_rec_valid`` of each lane's ``mdt_pk_rec``
mdt_wr   ``pk_rec_data``          mdt_pk   ``pk_rec_data`` of each lane's ``mdt_pk_rec``
mdt_wr   ``sch_wr_frame_valid``   mdt_sch  ``sch_wr_valid_r``
mdt_wr   ``sch_wr_frame``         mdt_sch  ``sch_wr_frame_r``
mdt_wr   ``reg_ring_base``        mdt_reg  ``reg_base``
mdt_wr   ``reg_ring_size``        mdt_reg  ``reg_size``
mdt_wr   ``reg_ring_tail``        mdt_reg  ``reg_tail``
mdt_wr   ``reg_ring_cfg_wr``      mdt_reg  ``reg_ring_cfg_wr``
======== ======================== ======== ================================================

``wr_busy`` of ``mdt_reg`` is not a flop input, because ``mdt_wr`` decodes
it from its lane FIFO flags, hold and burst flip-flops and a compare of the
outstanding count. ``mdt_reg`` registers it instead, so it no longer
reaches ``pslverr`` (Control datasheet, section 2.1). The inputs of the
other units keep the 5.0 ns budget and the 0 ns minimum until their
drivers have been checked. ``mdt_reg`` met every target with a 0 ns
minimum on its flop inputs (section 6), which is the stricter check for
hold.

At ``mdt_top``, ``rst_n`` only reaches the asynchronous pins of the reset
synchronizer, so paths from it are false. A unit receives the synchronized
reset on its ``rst_n`` port, so recovery and removal from that port are
timed, in the flop-input class because the port is driven by the last flop
of the synchronizer. The port reaches one flop of the unit only, its local
reset stage (``mdt_rst_stage``), which asserts with the port and releases
on the next edge. The stage drives every other flop of the unit, so the
recovery and removal checks of the unit's reset tree start at a flop of
the unit and have a whole cycle for the buffers that placement puts on
that net. Before the stages were added the port drove every flop of the
unit, and ``mdt_tdc`` and ``mdt_hst`` missed recovery with 3.2 ns of the
cycle given to the port (section 6).

4 Floorplan and Power Grid
==========================

The floorplan is set by utilization. The following table gives the
settings of a unit run that differ from the platform's defaults.

========================= ===================================================
Setting                   Value
========================= ===================================================
``CORE_UTILIZATION``      35 %
``PLACE_DENSITY``         0.55
``CORE_MARGIN``           20 um, room for the power ring inside the die
``CORE_ASPECT_RATIO``     0.5 (height to width) in the forward RAM stage
                          blocks ``sdf_ffw_bf9`` and ``sdf_ffw_bf10``, 1
                          elsewhere
``FILL_CELLS``            ``sg13g2_fill_1``, ``sg13g2_fill_2``
``SETUP_SLACK_MARGIN``    0.1 ns
``HOLD_SLACK_MARGIN``     0.6 ns in ``mdt_wr``, 0.4 ns in ``mdt_hst``,
                          ``mdt_xsp`` and the RAM stage blocks
                          ``sdf_ffw_bf9``, ``sdf_ffw_bf10`` and
                          ``sdf_fiv_bf10``, 0.2 ns elsewhere
``TNS_END_PERCENT``       100
``PDN_TCL``               ``syn/pnr/pdn.tcl``
``PRE_CTS_TCL``,          ``syn/pnr/repair.tcl``, up to 50 % repair buffers
``PRE_GLOBAL_ROUTE_TCL``
``POST_FINAL_REPORT_TCL`` ``syn/pnr/corners.tcl``, slack per corner and
                          unrouted nets
``FASTROUTE_TCL``         ``syn/pnr/fastroute.tcl``, 35 % of Metal2 and 20 %
                          of Metal3 held back from the global router
========================= ===================================================

The decap cells are left out of the fill because they break rule M1.b.
The 64-bit feedback macros of the RAM stages are 784 um wide. At 35 %
utilization a square core of ``sdf_ffw_bf9`` is 681 um wide, so its first
run stopped in the floorplan (``IFP-0002``) and that of ``sdf_ffw_bf10``
in macro placement (``MPL-0006``). These two blocks get a core twice as
wide as it is tall. The inverse stage ``sdf_fiv_bf10`` has wider data and a
larger second macro, so its square core is 911 um wide and fits.
The units whose flip-flops drive SRAM data inputs take a larger hold
margin, because the fast macro view needs 0.36 ns of hold at a data input
against the 0.25 ns that the repair after global routing estimates, and
the routed wires and macro clock pins then used up the 0.2 ns margin in
the first run of ``sdf_fiv_bf10`` (0.051 ns short). ``mdt_wr`` lost 0.54
ns of hold slack from global routing to its finished layout in its fourth
run and takes 0.6 ns. These runs started with commit 955dc2c. ``mdt_reg``
met every target with 0.2 ns and keeps it.
The repair-buffer limit is raised from the default 20 % of the instances
because the hold repair of the port paths alone needs more than that in a
small unit (815 repair buffers of 1,837 cells, nearly all for hold, in the
run of ``mdt_seq`` on commit bfeea76, section 6).

The platform holds back 5 % of every routing layer. In the run of
``mdt_sch`` with that setting the global router put 42 % of Metal2 and 38 %
of Metal3 in use but under 5 % of Metal4 and Metal5, and the detailed router
started from 25,995 violations, nearly all Metal2 shorts and spacing at the
cells' pins, and took 89 minutes to clear them. Runs from commit f1eb69d on
hold back more of Metal2 and Metal3. In the run of ``mdt_pil`` the global
router still used under 2 % of Metal4 and Metal5, but detailed routing
started from 16,013 violations for 36,640 cells.

The LEF and GDS views and the slow, typical and fast Liberty views of the
SRAM macros come from the IHP SG13G2 SRAM library (``ADDITIONAL_LEFS``,
``ADDITIONAL_GDS``, ``ADDITIONAL_SLOW_LIBS``, ``ADDITIONAL_TYP_LIBS`` and
``ADDITIONAL_FAST_LIBS``). The macros are placed by the flow's macro
placer with the platform's halo of 40 um.

Every pin of an SRAM macro lies on one long edge, 368 pins on the 703 um
edge of the 256x32 two-port macro, and no standard cell may sit in the
halo, so every net of a macro pin runs along the channel in front of that
edge to the nearest cells. The flow gives each constant pin its own tie
cell outside the halo, which adds one such net per pin. The RAM wrappers
therefore drive the bit masks, the data inputs of the read port and the
test data, address and mask inputs from registers, one per pin group and
macro. Each register is low in reset and high from the first edge after
it. The test inputs are ignored while BIST_EN is low. The following table
gives the tied pins of the two-port macros of ``mdt_wr``, counted on the
floorplan of commit 9207286.

====================== ===================================================
Pins                   Driver
====================== ===================================================
``A_BM``               mask register of the write port, 32 sinks
``B_DIN``, ``B_BM``    one register each, 32 sinks
Test data and address  one register a port, 40 sinks
Test masks             one register a port, 32 sinks
Mode pins              tied: ``*_BIST_EN``, ``*_BIST_CLK``, the test
                       enables, ``A_REN`` and ``B_WEN`` low, ``*_DLY``
                       high, 14 pins
Top address bit        tied low on both ports, because the record FIFO
                       holds 128 words
====================== ===================================================

Each macro of ``mdt_wr`` thus has 16 tied pins in place of 254, and 64 of
the 1,969 tie cells of the unit sit at macro pins. The registers carry the
keep attribute, because synthesis merges equal flip-flops into one, which
would give one net of 960 sinks. ``make sta`` with ``STA_TOP=mdt_wr`` on
the synthesized netlist of the unit gives 3.005 ns of setup slack at the
slow corner, on an input path. The path from a mask register, 0.115 pF on
32 sinks without buffers, has 11.56 ns with the same views and SDC. The other
groups have no timing check, because the read port never writes and the
test clocks are tied.

Commit 5f6c208 drove the masks from the write and read enables instead,
which left the read enable of ``mdt_wr`` with 528 sinks and -11.74 ns
before placement, and was taken back in commit e5f5b1b.

A write in reset or in the first cycle after it finds the two-port masks
low and is lost. The write enables of the units with two-port RAMs
(``mdt_wr``, ``mdt_reg`` and the threshold table of ``mdt_pk``) come from
flip-flops that are reset or from FIFOs that are empty after reset, and
the RAM checker asserts that no write falls in that time. The single-port
macros keep their masks tied high, because the reset sweep of ``mdt_hst``
writes the first word of every bank in the first cycle after reset. Only
their test inputs are driven from registers. ``make ram-check`` runs one
wrapper of each kind, 256x32, against the SRAM models of the PDK.

The core grid is the platform's: a ring and stripes on TopMetal1 and
TopMetal2 and Metal1 rails along the rows. Each macro gets its own grid.
``VDD!`` and ``VDDARRAY!`` are joined to ``VDD`` and ``VSS!`` to ``VSS``.
The macro supply pins are Metal4 straps, so Metal5 stripes (2 um wide,
20 um pitch) run across the macro, with vias down to the straps and up to
the TopMetal1 stripes of the core grid.

5 Unit Sizes
============

Each unit is laid out whole where it is below about 40,000 cells after
synthesis. The transforms are laid out as blocks (section 5.1). The
following table gives the synthesized size of one instance of commit
bfeea76 (Synthesis and Timing, section 2.1, half of the two-lane figure for
the lane units, rounded) and the size laid out.

======== ============== ====== ================= =============================
Unit     Cells (synth.) Macros Layout size       Note
======== ============== ====== ================= =============================
mdt_seq           1,090      0 whole
mdt_reg           5,699      1 whole
mdt_wr            7,991      4 whole
mdt_sch          11,329      0 whole
mdt_xsp          14,362      2 whole, 2,048 bins
mdt_hst          19,445     32 whole             both lanes in one unit
mdt_pil          28,602      0 whole
mdt_tdc          30,182      0 whole
mdt_pk           46,512      0 whole             no size-dependent logic
mdt_fir          46,258      0 whole             no size parameter
mdt_ffw         117,822      8 blocks            2,048 points, section 5.1
mdt_fiv         119,715      8 blocks            2,048 points, section 5.1
======== ============== ====== ================= =============================

``mdt_pk`` has a ``MAX_BINS`` parameter that is not used inside it, and
``mdt_fir`` has no size parameter. Both are just above 40,000 cells and
have no size-dependent logic, so they are laid out whole.

5.1 Transform Blocks
--------------------

The transforms (``mdt_ffw`` and ``mdt_fiv``) are laid out block by block at
their full size of 2,048 points. A whole run of either transform is not
planned. At 256 points (``MAX_BINS`` 256) they are still 83,074 and 81,330
cells with two macros (``make synth`` with ``MDT_UNIT`` set to the unit and
``VERILOG_TOP_PARAMS="MAX_BINS 256"``, commit fc947cd), because the flop
stages, the multipliers of the slots and the plan engine do not shrink with
the size. That is three to four hours of the flow each at 20,000 to 30,000
cells an hour. The 256-point build also lacks the largest parts of the full
size: its one RAM stage has 64-word macros against 512 words, and its
largest twiddle table has 33 entries against 257.

A block is a module of a transform with the parameters of one of its
instances at 2,048 points. ``MDT_UNIT`` names the block, and
``syn/config.mk`` gives its top module and parameters
(``VERILOG_TOP_PARAMS``). The block name is also the flow's design
nickname, so each block has its own results. Every block module has a
default for each parameter and finds ``mdt_defs.vh`` in the include folder
of the configuration, so no block needs a change of the RTL.

The logic of the transforms outside the core and the plan engine is held
by the control modules ``mdt_ffw_ctl`` and ``mdt_fiv_ctl``, so ``mdt_ffw``
and ``mdt_fiv`` contain only instances and wires. ``mdt_sdf_core`` contains
the stage and slot instances and continuous assignments that connect them
and select one bit of each plan entry, without an operator. Every path of
a transform at 2,048 points is therefore in a block, apart from the wires
between blocks.

Where a module has several instances, a block is taken for the largest and
for each one whose logic differs. Butterfly types I and II and the trailing
radix-2 stage are one circuit, because the rotation is chosen by the parity
of L at run time (Transforms Datasheet, section 3.3). The logic differs
between the forward (DIF, 18 bits) and the inverse transform (DIT, 21
bits), between flop and RAM feedback, with and without the rotation
multiplexer (the last forward stage and the first inverse stage never
rotate), and between slots with two positions and the last slot, which has
one. The blocks are listed in the following table. Every block has
``STAGES`` 11. The stage and slot blocks also have ``SW`` 13 (the side-band
with the 3-bit job tag), and the stages have ``TAG_W`` 3.

============ ============ ========================== ===========================
Block        Top module   Parameters                 Paths at 2,048 points
============ ============ ========================== ===========================
sdf_ffw_ctl  mdt_ffw_ctl  ``STAGES`` 11              job settings and tag
                                                     counter, input register
                                                     with the template shift,
                                                     plan table, template peak,
                                                     plan completion and plan
                                                     word of ``mdt_ffw``
sdf_fiv_ctl  mdt_fiv_ctl  ``STAGES`` 11              tag counter, plan table,
                                                     output rounding and
                                                     saturation of ``mdt_fiv``
sdf_plan     mdt_sdf_plan ``STAGES`` 11              plan engine of ``mdt_ffw``
sdf_ffw_bf6  mdt_sdf_bf   ``STAGE`` 6, ``INVERSE``   forward stages 0 to 6, flop
                          0, ``DW`` 18               feedback (64 samples, 1 to
                                                     32 in the smaller stages),
                                                     rotation, side-band and
                                                     tag logic
sdf_ffw_bf9  mdt_sdf_bf   ``STAGE`` 9, ``INVERSE``   forward stages 7 to 9, RAM
                          0, ``DW`` 18               feedback with the rotation
sdf_ffw_bf10 mdt_sdf_bf   ``STAGE`` 10, ``INVERSE``  forward stage 10, RAM
                          0, ``DW`` 18               feedback at the largest
                                                     macros, no rotation
sdf_fiv_bf6  mdt_sdf_bf   ``STAGE`` 6, ``INVERSE``   inverse stages 0 to 6, flop
                          1, ``DW`` 21               feedback (stage 0 without
                                                     the rotation multiplexer)
sdf_fiv_bf10 mdt_sdf_bf   ``STAGE`` 10, ``INVERSE``  inverse stages 7 to 10, RAM
                          1, ``DW`` 21               feedback at the largest
                                                     macros, rotation
sdf_ffw_tw3  mdt_sdf_tw   ``SLOT`` 3, ``INVERSE``    forward slots 0 to 3, two
                          0, ``DW`` 18               positions and the pass
                                                     delay, 129-entry table (3,
                                                     9 and 33 entries in slots
                                                     0 to 2)
sdf_ffw_tw4  mdt_sdf_tw   ``SLOT`` 4, ``INVERSE``    forward slot 4, 257-entry
                          0, ``DW`` 18               table, one position, no
                                                     pass delay
sdf_fiv_tw3  mdt_sdf_tw   ``SLOT`` 3, ``INVERSE``    inverse slots 0 to 3, as
                          1, ``DW`` 21               ``sdf_ffw_tw3``
sdf_fiv_tw4  mdt_sdf_tw   ``SLOT`` 4, ``INVERSE``    inverse slot 4, as
                          1, ``DW`` 21               ``sdf_ffw_tw4``
============ ============ ========================== ===========================

From the RTL, a smaller instance of the same block differs only in a
shorter shift register, narrower counters, a smaller macro or a smaller
twiddle table, so its paths are those of the block or shorter. The RAM stages use the
following macros: two 64x64 in stage 7, a 256x64 beside a 256x8 (forward)
or 256x32 (inverse) in stages 8 and 9, and a 512x64 beside a 512x8 or
512x32 in stage 10.

The following table gives the size of each block, measured by ``make
synth`` with ``MDT_UNIT`` set to the block and ``FLOW_DIR`` outside the
source tree, on commit 20010d4 (the control blocks on commit d623073). The
figures are the totals of the flow's synthesis statistics
(``synth_stat.txt``), which ``make synth-report`` prints with the same
``MDT_UNIT`` and ``FLOW_DIR``. The rows of commit 20010d4 were taken from
the statistics file before the target could read a block run.
For ``sdf_plan``, ``sdf_ffw_bf9`` and ``sdf_fiv_tw4`` the target prints the
same figures from the statistics of one synthesis run of each block. The
other rows have not been read through the target. Cells include the macros.

============ ======= =============== ========== ====== =====================
Block        Cells   Cell area (um2) Flip-flops Macros Macro area (um2)
============ ======= =============== ========== ====== =====================
sdf_ffw_ctl    2,167          35,864        292      0         0
sdf_fiv_ctl      354           8,912        120      0         0
sdf_plan      10,585         147,470      1,177      0         0
sdf_ffw_bf6    7,760         189,589      2,407      0         0
sdf_ffw_bf9    3,264          51,492        453      2   110,727
sdf_ffw_bf10   3,448          52,489        457      2   176,240
sdf_fiv_bf6    8,897         218,186      2,796      0         0
sdf_fiv_bf10   3,952          60,940        507      2   229,822
sdf_ffw_tw3   13,721         178,305        900      0         0
sdf_ffw_tw4   13,788         164,891        581      0         0
sdf_fiv_tw3   15,486         200,143        978      0         0
sdf_fiv_tw4   15,488         184,565        623      0         0
============ ======= =============== ========== ====== =====================

Up to commit abd8746 the logic of the control blocks was part of
``mdt_ffw`` and ``mdt_fiv`` themselves and lay in no block. It was then
2,205 and 355 cells (``make synth`` of the unit at 2,048 points with the
core and the plan engine as black boxes, commit 20010d4). The control
modules keep its statements and registers and add no pipeline stage.

A block run takes its port budgets from ``syn/mdt_top.sdc`` like every
unit (section 3): 5.0 ns maximum and 0 ns minimum on every port. Inside a
transform, every path through a block port runs from flip-flop to
flip-flop. From the RTL, every output of a stage, slot or plan-engine block
is a flip-flop of the block or, in a slot, a multiplexer behind flip-flops.
A control block also has outputs that are a few gates behind its inputs:
the snapshot fields and the tag of the input sample (to the plan engine and
the core), and the plan completion and the plan word read with the tag of
the core output (to the plan engine and ``mdt_xsp``). Every block input is
driven by such an output or by a register of ``mdt_fir``, ``mdt_xsp`` or
``mdt_sch``. The part of such a path in front of a block input is therefore
a few gates, far less than the 5 ns that the block run allows for it, so
the budgets are pessimistic for setup. The 0 ns minimum is pessimistic for
hold in the same way, and a block gets hold buffers on its ports that the
transform does not need. This follows from the RTL and
has not been timed. The block runs do not check that the driving part of a
path stays below 5 ns, and the wires between blocks are in no run. The up
position of slot 4 in ``mdt_ffw`` and the down position of slot 4 in
``mdt_fiv`` are wires through the slot, which a block run times as
port-to-port paths, as are the paths of a control block from an input to
an output port.

The plan engine, the two control blocks, both flop feedback stages
(``sdf_ffw_bf6``, ``sdf_fiv_bf6``), the RAM stages ``sdf_ffw_bf9``,
``sdf_ffw_bf10`` and ``sdf_fiv_bf10`` and the four twiddle slots meet
every target (section 6), so every block of the transforms has met.
``sdf_fiv_bf10`` met in its second run, after a first run that missed hold
at the fast corner by 0.051 ns.

6 Results
=========

The following table gives the figures of each finished run, measured by
``make pnr`` and then ``make pnr-report`` on a clean export of the commit
named in the table. The RTL of commit 6a198d8 differs from the release RTL
(commit cac5787) in these units only by the elaboration stop of the RAM
wrappers, which adds no logic. In a check outside the make targets, the
whole design elaborated by Yosys (hierarchy and processes) had the same
modules with the same statistics at both commits, apart from
``mdt_sch_feed``, ``mdt_pk_cand`` and ``mdt_reg``. Commit 955dc2c has the
release RTL with the flop-input class of ``mdt_wr`` and the hold margins
of section 4. Commit cc60fb4 has the RTL and layout constraints of commit
955dc2c (only the timing-check scripts of ``make sta`` changed between
them). Every row of a unit gives a run on its present RTL, apart from the
renames that ``make equiv-names`` proves equivalent (section 1.1). Cells and area are those of the finished layout, with clock
and repair buffers. Slack is in ns.

============ ======= ====== ====== ========= ==== ====== ===== ====== ====== ======== === ======
Unit         Commit  Cells  Macros Area      Util Setup  Setup Hold   Hold   Unrouted DRC Result
                                   (um2)     (%)  slow   fast  slow   fast
============ ======= ====== ====== ========= ==== ====== ===== ====== ====== ======== === ======
mdt_seq      ff43497  1,886      0    31,705 55.3  1.996 5.115  0.656  0.177        0   0 met
mdt_sch      ff43497 20,062      0   301,245 51.9  0.259 1.447  0.745  0.146        0   0 met
mdt_pil      ff43497 34,558      0   503,110 42.6  0.054 4.392  0.538  0.074        0   0 met
sdf_plan     915bd48 12,788      0   186,901 44.6  0.440 4.531  0.700  0.138        0   0 met
sdf_ffw_ctl  4565536  3,373      0    52,654 52.5  0.170 1.393  0.662  0.135        0   0 met
sdf_fiv_ctl  4565536    895      0    16,484 66.7  0.386 1.473  0.741  0.161        0   0 met
mdt_reg      ff43497 10,034      1   253,879 43.7  0.101 1.425  0.618  0.103        0   0 met
sdf_ffw_bf6  955dc2c 13,968      0   272,924 50.9  0.335 4.479  0.653  0.125        0   0 met
sdf_fiv_bf10 cc60fb4  6,165      2   323,044 39.1  0.307 4.410  0.617  0.119        0   0 met
mdt_wr       c79f218 20,820      4   768,132 46.1  0.026 4.436  0.597  0.218        0   0 met
sdf_ffw_bf9  955dc2c  5,203      2   190,327 41.5  0.706 4.579  0.922  0.250        0   0 met
sdf_ffw_bf10 955dc2c  5,463      2   257,881 39.8  0.315 4.411  0.929  0.261        0   0 met
sdf_ffw_tw4  955dc2c 14,901      0   178,092 38.2  0.905 1.686  0.716  0.139        0   0 met
sdf_fiv_bf6  cc60fb4 16,086      0   314,662 50.7  0.220 4.448  0.792  0.172        0   0 met
sdf_fiv_tw4  cc60fb4 16,705      0   198,278 37.8  0.376 1.473  0.614  0.115        0   0 met
sdf_ffw_tw3  cc60fb4 15,920      0   205,838 40.6  1.379 4.887  0.671  0.115        0   0 met
sdf_fiv_tw3  cc60fb4 17,880      0   230,102 40.5  0.345 4.464  0.691  0.141        0   0 met
mdt_xsp      ff43497 17,144      2   539,773 37.9  0.263 4.413  0.607  0.166        0   0 met
mdt_fir      ff43497 54,362      0   724,804 41.1  0.496 4.583  0.587  0.088        0   0 met
mdt_pk       ff43497 68,550      0 1,159,980 48.2  0.032 4.348  0.545  0.048        0   0 met
mdt_tdc      c79f218 51,513      0   917,562 51.9 -0.111 4.316  0.528  0.074        0   0 missed
mdt_hst      ec48143 38,457     32 5,089,790 37.0 -0.798 1.346  0.719  0.184        0   0 missed
============ ======= ====== ====== ========= ==== ====== ===== ====== ====== ======== === ======

The run of ``mdt_pil`` took 103 minutes on the shared machine, 71 of them
in detailed routing, which started from 16,013 violations (25,995 for the
half as large ``mdt_sch`` with the platform's layer setting) and cleared
them in its iterations. The RTL of ``mdt_sch`` has changed since its run
(the template read data is taken one cycle later), so its figures are
those of commit bfeea76.

The run of ``sdf_plan`` took 111 minutes with two threads on the shared
machine. Detailed routing started from 6,100 violations and cleared them
in six iterations. The worst setup path runs from the input
``plan_fwd_cfg[10]`` to ``plan_gain[5]`` (0.44 ns at the slow corner),
through the gain of a job with AUTO clear and through hold delay cells
that the 0 ns input minimum puts on every port path (about 2,240 in the
block). In ``mdt_ffw`` that input is a field of the snapshot behind one
multiplexer, so the path has far more than the 5.0 ns budget gives it
(section 5.1). The worst path between flip-flops has 2.59 ns
(``lim_q`` to ``rem_q``, slow corner, ``6_finish.rpt``).

The first run of ``sdf_fiv_bf10`` misses hold at the fast corner by 0.051
ns and meets every other target. The worst path runs from the read-word
register ``g_ram.s2_word`` through three gates to the data input
``A_DIN[54]`` of the 512x64 feedback macro. At the fast corner the macro
needs 0.36 ns of hold against 0.25 ns in the estimates of the repair after
global routing, and the clock uncertainty of 0.25 ns applies on top. The
repair inserted 977 hold buffers after the clock tree with the 0.2 ns
hold margin of ``syn/config.mk``, which the routed wires and the fast
macro view then used up. Its next run takes a larger hold margin for the
blocks with macros. The run took 184 minutes with two threads on a machine
shared with the test runs, and detailed routing cleared 3,025 violations in
eight iterations.

The flop feedback stage ``sdf_ffw_bf6`` and the forward RAM stages
``sdf_ffw_bf9`` and ``sdf_ffw_bf10`` met every target in their first runs
(commit 955dc2c), the RAM stages with the 0.4 ns hold margin of section 4.
Their hold slack at the fast corner (0.250 and 0.261 ns) is set by the
data inputs of their feedback macros. The runs took 138, 150 and 146
minutes with two threads on a machine shared with other layout runs and
the test runs. The forward twiddle slot ``sdf_ffw_tw4`` met every target
in its first run (commit 955dc2c), which took 256 minutes with two
threads on the same machine, and detailed routing started from 7,555
violations.

The first runs of the inverse flop feedback stage ``sdf_fiv_bf6``, the
twiddle slots ``sdf_ffw_tw3``, ``sdf_fiv_tw3`` and ``sdf_fiv_tw4`` and the
second run of ``sdf_fiv_bf10`` (commit cc60fb4) met every target. They
took 130, 186, 240, 181 and 89 minutes with two threads on a machine
shared with six other layout runs and the test runs. Detailed routing
started from 4,682, 7,960, 8,805, 9,453 and 3,262 violations and cleared
them. The repair inserted 3,434, 1,502, 1,675, 962 and 1,179 hold buffers
after the clock tree. In its second run
``sdf_fiv_bf10`` took the 0.4 ns hold margin of section 4, which the first
run lacked, and its hold slack at the fast corner rose from -0.051 to
0.119 ns. The worst setup path of ``sdf_fiv_bf6`` has 0.220 ns at the slow
corner, after 0.02 ns at global routing (``5_global_route.rpt``).

The first run of ``mdt_xsp`` (commit cc60fb4, 264 minutes) routed every
net without a DRC violation and misses hold at the fast corner by 0.003
ns, at a data input of its 1024x64 template spectrum macro, which needs
0.37 ns of hold at that corner. Like the first run of ``sdf_fiv_bf10`` it
ran with the 0.2 ns hold margin, and the next run takes 0.4 ns (section
4). Detailed routing started from 8,172 violations, and the repair
inserted 1,163 hold buffers after the clock tree.

The control blocks took 13 minutes (``sdf_fiv_ctl``) and 33 minutes
(``sdf_ffw_ctl``) with two threads. Of their cells, 208 and 173 are hold
buffers on port paths. Their figures were printed by ``make pnr-report``
at the end of each run. The run folders were lost with a restart of the
machine, so their reports cannot be read again.

The worst setup path of ``mdt_seq`` runs from the input ``sch_acq_snap``
to ``seq_wait`` (1.70 ns at the slow corner). Of its 1,837 cells, 815 are
repair buffers, nearly all for hold on port paths.

The first run of ``mdt_reg`` misses setup on a path of the RTL and was
stopped in detailed routing. The following table gives its figures after
global routing (``5_global_route.rpt`` and the global-route metrics).

============================= ==============================================
Figure                        ``mdt_reg``, first run
============================= ==============================================
Cells                         9,043 and one macro
Utilization                   43.1 %
Worst setup slack             -0.143 ns (slow corner), 17 endpoints below
                              0 ns, the worst on ``reg_tpl_rd_data``
Worst hold slack              0.208 ns
Detailed routing              4,344 violations after the second of the
                              router's iterations (7,717 after the first),
                              run stopped
============================= ==============================================

The failing path starts at the clock pin of the template macro
(``u_tpl_ram``) and ends at the output ``reg_tpl_rd_data[9]``, with no
register in between. The clock reaches the macro 0.69 ns after the edge,
the macro access takes 6.42 ns at the slow corner and the output buffers
0.27 ns, so the data leaves at 7.39 ns against 7.25 ns allowed by the
output budget. The clock tree of the 837 flip-flops has that latency, and
the macro is balanced to it. A trial of the clock-tree step alone on
the same placement, without the balancing buffers, gave the same latency
at the macro and -0.18 ns after repair, so neither placement nor the
clock tree closes the path. The 17th failing endpoint was ``reg_err_s1``
(-0.10 ns from ``paddr[7]`` through the legality check).

Commit df2921c registers the template read data and the template-scan flag
and decides the write legality in the access phase. The second run of
``mdt_reg`` (commit df2921c, with the wrappers of commit 5f6c208) was
stopped after global routing, because it misses setup on one endpoint. The
following table gives its figures.

============================= ==============================================
Figure                        ``mdt_reg``, second run
============================= ==============================================
Cells                         8,246 after the clock tree, and one macro
Utilization (standard cells)  31.6 %
Global routing                no overflow
Worst setup slack             -0.150 ns after the clock tree, -0.432 ns
                              after global routing and repair, on
                              ``pslverr`` only
Worst hold slack              0.203 ns
============================= ==============================================

The template read data and ``reg_err_s1`` now meet. The failing path runs
from the inputs ``sch_tpl_job``, ``wr_busy``, ``sch_running`` and
``sch_busy`` through the access-phase checks of LOAD_TPL and of RING_BASE
and RING_SIZE to the output ``pslverr``. It is a path through the unit
with no register, so the 5.0 ns input and 5.0 ns output budgets leave it
2.25 ns, and it needs 2.68 ns. In ``mdt_top`` these inputs come from
flip-flops of ``mdt_sch`` and ``mdt_wr`` and ``pslverr`` is a port, so the
path has the whole period less the output budget; the SDC of the unit
does not give that split.

Commit b27288e gives ``sch_tpl_job``, ``sch_running`` and ``sch_busy`` the
flop-input budget of section 3 and registers ``wr_busy`` in ``mdt_reg``.
The third run of ``mdt_reg`` (``make pnr`` on a clean export of that
commit) gave the following figures up to global routing.

============================= ==============================================
Figure                        ``mdt_reg``, third run (b27288e)
============================= ==============================================
Cells                         8,385 after the clock tree (1,391 hold
                              buffers), 8,434 after global routing, and
                              one macro
Utilization (standard cells)  31.7 % after the clock tree
Global routing                no overflow
Worst setup slack             0.121 ns after the clock tree, -0.009 ns
                              after global routing and repair
Worst hold slack              0.201 ns after the clock tree, 0.211 ns after
                              global routing
============================= ==============================================

The busy inputs no longer limit the unit. After the clock tree the worst
path ran from ``psel`` to ``pslverr`` (0.12 ns), two ports of ``mdt_top``
with the 5.0 ns budgets, through a hold buffer of 0.66 ns on ``psel``.
After global routing the worst path ran from ``paddr[11]`` to the
setup-phase capture ``reg_wv[14]`` and held five hold buffers
(``sg13g2_dlygate4sd3_1``, 3.2 ns together). The hold buffers come from
the 0 ns minimum on the inputs against the 0.7 ns clock latency of the
unit's flip-flops, and they sit on the same nets as the setup paths.

The first two runs of ``mdt_wr`` stopped in global routing. The third run
(commit 9207286) has the pin-group registers of section 4. The following
table gives the figures of each run after the clock tree (``4_1_cts``
metrics) and of the global router.

================= ================== ================== ==================
Figure            First run          Second run         Third run
                  (bfeea76)          (f1eb69d)          (9207286)
================= ================== ================== ==================
Macro halo        20 um              40 um              40 um
Routing layers    platform's 5 %     ``fastroute.tcl``  ``fastroute.tcl``
Tied macro pins   254 a macro        254 a macro        16 a macro
Cells             16,482             16,726             15,863
Utilization       41.7 %             41.9 %             41.4 %
Setup slack       0.133 ns           0.107 ns           0.126 ns
Hold slack        0.200 ns           0.200 ns           0.200 ns
Overflow          43                 299 (Metal4 109,   0
                                     Metal5 155)
================= ================== ================== ==================

In the third run the four 256x32 two-port macros sit one above another at
the left of the core, and the standard cells lie to the right of and above
the stack. Two of the channels between the macros hold the pin edge of one
macro and one holds those of two, so every net of a pin runs along its
channel, up to the macro's 703 um length. The overflowing nets of the
second run were nearly all tie nets of bit-mask and test pins. The wider
halo gave no cell room in the channels and held back tracks, so it made the
overflow worse. With 16 tied pins a macro, the global router of the third
run ends without overflow, using 16.5 % of Metal2, 18.7 % of Metal3 and
under 3 % of Metal4 and Metal5, and the setup slack after global routing
and repair is 0.062 ns. Its detailed routing started from 5,275
violations and ended with none after five iterations (35 minutes). The
figures of the finished layout (unrouted nets, final DRC, slack per
corner) are not recorded, because the run was ended before its final
report, so ``mdt_wr`` is not in the results table. The third run of
``mdt_reg`` was ended in its detailed routing (2,190 violations in the
third iteration) for the same reason. Both units were laid out again
on RTL that contains commits 9207286 and b27288e together.

The fourth run of ``mdt_reg``, on the release RTL (commit cac5787, with
the write and read-back rules of the Interface Specification, section 10),
meets every target. Its worst setup path runs from the input ``paddr[10]``
to the setup-phase capture ``reg_wv[14]`` (0.200 ns at the slow corner),
through hold buffers of the 0 ns input minimum, and the busy inputs and
``pslverr`` no longer limit the unit. The repair inserted 1,258 hold
buffers after the clock tree. Detailed routing started from 5,132
violations and cleared them, and the run took 181 minutes with two threads
on the shared machine.

The fourth run of ``mdt_wr`` (commit 6a198d8, whose RTL differs from the
release RTL in this unit only by the elaboration stop of the RAM wrappers)
is the first to reach its final report. Every net is routed and detailed
routing ended without a violation, but the unit misses setup by 0.144 ns
at the slow corner and hold by 0.339 ns (slow) and 0.180 ns (fast), so
``mdt_wr`` is listed with these figures (known issue K6). After global
routing the repair had left 0.102 ns of setup and 0.201 ns of hold slack,
with 1,684 hold buffers. The worst hold path ends at a data input of a
two-port record macro, which needs 0.95 ns of hold at the slow corner, and
the routed wires and the macro clock pin took the repair's margin. The
worst setup path runs from the input ``reg_ring_size[0]`` to the burst
address register ``wr_as_addr[22]`` through eight hold buffers of 0.6 to
0.7 ns each. The 0 ns input minimum against the 0.86 ns clock latency of
the macros puts them there, on the nets the setup paths share. In
``mdt_top`` these inputs leave flip-flops of ``mdt_reg`` and ``mdt_sch``,
so a flop-input class for them whose minimum delay stands for the
driver's clock latency and clock-to-output time, in place of the 0 ns of
section 3, would take most of these buffers away. That class and a larger
hold margin for the units with macros are the changes for its next run. The run took 246 minutes with two threads on a
machine shared with the test runs, and detailed routing started from 5,275
violations.

Runs of ``mdt_tdc`` and ``mdt_fir`` (commit 4193c63) reached detailed
routing. ``mdt_tdc`` had 3,737 and ``mdt_fir`` 9,961 violations midway
through the first iteration when they were ended, so they have no figures.
They took about 80 minutes from synthesis to the start of detailed routing
with three and four threads on the shared machine, most of it in the pin
access analysis of the detailed router.

The fifth run of ``mdt_wr`` (commit 955dc2c, with the flop-input class of
section 3 on its inputs and the 0.6 ns hold margin of section 4) reached
detailed routing. Its repair inserted 32 hold buffers after the clock tree
and 66 after global routing, against 1,621 and 63 in the fourth run, and
the worst setup slack after global routing was 0.02 ns against 0.06 ns
(``5_global_route.rpt`` of each run). Its final figures are not yet known.

Runs of ``mdt_tdc`` and ``mdt_fir`` (commit 6a198d8, whose RTL of these
units is that of the release) and of ``mdt_pk``, ``mdt_sch`` and ``mdt_xsp``
(commit f921feb, likewise) were ended in detailed routing. The flow takes a
run up again from its last finished step, so these five were continued
from their global routing results. The pin access analysis of the
detailed router alone took about two hours each with up to twelve other
layout runs and the test runs on the eight cores, and the runs were still
in the first iterations of detailed routing when these figures were
written. On commit 955dc2c, ``mdt_hst``, ``sdf_fiv_bf6``, the other
three twiddle slots, the second run of ``sdf_fiv_bf10``, the fifth of
``mdt_wr`` and a run of ``mdt_pil`` on the release RTL were started and
had not reached their final reports either. Units not in the table have no finished
run.

The first finished runs of ``mdt_tdc`` and ``mdt_hst`` (commit 1e4b2ae,
two threads each beside another layout run and the test runs, 187 and 208
minutes) route every net without a DRC violation and meet hold at both
corners, but miss setup at the slow corner by 0.489 ns and 1.793 ns. In
both the worst path starts at the input port ``rst_n`` and ends at a
reset pin (a FIFO read pointer of ``mdt_tdc``, the test-mask register of a
histogram macro wrapper of ``mdt_hst``). It is the recovery of the
unit-level reset, which the SDC of section 3 gives the 5 ns input budget
of a block port and which fans out to every flop of the unit without a
buffer tree of its own before placement. In ``mdt_top`` the reset of these
units leaves the reset synchronizer, so the unit SDC now puts ``rst_n`` of
every unit into the flop-input class of the inputs of ``mdt_wr`` (section
3, commit 4189a80). The worst setup slack of ``mdt_hst`` after global routing was
already -2.20 ns. ``mdt_hst`` is laid out from RTL that the renames of
``mdt_hst_eng`` and ``mdt_hst_rd`` do not change (section 1.1). The run of
``mdt_fir`` (same commit) had ended detailed routing with no violation
and was lost with a restart of the machine before its final reports.
The second runs of ``mdt_tdc`` and ``mdt_hst`` (commit 4189a80, with
that class) again route every net without a DRC violation and meet hold
at both corners, and miss setup at the slow corner by 0.143 ns and 1.051
ns, which the table gives. The worst paths still start at ``rst_n``. In
``mdt_tdc`` it ends at a rate counter of channel 14
(``g_chan[14].u_chan/tdc_ch_rate[10]``), in ``mdt_hst`` at the event
valid flag of the first stage of engine 2
(``g_eng[2].u_eng/hst_eng_evt_valid_s1``). The 3.2 ns input budget took
0.35 ns and 0.74 ns off the misses, but the reset net still reaches every
flop of the unit through the repair buffers of placement alone. Both
units are listed after two missed runs with the figures of commit
4189a80 (known issue K6). The changes that would close the paths are a
reset buffer tree built before placement or one more reset synchronizer
stage inside each unit, whose output drives its own flops. Either
changes the layout set-up or the reset of every unit, so neither is made
in this release. The run of ``mdt_fir`` on commit 4189a80 was lost with
a restart of the machine before its final reports. ``mdt_fir``,
``mdt_pk`` and the second run of ``mdt_xsp`` were started on commit
ff43497, whose RTL of these units is that of commit 4189a80 apart from
the renames of ``mdt_xsp`` (section 1.1).

The second run of ``mdt_xsp`` (commit ff43497, with the 0.4 ns hold
margin of section 4) meets every target, which the table gives. It took
108 minutes with two threads beside two other layout runs and the check
run, and detailed routing cleared 3,625 violations. Its first run (commit
cc60fb4) had missed hold at the fast corner by 0.003 ns at a data input of
the template spectrum macro, and the larger margin gives 0.166 ns there.

The first finished run of ``mdt_pk`` (commit ff43497, the unit's RTL of
the release) meets every target, with 0.032 ns of setup slack at the slow
corner. It took 175 minutes with two threads, and detailed routing cleared
15,459 violations. Its worst setup path is also the recovery of the unit
reset, from ``rst_n`` to a count register of the record information FIFO
(``u_rec/u_info_fifo/fifo_count[0]``), which meets the flop-input class
with that 0.032 ns.

The first finished run of ``mdt_fir`` (commit ff43497) meets every target.
It took 198 minutes with two threads, and detailed routing cleared 25,835
violations. The run of ``mdt_seq`` on its present RTL (commit ff43497,
with the STOP cancel of commit 006116f) took 7 minutes and meets every
target, so its row now gives that run in place of the run of commit
bfeea76.

The run of ``mdt_pil`` on its present RTL (commit ff43497, with the job
slot table) took 85 minutes with two threads, detailed routing cleared
15,949 violations, and it meets every target with 0.054 ns of setup slack
at the slow corner. Its row gives that run in place of the run of commit
f1eb69d.

The runs of ``mdt_reg`` and ``mdt_sch`` on their present RTL (commit
ff43497, with the SNAP_* registers of CLR_STAT and the STOP cancel) meet
every target. They took 29 and 52 minutes with two threads, and detailed
routing cleared 5,892 and 12,536 violations. Their rows give these runs in
place of those of commits cac5787 and bfeea76. With them every unit and
every block of the transforms has layout figures on its present RTL:
every unit meets every target apart from ``mdt_wr``, ``mdt_tdc`` and
``mdt_hst``, which are listed after two missed runs.

The sixth run of ``mdt_wr`` (commit c79f218, the first with the unit
reset stages, with the flop-input class of its inputs and the 0.6 ns hold
margin of section 4) meets every target, which the table gives in place of
the fourth run. It took 121 minutes with two threads beside two other
layout runs and the check runs. The fourth run (commit 6a198d8) had missed
setup by 0.144 ns on a path from the input ``reg_ring_size[0]`` to the
burst address register ``wr_as_addr[22]``, and hold by 0.339 ns (slow) and
0.180 ns (fast) at a data input of a two-port record macro, which needs
0.95 ns of hold at the slow corner. Both came from the port budgets and not
from the RTL or the macro placement. The 0 ns input minimum against the
0.86 ns clock latency of the macros put eight hold buffers of 0.6 to 0.7 ns
on the input nets, which the setup paths share, and the 0.2 ns hold margin
was used up by the routed wires and the macro clock pins. With the
flop-input class (0.3 ns minimum, the driver's clock latency and
clock-to-output time in ``mdt_top``) the repair needs few hold buffers on
those nets, and the 0.6 ns margin covers the loss from global routing to
the finished layout. The worst setup path of the sixth run is of the same
kind, from ``reg_ring_size[5]`` to ``wr_as_addr[8]`` with 0.026 ns, and
the worst hold path at the fast corner ends at a data input of a record
macro (``u_rec_ram``) with 0.218 ns. The recovery and removal of the unit
reset start at the reset stage and meet by 0.69 ns or more.

The third runs of ``mdt_tdc`` and ``mdt_hst`` (commit c79f218) have the
unit reset stages. In both the recovery and removal of the unit reset now
meet with a wide margin: the reset stage reaches every flop of ``mdt_tdc``
with 6.84 ns of recovery slack at the slow corner, and after global
routing the worst reset path of ``mdt_hst`` had 0.53 ns. ``mdt_tdc`` took
177 minutes, routes every net without a DRC violation and meets hold, but
misses setup at the slow corner by 0.111 ns on a path from the input
``seq_acq`` to ``tdc_last_pending``, through the hold buffers that the
0 ns input minimum puts on that net, as it did on the inputs of ``mdt_wr``
before their flop-input class. Every input of ``mdt_tdc`` from ``mdt_seq``
and ``hst_sweep_busy`` leaves a flip-flop of its driver, so the flop-input
class of section 3 would apply to them. It is not set yet, because the
flop-input checks of ``make sta`` and their self-test cases must first
cover ``mdt_tdc``, and the next run has not been made.
The table gives this run in place of the second, and ``mdt_tdc`` stays
listed after three missed runs with -0.111 ns as its best figure.

In the third run of ``mdt_hst`` the worst setup path after the clock tree
(-2.03 ns) and after global routing (-1.93 ns) ran from the input
``tdc_hst_data`` to the output ``hst_drained``, a path through the drain
status logic that the 5 ns budgets of both ports left 2.25 ns for. The
drain status is a register since commit d1aae56 (Histogram datasheet,
section 3.4), and that run was stopped in detailed routing to free the
machine for the run on the new RTL. The fourth run (commit ec48143) had a
worst setup slack of -0.05 ns after global routing, on the path from
``tdc_hst_valid`` to ``hst_tdc_pop``, where the engine forms its FIFO pop
from the FIFO's valid flag. The finished fourth run routes every net
without a DRC violation, meets hold at both corners and the recovery of
the unit reset (0.35 ns), and misses setup at the slow corner by 0.798 ns
on a path from the input ``tdc_hst_valid[5]`` to the first engine stage
(``g_eng[5].u_eng/hst_eng_evt_half_s1``). That input is the FIFO's valid
flag of ``mdt_tdc``, decoded from its pointers, so it keeps the 5 ns input
budget. The table gives this run in place of the second, and ``mdt_hst``
is listed after four runs with -0.798 ns as its best figure. A registered
valid flag in the FIFO, or an input class for it with the decode delay
of the driver, is the next change, and neither is made.
