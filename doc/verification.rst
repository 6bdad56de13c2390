=====================================
Meerschaum-DTOF Verification Plan
=====================================

1 Testbench
===========

The block is verified at its ports by a module-based SystemVerilog
testbench that runs under Verilator with timing and assertions on. Firmware
behaviour is written as tasks, and every port group has its own
bus-functional model. Expected values come from a transaction-level
reference model of one frame, written from the Interface Specification and
the Arithmetic sections of the Lane Front, Transforms and Peak Detection
datasheets, and from a float64 model in Python that replays the same
stimulus. No expected value is taken from the design.

The following table lists the parts of the testbench.

====================== ==========================================================
Part                   Contents
====================== ==========================================================
mdt_dv_pkg             settings type, record field helpers, the seeded generator
                       (xorshift64*), the dither LFSR and the failure report
mdt_tdc_bfm            photon and TDC model of the 16 channels, directed mode,
                       stimulus file
mdt_laser_bfm          laser driver model, fire checks, starts each shot in the
                       TDC model
mdt_tdc_contract_chk   checks of the TDC contract on the driven ports
mdt_apb_bfm            APB4 requester with PSTRB and PSLVERR, PREADY checks
mdt_apb_chk            APB4 protocol assertions, bound to the ports of mdt_top
mdt_top_chk            assertions between units of mdt_top on the ports of
                       their instances, bound to mdt_top
mdt_axi_mem            AXI4 write slave memory with stalls, delayed and error
                       responses, protocol checks and ring slot bookkeeping
mdt_ring_reader.svh    firmware-style record extraction through RING_HEAD and
                       RING_TAIL
mdt_watchdog           cycle watchdog, fails a test that does not finish
mdt_latency_mon        frame latency against the specified bounds
mdt_ref_model          bit-exact reference model of a frame (package
                       mdt_ref_pkg)
mdt_float_model.py     float64 expectations and range comparison
tb_mdt_top             top-level cases on mdt_top, with the long random run,
                       register map, reset and TDC overflow cases in
                       tb_mdt_top_regress.svh and the port timing after
                       reset in tb_mdt_top_reset.svh
tb_dv_selftest         self-test of every part above without the design
====================== ==========================================================

All outputs of the models change on the falling clock edge and all inputs
are sampled on the rising edge. A cycle number is the count of rising edges
since time zero, and every model uses the same count.

2 Bus-Functional Models
=======================

2.1 TDC and laser
-----------------

The laser model samples ``laser_fire`` and hands the cycle, dither and shot
ID to the TDC model, which draws the photons of the shot for every channel.
It also checks the fire side of the contract.

The following table gives the photon model of a channel.

================= ===========================================================
Source            Model
================= ===========================================================
ambient light     Poisson count per shot, uniform over the TDC range
echoes            up to four, Poisson count per shot, pulse of one chip width
                  plus Gaussian spread, optionally a pulse train (code chips)
dead time         photons closer than the dead time to the previous detected
                  photon are not detected
foreign lidar     with a probability per shot, a Poisson burst at a random or
                  fixed time, not tied to the fire
dark shots        selected shots without any photon
late photon       a photon near the end of the 16-bit range on selected shots
================= ===========================================================

A detected photon at timestamp ts of a shot fired in cycle F has the photon
cycle P = F + floor((8 dither + ts) / 100). It is presented in a cycle in
P + 1 .. P + CFG_TDC_LAT, at most one event a cycle per channel. With the
rate limit on, the reported stream of a channel conforms to one event per 4
cycles with bursts of 4 (a GCRA with increment 4 and tolerance 11). A
photon that cannot be presented within its latency is lost inside the TDC
model and never driven. Last-of-shot comes exactly once per shot, with the
last event or alone after the end of the reported range.

Directed mode replaces the photon model with explicit timestamps and
minimum latencies per shot ID and channel. Every driven event, lone
last-of-shot and shot is written to the stimulus file of the case and kept
in a queue for the reference model.

The following table lists the contract checks.

========================== =====================================================
Check                      Where
========================== =====================================================
fire at least CFG_PERIOD   laser model
after the previous fire,
across STOP and RUN
one-cycle fire strobe,     laser model
dither and shot ID held
shot ID from 0, +1 a fire  laser model
dither sequence (LFSR      laser model
from CFG_DITHER_SEED)
no fire before every       laser model and contract checker
enabled last-of-shot
event latency window       contract checker
one last-of-shot per shot, contract checker
no event outside a shot
rate and burst limit       contract checker
no fire from reset until   top testbench
RUN and the end of the
sweep
========================== =====================================================

The spacing is measured between fire strobes, because a shot starts with
its strobe (Interface Specification, section 4.1). Every fire after the
first one since reset must come at least CFG_PERIOD cycles after the
previous fire. No case of the specification allows a shorter spacing. The
first shot after a RUN and the first shot of a frame held at admission
wait for the period and may come later (sections 6.1 and 6.3). DITHER
delays the laser pulse behind the strobe and leaves the strobe spacing as
it is, so two laser pulses can be up to 255 ns closer than CFG_PERIOD
cycles. The check therefore runs on across STOP and RUN in every case. It
starts anew at reset, for which the specification gives no spacing. The
period is the one the testbench last set. While a settings change is
pending, the frame of the next fire is not known, so the testbench sets
the smaller of the old and the new CFG_PERIOD. At the first fire after
each RUN of the testbench the model prints its spacing (``LASER first
fire after RUN``).

The last-of-shot check skips the first fire after a RUN of the testbench.
The testbench may have written a new CFG_CH_EN by then, and the model no
longer knows the enabled channels of the previous shot's frame.

The contract checker ignores a fire while the block is in reset. Flops and
memories start from random values, and when the reset synchronizer's output
starts low the units see no falling reset edge, so they keep those values
up to the first rising edge in reset and ``laser_fire`` can be high on it.
The top-level testbench takes the block to be in reset while ``rst_n`` is
low and on the first two rising edges after it rises. Section 3 of the
Interface Specification holds the block in reset up to edge 3, so a fire on
edge 3 reaches the contract checker, and the fire check of section 6 fails
on it because no RUN can have completed by then. The gate-level testbench
uses ``rst_n`` alone. The top-level testbench prints a fire on the first
edge in reset (``RESET-FIRE``) and fails on a fire on any later edge before
RUN or the end of the sweep (section 6).

2.2 APB4
--------

The APB model serves transfer requests from a queue in one process, so a
call site only waits for its ticket. A request queued while a transfer is in
flight follows it back to back, with the next setup phase right after the
access phase. It fails on PREADY high in reset, on a
wait state later than three edges after reset release (the Interface
Specification allows one), on a PREADY time-out, and on unknown PSLVERR or
PRDATA.

PPROT is ignored by the block (Interface Specification, section 2), so the
model drives a random PPROT on every transfer, held from the setup phase to
the end of the access phase. It is drawn from a generator of its own,
seeded from the run's seed (``+verilator+seed``) and the case name when the
first transfer starts, so the other random streams of a case are the same
as without it. The seed is printed with the first transfer (``APB PPROT
seed``). ``top.regs_spec`` also forces PPROT to 7 for a read of ID and a
write and read of CFG_GATE.

By default a call is answered on the falling edge after its access phase,
so the next call of the same process leaves at least one idle cycle. In
back-to-back mode (``back_to_back`` set) the model answers on the rising
edge that ends the access phase, so a call made by the caller in that time
step has its setup phase in the next cycle. The model marks the ticket of
every transfer whose setup phase follows an access phase with no idle cycle
and counts them (``joined``). A case that runs a sequence in this mode
requires every ticket after the first to be marked and as many tickets
issued as the sequence has transfers, so a sequence that was cut by an idle
cycle or by another process's transfer fails. ``dvself.apb`` compares the
count with the joins seen on the wires in both modes.

2.3 AXI4 memory and ring reader
-------------------------------

The memory accepts write addresses and data independently, with random
stalls on AWREADY and WREADY and a random delay, with a floor, before each
response. It can answer SLVERR, DECERR or EXOKAY on the next bursts or at
random, and it can offer the response of a burst abandoned by a reset, in
reset and after it, until the block takes it or a number of edges has
passed. It fails on any of the
following: a transfer request in reset, AWSIZE other than 3, a burst other
than INCR, AWID other than 0, more than 16 beats, an unaligned address, a 4
KB crossing, a burst outside the ring or splitting a record, a wrong WLAST,
partial strobes, a request or beat that changes or drops while stalled,
more than eight writes outstanding, and a write to a ring slot that
firmware has not read yet. The top testbench also checks the constant
address outputs of the Interface Specification.

The ring reader reads RING_HEAD, takes the records from memory from the
tail up to the head, fails if the head passed a slot whose response has not
returned, and writes RING_TAIL. Each record keeps the cycle of its write
response for the latency monitor.

3 Reference Model
=================

The model takes the settings of a frame, its shots (cycle and dither) and
the driven events, and gives the expected records of every channel in
order, the frame record fields and the per-channel counts. It keeps the
template state between frames (committed and staged buffers, valid bit,
stored spectrum with its size and forward schedule, W1, W2, L and the
template saturation flag) and runs a template job at the preparation of a
CODED frame when the Interface Specification requires one.

The following table gives the parts of the model and their source.

======================= =========================================== ==========
Part                    Rule                                        Status
======================= =========================================== ==========
acquisition             shot window 1 .. K cycles after the fire,   complete
                        FIRST_PHOTON, early shots, bin mapping,
                        out of gate, saturation at 4,095
pile-up correction      Lane Front Arithmetic 2.2, tables rebuilt   complete
                        from their formulas
summary and background  Lane Front Arithmetic 2.4                   complete
matched filter          Lane Front Arithmetic 2.5                   complete
transforms and product  Transforms Arithmetic 3.2 to 3.7, block     complete
                        level (sums then differences per group)
thresholds, maxima,     Peak Detection Arithmetic 3.2 to 3.9        complete
separation,
interpolation, SNR
records and frame       Interface Specification section 7           complete
record
TDC drops, stall cycles not predicted; checked against zero or      partial
                        against the counters
======================= =========================================== ==========

The model does not predict which events a full FIFO loses or how long a
frame is held. Cases whose rate is within the specification expect zero
drops. The stall cycles of a frame record are checked against STAT_STALL
only (frames with a nonzero stall field).

In NOTPL records the model gives ASAT 0 (Interface Specification, section
7), and the flag is compared like every other bit of the record.

The model was checked in the self-test bench on directed frames against
expected values written as constants in the bench, on the datasheet case D -
h = 1, h = 619, S = 620 (63,783), and for the transforms against a direct
float correlation (SQNR of 63 to 74 dB at 256 to 2,048 points with a
256-chip template).

4 Float Model
=============

``mdt_float_model.py`` reads the stimulus file and a frame file with the
settings and the records read from the ring. It rebuilds each histogram
with the acceptance rules, applies -S ln(1 - h/D), filters with
``scipy.signal.correlate`` (PULSE) and finds the background as the lower
median of the segment sums. In CODED mode the circular correlation is summed
directly by ``scipy.signal.correlate`` over the histogram extended by its
first 255 bins, so integer counts and templates give exact integer values
and exact ties, and it must agree with the ``numpy.fft`` correlation within
10^-9 of its largest value. sigma is the Poisson deviation of the U12.4
data, whose variance is 16 times its mean, scaled by S / D_s.

The local maxima above the threshold and detection floor of the Interface
Specification, section 9.2, come from ``scipy.signal.find_peaks`` with the
threshold as height and plateau_size 1, run on the samples padded with minus
infinity at both ends, so that a missing neighbour passes. Only maxima
strictly above the threshold are kept. find_peaks reports the middle of a
plateau, and the hardware rule (at least the left neighbour and above the
right one) takes its last sample, so the model takes the right edge of
every plateau. The same rule also makes the last sample of a flat step
entered from above a maximum, which find_peaks does not report, and the
model adds those. The list is compared with the rule evaluated directly,
and a difference fails the check. The separation rule and the four-echo
limit of the Peak Detection datasheet (sections 3.5 and 3.6) are then
applied, lag 0 taking part, and ranges are refined by parabolic
interpolation.

For every CODED channel the model works out the plan of the Interface
Specification, section 9.1: S and M from the accepted events and early
shots, e, S_t, M_t and H_t from the template, and H_x, s, HI_i and g. T_pk
is taken from the float64 template spectrum, and because the stored
spectrum differs from it by the rounding of the forward transform, the plan
is worked out for both ends of a worst-case interval around it. The gain
field of every echo record must equal one of these gains (-CFG_FIR_SHIFT in
PULSE mode), and a mismatch fails the check.

Every float detection off the edges with an SNR of 10 or more must have an
echo record of its channel within 1/16 bin. Each miss is printed with its
class, judged against the error bound B of one correlation sample, which is
the bound of the Transforms datasheet, section 7.1, divided by 2^g. In
FIRST_PHOTON mode the corrected values that enter the chain differ from the
float ones by up to 1.065 LSB a bin (Lane Front datasheet, section 2.2,
measured at S = 4,095), so 1.065 times the sum of the absolute template
samples is added to B as a worst case. In PULSE mode B is 1/2 LSB of the
FIR output rounding plus the same input term over the coefficients. The
classes are listed in the following table.

===== ========== =============================================================
Class Name       Rule
===== ========== =============================================================
a     selection  no record within one bin of the lag, and a rival lag could
                 have won the separation or the four-largest comparison: the
                 largest float difference the chain would have to overturn is
                 below 2B, the bound of a difference of two samples
b     flat top   a record within one bin of the lag lies within the vertex
                 positions that samples moved by at most B allow for a
                 feasible maximum there, which is always so when the
                 curvature abs(a - 2 c0 + b) is below 4B
c     other      every other miss, including a class a or b miss whose
                 difference or record lies beyond the bound
===== ========== =============================================================

For a rival of the four-largest comparison that float64 removes by
separation, the difference to overturn is the smaller of its gap to the
maximum that removes it and the margin by which that maximum is a
candidate at all (its gap to either neighbour or to the threshold), because
the chain can also take the remover out of the candidates. A remover that
ties exactly with its left neighbour is therefore no obstacle.

The script prints both values, the difference and the bound for class a,
the curvature, 4B and the vertex span for class b, and ends with a line
``MISS CLASSES a= b= c=``. A class c miss points at the model or the RTL
and is investigated. The pass rule is not changed by the classes: the
script exits with an error when fewer than 99 % of the detections are met,
when a gain differs, when a line cannot be parsed or when there is no
detection to compare.

A frames file may also list the planted echoes of a frame, as a lag and a
tolerance per channel. In such a channel every float detection at SNR 10 or
more must lie within the tolerance of a planted echo, and one that does not
is printed as a STRAY line and makes the script exit with an error. The
script prints the detections compared in PULSE and in CODED frames and the
number found near a planted echo, with the largest distance to one.

5 Self-Test Bench
=================

The self-test bench runs the models without the design. It is declared as
bench ``dvself`` in ``dv/top/top.mk``. Negative checks arm an expected
failure message and fail the case if the check does not fire.

The following table lists the cases.

============= ================================================================ =======
Case          Checks                                                           Result
============= ================================================================ =======
tdc_random    300 shots on 16 channels with ambient light, two echoes, dead    pass
              time, foreign lidar and dither: contract checker, laser checks,
              stimulus file content, histogram peak at the echo position
tdc_rate      heavy light with the rate limit: conformance and loss inside the pass
              TDC model; the checker catches a stream above the rate
tdc_directed  bin 0, last bin, one LSB outside each gate edge, a burst of 4 on pass
              one bin in back-to-back cycles, a late photon after the close:
              exact cycles and model histograms in both modes
tdc_negative  the checkers catch an event outside its latency window, a        pass
              missing last-of-shot and a fire below the period
apb           writes, reads, byte strobes, PSTRB 0, PSLVERR; wait state and    pass
              PREADY in reset caught; a read in the first cycle after reset;
              an idle cycle between calls by default and none in
              back-to-back mode, counted on the wires and by the model
axi_mem       bursts with stalls, delayed and two SLVERR responses, memory     pass
              contents; 4 KB crossing, WLAST, ring bounds and overwrite caught
ring          records read back through head and tail in a ring of 8; a head   pass
              ahead of the responses caught
model_frame   directed PULSE and FIRST_PHOTON frames: histogram, counts, close pass
              cycle, Coates values, clamp and dead bins, filter, background,
              echo records with interpolation and edge; each of five record
              faults caught
model_coded   template jobs at every size, correlation SQNR of the model       pass
              against a float correlation at least 55 dB, gain exponent
float_model   the float script passes on the model's own records (PULSE        pass
              MULTI_EVENT, FIRST_PHOTON, CODED) with PULSE and CODED
              detections compared and every PULSE detection near a planted
              echo. A copy with every echo range 40/256 bin later fails with
              MISS lines and the 99 % message, a copy with one CODED gain
              raised by 8 fails with a GAIN line and the gain message, and a
              copy with the planted echoes one filter centroid late fails
              with STRAY lines and the planted-echo message
latency       bounds of 21,500 and 6,000 cycles, an excess caught; the         pass
              watchdog fires
============= ================================================================ =======

The results are from ``make JOBS=2 TEST_JOBS=2 test-dvself`` (seed 1) at
commit 3e6fb42, in which all eleven cases passed.

Note that ``float_model`` sets the model's mean and sigma exponent offsets
to 0, so the thresholds are those of the Peak Detection datasheet.

The first PULSE frames of ``float_model`` (40 shots MULTI_EVENT, 64 shots
FIRST_PHOTON) stay below SNR 10, because the detection floor of CFG_PK_MIN
= 3 is also the least SNR denominator. After the CODED frames, whose
stimulus is unchanged, the case therefore runs two MULTI_EVENT frames of
80 shots at 2,048 bins (echoes of 2 and 1 photons a shot) and two
FIRST_PHOTON frames of 128 shots at 512 bins (echoes of 0.5 and 0.2
photons a shot). Their frames list every planted echo at the mean photon
time of its 8 LSB chip as a bin position, less the centroid of the FIR
coefficients (4 bins), with a tolerance of half a chip (2 bins), which
also covers the early bias of the dead time. The case fails unless the
script reports at least one compared PULSE detection, one compared CODED
detection and one PULSE detection near a planted echo.

The following table gives the results of ``SEEDS="1 2" make JOBS=2
run-dvself.float_model`` at commit 3e6fb42. Both seeds gave the same
figures, because the stimulus does not depend on the random initial
state.

============================== ==============================================
Figure                         Value
============================== ==============================================
PULSE ranges within 1/16 bin   74 of 74
CODED ranges within 1/16 bin   122 of 123, the miss of class a
all ranges within 1/16 bin     196 of 197 (99.49 %)
PULSE near a planted echo      74 of 74, farthest 1.50 bins
============================== ==============================================

Each faulty copy must make the script exit with an error, and its output
must hold two markers: the MISS lines and the line with the percentage
below 99 %, the GAIN line and the line that counts one gain that differs
from the plan, or the STRAY lines and the line that counts the detections
away from every planted echo. A copy rejected for another reason, such as
the lack of any detection, fails the case. The shifted copy misses all 197
detections and the late copy has all 74 PULSE detections as STRAY lines.
The ``lmodel.peak_rules``, ``lmodel.peak_pulse`` and ``lmodel.peak_coded``
cases, which call the script's detection function, passed after the change
with seed 1 (``make JOBS=2 run-lmodel.peak_pulse`` and likewise), with 168
PULSE and 150 CODED ranges checked and none missed, the figures of the Lane
Model Notes.

6 Top-Level Cases
=================

Each case resets the block, waits for the sweep, programs the settings and
the ring, starts with RUN, reads records like firmware while the block runs,
and ends with STOP and a wait for STATUS idle with both buffers FREE. Every
record of every frame is compared bit-exactly with the model, in order per
channel, and the channels of each lane (the enabled channels dealt
alternately to the two lanes) must appear in ascending order, each
channel's records together. The frame record is compared field by field (type, flags, count,
frame number, saturated bins, zero TDC drops where the rate is within the
specification). At the end the number of fires must equal the first shot
of the frame after the last frame record, so that a frame cut short
without its frame record or a fire after the last frame fails the case.
STAT_FRAMES, STAT_SAT, STAT_STALL, STAT_DROP, STAT_SHOT_TMO, STAT_REC_DROP
and the CH_RATE and CH_OOG of the last frame must agree with the model. The
latency of every frame with an accepted event is printed, and in the cases
with a memory without stalls it is checked against 21,500 cycles at 2,048
bins and 6,000 cycles at 512 bins.

The cases that enable every interrupt cause end with an interrupt check.
These are pulse_multi, pulse_first (with pulse_first_2048_floor_off),
coded_2048, coded_512, the coded_auto, coded_mask and coded_zs cases,
coded_stop_2048, long_random, tdc_overflow and tdc_distinct_rate. With an
enabled cause in IRQ_STATUS, irq must be high. The enabled causes are then
cleared by a W1C write. Because irq is a register behind IRQ_STATUS
(Control datasheet, section 2.6), it is sampled four cycles after the
write, and it must be low there when the read of IRQ_STATUS that follows
shows no enabled cause. A cause raised in the cycle of the write stays set
and shows in that read, and irq is then expected high.

With seed 1 on commit 557ebcd every one of these 28 cases saw irq high with
FRAME_DONE pending (with TDC_DROP as well in tdc_overflow and
tdc_distinct_rate) and low after the write. A scratch copy of the bench
that expected irq high after the write failed coded_mask_512_multi, and
copies that expected one fire more, or counted one stray fire, failed
coded_short on the fire count.

The following table lists the cases.

================== ==================================================== ===============
Case               Scenario and checks                                  Review item
================== ==================================================== ===============
pulse_multi_2048   PULSE, MULTI_EVENT, 2,048 bins of 2 LSB, 16
                   channels, echoes, ambient, dead time, foreign
                   lidar, AXI stalls; float ranges
pulse_multi_512    as above at 512 bins
pulse_first_2048   PULSE, FIRST_PHOTON, 2,048 bins; float ranges
pulse_first_512    PULSE, FIRST_PHOTON, 512 bins; float ranges
coded_2048         CODED with a 64-chip template; float ranges          DR-9
coded_512          as above at 512 bins                                 DR-9
rate_burst         48 events a shot on one bin per channel, bursts of
                   4 every 16 cycles, CFG_TDC_LAT 184: no drop,
                   accepted count exact
dark_last_2048     8-shot frames, dark last shot, acquisition shorter   DR-6
                   than processing: stalls counted, latency
dark_last_512      as above at 512 bins                                 DR-6
foreign_late_2048  photon at 65,500 with its last-of-shot on every      DR-7
                   last shot: latency
foreign_late_512   as above at 512 bins                                 DR-7
mode_switch        CFG_MODE write in mid-acquisition, then MODE, FIR    DR-1
                   taps and shift under CFG_LOCK with a frame
                   boundary inside: every frame all-old or all-new
stop               PULSE frame, STOP after its first fire: frame        DR-10
                   record, FRAME_DONE, irq, W1C
reset_mid          reset during traffic, APB read of ID and a TDC
                   event in the first cycle after reset, reset
                   values, then two frames
corners_multi      every channel on bin 0, the last bin and one LSB
                   outside each gate edge, MULTI_EVENT
corners_first      as above in FIRST_PHOTON (early shots)
ring_full          ring of 24 not read for three frames: 23 records,
                   REC_DROP, frame records dropped, the rest in
                   order, STAT_REC_DROP exact
coded_short        CODED, CFG_SHOTS 10, period 64, memory without       DR-2 deadlock,
                   stalls: no hang, a template job in frame 0,          latency
                   latency of every frame
no_template        CODED with no template: NOTPL, no echoes, NO_TPL     DR-3
axi_error          three SLVERR responses: AXI_ERR, STAT_AXI_ERR, ring
                   still advances
shot_timeout       one channel never sends last-of-shot: SHOT_TMO in
                   every frame record and in STAT_SHOT_TMO
pileup             FIRST_PHOTON, high ambient light and a strong near   DR-4
                   echo: CLAMP and NOBG records must appear
saturate_coded     CODED with AUTO clear, 4,320 events on one bin per
                   channel: HSAT, STAT_SAT, ASAT from the transforms
================== ==================================================== ===============

dark_tail_512 is added to the cases above. It has three dark shots at the
end of every 16-shot frame at CFG_PERIOD 600 and a memory without stalls.

The cases of the following table cover the per-job transform schedule, the
detection floor and the template buffer. Unless noted they run CODED frames
at 1 LSB bins with a gate of 200, CFG_PERIOD 64, dither, a coded echo and
half an echo per channel, ambient light and foreign lidar. The coded_auto
and coded_zs cases require that no record carries ASAT and compare the
ranges with the float model. The coded_zs cases load a balanced on-off keyed
code of random chip order as a zero-sum template (Interface Specification,
section 10.3.1), +A on the chips that the photons follow and -A on the
others, and check that the template sums to zero. The coded_mask cases use
the masks of coded_2048 (CFG_SCALE_FWD 0x03C, CFG_SCALE_INV 0x180,
CFG_SCALE_XSP 9) and are compared bit-exactly only. Since CFG_SCALE_FWD.AUTO
is set at reset, the cases of the first table that run CODED frames use the
automatic schedule, except saturate_coded.

========================== ================================================= ===============
Case                       Scenario and checks                               Review item
========================== ================================================= ===============
coded_auto_2048_first      AUTO, FIRST_PHOTON, 400 shots, 64-chip template
                           of +-12,000; float ranges
coded_auto_1024_multi      AUTO, MULTI_EVENT, 400 shots, 64 chips of 0 and
                           20,000; float ranges
coded_auto_512_first       AUTO, FIRST_PHOTON, 400 shots, 32 chips of 0 and  RV-2
                           1; float ranges
coded_auto_256_multi       AUTO, MULTI_EVENT, 400 shots, 32 chips of
                           +-32,767; float ranges
coded_auto_1024_graded     AUTO, MULTI_EVENT, 400 shots, 64 chips of random
                           height from 1,000 to 32,767; float ranges
coded_zs_256_multi         AUTO, MULTI_EVENT, 400 shots, zero-sum template
                           of 32 chips of +-32,767; float ranges
coded_zs_256_first         AUTO, FIRST_PHOTON, 400 shots, zero-sum, 32
                           chips of +-1; float ranges
coded_zs_512_multi         AUTO, MULTI_EVENT, 400 shots, zero-sum, 32 chips
                           of +-8,000; float ranges
coded_zs_512_first         AUTO, FIRST_PHOTON, 400 shots, zero-sum, 64
                           chips of +-20,000; float ranges
coded_zs_1024_multi        AUTO, MULTI_EVENT, 400 shots, zero-sum, 64 chips
                           of +-12,000; float ranges
coded_zs_1024_first        AUTO, FIRST_PHOTON, 400 shots, zero-sum, 32
                           chips of +-100; float ranges
coded_zs_2048_multi        AUTO, MULTI_EVENT, 400 shots, zero-sum, 64 chips
                           of +-16,384; float ranges
coded_zs_2048_first        AUTO, FIRST_PHOTON, 400 shots, zero-sum, 64
                           chips of +-32,767; float ranges
coded_mask_2048_multi      AUTO clear, MULTI_EVENT, 100 shots, memory        DR-2, latency
                           without stalls: latency of every frame, the
                           first with its template job
coded_mask_1024_first      AUTO clear, FIRST_PHOTON, 100 shots, memory
                           without stalls
coded_mask_512_multi       AUTO clear, MULTI_EVENT, 100 shots, memory        DR-2, latency
                           without stalls: latency of every frame, the
                           first with its template job
coded_mask_256_first       AUTO clear, FIRST_PHOTON, 100 shots, memory
                           without stalls
coded_mixed_2048           AUTO, MULTI_EVENT, 8 LSB bins: channel 0 with     RV-1
                           every event on bin 0 (saturating), the others
                           random at the TDC rate limit; two frames with a
                           4-sample and two with a 256-sample full-range
                           template; no ASAT, HSAT seen
coded_switch_512           CFG_SCALE_FWD written while running: AUTO         RV-4
                           cleared, mask changed, AUTO set, mask changed
                           with AUTO set; frames all-old or all-new, four
                           template jobs seen on STATUS.TPL_JOB and four
                           required by the stale-spectrum rule
coded_first_used_512       FIRST_PHOTON, the even channels use every armed   RV-5
                           shot in the first segment: CLAMP and NOBG, no
                           ASAT
tpl_busy_1024              TPL_DATA writes and LOAD_TPL during the
                           statistics scan and during the first frame's
                           template job: PSLVERR, TPL_INDEX kept, the frame
                           uses the old template; LOAD_TPL afterwards: the
                           next frame takes the new template
coded_stop_2048            coded_2048 settings and template (40 shots,
                           2,048 bins). STOP after the first fire of the
                           first frame, with its template job still
                           running (STATUS.TPL_JOB read high after the
                           STOP): that frame alone, with all its shots.
                           RUN with the same settings: two frames and no
                           template job. CFG_BINS 512 and RUN, STOP as soon
                           as STATUS.TPL_JOB is seen high: the prepared
                           frame runs whole. Two template jobs seen and
                           required by the stale-spectrum rule; every
                           record bit-exact
pulse_first_2048_floor_off pulse_first_2048 with CFG_PK_MIN 0 (floor off),
                           bit-exact only
regs_limits                reset values of CFG_SCALE_FWD (0xDFF) and
                           CFG_PK_MIN, CFG_PK_SEP 63 and 64, CFG_TDC_LAT
                           184 and 185, CFG_PK_MIN and CFG_SCALE_FWD writes
                           with PSTRB, five back-to-back reads, values
                           again after reset
========================== ================================================= ===============

The cases of the following table cover long random operation, the register
map, reset and the TDC FIFO overflow. long_random and regs_map compare every
record bit-exactly with the model and never run the float model. An APB
protocol checker (``dv/common/mdt_apb_chk.sv``) is bound to the top-level
ports in every case. It requires PENABLE only with PSEL, every setup phase
followed by an access phase, the request stable from the setup phase to the
end of the access phase, PSTRB zero on reads, PSLVERR only in a completing
access phase, PREADY low from the second edge in reset and high from the
fifth edge after rst_n rises. PREADY is a flop behind the reset stage of
the register block (Control datasheet, section 2.1), so the first cycle
after the block leaves reset on edge 3 gives one wait state.

========================== =================================================
Case                       Scenario and checks
========================== =================================================
long_random                64 or more frames from a fixed seed. Between
                           frames new settings are written under CFG_LOCK
                           (N, bin width, gate, CODED or PULSE,
                           FIRST_PHOTON or MULTI_EVENT, DITHER, shots,
                           period, latency, channel enables,
                           CFG_SCALE_FWD with AUTO set and clear, masks,
                           FIR taps and shift, peak settings), with a pause
                           inside the sequence; templates are loaded with
                           LOAD_TPL while PULSE frames run; STOP and RUN
                           with a new dither seed now and then. The memory
                           stalls AW and W 30 % of the time and delays
                           responses. A second thread reads STATUS,
                           statistics, RING_HEAD and CH_RATE and clears
                           IRQ_STATUS bits. Every frame is all-old or
                           all-new, its shots are exactly CFG_PERIOD apart,
                           and the new settings must appear within four
                           frames of the unlock. CFG_SHOTS changes only
                           together with CODED or FIRST_PHOTON, which the
                           frame record shows, because the fires run on
                           at CFG_PERIOD across a frame boundary.
regs_map                   Reset value of every register. Reads and writes
                           of 16 undefined offsets, writes to every
                           read-only register, RUN with STOP, unused bits
                           of CMD, IRQ_STATUS, IRQ_ENABLE, CFG_LOCK and
                           CFG_MODE, out-of-range values of every CFG_*
                           register, FIR_COEF values that are no sign
                           extension, RING_BASE, RING_SIZE, RING_TAIL,
                           TPL_INDEX and TPL_DATA, merged PSTRB values and
                           PSTRB 0: PSLVERR and every register read back
                           unchanged. Legal edges read back. LOAD_TPL
                           during the template scan refused with TPL_INDEX
                           kept. During RUN: RUN with STOP and ring writes
                           refused; CFG_MODE, CFG_BINS, CFG_BINW, CFG_GATE,
                           CFG_SHOTS, CFG_PERIOD, CFG_CH_EN, CFG_FIR_SHIFT,
                           FIR_COEF, CFG_PK_K, CFG_PK_MIN, CFG_PK_SEP,
                           CFG_LOCK, CFG_SCALE_FWD (mask and AUTO),
                           CFG_SCALE_INV and CFG_SCALE_XSP written one at a
                           time, each seen from a frame boundary on.
                           CFG_TDC_LAT is raised from 16 to 100 while the
                           TDC reports every event 60 cycles late, so the
                           old frames lose the events after their gate end
                           and the new ones keep them. CFG_BINS is changed
                           to 1,024, 256 and 512 between CODED frames with
                           one template: three template jobs, seen on
                           STATUS.TPL_JOB and required by the
                           stale-spectrum rule. RUN while running leaves the
                           dither LFSR alone; IRQ_STATUS clears by W1C and
                           is raised again by the next frame; IRQ_ENABLE
                           acts at once on irq; CFG_DITHER_SEED only from
                           the next RUN. Ring writes refused while busy
                           after STOP, an accepted one zeroes both
                           pointers. CLR_STAT clears every statistic.
reset_alone                Registers, template and statistics off their
                           reset values, then reset with the block idle:
                           control outputs low 1 ns after rst_n falls,
                           every register at its reset value, STATUS.SWEEP
                           high until 1,024 cycles after the block leaves
                           reset (read back to back, 3 cycles of
                           resolution), no fire and no burst in the sweep.
reset_traffic              Reset falls inside an APB write's access phase,
                           with bursts outstanding and TDC events in
                           flight, and a SLVERR response of an abandoned
                           burst is offered from reset on: no valid and
                           PREADY low in reset, the write completes after
                           reset and takes effect, RING_HEAD,
                           STAT_AXI_ERR and IRQ_STATUS stay 0, then three
                           frames from ring slot 0.
reset_first_cycle          APB read and write with the setup phase on edge
                           1, 2 or 3 after rst_n rises (the block leaves
                           reset on edge 3), TDC events on every channel in
                           the same cycle and a stale SLVERR response: each
                           access completes on edge 5 without error, the
                           events and the response leave no trace. RUN
                           written in the sweep: the first fire follows the
                           sweep, then two frames.
tdc_overflow               PULSE, MULTI_EVENT, 512 bins, CFG_TDC_LAT 184.
                           In every shot channel 5 gets 16 events on
                           distinct 2-bin words and then 120 events on bin
                           150, all back to back. The 16 fit the FIFO, so
                           every lost event is one of bin 150 and the
                           model takes the frame record's drop count off
                           that bin. Every record is compared bit-exactly.
                           Every frame must lose events, STAT_DROP must
                           equal the sum of the frame records' counts,
                           CH_RATE of channel 5 the last frame's count and
                           of every other channel 0, and TDC_DROP and irq
                           must be raised. The other channels get three
                           events a shot within the lossless rate.
tdc_distinct_rate          PULSE, MULTI_EVENT, CFG_TDC_LAT 184, DITHER
                           clear, the same events on every channel in every
                           shot, in three runs. First 80 events a shot on
                           distinct 2-bin words one every two cycles, then
                           48 events a shot on one word back to back (512
                           bins, 8 shots): no event may be lost and every
                           record is compared bit-exactly. Then 40 events a
                           shot on distinct words back to back (1,024 bins,
                           4 shots). The first 16 of a shot fit the empty
                           FIFO and are never lost. Which later ones are
                           lost depends on the first cycles of the drain,
                           which section 5.2 of the Interface Specification
                           leaves open, so they lie on bins three apart
                           with one photon each a frame, in 7 of the 16
                           background segments. No FIR window of them
                           reaches the detection floor and the background
                           stays 0, so the records do not depend on them.
                           The model takes all of them off and every record
                           is compared bit-exactly. A frame must lose at
                           least one event per shot and channel and no more
                           than the later events, STAT_DROP must equal the
                           sum of the frame records' counts, CH_RATE of
                           every channel must add up to the events sent,
                           with the first 16 of each shot accepted and at
                           least as many lost as shots in the last frame,
                           and TDC_DROP and irq must be raised.
regs_back_to_back          Reads right after writes, each sequence back to
                           back (section 2.2). After a reset, STATUS, RUN,
                           STATUS, STOP and STATUS in the sweep: SWEEP
                           high and RUNNING low, then no fire and RUNNING
                           low after the sweep. Then PULSE frames at 512
                           bins. Idle: RING_BASE, then RING_HEAD,
                           RING_TAIL, STATUS and the ring registers. The
                           write is taken, both pointers (nonzero before)
                           read 0, the block is idle and RING_BASE reads
                           the new value. RUN, then STATUS and RING_SIZE:
                           RUNNING high, PSLVERR, the ring registers and
                           pointers kept. In acquisition, RUN and later
                           STOP, each followed by STATUS, a ring write, the
                           ring registers and STATUS: RUNNING high after
                           RUN and low after STOP, BUSY high, PSLVERR,
                           RING_TAIL as firmware last wrote it and RING_HEAD
                           at most three frames of records ahead of it.
                           Idle: STOP, then STATUS and RING_SIZE, taken as
                           above. RUN and STOP at once, then STATUS:
                           RUNNING low. A frame on the new ring at the end.
ring_write_frame_end       Ring writes around the end of a frame. An
                           attempt is one back-to-back sequence of a STATUS
                           read, the write, reads of RING_BASE, RING_SIZE,
                           RING_HEAD and RING_TAIL, and a STATUS read.
                           While running, attempts follow each other until
                           a frame record has been answered, and 40 more:
                           every write is refused. Then STOP in
                           acquisition and attempts until one is taken.
                           After STOP the block only turns idle, so a write
                           after a STATUS read with RUNNING and BUSY low
                           must be taken, and one before a STATUS read
                           with RUNNING or BUSY high must be refused.
                           Between the two either outcome is legal. A taken
                           write reads back with both pointers 0 and no
                           burst may follow it in 2,000 cycles. A refused
                           one leaves the registers and RING_TAIL as they
                           were. RING_BASE first, then RING_SIZE. The
                           records left unread at the taken write are read
                           from memory, and a frame on the new ring ends
                           the case. It fails unless it saw writes while
                           running, while busy after STOP and one taken in
                           each part.
========================== =================================================

In both cases every STATUS read must have defined buffer states and BUSY
high whenever a buffer is not FREE, and every record is compared
bit-exactly with the model.

The checker ``mdt_top_chk`` is bound into ``mdt_top`` in every top-level
case and is connected to ports of the unit instances. The register block
takes the writer's part of BUSY from the cycle before the access phase
(Interface Specification, section 10.2), so a ring write in the writer's
first busy cycle is taken. This is safe only while ``sch_busy`` is high in
that cycle. The assertion ``a_wr_busy_under_sch`` therefore requires that
``wr_busy`` of ``mdt_wr`` rises only in a cycle in which ``sch_busy`` of
``mdt_sch`` is high, and ``a_ring_write_idle`` requires both flags low in
the access cycle of every accepted ring write (``reg_ring_cfg_wr`` follows
it). The checker's cover points ``c_wr_busy_rise`` and
``c_ring_write_after_busy`` (an accepted ring write within 32 cycles of
both flags falling) are checker points of the coverage report and are not
gated.

The cases of the following table check what a driver or a system first
relies on: reset values, refused writes, interrupt causes, the ring, the
AXI responses, STOP and RUN, disabled channels and the template sample
format. The other cases take register offsets and reset values from the
register header that the RTL also includes, so a wrong constant there
would pass them. These cases type in every offset and reset value from
the Interface Specification, section 10 (CFG_SCALE_INV 0x180 and
CFG_SCALE_XSP 11 from the Transforms datasheet, section 7). A result that
differs from the specification is counted with ``dv_fail_late``, so the
case runs to its end and prints each difference once. Every record is
compared bit-exactly with the model, as in the other cases.

========================== =================================================
Case                       Scenario and checks
========================== =================================================
regs_spec                  Reset value of all 83 registers. Reads and
                           writes (0x100 and 0x2) of all 941 undefined word
                           offsets and of eight offsets that are not word
                           aligned: PSLVERR and every register unchanged.
                           TPL_DATA 0x00008000, 0xFFFF8000, 0x0000FFFF,
                           0xFFFFFFFF and 0x00007FFF taken, 0xFFFF0000,
                           0x00018000, 0xFFFF7FFF and 0x80000000 refused
                           with TPL_INDEX kept, TPL_INDEX from 255 to 0.
                           TPL_DATA and LOAD_TPL with PSTRB 0 change
                           nothing. PPROT 7 is ignored. FIR_COEF byte
                           writes legal only when the merged value is a
                           sign extension. IRQ_STATUS writes with no cause,
                           CMD 0 and STOP while idle without PSLVERR.
                           RING_TAIL at RING_SIZE and RING_BASE bit 3
                           refused, RING_TAIL zeroed by RING_BASE and by
                           RING_SIZE writes. Every RW register set away from
                           its reset value and a template loaded, then
                           reset: every register at its reset value.
irq_causes                 PULSE frames with IRQ_ENABLE 0, one channel
                           without last-of-shot and two SLVERR responses:
                           IRQ_STATUS exactly FRAME_DONE, SHOT_TMO and
                           AXI_ERR with irq low, STAT_SHOT_TMO and
                           STAT_AXI_ERR exact. With each enable bit alone
                           irq equals its cause. W1C of 0, with PSTRB 0 or
                           on byte 1 alone clears nothing, a W1C of one bit
                           clears that bit alone, 0x3F clears every cause.
axi_decerr, axi_exokay     Every burst answered with DECERR (axi_decerr) or
                           EXOKAY (axi_exokay), ring of 32: every record
                           read through RING_HEAD and bit-exact, STAT_FRAMES
                           and FRAME_DONE on error responses, STAT_AXI_ERR
                           equal to the bursts, IRQ_STATUS exactly
                           FRAME_DONE and AXI_ERR, irq high.
ring_base_4k               RING_BASE 0x80000FC0, four slots below a 4 KB
                           boundary, RING_SIZE 37, AW and W stalls: every
                           burst within the ring, whole records and no 4 KB
                           crossing (memory checks), bursts ending and
                           starting at the boundary seen, the ring wrapped
                           at least twice.
stop_run_period            CFG_PERIOD 4,000. STOP in frame 0, then RUN
                           within CFG_PERIOD of its last fire: the first
                           fire of the new run comes no earlier than
                           CFG_PERIOD after the previous one. STOP and RUN
                           inside a frame: RUNNING low and BUSY high after
                           the STOP, RUNNING high after the RUN, the frame
                           goes on with its shot spacing and its dither
                           sequence not reloaded (laser model).
chen_silent                CFG_CH_EN 0xFEF7. Channel 8 is disabled and
                           never signals last-of-shot, channel 3 is
                           disabled with photons: shots exactly CFG_PERIOD
                           apart, no shot timeout, no record and CH_RATE 0
                           for both. STATUS while frame 0 acquires: BUF0
                           ACQ, BUF1 FREE. While frame 1 acquires: BUF1
                           ACQ, BUF0 neither ACQ nor DRAIN. RUNNING and BUSY
                           high in both.
axi_stall_long             AWREADY held low for 5,000 cycles from the last
                           shot of a frame, then WREADY, then responses
                           delayed by 2,000 to 3,000 cycles, so that eight
                           writes are outstanding: no record lost or
                           changed. STATUS.BUSY high on every read with a
                           write outstanding before and after it, and
                           STAT_FRAMES within the frame record responses
                           returned before and after its read.
tpl_signext                CODED, 256 bins. A template with six samples of
                           -32,768, half written as 0x00008000 and half as
                           0xFFFF8000, and further negative samples written
                           sign-extended: no write refused, echo records
                           present, every record bit-exact.
ring_min                   RING_SIZE 2, channels 0 and 8, firmware reads
                           every 30 cycles: the head wraps on every record,
                           the records read are bit-exact and in order,
                           STAT_REC_DROP equals the records offered less
                           those read. Every frame record finds the ring
                           full and is dropped, so IRQ_STATUS must read
                           REC_DROP alone.
tdc_lost_last              Directed events, channel 4 silent on shot 4:
                           shots 4 and 5 time out (fire gaps of at least
                           1,024 cycles), shot 6 is followed CFG_PERIOD
                           later, STAT_SHOT_TMO 2, SHOT_TMO in the record of
                           frame 0 only, every record bit-exact.
========================== =================================================

The cases of the following table check the counter wraps and saturations
of the Interface Specification (sections 4.1, 6.1, 7 and 10). None of these
limits is reached by counting. A top-level run of four channels simulates
about 820 cycles per second of CPU time (frame_wrap with seed 1, 23,680
cycles in 29 s), so the 65,536 fires of the shot ID wrap, at least 2.1
million cycles at the shortest period of 32, would take about 43 minutes.
An earlier form of shot_id_wrap that fired 68,000 shots at CFG_PERIOD 32 on
channels 0 and 8 with few photons did not finish its first frame of 4,000
shots (128,000 cycles) in 44 s of CPU time.
The frame number would need 65,536 frames and a statistic 2^32
increments, and a frame of a case holds a few thousand events of a
channel. Each of these counters therefore starts from a preloaded value.
The testbench forces the counter register to the start value over one
rising clock edge and releases it (task ``preload_apply`` of
``tb_mdt_top``), and real events then carry the count across the limit.
The preload is the only place where a top-level case names a register
inside the design, and the count up to the start value is not simulated.
A preloaded STAT_* register must read back its start value before the case
goes on. The saturated-bin field of a frame record counts at most 16 x
2,048 = 32,768 bins, so its limit of 65,535 is reached only through the
preload.

========================== =================================================
Case                       Scenario and checks
========================== =================================================
shot_id_wrap               Next shot ID preloaded to 65,532 before RUN,
                           PULSE, 256 bins, channels 0 and 8, three frames
                           of 8 shots at CFG_PERIOD 100. laser_shot_id
                           equals 65,532 plus the fire count modulo 2^16 on
                           every fire and returns to 0 exactly once. Frame 0
                           (shot IDs 65,532 to 65,535 and 0 to 3) and the
                           frames after it are bit-exact with the model,
                           STAT_FRAMES 3.
frame_wrap                 Frame number preloaded to 65,532 before RUN, six
                           frames of 6 shots on four channels: frame records
                           and their records numbered 65,532 to 65,535, 0
                           and 1, the buffer flag alternating from 0, every
                           record bit-exact, STAT_FRAMES 6, FRAME_DONE.
stat_saturate              All seven STAT_* preloaded to 2^32 - 3 while
                           idle. Then stalled frames of 4 shots with four
                           SLVERR responses and a ring of 24 not read for
                           three frames, a frame of 90 shots with a
                           saturated bin on four channels and TDC drops on
                           one, and a frame whose shots all time out. After
                           each part every counter must read its start
                           value plus its real increments, held at 2^32 -
                           1. IRQ_STATUS holds FRAME_DONE, TDC_DROP,
                           SHOT_TMO, REC_DROP and AXI_ERR, and CLR_STAT
                           clears all seven from the limit.
count_saturate             Channels 0 and 8 get 4,320 events on one bin a
                           frame, channel 1 loses events on a full FIFO and
                           channel 9 has 180 out-of-gate events. Frame 0 is
                           not preloaded. Frame 1 starts from 65,530
                           accepted (channel 0), 65,500 dropped (channel 1),
                           65,500 out of gate (channel 9) and 65,534
                           saturated bins. Frame 2 starts from 30,000 and
                           40,000 dropped (channels 1 and 9, so only their
                           sum passes 65,535), 61,000 accepted (channel 8),
                           65,000 out of gate and 65,530 saturated bins.
                           CH_RATE and CH_OOG, read after each frame, equal
                           the start value plus the model's count, held at
                           65,535. The drop counts come from STAT_DROP. The
                           frame record's drops equal the sum of the
                           channels' drop counts and its saturated bins the
                           start value plus the model's, both held at
                           65,535. A second run of held 2-shot frames
                           preloads the held-cycle count of frame 5 to
                           65,530 while it waits: its stall field must read
                           65,535, frames 4 and 6 a hold below it, and
                           STAT_STALL counts the held frames.
========================== =================================================

The following table gives the registers that these cases force, with the
moment of the preload.

====================== ========================================== =========================
Counter                Register in ``u_dut``                      Forced
====================== ========================================== =========================
shot ID                ``u_seq.seq_next_id`` (next fire's ID)     idle, before RUN
frame number           ``u_sch.sch_frame_r`` (next frame's        idle, before RUN
                       number)
STAT_*                 ``u_reg.u_stat.g_stat[i].stat_count``      idle, after the sweep
CH_RATE                ``u_tdc.g_chan[c].u_chan.tdc_accepted``    after the frame's first
                       and ``tdc_dropped``                        fire, before its events
CH_OOG                 ``u_tdc.g_chan[c].u_chan.tdc_out_of_gate`` as CH_RATE
frame record saturated ``u_sch.sch_sat_r[b]`` (buffer b)          as CH_RATE
frame record stall     ``u_seq.seq_stall_count``                  30 cycles into the hold
====================== ========================================== =========================

The cases of the following table make two requests of the Interface
Specification, section 12, meet in one cycle. The cycle of the internal
event is not seen at the ports, so each case places one firmware access per
event at every edge of a window around it and judges each point by its
offset from the edge on which the event takes effect. A write takes effect
on the edge that ends its access phase. irq follows IRQ_STATUS with a fixed
delay, which the fall of irq after a W1C write of a pending cause gives, so
a cause is raised on its irq rise less that delay. A read sees a register a
fixed number of edges late (its read lag), so a register changes on the
edge of its read threshold less one and less the lag. Reads of IRQ_STATUS
around the raise of a cause give the lag of IRQ_STATUS. For another
register the lag comes from reads 2, 3 and 4 edges after a write that
changes it (CLR_STAT for STAT_AXI_ERR, RING_BASE while idle for RING_HEAD,
STOP for STATUS.RUNNING). A read 2 edges after a write cannot tell a lag of
0 from 1, and then the lag of IRQ_STATUS is taken. A case fails when a delay differs between points,
when the reads around an event do not split into one run before it and one
after it, or when no point of a pair met its event in the same cycle. Each
case prints the edges it found (``MEET-EDGES``) and the points that met
their event (``MEET-COUNT``). The memory answers every burst 24 cycles
after its last beat, without stalls, and the last shot of every frame is
dark, with the lone last-of-shot of every channel 31 cycles after the fire.
The frames are PULSE or CODED at 256 bins with channels 0 and 4 and every
record is compared bit-exactly with the model.

========================== =================================================
Case                       Scenario and checks
========================== =================================================
meet_response              One burst at a time is answered with SLVERR,
                           which raises AXI_ERR, counts in STAT_AXI_ERR and
                           moves RING_HEAD. At every edge from 3 before to
                           8 after the expected response six probes, each
                           on its own response: reads of IRQ_STATUS,
                           STAT_AXI_ERR and RING_HEAD (the thresholds), a
                           W1C write of AXI_ERR, CLR_STAT and a RING_TAIL
                           write of the records read since the last one.
                           With the B handshake on edge B the measured
                           edges must be those of the specification: irq 2
                           edges behind a raise and a W1C write, AXI_ERR
                           raised on B + 1, STAT_AXI_ERR counting on B + 2,
                           RING_HEAD moving on B and a read lag of 1 for
                           all three. AXI_ERR must stay set after a W1C
                           write on or before its raise edge and be clear
                           after a later one. After a CLR_STAT on edge A
                           STAT_AXI_ERR must read 1 and SNAP_AXI_ERR the
                           count before the response when A <= B + 1, and
                           0 and that count plus 1 otherwise. After a
                           RING_TAIL write RING_TAIL must read the written
                           value and RING_HEAD the value after the
                           response. A RING_HEAD read or RING_TAIL write is
                           kept only when no other response comes within
                           12 edges before the armed one or before the
                           RING_HEAD read after it. One more frame after a
                           CLR_STAT while idle for the statistics checks.
meet_prepare_first         After a reset the settings, the ring and RUN are
                           written in the sweep, so the first frame is
                           prepared when the sweep ends and STATUS.BUSY
                           rises with it. A scout run gives the RUN edge
                           R, the first BUSY read and the first fire F,
                           which must be at least R + 8. With a reset for
                           each point: STATUS reads on the four edges
                           before the first BUSY read, on it and on the two
                           after it (the threshold less 2 gives
                           the preparation edge), STOP on F - 3 to F + 1
                           (no fire for A <= F - 2, a whole frame of 4
                           shots otherwise) and a CFG_PERIOD write from 300
                           to 400 on F - 8 to F - 4 (a first fire gap of
                           300 from F - 6 on, 300 or 400 before, CFG_PERIOD
                           reading 400 and a gap of 400 in the second
                           frame).
meet_prepare_next          While running, the next frame is prepared a
                           fixed time after the last fire X of a frame and
                           fired on F = X + CFG_PERIOD. A search finds the
                           offset from X from which a CFG_PERIOD write is
                           no longer taken by the next frame. At seven
                           offsets around it and at F - 7 to F - 5 of a
                           300-cycle frame: a CFG_PERIOD write, and
                           CFG_LOCK set after a CFG_PERIOD write that the
                           last snapshot does not hold (the next frame has
                           the new period when the lock came too late and
                           the last one otherwise, and the frame after it
                           repeats the snapshot under the lock). Each must
                           switch once, after X and no later than F - 6.
                           STOP on F - 3 to F + 1 and on the switch edge:
                           the next frame must run whole, on F, exactly
                           when A >= F - 1, and not at all otherwise.
meet_template              CODED, two 32-chip templates that LOAD_TPL swaps.
                           A LOAD_TPL while frame k acquires makes the
                           spectrum stale, so frame k + 1 gets a template
                           job a fixed time after the last fire of frame k.
                           STATUS.TPL_JOB read thresholds less the read lag
                           give the edges on which the job starts and ends.
                           At eight edges around each, a STATUS read and a
                           LOAD_TPL. LOAD_TPL must get PSLVERR from the edge
                           after the start up to the end edge and be taken
                           before the start and after the end. In the cycle
                           of the start either outcome is taken. The model
                           gives frame k + 1 the template of an accepted
                           LOAD_TPL before the start, and the next frame the
                           one accepted after the end, so the records show
                           which buffer the job read.
========================== =================================================

Three rows of section 12 are not forced. The cycle in which a lane offers
a record is not seen at the ports, so no case can tell whether the records
of the two lanes met, although the symmetric channels of tdc_distinct_rate
and of the meet cases make it likely. The ring-full check of a record is
made when the record is at the head of the record FIFO, which is not seen
at the ports, and the specification leaves the outcome free for a record
that reaches the head within a few cycles of a RING_TAIL write. The window
between X and F - 6 of a setting or CFG_LOCK write is free, so
meet_prepare_next checks only that the switch lies inside it.
meet_template does not check that a LOAD_TPL taken before a job start
leaves the spectrum stale, because every point loads the next template
before the next frame. It requires a LOAD_TPL on the edge on which the job
starts to be taken, because the specification refuses one only when
STATUS.TPL_JOB is high after the edge before its access phase, and it
requires the STATUS read lag of 1 of the specification.

The cases of the following table place a CLR_STAT or a STOP on a chosen
edge against a port event and check the outcome that the Interface
Specification, sections 6.3 and 10.4, states for that edge. A CLR_STAT
point on edge A against an event seen on edge E is named by A - (E - d),
where d is the counter's offset, so the event must count after the clear
at -1 and +0 and be in the snapshot at +1. Each point reads the live
counter well after the event and the SNAP_* register of its clear. Every
CLR_STAT of these cases reads all seven snapshots, and the final checks
take their sum off the expected live counts, so that the snapshots and the
live count of every counter must add up to the events that the model and
the frame records give. The edge of each event comes from the stimulus or
from a scout run of the same stimulus, and each point checks that its
event fell on the planned edge. The reads at E - d + 2 and E - d + 3 must
show the old and the new count, and the interrupt cause of each counter
must raise irq on the edge the specification gives. A STOP point on edge A
against the first fire F of a prepared frame is named by A - F, and the
frame must run with all its shots from -1 on and be cancelled before.
The memory answers every burst 24 cycles after its last beat, without
stalls.

========================== =================================================
Case                       Scenario and checks
========================== =================================================
ports_clr_drop             PULSE, 512 bins of 1 LSB, CFG_TDC_LAT 184,
                           frames of one shot, which are admitted only with
                           the lanes idle, channels 0 and 4. Channel 0 gets
                           a run of events on distinct words, one a cycle.
                           Scout shots with runs of 28 to 35 events give
                           the shortest run that loses exactly one event,
                           which is then its last event, on edge V. Points
                           at -1, +0 and +1 twice, with d = -4, TDC_DROP
                           raising irq on V + 6, and reads on V + 6 and
                           V + 7. Then four frames with CH_OOG[4] read on
                           Z + 4 (the previous frame's count) or Z + 5
                           (the frame's own), where channel 4 gets 1 to 3
                           out-of-gate events a frame, CH_RATE[0] giving
                           one lost and the rest of the run accepted, and
                           CH_RATE and CH_OOG unchanged by a CLR_STAT.
ports_clr_steady           The same channels at 1,024 bins, frames of 4
                           shots at CFG_PERIOD 400, every run of 48 events
                           losing several, 8 frames. One CLR_STAT a shot on
                           a phase that steps through the run. In every
                           frame CH_RATE[0] must give the events sent, as
                           counted from the stimulus, as accepted plus lost.
                           The STAT_DROP snapshots plus the live count must
                           equal the sum of the frame records' drop fields
                           and of the lost halves of CH_RATE[0].
ports_clr_frames           PULSE, 256 bins, 4 shots at CFG_PERIOD 300,
                           channels 0 and 4. The burst whose first beat of
                           a record has type 15 holds the frame record, and
                           its B edge is known from its last beat. Points
                           at -1, +0 and +1 twice with d = -1, FRAME_DONE
                           raising irq on B + 3, reads on B + 3 and B + 4.
ports_clr_tmo              As ports_clr_frames with channel 8 enabled and
                           silent, so every shot times out. Points at -1,
                           +0 and +1 twice against the fire F with
                           d = -1,024, SHOT_TMO raising irq on F + 1,026,
                           reads on F + 1,026 and F + 1,027.
ports_clr_stall            The setting of ports_stop_busy. A scout gives
                           the count edge F - H of the held frame B (H its
                           stall field) against the last fire of frame A.
                           Six points after a RUN each (d = 0), each
                           checked against the F - H of its own run.
ports_stop_empty           PULSE, 256 bins of 1 LSB, CFG_TDC_LAT 184, 4
                           shots at CFG_PERIOD 400, channels 0 and 4, an
                           echo in every shot and a dark last shot. A scout
                           gives the first fire of frame B against the
                           last fire of frame A. Points at -2 to +2, each
                           after a RUN from idle. For a running frame B:
                           its fire on the scouted edge, 8 fires in all, 2
                           frame records, FRAME_DONE after frame A's and
                           STATUS.BUSY high after frame A is done. For a
                           cancelled one: 4 fires, 1 frame record, no
                           FRAME_DONE after frame A's, BUSY low and both
                           buffers FREE. In both: RUNNING low after the
                           STOP, the first fire of every run at least 8
                           edges after its RUN, consecutive frame numbers
                           across the cancelled frame.
ports_stop_full            As ports_stop_empty with the last shot of every
                           frame ending in a run of 36 events on distinct
                           words, one a cycle, that leaves the FIFOs full
                           when the shot closes (the first 16 never lost,
                           the rest on bins where no record depends on
                           them).
ports_stop_busy            As ports_stop_empty at CFG_PERIOD 64, so frame
                           B is held at admission while a lane processes
                           frame A. A cancelled held frame must still
                           count in STAT_STALL.
========================== =================================================

ports_clr_sat saturates bins 100 and 108 of channels 0 and 4 in every
frame of 23 shots (184 events a shot on one bin, 4,232 against the
4,095 limit). A monitor checks that the last last-of-shot of every frame
is seen on its close edge Z, and the case waits until the frame record is
checked before it reads the counters, at every point and in its scout.
CLR_STAT is placed on Z - 1, Z, Z + 1, halfway, AW - 1, AW and AW + 1,
where AW is the address edge of the frame record's burst. At Z + 1,
halfway and AW - 1 the specification leaves the side free and only the
sum of SNAP_SAT and STAT_SAT is checked. ports_clr_rdrop drops the frame
record of every frame on a ring of two slots and places CLR_STAT on E - 1,
E and E + 1 twice, where E lies two edges before the irq rise of
REC_DROP. The scout waits until the port monitor has listed that rise.
Both cases passed with seeds 1 and 2 (``make test-top``, bench of commit
8377624), and the five other ports_clr cases passed again with the same
seeds. The following table gives the side that each point's events were
counted on, which was the same with both seeds.

========= ========= ============== ====================================
Counter   Point     Specified      Seen
========= ========= ============== ====================================
STAT_SAT  Z - 1     after clear    STAT_SAT 2, SNAP_SAT the prior 2
STAT_SAT  Z         after clear    STAT_SAT 2, SNAP_SAT the prior 2
STAT_SAT  Z + 1     free           after the clear
STAT_SAT  halfway   free           in SNAP_SAT
STAT_SAT  AW - 1    free           in SNAP_SAT
STAT_SAT  AW        snapshot       STAT_SAT 0, SNAP_SAT 2
STAT_SAT  AW + 1    snapshot       STAT_SAT 0, SNAP_SAT 2
REC_DROP  E - 1     after clear    STAT_REC_DROP 1, SNAP_REC_DROP prior
REC_DROP  E         after clear    STAT_REC_DROP 1, SNAP_REC_DROP prior
REC_DROP  E + 1     snapshot       STAT_REC_DROP 0, SNAP_REC_DROP prior
                                   + 1
========= ========= ============== ====================================

Earlier forms of both cases failed in their set-up, before they placed a
point. The scout of ports_clr_sat polled the ring on the AW edge, 24
edges before the write response, so the frame had not been checked and
no saturated bin was counted. The scout of ports_clr_rdrop looked for
the irq rise on a falling edge, one edge before the port monitor lists
it, and aimed its first CLR_STAT at an edge long past.

The following table gives the results with seed 1 (``scripts/run_tests.sh``
with three cases at a time) on a scratch merge of the statistics and STOP
RTL with this bench, on a machine shared with layout runs and other builds
(load average 20 to 30 on 8 cores). Build A holds the statistics RTL and
the old STOP logic, build B both, with the later bench changes to
ports_clr_drop. ports_stop_busy failed only in a last RUN after its points,
whose STOP cancelled a held frame that the bench did not count in
STAT_STALL. That RUN has since been removed and the case not run again.
The cases of build A have not been run on build B. The old RTL was run
with earlier states of this bench: ports_stop_empty and ports_stop_busy
failed on every point before the first fire, where the old RTL runs the
prepared frame, and ports_clr_drop failed on the PSLVERR of the first
SNAP_DROP read.

================== ===== ======== ====== ==========================================
Case               Build Result   Wall   Note
================== ===== ======== ====== ==========================================
meet_response      A     pass     336 s  irq 2 edges behind, AXI_ERR on B + 1,
                                         STAT_AXI_ERR on B + 2, RING_HEAD on B,
                                         read lag 1; CLR_STAT on B + 1 leaves 1
                                         and the snapshot the count before
ports_clr_frames   A     pass      52 s  8 frames
ports_clr_tmo      A     pass      74 s  8 timed-out shots
ports_clr_stall    A     pass      90 s  frame B held from last fire + 64
ports_clr_steady   A     pass     108 s  32 clears, 254 in snapshots and 2
                                         live, 256 lost in frame records and
                                         CH_RATE, 1,536 events sent
ports_clr_drop     B     pass      42 s  a run of 34 loses its last event
meet_prepare_first B     pass     179 s  RUN on release + 102, preparation on
                                         + 1,027, first fire on + 1,033
meet_prepare_next  B     pass     189 s  setting and CFG_LOCK taken up to last
                                         fire + 39; STOP runs the frame from
                                         F - 1
ports_stop_empty   B     pass      88 s  frame B 400 edges after frame A
ports_stop_full    B     pass      64 s  frame B 400 edges after frame A
ports_stop_busy    B     fail      --    all five points as specified, frame B
                                         held, 639 edges after frame A; the
                                         last RUN as above
================== ===== ======== ====== ==========================================

The enabled channels are dealt alternately to the two lanes (Interface
Specification, section 9), so a CODED frame with one enabled channel gives
lane 1 no channel. The cases of the following table run such a frame with
the template job and then a CODED frame with channels 0 to 3 at the same N
and CFG_SCALE_FWD.AUTO. That frame gets no template job (Interface
Specification, section 6.1), so channels 1 and 3, which lane 1 processes,
are correlated with the spectrum made in the first frame. Both cases run
three frames of 512 bins of 1 LSB, gate 200, 100 shots at CFG_PERIOD 64,
MULTI_EVENT with DITHER and AUTO set, with a zero-sum template of 32 chips
of +-8,000 and a coded echo of 3 photons a shot in every channel (half an
echo, ambient light and foreign lidar as in the coded_zs cases). The
stronger echo has no spread, so that its photons land on their chips. The run is continuous.
The settings of each frame are written under CFG_LOCK while the frame
before it acquires, and each frame is read from the ring while the next
one still acquires, so that every frame is compared bit-exactly with the
model under its own settings. Exactly one template job must be seen on
STATUS.TPL_JOB and required by the stale-spectrum rule. In every CODED
frame each enabled channel must have an echo record within 1 bin of its
stronger echo, read from the ring memory after the run, and the case ends
with an interrupt check. The float model is not run, because the few
detections of five channel frames would turn a single selection miss of
known issue K8 into a failure of the 99 % rule.

========================== =================================================
Case                       Scenario and checks
========================== =================================================
tpl_one_channel_a          Frame 0 CODED with CFG_CH_EN 0x0001 and the
                           template job, frame 1 PULSE with 0x000F, frame 2
                           CODED with 0x000F and no template job: every
                           record bit-exact, channels 1 and 3 of frame 2
                           at their echoes.
tpl_one_channel_b          Frame 0 as above, frame 1 CODED with 0x000F and
                           no template job, frame 2 PULSE, prepared in
                           buffer 0 while frame 1 is processed: every
                           record bit-exact, channels 1 and 3 of frame 1
                           at their echoes.
========================== =================================================

The cases of the following table check at the ports what a cancelled
frame leaves behind (Interface Specification, section 6.3), the NO_TPL
cause against the preparation (section 12.1) and the dither LFSR (section
4.1). Frame A is the frame fired before a STOP and frame B the frame
prepared behind it. Where a STOP must fall between the preparation of B
and its first fire F, a scout run without STOP gives F against the last
fire of A, and the point places the STOP on that edge less 2 or checks
that it came before it. A template job is seen through STATUS.TPL_JOB,
read one transfer after another, and its rise is a high read after a low
one. The memory answers every burst 24 cycles after its last beat.

========================== =================================================
Case                       Scenario and checks
========================== =================================================
ports_tpl_withdrawn        CODED, 256 bins of 1 LSB, 4 shots at CFG_PERIOD
                           400, all 16 channels, so frame A keeps both
                           lanes busy. CFG_BINS 512 is written after the
                           first fire of A, so B queues a template job,
                           which the scout shows starting after F. STOP on
                           F - 2 and a STATUS read on the STOP edge + 3
                           with TPL_JOB low. No fire of B, no TPL_JOB rise
                           up to idle, and with CFG_BINS back at 256 the
                           next CODED frame must get exactly one job.
ports_tpl_started          As ports_stop_busy in CODED mode, B at 512 bins
                           held while its job is fed. STOP after the first
                           read that shows the job, a RUN at once. No fire
                           of B, no TPL_JOB rise for the next frame, which
                           keeps 512 bins, and its first fire no sooner
                           than N + 2(N - 1) + 16 edges after the job
                           started. Every record bit-exact.
ports_no_tpl               CODED, 256 bins, 4 shots at CFG_PERIOD 300, no
                           template. The irq rise gives the NO_TPL edge S
                           of the first frame and so P = S - 1. Reads on
                           P + 1 and P + 2 must show BUSY low and high,
                           and irq must rise on P + 3. After a reset each,
                           LOAD_TPL on P - 2 to P + 1 of the second frame
                           (found from its NO_TPL in a scout): no NO_TPL
                           and normal records up to P - 1, NO_TPL on P + 1
                           and NOTPL records from P on.
ports_lock_discard         PULSE, 256 bins, 4 shots, frame A at CFG_PERIOD
                           300 and B prepared at 400. CFG_LOCK set on
                           F - 5 and STOP on F - 2 of B, then CFG_PERIOD
                           500 and a RUN. The locked frame must fire 300
                           apart, and the frame after CFG_LOCK is cleared
                           500 apart.
ports_lfsr                 PULSE, 4 shots at CFG_PERIOD 300. Frame 0
                           without DITHER, the rest with it. A RUN while
                           running and a RUN while frame 2 acquires after
                           a STOP, each after a new CFG_DITHER_SEED, then
                           a RUN from idle with another seed. Every fire's
                           dither must follow one LFSR sequence from the
                           first seed, advanced on every fire, reloaded
                           only by the RUN from idle.
ports_stall_cancel         The setting of ports_stop_busy. A scout gives
                           the hold start H0 = F - H and the first fire F
                           of B. STOP on H0 - 16, H0 - 2, H0 - 1, H0,
                           H0 + 16 and F - 2: STAT_STALL read after the
                           STOP and when idle must have counted B exactly
                           when the STOP was seen on H0 - 1 or later. A
                           last run without STOP must give the stall
                           fields of the scout.
========================== =================================================

Every case checks the control outputs (laser_fire, m_axi_awvalid,
m_axi_wvalid, m_axi_bready, pready, pslverr, irq) on every edge in reset
from the second one, where all must be low. On the fourth and fifth edge
after rst_n rises laser_fire, m_axi_awvalid, m_axi_wvalid and irq must be
low, pslverr low outside an access phase and pready high on the fifth
edge. In the reset cases laser_dither and laser_shot_id must also be 0
after reset. The bench prints these outputs on one line per reset
(``RESET-OUTPUTS``).

Every case also checks that ``laser_fire`` is low on every edge from the
first one with ``rst_n`` high until a write of CMD with RUN set has
completed without PSLVERR and 1,026 edges have passed. Reset returns every
unit to idle, no frame is prepared before RUN, and a RUN written during the
sweep takes effect when the sweep ends (Interface Specification, sections 3
and 6.3). The block leaves reset on edge 3 and sweeps on edges 4 to 1,027,
so the first fire can come on edge 1,028 at the earliest, and
reset_port_laser checks that edge itself (section 6.3). Any CMD write with
bit 0 set and a nonzero PSTRB that completes without PSLVERR counts as the
RUN, so the rule never asks for more than the specification. It covers
edges 1 and 2 after ``rst_n`` rises, which the checks above leave out. The
first edge in reset is left out because of the random initial state
(section 2.1).

Every case runs with ``+verilator+rand+reset+2``, so every flop and memory
without a reset starts from a random value drawn from the seed, and
``SEEDS="1 2"`` runs it with seeds 1 and 2 (``scripts/run_tests.sh``, as in
``make check``). The stimulus seeds are fixed in the cases, so the runs of
one case differ only in the initial state. In the runs of section 6.1 with
seeds 3 to 6 the ``RESET-OUTPUTS`` lines of all four seeds were identical in
every case, so no control output after reset depended on the random initial
state.

The following table gives the ports during the 1,024-cycle sweep, as
section 3 of the Interface Specification states them or implies them, and
as the reset cases check them.

=================== ==========================================================
Port                During the sweep
=================== ==========================================================
APB                 served, pready high from the second cycle out of reset
TDC inputs          ignored
laser_fire          low, a RUN written in the sweep takes effect at its end
AXI write channels  awvalid and wvalid low, no frame exists to write
m_axi_bready        may be high with no burst outstanding (seen high from
                    the second cycle out of reset), and a response that
                    arrives is accepted and ignored
irq                 low unless a cause is raised and enabled
=================== ==========================================================

pulse_first_2048 and pulse_first_512 run with the reset CFG_PK_MIN of 3
and measure the range figure of FIRST_PHOTON frames with the floor on.
Because the floor is also the least SNR denominator, an echo reaches SNR 10
only with about 30 photons on the largest coefficient, so the random PULSE
and CODED cases draw echoes of 6 photons a shot (MULTI_EVENT) and 1 photon a
shot (FIRST_PHOTON). With weaker echoes no detection reaches SNR 10 and the
float comparison cannot run.

With CFG_TDC_LAT at most 184 a TDC can hold back 48 events of one bin in
bursts of 4 every 16 cycles, so rate_burst and saturate_coded drive 48
events a shot. A full-scale random histogram cannot be built through the
TDC ports within a frame, so coded_mixed_2048 is the nearest top-level form
of that case.

The latency bound of the Interface Specification (section 6.2) holds for a
memory that answers without stalls. It is therefore enforced in the cases
that run the memory without stalls and only printed in the others. These
are the PULSE cases dark_last, foreign_late, stop and dark_tail_512, and
the CODED cases coded_short and coded_mask, in which the first frame
carries the template job. The bound is given for 2,048 and 512 bins, so
``make top-latency`` runs the enforced cases at those sizes
(coded_mask_2048_multi and coded_mask_512_multi of the coded_mask cases) and
prints the largest latency of each. With seed 1 on commit 557ebcd the CODED
frames reached at most 5,565 cycles at 512 bins (coded_short, frame 0 with
its template job, the later frames 5,424 to 5,436) and 20,789 cycles at
2,048 bins (coded_mask_2048_multi, frame 0). ``make top-latency`` with
seed 1 on commit 955dc2c, whose RTL is the release RTL, gave the same
largest latency in every case as these runs and those of section 6.1. The bench builds from the file
list ``rtl/mdt_top.f``.

6.1 Results
-----------

The following table gives the results of ``make test-top`` with seeds 3, 4,
5 and 6 of the random initial state, on the RTL of commit 590c61c. Later
commits change the register block, the scheduler and the RAM macro
wrappers, and their top-level cases were run with seeds 1 and 2 (``make
check``). Seeds 3 to 6 ran in one run with three
cases at a time (``TEST_JOBS=3``). Seed 6 stopped on the first edge of every
case in that run (section 6.2) and was run again on its own, on a second
build of the bench with the reset assertions of section 6.2. Every case had
the same result with all four seeds. Every record of every case was
bit-exact with the model, so each failure is a float range comparison, or
the latency of dark_tail_512, and the float figures and latencies were the
same with every seed. Wall is the simulator's wall time of seed 3 and CPU
its CPU time. The machine was shared with other simulations and a layout
run (load average 10 to 37 on 8 cores), so the CPU time is the nearer
figure for an idle machine. A case that fails prints neither. A failing
case stays in the list with its reason.

========================== ======== ====== ====== =========================================
Case                       Result   Wall   CPU    Note
========================== ======== ====== ====== =========================================
pulse_multi_2048           pass     309 s  65 s   float ranges 26 of 26
pulse_multi_512            pass     405 s  83 s   float ranges 56 of 56
pulse_first_2048           pass     466 s  97 s   float ranges 100 of 100
pulse_first_512            pass     477 s  122 s  float ranges 131 of 131
coded_2048                 fail     -      -      float ranges 201 of 215 (93.5 %),
                                                  known issue K8
coded_512                  fail     -      -      float ranges 270 of 281 (96.1 %) with
                                                  seed 1 of ``make run-top.<case>`` on
                                                  commit a941c26, known issue K8
rate_burst                 pass     130 s  36 s   1,920 events a frame, none lost
dark_last_2048             pass     68 s   54 s   largest latency 21,197 cycles (limit
                                                  21,500)
dark_last_512              pass     14 s   14 s   largest latency 5,837 cycles (limit
                                                  6,000)
foreign_late_2048          pass     57 s   49 s   largest latency 20,799 cycles
foreign_late_512           pass     26 s   26 s   largest latency 5,430 cycles
mode_switch                pass     102 s  95 s
stop                       pass     14 s   13 s   latency 20,796 cycles
reset_mid                  pass     45 s   44 s
corners_multi              pass     14 s   14 s
corners_first              pass     14 s   14 s
ring_full                  pass     20 s   20 s
coded_short                pass     20 s   16 s
no_template                pass     14 s   12 s
axi_error                  pass     13 s   10 s
shot_timeout               pass     8 s    7 s
pileup                     pass     170 s  76 s   CLAMP and NOBG records seen and bit-exact
saturate_coded             pass     153 s  67 s   HSAT, STAT_SAT and ASAT seen and
                                                  bit-exact
dark_tail_512              fail     -      -      latency 7,234 cycles, known issue K3
coded_auto_2048_first      fail     -      -      float ranges 182 of 185 (98.4 %),
                                                  known issue K8
coded_auto_1024_multi      fail     -      -      float ranges 189 of 192 (98.4 %) with
                                                  seed 1 of ``make run-top.<case>`` on
                                                  commit a941c26, known issue K8
coded_auto_512_first       fail     -      -      float ranges 252 of 256 (98.4 %),
                                                  known issue K8
coded_auto_256_multi       fail     -      -      float ranges 196 of 200 (98.0 %),
                                                  known issue K8
coded_auto_1024_graded     pass     55 s   39 s   float ranges 191 of 192 (99.5 %)
coded_mask_2048_multi      pass     42 s   40 s
coded_mask_1024_first      pass     21 s   21 s
coded_mask_512_multi       pass     17 s   13 s
coded_mask_256_first       pass     17 s   13 s
coded_mixed_2048           pass     160 s  116 s  no ASAT, bin 0 saturated
coded_switch_512           pass     52 s   36 s   four template jobs seen and required
coded_first_used_512       pass     17 s   14 s   CLAMP and NOBG on the even channels, no
                                                  ASAT
tpl_busy_1024              pass     35 s   26 s   both LOAD_TPL attempts refused
coded_stop_2048            pass     113 s  75 s   STOP after the first fire with the job
                                                  running, 5 frames and 287 records
                                                  bit-exact, two template jobs seen and
                                                  required
pulse_first_2048_floor_off pass     93 s   69 s
regs_limits                pass     1 s    1 s
long_random                pass     263 s  179 s  78 frames and 2,054 records bit-exact, 20
                                                  locked changes, 5 templates, 2 restarts,
                                                  3,147 side accesses
regs_map                   pass     203 s  135 s  64 frames and 1,777 records bit-exact,
                                                  three template jobs for new sizes seen
                                                  and required
reset_alone                pass     12 s   6 s    sweep seen high on edge 1,025, low on
                                                  edge 1,028
reset_traffic              pass     14 s   10 s   stale response taken and ignored
reset_first_cycle          pass     13 s   8 s    every access done on edge 4, first fire
                                                  on edge 1,033
tdc_overflow               pass     19 s   13 s   62 events lost in 5 frames, every frame
                                                  bit-exact
tdc_distinct_rate          pass     73 s   46 s   none lost one every two cycles or 48 on
                                                  one word, 256 of 2,560 lost back to back
                                                  in the first frame and 192 in each later
                                                  one, every record bit-exact
========================== ======== ====== ====== =========================================

The run of seeds 3 to 6 took 4,448 s and counted every case as failed
except the seven known failures, because of seed 6. With seeds 3 to 5 alone
every case passed except the seven known failures. The second run of seed 6,
two cases at a time, gave 40 passed, 0 failed and 7 known failures in
1,623 s. The last full run with seeds 1 and 2 (``make test-top
SEEDS="1 2"``) was made before coded_stop_2048 was added and before the
check flow's start-up code moved to ``-O0`` (section 8.1). It gave 39
passed, 0 failed and 7 known failures in 786 s. coded_stop_2048 passed with
seeds 1 and 2 on its own. ``make test-dvself`` passed all 11 cases with
seeds 1 to 6.

The coded_zs cases were added after that run. The following table gives
their results with seeds 1 and 2 (``make run-top.<case> SEEDS="1 2"``) on
the bench of commit fc552d5, with the float figures of the float check of
commit 20ef00e. The wall times are those of the first run on commit dd9f779,
whose float check predates the find_peaks rule of section 4. Every record of
every frame was bit-exact with the model and no record carried ASAT. Both
seeds gave the same float figures, and the misses that the float check
printed are listed in known issue K8. Wall is the simulator's wall time of
seed 1, with two cases at a time on a shared machine.

=================== ======== ====== ==================================
Case                Result   Wall   Note
=================== ======== ====== ==================================
coded_zs_256_multi  pass     102 s  float ranges 225 of 226 (99.56 %)
coded_zs_256_first  pass     108 s  float ranges 52 of 52
coded_zs_512_multi  fail     -      float ranges 179 of 181 (98.90 %)
coded_zs_512_first  fail     -      float ranges 64 of 65 (98.46 %)
coded_zs_1024_multi fail     -      float ranges 189 of 192 (98.44 %)
coded_zs_1024_first pass     85 s   float ranges 141 of 141
coded_zs_2048_multi fail     -      float ranges 190 of 192 (98.96 %)
coded_zs_2048_first pass     99 s   float ranges 158 of 158
=================== ======== ====== ==================================

Every top-level case was then run with seeds 3 to 10 of the random initial
state on the RTL and bench of commit fc552d5 (``make test-top SEEDS="3 4 5
6 7 8 9 10"``, the cases split over several runs of ``scripts/run_tests.sh``
on copies of one bench build, so that they ran side by side). Every case
passed with all eight seeds except the listed known failures, and each of
those failed with every seed on its listed reason alone: the float range
comparison (the CODED cases of known issue K8) or the latency
(dark_tail_512, known issue K3). The float figures of every case were the
same with every seed, because the stimulus does not depend on the seed, and
they equal those of sections 6.1 and known issue K8. No assertion fired and
no record differed from the model in any of the 440 runs.

This run has not been repeated on the release RTL (commit cac5787). After
commit fc552d5 the register block, the scheduler, the candidate stage of
``mdt_pk``, the RAM wrappers and the control modules of the transforms
changed, and the release RTL has run every top-level case with seeds 1 and
2 only (``.ci/run`` on commit 1205d3a).

regs_back_to_back, ring_write_frame_end and ``mdt_top_chk`` were added
after that run. The following table gives the results of the two cases with
seeds 1 and 2 (``make run-top.<case> SEEDS="1 2"``) on commit 613000c, one
case at a time on a shared machine. Both seeds printed the same figures.
Wall and CPU are those of seed 1.

==================== ======== ====== ====== ====================================
Case                 Result   Wall   CPU    Note
==================== ======== ====== ====== ====================================
regs_back_to_back    pass     130 s  74 s   13 frames and 403 records
                                            bit-exact, one frame prepared
                                            between RUN and STOP at once
ring_write_frame_end pass     67 s   62 s   11 frames and 341 records
                                            bit-exact, 670 ring writes refused
                                            while running, 1,181 busy after
                                            STOP, 2 across the busy edge (both
                                            refused), 2 taken after STATUS
                                            showed the block idle
==================== ======== ====== ====== ====================================

On the same bench stop, dark_last_512, coded_short, coded_mask_512_multi,
regs_limits and reset_first_cycle passed with seeds 1 and 2, and
long_random (78 frames and 2,054 records bit-exact), ring_full and
axi_error with seed 1 (``scripts/run_tests.sh``, which ``make
run-top.<case>`` calls), so ``a_wr_busy_under_sch`` and
``a_ring_write_idle`` held in those runs as well. ``dvself.apb`` passed
with seeds 1 and 2. No other case was run with the new checker and the new
APB model, and the coverage build (``make coverage``) was not run, so the
two cover points of ``mdt_top_chk`` have no measured result yet.

The following checks were each shown to fail once, in a scratch copy of
the bench that was not committed, with seed 1: a gap in a sequence and one
transfer more expected (both caught by the ticket check), RUNNING 0
expected right after RUN, RING_HEAD nonzero expected after an accepted
RING_BASE, RING_TAIL changed expected after a refused write, a refusal
expected after STATUS showed the block idle, and ``a_wr_busy_under_sch``
with ``sch_busy`` inverted. Each run ended with ``TEST FAILED`` on the
altered check. The other checks of the two cases were not altered.

The cases of the interface table were added later. The following table
gives their results with seeds 1 and 2 (``make run-top.<case> SEEDS="1
2"``, run two at a time through ``scripts/run_tests.sh`` on one bench
build, RTL of commit 955dc2c). Both seeds gave the same figures. Wall is the
simulator's wall time of seed 1 on a machine shared with layout runs (load
average about 30 on 8 cores). irq_causes, axi_stall_long and
stop_run_period were changed after that run (the W1C write of byte 1 alone,
the floor of the response delay, a shorter period) and run again, and
their rows give the second run.

================= ======== ====== ==============================================
Case              Result   Wall   Note
================= ======== ====== ==============================================
regs_spec         pass     84 s   941 undefined offsets refused, every register
                                  at its reset value
irq_causes        pass     73 s   IRQ_STATUS 0x25, irq per enable bit and W1C
                                  as specified
axi_decerr        pass     120 s  35 of 35 bursts answered DECERR, 102 records
axi_exokay        pass     115 s  35 of 35 bursts answered EXOKAY, 102 records
ring_base_4k      pass     188 s  204 records, 6 bursts ending and 6 starting at
                                  the 4 KB boundary
stop_run_period   pass     243 s  RUN 2,954 cycles after the last fire, first
                                  fire of the new run 4,000 cycles after it
chen_silent       pass     184 s  STATUS 0x111 in frame 0, 0x1411 in frame 1
axi_stall_long    pass     214 s  eight writes outstanding, BUSY high on 283
                                  reads with a write outstanding
tpl_signext       pass     131 s  191 echo records
ring_min          pass     79 s   8 records read, 17 dropped, every frame
                                  record dropped
tdc_lost_last     pass     139 s  fire gaps 1,025, 1,025 and 600 cycles
================= ======== ====== ==============================================

Each check of these cases was shown to fail once, on a scratch copy of the
bench with one wrong expectation per case (CFG_PERIOD reset 1,001,
IRQ_STATUS 0x27, IRQ_STATUS 0x01 after DECERR and after EXOKAY, the ring
one slot higher in the memory, the first fire one cycle later, the
acquiring buffer in DRAIN, BUSY low with a write outstanding, -32,768
taken as 32,767 by the model, FRAME_DONE with every frame record dropped,
one timeout for a lost last-of-shot). Every copy failed on its line with
seed 1.

The cases of section 12 of the Interface Specification were added after
that. The following table gives their results with seed 1 (``make
run-top.<case>``, run two at a time through ``scripts/run_tests.sh`` on one
bench build, commit 355c3d3) on a machine shared with layout runs (load
average about 25 on 8 cores). Wall is the simulator's wall time on that
machine. Every record of every frame was bit-exact with the model. The
failing cases end at their case end with the single failure line of their
row in ``dv/known_failures.txt``. meet_prepare_first runs above the two
minutes aimed at for a case, because each of its 27 points needs a reset
and a sweep of 1,024 cycles. With seed 2 (``scripts/run_tests.sh`` with
SEEDS=2 on the same build) meet_response and meet_prepare_next matched
their known-failure signatures and meet_template passed.
meet_prepare_first has not been run with seed 2.

================== ======== ====== ==============================================
Case               Result   Wall   Note
================== ======== ====== ==============================================
meet_response      fail     592 s  known issue K11. 93,500 cycles, 72 probes
                                   kept, none lost. irq 2 edges behind
                                   IRQ_STATUS. After the SLVERR handshake on
                                   edge B, RING_HEAD moves on B, AXI_ERR is
                                   raised on B + 1 and STAT_AXI_ERR counts on
                                   B + 2 (read lag 1 for all three). A W1C on
                                   B + 1 keeps AXI_ERR, a RING_TAIL write on B
                                   takes effect with the head update, a
                                   CLR_STAT on B + 2 leaves 0 and one on B + 1
                                   also leaves 0. One point of each pair met
                                   its event
meet_prepare_first fail     860 s  known issue K12. 134,000 cycles, 28 resets.
                                   SWEEP reads low from edge 1,027 after the
                                   release, RUNNING from 1,028 and BUSY from
                                   1,029, so the first frame is prepared on
                                   edge 1,027. A CFG_PERIOD write on 1,026 is
                                   taken (gap 400), one on 1,027 or later is
                                   not (gap 300), and the second frame has
                                   400. A STOP on 1,025 or earlier stops the
                                   frame, one on 1,026 or later does not. One
                                   point of each kind on 1,027
meet_prepare_next  fail     519 s  known issue K12. 82,700 cycles. A
                                   CFG_PERIOD write and CFG_LOCK switch at
                                   last fire + 40, STOP at + 39. One point of
                                   each kind at + 40
meet_template      pass     527 s  46 frames and 187 records bit-exact. The
                                   template job runs from last fire + 827 to
                                   + 1,085 (STATUS read lag 1). LOAD_TPL in the
                                   cycle of the job start is taken and the job
                                   reads the new template, from the next edge
                                   it gets PSLVERR, in the job's last cycle too,
                                   and from the edge after it is taken
================== ======== ====== ==============================================

The counter cases were added after that. The following table gives their
results on the bench of commit 6a441be (``make run-top.<case> SEEDS="1
2"``, two cases at a time on a machine shared with layout runs). CPU is the
simulator's CPU time of seed 1. The wall time was 5 to 32 times longer,
because the layout runs took most of the machine. Every record of every
frame was bit-exact with the model, and every preloaded STAT_* register
read back its start value.

============== ======== ====== ===============================================
Case           Result   CPU    Note
============== ======== ====== ===============================================
shot_id_wrap   pass     5 s    IDs 65,532 to 65,535 and 0 to 19 on 24 fires,
                               back to 0 once, frame 0 across the wrap
frame_wrap     pass     25 s   frames 65,532 to 65,535, 0 and 1
stat_saturate  pass     63 s   every counter at 0xFFFFFFFF after 4 to 180
                               increments from 0xFFFFFFFD, IRQ_STATUS 0x37,
                               all seven 0 after CLR_STAT
count_saturate pass     128 s  frame 1: CH_RATE[0] 0x0000FFFF, CH_RATE[1]
                               0xFFFF2F1C, CH_OOG[9] 0xFFFF, drops and
                               saturated bins 65,535. Frame 2: drops 65,535
                               from 30,180 and 40,000, CH_RATE[8] 0xFF28
                               accepted, saturated bins 65,533. Frame 5 stall
                               65,535, frames 4 and 6 held 1,720 and 1,693
                               cycles
============== ======== ====== ===============================================

shot_id_wrap, frame_wrap and count_saturate passed with seeds 1 and 2, and
seed 2 printed the same figures as seed 1. stat_saturate passed with seed
1, and its run with seed 2 had not finished when these results were
written, so it has no result with seed 2. An earlier build of the same
cases, which differed only in shot_id_wrap, passed frame_wrap and
count_saturate with seeds 1 and 2 and stat_saturate with seed 1, with the
same figures. In that run the timed-out part of stat_saturate ran one
frame instead of the two it asks for, because ``run_frames`` then counted
the dropped frame records of its first part toward the frames it waits
for. ``run_frames`` now waits for checked frame records alone and, where a
case allows record drops, fails once more than eight frames beyond its
target have fired. With seeds 1 and 2 on the bench of commit 56da1fd,
stat_saturate checked both frames of its timed-out part, and ring_full,
which had returned from ``run_frames(2)`` after one checked and five
dropped records, checked two (``make run-top.<case>``). Both passed.

No check of these cases was shown to fail on a scratch copy of the bench.

tpl_one_channel_a and tpl_one_channel_b were added after the cases above.
Their first form, with a spread of 2 LSB on the stronger echo and a range
tolerance of 2 bins (commit 0727550, on the RTL of commit dca234d, whose
scheduler did not flush a template job on a lane with no channel), failed
with seed 1 (``make run-top.<case>``) on a record of channel 1, which lane 1
processes, in the first CODED frame with four channels. The following
table gives the failure that each case printed.

================== ===== ===================================================
Case               Frame Record of channel 1 against the model
================== ===== ===================================================
tpl_one_channel_a  2     SNR field 2,384 and amplitude 6,986, where the
                         model gives 2,549 and 7,469, and a range 1/256 bin
                         apart
tpl_one_channel_b  1     a NONE record with ASAT beyond the records that
                         the model gives
================== ===== ===================================================

With the flush (commit a3af0fa, which merges the scheduler change of commit
4190626) the same form compared every record of both cases bit-exactly
with seeds 1 and 2. tpl_one_channel_a passed, and tpl_one_channel_b failed
on the range check alone, with the main return of channel 0 of frame 1 at
61.16 bins and that of channel 3 at 97.88 bins for echoes at 64 and 100.
The stronger echo has no spread since then. The following table gives the
results of the present form with seeds 1 and 2 (``make run-top.<case>
SEEDS="1 2"``, two cases at a time) on commit 25bc109, on the RTL with the
flush. Both seeds gave the same figures. Wall is the simulator's wall time
of seed 1 on a machine shared with layout runs, and CPU its CPU time. The
present form was not run on the RTL without the flush.

================== ======== ====== ====== ===========================================
Case               Result   Wall   CPU    Note
================== ======== ====== ====== ===========================================
tpl_one_channel_a  pass     361 s  31 s   36 records bit-exact, one template job,
                                          channels 1 and 3 of frame 2 at 75.96 and
                                          99.99 bins (echoes at 76 and 100)
tpl_one_channel_b  pass     364 s  31 s   36 records bit-exact, one template job,
                                          channels 1 and 3 of frame 1 at 75.98 and
                                          99.99 bins (echoes at 76 and 100)
================== ======== ====== ====== ===========================================

6.2 Random initial state
------------------------

Two kinds of check failed on the first rising edge for some seeds. When the
reset synchronizer's output starts low, the block's flops keep their random
initial values up to that edge (section 2.1). Both now leave that edge out.

1. The TDC contract checker took a random ``laser_fire`` on the first edge
   as a fire, so the next real fire failed with every shot still open. It
   now ignores fires while the block is in reset (section 2.1).
2. The reset assertions of ``mdt_apb_chk`` and ``mdt_reg_chk`` (PREADY low
   in reset) and of ``mdt_wr_chk`` (AXI valid and ready low in reset) left
   out the first edge with ``$past(!rst_n)``. The register behind ``$past``
   starts from a random value, so for some seeds the assertions were
   enabled on the first edge and failed on a random PREADY, AWVALID,
   WVALID or BREADY. They now keep the reset of the previous edge in a flag
   that starts at 0.

The initial state depends on the seed and the build only, so a seed that
fails on the first edge fails in every case. The following table gives
regs_limits, whose case starts no frame, with seeds 1 to 40 on the bench
with item 1 alone and with both items. The two builds also differ in other
units, so a seed does not give the same initial state in both.

=============== ================================== ===========================
Build           Seeds failing on the first edge    Seeds with ``RESET-FIRE``
=============== ================================== ===========================
item 1          9 of 40 (6, 7, 9, 21, 23, 29, 33,  3 of the 31 that passed
                35, 40), PREADY or AXI valid or    (5, 12, 16)
                ready high in reset
items 1 and 2   none                               7 of 40 (5, 7, 12, 16, 21,
                                                   23, 33)
=============== ================================== ===========================

Seed 5 of shot_timeout has ``laser_fire`` high on the first edge. It passes,
and it fails with "fire with shots still open" when the checker's input is
not gated with the reset. The check of section 6 that ``laser_fire`` stays
low until RUN and the end of the sweep was tested with a fire injected into
a copy of the bench. It failed on a fire on edge 1, 2 or 501 after
``rst_n`` rises before RUN, and on a fire on the edge after a RUN written
in the sweep.

The unit benches were run with more seeds too. The following table gives
the results of ``make test-<bench>`` with ``SEEDS="3 4 5 6 7 8"`` at commit
f1eb69d. A case passes only when every seed passes.

======= ===== ====== ====== ================================================
Bench   Cases Passed Failed Note
======= ===== ====== ====== ================================================
tdc     11    11     0
hst     10    10     0
seq     11    11     0
pil     14    14     0
fir     9     9      0
pk      31    31     0      pk_arith.div passed with the same seeds
wr      9     9      0      both_lanes paced to the writer's input rate
======= ===== ====== ====== ================================================

Before the pacing, wr.both_lanes failed with seeds 4 to 8, because its
stimulus offered more records than the writer's specified input rate
(Control datasheet, section 4, Verification). Every case except pk.random_sep,
pk.float and pil.sweep also passed with seeds 9 to 20. In the fir, hst,
pil, pk, reg and wr benches the seed also changes the stimulus. The fir,
pil, reg and wr benches seed the stimulus of each case from a hash of its
name and of the seed, so each case draws its own random values. When the
table above was made, the stimulus of the fir, pil and reg benches was the
same with every seed, and in the wr bench the seed changed only the
records and pacing drawn by the sequencer, not the AXI responses or the
firmware's reads. The sdf bench takes its stimulus seed from a ``+seed``
argument that the runner does not pass, so its stimulus is the same with
every seed.

6.3 Ports after reset
---------------------

The block leaves reset on the third rising edge after ``rst_n`` rises,
because every unit has its own reset flop behind the synchronizer
(Interface Specification, section 3). The cases of the following table
check each port on the first edge on which that section lets it take a
transfer and on the edge before, and each port with reset asserted in
mid-traffic. Edges are counted from the first rising edge after ``rst_n``
rises, and a point that misses its planned edge fails. Every reset of
these cases lowers ``rst_n`` 3 ns after a falling edge and raises it 1 ns
after a rising edge. After every release ``pready`` and ``m_axi_bready``
must first be seen high on edge 5, ``laser_dither`` and ``laser_shot_id``
must be 0 from the second edge in reset up to the first fire, and
``pslverr`` must stay low outside a completing access.

================ ===========================================================
Case             Scenario and checks
================ ===========================================================
reset_port_apb   CFG_GATE is written to 0x1234 before each reset. Reads of
                 it with the setup phase on edge 3, 4 and 5, writes on 3
                 and 4, and reads of STATUS and ID on 4. An access phase on
                 edge 4 waits one edge, every access is done on edge 5 (6
                 for a setup on 5) without error, a read returns the reset
                 value and STATUS shows SWEEP alone. STATUS reads ending on
                 edges 1,028 and 1,029 show SWEEP alone and 0. Reset in
                 the access phase of a read and of a write of CFG_GATE:
                 both are done on edge 5, the read with the reset value,
                 and the write takes effect.
reset_port_tdc   Events forced on every channel on edges 3, 4 and 1,027,
                 RUN on edge 400 and one-shot frames of channels 0 and 1.
                 A scout gives the first fire F. Channel 0 then gets a
                 forced event on F and channel 1 an event on F + 1:
                 CH_RATE[0] 0 and CH_RATE[1] 1 after a STOP, the frame
                 bit-exact. Then a burst on every channel from 2 edges
                 before a reset in acquisition up to edge 5: every
                 counter, CH_RATE, CH_OOG, RING_HEAD and IRQ_STATUS 0, and
                 two frames bit-exact after the sweep.
reset_port_axi   A SLVERR response offered from the assertion on is
                 refused up to edge 4, taken on edge 5 and ignored: every
                 counter, RING_HEAD and IRQ_STATUS 0 and no irq. Then two
                 frames, with no AWVALID or WVALID before the first fire
                 and the first burst at RING_BASE. The same after a reset
                 with two bursts outstanding and one partly written
                 (WREADY stalled 60 % of the time, responses 200 cycles
                 late).
reset_port_laser RUN on edge 400, 1,027 (the last of the sweep) and 1,028
                 with DITHER and a seed of its own: the first fire F keeps
                 F >= 1,028 and F >= R + 8 and has shot ID 0 and the dither
                 of the seed, and a frame follows. RUN on edge 5 with the
                 reset settings, then reset 200 edges after the first
                 fire: no fire and no irq up to edge 2,027 without a RUN,
                 every counter 0, and a RUN with a new seed fires shot ID 0
                 with its dither and runs two frames bit-exact.
================ ===========================================================

The following table gives the results with seed 1 (``make run-top.<case>``,
two cases at a time through ``scripts/run_tests.sh``) on the RTL of commit
bfdbe2b, the first with the unit reset stages, and this bench. The machine
was shared with other builds and layout runs (load average about 25 on 8
cores). Wall is the simulator's wall time.

================== ======== ====== ===========================================
Case               Result   Wall   Note
================== ======== ====== ===========================================
reset_port_apb     fail     --     a RUN written in the sweep: STATUS 0 on a
                                   read ending on edge 1,029, RUNNING low with
                                   SWEEP already low (below), passes since
                                   the fix of ``mdt_reg``. Every other point
                                   as specified
reset_port_tdc     pass     44 s   first fire on edge 1,035 for RUN on edge
                                   400, CH_RATE[0] 0 and CH_RATE[1] 1
reset_port_axi     pass     85 s   stale response taken on edge 5 both times,
                                   first fire on edge 1,162 and first AWVALID
                                   on edge 3,104 at RING_BASE
reset_port_laser   pass     30 s   first fire on edge 1,035 for RUN on edge 5,
                                   400 and 1,027, on edge 1,036 for RUN on
                                   1,028
ports_stall_cancel pass     38 s   hold start 64 edges after the last fire of
                                   frame A, STOP on the hold start less 2 not
                                   counted, less 1 counted
reset_first_cycle  pass     35 s   every access done on edge 5
reset_alone        pass     --     SWEEP high on a read ending on edge 1,028
                                   and low on 1,031
reset_traffic      pass     37 s
reset_mid          pass     185 s
================== ======== ====== ===========================================

The 15 other ports cases passed in the same run (14 to 133 s each).
reset_alone first failed on its sweep bound, which allowed a low read no
later than edge 1,030 and so no read spacing, and passed with the bound of
edge 1,031 in a later run on the same RTL. At the
boundary point of ports_stall_cancel the read of STAT_STALL right after the
STOP ended 2 edges after the hold start and did not yet show the count,
which section 10.4 of the Interface Specification puts 3 edges after it,
and the read when idle did. The first form of the case expected the count
in that read as well and failed there, which was an error of the bench.

reset_port_apb disagreed with the Interface Specification, section 3, in
one point, which was a fault of the RTL and not new with the reset stages.
``mdt_reg`` now holds a RUN taken in the sweep and shows it as RUNNING until
the scheduler runs (Design Review, CR-28), and the case passes with seed 1
on commit 893cdf0 (``make run-top.reset_port_apb``). Before the fix the
case showed the following. With a RUN written on edge 400, a STATUS read ending on edge
1,028 returns 0x2 (SWEEP alone) and one ending on edge 1,029 returns 0, so
at least one read after the sweep shows neither the sweep nor the run,
where the specification has RUNNING rise when the sweep ends. A STOP
written right after either read cancelled the first frame, as section 6.3
gives for a STOP before F - 1. Every other point of the case passed in the
same run: the access phase on edge 4 was done on edge 5 after one wait
state, the one on edge 5 without one, and STATUS read 0x2 on edge 5 and
0x2 and 0 on edges 1,028 and 1,029 without a RUN. In a scratch copy of the
bench with more points, a RUN on edge 400 gave STATUS 0x1 (RUNNING) on
reads ending on edge 1,030, and 0x11 (RUNNING and BUSY) from 1,031 on, so
RUNNING rises one edge after SWEEP falls. A STOP on edge 1,033 cancelled
the first frame and one on edge 1,034 let it fire on edge 1,035, as
section 6.3 of the Interface Specification gives.

The checks of these cases were each shown to fail once in that scratch
copy, which was not committed, with seed 1 on the same RTL. It expected an
access phase on edge 4 to complete there, SWEEP on a read ending on edge
1,029, the pre-reset value from a read cut by reset, the event on the fire
edge counted, the stale response taken on edge 4, the first burst 16
bytes above RING_BASE, the first fire no sooner than edge 1,036, the
upper byte of the seed as the first dither, and the cancelled frame of
ports_stall_cancel counted only from a STOP on the hold start. Each case
ended with ``TEST FAILED`` on every altered check.

7 Cover Points
==============

The cases are built to reach the following scenarios. A scenario marked as
checked is asserted by its case (the case fails without it); the others
follow from the stimulus of a passing case. The cover points collected as
coverage data are given in section 8.

======================================================= ==================== =======
Cover point                                             Case                 Checked
======================================================= ==================== =======
event on bin 0, on bin N - 1, just outside the gate     corners_*            no
event on the last cycle of a shot and after it          model_frame (model)  yes
burst of 4 on one bin back to back                      rate_burst           yes
distinct words one every two cycles, 48 on one word     tdc_distinct_rate    yes
distinct words back to back, FIFO full                  tdc_distinct_rate    yes
early shot in FIRST_PHOTON                              corners_first        no
clamp bin, dead bins, NOBG                              pileup               yes
histogram bin at 4,095 (HSAT, STAT_SAT)                 saturate_coded       yes
transform saturation (ASAT)                             saturate_coded       yes
echo at an edge lag, four echoes on a channel           pulse_*, coded_*     no
template job at a new size                              regs_map             yes
TDC event lost on a full FIFO                           tdc_overflow         yes
NOTPL frame                                             no_template          yes
admission stall                                         dark_last_*          yes
shot timeout                                            shot_timeout         yes
ring wrap, ring full, record drop                       ring_full            yes
non-OKAY response                                       axi_error            yes
AW and W stalls, delayed responses                      random cases         no
STOP with a frame in flight                             stop                 yes
reset in mid-traffic, access right after reset          reset_mid            yes
reset inside an APB access phase, bursts outstanding    reset_traffic        yes
access, TDC event and stale response on edges 1 to 3    reset_first_cycle    yes
sweep length and quiet ports in the sweep               reset_alone          yes
first transfer of every port on its edge after reset    reset_port_apb,      yes
                                                        reset_port_tdc,
                                                        reset_port_axi,
                                                        reset_port_laser
held frame cancelled on the STAT_STALL boundary         ports_stall_cancel   yes
every PSLVERR case of the register map                  regs_map             yes
reads right after ring writes, RUN and STOP, idle and   regs_back_to_back    yes
running
ring writes back to back across the end of a frame      ring_write_frame_end yes
every RW setting written during RUN, seen at a boundary regs_map             yes
64 frames of random settings under CFG_LOCK             long_random          yes
settings change inside a frame, CFG_LOCK                mode_switch          yes
template job per change of AUTO or the forward mask     coded_switch_512     yes
LOAD_TPL during the statistics scan and a template job  tpl_busy_1024        yes
STOP with a CODED frame acquiring and its job running   coded_stop_2048      yes
bin at 4,095 with AUTO set and no ASAT                  coded_mixed_2048     yes
every armed shot used in the first segment, AUTO set    coded_first_used_512 yes
reset value of every register, every undefined offset   regs_spec            yes
each interrupt cause against its enable bit, W1C        irq_causes           yes
DECERR and EXOKAY responses                             axi_decerr,          yes
                                                        axi_exokay
4 KB boundary and ring end inside the bursts            ring_base_4k         yes
RUN within CFG_PERIOD of the last fire                  stop_run_period      yes
disabled channel without last-of-shot                   chen_silent          yes
AW, W and B held off for thousands of cycles            axi_stall_long       yes
ring of 2 records                                       ring_min             yes
one lost last-of-shot, two timed-out shots              tdc_lost_last        yes
======================================================= ==================== =======

8 Coverage
==========

8.1 Measurement
---------------

Coverage is collected by Verilator from every unit and top-level bench. Each
bench is built with line and user coverage (``--coverage-line
--coverage-user``, no toggle coverage) in a folder of its own, every case
runs with every seed and writes its own coverage file, and
``verilator_coverage`` merges the files. The figures count the line and
branch points of the files of ``rtl/mdt_top.f`` only, so testbench, model
and checker code is left out. A point in a module with several instances
counts as hit when any instance hits it, and a file tested by a unit bench
and by the top bench is counted once, with the hits of both.

Verilator places a line point on each straight-line block of statements and
a branch point on each arm of an ``if``, ``case`` or conditional operator,
so the line figures count blocks, as in the summary of
``verilator_coverage``, and not source lines.

The cover points of the test plan are collected by ``mdt_top_cov``, which is
bound into ``mdt_top``. It observes the top-level ports and the unit ports of
the Microarchitecture document (section 4), and decodes every written record
from the first beat of its AXI4 burst data. A frame's settings are sampled
from the snapshot when its first shot is fired. The points are listed in
``dv/cover/cover_points.txt``.

The coverage set-up function of the instrumented top-level bench holds
about 35,000 points in one function, for which GCC needs more than 40
minutes at ``-O1`` and about 2 minutes at ``-O0``. Start-up code
(constructors and coverage set-up) is therefore compiled at ``-O0`` in
every bench. The testbench processes of the top-level, TDC and peak
benches are compiled at ``-O0`` too, because GCC needs many minutes at
``-O1`` for their longest process. The design's evaluation code is
compiled at ``-O1``, except in the lane-model benches, which are built at
``-O0`` throughout. The flags are set in the Makefile (``VL_OPT`` and
``TB_O0_BENCHES``).

8.2 Targets
-----------

The following table lists the targets.

========================= ====================================================
Target                    Action
========================= ====================================================
``make coverage``         builds every bench instrumented in
                          ``$(BUILD)/cov``, runs every case, merges and
                          reports
``make coverage-report``  merges and reports the coverage files already in
                          ``COVERAGE_DIR``
========================= ====================================================

``COVERAGE_DIR`` defaults to ``$(BUILD)/cov/dat``. Each case writes
``<bench>.<case>.seed<N>.dat`` there for every seed it runs with, and the
merged file is ``merged.dat`` in the same folder. The instrumented benches
are built with ``-DMDT_COVERAGE``. ``make check`` builds and runs them in
``$(BUILD)/cov`` too, because a bench binary does not follow the build
flags and one left in ``$(BUILD)`` by ``make test`` would be reused without
coverage. The report is written by ``scripts/coverage_report.py`` and reads
the result of every case from ``COV_RESULTS`` (default
``$(BUILD)/cov/results``, the result folder of the instrumented run).

A case writes its coverage file when it reaches its end. A case that passes
ends through ``$finish``, and Verilator writes the file after it. A case
with a late failure (section 10) writes the file in ``dv_case_end`` just
before its ``$fatal``. The report merges the files of the cases that passed
and of the listed known failures whose result is ``XFAIL``, which the
runner gives only when the case matched its signature with every seed
(section 10). The result file of such a case holds the line ``signature
matched, seeds 1 2`` (``seeds 1`` for a case that ran with seed 1 alone),
and the report requires it for exactly the seeds of the case. In ``make
check`` these are seed 1, and seeds 1 and 2 for the CODED top-level cases
(``--extra-seeds`` and ``--extra-seed-cases`` of the report, section
10.1). The files of a ``FAIL`` are not merged, even when the case is listed
and reached its end, and the report names the case as not merged and fails.
A case that stops before its end writes no file, and a case that passed or
matched its signature without a file for one of its seeds fails the
report. The runner deletes the file of a case before the case starts, so an
older file cannot stand in for it.

The report begins with the cases it merged: the number of coverage files
and of cases, the seeds, the number of passed cases, of known failures with
their signature and of failed cases, and each case whose result is other
than a pass, with its files. Both targets fail, with a ``FAIL`` line, when
any of the following holds:

- line or branch coverage of the shipped RTL as a whole or of one unit is
  below 90 %,
- a cover point of ``dv/cover/cover_points.txt`` has a count of 0 or is
  missing from the merged file, unless it is listed in
  ``dv/cover/known_misses.txt`` with its reason,
- a case has no result, or a case that passed or matched its signature has
  no coverage file for one of its seeds,
- a case failed, listed as a known failure or not, or an ``XFAIL`` result
  lacks the matched signature for the seeds of the report,
- a shipped file has no coverage point and no exclusion, an exclusion
  matches no point, or a line of a coverage file or of the lists cannot be
  parsed.

``make coverage`` also fails when the instrumented test run fails.

8.3 Results
-----------

The following table gives the figures of ``make coverage-report`` after the
instrumented runs of ``make check`` (every case of every bench with seeds 1
and 2, 451 coverage files), measured by ``.ci/run`` on a fresh clone of
commit 6e10f56. This is the last run whose merged report was read unit by
unit. The totals in the README come from the later runs of ``.ci/run`` on
fresh clones of commits 1205d3a and 9ac81ef, whose per-unit figures are
not given here. A unit passes at 90 % of its line points and of its branch
points. The transforms (``mdt_ffw``, ``mdt_xsp``, ``mdt_fiv``, the
``mdt_sdf_*`` files and the twiddle tables) are in one row, and the peak
detection files with ``mdt_sqrt`` in ``mdt_pk``.

============ ========== ======== ========== ======== ======
Unit         Lines      Line %   Branches   Branch % Result
============ ========== ======== ========== ======== ======
mdt_tdc      44/44      100.0    29/30      96.7     pass
mdt_hst      30/30      100.0    66/66      100.0    pass
mdt_seq      16/16      100.0    40/40      100.0    pass
mdt_sch      100/100    100.0    155/156    99.4     pass
mdt_pil      845/845    100.0    94/94      100.0    pass
mdt_fir      34/34      100.0    82/82      100.0    pass
transforms   611/619    98.7     278/280    99.3     pass
mdt_pk       69/69      100.0    226/226    100.0    pass
mdt_wr       37/38      97.4     70/70      100.0    pass
mdt_reg      60/60      100.0    148/148    100.0    pass
common       9/9        100.0    28/28      100.0    pass
top          -          -        -          -        n/a
total        1855/1864  99.5     1216/1220  99.7     pass
============ ========== ======== ========== ======== ======

The ``top`` row has no points, because ``mdt_top`` and ``mdt_lane`` hold
only instances and continuous assignments. In that run the listed known
failures stopped at their first failure without a coverage file and were
left out, so the figures do not hold their stimulus. The run of commit
1205d3a merged them with their matched failure lines (506 coverage files of
253 cases) and gave 1,856 of 1,865 line points (99.5 %) and 1,227 of 1,230
branch points (99.8 %). The run of commit 9ac81ef, with 23 more cases
(hst512 and thirteen top-level cases), merged 552 coverage files of 276
cases and gave the same totals.

The point counts of the table (1,864 line and 1,220 branch points) belong
to the RTL of commit 6e10f56. Fourteen RTL files changed before commit
9f2f404, among them the pile-up unit, the register block and the RAM
wrappers, and the RTL of commits 9f2f404
to 05303c9, which is the same in all of them, has 1,798 line and 1,228
branch points. The runs of the next paragraphs were made on that RTL. The
control modules of the transforms (``mdt_ffw_ctl`` and ``mdt_fiv_ctl``)
were split out later. The release RTL (commit cac5787, unchanged up to
commit 1205d3a) has 1,865 line and 1,230 branch points.

The effect was measured on three top-level cases with seed 1 (``make
coverage JOBS=2 TESTS="top.dark_last_512 top.dark_tail_512
top.coded_zs_512_first"``). Before the known failures wrote their files,
only dark_last_512 was merged, giving 602 of 1,798 line points (33.5 %) and
1,090 of 1,228 branch points (88.8 %). With all three merged the figures
were 1,059 of 1,798 (58.9 %) and 1,179 of 1,228 (96.0 %). Both runs fail
the 90 % limit, because three cases are far from the full set. The eleven
listed known failures alone, with seed 1 (``make coverage JOBS=2`` with
``TESTS`` set to the list), each reached its end and failed only on its
listed figure: the float ranges of the ten CODED cases and the latency of
every frame of dark_tail_512 (7,223 to 7,234 cycles). All eleven files
were merged, giving 1,443 of 1,798 line points (80.3 %) and 1,179 of 1,228
branch points (96.0 %).

Every cover point of the test plan was hit in the run of the table
(commit 6e10f56), and ``dv/cover/known_misses.txt`` is empty. The reports
of the runs of commits 1205d3a and 9ac81ef, which fail on a point not hit,
passed. Five points had a count of 0 before
the cases of section 6 from long_random on were added. The following table
gives the case that reaches each of them and its count in the same run,
merged over every case and both seeds.

============================= ============ ======= ==========================
Point                         Case         Count   Stimulus
============================= ============ ======= ==========================
c_irq_tdc_drop                tdc_overflow 252     events lost on a full FIFO
c_tpl_job_new_size            regs_map     20      CFG_BINS changed between
                                                   CODED frames, one template
c_apb_err_undefined           regs_map     96      16 undefined offsets, a
                                                   read and two writes each
c_apb_err_read_only           regs_map     168     writes to every read-only
                                                   register
c_apb_err_ring_busy           regs_map     8       RING_BASE and RING_SIZE
                                                   written while running and
                                                   while busy after STOP
============================= ============ ======= ==========================

The counts of every point are printed by ``make coverage-report``.

8.4 Exclusions
--------------

The following table lists the code left out of the figures. Every entry is
in ``dv/cover/exclusions.txt`` with its reason, and an entry that matches no
point fails the report. A line or branch exclusion removes every point of
its kind on the listed lines.

============================= =========================== ==========================
File                          Code                        Reason
============================= =========================== ==========================
rtl/common/mdt_ram_sp.v       functions ``macro_depth``,  constant functions of the
                              ``macro_max_width`` and     macro shapes, evaluated at
                              ``macro_fit_width``         elaboration only
rtl/common/mdt_ram_2p.v       functions ``macro_depth``   as above
                              and ``macro_fit_width``
rtl/mdt_pk_thr.v              function ``norm_table``     constant function of the
                                                          normalization table,
                                                          evaluated at elaboration
                                                          only
rtl/common/mdt_ram_sp_macro.v all                         SRAM macro wrapper of the
                                                          synthesis build; every
                                                          bench defines
                                                          ``MDT_RAM_MODEL`` and
                                                          simulates the RAM model
                                                          instead
rtl/common/mdt_ram_2p_macro.v all                         as above
rtl/mdt_top.v                 all                         instances and continuous
                                                          assignments only, which
                                                          carry no point
rtl/mdt_lane.v                all                         as above
rtl/mdt_sdf_core.v            all                         as above
rtl/mdt_ffw.v                 all                         as above
rtl/mdt_fiv.v                 all                         as above
rtl/common/mdt_mul2.v         ``if (mul_en)`` of the      hold arm (branch);
                              operand registers           ``mul_en`` is tied high at
                                                          every instance
rtl/mdt_sch.v                 ``default`` arm of the      default arm of the buffer
                              buffer state case in block  state (codes 5 to 7 are
                              ``p_state``                 never assigned)
rtl/mdt_sch_feed.v            ``default`` arm of          default arm of the feed
                              ``case (feed_state)`` in    state (as above)
                              the job sequencing block
rtl/mdt_reg.v                 ``NC_WORDS`` test of the    word beyond the channels
                              CH_RATE and of the CH_OOG   in CH_RATE and CH_OOG
                              arm of the register decoder (branch); the 16 channels
                                                          fill the 4-bit word index
rtl/mdt_sch.v                 ``if (sch_sat_sum[b][16])`` saturation of the
                              in block ``p_stats``        saturated-bin count
                                                          (branch); at most 16 x
                                                          2,048 bins can saturate in
                                                          a frame
rtl/mdt_wr.v                  ``wr_in_next``              saturation of the 7-bit
                                                          record count (branch); a
                                                          frame has at most 64
                                                          records
============================= =========================== ==========================

The SRAM macro wrappers are therefore not measured in simulation. They are
read by the synthesis build of ``make lint`` and by ``make elab``.

8.5 Mutants
-----------

The mutant table ``dv/mutants/table.tsv`` lists deliberate test bugs. Each
row is a one-line fault of the RTL, given by file, line, old text and new
text, with the unit bench that must catch it. ``make mutants``
(``scripts/mutants.sh``) applies each row to its own copy of the source
tree, never to the product, builds the bench of the row's unit on the copy
and runs the row's cases of ``dv/mutants/cases.tsv`` in their order until
one fails. Only the units of ``dv/mutants/enabled_units.txt`` run, which
are every unit with a row.

``dv/mutants/cases.tsv`` gives each row that runs the cases of its bench
that kill it, shortest first. The lists were taken from the killing cases
that ``make mutants`` recorded when every case of the bench ran, and
section 8.5.3 gives the run that confirmed them. A row whose cases all
pass on its copy is SURVIVED, so an edit of the RTL or of a case that
leaves a row alive fails the check until the list or the case is changed.
A row without a line, or with a case that is not a case of its bench, is
ERROR.

Each unit with a row to run also gets a baseline. Its bench is built on an
unmutated copy, and every case that one of the unit's rows lists runs once,
with the same seed as the mutant runs. The proofs, the baselines and the
mutants form one queue, in this order, which ``scripts/mutants.sh`` writes
as a make file, so that it joins the job server of ``make check`` (section
10.1). A mutant starts after its unit's baseline has ended. Its copy is
still verilated from its own mutated source, and its compile takes every
object whose C++ the fault leaves unchanged from the compiler cache
(section 10). Neither the order nor the cache changes a result. Every row
is judged after the queue. ``MUTANT_UNITS`` replaces the enabled units for
a run by hand of a few units. The following table gives the result of a
row.

============ ===========================================================
Result       Condition
============ ===========================================================
KILLED       the first failing case is named, it failed by the testbench
             and not by the runner's wall-clock time-out, and it passed
             in the baseline
SURVIVED     every case of the row passes on the mutated copy
WAIVED       the row is marked equivalent and its equivalence proof
             passes (section 8.5.2)
ERROR        the row lists no case of its bench, the baseline of the
             unit failed or did not run, the copy's line no longer
             holds the old text, the mutant does not build, the test
             target failed without naming a case, the
             failing case did not pass in the baseline, the runner timed
             out, or the equivalence proof did not pass
RETIRED      the row is kept in the table with its reason and never runs
============ ===========================================================

A baseline that fails turns every row of its unit into ERROR, also a row
whose mutant made a case fail, and its unit's mutants are not run. ``make mutants`` fails when any row is SURVIVED or ERROR.

The runner stops a case at its wall-clock time-out (``TEST_TIMEOUT``,
1,200 s) and reports it as ``FAIL`` with the word time-out, also when the
case is listed as a known failure. Up to commit 06b1ab9 the script counted
such a row as killed. Before the baseline was added, any failure of the
test target counted as a kill, including a case that already failed on the
unmutated tree and a failing make that named no case.

8.5.1 Rows
~~~~~~~~~~

The table has 35 rows, of which 31 are active and 4 retired. Of the active
rows 30 run and M16 is waived. The following table gives the rows per unit.

====== ==== ====== ======= =======
Unit   Rows Run    Waived  Retired
====== ==== ====== ======= =======
tdc    3    3      0       0
seq    3    3      0       0
sch    3    3      0       0
reg    3    3      0       0
wr     3    3      0       0
pil    5    3      1       1
fir    3    3      0       0
sdf    3    3      0       0
hst    3    3      0       0
pk     6    3      0       3
total  35   30     1       4
====== ==== ====== ======= =======

``scripts/mutants.sh relocate`` keeps the table on the RTL after an edit.
A row whose line moved gets its new line number. A row whose line was
edited, but still holds the mutated text, is rewritten onto the edited
line, with the fault applied to the same tokens. The mutated text is the
changed tokens with their neighbours, as many as are needed to find exactly
one line among the unit's files. A row is retired only when the changed
tokens with two neighbours are found on no line. A row whose mutated text
is found on several lines stays as it is and fails the step, and
``make mutants`` then reports it as ERROR until it is resolved by hand.
The step prints every moved, rewritten and retired row and lists all
retired rows.

M18 was retired when the rounding of ``mdt_pil`` was rewritten, and M28,
M29 and M30 (``mdt_pk_thr`` and ``mdt_pk``) when their signals were renamed
and moved. No line holds their mutated text. M17 had been retired with the
slicing of the unused product bits of ``mdt_pil``, although its mutated
text was still in the file. It now follows its edited line and runs.

8.5.2 Equivalent Mutant M16
~~~~~~~~~~~~~~~~~~~~~~~~~~~

M16 turns the ``&&`` after ``pil_fp_s15`` in the live term of ``mdt_pil``
into ``||``. The live term is read only where the ASAT flag is set, and
there only together with ``pil_csat_s15``. Saturation occurs only on live
bins (Lane Front datasheet, section 3.1), so the fault cannot change the
flag once data has reached stage 15.

``make mutants`` proves this on the mutated copy of the row, so the proof
follows the table. Yosys reads the original and the mutated unit, flattens
both, and pairs their nets and registers by name with ``equiv_make``. The
net assigned on the mutated line (``pil_live_s15``) is not paired. Every
paired net of the mutated unit reads the original's value, so both units
run from the same reachable state, and an assertion compares each pair.
The wrapper ``dv/mutants/equiv_top.v`` resets the unit in the first cycle
and leaves every other input free. SBY proves all 5,047 assertions by
k-induction at depth 20 (``smtbmc`` with Yices) from the 17th cycle after
reset on. The proof took 213 s on one core in the run of section 8.5.3.
The same flow applied to M32, which is not equivalent, fails in the 17th
cycle after reset.

The first 16 cycles after reset are not compared, because stages without
a reset still hold arbitrary data. In that window the mutant can set ASAT
in ``pil_sb`` while ``pil_valid`` is low, and the proof's base case shows
this in the first cycle after reset. The waiver therefore also rests on two
facts that the proof does not check. Samples inside a lane are
valid-qualified (Microarchitecture, section 3), so the next unit does not
use ``pil_sb`` while ``pil_valid`` is low. The ASAT bit of ``pil_sb`` is not
read inside ``mdt_pil``, whose background stage reads other sideband bits,
so a difference in that window cannot reach a later cycle.

The assertion on a hand-copied mutated live term in the formal bench of
``make formal-pil`` is no longer the evidence of the waiver.

eqy was not tried. Its partitions take their matched inputs as free, so it
would have to show the ASAT flag equal for any state of stage 15, which is
false. The equivalence holds only on reachable states.

8.5.3 Results
~~~~~~~~~~~~~

A full run of ``make mutants`` on commit a3955d6 with two jobs
(``MUTANT_JOBS=2``, ``JOBS=1``) on a shared machine gave 30 killed, 1
waived (M16, proved) and 4 retired, with every baseline passing. The
``.ci/run`` of commit 1205d3a, on the release RTL with one more ``pk`` case
and three more ``reg`` cases, also gave 30 killed and 1 waived. Its
killing cases were not recorded. The ``.ci/run`` of commit 9ac81ef, with
the compiler cache and the queue of section 8.5, gave 30 killed, 1 waived
(M16, proved in 755 s) and 4 retired in 779 s. The following table gives the
baseline of each unit in the run of commit a3955d6, with its cases and
times, and the killing cases.

====== ====== ========== ======== ==========================================
Unit   Cases  Build (s)  Run (s)  Killing cases
====== ====== ========== ======== ==========================================
pk     33     133        76       pk.random_256 (M33), pk.double (M34),
                                  pk.single (M35)
pil    14     128        15       pil.sweep (M17, M31, M32)
sdf    15     93         28       sdf.ffw (M22, M23, M24)
tdc    11     66         5        tdc.first_photon (M01, M02),
                                  tdc.gating (M03)
seq    11     45         1        seq.timeout (M04), seq.period (M05, M06)
sch    13     55         2        sch.pingpong (M07, M08, M09)
reg    15     56         1        reg.legal (M10, M11, M12)
wr     9      43         0        wr.wrap4k (M13), wr.basic (M14),
                                  wr.both_lanes (M15)
fir    9      87         0        fir.random (M19, M20, M21)
hst    10     52         7        hst.one_bin (M25), hst.alt_words (M26),
                                  hst.sweep (M27)
====== ====== ========== ======== ==========================================

That run took 28 min 19 s. The script without the baseline took 18 min
49 s for the 29 rows it ran, in a run right after on the same machine,
whose load varied. Of the 3,378 s of job time of the new run the baselines
took 893 s, of which 758 s were bench builds, the 30 mutants 2,272 s and
the proof of M16 213 s. The baselines therefore add about 40 % to the run
time, and M17 and the proof of M16 about 10 %. Running only the killing
cases in the baselines saves at most their 135 s of cases, and every case
ran in the baselines until the check run had to fit two cores (section
10.1).

That run compiled every mutant's bench from scratch. The compiler cache was
then measured with ``make mutants`` on one unit, in copies of the tree
whose ``dv/mutants/enabled_units.txt`` held that unit alone, on a machine
shared with layout runs (load average about 30 on 8 cores). hst ran with
``MUTANT_JOBS=2 make -j 2 JOBS=2``, first without the cache and then with
it. pk ran with ``MUTANT_JOBS=1 make -j 1 JOBS=1``, both versions side by
side. The following table gives the wall time, the CPU time of the whole
run and the build time of each mutant, without the cache and with it. Each
run gave the same kills as in the table above. The baseline builds start
with an empty cache and took about as long as before (hst 104 and 80 s, pk
238 and 262 s).

====== ============== ============ =======================
Unit   Wall (s)       CPU (s)      Mutant build (s)
====== ============== ============ =======================
hst    270 and 136    283 and 125  124 to 141 and 21 to 32
pk     1,054 and 558  601 and 252  149 to 257 and 23 to 37
====== ============== ============ =======================

pil was run with the cache only, with ``MUTANT_JOBS=2 make -j 2 JOBS=2``.
Its baseline bench built in 439 s beside the proof of M16, and its three
mutants built in 29 to 30 s, each killed by pil.sweep.

A mutant of sdf compiles one file more than its fault needs, the class of
the testbench, because its C++ holds the path of the transforms model in
the copy. With ``make bench-sdf`` and ``make bench-reg`` in two copies of
the tree and one cache, the second copy compiled 1 of the 30 files of the
sdf bench and none of the 28 files of the reg bench, whose compiler flags
hold a path in the copy.

The run of the cases of ``dv/mutants/cases.tsv`` alone (commit 6cad81b)
was compared with the full run of the script of commit c58667e on seq, on
a machine shared with layout runs and other
simulations (load average 10 to 40 on 8 cores), with ``MUTANT_UNITS=seq
make mutants -j 3 JOBS=3`` and without the compiler cache. The following
table gives the two runs. Both gave the same kills (M04 by seq.timeout,
M05 and M06 by seq.period). The bench builds take nearly all of the CPU
time in both, so the saving on seq is small, and it is largest on pk,
whose M33 ran 16 cases before its killer and whose baseline ran 34.

=================== ======== ======== ======== ======== ===============
Run                 Baseline Mutant   Wall (s) CPU (s)  Baseline build
                    cases    cases                      and run (s)
=================== ======== ======== ======== ======== ===============
every case          11       8        215      138      33 and 2
listed cases        2        3        90       130      19 and 0
=================== ======== ======== ======== ======== ===============

The lists of the other units were confirmed on the same machine and
commit with the compiler cache. ``MUTANT_UNITS="pk sdf tdc sch reg wr fir
hst" make mutants -j 3 JOBS=3`` gave 24 killed, 0 survived and 3 retired in
1,992 s wall and 875 s CPU, every row by the case that ``cases.tsv`` lists
for it and every baseline passing. Its baselines built in 216 to 719 s,
and its mutants in 28 to 63 s, apart from the three sdf mutants (203 to
290 s) and M11 (252 s). A run of every unit, stopped after its baselines
to add the compiler cache, had passed the baselines of pil (pil.sweep),
pk, sdf, tdc and seq and proved M16 in 2,233 s. The pil rows M17, M31 and
M32 have not run with their list.

8.6 Check Liveness
------------------

A concurrent assertion whose antecedent is never true passes without
checking anything. ``make antecedents`` counts the cycles in which each
concurrent assertion of ``dv/checkers`` and ``dv/common`` is enabled over
every case of the unit benches. Its script, ``dv/checkers/antecedents.py``,
copies the repository into the build folder and adds after every assertion
a second one under the same clock and ``disable iff``, whose property is
the negated antecedent, so that its action block counts the enabling cycles
without reporting an error. An assertion without a top-level implication is
counted in every cycle outside its ``disable iff``. The script builds the
benches on the copy, runs each of their cases with seed 1 and sums the
count of every assertion over the cases and instances. The target is not
part of ``make check``.

Two kinds of check are not measured this way. The three immediate
assertions of ``mdt_wr_chk`` are not counted at all, and ``a_result_order``
of ``mdt_pk_chk``, whose implication sits inside an ``and``, is counted in
every cycle rather than in the cycles of its antecedent.

The script gives every assertion one of the following verdicts.

================ ==========================================================
Verdict          Condition
================ ==========================================================
enabled          at least one enabling cycle, summed over the benches that
                 bind its checker
NEVER ENABLED    elaborated in a bench that binds its checker, and never
                 enabled
NOT ELABORATED   its checker is bound, but no bench elaborates the
                 assertion (a generate branch or a define leaves it out)
NOT BOUND        no bench of the run binds its checker
================ ==========================================================

A run fails when a bench does not build or fails a case, and when an
assertion has any verdict other than enabled without being named with
``--allow``. It also fails when an allowed row names no assertion or counts
a cycle, so the list cannot go stale. ``make antecedents`` runs the benches
wr, reg, reg512, pk, pk_arith, sch, hst, hst512, seq, tdc, fir, pil, sdf,
sdf256, sdf512 and lvm with the allowed rows of the following table.

=================================== =============== ==========================
Assertion                           Verdict         Reason
=================================== =============== ==========================
``mdt_wr_chk`` ``a_frame_kept``     NOT ELABORATED  The writer bench offers
                                                    frame records back to
                                                    back, which ``mdt_sch``
                                                    never does, and builds
                                                    with
                                                    ``MDT_WR_FRAMES_UNSPACED``
                                                    (Control Units, section
                                                    4). Only the top-level
                                                    bench elaborates it.
``mdt_ram_2p_chk``                  NOT ELABORATED  An address of
``a_wr_addr_range``,                                clog2(DEPTH) bits cannot
``a_rd_addr_range``                                 pass a depth that is a
                                                    power of two, which every
                                                    RAM of the design has, so
                                                    these checks exist only
                                                    for other depths.
``mdt_ram_sp_chk`` ``a_addr_range`` NOT BOUND       As above. It is the only
                                                    assertion of its checker,
                                                    so no bench prints a count
                                                    of that checker and the
                                                    script takes it as not
                                                    bound.
``mdt_apb_chk``, all 12 assertions, NOT BOUND       Both checkers are bound
``mdt_top_chk``                                     to ``mdt_top``, which only
``a_wr_busy_under_sch``,                            the top-level bench
``a_ring_write_idle``                               elaborates. That bench is
                                                    not run by the target, so
                                                    these 14 assertions have
                                                    no count here.
=================================== =============== ==========================

``make antecedents JOBS=2`` was run to its end on the RTL and benches of
commit cc60fb4, with the script and allowed rows of this section and with
``TEST FAILED`` added to the messages of ``mdt_sch_chk`` and
``mdt_sdf_chk``, which changes no check. The machine was shared with layout
runs (load average about 25 on 8 cores). It took 2 h 17 min (8,218 s), ran 187 cases of the 16
benches, all of which passed, and ended with ``ANTECEDENTS PASS``. Of the
191 concurrent assertions, 173 were enabled, 3 were not elaborated and 15
were not bound, each of these 18 an allowed row. No assertion was elaborated
and never enabled. The following table gives the assertions of every bound
checker module, the benches that bind it and its lowest count over the run.

==================== ===== ========================= ==========================
Checker module       Count Benches                   Lowest count (assertion)
==================== ===== ========================= ==========================
``mdt_fifo_chk``     4     fir, hst, hst512, lvm,    647,723 (``a_count_step``)
                           pk, tdc, wr
``mdt_fir_chk``      9     fir, lvm                  258 (``a_cmax_range``)
``mdt_hst_chk``      18    hst, hst512               880 (``a_start_size``)
``mdt_hst_eng_chk``  4     hst, hst512               16,668,128
                                                     (``a_inc_bound``)
``mdt_pil_chk``      17    lvm, pil                  67 (``a_scale_tpl_limit``)
``mdt_pk_cand_chk``  11    lvm, pk                   4,986
                                                     (``a_survivor_outranks``)
``mdt_pk_chk``       17    lvm, pk                   18 (``a_rec_notpl_asat``)
``mdt_pk_rec_chk``   4     lvm, pk                   10,859
                                                     (``a_end_with_last``)
``mdt_ram_2p_chk``   2     lvm, pk, reg, reg512, wr  242 (``a_no_write_masked``)
``mdt_reg_chk``      20    reg, reg512               35 (``a_load_not_in_job``)
``mdt_sch_chk``      21    sch                       30 (``a_tpl_not_in_scan``)
``mdt_sdf_bf_chk``   4     lvm, sdf, sdf256, sdf512  14,783 (``a_size_built``)
``mdt_sdf_plan_chk`` 4     lvm, sdf, sdf256, sdf512  220 (``a_records_there``)
``mdt_sdf_tw_chk``   1     lvm, sdf, sdf256, sdf512  2,698
                                                     (``a_conflict_flush``)
``mdt_xsp_chk``      1     lvm, sdf, sdf256, sdf512  864,055 (``a_one_access``)
``mdt_seq_chk``      10    seq                       27 (``a_timeout_taken``)
``mdt_tdc_chk``      12    tdc                       44 (``a_drop_cause``)
``mdt_wr_chk``       14    wr                        30 (``a_quiet_in_reset``)
==================== ===== ========================= ==========================

The assertions of ``mdt_hst_chk`` ``a_bin_range`` and ``a_start_size``
exist only when ``MAX_BINS`` is below 2,048, so only hst512 elaborates them
(879,322 and 880 cycles). Both check the unit's inputs, so no fault of
``mdt_hst`` can make them fail. The rarest conditions are the NOTPL record
(``a_rec_notpl_asat`` and ``a_rec_notpl_none``, 18 records), the shot
time-out of ``mdt_seq`` (27 cycles), the start of a template job in
``mdt_sch`` (30 cycles) and the full-FIFO drop of ``mdt_tdc``
(``a_full_drops`` and ``a_drop_cause``, 44 cycles on 10 of the 16
channels).


A check that counts enabling cycles can still be written so that it never
fails. Each of the following checks was therefore shown to fail on a
deliberate test bug, a one-line fault applied to a copy of the RTL and
never committed, with seed 1.

================================ ============================= ===================
Fault in the copy                Case                          Check that failed
================================ ============================= ===================
writer ring-full test inverted,  wr.wrap4k, wr.random          end-of-phase count
so every record is dropped                                     of written records
writer 4 KB boundary close       wr.wrap4k, wr.random          ``a_no_4k_cross``
removed
increment engine saturates the   hst.saturate                  ``a_merge_conserved``
upper bin of a word at 4,094
TDC channel takes events while   tdc.late_last                 ``a_owed_discard``
a last-of-shot is owed
scheduler sends the frame record sch.pingpong, sch.random      ``a_record_order``
before the last records of its
lanes
peak unit keeps ASAT in a NOTPL  pk.notpl_asat                 ``a_rec_notpl_asat``
record
writer record FIFO of 127 words  wr.basic                      ``a_wr_addr_range``
template statistics scan one     reg.tpl, reg.tpl_stats        ``a_scan_length``
cycle short
================================ ============================= ===================

A writer copy that raised WLAST on the second beat of every record failed
wr.basic in the bench's slave, which ends the case before the immediate
assertion ``a_wlast`` of ``mdt_wr_chk`` on the same edge, so ``a_wlast``
is not shown failing. The other assertions that counted cycles were not
given a fault of their own.

Before the end-of-phase count was added, wr.wrap4k and wr.random passed on
the first fault, because their phases allow drops and the scoreboard
compared only the records that arrived. Every phase of the writer bench
now fails when it wrote no record or no frame record, and both rings of
wr.wrap4k must wrap and end a burst on a 4 KB boundary inside the ring.

The histogram bench counted nonzero bins from its own model at every read,
so the check of ``read_everything`` and the clear check of the ``sizes``
case compared the model with itself and could not fail. Both now count the
bins that the unit read as nonzero, and ``sizes`` also requires its first
readout of each size to read a count. The per-bin comparison of every read
with the model still fails first on a wrong count.

The pile-up bench case ``reset`` checked after reset that its own queue of
expected samples was empty, which it had just cleared, so the check could
not fail, and no output in reset was checked at all. The bench now fails
on any ``pil_valid`` or ``pil_info_valid`` from the cycle after reset is
asserted to 40 cycles after its release. A pile-up copy whose output valid
holds its value in reset fails pil.reset on this check.

9 Open Points
=============

The following findings come from writing the model and the float model
against the specification.

1. Settled. The Peak Detection datasheet scales the mean term by
   2^(e + 4) and takes y = x + e, as the Interface Specification, section
   9.2, requires.
2. Settled. The Interface Specification, section 7, makes ASAT 0 in a
   NOTPL record, so the flag no longer follows template spectrum RAM that
   reset leaves undefined.
3. Settled. The Interface Specification, section 5.3, makes cycle F + K
   the last cycle that takes an event.
4. The latency is measured from the last accepted timestamp. When the last
   shots of a frame take no event, their periods count toward the latency,
   which no design can bound (dark_tail_512: 3 x 600 + 5,426 cycles). The
   admission rule of the Interface Specification (section 6.1) covers only
   the backlog. Proposed: state the bound from the close of the frame's last
   shot, or for frames whose last shot takes an event. This is known
   issue K3.
5. Settled. The latency bound of the Interface Specification, section
   6.2, applies to a memory that answers without stalls.
6. Settled. The Interface Specification, section 9.2, reports a flat top
   at its last sample, as the float model now does, and every miss is
   classed against the error bound of a correlation sample (section 4).
   The CODED cases with templates of equal chip heights stay below 99 %
   (known issue K8). Zero-sum templates of a balanced code (the coded_zs
   cases) remove the large sidelobes but keep the ties.
7. Section 5.2 of the Interface Specification gives the drain as one
   event every two cycles on distinct 2-bin words and one a cycle on a word
   waiting for its write. The design meets it in tdc_distinct_rate: 80
   events a shot one every two cycles and 48 on one word back to back lose
   nothing, and runs of 40 on distinct words back to back lose events on
   every channel with every record bit-exact. The section fixes neither the
   cycle in which the first event of a run leaves the FIFO nor how many
   events the drain holds outside it, so the number lost is not specified.
   If the FIFO itself released one event every two cycles from the first,
   a run of 40 would keep at most 36 and lose at least 4. The design loses
   4 a run on average in the first frame after RUN (256 of 2,560) and 3 in
   later frames (192 of 2,560), so in some runs it keeps at least one event
   more than that reading allows. Proposed: state the number of events of a
   back-to-back run on distinct words that is kept, or that it depends on
   the start of the drain.
8. Section 6.3 of the Interface Specification does not say that after STOP
   STATUS.BUSY, once low, stays low until the next RUN. It follows from the
   frames and records that BUSY covers, and ring_write_frame_end relies on
   it to judge a ring write from the STATUS reads around it. A read right
   after an accepted RUN shows RUNNING with BUSY low (STATUS 0x00000001),
   because the section gives no time for the first preparation. Proposed:
   state both.

10 Running
==========

The benches are built and run by the project Makefile. Every case of every
bench below is part of ``make test`` and so of ``make check`` and
``.ci/run``. ``make list`` prints the cases. Units with a ``MAX_BINS``
parameter are built at its default of 2,048 bins, except in ``sdf256``
(``MAX_BINS`` 256), ``sdf512``, ``reg512`` and ``hst512`` (``MAX_BINS``
512). The
following table lists the benches with the document that gives their
cases.

========== ===== ==================================================
Bench      Cases Units and cases
========== ===== ==================================================
tdc        11    ``mdt_tdc`` (Acquisition Units, section 6)
seq        11    ``mdt_seq`` (Acquisition Units, section 6)
hst        10    ``mdt_hst`` (Histogram Unit, section 6)
hst512     10    as ``hst`` at 512 bins, with sizes up to 512
sch        14    ``mdt_sch`` (Scheduler Unit, section 9)
pil        14    ``mdt_pil`` (Lane Front, section 3)
fir        9     ``mdt_fir`` (Lane Front, section 3)
sdf        15    ``mdt_ffw``, ``mdt_xsp``, ``mdt_fiv`` (Transforms
                 Datasheet, section 8)
sdf256     14    as ``sdf`` at 256 points, every case except
                 size_change
sdf512     6     as ``sdf`` at 512 points: bitexact, delay, sqnr,
                 edge, reset_mid, auto_toggle
pk         34    ``mdt_pk`` (Peak Detection Datasheet,
                 section 6)
pk_arith   1     ``mdt_div`` (Peak Detection Datasheet,
                 section 6)
reg        18    ``mdt_reg`` (Control Units, section 4)
reg512     6     ``mdt_reg`` at 512 bins: reset_values, bins_max,
                 legal, pstrb, limits, random
wr         9     ``mdt_wr`` (Control Units, section 4)
lmodel     11    lane model (Lane Model Notes, section 2)
lvm        6     ``mdt_lane`` against the lane model (Lane Model
                 Notes, section 3)
dvself     11    models without the design (section 5)
top        78    ``mdt_top`` (section 6)
========== ===== ==================================================

The following table gives the usual commands.

=================================== ===========================================
Command                             Runs
=================================== ===========================================
make test-<bench>                   every case of one bench
make test-dvself                    self-test bench, every case
make test-top                       every top-level case
make run-top.<case>                 one top-level case
make top-latency                    latency cases, largest latency per case
make test TEST_LIST="<cases>"       the cases given, in the order of make test
make check-seeds                    seed 2 of every case that make check runs
                                    with seed 1 alone (section 10.1)
=================================== ===========================================

``make test`` starts every case as soon as its bench is built, and the
cases of the unit benches run while the top-level bench is built. The
top-level cases are queued first, in decreasing order of their estimated
time in the test step of ``make check`` (``TOP_BY_TIME`` in the Makefile),
so that no long case starts last. The seeds of a case run one after the
other in one job, so a CODED case counts twice. The estimate keeps the
order of the instrumented run of ``.ci/run`` on commit 1205d3a, which ran
every case with seeds 1 and 2, with the CPU times of the tables of section
6.1 where they are given. The cases added since that run are placed by
the times of their tables, which were taken on a shared machine. A
top-level case that is not in the list is queued after the listed ones.
The order changes no result.

Every bench is compiled through ccache when it is installed, and
``.ci/run`` installs it. The cache is the folder ``ccache`` in the build
folder (``CCACHE_DIR``), and ``VL_OBJCACHE=`` builds without it. ccache
hashes the C++ file, every header it includes, the precompiled header,
the compiler and its flags, and an object is taken from the cache only
when all of them match. Paths inside the tree are hashed relative to the
object folder, which lets the copies of ``make mutants`` share the cache.
``make check`` uses one cache for the instrumented benches and the
mutants, clears its counts at the start and prints its hits and misses at
the end.

A case passes when its binary exits with 0, prints ``TEST PASSED`` and never
``TEST FAILED``. Every case has a cycle watchdog. The seeds of the photon
model, the memory stalls and the templates are fixed in the cases.

A failed check prints ``TEST FAILED`` and ends the case at once through
``$fatal``. Two measured figures are the exception: the frame latency
against its bound (``mdt_latency_mon``) and the float comparison of the
ranges. Their failures print ``TEST FAILED`` when they are found and are
counted, and the case goes on to its end. There ``dv_case_end`` ends it
through ``$fatal`` if any was counted, so the case still fails with exit
status 1, but only after its whole stimulus has run and its coverage file
has been written (section 8.2).

A case that fails for a known issue (Known Issues document) is listed in
``dv/known_failures.txt`` with its issue and its signature. The signature
holds every line that the listed reason prints, each of which must appear
exactly once: the float figure, the miss classes, the float failure and its
``TEST FAILED`` line for a CODED range case, and the ``TEST FAILED`` line of
every frame and the largest latency for ``dark_tail_512``. The lines of
every listed case are the same with seeds 1 and 2, so one signature holds
for both. The runner gives every case one of the following results.

====== ====================================================================
Result Condition
====== ====================================================================
PASS   not listed, and with every seed the binary exits with 0, prints
       ``TEST PASSED`` and never ``TEST FAILED``
XFAIL  listed, and with every seed the run reaches its case end, prints
       every signature line exactly once and no other failure line, and
       the binary exits with 1
FAIL   every other outcome, a listed case that passes, has no signature or
       has no binary included
====== ====================================================================

A failure line holds ``TEST FAILED``, ``CHECK FAILED``, ``%Error``,
``%Fatal``, an assertion failure, the watchdog, a crash message or the
runner's time-out. The case end is the ``$fatal`` of ``dv_case_end`` that
counts exactly the ``TEST FAILED`` lines of the log, followed by the
``$stop`` line of Verilator at the same source line and its abort line, as
the last three lines of the log. A check that ends the case at once
therefore never gives ``XFAIL``. A listed case that passes is reported as
``FAIL`` with a request to remove its row. ``dv/tests/run_tests_test.py``,
part of ``make check``, runs the runner on a stand-in bench with a case for
each of these outcomes, checks which coverage files the report takes and
checks that every row of the list has a signature with a ``TEST FAILED``
line.

10.1 Check Run
--------------

``make check`` (``scripts/check_all.sh``) is the test command of CI, and
``.ci/run`` calls it once it has installed the Python packages and ccache.
It runs the steps of the following table, prints one line per check and
the wall time of each step, and ends with the line ``N passed, N failed``.
Every case, every mutant row and every other check counts once.

================== ==========================================================
Step               Runs
================== ==========================================================
test               every case in an instrumented build (section 8.1), with
                   seed 1, and the CODED top-level cases with seeds 1 and 2
coverage           ``make coverage-report`` on the files of the test step
mutants            ``make mutants`` (section 8.5)
formal-hst,        the three proofs of ``make formal``
formal-sch,
formal-pil
lint, elab         ``make lint`` and ``make elab``
ram_check          ``make ram-check``
sta_selftest       ``make sta-selftest``
sdf_model          self-check of the bit-exact transforms model
syn_report         self-test of the synthesis area report
runner             ``dv/tests/run_tests_test.py`` (section 10)
================== ==========================================================

The CODED top-level cases are those named ``coded_*`` and
``saturate_coded`` (``CODED_TOP_CASES`` in the Makefile), 25 of the 78
top-level cases. The test step therefore makes 312 case runs for the 287
cases, where seeds 1 and 2 for every case made 574. ``make check-seeds``
runs seed 2 of the other 262 cases on a plain build and ends with its own
tally (``tests: N passed, N failed, N known failures``). It is not part of
CI, because both seeds of every case do not fit the time of a CI run on
two cores, and it must pass before every landing that changes RTL. A fault
that only the random initial state of seed 2 shows (section 6.2) in a unit
bench or in a top-level case that is not CODED is found by ``make
check-seeds`` and not by CI. The coverage report takes the seeds of each
case from the same Makefile variables and requires exactly their files
(section 8.2).

``scripts/check_all.sh`` writes the steps as a make file and runs it with
one job per core (``JOBS``, by default ``nproc``, which gives 2 under
``taskset -c 0,1``). Every make of a step joins that job server: the
Verilator builds and cases of the test step, and the mutant queue with its
bench builds and its proof. Verilator itself runs with ``-j JOBS`` threads
outside the job server. The test step and the mutant step start first.
The test step begins with the top-level bench build and the top-level
cases, longest first (section 10), and builds and runs the unit benches
beside them. The mutant queue begins with the proof of M16 and the
baselines. The other steps start as jobs come free, and the coverage
report starts when the test step ends. Each step writes its output to
``<step>.out`` in the build folder.

CI allows 100 minutes for ``.ci/run`` on two cores (``taskset -c 0,1``),
and the aim is half an hour on eight. The run of commit 1e4b2ae, which ran
every case with seeds 1 and 2 and every mutant against the cases of its
bench up to the first failure, took 31 minutes on an otherwise idle 8-core
machine. The run of commit c58667e took 53 minutes. Scaled to two cores
these are about two and three and a half hours. The present scheme has
not yet been timed as a whole. The following table gives the work of a
check run before and after the change, counted from the Makefile, the
mutant table and ``dv/mutants/cases.tsv``.

============================== ============ ============
Work                           Before       After
============================== ============ ============
Top-level case runs            156          103
Unit and self-test case runs   418          209
Case runs of the baselines     145          18
Case runs of the mutants       67           30
Instrumented bench builds      19           19
Baseline and mutant builds     10 and 30    10 and 30
Proofs                         3 and M16    3 and M16
============================== ============ ============

The mutant case runs before the change assume that every row was killed by
the case that killed it in the run of commit a3955d6 (section 8.5.3) and
count the cases of its bench up to that one.

The following table gives the figures measured for the estimate. They were
taken on a machine shared with three layout runs and other simulations
(load average 10 to 43 on 8 cores), so the CPU time is the nearer figure
for an idle machine, and even it is raised by the load.

==================================== ============ ==========================
Measurement                          Wall (s)     CPU (s)
==================================== ============ ==========================
instrumented top-level bench build,  443          514
``-j 3``, no compiler cache
top.long_random, top.regs_map,       1,200 each   168 each when the runner's
top.coded_mixed_2048, instrumented,               time-out stopped them
three at a time
``make check`` with ``TEST_LIST`` of 2,006        about 610, every step
4 cases and ``MUTANT_UNITS=seq``,                 with lint, elaboration
``JOBS=3``, top bench already built               and the three proofs
==================================== ============ ==========================

The CPU time of a check run is estimated from these and from the CPU
times of the tables of section 6.1, with coverage taken to add a fifth to
the time of a case. The top-level cases take about 3,300 s of CPU time for
one seed of every case without coverage, so their runs drop from about
7,900 s to about 5,300 s with coverage. The unit cases were not timed
here. They are taken as about 600 s a seed, of which the baselines of
section 8.5.3 give 135 s for ten benches. The bench builds (about 2,200 s with the top-level
bench), the mutant step (about 2,000 s with the compiler cache, of which
the baseline builds are about 760 s and the proof of M16 at least 210 s)
and the other steps (about 600 s) change little. That gives about 10,700 s
against about 14,100 s before, which on eight busy cores gives the 31
minutes measured on commit 1e4b2ae. On two busy cores this is about 90
minutes, inside CI's 100 minutes with a small margin, and on eight cores
about 25 minutes, where the top-level bench build and the longest
top-level cases set the length. Both are estimates until ``taskset -c 0,1
bash .ci/run`` and an 8-core run on a fresh clone have been timed.
