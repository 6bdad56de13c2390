# Meerschaum-DTOF

Meerschaum-DTOF is a 16-channel direct time-of-flight histogramming and
ranging processor written in Verilog-2005 for IHP SG13G2 at 80 MHz. It fires
the laser, builds 2,048-bin histograms of 12-bit counts in ping-pong SRAM,
corrects first-photon pile-up, correlates each channel with a single-pulse
filter or a coded template, reports up to four echoes per channel and writes
128-bit point records to a memory ring over AXI4.

```
 TDC x16 ──> mdt_tdc ──> mdt_hst (32 banks, ping-pong) ──> lane 0 ──┐
               ^            │ readout + clear             └> lane 1 ─┤
 laser <── mdt_seq <──> mdt_sch (ownership, snapshots, jobs)         v
 APB4  <──> mdt_reg (registers, template, statistics, IRQ)       mdt_wr ──> AXI4

 lane: mdt_pil ─> mdt_fir ─> mdt_ffw ─> mdt_xsp ─> mdt_fiv ─> mdt_pk
```

## 1 Features

- 16 TDC channels with gating, bin mapping (125 ps to 1 ns bins), first-photon
  or multi-event acquisition, 16-entry FIFOs and drop, rate and
  out-of-gate counters.
- One increment engine per channel with a pending-increment merge table,
  counts saturating at 4,095, clear behind readout and a reset sweep.
- Laser sequencer with period, shot count, LFSR dither and shot timeout,
  frame admission under a latency backlog rule and stall counting.
- Per-frame setting snapshots with CFG_LOCK, buffer ownership FREE, ACQ,
  DRAIN, READY and PROC, two processing lanes with channel, template and
  flush jobs.
- Streaming Coates pile-up correction with reciprocal and log tables, dead-bin
  and clamp handling and a median background.
- 16-tap matched filter (PULSE) or radix-2^2 SDF forward and inverse
  transforms of 256 to 2,048 points with a conjugate template product (CODED).
  Every channel and template gets its own halving plan from bounds known
  before its first sample, so full-scale and low-count histograms keep their
  precision. The template is normalized and the inverse carries three
  fraction bits.
- Peak detection with a segment-wise threshold, a detection floor in photons,
  separation, the four largest echoes in range order, parabolic interpolation
  to 1/256 bin, SNR, the channel's gain exponent and flags.
- APB4 register file with shadowed settings, two template buffers in one
  two-port RAM, statistics whose clear copies every counter into a snapshot
  register on the same edge, and one level interrupt.
- RUN and STOP at the ports: a STOP cancels every frame whose first fire
  has not been issued, and every request that can meet another on a
  register or a frame has its outcome stated against the port edges.
- AXI4 64-bit write master with up to eight bursts outstanding.

## 2 Documents

The datasheet is in `doc/`: the interface specification (ports, contracts,
register map, records, ring and interrupts), the microarchitecture, the
synthesis and timing report, the layout report, the gate-level simulation
report, the verification plan with its coverage report, the lane model
notes, one datasheet per unit group in `doc/units/`, the design review table
and the known issues.

## 3 Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
OpenSTA with the IHP SG13G2 cell and SRAM views for the self-test of the
timing checks, Icarus Verilog for `make gls` and, for the flow targets, the
OpenROAD flow with the IHP SG13G2 platform. NumPy and SciPy are used by the
float models. Where ccache is installed, the Verilator builds compile
through it. The make files find the PDK through `PDK_ROOT` (the SRAM
views that `make lint`, `make ram-check` and the flow targets read) and the
OpenROAD flow scripts through `FLOW_HOME`. The equivalence proof of a
waived mutant uses Yosys `equiv_make` and SymbiYosys in place of eqy,
because eqy takes the inputs of its partitions as free and the mutant is
equivalent only on reachable states (Verification Plan, section 8.5.2).

Test command: `make check`, which runs `make lint`, `make elab`, the three
proofs of `make formal`, the self-check of the bit-exact transforms model,
the self-tests of the synthesis area report, of the timing checks of `make
sta` (`make sta-selftest`) and of the test runner's verdicts, `make
ram-check`, every test case with line and cover-point coverage, `make
coverage-report` and `make mutants`, prints the wall time of each step and
ends with a line `N passed, N failed`. Every case runs with seed 1 of the
random initial state, and the CODED top-level cases with seeds 1 and 2.
`.ci/run` installs the Python packages and ccache and calls it. `make
check-seeds` runs seed 2 of every other case, without coverage, and ends
with its own tally. It is not part of CI and must pass before every
landing that changes RTL. On commit c55c7f1, whose RTL is the present RTL,
it ended with 284 passed, 0 failed and the known failure
`top.dark_tail_512` with its matched signature, in 21 minutes on four
cores.

`make check` runs all of its steps under one job server with one job per
core, as `nproc` reports, so that the Verilator builds, the test runner and
the mutants share the cores instead of each taking all of them. The top
bench build and the longest top-level cases start first, and the mutant
queue starts with the proof of the waived row and the baselines. Each
mutant runs only its cases in `dv/mutants/cases.tsv`, and each baseline the
cases that its unit's rows list. Every Verilated bench is compiled through
ccache with its cache in the build folder, so a mutant compiles little more
than the C++ that its fault changes. CI allows 100 minutes on two cores
(`taskset -c 0,1 bash .ci/run`), and the aim is half an hour on eight.
Under `taskset -c 0,1`, `.ci/run` on a fresh clone of commit 1669afe took
96 minutes (5,766 s in `make check`) against the 100 allowed, with another
check run on the other six cores for its first 33 minutes, and ended with
345 passed, 0 failed. On commit b6968cd, `.ci/run` under `taskset -c 2-7`
(six cores) beside that run took 35.5 minutes (2,126 s in `make check`)
and ended with 345 passed, 0 failed, the 11 listed known failures reported
with their matched failure lines and not counted. Coverage passed, 30
mutants were killed and one is waived. The commits between them change
only the timing checks of `make sta`, their self-test cases and documents
(known issue K10).

The following table lists the make targets.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation build, slang on the synthesis build with the SRAM macro views |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level case; `make test-<bench>` runs one bench; `SEEDS="1 2"` runs each case with several seeds, `TEST_LIST` runs the cases given |
| `make check-seeds` | seed 2 of every case that `make check` runs with seed 1 alone, with its own tally (outside CI, before every landing that changes RTL) |
| `make coverage` | every case built with Verilator line and user coverage, merged and reported per unit, the listed known failures included (they run to their end before they fail); the report names the cases merged and fails below 90 % of lines or branches, on a cover point not hit, or when a case that was run left no coverage file |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` for the units in `dv/mutants/enabled_units.txt`, each applied to a copy and run against its cases in `dv/mutants/cases.tsv`, after one run of those cases on an unmutated copy; a kill needs a case that passed there; each copy is verilated from its own source, and its compile takes the objects that its fault leaves unchanged from the compiler cache |
| `make formal` | SymbiYosys proofs of the increment merge, of buffer ownership and template reads, and of the pile-up saturation invariants (`make formal-hst`, `make formal-sch`, `make formal-pil`) |
| `make sdf-sqnr` | correlation SQNR per transform size, worst of five histograms, and the low-count figures |
| `make sqnr-templates` | the correlation SQNR of the bit-exact transforms model per template class (random binary, balanced codes of long chips, periodic templates) on 200 full-scale random histograms, worst and pooled; fails on a crash, a missing figure or the random binary class below 55 dB at 2,048 points (outside CI) |
| `make chain-bound`, `make coded-study` | the statistical error bound of the transform chain against the bit-exact chain model, and the lane model's study of an exact refinement of CODED selections on the stimulus of the CODED top-level cases, which the RTL does not have yet (Lane Model Notes, section 6; outside CI) |
| `make top-latency` | latency of every frame of the latency cases |
| `make synth`, `make synth-report`, `make sta` | the OpenROAD flow's synthesis from `syn/config.mk`, area per unit (with `MDT_UNIT` set, the totals of a run of that unit or layout block), and OpenSTA at the slow and fast corners before placement, with recovery from the reset synchronizer to the unit reset stages and from each stage to its reset pins on ideal reset nets; with `MDT_UNIT` set, `make sta` times the netlist of that unit alone from its `rst_n` port (outside CI) |
| `make mul-study` | the multiplier mapping options on one 19 x 18 multiplier, synthesized and timed (outside CI) |
| `make pnr`, `make pnr-report` | the OpenROAD flow to layout, one unit at a time from `syn/config.mk` and `syn/mdt_top.sdc`, because the whole block is far above what the flow routes in a few hours; the transforms are laid out as twelve blocks at 2,048 points (control modules, plan engine, stages and twiddle slots, `PNR_SDF_BLOCKS`), which hold every path of the full size apart from the wires between blocks (Layout, section 5.1); the report prints cells, area, utilization, worst setup and hold slack at both corners, unrouted nets and DRC count per unit (outside CI; only part of the design is laid out, known issue K6) |
| `make ram-check` | the two-port and single-port SRAM macro wrappers (256x32) in Icarus with the PDK's SRAM models: writes and reads after reset, no two-port write lands in reset or in the first cycle after it, the single-port write of that cycle lands (part of `make check`; needs Icarus and the PDK's SRAM views, as `make lint` does) |
| `make gls` | the netlist of `make synth` in Icarus with the IHP SG13G2 cell and SRAM models: reset from X, then one PULSE and one CODED frame against the reference model's records, with every flip-flop without reset and every SRAM word started from a random value (`GLS_SEED`, default 1) (outside CI) |

## 4 Measured results

The following figures were measured by the named targets. Misses are
listed in the known-issues document. Since the release RTL of commit
cac5787 the scheduler flushes a template job fed to a lane with no channel
(commit 4190626, Design Review, CR-25), CLR_STAT copies the counters into
the SNAP_* registers (`mdt_reg`, `mdt_reg_stat`) and a STOP cancels the
frames not yet fired (`mdt_sch`, `mdt_seq`). The internal signals of the
transforms, of `mdt_xsp` and of the histogram engines were renamed, and
`make equiv-names` proves each renamed module equivalent to its RTL before
the rename (Layout, section 1.1). Figures that name commit cac5787 or
955dc2c were measured before these changes. Since commit 4517482 every
unit has its own reset stage, `mdt_hst` takes its drain status from a
register and `mdt_reg` holds a RUN written in the reset sweep. Synthesis,
timing and gate-level simulation were run again on commit 6125930, whose
RTL is the present RTL. The layout row names the commit of each run.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency at 2,048 bins in either mode, from the last accepted timestamp to the last AXI write response (the frame record's) | at most 21,500 cycles | PULSE: 21,197 cycles worst (dark last shot), 20,799 (late foreign photon). CODED: 20,789 cycles worst (coded_mask_2048_multi, first frame with its template job). Seed 1 on commit 955dc2c (release RTL), and the same figures in the earlier runs (PULSE with seeds 3 to 6 on commit 590c61c, both modes with seed 1 on commit 557ebcd) | `make top-latency` (cases of `make test-top`) |
| Latency at 512 bins in either mode, from the last accepted timestamp to the last AXI write response | at most 6,000 cycles | PULSE: 5,837 cycles worst (dark last shot). CODED: 5,565 cycles worst (coded_short, first frame with its template job), 5,432 (coded_mask_512_multi). With three dark shots at the end of each frame, 7,234 cycles (worst of four frames, known issue K3). Seed 1 on commit 955dc2c (release RTL), and the same figures in the earlier runs (PULSE with seeds 3 to 6 on commit 590c61c, both modes with seed 1 on commit 557ebcd) | `make top-latency` (cases of `make test-top`) |
| Correlation SQNR against float64 on full-scale random MULTI_EVENT histograms with AUTO set, 256-sample random binary template at +-32,767 (the requirement names no template) | at least 55 dB at every FFT size | 68.4, 64.9, 60.8 and 59.0 dB at 256, 512, 1,024 and 2,048 points, worst of five histograms, bench seed 1, commit fb77241, and the same figures on commits 955dc2c and 4517482. 58.1 dB at 2,048 points, worst of 200 histograms with 40 templates (pooled 64.7 dB), seed 1 of `make sqnr-templates` on the bit-exact model, commit eca2663. Periodic templates and codes of a few long chips reach less: worst of 200 histograms at 2,048 points 55.1 dB with balanced codes of 32 chips of 8 bins, 53.7 dB with 16 chips of 16 bins, 48.4 and 50.6 dB with period 2 and period 4, and 27.6 dB with period 2 at 256 points (Transforms datasheet, section 9) | `make sdf-sqnr`, `make sqnr-templates` |
| Correlation SQNR, 2,048-bin low-count histograms (400 shots, 50-photon echo) | none | 45.0 dB MULTI_EVENT, 68.7 dB FIRST_PHOTON, commits fb77241, 955dc2c and 4517482 | `make sdf-sqnr` |
| Pile-up output against float64 | within 2 LSB | 1.033 LSB worst over the 359,220 live bins compared at the unit outputs (seed 1, commit 955dc2c, release RTL), 1.027 LSB over 354,736 bins on commit 06b1ab9. 1.065 LSB over every pair at S = 4,095 in the bench's model of the arithmetic (both commits) | `make run-pil.sweep` (part of `make test-pil`) |
| Events lost at 16 channels, one event per 4 cycles each with 4-event bursts, all on one bin | none | none in the `hst` cases at the specified rate and in `top.rate_burst` (1,920 events a frame on each of the 16 channels). Seed 1 on commit 955dc2c (release RTL), seeds 3 to 6 on commit 590c61c (`top.rate_burst`) and seeds 1 and 2 in `.ci/run` on commits 1205d3a and 9ac81ef | `make test-hst`, `make run-top.rate_burst` |
| Histogram totals against accepted events | equal exactly | every bin read equals the scoreboard's count of accepted events in every `hst` case, and CH_RATE of every channel equals the 1,920 events sent a frame in `top.rate_burst`. Seed 1 on commit 955dc2c (release RTL) and seeds 1 and 2 in `.ci/run` on commits 1205d3a and 9ac81ef | `make test-hst`, `make run-top.rate_burst` |
| Range within 1/16 bin of the float model, detections at peak SNR of 10 or more, misses printed | at least 99 % of detections | PULSE: 100 % in every top-level case (2,048-bin FIRST_PHOTON 100 of 100, 512-bin 131 of 131, seeds 3 to 6, commit 590c61c). Peak unit 384 of 384 (commits a8f2cf7 and 955dc2c). CODED lane model 150 of 150 (commit fc947cd). CODED top level 93.5 % to 98.4 % with 0/1 and +-A codes of equal chips (seeds 1 and 2 in `.ci/run` on commits 1205d3a and 9ac81ef), 98.4 % to 100 % with zero-sum templates of balanced codes (four of eight cases below 99 %, seeds 1 and 2, commit fc552d5) and 99.5 % with chips of random height (commit 590c61c). Every CODED miss is a selection that the chain's error bound can turn, none a flat top or other (known issue K8). The same figures with seed 1 on the RTL of this release; rounding to the grid of exact values was worked out and is not built, because the chain's error is above half the grid in every miss (Transforms datasheet, section 7.2) | `make test-top`, `make test-pk`, `make test-lmodel` |
| Code coverage of the shipped RTL | 90 % of lines and of branches, every exclusion with a reason, every cover point of the test plan | 99.5 % of lines (1,873 of 1,882), 99.7 % of branches (1,248 of 1,252), every cover point hit, from 335 coverage files of 310 cases (seed 1, and seeds 1 and 2 of the 25 CODED top-level cases), the eleven listed known failures included with their matched failure lines (`.ci/run` on a fresh clone of commit b6968cd, and the same on 1669afe under `taskset -c 0,1`) | `make check` (instrumented runs, then `make coverage-report`) |
| Mutants, one-line RTL faults (deliberate test bugs) | 30 faults, each caught by its test or proved equivalent, at most two waived | 35 rows, of which 4 are retired and 31 run: 30 killed, each by its case in `dv/mutants/cases.tsv` after that case passed on the unmutated unit, and 1 (M16) waived as proved equivalent on its mutated copy (`.ci/run` on fresh clones of commits b6968cd and 1669afe) | `make mutants` |
| Synthesis, IHP SG13G2 | none | 838,124 cells, 97,079 flip-flops, 20.66 mm2 with 7.82 mm2 of SRAM macros (commit 6125930, the present RTL; 839,777 cells on commit 4517482 before the unit reset stages) | `make synth`, `make synth-report` |
| Setup slack of register paths before placement, 80 MHz | 3 ns (margin before placement, Synthesis and Timing, section 3) | 3.707 ns slow corner, 9.015 ns fast corner, no register path under 3 ns. Worst port path 1.827 ns (penable to pslverr). No untimed path apart from the waived SRAM test inputs, the flop-input checks of `mdt_reg` and `mdt_wr` pass. Reset tree: the synchronizer drives the 18 unit reset stages and nothing else, the 14,133 reset pins behind them each have one stage as their source, recovery 11.806 ns worst at both parts (slow corner), removal 0.157 ns slow and -0.083 ns fast (listed, no rule before placement). Commit 6125930 with the checks of commit 78fc202 (Synthesis and Timing, sections 3.3 and 3.7) | `make sta` |
| Layout at 80 MHz, slow and fast corners, separate minimum and maximum delays on every port | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | Met: `mdt_xsp` (ff43497, second run, worst setup 0.263 ns and hold 0.166 ns), `mdt_pk` (ff43497, worst setup 0.032 ns on the reset recovery and hold 0.048 ns), `mdt_fir`, `mdt_seq`, `mdt_pil`, `mdt_reg` and `mdt_sch` (ff43497), and all twelve blocks of the transforms: the plan engine `sdf_plan` (915bd48), the control blocks `sdf_ffw_ctl` and `sdf_fiv_ctl` (4565536), the feedback stages `sdf_ffw_bf6`, `sdf_ffw_bf9` and `sdf_ffw_bf10` and the twiddle slot `sdf_ffw_tw4` (955dc2c), and `sdf_fiv_bf6`, `sdf_fiv_bf10` (second run), `sdf_ffw_tw3`, `sdf_fiv_tw3` and `sdf_fiv_tw4` (cc60fb4), whose RTL has changed since only by the signal renames that `make equiv-names` proves equivalent; worst setup 0.170 ns and worst hold 0.115 ns of these runs. The RTL of every unit has since gained its local reset stage (commit c79f218) and `mdt_reg` the STATUS.RUNNING hold of a RUN taken in the sweep, and the units above were not laid out again. Met on commit c79f218, the first with the unit reset stages: `mdt_wr` (sixth run, worst setup 0.026 ns and hold 0.218 ns, 20,820 cells; its fourth run on 6a198d8 had missed setup by 0.144 ns and hold by 0.339 ns). Missed: `mdt_tdc`, listed after three runs: every net routed, no DRC violation, hold met, setup -0.111 ns at the slow corner on the input path from `seq_acq` (third run, c79f218, with the unit reset stage, whose recovery meets by 6.84 ns; the first two runs, 1e4b2ae and 4189a80, missed by 0.489 ns and 0.143 ns on the recovery of the unit reset). `mdt_hst`: the first two runs missed by 1.793 ns and 1.051 ns on the recovery of the unit reset, the third (c79f218) was stopped in detailed routing after -1.93 ns on the combinational drain status path after global routing, and the fourth run on the registered drain status (ec48143), listed after four runs, routes every net without a DRC violation, meets hold and the reset recovery and misses setup by 0.798 ns at the slow corner on the input path from `tdc_hst_valid` (Layout, section 6, known issue K6) | `make pnr`, `make pnr-report` |
| Gate-level simulation, netlist of `make synth` | one top-level test passes, and started from X in Icarus every control output is known after reset | Reset from X passes, and the PULSE and CODED frames pass with every record bit-exact, with the 82,926 flip-flops without reset and the SRAM words starting from random values of seed 1 as in the RTL run (netlist of commit 6125930, the present RTL, bench of commit ad14c66, 1,529 s; Gate-Level Simulation, sections 3.1 and 4). Started from X, the frames test stopped at cycle 2,494 on X pessimism of the cell models on the netlist of commit 4517482 and has not been run from X since (known issue K13) | `make gls` |
| Check run, `make check` through `.ci/run` | at most 100 minutes on two cores, aim of half an hour on eight | 96 minutes (5,766 s in `make check`) under `taskset -c 0,1` on a fresh clone of commit 1669afe, 345 passed, 0 failed, with another check run on the other cores for its first 33 minutes. 35.5 minutes (2,126 s) under `taskset -c 2-7` on commit b6968cd beside it, 345 passed, 0 failed. Earlier: 82 minutes on two cores (commit f7fdbb3), 22.5 minutes on eight idle cores (commit ac1429a) (known issue K10) | `.ci/run` |

Known issues, including missed targets, are listed in the known-issues
document in `doc/`.
