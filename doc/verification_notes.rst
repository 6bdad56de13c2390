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
``lm_peak``               thresholds, echoes and the packed records
``lm_channel``            the whole lane for one data job
========================= =====================================================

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
================ ==============================================================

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
