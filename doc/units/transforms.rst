======================================
Meerschaum-DTOF Transforms Datasheet
======================================

1 Design
========

The correlation core of a lane is three units in a row. ``mdt_ffw`` is a
forward radix-2^2 single-path delay feedback (SDF) transform in decimation in
frequency, ``mdt_xsp`` multiplies its output by the conjugate template
spectrum, and ``mdt_fiv`` is the inverse transform in decimation in time. The
transforms are built from the structure of equations 14 and 15 of "Novel
Architecture of Pipeline Radix 2^2 SDF FFT Based on Digit-Slicing Technique",
section III: butterfly I and butterfly II stages with feedback memories,
multiplication by -j (+j in the inverse) as a swap of real and imaginary parts
with the adder and subtracter exchanged, and a twiddle multiplier behind
every second stage. Every complex multiplier is the three real multiplier
form of equation 16 of that paper, built from ``mdt_mul2``.

Each transform has eleven stages with the feedback delays 2^k, k = 0 to 10.
The size N = 2^L (L = 8 + size code) is taken from the frame snapshot, so the
same hardware serves 256 to 2,048 points. Stages with 2^k >= N are inactive
and pass samples through their pipeline registers. Five twiddle slots are
shared between the pairings of odd and even L.

The stream is valid-qualified and has no back-pressure. A stage moves only
on a valid sample, so gaps are allowed anywhere. The pipeline registers run
freely, so a valid input always leaves the unit a fixed number of cycles
later. Side-band fields travel with the samples through the feedback
memories.

The submodules are listed in the following table.

================ ===============================================================
Module           Contents
================ ===============================================================
mdt_ffw          input stage, 11 forward stages, 5 twiddle slots
mdt_fiv          input stage, 11 inverse stages, 5 twiddle slots, real output
mdt_xsp          template spectrum RAM, spectrum product, shift and saturation
mdt_sdf_bf       one SDF butterfly stage (flops for 2^k <= 64, RAM above)
mdt_sdf_tw       one twiddle slot with its own twiddle table
mdt_twiddle_rom  first-octant twiddle table (generated)
================ ===============================================================

2 Ports
=======

The ports are those of the lane units in the Microarchitecture document,
section "Lane units", plus ``clk`` and ``rst_n``. The following table lists
them for ``mdt_ffw``. ``mdt_xsp`` and ``mdt_fiv`` have the same form with
the prefixes changed, and ``mdt_fiv`` has the single output ``fiv_data``
(the real part).

============ ===== ============ ==============================================
Port         Dir   Width        Description
============ ===== ============ ==============================================
clk          in    1            clock
rst_n        in    1            reset, active low
fir_valid    in    1            input sample valid
fir_data     in    18           input sample, signed
fir_sb       in    MDT_SB_W     side-band of the input sample
sch_snap     in    2 x 332      both frame snapshots
ffw_valid    out   1            output sample valid
ffw_re       out   18           real part, signed
ffw_im       out   18           imaginary part, signed
ffw_sb       out   MDT_SB_W     side-band of the output sample
============ ===== ============ ==============================================

The parameter ``MAX_BINS`` (2,048) is accepted for the lane wrapper. The
datapath is built for 2,048 points.

3 Arithmetic
============

This section gives the arithmetic bit-exactly. All values are two's
complement integers. "Saturate to 18 bits" clamps to [-131072, 131071] and,
if the value changed, sets the sample's ``asat`` side-band bit. "x >> s" is
an arithmetic shift right (floor division by 2^s).

3.1 Settings
------------

Each stage, slot and ``mdt_xsp`` loads its settings from the snapshot slot
named by the side-band ``snap`` bit of a sample with ``first`` set, and uses
them for that sample and all later ones. The settings used are listed in the
following table.

============== ================================================================
Setting        Use
============== ================================================================
CFG_BINS       L = 8 + size code, N = 2^L
CFG_MODE[0]    CODED (1) or PULSE (0)
CFG_SCALE_FWD  bit k set: the forward stage with delay 2^k halves its output
CFG_SCALE_INV  bit k set: the inverse stage with delay 2^k halves its output
CFG_SCALE_XSP  product shift of mdt_xsp, s = CFG_SCALE_XSP + 2
============== ================================================================

3.2 Stage sequence
------------------

Stage k has the delay D = 2^k and is active when k < L. ``mdt_ffw`` runs the
stages in the order k = 10 down to 0, ``mdt_fiv`` in the order k = 0 up to
10. Each active stage is of type I or type II, and type II stages apply the
rotation of section 3.3. The stage types and the twiddle slot positions are
given in the following table.

============ ============================== ==================================
Unit         Type II stages                 Twiddle slot j (j = 0 to 4)
============ ============================== ==================================
mdt_ffw      k + L even                     on the output of stage s_j
mdt_fiv      k + L odd and k >= 1           on the input of stage s_j
============ ============================== ==================================

The slot position is s_j = 2j + 1 for odd L and s_j = 2j + 2 for even L. A
slot is active when s_j + 2 <= L. The resulting forward sequences are listed
in the following table (II marks a type II stage, W a twiddle slot).

====== =====================================================================
N      mdt_ffw sequence
====== =====================================================================
2,048  10, 9 II, W, 8, 7 II, W, 6, 5 II, W, 4, 3 II, W, 2, 1 II, W, 0
1,024  9, 8 II, W, 7, 6 II, W, 5, 4 II, W, 3, 2 II, W, 1, 0 II
512    8, 7 II, W, 6, 5 II, W, 4, 3 II, W, 2, 1 II, W, 0
256    7, 6 II, W, 5, 4 II, W, 3, 2 II, W, 1, 0 II
====== =====================================================================

The inverse sequences follow from the same rules and are listed in the
following table. They are not the forward sequences read backwards, because
the type II stages of the inverse sit on the other parity.

====== =====================================================================
N      mdt_fiv sequence
====== =====================================================================
2,048  0, W, 1, 2 II, W, 3, 4 II, W, 5, 6 II, W, 7, 8 II, W, 9, 10 II
1,024  0, 1 II, W, 2, 3 II, W, 4, 5 II, W, 6, 7 II, W, 8, 9 II
512    0, W, 1, 2 II, W, 3, 4 II, W, 5, 6 II, W, 7, 8 II
256    0, 1 II, W, 2, 3 II, W, 4, 5 II, W, 6, 7 II
====== =====================================================================

For odd L the final forward stage 0 (first inverse stage 0) is a plain
radix-2 stage.

3.3 Butterfly stage
-------------------

Each stage, and each twiddle slot, keeps a position count p: a valid sample
with ``first`` set has p = 0, every other valid sample has the previous
sample's p plus one (modulo 2,048). p is counted on the stage's own input
stream and is 0 for the first sample after reset. A stage keeps the last D
samples it has received. Let m be the sample received exactly D valid
samples before the current input x (with its side-band), and let bit k of p
select the phase.

Fill phase (p bit k = 0): the output is m unchanged, and x is kept
unchanged.

Compute phase (p bit k = 1): the operand b is x, or the rotated r(x) in a
type II stage when the rotation condition holds. The output is R(m + b) and
R(m - b) is kept in place of x. The sums are formed exactly. The rotation is
given in the following table.

========== ========================== ===================================
Unit       Rotation condition         r(x)
========== ========================== ===================================
mdt_ffw    p bit (k + 1) = 1          -j x = (x.im, -x.re)
mdt_fiv    p bit (k - 1) = 1          +j x = (-x.im, x.re)
========== ========================== ===================================

R(v) works on each component: if the stage's scale bit is set, v' =
(v + 1) >> 1, else v' = v. Then v' is saturated to 18 bits. Note that a
halved value saturates only when the exact sum is 262,143, which halves to
131,072.
In the fill phase no rounding or saturation takes place.

The side-band of the output is that of m. The value kept carries the
side-band of x. In the compute phase both the output and the kept value get
``asat`` = m.asat OR x.asat OR the saturation of their own R.

A stage produces no output for the first D samples it receives after reset,
or after it becomes active because a frame enlarges N (priming). A stage that
becomes inactive drops the D samples it holds. The flush job that ends every
frame makes sure these are flush samples.

3.4 Twiddle slots
-----------------

A slot at position s (M = 2^s) in CODED mode multiplies a sample of position
p by the twiddle w(e) with

* q = (p >> s) mod 4, n = p mod M, beta = 0, 2, 1, 3 for q = 0, 1, 2, 3,
* e = beta x n x 2^(9 - s), so 0 <= e < 1,536.

The twiddle table holds C(e) = round(32768 cos(2 pi e / 2048)) and
S(e) = round(32768 sin(2 pi e / 2048)), rounded to the nearest integer (no
value falls on a tie). C and S lie in [-32768, 32768] and are stored as
17-bit signed values, so 1 is exact and no clipping is needed. The forward
twiddle is w = C - jS, the inverse twiddle w = C + jS.

The product is formed with three real multipliers:

* a1 = x.re - x.im, a2 = x.re + x.im (19 bits), d = w.re - w.im (18 bits),
* m1 = w.re a1, m2 = w.im a2, m3 = x.im d (each mdt_mul2, two stages),
* P.re = m1 + m3, P.im = m2 + m3.

This is exactly P = x w, P.re = x.re w.re - x.im w.im and P.im = x.re w.im +
x.im w.re, held in 38 bits. Each component is then rounded and saturated:
y = (P + 16384) >> 15, saturated to 18 bits. The output ``asat`` is the
input ``asat`` OR the saturation.

An inactive slot, or any slot in PULSE mode, passes the sample unchanged
with the same latency.

A slot takes the settings with every sample from the stage in front of it,
that is, the settings of the sample that stage received when it produced
the output. After a change of settings this differs from the rule of section
3.1 only for the D samples that the stage still holds from the previous job.
That job is always a flush job, so these samples are zero and the result is
the same.

3.5 Forward transform input
---------------------------

``mdt_ffw`` takes each input sample as x = (d, 0), d being ``fir_data``. In
CODED mode a sample of a template job enters as x = (4d, 0), saturated to 18
bits. The factor 4 keeps the template spectrum, whose 256 nonzero samples
would otherwise use a quarter of the range, above the rounding noise.
``mdt_xsp`` removes it again with the two extra bits of its shift, so the
path gain of section 3.8 holds.

3.6 Spectrum product (mdt_xsp)
------------------------------

``mdt_xsp`` counts the position j of every valid input sample in its job
(j = 0 for the sample with ``first``, modulo 2,048). In CODED mode:

* Template job sample: the conjugate C[j] = (X.re, -X.im) is stored, with
  the imaginary part saturated to 18 bits. The sample is not passed on
  (``xsp_valid`` stays low). The template saturation flag is cleared by the
  first sample of the job and then set by any sample with ``asat`` or a
  saturated negation. It stays until the next template job.
* Data job sample: P = X C[j] is formed exactly with three real multipliers
  (a1 = X.re - X.im, a2 = X.re + X.im, d = C.re - C.im, m1 = C.re a1, m2 =
  C.im a2, m3 = X.im d, P.re = m1 + m3, P.im = m2 + m3, 38 bits). With
  s = CFG_SCALE_XSP + 2 each component becomes (P + 2^(s-1)) >> s,
  saturated to 18 bits. ``asat`` is X.asat OR the saturation OR the template
  saturation flag.
* Flush job sample: the output is zero with the side-band unchanged.

In PULSE mode every sample is passed on unchanged.

3.7 Output order
----------------

``mdt_ffw`` gives the spectrum in bit-reversed order: output sample k of a
block is X[rev(k)] x 2^-sf, where rev reverses the L index bits, X is the DFT
of the block as entered in section 3.5, and sf is the number of set
CFG_SCALE_FWD bits of the active stages. The template spectrum is stored in
the same order. ``mdt_fiv`` takes its input sample k of a block as
Z[rev(k)] and gives in natural order y[n] = 2^-si sum over k of
Z[k] exp(+j 2 pi n k / N), si being the number of set CFG_SCALE_INV bits of
the active stages. ``fiv_data`` is Re y[n]. Both are approximations; the
exact values follow from sections 3.3 to 3.6.

3.8 Gain
--------

For a histogram h and a template t, the CODED output approximates
G c[n] with c[n] = sum over i of t[i] h[(i + n) mod N] and
G = 2^(L - 2 sf - CFG_SCALE_XSP - si).

3.9 Delay mode
--------------

In PULSE mode every stage stays in its fill phase, slots pass, and nothing
is scaled, rotated or saturated. ``mdt_ffw`` and ``mdt_fiv`` are then exact
delays of N - 1 samples, ``mdt_xsp`` of zero samples. The cycle latency is
the same in both modes.

4 Latency
=========

Every valid input leaves a unit a fixed number of cycles later, carrying the
sample or result N - 1 samples older (``mdt_ffw``, ``mdt_fiv``) or the
same sample (``mdt_xsp``). The cycle latency does not depend on N or mode and
is given in the following table.

============ =========== ====================================================
Unit         Cycles      Made of
============ =========== ====================================================
mdt_ffw      74          input register, 4 RAM stages of 3, 7 flop stages of
                         1, 9 twiddle positions of 6
mdt_xsp      7           RAM read, word register, two multiplier stages,
                         sum, rounding, shift
mdt_fiv      74          as mdt_ffw
============ =========== ====================================================

A twiddle slot serves two positions. Each position that a slot can serve
has a pass path of the same six cycles, so a sample takes the same time
whether it is multiplied or not. While a frame of the other parity of L
drains, both positions of a slot can want the multiplier in one cycle. The
upstream position wins and the downstream sample, which is then always a
flush sample, passes without its twiddle.

5 Memories
==========

A stage with D >= 128 keeps its samples in ``mdt_ram_sp`` of D/2 words
holding two samples each. A sample at an even position reads the word, the
following odd one writes it back, so a read and a write never share a cycle.
A write that meets a read is held one cycle. Stages with D <= 64 use a
shift register of flops. A kept sample is 46 bits: 18 bits real, 18 bits
imaginary and the 10-bit side-band.

The template spectrum is an ``mdt_ram_sp`` of 1,024 words of 72 bits, two
bins per word, read and written in the same alternating way. A bound
checker asserts that no cycle requests both a read and a write.

6 Scaling Defaults and Accuracy
===============================

The defaults are chosen on full-scale random histograms (counts uniform in 0
to 4,095, U12.4 input) correlated with a 256-chip random binary template of
full scale. The reset values and the figures measured by ``make sdf-sqnr``
are kept in section 8.

The proposed reset values are CFG_SCALE_FWD = 0x5FF, CFG_SCALE_INV = 0x180
and CFG_SCALE_XSP = 11. Stage 9 is left unscaled because the histogram mean
makes the DC bin the largest value; a constant histogram of 4,095 counts
then reaches 131,040 at every size. Twiddles use 15 fraction bits in 17-bit
words; 16 fraction bits measured no better in the fixed-point exploration.

7 Verification
==============

The unit bench ``dv/unit/sdf`` drives the three units on one stream and a
second ``mdt_fiv`` on its own stream. It checks the outputs in two ways: a
float64 reference computed in the bench (a direct DFT or a circular
correlation in real arithmetic), and the fixed-point model
``dv/model/sdf_fixed.py``, which implements section 3 sample by sample and
compares the dumped unit outputs bit for bit. The cases are listed in the
following table.

============ ==================================================================
Case         Check
============ ==================================================================
ffw          every size, random, signed full-scale and constant full-scale
             blocks back to back, spectrum within 8 LSB (rms 2 LSB) of the DFT
gaps         as ffw with 30 % random input gaps
size_change  seven frames of mixed sizes with flushes and no reset
delay        PULSE mode at every size with gaps: ffw and the whole chain are
             exact delays, side-band included
sqnr         template job then a full-scale random histogram at every size,
             correlation SQNR at least 55 dB (worst of three), no asat
lowcount     400-shot FIRST_PHOTON-like histogram, SQNR printed for the
             default and a reduced schedule, no asat
saturate     constant full-scale histogram with all scale bits clear sets
             asat at mdt_ffw and mdt_fiv
bitexact     every size with 20 % gaps, three settings each (reset schedule
             on histograms, a random schedule on signed full-scale data that
             saturates, PULSE mode): template job, two data jobs and a flush
             through the chain, and two complex blocks and a flush through the
             stand-alone ``mdt_fiv``; every output sample of ``mdt_ffw``,
             ``mdt_xsp`` and both ``mdt_fiv`` equals the model, side-band
             included
reset_mid    reset in the middle of a data job with samples in every unit,
             no output valid in reset, then a clean frame from the first
             cycle after reset, bit-exact against the model
tpl_asat     a template job whose spectrum saturates marks every product of
             the next data job with asat, and a clean template job of the
             next frame clears it; bit-exact against the model
============ ==================================================================

The model does not cover two cases that depend on cycle timing rather than
on the sample stream: the slot conflict of section 4 and a change of L
between frames without a reset. Both affect flush samples only. The
size_change case covers the second against the float64 reference.

8 Results
=========

The following table gives the correlation SQNR measured by ``make sdf-sqnr``
(worst of three histograms per size, 256-chip random binary template, bench
seed 1).

========== =================================== =================================
N          SQNR, fwd 0x5FF, inv 0x180, xsp 11  target
========== =================================== =================================
256        67.2 dB                             55 dB
512        58.7 dB                             55 dB
1,024      68.0 dB                             55 dB
2,048      54.8 dB (target missed)             55 dB
========== =================================== =================================

The target is missed at 2,048 points on this draw, and ``sdf.sqnr`` fails
for that reason. Other draws of the same schedule gave 53.5 to 67.9 dB at
2,048 points, so the reset schedule meets the target at that size only on
some histograms.

On the low-count histogram (2,048 bins, 0.003 photons a bin, a 50-photon
echo, U12.4) ``make sdf-sqnr`` measured -13.9 dB with the default schedule
and -3.0 dB with fwd 0x0FF, inv 0x180, xsp 5. The template job shares
CFG_SCALE_FWD with the data, and the template needs about eight halvings
at 2,048 points, which leaves a histogram of a few counts below one LSB.
No single forward schedule serves both.

``sdf.bitexact`` compared 12 runs (135,315 output samples) with the model
without a mismatch.
