=========================================
Meerschaum-DTOF Peak Detection Datasheet
=========================================

1 Design
========

``mdt_pk`` is the last stage of a lane. It takes the correlation stream of
one channel at a time, compares every lag with a threshold made from the
channel's background, keeps the local maxima that pass, separates them by
CFG_PK_SEP bins, and turns the four largest of the remaining maxima into
echo records in range order, with an interpolated range, the amplitude and
the signal to noise ratio. A channel with no echo gives one no-echo record.

The unit has four parts, one module each:

* ``mdt_pk_thr`` computes the 16 segment thresholds of a channel from the
  channel summary of ``mdt_pil``, the filter weights of ``mdt_fir`` and the
  gain exponent of ``mdt_ffw``. It works while the previous channel streams
  and writes a table with two banks, one per channel in flight.
* ``mdt_pk_cand`` keeps a three-sample window of the data samples, tests each
  lag, applies the lag limits and the separation rule, keeps the four
  largest survivors and issues them after the channel's last sample.
* ``mdt_pk_rec`` forms the interpolation and SNR operands of each echo,
  collects the two quotients and queues the records.
* ``mdt_pk`` connects them and holds the one ``mdt_div`` of the unit, which
  the threshold ratios, the interpolation offsets and the SNR share.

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
fir_info         in    MDT_FINFO_W  W1, W2, weight length and C_max
ffw_gain_valid   in    1            gain exponent valid (pulse, one per data
                                    job)
ffw_gain         in    8            gain exponent g, signed
sch_snap         in    2 x 341      frame snapshots, slot 0 in the low half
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
W-bit two's complement number, ``satWu(x)`` to the range 0 to 2^W - 1.
``x 2^s`` with a negative s means floor(x / 2^-s).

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
SEP        CFG_PK_SEP (1 to 63)
PMIN       CFG_PK_MIN (0 to 255)
CODED      CFG_MODE bit 0
g          ``ffw_gain`` of the channel's data job, 8-bit signed
bg         pil_info ``bg``, 20-bit unsigned (U12.8)
D_s        pil_info ``dseg`` field s, 12-bit unsigned, s = 0 to 15
W1         fir_info W1, 24-bit signed
W2         fir_info W2, 40-bit unsigned
L          fir_info weight length, 9-bit unsigned
C_max      fir_info C_max, 16-bit unsigned
W          window length: L in CODED mode, 16 in PULSE mode
W'         max(W, 1), used wherever the window enters a lag rule
c[k]       the channel's k-th data sample, 18-bit signed, k = 0 to N-1
========== =================================================================

The gains arrive one per data job in job order, also in PULSE mode, and are
matched to the channel summaries by order.

3.2 Gain exponent
-----------------

The path gain of a channel is G = 2^e with

    e = g                 in CODED mode
    e = -CFG_FIR_SHIFT    in PULSE mode (the received g is discarded)

so e lies between -128 and 127. Thresholds, amplitudes and SNR are in the
units of the channel's own samples, and every echo record carries e in its
``gain`` field.

3.3 Channel terms
-----------------

The mean and sigma terms and the floor are kept in correlation units with 8
fractional bits. The mean term is::

    M    = bg * W1                         (exact, signed)
    mean = sat28(M * 2^(e + 4))            (signed 28 bit)

The variance term is split into a channel root and a segment factor. The
product P = bg * W2 (exact, below 2^60) is normalized to 28 bits by an even
shift::

    x    = the smallest integer x >= 0 with P < 2^(28 + 2x)
    r0   = isqrt(P >> 2x)                  (14 bits)
    y    = x + e                           (signed)

The detection floor is::

    F    = sat28u(PMIN * C_max * 2^(e + 12))
    Fint = min(F >> 8, 131,071)

F is 16 G PMIN C_max with 8 fractional bits, rounded down. With PMIN = 0
both are 0.

3.4 Segment thresholds
----------------------

For each segment s = 0 to 15::

    R_s     = floor(S * 2^16 / D_s)        (D_s > 0; D_s = 0 gives 2^28 - 1, forced)
    f_s     = isqrt(R_s)                   (14 bits, 256 sqrt(S / D_s))
    sigma_s = sat28u(r0 * f_s * 2^y)
    T'_s    = sat18((mean + ((K * sigma_s) >> 4)) >> 8)
    T_s     = max(T'_s, Fint)              if PMIN > 0
            = T'_s                         if PMIN = 0
    den_s   = max(sigma_s, F)

The background bg counts photons per bin with 8 fractional bits, while the
samples carry 16 units per photon (U12.4), so the mean term is 16 G bg W1
and one Poisson standard deviation of the filtered samples is
16 G sqrt(bg W2 S / D_s). CFG_PK_K therefore counts whole standard
deviations. sigma_s is that deviation with 8 fractional bits, truncated at
the two square roots and the final shift. T_s is the integer threshold in
correlation units, saturated to -131,072 .. 131,071, the range of the
samples. den_s is the SNR denominator of section 3.8.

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
always at least two lags apart. A lag that fails a condition is no
candidate and removes nothing in section 3.6.

3.6 Separation and echo order
-----------------------------

Of two candidates whose lags differ by less than SEP, the one with the
smaller c is removed, and of two with equal c the one at the higher lag is
removed. A removed candidate still removes others, so the rule is applied
to every pair of the original candidates at once. The remaining candidates
are the survivors. A channel with NOTPL or NOBG has no candidates.

Equivalently, candidate m survives when c(m) > c(j) for every candidate j
with lag(m) - SEP < lag(j) < lag(m), and c(m) >= c(j) for every candidate j
with lag(m) < lag(j) < lag(m) + SEP.

The echoes are the four largest survivors, and of equal survivors the
nearer one ranks higher. Survivor m is an echo when fewer than four
survivors j have c(j) > c(m), or c(j) = c(m) and lag(j) < lag(m). The
echoes are reported in ascending lag with index 0 to 3.

For example, with SEP = 4 and candidates at lags 10, 13 and 16 with values
9, 8 and 7, lag 13 is removed by lag 10 and lag 16 by lag 13, so only lag
10 is an echo. With survivors at lags 20, 40, 60, 80 and 100 with values
3000, 2000, 2000, 2000 and 2500, the echoes are lags 20, 40, 60 and 100.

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

With the channel's mean and den_s of the echo's segment s = seg(k)::

    num = 256 c0 - mean                    (signed)
    snr = 0                                if num <= 0
        = 65,535                           if num >= 256 den_s
        = floor(256 num / den_s)           otherwise

snr is U8.8, (c0 - 16 G bg W1) / max(16 G sqrt(bg W2 S / D_s), F). A zero
den_s with a positive num gives 65,535.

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
ASAT   3    OR of ``fiv_sb`` asat over the channel's N data samples, 0 with NOTPL
NOTPL  4    snapshot NOTPL bit
NOBG   5    pil_info ``nobg``
====== ==== ===================================================================

A channel with NOTPL or NOBG set reports no candidate and gives one no-echo
record. Any other channel gives its echoes, or one no-echo record when it
has none.

ASAT is 0 in every NOTPL record. The samples of a NOTPL channel are
products with whatever the template spectrum memory holds, which is
undefined after reset, so their values and their ``asat`` side-band bits
carry no meaning. A NOTPL record therefore holds only the channel, HSAT,
CLAMP, NOTPL, NOBG and the FRAME number, which come from the side-band
channel field, the channel summary and the snapshot. The NOTPL bit clears
ASAT when the channel word is formed in r3.

The record fields follow the Interface Specification, section "Records".
An echo record has type 1, the channel of the samples, the echo index, the
flags, e in ``gain`` (8-bit two's complement), the snapshot FRAME number,
snr, range and amplitude c0 (18-bit signed in bits 113:96). A no-echo record
has type 2, index 0, the flags and the FRAME number, and zero gain, snr,
range and amplitude. Every other bit is zero. The last record of a channel
has ``pk_rec_last`` set.

4 Pipeline and timing
=====================

The following table lists the stages a sample and an echo pass through.

=========== ================================================================
Stage       Work
=========== ================================================================
s1          input register, DATA samples only
window      lag counter, three-sample window, threshold table read
s2          threshold, neighbour, lag-limit and dead-window tests
s3          separation ring and pending survivor
s4          table of the four largest survivors
issue       issue buffer, one echo a cycle after the channel end
r1          interpolation operands, issued to the divider
r2          sigma (multiply and shift), den_s and the SNR numerator
r3          SNR range check, SNR operation queue, record slot, channel word
divide      the shared ``mdt_div`` (28 stages), interpolation and SNR
queue       8-slot record queue, record packing, output register
=========== ================================================================

The separation stage keeps the candidates of the last SEP - 1 lags in a
32-entry ring, in lag order. A candidate is compared with every ring entry
at once, and it survives the earlier candidates when no entry still inside
its window is as large. At most one survivor is pending, because a later
survivor inside SEP is larger than it and replaces it. The pending survivor
is final when SEP lags have passed without such a replacement, or at the
channel end. Ring entries leave when SEP lags old, at most one a cycle,
because candidates are at least two lags apart.

Stage s4 keeps the four largest final survivors of the channel in a table
in lag order. An entry holds the lag, a, c0, b, the edge flag and the
segment factor f_s, from which r2 forms the segment sigma again. A survivor
is appended while fewer than four are kept. Otherwise it replaces the
smallest entry when it is strictly larger, the farthest of several equal
smallest entries is the one replaced, and the entries above it move down
one place, so the table stays in lag order. Because the survivors arrive in
lag order, this keeps exactly the echoes of section 3.6.

Which survivors are echoes is known only at the channel end. The table is
then copied to a 4-entry issue buffer and cleared for the next channel, and
the buffer issues its echoes in lag order, one a cycle, or the no-echo
record. The last of them carries the channel end, which queues the channel
word (ASAT covers the whole channel) and, after r3, releases the threshold
bank.

The threshold engine starts a channel when its summary, weights and gain
are at the queue heads and a table bank is free. It forms M, P and
PMIN C_max one multiplier bit a cycle (20 cycles), feeds the 16 ratios
S 2^16 / D_s to the shared divider and the normalized P into a 14-stage
``mdt_sqrt``, and writes one table entry (T_s and f_s) a cycle as the roots
leave the square root. The record stage reads each channel term in the
stage that needs it, and releases the bank when the channel's end passes
r3.

The divider takes one operation a cycle. The interpolation of a record is
issued from r1 and always gets it. The SNR operation waits in a 3-entry
queue for a cycle without an interpolation, and the ratios take the
remaining cycles. Offsets and SNR quotients each return in record order and
fill the record's queue slot.

The operands of the kept survivors are held in s4, and the interpolation
and SNR are computed only for the final echoes, after the channel's last
sample. At SEP 1 or 2 a survivor can come every two lags, and two slots
for each of them would hold the ratios for most of a channel. A channel uses
at most eight divider slots, in one burst of at most eight cycles. The
ratios of the next channel do not meet this burst when its summary keeps
the 120-cycle rule below, because the engine is then done at least 48
cycles before the channel end. The ratios of the channel after next start
only after the burst's last record has released its bank in r3, when at
most two SNR operations are still queued. A ratio therefore waits at most
eight cycles for the divider. The longest wait measured by ``make test-pk``
is 1 cycle, and 0 cycles in the case ``sep_dense``.

The summary of a channel must reach ``mdt_pk`` at least 120 cycles before
the channel's first data sample, and the weights and the gain no later than
the summary. In the lane the gain comes first, about 2N cycles ahead, and
the summary about N - 64 cycles ahead. At most two summaries, two weight
sets and three gains may wait. The engine is busy for 64 to 72 cycles a
channel, and the case ``late_info`` runs 16 channels back to back with every
summary 120 cycles ahead (both measured by ``make test-pk``).

A channel's records leave at most one a cycle after its last sample. The
last of them leaves at most 44 cycles after the channel's last sample
(measured by ``make test-pk``, whose cases fail above 80 cycles).

5 Divider and square root
=========================

``mdt_div`` computes floor(dividend / divisor) and the remainder with one
restoring step a stage. It has QUOTIENT_W stages, takes one operation a
cycle and returns it QUOTIENT_W cycles later with its tag. The caller must
keep dividend >> QUOTIENT_W below the divisor, so the quotient fits. A zero
divisor with dividend >> QUOTIENT_W equal to zero gives an all-ones
quotient. ``mdt_sqrt`` computes floor(sqrt(x)) of a RADICAND_W-bit value
with one root bit a stage, RADICAND_W / 2 stages.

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

The unit has one divider of 36/28 bits with 28 stages. Its 2-bit tag names
the operation, and the quotients return in issue order. The following table
gives the operations.

=============== ============================ ============ ==================
Operation       Dividend                     Divisor      Quotient
=============== ============================ ============ ==================
ratio           S 2^16 (28 bits)             D_s          R_s, 28 bits
interpolation   256 u + v (27 bits)          2 v          q, 0 to 128
SNR             256 num (36 bits)            den_s        snr, below 2^16
=============== ============================ ============ ==================

An edge echo and a no-echo record divide 0 by 1, and so does an SNR that is
0 or 65,535 by section 3.8, so every record takes exactly two slots.

6 Verification
==============

The unit bench ``pk`` drives ``mdt_pk`` with channel jobs and compares every
record bit for bit with a transaction-level model written from section 3.
The model applies the separation rule of section 3.6 to every pair of
candidates, not in stream order, and ranks every survivor against all
others to find the echoes. Flush and template samples with random
contents and side-band, random gaps and random idle bus values are mixed
into the stream. A PULSE job's gain word carries random bits, which the unit
must ignore.

The bound checkers assert range order within a channel, the echo index, at
most four echoes, a zero gain, index, EDGE, snr, range and amplitude in
no-echo records, no-echo records without ASAT for every NOTPL channel, one
``pk_rec_last`` per
data job, threshold banks ready at each channel's first sample, at most two
waiting summaries and weight sets and three waiting gains, a legal
CFG_PK_SEP, room in the separation ring and the record queue, at most four
kept survivors in lag order with each new survivor beyond them, a free
issue buffer at every channel end, the channel end carried by the last
record, quotients that fit the divider, each offset ahead of its SNR, and
the divider given to the interpolation in r1 and then to a waiting SNR.
Every case fails when a channel's last record leaves more than 80 cycles
after its last sample. The bench ``pk_arith`` checks ``mdt_div``
in four shapes, the unit's 36/28/28 among them, and ``mdt_sqrt`` in two
against integer arithmetic.

The following table lists the cases.

================= ===========================================================
Case              Stimulus
================= ===========================================================
single            one interpolated peak
double            maxima inside and beyond CFG_PK_SEP, larger one winning
tie               equal maxima inside CFG_PK_SEP, two-sample plateau
many              six rising peaks, of which the last four are kept (the
                  first-four rule kept lags 30 to 121, so the expected
                  lags changed to 91, 121, 151 and 181), and a falling
                  chain of 127 maxima two lags apart with SEP 4, which
                  keeps only the first
edges             lag 0, lag N - 16, above N - 16 and lag N - 1 in PULSE,
                  lag 0 and N - 1 in CODED
coded_lag         CODED maxima at N - L and above, L = 0
coded_plateau     CODED plateaus ending at N - L and above it, a larger
                  plateau above N - L inside SEP of a smaller maximum, which
                  is kept, and L = N with a maximum at lag 0 and without one
long_len          CODED with L above N (no lag is legal) and with k + L at N
                  and one above it
dead              dead window k + W >= first_dead
nobg, notpl       no-echo records with CLAMP and NOBG, or NOTPL
notpl_asat        NOTPL channels with ``asat`` on every sample, the first, the
                  last or one in mid channel, with HSAT, with CLAMP and NOBG,
                  and full-scale random samples, on both snapshot slots, and a
                  CODED frame with a template in between that keeps ASAT
flags             HSAT, CLAMP, ASAT in mid channel, on the first and on the
                  last sample, six equal echoes of which the nearest four
                  are kept and carry a late ASAT
snr               thresholds and SNR inside the U8.8 range
formula           model thresholds against the real-valued formula, 1 %
random_N          random settings, gains and floors, data around the
                  thresholds, every N
random_gaps       60 % gaps
random_mixed      sizes changing between frames, weights two jobs ahead
random_coarse     samples within a few steps of the threshold, many ties
b2b_256           16 channels back to back at N = 256, no gaps
b2b_fir_early     the same with the weights and gains two channels ahead
late_info         the same with every summary 120 cycles ahead
reset_mid         reset in mid channel, then a clean run
float             range against parabolic interpolation on float64 samples
chains            rising, falling, equal and rising-then-falling chains of
                  2 to 6 maxima at spacings SEP - 1, SEP and SEP + 1 for SEP
                  3, 4 and 9, maxima at lag 0 and N - 1 with a neighbour
                  inside SEP, and the example of section 3.6 (the
                  hand-written expectation now keeps the four largest
                  survivors, so rising chains of five or six survivors
                  report their last four)
random_sep        10,000 channels of 256 bins, SEP 1 to 9, clusters of
                  maxima with few distinct heights, at either end now and
                  then
floor             zero background, single-photon maxima below the floor and
                  a 3-photon maximum above it (CFG_PK_MIN 2), the same
                  maximum exactly at the floor (3), and the floor off (0)
exponents         one channel at g = -2, 0 and 3 with its samples scaled by
                  2^g, gains two jobs ahead
largest           six survivors with the largest the farthest, the largest
                  at lag N - 1, a main peak behind five and ahead of two
                  equal sidelobes, and the largest removing a neighbour
                  inside SEP
tie_small         equal values among the smallest kept survivors, a larger
                  survivor replacing the farthest of them, equal survivors
                  after a full table, two value levels
sep_dense         a maximum every other lag at SEP 1 and 2 (128 survivors a
                  channel), 64 channels back to back with every summary
                  120 cycles ahead, four echoes each, ratio wait at most 8
chain3            three maxima 2 bins apart inside SEP 8, 6 LSB apart in
                  height, in every order and with equal pairs: the largest,
                  or the nearer of equal ones, is the one survivor
plateau_sep       a flat top with a sidelobe exactly SEP before its last
                  sample (both kept), the first top sample one LSB higher
                  (the sidelobe is removed) and a sidelobe inside SEP
                  behind the top
================= ===========================================================

The expected echoes of ``chains``, ``floor``, ``largest``, ``tie_small``,
``chain3``, ``plateau_sep`` and the directed cases are also given in the bench itself, as constant lags or
by a direct evaluation of the separation rule (``chains``), and compared
with the model.
``random_sep`` counts the candidates removed only by a removed candidate,
which a single pending maximum would keep, and fails below 500. It also
counts the channels whose four largest survivors are not their first four,
and fails below 200. ``exponents`` requires equal echoes, ranges, SNR and
flags at the three exponents, amplitudes in the ratio 2^g and the gain field
equal to g.

The float case uses Gaussian and triangular pulses of 1 to 4 bins width at
random sub-bin positions with a peak SNR of 10 to 40, at every N. The float
model takes the strongest local maximum above the threshold and its
parabolic vertex. The requirement is a range within 1/16 bin on at least
99 % of the detections. ``make run-pk.float`` measured 384 detections, 384
within 1/16 bin, no miss and a worst error of 0.0025 bin on commit a8f2cf7,
and the same figures on commit 955dc2c, whose RTL is the release RTL of
commit cac5787.

7 Limits
========

The following list gives behaviour that verification should expect and
that differs from a plain reading of the detection rules.

* A CODED maximum at lag 0 does not look at c[N - 1], although the
  correlation is circular. It is reported as an edge.
* The mean, sigma and floor terms saturate at 28 bits (section 3.3 and
  3.4), four times the sample range and more. Only a strongly negative mean
  term (a template with a negative sum and a large background) can differ
  from the real-valued formula there.
* A sample equal to the threshold is not above it, so with zero background
  a maximum of exactly CFG_PK_MIN photons on the largest coefficient is not
  reported.
* The unit does not stall the stream and never realigns its threshold
  banks. The candidate stage takes the two banks in turn, one a channel,
  while the engine fills them in the order the summaries arrive. A summary
  that arrives later than section 4 allows, but whose table is complete
  before the channel's end, can leave that channel with some of the
  thresholds and channel terms of the bank's previous channel.
* A summary whose table is complete only after its channel has released the
  bank leaves that bank marked ready. Every later channel on the bank then
  reads the table, mean, floor, gain and flags of the bank's previous
  channel, the engine waits for the bank, and the summaries and weight sets
  back up. When a 2-entry queue overflows, a summary or weight set is lost,
  and from then on the channels of both banks are computed from other
  channels' summaries. Only a reset recovers. The records keep the channel
  numbers of their samples, and a channel can give a different number of
  records than its own summary would. The queue overflows and a bank that
  is not ready at a channel's first sample are reported by the bound
  checker only. The lane keeps the timing of section 4, so it reaches
  neither case.
