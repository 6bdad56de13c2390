=========================================
Meerschaum-DTOF Gate-Level Simulation
=========================================

1 Flow
======

The synthesized netlist of ``mdt_top`` is simulated with the IHP SG13G2
cell models and the functional views of the SRAM macros. The netlist is the
output of ``make synth`` (Yosys in the OpenROAD flow, before placement), so
the simulation has no delays and no timing checks. It checks the mapping,
the macro connections and the reset behaviour of the gates. ``make sta``
checks setup, and recovery on an ideal reset net, on the same netlist
before placement with ideal clocks (Synthesis and Timing, section 3). Hold
and removal are timed only in the layout runs, after the clock tree is
built (Layout, section 2), and only part of the design has been laid out
(known issue K6).

``make gls`` simulates the shipped top (``MAX_BINS`` 2048) from the netlist
that ``make synth`` leaves in ``FLOW_DIR``. When that netlist is missing,
``make gls`` runs ``make synth`` first, which takes over half an hour. An
existing netlist is used as it is, and a warning is printed when an RTL
file is newer than the netlist. With ``GLS_MAX_BINS`` set to another value
a reduced top is synthesized from the working tree into
``$(BUILD)/gls/flow``.

Note that the reduced top is not smaller. At ``MAX_BINS`` 256 the histogram
banks and several lane buffers fall below the 4,096-bit limit of the RAM
wrappers and become flip-flops. At commit bfeea76 the netlist grew from
822,278 to 1,167,824 cells. The gate-level runs therefore use the shipped
top.

The following table lists the targets. Every target writes under
``$(BUILD)/gls``.

============================ ==================================================
Target                       Action
============================ ==================================================
``make gls``                 ``gls-reset`` and ``gls-frames``, one verdict each
``make gls-netlist``         netlist preparation, cell count
``make gls-expect``          the testbench with the reference model on the RTL,
                             writes the expected records of both frames
``make gls-reset``           reset from X on the netlist in Icarus
``make gls-frames``          the PULSE and the CODED frame on the netlist, in
                             the simulator named by ``GLS_FRAME_SIM``
``make gls-cells``           every Verilator cell model against the kit's model
                             of the same cell, in Icarus
============================ ==================================================

The following table gives the variables of the gate-level targets.

=================== =============================================== ==========
Variable            Meaning                                         Default
=================== =============================================== ==========
``GLS_MAX_BINS``    ``MAX_BINS`` of the netlist and of the expected 2048
                    records
``GLS_NETLIST``     netlist to simulate                             see above
``GLS_FRAME_SIM``   simulator of the frames, ``icarus`` or          icarus
                    ``verilator``
``GLS_TIMEOUT``     limit of one simulation run, in seconds         7200
``GLS_SEED``        seed of the start values of the Icarus frames   1
=================== =============================================== ==========

2 Netlist and Models
====================

The netlist is copied into ``$(BUILD)/gls/netlist.v`` by
``dv/gls/gls_netlist.py``, which adds ``MAX_BINS`` to the netlist's
``mdt_top`` as a parameter without function, set to the value of the
synthesis run. The testbench sets ``MAX_BINS`` by a defparam, which then
elaborates against the netlist as it does against the RTL.

Icarus reads the kit's cell models (``sg13g2_stdcell.v`` and its UDPs) with
``-gno-specify``. The delayed signals of the timing checks then become
copies of the cell inputs, which section 3.1 relies on. Verilator does not
take the kit's sequential UDPs, so its cell models are written from the
typical Liberty view by ``dv/gls/gls_cells.tcl`` (Yosys ``read_liberty``).
``make gls-cells`` compares each of them with the kit's model, exhaustively
for combinational cells and with 400 random steps for flip-flops and
latches. Both simulators read the SRAM macros from the kit's Verilog views
with ``FUNCTIONAL`` defined, which selects the behavioural core without
timing checks.

3 Checks
========

The testbench ``tb_mdt_gls`` drives the ports of ``mdt_top`` with two
frames of 256 bins and six shots on every channel, one in PULSE mode and
one in CODED mode with a seven-chip template. It runs in two forms.

* With the reference model (``MDT_GLS_MODEL``, Verilator only), the laser
  and TDC models of the top-level bench drive the block and every record is
  compared with the frame reference model. A run on the RTL writes the
  expected records to a file.
* Without the model, a directed driver places the same events and the
  records are compared with that file. This form also runs in Icarus.

The following table lists the checks of ``make gls``.

=============== ======== =====================================================
Check           Run      Passes when
=============== ======== =====================================================
``gls.reset``   Icarus   every flop and RAM word starts X (no random initial
                         state), every control output (``laser_fire``,
                         ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
                         ``pready``, ``pslverr``, ``irq``) is low on every
                         edge in reset, known and at its reset value on the
                         edges after the release and known on every edge to
                         the end of the run, ``ID``, ``STATUS`` and
                         ``IRQ_STATUS`` read their reset values and the reset
                         sweep ends after 1,024 cycles
``gls.frames``  Icarus   random start values (section 3.1) and the same
                         reset checks, then both frames
                         give every record and the frame record bit-exact
                         (stall count excepted), the interrupt, the
                         statistics and the channel counters as expected
=============== ======== =====================================================

A run passes when the simulator exits with 0, prints ``GLS PASS`` and never
``GLS FAIL``. ``make gls`` ends with a line ``gls: N passed, N failed``.

3.1 Start Values
----------------

The Icarus frames run starts every flip-flop without reset and every SRAM
word at a random 0 or 1, as the RTL run does with Verilator's random
initial values. ``dv/gls/gls_init.py`` lists the ``sg13g2_dfrbpq`` cells
whose ``RESET_B`` is tied to a tie-high cell and the macros of the netlist,
and writes an include for the testbench into ``$(BUILD)/gls``. On the
netlist of commit 6125930 it lists 82,926 flip-flops and 47,104 words in
73 macros. The
frames run passes ``+gls_seed``, and the testbench prints the count and
the seed on a ``GLS random start values`` line. The reset run gets no
seed, so it still starts from X, and the testbench stops if a reset check
is given one.

A force on the cell's ``Q`` does not change the state of the kit's UDP, so
the include forces the cell's internal ``delayed_D`` over the first clock
edge and releases it 1 ns after that edge, before any output is sampled.
Icarus merges ``delayed_D`` with the net on ``D``, so the force holds that
net and all its loads, and flip-flops that share a ``D`` net start with the
same value. The macro words and read registers are written directly in the
behavioural cores.

Without the random start the netlist of commit 4517482 stopped the frames
run on cycle 2,494 with ``m_axi_awvalid`` unknown. The sorted segment registers
of the background estimate (``pil_sorted`` in ``mdt_pil_bg``) have no
reset. The RTL ignores the slots that have not been written
(``slot >= pil_kept_base``), but synthesis merged that test into the
compare, so an unknown slot gave an unknown select in gates. With any
known slot values the mapped cone gives the RTL's decision, which a
three-valued evaluation of the cone with 200 random fills confirmed. The
unknown otherwise passed through the background median into the
threshold table of ``mdt_pk`` and out to the AXI valid.

4 Results
=========

The following table gives the runs on the netlist of commit 590c61c at
``MAX_BINS`` 2048 (839,814 cells with 73 SRAM macros), measured by
``make gls`` on a shared machine of 8 cores under a load of 6 to 27, with
a second Icarus run of the same netlist beside the frames. Icarus takes
about 2 minutes to load the netlist before the first cycle.

=============== ======== ======= ========== ==================================
Check           Run      Cycles  Wall time  Result
=============== ======== ======= ========== ==================================
``gls.reset``   Icarus   1,037   180 s      pass
``gls.frames``  Icarus   8,769   1,858 s    pass
=============== ======== ======= ========== ==================================

Both frames give every record and the frame record bit-exact, 24 records
in the PULSE frame and 29 in the CODED frame, with a stall count of 0 in
each. The expected records were written by ``make gls-expect`` on the RTL
of the same commit and are identical to those of commit bfeea76, so the
change of section 4.1 leaves every result unchanged.

``make gls`` took 2,126 s of wall time in all (35 minutes), so it stays
outside CI. Icarus ran at about 5 cycles a second on
this netlist after loading it.

``make gls`` on the netlist of commit ee5c25d (838,168 cells, with the
pin-group registers of the SRAM wrappers) ended with 2 passed, 0 failed.
The reset check passed and both frames gave every record and the frame
record bit-exact. It took 2,800 s of wall time on the shared machine. Only
the end figures of this run were kept.

The following table gives ``make gls`` on the netlist of the release RTL
(commit cac5787, 837,016 cells with 73 SRAM macros, Synthesis and Timing,
section 2.4), on the shared machine beside eight layout runs.

=============== ======== ======= ========== ==================================
Check           Run      Cycles  Wall time  Result
=============== ======== ======= ========== ==================================
``gls.reset``   Icarus   1,037   208 s      pass
``gls.frames``  Icarus   8,769   2,263 s    pass
=============== ======== ======= ========== ==================================

Both frames give every record and the frame record bit-exact, 24 records
in the PULSE frame and 29 in the CODED frame, with a stall count of 0, and
``make gls`` ended with 2 passed, 0 failed after 2,726 s.

The following table gives ``make gls`` on the netlist of commit 6125930
(838,124 cells with 73 SRAM macros, Synthesis and Timing, section 2.5),
whose RTL is the present RTL with a reset stage in every unit, with the
random start values of section 3.1 (seed 1) and the testbench of commit
ad14c66, on an 8-core machine beside other simulations.

=============== ======== ======= ========== ==================================
Check           Run      Cycles  Wall time  Result
=============== ======== ======= ========== ==================================
``gls.reset``   Icarus   1,038   116 s      pass
``gls.frames``  Icarus   8,770   1,245 s    pass
=============== ======== ======= ========== ==================================

Both frames give every record and the frame record bit-exact, 24 records
in the PULSE frame and 29 in the CODED frame, with a stall count of 0.
``make gls`` ended with 2 passed, 0 failed after 1,529 s, which includes
the RTL run for the expected records and the Icarus build of 63 s. The
reset check sees ``pready`` and ``m_axi_bready`` low on edges 2 to 4 after
the release and high on edge 5, the other control outputs low, and
STATUS.SWEEP high in a read ending on edge 1,027 and low in one ending on
edge 1,030, as Interface Specification, section 3.1, gives them. The same
runs on the netlist of commit 4517482, before the unit reset stages,
passed with 1,037 and 8,769 cycles and the earlier reset edges.
``make gls-frames GLS_SEED=2`` on the netlist of commit 6125930 passed as
well, with every record of both frames bit-exact in 8,770 cycles
(1,155 s).

4.1 Unknowns from the Feedback Memories
---------------------------------------

The feedback memories of the butterfly stages (``mdt_sdf_bf``) have no
reset. Stages 0 to 6 hold them in flip-flops and stages 7 to 10 in SRAM
macros. On the netlist of commit bfeea76 the CODED frame stopped with
``m_axi_awvalid`` unknown on cycle 6,817, before any of its records was
compared.

The output samples of the inverse transform of lane 0 turned unknown on
cycle 6,640 and the records of the lane on cycle 6,811. The unknown began in
the least significant bit of the real part in the flop memory of stage 0 of
that transform (``fb_mem``), whose tail is read as the kept sample before it
is ever written. In the fill phase the RTL keeps the input sample and
ignores the old memory value, but synthesis merged that selection into the
rounding and saturation logic, so the old value reached the kept bit on
several paths that join again. In gates an unknown old value therefore gave
an unknown kept bit, while every known old value gives the input sample. The
stage 0 memory feeds itself, so the unknown was never cleared. It stayed in
the lowest bit of stages 0 to 6 through the PULSE frame, whose records do
not use the transforms, and spread to whole samples once the butterflies
computed in the CODED frame. The macro stages also gave unknown read data on
their first fill.

Three checks showed that this was gate-level pessimism and not a fault of
the design.

- The 433-cell input cone of that memory bit, evaluated with two-valued
  random inputs limited to the fill phase, always gave the stage input
  and never depended on the old memory value (17,570 cases).
- With the RTL everywhere except the inverse transform of lane 0, the
  same unknown appeared. With the netlist of single butterflies swapped
  into the RTL, it did not, so the SRAM models were not its cause.
- In Verilator with random initial values, every one of 43 seeds (100 to
  160) that ran through both frames of the RTL gave both frames
  bit-exact.

Since commit 590c61c, a stage that is not yet primed takes zero as its
kept sample. The flop stages select zero in place of the memory tail, and
the macro stages select zero in place of the read word, with the primed
flag delayed along the two cycles of the read. Once a stage is primed,
the words it reads were written in its fill phase.
The netlist of that commit passes both frames (table above). The change
adds 17,536 cells, all in the 44 butterfly stages, and 185,007 um2 of
cell area (1.5 %), from the ``make synth-report`` tables of the two
commits.

5 Limits
========

* The netlist is taken before placement. Buffers, clock tree and hold
  fixes of layout are not simulated, and no delays are annotated.
* The SRAM views are functional. Their read-during-write and timing
  behaviour beyond the behavioural core is not checked.
* The Verilator route (``GLS_FRAME_SIM=verilator``) did not complete on
  the shipped top. Its front end held 7.5 GB after 3.5 minutes and was
  stopped, so no speed was measured for it.
* With Verilator's random initial values the output of the reset
  synchronizer can start low, so no falling edge reaches the asynchronous
  resets of the units, and their flops keep random values until the first
  clock edge. The TDC contract checker therefore ignores fires while
  ``rst_n`` is low. Before it did, 18 of 61 seeds (100 to 160) of the
  testbench on the RTL saw a random fire at the first edge and stopped at
  the first real fire. With the hold-off, seeds 1, 2 and 100 to 117 pass
  both frames.
