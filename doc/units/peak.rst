=========================================
Meerschaum-DTOF Peak Detection Datasheet
=========================================

1 Design
========

``mdt_pk`` is the last stage of a lane. It takes the correlation stream of
one channel at a time, compares every lag with a threshold made from the
channel's background, keeps the local maxima that pass, separates them by
CFG_PK_SEP bins, and turns the first four into echo records with an
interpolated range, the amplitude and the signal to noise ratio. A channel
with no echo gives one no-echo record.

The unit has three parts:

* ``mdt_pk_thr`` computes the 16 segment thresholds of a channel from the
  channel summary of ``mdt_pil`` and the filter weights of ``mdt_fir``. It
  works while the previous channel streams and writes a table with two
  banks, one per channel in flight.
* The detection pipeline in ``mdt_pk`` keeps a three-sample window of the
  data samples, tests each lag, applies the lag limits and the separation
  rule, and issues at most one echo a cycle to the record pipeline.
* The record pipeline interpolates with ``mdt_div``, forms the SNR with a
  second ``mdt_div``, and holds a channel's records in an output queue until
  the channel's last sample has been seen, because the ASAT flag covers the
  whole channel.

``mdt_sqrt`` (pipelined square root) and ``mdt_div`` (pipelined restoring
divider) are both one result bit per stage with a valid pipeline and a
pass-through tag.

2 Ports
=======

The ports are those of the lane units in the Microarchitecture document,
section "Lane units". The following table lists them.

================ ===== ============ ===========================================
Port             Dir   Width        Description
================ ===== ============ ===========================================
clk              in    1            clock
rst_n            in    1            reset, active low
fiv_valid        in    1            correlation sample valid
fiv_data         in    18           correlation sample, signed
fiv_sb           in    MDT_SB_W     side-band of the sample
pil_info_valid   in    1            channel summary valid (pulse)
pil_info         in    MDT_PINFO_W  channel summary
fir_info_valid   in    1            filter weights valid (pulse)
fir_info         in    MDT_FINFO_W  W1, W2 and weight length
sch_snap         in    2 x 332      frame snapshots, slot 0 in the low half
pk_rec_valid     out   1            record valid
pk_rec_data      out   128          record
pk_rec_last      out   1            last record of the channel
================ ===== ============ ===========================================

Only samples of job type DATA are used. Template and flush samples are
ignored, and gaps are allowed anywhere in the stream.

3 Arithmetic
============

This section defines every result of the unit bit-exactly. All quantities
are integers. ``floor`` rounds toward minus infinity, ``a >> s`` is a
floor division by 2^s (arithmetic for signed values), ``isqrt(x)`` is the
largest integer r with r^2 <= x, and ``satW(x)`` clamps x to the range of a
W-bit two's complement number (signed) or of W bits (unsigned), as stated.

3.1 Inputs
----------

The following table names the inputs of a channel. The snapshot fields are
taken from the slot named by the summary's ``snap`` bit, which equals the
slot of the channel's samples.

========== =================================================================
Symbol     Definition
========== =================================================================
n          log2 N = 8 + size code, N = CFG_BINS
S          CFG_SHOTS (1 to 4,095)
K          CFG_PK_K as an 8-bit integer (U4.4, so K/16 sigmas)
SEP        CFG_PK_SEP
CODED      CFG_MODE bit 0
bg         pil_info ``bg``, 20-bit unsigned (U12.8)
D_s        pil_info ``dseg`` field s, 12-bit unsigned, s = 0 to 15
W1         fir_info W1, 24-bit signed
W2         fir_info W2, 40-bit unsigned
L          fir_info weight length, 9-bit unsigned
W          window length: L in CODED mode, 16 in PULSE mode
W'         max(W, 1), used wherever the window enters a lag rule
c[k]       the channel's k-th data sample, 18-bit signed, k = 0 to N-1
========== =================================================================

3.2 Gain exponent
-----------------

The path gain is G = 2^e. In PULSE mode e = -CFG_FIR_SHIFT. In CODED mode::

    e = n - 2 pop(CFG_SCALE_FWD[n-1:0]) - CFG_SCALE_XSP - pop(CFG_SCALE_INV[n-1:0])

where pop counts the set bits, so only the bits of stages active at N count.
e lies between -53 and 11.

3.3 Channel terms
-----------------

The mean term is kept in correlation units with 8 fractional bits::

    M    = bg * W1                         (exact, signed)
    mean = sat36(M * 2^(e + 4))            (e + 4 < 0: M >> -(e + 4); signed 36 bit)

The variance term is split into a channel root and a segment factor. The
product P = bg * W2 (exact, below 2^60) is normalized to 28 bits by an even
shift::

    x    = the smallest integer x >= 0 with P < 2^(28 + 2x)
    r0   = isqrt(P >> 2x)                  (14 bits)
    y    = x + e                           (signed)

3.4 Segment thresholds
----------------------

For each segment s = 0 to 15::

    R_s     = floor(S * 2^16 / D_s)        (D_s > 0; D_s = 0 gives 2^28 - 1, forced)
    f_s     = isqrt(R_s)                   (14 bits, 256 sqrt(S / D_s))
    sigma_s = sat32u(floor(r0 * f_s * 2^y))
    T_s     = sat18((mean + ((K * sigma_s) >> 4)) >> 8)

The background bg counts photons per bin with 8 fractional bits, while the
samples carry 16 units per photon (U12.4), so the mean term is 16 G bg W1
and one Poisson standard deviation of the filtered samples is
16 G sqrt(bg W2 S / D_s). CFG_PK_K therefore counts whole standard
deviations. sigma_s is 16 G sqrt(bg W2 S / D_s) in correlation units with 8 fractional bits,
truncated at the two square roots and the final shift. T_s is the integer
threshold in correlation units, saturated to -131,072 .. 131,071, the
range of the samples.

3.5 Local maxima
----------------

A lag k uses the segment::

    seg(k) = min(k + W' - 1, N - 1) >> (n - 4)

and is a candidate when every condition below holds:

* c[k] > T_seg(k),
* k = 0, or c[k] >= c[k-1],
* k = N - 1, or c[k] > c[k+1],
* not (CODED and k > N - L),
* not (pil_info ``dead`` and k + W' >= first_dead).

A missing neighbour at lag 0 or at lag N - 1 counts as passed. A lag is an
edge when k = 0, k = N - 1, or (PULSE and k > N - 16). Two candidates are
always at least two lags apart.

3.6 Separation and echo order
-----------------------------

The candidates are taken in ascending lag with a pending candidate p
(initially none) and an echo count (initially 0):

#. While the count is 4 every candidate is ignored.
#. With no pending candidate, the candidate becomes pending.
#. A candidate m with lag(m) - lag(p) < SEP replaces p only if c(m) > c(p).
   On a tie p stays, so the nearer maximum wins.
#. A candidate m with lag(m) - lag(p) >= SEP makes p an echo (index = the
   count, then the count is incremented) and becomes pending itself, unless
   the count has reached 4.
#. After lag N - 1 a pending candidate becomes an echo if the count is
   below 4.

Echoes are therefore in ascending range, at least SEP lags apart, and at most
four. The rule is applied in stream order, so a maximum dropped in favour of
a larger pending one does not suppress later maxima.

3.7 Interpolation and range
---------------------------

For an echo at lag k with a = c[k-1], c0 = c[k] and b = c[k+1]::

    u      = |b - a|
    v      = 2 c0 - a - b                  (v >= u and v >= 1)
    q      = floor((256 u + v) / (2 v))    (0 to 128)
    offset = q if b >= a, else -q
    range  = 256 k + offset                (U11.8, 19 bits)

q is 128 u / v rounded half up, so the offset is the parabolic vertex
(b - a) / (2 v) in 1/256 bin rounded half away from zero. An edge echo has
offset 0.

3.8 SNR
-------

With sigma_s of the echo's segment::

    num = 256 c0 - mean                    (signed)
    snr = 0                                if num <= 0
        = 65,535                           if num >= 256 sigma_s
        = floor(256 num / sigma_s)         otherwise

snr is U8.8, (c0 - 16 G bg W1) / (16 G sqrt(bg W2 S / D_s)).

3.9 Flags and records
---------------------

The following table gives the record flags. Every record of a channel
carries HSAT, CLAMP, ASAT, NOTPL and NOBG of the channel. EDGE belongs to
one echo.

====== ==== ===================================================================
Flag   Bit  Set when
====== ==== ===================================================================
EDGE   0    the echo's lag is an edge (section 3.5), offset 0
HSAT   1    pil_info ``hsat``
CLAMP  2    pil_info ``clamp``, and always together with NOBG
ASAT   3    OR of ``fiv_sb`` asat over the channel's N data samples, 0 in a frame without a template
NOTPL  4    snapshot NOTPL bit
NOBG   5    pil_info ``nobg``
====== ==== ===================================================================

A channel with NOTPL or NOBG set reports no candidate and gives one no-echo
record. Any other channel gives its echoes, or one no-echo record when it
has none.

The record fields follow the Interface Specification, section "Records".
An echo record has type 1, the channel of the samples, the echo index, the
flags, the snapshot FRAME number, snr, range and amplitude c0 (18-bit signed
in bits 113:96). A no-echo record has type 2, index 0, the flags and the
FRAME number, and zero snr, range and amplitude. Every other bit is zero.
The last record of a channel has ``pk_rec_last`` set.

4 Pipeline and timing
=====================

The following table lists the stages a sample and an echo pass through.

=========== ================================================================
Stage       Work
=========== ================================================================
s1          input register, DATA samples only
window      lag counter, three-sample window, threshold table read
s2          threshold, neighbour, lag-limit and dead-window tests
s3          separation rule and echo count, echo issue
r0 to r3    interpolation operands, sigma (multiply and shift), SNR range
            check
divide      ``mdt_div`` for the offset (8 stages) and the SNR (16 stages),
            side by side
queue       8-entry output queue, record packing, output register
=========== ================================================================

The threshold engine starts a channel when its summary and weights are at
the queue heads and a table bank is free. It forms M and P one bg bit a
cycle (20 cycles), feeds the 16 ratios S 2^16 / D_s into a 28-stage
``mdt_div`` and the normalized P into a 14-stage ``mdt_sqrt``, and writes
one table entry (T_s and f_s) a cycle as the roots leave the square root.
A bank is released to the engine when the channel's last lag has been
tested.

The summary of a channel must reach ``mdt_pk`` at least 120 cycles before
the channel's first data sample, and the weights no later than the summary.
In the lane both arrive about N - 64 cycles ahead. At most two summaries and
two weight sets may wait. The engine is busy for 64 cycles a channel, and
the case ``late_info`` runs 16 channels back to back with every summary 122
cycles ahead (both measured by ``make test-pk``).

A channel's records are held until its last sample has been tested, because
ASAT covers the whole channel. They then leave at most one a cycle, the
last of them at most 31 cycles after the channel's last sample (measured by
``make test-pk``).

5 Divider and square root
=========================

``mdt_div`` computes floor(dividend / divisor) and the remainder with one
restoring step a stage. It has QUOTIENT_W stages, takes one operation a
cycle and returns it QUOTIENT_W cycles later with its tag. The caller must
keep dividend >> QUOTIENT_W below the divisor, so the quotient fits. A zero
divisor gives an all-ones quotient. ``mdt_sqrt`` computes floor(sqrt(x)) of a
RADICAND_W-bit value with one root bit a stage, RADICAND_W / 2 stages.

The following table lists the parameters.

========== ========== ========================================================
Block      Parameter  Meaning
========== ========== ========================================================
mdt_div    DIVIDEND_W dividend width
mdt_div    DIVISOR_W  divisor and remainder width
mdt_div    QUOTIENT_W quotient width and stage count
mdt_div    TAG_W      width of the tag carried with the operation
mdt_sqrt   RADICAND_W radicand width (even), root width RADICAND_W / 2
mdt_sqrt   TAG_W      width of the tag
========== ========== ========================================================

The following table lists the ports of ``mdt_div``. ``mdt_sqrt`` has the
same pattern with ``sqrt_in_valid``, ``sqrt_radicand``, ``sqrt_in_tag``,
``sqrt_out_valid``, ``sqrt_root`` and ``sqrt_out_tag``.

============== ===== =========== =============================================
Port           Dir   Width       Description
============== ===== =========== =============================================
clk            in    1           clock
rst_n          in    1           reset, active low, clears the valid pipeline
div_in_valid   in    1           operation valid
div_dividend   in    DIVIDEND_W  dividend
div_divisor    in    DIVISOR_W   divisor
div_in_tag     in    TAG_W       tag
div_out_valid  out   1           result valid, QUOTIENT_W cycles later
div_quotient   out   QUOTIENT_W  quotient
div_remainder  out   DIVISOR_W   remainder
div_out_tag    out   TAG_W       tag of the result
============== ===== =========== =============================================

The unit uses three dividers: 28/12 bits with 28 stages for the ratios, 27/21
bits with 8 stages for the offset and 46/32 bits with 16 stages for the SNR.

6 Verification
==============

The unit bench ``pk`` drives ``mdt_pk`` with channel jobs and compares every
record bit for bit with a transaction-level model written from section 3.
Flush and template samples with random contents and side-band, random gaps
and random idle bus values are mixed into the stream. The bound checker
``mdt_pk_chk`` asserts range order within a channel, the echo index, at most
four echoes, one ``pk_rec_last`` per data job, threshold banks ready at each
channel's first sample, at most two waiting summaries, and one issue a
cycle. The bench ``pk_arith`` checks ``mdt_div`` in four shapes and
``mdt_sqrt`` in two against integer arithmetic.

The following table lists the cases.

================= ===========================================================
Case              Stimulus
================= ===========================================================
single            one interpolated peak
double            maxima inside and beyond CFG_PK_SEP, larger one winning
tie               equal maxima inside CFG_PK_SEP, two-sample plateau
many              six peaks and a chain of 127 maxima, four echoes kept
edges             lag 0, lag N - 16, above N - 16 and lag N - 1 in PULSE,
                  lag 0 and N - 1 in CODED
coded_lag         CODED maxima at N - L and above, L = 0
dead              dead window k + W >= first_dead
nobg, notpl       no-echo records with CLAMP and NOBG, or NOTPL
flags             HSAT, CLAMP, ASAT in mid channel, on the first and on the
                  last sample, four early echoes held for a late ASAT
snr               thresholds and SNR inside the U8.8 range
formula           model thresholds against the real-valued formula, 1 %
random_N          random settings and data around the thresholds, every N
random_gaps       60 % gaps
random_mixed      sizes changing between frames, weights two jobs ahead
random_coarse     samples within a few steps of the threshold, many ties
b2b_256           16 channels back to back at N = 256, no gaps
b2b_fir_early     the same with the weights two channels ahead
late_info         the same with every summary 120 cycles ahead
reset_mid         reset in mid channel, then a clean run
float             range against parabolic interpolation on float64 samples
================= ===========================================================

The float case uses Gaussian and triangular pulses of 1 to 4 bins width at
random sub-bin positions with a peak SNR of 10 to 40, at every N. The float
model takes the strongest local maximum above the threshold and its
parabolic vertex. The requirement is a range within 1/16 bin on at least
99 % of the detections. Measured by ``make run-pk.float``: 384 detections,
384 within 1/16 bin, no miss, worst error 0.0025 bin.

7 Limits
========

The following list gives behaviour that verification should expect and
that differs from a plain reading of the detection rules.

* The separation rule works in stream order against one pending maximum
  (section 3.6). A maximum dropped in favour of a larger pending one does
  not suppress later maxima, and in a chain of rising maxima closer than
  CFG_PK_SEP only the last survives. A height-ordered search (as in SciPy
  ``find_peaks`` with ``distance``) can keep a different set in such chains.
* A CODED maximum at lag 0 does not look at c[N - 1], although the
  correlation is circular. It is reported as an edge.
* The mean and sigma terms saturate at 36 and 32 bits (section 3.3 and
  3.4), far above any threshold inside the 18-bit sample range. Only a
  strongly negative mean term (a template with a negative sum and a large
  background) can differ from the real-valued formula there.
* The unit does not stall the stream. A summary that arrives later than
  section 4 allows leaves the channel with the previous bank's thresholds,
  and the bound checker reports it.
