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

Each transform has K = log2(MAX_BINS) stages with the feedback delays 2^k,
k = 0 to K - 1 (eleven in the shipped build). The size N = 2^L (L = 8 + size
code) is taken from the frame snapshot, so the same hardware serves 256
points up to MAX_BINS. Stages with 2^k >= N are inactive
and pass samples through their pipeline registers. (K - 1) / 2 twiddle slots,
rounded down (five in the shipped build), are shared between the pairings of
odd and even L. With an even K the position behind stage K - 1, which never
multiplies, has no slot.

Every job gets its own scaling plan. A small sequential engine in
``mdt_ffw`` works it out from the job's bounds while the first samples
enter, and completes the product shift and the inverse halvings when the
job's first spectrum sample leaves, once the template spectrum's peak is
known. The plan follows the job: the forward halvings to the stages of
``mdt_ffw``, the product shift to ``mdt_xsp`` and the inverse halvings to
``mdt_fiv``. The engine also gives the job's gain exponent to ``mdt_pk``.
The inverse transform carries three fraction bits.

The stream is valid-qualified and has no back-pressure. A stage moves only
on a valid sample, so gaps are allowed anywhere. The pipeline registers run
freely, so a valid input always leaves the unit a fixed number of cycles
later.

The submodules are listed in the following table.

================ ===============================================================
Module           Contents
================ ===============================================================
mdt_ffw          instances of mdt_ffw_ctl, the plan engine and the core with
                 K forward stages and their twiddle slots
mdt_ffw_ctl      job settings and tags, input register with the template
                 shift, plan table, template peak and plan word
mdt_fiv          instances of mdt_fiv_ctl and the core with K inverse stages
                 of 21 bits and their slots
mdt_fiv_ctl      job tags, plan table, output rounding of the real part
mdt_xsp          template spectrum RAM, spectrum product, shift and saturation
mdt_sdf_plan     plan engine: bounds, product shift, inverse plan and gain
mdt_sdf_core     the K stages and the slots of one transform
mdt_sdf_bf       one SDF butterfly stage (flops for 2^k <= 64, RAM above)
mdt_sdf_tw       one twiddle slot with its own twiddle table
mdt_sdf_dly      pass delay of a twiddle slot
mdt_twiddle_rom  first-octant twiddle tables, one per slot size (generated)
================ ===============================================================

2 Ports
=======

The ports are those of the lane units in the Microarchitecture document,
section "Lane units", plus ``clk``, ``rst_n`` and the plan ports of this
section. The following table lists them for ``mdt_ffw``.

============== ===== ============ ============================================
Port           Dir   Width        Description
============== ===== ============ ============================================
clk            in    1            clock
rst_n          in    1            reset, active low
fir_valid      in    1            input sample valid
fir_data       in    18           input sample, signed
fir_sb         in    MDT_SB_W     side-band of the input sample
fir_scale      in    MDT_XS_W     bounds S, M and template shift e, valid
                                  with the first sample of a job
sch_snap       in    2 x 341      both frame snapshots
ffw_valid      out   1            output sample valid
ffw_re         out   18           real part, signed
ffw_im         out   18           imaginary part, signed
ffw_sb         out   MDT_SB_W     side-band of the output sample
ffw_plan       out   17           plan of the output sample's job
ffw_gain_valid out   1            gain exponent valid (pulse)
ffw_gain       out   MDT_GAIN_W   gain exponent g, signed
============== ===== ============ ============================================

``mdt_xsp`` has the inputs ``ffw_*`` (``ffw_plan`` included) and
``sch_snap`` and the outputs ``xsp_valid``, ``xsp_re``, ``xsp_im``,
``xsp_sb`` and ``xsp_plan``. ``xsp_re`` and ``xsp_im`` are MDT_IDATA_W (21)
bits wide, in 1/8 LSB. ``mdt_fiv`` has the inputs ``xsp_*`` (``xsp_plan``
included) and ``sch_snap`` and the outputs ``fiv_valid``, ``fiv_data`` (the
real part, 18 bits) and ``fiv_sb``. ``xsp_plan`` is read with the sample
that has ``first`` set. ``mdt_xsp`` reads ``ffw_plan`` four and six cycles
after that sample has left ``mdt_ffw`` (section 5), when ``ffw_plan`` still
shows the same job. The fields of a plan word are given in the following
table.

========== ======= ============================================================
Field      Bits    Meaning
========== ======= ============================================================
inv_mask   10:0    bit k set: the inverse stage with delay 2^k halves
shift      16:11   product shift s of ``mdt_xsp`` (``ffw_plan`` only)
========== ======= ============================================================

The parameter ``MAX_BINS`` is a power of two from 256 to 2,048 (2,048 in the
shipped build). It sets K and the size of the template spectrum RAM. A
smaller build keeps the widths, arithmetic, tables and pipeline of the stages
and slots it has, and serves frame sizes up to ``MAX_BINS`` only. The plan
word keeps its 17 bits, and mask bits K and above are zero.

3 Arithmetic
============

This section gives the arithmetic bit-exactly. All values are two's
complement integers. "Saturate to w bits" clamps to [-2^(w-1), 2^(w-1) - 1].
The forward transform and the template spectrum use 18-bit samples. The
inverse transform uses 21-bit samples in 1/8 LSB (18 integer and 3 fraction
bits), from the output of ``mdt_xsp`` to the output rounding of
``mdt_fiv``. "x >> s" is an arithmetic shift right (floor division by 2^s).
RNE_s(v) is v / 2^s rounded to the nearest integer, with ties to the even
integer:

    RNE_s(v) = (v + 2^(s-1) - 1 + ((v >> s) mod 2)) >> s    for s >= 1,

and RNE_0(v) = v.

3.1 Settings
------------

Each stage, slot and ``mdt_xsp`` loads its settings from the snapshot slot
named by the side-band ``snap`` bit of a sample with ``first`` set, and uses
them for that sample and all later ones. The settings used are listed in the
following table.

================== ============================================================
Setting            Use
================== ============================================================
CFG_BINS           L = 8 + size code, N = 2^L
CFG_MODE[0]        CODED (1) or PULSE (0)
CFG_SCALE_FWD.AUTO per-job plan (1) or register masks (0), section 3.2
CFG_SCALE_FWD      forward mask, used with AUTO clear
CFG_SCALE_INV      inverse mask, used with AUTO clear
CFG_SCALE_XSP      product shift s = CFG_SCALE_XSP + 2, used with AUTO clear
================== ============================================================

3.2 Job plan
------------

The plan of a job is a forward mask, a product shift s and an inverse mask.
Bit k of a mask set means that the stage with delay 2^k halves in the
compute phase of that job (section 3.4). ``mdt_ffw`` works the plan out
from the settings of the job's first sample, the word ``fir_scale`` given
with that sample (S in bits 27:0, M in bits 44:28, e in bits 49:45) and
the stored template values S_t, M_t, e_t, H_t and T_pk. The rules are those
of the Interface Specification, section 9.1, with n = L and LIM = 130,816.
LIM applies to the integer part of the 21-bit inverse samples.

With AUTO set, let H_0 = 0 and H_i the least H >= 0 with min(S, M 2^i) <=
LIM 2^H for i = 1 to n. Forward stage i in processing order (delay
2^(n - i)) halves when H_i > H_(i-1). The forward exponent is H_n. With AUTO
clear, the forward mask is CFG_SCALE_FWD bits n-1 to 0 and the forward
exponent the number of its set bits.

A CODED template job sets the stored values: S_t = S, M_t = M, H_t its
forward exponent, e_t = e with AUTO set or 2 with AUTO clear, and T_pk, the
largest abs(re) + abs(im) over the conjugated 18-bit spectrum samples that
``mdt_xsp`` stores (section 3.7). Its product shift and inverse mask are
zero. The stored values are zero after reset, and a data job uses those of
the last template job that entered ``mdt_ffw`` before it, whatever AUTO bit
that job had.

A data job with AUTO set has the forward exponent H_x. With P = S min(S_t,
T_pk 2^H_t) and C = min(S M_t, M S_t), the product shift s is the least s
>= 0 with P <= LIM 2^(H_x + H_t + s), and T = s + H_x + H_t. Let HI_0 = 0
and HI_i the least H >= 0 with min(N C, 2^i P) <= LIM 2^(H + T). Inverse
stage i in processing order (delay 2^(i - 1)) halves when HI_i > HI_(i-1).
With AUTO clear, the inverse mask is CFG_SCALE_INV bits n-1 to 0 and s =
CFG_SCALE_XSP + 2.

The gain exponent of a data job is

    g = n + e_t - H_t - H_x - s - HI_n           (AUTO set)
    g = n - 2 F - CFG_SCALE_XSP - I              (AUTO clear)

where F and I are the numbers of set bits of the forward and inverse masks.
In PULSE mode g = 0. ``ffw_gain_valid`` pulses once for every data job, in
job order, with g. A data job with AUTO set gets its gain four cycles after
its first sample has left ``mdt_ffw``, because T_pk is complete only when
the last template sample has left (section 5). Every other data job gets
its gain in the cycle after its first sample has entered.

A flush job and every job in PULSE mode have an all-zero plan and change no
stored value. With legal bounds (M <= LIM) no H_i or HI_i exceeds its
predecessor by more than one, so every halving of H_n and HI_n is made by
exactly one stage.

3.3 Stage sequence
------------------

Stage k has the delay D = 2^k and is active when k < L. ``mdt_ffw`` runs the
stages in the order k = K - 1 down to 0, ``mdt_fiv`` in the order k = 0 up to
10. Each active stage is of type I or type II, and type II stages apply the
rotation of section 3.4. The stage types and the twiddle slot positions are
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

3.4 Butterfly stage
-------------------

Each stage, and each twiddle slot, keeps a position count p: a valid sample
with ``first`` set has p = 0, every other valid sample has the previous
sample's p plus one (modulo MAX_BINS). p is counted on the stage's own input
stream and is 0 for the first sample after reset. A stage keeps the last D
samples it has received. Let m be the sample received exactly D valid
samples before the current input x (with its side-band), and let bit k of p
select the phase.

Fill phase (p bit k = 0): the output is m unchanged, and x is kept
unchanged.

Compute phase (p bit k = 1): m and x belong to the same job. The operand b
is x, or the rotated r(x) in a type II stage when the rotation condition
holds. The output is R(m + b) and R(m - b) is kept in place of x. The sums
are formed exactly. The rotation is given in the following table.

========== ========================== ===================================
Unit       Rotation condition         r(x)
========== ========================== ===================================
mdt_ffw    p bit (k + 1) = 1          -j x = (x.im, -x.re)
mdt_fiv    p bit (k - 1) = 1          +j x = (-x.im, x.re)
========== ========================== ===================================

R(v) works on each component: v' = RNE_1(v) if bit k of the job's mask is
set, else v' = v. Then v' is saturated to the sample width (18 bits in
``mdt_ffw``, 21 bits in ``mdt_fiv``), and a saturation sets ``asat``. Note
that a halved value saturates only when the exact sum is 2^w - 1, which
halves to 2^(w-1). In the fill phase no rounding or saturation takes place.

The side-band of the output is that of m, and the value kept carries the
side-band of x, ``asat`` aside (section 3.10).

A stage produces no output for the first D samples it receives after reset,
or after it becomes active because a frame enlarges N (priming). A stage that
becomes inactive drops the D samples it holds. The flush job that ends every
frame makes sure these are flush samples.

3.5 Twiddle slots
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
x.im w.re, held in 38 bits (41 bits in ``mdt_fiv``). Each component is then
y = RNE_15(P), saturated to the sample width, and a saturation sets
``asat``.

An inactive slot, or any slot in PULSE mode, passes the sample unchanged
with the same latency.

A slot takes the settings with every sample from the stage in front of it,
that is, the settings of the sample that stage received when it produced
the output. After a change of settings this differs from the rule of section
3.1 only for the D samples that the stage still holds from the previous job.
That job is always a flush job, so these samples are zero and the result is
the same.

3.6 Forward transform input
---------------------------

``mdt_ffw`` takes each input sample as x = (d, 0), d being ``fir_data``. In
CODED mode a sample of a template job enters as x = (d 2^e, 0), saturated to
18 bits, where e is the template shift of the job's ``fir_scale`` word with
AUTO set and 2 with AUTO clear. A saturation sets ``asat``. With AUTO set e
is chosen upstream so that no sample saturates (TMAX 2^e <= LIM), and an
all-zero template enters with e = 0 and gives a zero spectrum.

3.7 Spectrum product (mdt_xsp)
------------------------------

``mdt_xsp`` counts the position j of every valid input sample in its job
(j = 0 for the sample with ``first``, modulo 2,048), and loads the plan word
with the sample that has ``first`` set. In CODED mode:

* Template job sample: the conjugate C[j] = (X.re, -X.im) is stored, with
  the imaginary part saturated to 18 bits. The sample is not passed on
  (``xsp_valid`` stays low). The template saturation flag is cleared by the
  first sample of the job and then set by any sample with ``asat`` or a
  saturated negation. It stays until the next template job.
* Data job sample: P = X C[j] is formed exactly with three real multipliers
  (a1 = X.re - X.im, a2 = X.re + X.im, d = C.re - C.im, m1 = C.re a1, m2 =
  C.im a2, m3 = X.im d, P.re = m1 + m3, P.im = m2 + m3, 38 bits). Each
  component becomes Z = RNE_s(8 P), s being the job's product shift, which
  is P / 2^(s - 3) rounded for s >= 3 and 8 P / 2^s exactly below,
  saturated to 21 bits. A saturation, and the template saturation flag, set
  ``asat``.
* Flush job sample: the output is zero with the side-band unchanged.

In PULSE mode every sample is passed on as (8 X.re, 8 X.im), which is
exact. ``xsp_plan`` gives the plan word of the job with the job's first
output sample.

3.8 Output order
----------------

``mdt_ffw`` gives the spectrum in bit-reversed order: output sample k of a
block is X[rev(k)] x 2^-F, where rev reverses the L index bits, X is the DFT
of the block as entered in section 3.6, and F is the number of set bits of
the job's forward mask. The template spectrum is stored in the same order.
``mdt_fiv`` takes its input sample k of a block as Z[rev(k)] and gives in
natural order y[n] = 2^-I sum over k of Z[k] exp(+j 2 pi n k / N), I being
the number of set bits of the job's inverse mask, and Z in 1/8 LSB.
``fiv_data`` is Re y[n] / 8, formed as RNE_3 of the 21-bit stage output and
saturated to 18 bits, and a saturation sets ``asat``. Both are
approximations, and the exact values follow from sections 3.4 to 3.7.

3.9 Gain
--------

For a histogram h and a template t, the CODED output approximates 2^g c[n]
with c[n] = sum over i of t[i] h[(i + n) mod N] and the gain exponent g of
section 3.2.

3.10 Saturation flag
--------------------

The specified result for ``asat`` is its OR over the output samples of a
job, at the output of each unit. Every saturation met while a job's samples
are processed (the template input shift, a stage's R, a slot's rounding, the
product, the template saturation flag of ``mdt_xsp``, the output rounding
of ``mdt_fiv``, and a set ``asat`` at the unit's input) is in that OR by the
job's last output sample. The
``asat`` bit of a single sample is not specified. All other side-band bits
of every output sample are exact.

3.11 Delay mode
---------------

In PULSE mode every stage stays in its fill phase, slots pass, and nothing
is scaled, rotated or saturated. ``mdt_ffw`` and ``mdt_fiv`` are then exact
delays of N - 1 samples, ``mdt_xsp`` of zero samples (the factor 8 of
``mdt_xsp`` and the output rounding of ``mdt_fiv`` cancel exactly). The
cycle latency is the same in both modes.

4 Latency
=========

Every valid input leaves a unit a fixed number of cycles later, carrying the
sample or result N - 1 samples older (``mdt_ffw``, ``mdt_fiv``) or the
same sample (``mdt_xsp``). The cycle latency does not depend on N, mode or
plan and is given in the following table.

============ =========== ====================================================
Unit         Cycles      Made of
============ =========== ====================================================
mdt_ffw      74          input register, 4 RAM stages of 3, 7 flop stages of
                         1, 9 twiddle positions of 6
mdt_xsp      7           RAM read, word register, two multiplier stages,
                         sum, rounding, shift
mdt_fiv      74          4 RAM stages of 3, 7 flop stages of 1, 9 twiddle
                         positions of 6, output rounding
============ =========== ====================================================

``mdt_fiv`` takes its input straight from the output registers of
``mdt_xsp`` and spends the cycle on the output rounding instead.

These are the figures of the shipped build. At ``MAX_BINS`` = 256 both
transforms take 47 cycles, with one RAM stage of 3 and six twiddle
positions.

A twiddle slot serves two positions, and a sample takes six cycles through
a slot whether it is multiplied or not. The slot has one multiplier path
and one pass delay. A sample that needs its twiddle takes the multiplier. A
sample that needs none takes the multiplier with w = 1 (C = 32,768, S = 0),
which gives the sample back exactly, or the pass delay when the other
position holds the multiplier in that cycle. While a frame of the other
parity of L drains, both positions can want the multiplier in one cycle.
The upstream position wins and the downstream sample, which is then always
a flush sample, takes the pass delay without its twiddle.

5 Plan Engine and Tags
======================

``mdt_sdf_plan`` starts when a sample with ``first`` enters ``mdt_ffw``. A
flush job, a job in PULSE mode and every job with AUTO clear get their plan
in the next cycle. With AUTO set the engine works one step a cycle, each
step a shift of a limit LIM 2^H and one or two comparisons of at most 76
bits, so no step needs a multiplier or a wide shifter. The engine states
are listed in the following table.

========== ==================================================================
State      Work
========== ==================================================================
IDLE       waits for a job, latches S, M, e, N and the settings
FWD        H_i for i = 1 to n and the forward mask, written at the end
TPL        template jobs: stores S_t, M_t, e_t and H_t
WAIT       data jobs: waits for S S_t, S M_t and M S_t (shift and add, one
           bit of S_t and M_t a cycle, from the start)
SEARCH     T'(x), the least T with x <= LIM 2^T, for x = S S_t, C and S
RATIO      R = floor(LIM 2^(T'(S) + 19) / S) by restoring division, one
           quotient bit a cycle
PUSH       keeps H_x, H_t, e_t, n, the three exponents, R and the zero
           flags in a two-entry queue
========== ==================================================================

A bound checker asserts that the engine is idle again within 240 cycles of
a start, which is before the next job can start.

The rest of the plan of a data job with AUTO set depends on T_pk, which is
complete only when the template spectrum has left ``mdt_ffw``. It is
finished when the job's first sample leaves ``mdt_ffw``, in three pipeline
steps:

* c1: the queue head, T_pk and its bit length l. Because T'(S) is the
  least exponent for S, T'(S T_pk) is T'(S) + l - 1 when T_pk <= R >> (20 -
  l) and T'(S) + l otherwise.
* c2: T'(P) = min(T'(S S_t), T'(S T_pk) + H_t), s = max(0, T'(P) - H_x -
  H_t). The shift is written to the plan table.
* c3: HI_i = max(0, min(T'(C) + n, T'(P) + i) - T) for every i, the
  inverse mask and the gain. The mask is written to the plan table.

A zero P or C gives s = 0 and no inverse halving. ``mdt_xsp`` reads the
shift when the job's first sample reaches its fourth pipeline stage and the
inverse mask at the sixth, when both are in the table.

Each job gets a 3-bit tag at the input of ``mdt_ffw``. The tag travels
with the job's side-band (section 6), and every stage reads its scale bit
from the plan table entry of the tag of the sample in hand. The table has
eight entries, which is more than the number of jobs that can have samples
inside a transform at once (three at the smallest N). ``ffw_plan`` is read
from the table with the output sample's tag. ``mdt_fiv`` gives its own tags
to the jobs it receives and keeps the inverse masks of ``xsp_plan`` in a
table of the same form.

6 Memories
==========

A stage with D >= 128 keeps its samples in ``mdt_ram_sp`` of D/2 words
holding two samples each. A sample at an even position reads the word, the
following odd one writes it back, so a read and a write never share a cycle.
A write that meets a read is held one cycle. Stages with D <= 64 use a
shift register of flops. A kept sample holds the real and imaginary parts
only, 36 bits in ``mdt_ffw`` and 42 bits in ``mdt_fiv``.

The side-band is not kept in the memories. Every field but ``first``,
``last`` and ``asat`` is a fact of the job, and a job is at least 2D samples
long, so a stage holds samples of at most two jobs. Each stage keeps the
side-band word and the ``asat`` OR of its current and previous input job,
and counts the samples since the current job's first (held at D + 1). An
output at count D or above belongs to the current job and one below D to
the previous job, ``first`` is set at count D and ``last`` at count D - 1.
The ``asat`` of an output is the OR of its job so far, which meets section
3.10 because a job's last output leaves after its last butterfly. The
twiddle slots are pipelines without memory and carry the side-band with the
sample.

The delays of 32 and 64 samples stay in flops. As ``mdt_ram_sp`` of 16 and
32 words of 72 bits (1,152 and 2,304 bits) they fall below the wrapper's
4,096-bit limit for a macro, and each RAM stage would add two cycles.

The template spectrum is an ``mdt_ram_sp`` of 1,024 words of 72 bits, two
bins per word, read and written in the same alternating way. A bound
checker asserts that no cycle requests both a read and a write.

A twiddle slot whose finer position is s reads only the angles that are
multiples of 2^(9 - s), so its table holds the first octant at that step,
2^(s - 1) + 1 entries of C and S. The slots of a transform hold 3, 9, 33,
129 and 257 entries (3, 9 and 33 at 256 points). The value w.re - w.im of the common multiplier is
formed from the table outputs as C + S or C - S by one adder each, in the
table stage.

7 Scaling Defaults and Accuracy
===============================

CFG_SCALE_FWD.AUTO is set at reset, so every job is scaled by its own plan.
The register masks apply with AUTO clear. Their reset values are
CFG_SCALE_FWD mask 0x5FF, CFG_SCALE_INV = 0x180 and CFG_SCALE_XSP = 11.
Stage 9 is left unscaled because the histogram mean makes the DC bin the
largest value. A constant histogram of 4,095 counts then reaches 131,040
at every size. Twiddles use 15 fraction bits in 17-bit words.

With AUTO set a job never saturates while its bounds hold, because every
stage, the product and every inverse stage stay below LIM, and the margin
of 255 takes the rounding. The plan is a worst-case plan. For a template of
both signs the product and the correlation lie far below their bounds, so
the product uses the spectrum peak T_pk instead of S_t where it is smaller,
and the inverse transform keeps three fraction bits. Without them a random
binary template left the typical spectrum product a few hundred LSB above
the rounding step, and the correlation SQNR fell to 36.5 dB at 2,048
points (``make sdf-sqnr`` with the 18-bit inverse and P = S S_t).

The error of that first plan was split by source with the bit-exact model
``dv/model/sdf_fixed.py``: each source in turn was replaced by exact
arithmetic while every other stayed bit-exact, at 2,048 points on five
full-scale random histograms with the 256-chip random binary template. The
runs used a one-off script around the model that is not part of the
repository, so no make target reproduces this table. The following table
gives the share of the error power that each source carried, with rounding
half to even.

================================ ============ =============================
Source                           Share        SQNR with only this source
================================ ============ =============================
product shift (``mdt_xsp``)      33 %         44.0 dB
first inverse halving            21 %         40.7 dB
inverse twiddle rounding         14 %         41.4 dB
second inverse halving           12 %         44.5 dB
each forward halving             under 1 %    66 to 90 dB
forward twiddle rounding         under 1 %    65.3 dB
twiddle quantization             under 1 %    95 dB or more
template spectrum                under 1 %    69.7 dB
================================ ============ =============================

Nearly all the error was made in or after the product, and twiddles of 16
fraction bits changed the result by less than 0.2 dB. Rounding half to even
instead of half up gained 0.8 to 1.9 dB with the register masks and about
6 dB once fraction bits were kept after the product. The product bound from
T_pk and three fraction bits in the inverse gave the figures of section 9.

7.1 Error budget
----------------

The error of one correlation output sample is bounded statistically. A
worst-case bound from the triangle inequality was worked out on the same
plans and came to between 7,800 and 1,500,000 LSB on the runs of the table
below, four to five orders of magnitude above the errors seen, so it bounds
nothing of use. The statistical bound models every rounding of section 3 as
an independent error of zero mean whose power is the largest the rounding
can have, a quarter of its step squared on each part, so a complex sample
gets q/2 with q = 1 for the forward stages, the slots of ``mdt_ffw`` and the
template spectrum, and q = 1/64 (steps of 1/8 LSB) in ``mdt_xsp`` and
``mdt_fiv``. The quantization of a twiddle (each part within 2^-16 of the
exact value) adds P 2^-31 at a slot, P being the mean signal power there.
Errors are powers per complex sample in LSB^2 of the unit in question.

The following table gives how the error power E and the signal power P
change along the chain of a job with the plan of the Interface
Specification, section 9.1.

==================================== ========================================
Step                                 Effect
==================================== ========================================
butterfly stage                      E and P double
halving (H_i > H_(i-1), HI_i >       E and P are quartered, then q/2 is added
HI_(i-1))                            to E
active twiddle slot                  q/2 + P 2^-31 is added to E
product, shift s                     E_z = (E_x P_t + E_t P_x + E_x E_t) /
                                     4^s, plus 1/128 for s > 3
inverse input                        E_z N / 4^HI_n reaches the output
output                               real part E_y / 2, rounding at most
                                     1/2 LSB
==================================== ========================================

E_x and P_x belong to the data spectrum (forward plan H_x), E_t and P_t to
the stored template spectrum (plan H_t, template entering shifted by e_t).
E_y is the error power at the inverse output, the inverse stage and slot
terms included. With sigma = sqrt(E_y / 2) the bound of one output sample is

    B = 6 sigma + 1/2 LSB

and, because the output approximates 2^g c[k], B 2^-g in the units of the
exact correlation c[k] of template samples and U12.4 counts. The bound is
statistical: it assumes independent roundings, and a sample may exceed it
with a probability of the order of that of a 6-sigma normal deviation. It
covers the transforms only, so input values that differ from the ones
assumed (the FIRST_PHOTON correction, for example) add their own error.

The bound was checked against the bit-exact model ``dv/model/sdf_fixed.py``
by ``make chain-bound`` on commits 7a52155, 955dc2c and 4517482. It
runs a template job and a data job at every size with five templates (64
chips of 0 or 20,000, 64 chips of +12,000 or -12,000, 32 chips of 0 or 1,
256 chips of +32,767 or -32,767 and 64 graded chips) and three histograms
each (low counts with two echoes, full-scale random counts, random corrected
values), 60 runs, and compares every output sample with 2^g c[k] computed
exactly. The following table gives the result, which was the same in both
runs.

=============================== =============================================
Figure                          Value
=============================== =============================================
largest error against B         0.413 of B (2.85 LSB against 6.90 LSB, 2,048
                                points, corrected values)
largest error                   13.6 LSB against a B of 49.7 LSB
runs above B                    none of 60
gain g of the chain             equal to the plan of the Interface
                                Specification in every run
=============================== =============================================

7.2 Grid step
-------------

In a MULTI_EVENT frame every corrected value is 16 h with an integer count
h, so the exact correlation of a CODED channel is a multiple of 16 2^z,
where 2^z is the largest power of two that divides every template sample.
The lane output approximates 2^g times that correlation, so its exact
values lie on a grid of Q = 2^(g + 4 + z) output LSB. Rounding every
sample to the nearest multiple of Q would recover the exact values, and
with them the exact ties of codes with chips of one height, wherever the
error of a sample stays below Q / 2. The peak unit does not round, for the
reasons below.

A grid step Q_min fixed per size would have to lie above twice the largest
bound B of section 7.1 over every plan the hardware can run at that size.
``make chain-bound`` searches those plans. It takes every data job of a
MULTI_EVENT frame (S = 16 A with A = 1 to 2^23 - 1 and M = 65,535) and
every template job (M_t = TMAX 2^e_t for each template shift a 16-bit
sample can take, S_t from M_t to 256 M_t, and T_pk from M_t / 2^H_t to
sqrt(2) S_t / 2^H_t) on a grid of two points per octave, together with
the tops of the forward buckets, where B is largest. It works out the AUTO
plan of each pair and takes the signal powers at the largest the bounds
allow. A grid of eight points per octave, run once at 256 and 2,048 points
outside the make target, gave the same worst plans. The following table
gives the result, which ``make chain-bound`` checks against the values
stated here.

======= ============ =========================================== ========
N       worst B      plan (data A, template)                     Q_min
======= ============ =========================================== ========
256     224,803 LSB  A = 1, H_x = 0, H_t = 8, s = 4, HI_n = 0    2^19
512     226,138 LSB  A = 1, H_x = 0, H_t = 8, s = 4, HI_n = 1    2^19
1,024   226,138 LSB  A = 1, H_x = 0, H_t = 8, s = 4, HI_n = 2    2^19
2,048   226,470 LSB  A = 1, H_x = 0, H_t = 8, s = 4, HI_n = 3    2^19
======= ============ =========================================== ========

The worst plan at every size is a single event against 256 chips of
M_t = 130,816, for which the product shift is only 4, and the forward
roundings of the data job are multiplied by the whole template spectrum.
Q_min = 2^19 lies above the range of the 18-bit samples, so a grid fixed
per size rounds no channel whose exact correlation is nonzero.

A grid step taken from each channel's own plan does not help either. In
every miss of the seven MULTI_EVENT CODED top-level cases that miss the
99 % target, the channel's own bound is above Q / 2, as the following
table gives (seed 1, ``make run-top.<case>`` on commit 1e4b2ae, the bound
B of the float check, Q / 2 in output LSB). The FIRST_PHOTON cases have no
grid, because their corrected values are not multiples of 16.

===================== === == ====== ============ ======
Case                  g   z  Q / 2  B of channel Misses
===================== === == ====== ============ ======
coded_2048            -10 6  0.5    73.4 LSB     14
coded_512             -8  6  2      291.4 LSB    11
coded_auto_1024_multi -12 5  0.125  49.9 LSB     3
coded_auto_256_multi  -12 0  0.002  78.5 LSB     4
coded_zs_512_multi    -11 6  0.25   38.9 LSB     2
coded_zs_1024_multi   -12 5  0.0625 41.4 LSB     3
coded_zs_2048_multi   -13 14 16     28.6 LSB     2
===================== === == ====== ============ ======

The chain's error is therefore larger than the grid in exactly the cases
whose ties decide the misses, and rounding cannot make the hardware's
choice follow the float model there. The 0 and 1 template run of ``make
chain-bound`` at 2,048 points shows the same on the bit-exact model: g = -2
gives Q = 4, the bound is 12.0 LSB and the largest error 3 LSB, above Q / 2.

8 Verification
==============

The unit bench ``dv/unit/sdf`` drives the three units on one stream and a
second ``mdt_fiv`` on its own stream. It gives every job the bounds of the
Interface Specification, section 9.1 (S the sum of the absolute input
values, M = 65,535 for data, S = TSUM 2^e and M = TMAX 2^e for a template).
It checks the outputs in two ways: a float64 reference computed in the
bench (a direct DFT or a circular correlation in real arithmetic, scaled by
2^g), and the fixed-point model ``dv/model/sdf_fixed.py``, which implements
section 3 sample by sample and compares the dumped unit outputs and gains.
The cases are listed in the following table.

============ ==================================================================
Case         Check
============ ==================================================================
ffw          every size with the register schedule and with AUTO, random,
             signed full-scale and constant full-scale blocks back to back,
             spectrum within 8 LSB (rms 2 LSB) of the DFT with the register
             schedule; with AUTO the bound grows by sqrt(2) per unhalved
             stage; one gain pulse per data job
gaps         as ffw with 30 % random input gaps
size_change  seven frames of mixed sizes with flushes and no reset, AUTO
delay        PULSE mode at every size with gaps: ffw and the whole chain are
             exact delays, side-band included, and every gain is 0
sqnr         template job then a full-scale random histogram at every size,
             AUTO, correlation SQNR against 2^g c at least 55 dB (worst of
             five), no asat
lowcount     2,048 bins, 400 shots, ambient 0.01 photons a bin and shot, a
             50-photon echo, MULTI_EVENT counts and FIRST_PHOTON corrected
             values with their S bounds; SQNR printed, no asat
saturate     constant full-scale histogram, AUTO clear, all mask bits clear:
             asat at mdt_ffw and mdt_fiv
bitexact     every size with 20 % gaps, three settings each (AUTO on
             histograms, AUTO clear with a random schedule on signed
             full-scale data that saturates, PULSE mode): template job, two
             data jobs and a flush through the chain, and two complex blocks
             and a flush through the stand-alone ``mdt_fiv``; bit-exact
reset_mid    reset in the middle of a data job with samples in every unit,
             no output valid in reset, then a clean frame from the first
             cycle after reset; bit-exact
tpl_asat     a template job whose spectrum saturates (AUTO clear, no
             halving) marks the next data job with asat, and a clean template
             job of the next frame clears it; bit-exact
edge         every size, a 4-sample and a 256-sample template, a channel with
             full scale on bin 0 only and a full-scale random channel; no
             asat; bit-exact
tpl_range    0/1 template and full-range random template at every size on
             full-scale random histograms; SQNR printed, no asat
auto_toggle  N = 512, AUTO toggled between frames, then the masks changed
             between frames with AUTO clear, the template job issued when
             AUTO or the mask of the stored spectrum differ; bit-exact
bound_edge   every size, a channel whose S is LIM 2^k - 1 with the largest k
             the size allows; no asat; bit-exact
product_sat  N = 256, AUTO clear, every stage halving, product shift 2: asat
             from the product alone reaches the job's OR; bit-exact
============ ==================================================================

"Bit-exact" means that every output sample of ``mdt_ffw``, ``mdt_xsp`` and
both ``mdt_fiv``, side-band included, and every gain equal the model, with
``asat`` compared as the OR over each job (section 3.10).

The bench writes one set of files per run for the model, one sample a line
in decimal. The following table gives them.

=============== ================================================================
File            Line
=============== ================================================================
R.snap          two lines "size coded sfwd sinv xshift auto", slots 0 and 1
R.ffw_in        "data sb scale", ``mdt_ffw`` input, scale being the
                ``fir_scale`` word on a job's first sample and 0 elsewhere
R.ffw_out       "re im sb", ``mdt_ffw`` output
R.xsp_out       "re im sb", ``mdt_xsp`` output, 21-bit values in 1/8 LSB
R.fiv_out       "re sb", ``mdt_fiv`` output of the chain
R.gain          "g", one line per ``ffw_gain_valid`` pulse
R.solo_in       "re im sb mask", input of the stand-alone ``mdt_fiv`` (21-bit
                values in 1/8 LSB), mask being the inverse mask of its plan
                word on a job's first sample and 0 elsewhere
R.solo_out      "re sb", its output
=============== ================================================================

The bench gives the stand-alone ``mdt_fiv`` the snapshot's CFG_SCALE_INV as
the inverse mask of every data job and zero for flush jobs.

The model does not cover two cases that depend on cycle timing rather than
on the sample stream: the slot conflict of section 4 and a change of L
between frames without a reset. Both affect flush samples only. The
size_change case covers the second against the float64 reference.

The same bench is also built for smaller transforms, with ``MAX_BINS`` set
as a parameter of the build, so that the number of stages follows the
size. Every case then runs at the sizes up to ``MAX_BINS`` and checks
against the same float64 reference and fixed-point model. The lowcount
case runs at ``MAX_BINS`` bins with the echo at the same fraction of the
range. The following table lists the builds.

======== ======== ====== ===== ============================================
Bench    MAX_BINS Stages Cases Cases run
======== ======== ====== ===== ============================================
sdf      2,048    11     15    every case above
sdf256   256      8      14    every case above except size_change, which
                               needs all four sizes
sdf512   512      9      6     bitexact, delay, sqnr, edge, reset_mid and
                               auto_toggle, the odd stage count whose last
                               slot has one position
======== ======== ====== ===== ============================================

All three benches are part of ``make test`` (``make test-sdf``, ``make
test-sdf256``, ``make test-sdf512``) and so of ``make check`` and
``.ci/run``. The ``.ci/run`` of commit de7554b ended without a failure, so
every case of the three passed there. The control modules of the
transforms (``mdt_ffw_ctl`` and ``mdt_fiv_ctl``) were split out after that
run. On the split RTL (commit d623073) ``make test-sdf``, ``make
test-sdf256`` and ``make test-sdf512`` passed 15, 14 and 6 of their cases,
and all three benches passed in ``.ci/run`` on commit 1205d3a (release
RTL).

9 Results
=========

The following table gives the correlation SQNR measured by ``make sdf-sqnr``
on commit fb77241 and again on commit 955dc2c, whose RTL is the release RTL
of commit cac5787 (AUTO set, five full-scale random histograms per size,
256-chip random binary template, bench seed 1). Both runs gave the same
figures.

========== ============ ====================== ============
N          worst        five histograms        target
========== ============ ====================== ============
256        68.4 dB      68.4 to 77.8 dB        55 dB
512        64.9 dB      64.9 to 73.0 dB        55 dB
1,024      60.8 dB      60.8 to 70.2 dB        55 dB
2,048      59.0 dB      59.0 to 72.1 dB        55 dB
========== ============ ====================== ============

The target is met at every size on this seed. No other seed was measured.

``make sdf-sqnr`` also printed the following figures in both runs, which
have no target.

=================================================== ========================
Run                                                 SQNR
=================================================== ========================
low-count, MULTI_EVENT counts (S = 131,232)         45.0 dB
low-count, FIRST_PHOTON corrected (S = 107,998)     68.7 dB
0/1 template, N = 256, 512, 1,024, 2,048            96.0, 89.4, 89.8, 86.7 dB
full-range template, N = 256, 512, 1,024, 2,048     76.2, 64.5, 68.3, 69.0 dB
=================================================== ========================

No run of ``make sdf-sqnr``, ``sdf.edge`` or ``sdf.bound_edge`` set
``asat``. ``make test-sdf`` compared every output sample and gain of
``sdf.bitexact``, ``sdf.reset_mid``, ``sdf.tpl_asat``, ``sdf.edge``,
``sdf.auto_toggle``, ``sdf.bound_edge`` and ``sdf.product_sat`` with the
model without a mismatch.

The requirement names no template. The 55 dB target holds for a 256-sample
random binary template at +-32,767 on full-scale random MULTI_EVENT
histograms with AUTO set, on the worst of five histograms per size in
``make sdf-sqnr`` and on the worst of 200 histograms at 2,048 points in
``make sqnr-templates`` below. The precision depends on the template,
because the product bound P = S min(S_t, T_pk 2^H_t) of the Interface
Specification, section 9.1, is lowered only where the template spectrum is
spread. A template whose spectrum sits in a few bins has T_pk 2^H_t near or
above S_t, so the product shift drops as many bits as with P = S S_t.
Periodic templates and codes of a few long chips therefore reach less, down
to 48.4 dB for a period-2 template at 2,048 points and 27.6 dB at 256
points, on the worst of 200 histograms.

The following table gives the correlation SQNR per template class measured
by ``make sqnr-templates`` (outside CI) with seed 1 on commit eca2663. It
runs the bit-exact model ``dv/model/sdf_fixed.py`` with AUTO set on
200 full-scale random MULTI_EVENT histograms (counts 0 to 4,095), each
class taking the first N bins of the same histograms, and 40 templates of
256 samples at +-32,767 per class, five histograms per template. A
balanced code holds equal numbers of positive and negative chips in random
order, and a periodic template starts at a random phase. The SQNR of a
histogram is that of ``sdf.sqnr``, and the pooled figure sums the error
energies and the energies of the float64 correlation over all 200
histograms. The target fails when the random binary class reads below
55 dB on its worst histogram at 2,048 points, and has no other threshold.

================================== ===== ============ ============
Template                           N     worst of 200 pooled
================================== ===== ============ ============
random binary                      2,048 58.1 dB      64.7 dB
balanced code, 32 chips of 8 bins  2,048 55.1 dB      57.5 dB
balanced code, 16 chips of 16 bins 2,048 53.7 dB      56.5 dB
period 2                           2,048 48.4 dB      54.9 dB
period 4                           2,048 50.6 dB      55.2 dB
period 2                           256   27.6 dB      72.9 dB
================================== ===== ============ ============

At 256 points a period-2 template of 256 samples puts the whole correlation
into one frequency bin, whose amplitude is the random spectrum component of
the histogram at N/2. The worst figures come from the histograms whose
component there is small, so they vary strongly with the histograms drawn.
The random binary template is not zero-sum, and its correlation holds the
histogram mean times the template sum, which adds signal to most runs and
raises its pooled figure above those of the balanced codes. No run of
``make sqnr-templates`` set ``asat``, and the gain g was -23 at 2,048
points in every class.
