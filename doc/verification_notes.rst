=========================================
Meerschaum-DTOF Lane Model Notes
=========================================

1 Lane model
============

The package ``mdt_lane_model_pkg`` (``dv/model/mdt_lane_model_pkg.sv``) is a
bit-exact, transaction-level model of one processing lane. It takes one job
at a time as plain arrays and returns arrays and records. It is written from
the Arithmetic sections of the Lane Front, Transforms and Peak Detection
datasheets and from the Interface Specification, section "Records". No RTL
body was read to write it. The pile-up tables and the twiddle table are
regenerated from their formulas inside the package.

The following table lists the entry points.

========================= =====================================================
Function                  Result
========================= =====================================================
``lm_cfg``                frame settings, ``from_snap()`` and ``to_snap()``
                          use the snapshot offsets of ``mdt_defs.vh``
``lm_coates``             one live bin of the Coates correction, with asat
``lm_pil``                corrected bins, per-bin asat and the channel summary
                          (``pack_info()`` gives the ``pil_info`` word)
``lm_fir``                PULSE filter output of one data job
``lm_pulse_weights``      W1, W2 and length 16 of the snapshot coefficients
``lm_template_job``       template spectrum as stored by ``mdt_xsp``, the
                          template saturation flag, W1, W2 and L
``lm_data_bound``         sum bound S of a data job from the accepted count
                          and the early shots
``lm_data_plan``          forward and inverse masks, product shift and gain
                          of a CODED data job, with AUTO set or clear
``lm_ffw``                forward transform of one job, stream order
``lm_xsp``                spectrum product of one data job
``lm_fiv``                inverse transform, natural order
``lm_coded``              CODED correlation of one data job
``lm_history_job``        history of one CODED data job (h' and t[n]),
                          study only (section 6)
``lm_nom_bound``          nomination bound Bn of a channel, study only
``lm_xcorr``              exact correlation X[k] from a history, study only
``lm_peak``               thresholds, echoes and the packed records, refined
                          when given a history
``lm_channel``            the whole lane for one data job, refined only when
                          given an ``lm_refine_set`` with ``enable`` set
========================= =====================================================

The exact refinement of CODED channels is modelled for study and is not
built in the RTL. It is off unless a caller passes an ``lm_refine_set``
with ``enable`` set, so ``lm_channel`` and ``lm_peak`` give by default the
records of the present RTL, which the lane bench compares bit-exactly.
Only the cases ``refine`` and ``study`` turn it on.

The transform stages are evaluated on the N positions of one job. A stage
with delay D returns the sum of positions i and i + D at position i and the
difference at position i + D, which is the order in which the feedback
memory delivers them to the next stage. Side-band asat travels with each
position. In PULSE mode the transforms are exact delays, so the model skips
them.

Code that also imports ``mdt_dv_pkg`` should call the functions with the
package scope, because both packages hold the shared localparams.

2 Self-test
===========

The bench ``lmodel`` (``dv/model/tb_lane_model.sv``) compares the model with
float64 arithmetic written independently in the bench. The cases coates and
sqnr also feed a deliberately wrong result (a 3 LSB error, a correlation
shifted by one lag) to their own check and fail if it is accepted.

The following table lists the cases.

================ ==============================================================
Case             Check
================ ==============================================================
coates           every pair h + e <= 4,095 at S = 4,095 and 200,000 random
                 pairs within 2 LSB of -16 S ln(1 - h/D), the case S = 620,
                 h = 619, D - h = 1 gives 63,783
pil              48 first-photon channels at every size in both modes, every
                 live bin within 2 LSB of float64, clamp, dead, dseg and hsat
                 recomputed, background within 33 LSB (U12.8) of the float
                 lower median, directed clamp, all-early and hsat channels
fir              40 jobs with random coefficients, data and shifts, exact
                 against real arithmetic, saturation and asat
ffw              random, signed and constant blocks at every size, spectrum
                 within 8 LSB (rms 2 LSB) of the DFT, inverse within 8 LSB
                 of the float IDFT, asat on an unscaled full-scale block
sqnr             256-chip random binary template, five full-scale random
                 histograms per size, correlation SQNR at least 55 dB with
                 the plan of each job, no saturation on constant
                 full-scale and single-bin worst cases
peak_rules       separation, tie, plateau, first four, edges, dead-bin
                 window, CODED lag limit, NOTPL and NOBG records, field
                 packing, thresholds against the float formula
peak_pulse       48 PULSE channels, ranges within 1/16 bin of the float64
                 parabolic vertex on 99 % of echoes with float SNR >= 10
peak_coded       the same for 48 CODED channels
lowcount         N = 2,048, 400 shots, ambient 0.01 photons a bin and shot,
                 one 50-photon echo, seven-pulse and one-chip codes in both
                 modes with 12 channels each, CODED ranges within 1/16 bin
                 on 99 % of echoes with float SNR >= 10
snapshot         settings round trip through the snapshot bus
refine           the refinement rules of section 6.1 on hand-made histories
                 with a one-sample template, so X[k] = h'[k] and every
                 expectation is worked by hand: an exact tie inside SEP that
                 the streaming values rank the other way, a tie for the
                 fourth place, a three-sample plateau, a table overflow at
                 C = 4 with COVF, a lag more than Bn below the threshold,
                 the exact threshold at g = F - 2, Bn with its gain and
                 FIRST_PHOTON terms, and the history values
================ ==============================================================

The bench also has the case ``study``, which is not part of ``make test``
and is driven by ``make coded-study`` (section 6.2).

The following table gives the figures measured by ``make test-lmodel`` at
commit fc947cd. Every case passed.

==================================== ==========================================
Figure                               Value
==================================== ==========================================
Coates worst error, S = 4,095        1.0649 LSB at h = 437, D - h = 259
SQNR, worst of five, 256 points      80.0 dB
SQNR, worst of five, 512 points      75.5 dB
SQNR, worst of five, 1,024 points    72.3 dB
SQNR, worst of five, 2,048 points    70.0 dB
PULSE ranges beyond 1/16 bin         0 of 168
CODED ranges beyond 1/16 bin         0 of 150
low-count ranges beyond 1/16 bin     0 of 7
==================================== ==========================================

The following table gives the ``lowcount`` figures of the same run per code
and mode. SQNR is that of the chain against the float correlation, and an
echo counts as found when a reported lag lies within 2 bins of it.

==================== ============ ========= ========== ============ =========
Code                 Mode         SQNR      SQNR       Echo found   Ranges
                                  worst     mean                    checked
==================== ============ ========= ========== ============ =========
seven pulses         MULTI_EVENT  60.8 dB   61.8 dB    6 of 12      0
seven pulses         FIRST_PHOTON 73.4 dB   73.7 dB    0 of 12      0
one chip             MULTI_EVENT  49.7 dB   50.3 dB    12 of 12     7
one chip             FIRST_PHOTON 78.3 dB   78.8 dB    9 of 12      0
==================== ============ ========= ========== ============ =========

The PULSE peak cases take the smallest FIR shift that leaves the channel
free of arithmetic saturation, the way firmware would. The CODED cases use
the per-job scaling with AUTO set. The thresholds use the model's own
background, so the float side of the peak cases checks the threshold
arithmetic and the ranges, not the background estimate.

3 Lane against model
====================

The bench ``lvm`` (``dv/model/tb_lane_vs_model.sv``) drives ``mdt_lane``
with a hand-built lane stream and compares every record bit-exactly with
``lm_channel``. Each frame writes its snapshot slot, sends a template job
when a CODED frame needs one, one data job per channel and the flush job. A
slot is rewritten only after every record of the frame that last used it has
arrived. Every bit of every record is compared, the ASAT flag of a NOTPL
record included (case Q1 below).
The plusarg ``+trace`` prints the first and last sample of every job.

The following table lists the cases.

======== =====================================================================
Case     Frames
======== =====================================================================
pulse    eight PULSE frames, every size in both pile-up modes
coded    the same in CODED mode
mixed    eight PULSE, NOTPL and CODED frames interleaved, 20 % input gaps.
         The last is a NOTPL frame at 256 points with AUTO clear, no
         forward halving and 2,000 shots, whose data saturate the forward
         transform, and the case fails if the model finds no such channel
auto     seven CODED frames at N = 1,024 with AUTO toggled and the masks and
         peak settings changed, a template job wherever the stored spectrum
         is stale, 10 % input gaps
random   16 frames of random size, mode and settings on random channels,
         new template samples every fifth frame, 15 % input gaps
select   spikes on a dark background that leave more than four maxima,
         in PULSE frames at 256 and 1,024 points, a FIRST_PHOTON frame and
         a CODED frame at 512 points
======== =====================================================================

The following table gives the results of ``make JOBS=2 TEST_JOBS=2
test-lvm`` (seed 1) at commit 3bfab04. Every record arrived, in the
expected number and order, and no bound checker fired. ``SEEDS="1 2 3"
make run-lvm.mixed`` passed with the same records for each seed, and in
each the model found the forward transform saturated on both channels of
the last NOTPL frame. A copy of the model that keeps in NOTPL records the
ASAT of its own forward transform, built in a separate build folder and not
committed, failed mixed (seed 1) on exactly those two records, with flags
18 expected and 10 seen.

======== ======= ==========
Case     Records Mismatches
======== ======= ==========
pulse    52      0
coded    60      0
mixed    38      0
auto     45      0
random   148     0
select   40      0
======== ======= ==========

4 Datasheet questions
=====================

Each case gives the input, what the text allows and what the model assumes.

Q1. NOTPL record ASAT.
   A CODED frame prepared without a valid template still streams its data
   through ``mdt_ffw``, ``mdt_xsp`` and ``mdt_fiv``. ``mdt_xsp`` then
   multiplies by template RAM contents that are undefined after reset, so
   the asat side-band of these samples carries no meaning. The Interface
   Specification, section 7, and the Peak Detection datasheet, section 3.9,
   make ASAT 0 in every NOTPL record. The model gives ASAT 0 in every NOTPL
   record and the lane bench compares the flag like every other bit. The
   last frame of the mixed case saturates the forward transform on NOTPL
   data, so the flag is checked on samples that carry asat. The model stops
   with an error when asked for a CODED channel with neither a template nor
   NOTPL, because the preparation rule never produces one.

Q2. CLAMP without a clamp bin.
   Every shot early (S = 100, early = 100, every h = 0) makes bin 0 dead, so
   m = 0 and NOBG is set while ``pil_info`` clamp is 0. The Peak Detection
   datasheet row "pil_info clamp, and always together with NOBG" can be read
   as "NOBG implies CLAMP" or as a statement that clamp always brings NOBG,
   which is not true for a clamp in the last segment. The model follows the
   block decisions (one no-echo record with CLAMP and NOBG), so
   CLAMP = clamp OR nobg and this record has flags 0x24.

Q3. NOTPL bit in a PULSE snapshot.
   The scheduler sets NOTPL only for CODED frames, but the Peak Detection
   datasheet takes the flag and the no-candidate rule from the snapshot bit
   in either mode. The model uses the snapshot bit as it stands.

Q4. First dead bin after a clamp on the last bin.
   A clamp on bin N - 1 leaves no dead bin. The model reports dead = 0 and
   first_dead = 0, excludes segment 15 for the clamp, and applies no
   dead-bin window in ``mdt_pk``, so a maximum next to the clamp bin can be
   reported.

Q5. FIR asat of the sample that saturates.
   The Lane Front datasheet ORs the unit's saturation "of any earlier
   sample of the same job" into the side-band, and separately says a
   limited sample sets asat. The model sets asat on the limited sample and
   keeps it to the end of the job. Records see only the OR over the channel,
   so the two readings give the same records.

5 Known issues and weaknesses
=============================

No NumPy cross-check of the model was written. The float64 references are
real-valued SystemVerilog in the bench.

The ``lowcount`` case judges the range of every echo that is reported at
float SNR 10 or more, which were only 7 in the run of section 2. It does
not require the echo to be found. With the seven-pulse code the 50-photon
echo was found in 6 of 12 MULTI_EVENT channels and in none of the 12
FIRST_PHOTON channels.

The float side of the peak cases uses the model's background and the
model's choice of lag. A wrong background or a missed maximum is caught by
the ``pil`` and ``peak_rules`` cases and by the lane bench, not by the range
comparison.

The model evaluates a job alone. Effects that depend on neighbouring jobs
(priming after reset or after a size change, the twiddle slot contention
while a frame of the other parity drains) are outside it and are checked
only by the lane bench and the unit benches.

6 Study of exact CODED refinement
=================================

Revision 4 of the architecture moves every CODED selection from the
streaming correlation to exact time-domain correlation values at a few
nominated lags, so that exact and near ties are decided as the float
model decides them. The RTL does not contain it. The lane model carries the
refinement so that its constants (the history fraction bits F, the table
size C and the nomination bound B_N) can be chosen before the RTL is
written. This section gives the rules the model applies, how the study is
run and its figures. The figures were measured with the model and driver
of the commit that adds this section.

6.1 Model of the refinement
---------------------------

The following table lists the constants of the refinement and their
values in ``lm_refine_set``. Every one of them can be swept by the study.

================ ===================== ==========================================
Constant         Value                 Meaning
================ ===================== ==========================================
F                4 (``LM_HIST_F``)     extra fraction bits of the history
C                8 (``LM_REFINE_CAP``) entries of the candidate table
N_B              256, 256, 512, 512    size term of B_N at 256 to 2,048 points
                 (``LM_NOMB_*``)
G_B              22 (``LM_NOMB_GAIN``) gain term of B_N
COVF             bit 6                 record flag of a channel whose candidate
                 (``LM_RFLAG_COVF``)   table overflowed
================ ===================== ==========================================

**History.** A MULTI_EVENT bin holds 2^F times its 16-bit sample. A live
FIRST_PHOTON bin holds the ideal value round(2^(4 + F) S ln(D / (D - h)))
of ``lm_hist_ideal``, the clamp bin holds 65,535 2^F and a dead bin 0. The
template history holds the committed template samples t[n] before
normalization. ``lm_coates_hist`` (``dv/model/mdt_lane_model_hist.svh``)
computes a table-based value at F = 4 that was written for a pile-up
datapath which is not built. No RTL computes it, so it stands as the
model's definition of the proposed history value. The case ``refine``
holds it within 1 LSB of the ideal value at three points, and the study
uses it only in the set ``table value``. Every F figure below uses the
ideal value.

**Exact correlation.** With L the template length::

    X[k] = sum over n = 0 to L - 1 of t[n] h'[(k + n) mod N]

The streaming sample c[k] approximates X[k] 2^(g - F), with g the
channel's gain exponent.

**Nomination bound.** In sample LSB::

    Bn   = min(B_N + E, 131,071)
    B_N  = N_B                              when H_x >= 1
    B_N  = max(N_B, 2^(g - e_t + G_B))      when H_x = 0
    E    = 0 in MULTI_EVENT, 2^max(0, g + r) in FIRST_PHOTON
    r    = ceil((msb(3 W2) + 1) / 2)

H_x is the number of forward halvings of the data job and e_t the template
shift. E covers the rounding of the 16-bit FIRST_PHOTON samples that the
transforms take, summed under the template.

**Nomination and table.** A CODED channel without NOTPL and NOBG nominates
lag k when the lag limit and the dead window of the Peak Detection
Datasheet, section 3.5, pass and::

    c[k] + Bn > T_seg(k)
    k = 0,     or c[k] + 2 Bn >= c[k-1]
    k = N - 1, or c[k] + 2 Bn >  c[k+1]

Nominated lags enter a table of C entries in lag order. When a lag is
nominated with the table full, the entry with the smallest c[k] of the
C + 1 leaves (the later of equal ones), and COVF is set. Under the drop
rule, which is the default, a lag that left takes no part in the
decisions. Under the streaming rule (``keep_streaming``) it is decided on
its streaming values scaled to the units of X.

**Final selection.** For every entry X[k-1], X[k] and X[k+1] are computed.
An entry is a candidate when X[k] 2^(g - F) > T_seg(k) without rounding,
X[k] >= X[k-1] (or k = 0) and X[k] > X[k+1] (or k = N - 1). Separation and
the four echoes then follow section 3.6 of the Peak Detection Datasheet
over the whole table, with X in place of c.

**Echo values.** With a = X[k-1], c0 = X[k] and b = X[k+1]::

    u    = |b - a|
    v    = 2 c0 - a - b
    s    = max(0, msb(v) - 26)
    q    = floor((256 (u >> s) + (v >> s)) / (2 (v >> s)))
    amp  = sat18(floor(X[k] 2^(g - F)))

The offset, range and SNR follow sections 3.7 and 3.8 with this q and amp.
For 18-bit values s is 0, so the rule equals the streaming one.

6.2 Running the study
---------------------

``make coded-study`` is not part of ``make check``. It builds the
``lmodel`` and top-level benches, runs the 15 CODED top-level cases that
write stimulus files (``coded_2048``, ``coded_512``, the five
``coded_auto_`` cases and the eight ``coded_zs_`` cases) with seed 1 so
that each leaves ``stim_<case>.txt`` and ``float_<case>.txt`` in the
``top`` folder of the build, and then runs ``dv/model/coded_study.py``.
Several of these cases fail their float check on the present RTL (known
issue K8), so their verdicts are ignored. ``STUDY_CASES`` restricts the
run to fewer cases. The driver can also be run by hand, with ``--runs``
naming any folder that holds the two files of each case, and
``--capacity`` runs only the sets of sections 6.4 and 6.5.

For each case the driver rebuilds the histograms of every frame from the
two files, writes a job file of refinement sets and channels, runs the
bench case ``study`` on it and scores the records of each set with the
float check ``mdt_float_model.py``. The bench passes every channel once
through the transforms and then through ``lm_peak`` under each set. The
statistics sets also compute X at every lag, to report the largest
streaming error and any exact candidate that was not nominated. The run
prints one line per case and set, a summary table and ``STUDY DONE``. A
missing stimulus or frame file, a failed bench run or an unparsed float
check prints ``STUDY FAILED`` and exits with status 1.

The seed changes only the initial state and not the photon stimulus
(Verification Plan, section 6.1), so the 15 cases give one stimulus each.
``make chain-bound`` checks the rule for B_N against every AUTO plan.

6.3 History fraction bits
-------------------------

The following table gives the float detections within 1/16 bin for each
F, with every nominated lag refined (no capacity limit), measured by
``make coded-study`` on the commit that adds this section. The streaming column is the
present RTL and equals the float check of the top-level runs.

======================== ========= ========= ========= ========= ========= ========= ========= =========
Case                     Streaming F = 0     F = 1     F = 2     F = 3     F = 4     F = 5     F = 6
======================== ========= ========= ========= ========= ========= ========= ========= =========
coded_2048               201/215   215/215   215/215   215/215   215/215   215/215   215/215   215/215
coded_512                270/281   281/281   281/281   281/281   281/281   281/281   281/281   281/281
coded_auto_1024_multi    189/192   192/192   192/192   192/192   192/192   192/192   192/192   192/192
coded_auto_256_multi     196/200   200/200   200/200   200/200   200/200   200/200   200/200   200/200
coded_auto_1024_graded   191/192   192/192   192/192   192/192   192/192   192/192   192/192   192/192
coded_zs_256_multi       225/226   226/226   226/226   226/226   226/226   226/226   226/226   226/226
coded_zs_512_multi       179/181   181/181   181/181   181/181   181/181   181/181   181/181   181/181
coded_zs_1024_multi      189/192   192/192   192/192   192/192   192/192   192/192   192/192   192/192
coded_zs_2048_multi      190/192   192/192   192/192   192/192   192/192   192/192   192/192   192/192
coded_auto_2048_first    182/185   183/185   185/185   184/185   185/185   184/185   184/185   185/185
coded_auto_512_first     252/256   254/256   256/256   255/256   256/256   256/256   256/256   256/256
coded_zs_256_first       52/52     52/52     52/52     52/52     52/52     52/52     52/52     52/52
coded_zs_512_first       64/65     64/65     65/65     65/65     65/65     65/65     65/65     65/65
coded_zs_1024_first      141/141   141/141   141/141   141/141   141/141   141/141   141/141   141/141
coded_zs_2048_first      158/158   158/158   158/158   158/158   158/158   158/158   158/158   158/158
======================== ========= ========= ========= ========= ========= ========= ========= =========

Every MULTI_EVENT case reaches 100 % at every F, because its history is
2^F times the samples. With the ideal value, F = 1 is the smallest F that
keeps every FIRST_PHOTON case at 99 % or more. A table-based history value
can only be held to about 1 LSB, so the study also moved every live
FIRST_PHOTON value by -1, 0 or +1 LSB at random, with two seeds. The
following table gives the lower count of the two seeds.

======================== ============== ============== ==============
Case                     F = 2, +-1 LSB F = 3, +-1 LSB F = 4, +-1 LSB
======================== ============== ============== ==============
coded_auto_2048_first    183/185        183/185        184/185
coded_auto_512_first     250/256        254/256        255/256
coded_zs_256_first       52/52          52/52          52/52
coded_zs_512_first       65/65          65/65          65/65
coded_zs_1024_first      139/141        141/141        141/141
coded_zs_2048_first      158/158        158/158        158/158
======================== ============== ============== ==============

F = 4 is the smallest F that keeps every FIRST_PHOTON case at 99 % or
more with the history value within 1 LSB of the ideal value.

6.4 Nomination bound
--------------------

A single B_N a size at or above the statistical bound B of the Transforms
Datasheet, section 7.1, cannot work. The largest B over the AUTO plans is
224,803 LSB at 256 points and 226,470 LSB at 2,048 points. It belongs to a
data job of a single event against a full-scale 256-chip template, which
has no forward halving, and a bound of that size would nominate every
lag. With at least one forward halving B is small, and without one it
halves with every step of g - e_t. The following table gives the largest
B of each group, from ``make chain-bound`` on the commit that adds this section, which fails
when any plan lies above the B_N of section 6.1.

======= ============ ===== ======================= ============
N       Largest B,   N_B   Largest B, H_x = 0 and  Largest B,
        H_x >= 1           2^(g - e_t + 22) <= N_B H_x = 0
======= ============ ===== ======================= ============
256     153.5 LSB    256   234.8 LSB               224,803 LSB
512     229.0 LSB    256   240.0 LSB               226,138 LSB
1,024   301.4 LSB    512   451.4 LSB               226,138 LSB
2,048   452.7 LSB    512   452.5 LSB               226,470 LSB
======= ============ ===== ======================= ============

Plans with AUTO clear were not searched. Over the 864 CODED channels of
the study at F = 4, the largest distance between a streaming sample and
X 2^(g - F) was 86.0 LSB (Bn 1,024 LSB), and the largest fraction of the
channel's Bn was 0.109, 41.7 of 384 LSB (``make coded-study``, statistics
set). No exact candidate was left unnominated.

6.5 Table size
--------------

The following table gives the nominations per channel over the 864 CODED
channels at F = 4 (``make coded-study``, statistics sets), with B_N of
section 6.1 and, for comparison, with Bn taken as the power of two at or
above B of the channel's own plan.

======================= ======= =============== ======
Bound                   Largest 99th percentile Median
======================= ======= =============== ======
B_N of section 6.1      282     256             61
channel's own plan      111     106             36
======================= ======= =============== ======

Most nominations are genuine sidelobes of the code above the threshold,
so a tighter bound does not remove them, and no table that the cycle
budget allows holds them all. The following table gives the detections
within 1/16 bin at F = 4 for C = 8, 16 and 32 under the drop rule and
under the streaming rule (``make coded-study``). Only the cases in which
some C loses a detection are listed.

======================== ======== ========= ======== ========= ======== =========
Case                     C = 8,   C = 8,    C = 16,  C = 16,   C = 32,  C = 32,
                         drop     streaming drop     streaming drop     streaming
======================== ======== ========= ======== ========= ======== =========
coded_2048               199/215  212/215   215/215  215/215   215/215  215/215
coded_512                269/281  277/281   280/281  280/281   281/281  281/281
coded_auto_1024_multi    130/192  191/192   186/192  192/192   192/192  192/192
coded_auto_1024_graded   91/192   191/192   166/192  192/192   192/192  192/192
coded_zs_1024_multi      178/192  191/192   192/192  192/192   192/192  192/192
coded_zs_2048_multi      183/192  190/192   192/192  192/192   192/192  192/192
coded_zs_512_multi       180/181  181/181   181/181  181/181   181/181  181/181
coded_auto_256_multi     199/200  200/200   200/200  200/200   200/200  200/200
coded_auto_512_first     156/256  253/256   221/256  255/256   256/256  256/256
coded_zs_2048_first      157/158  158/158   158/158  158/158   158/158  158/158
======================== ======== ========= ======== ========= ======== =========

Under the drop rule C = 32 is the smallest power of two that keeps every
case at 99 % or more. Under the streaming rule C = 16 does (worst
``coded_auto_512_first`` at 255/256 and ``coded_auto_2048_first`` at
184/185), and C = 8 does not. The drop rule also loses whole channels by
its eviction order. A plateau of equal streaming values wider than C
keeps its earliest C lags, while its only exact maximum can be its last
lag, and then every echo of the channel is lost.

6.6 Refinement cycles
---------------------

The cycle count assumes a correlator that reads one history word of 8
samples a cycle, takes ceil((L + 9) / 8) words and 4 more cycles for each
refined lag, and loses one cycle in eight words to the history write of
the next channel, which the last channel of a frame does not see. The
following table gives the worst case, worked from that rule and not
measured, because no correlator is built. The budgets are those of
revision 4 of the architecture.

====== ================== ================== ================= ==================
C      256 points         512 to 2,048       last channel at   last channel at
       (budget 240)       points, L = 256    512 (budget 380)  2,048 (budget 650)
====== ================== ================== ================= ==================
8      329 (L = 249)      338                304               304
16     640 (L = 241)      676                608               608
====== ================== ================== ================= ==================

Neither C meets the 256-point budget with the longest legal template, and
C = 16 misses the last-channel budgets at 512 and 2,048 points with
L = 256. With templates up to 64 samples, which is what every study case
uses, C = 16 fits (244 cycles for the last channel at 512 points).

6.7 Decisions for the next design step
--------------------------------------

The rule as first written (drop rule, C = 8) meets neither the accuracy
target nor, with long templates, the cycle budget. The RTL of the
refinement waits for these decisions:

- Lags beyond the table. Either they are decided on their streaming
  values with C = 16, or they are dropped with C = 32. With the drop rule
  the eviction order must also change, so that a plateau wider than C
  keeps its last lag.
- Cycle budget for templates longer than 64 samples. Either the
  refinement is bounded in time and the entries it does not reach are
  decided on their streaming values, or the correlator is made wider. The
  study has no case with a template longer than 64 samples, so the
  accuracy of a time-bounded refinement is not measured.
- The plan-dependent B_N of section 6.1, which the specification must
  state, with a closed form or table for plans with AUTO clear, which no
  check covers yet.
