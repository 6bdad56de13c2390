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
mdt_axi_mem            AXI4 write slave memory with stalls, delayed and error
                       responses, protocol checks and ring slot bookkeeping
mdt_ring_reader.svh    firmware-style record extraction through RING_HEAD and
                       RING_TAIL
mdt_watchdog           cycle watchdog, fails a test that does not finish
mdt_latency_mon        frame latency against the specified bounds
mdt_ref_model          bit-exact reference model of a frame (package
                       mdt_ref_pkg)
mdt_float_model.py     float64 expectations and range comparison
tb_mdt_top             top-level cases on mdt_top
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
apart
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
========================== =====================================================

2.2 APB4
--------

The APB model serves transfer requests from a queue in one process, so a
call site only waits for its ticket. It fails on PREADY high in reset, on a
wait state later than three edges after reset release (the Interface
Specification allows one), on a PREADY time-out, and on unknown PSLVERR or
PRDATA.

2.3 AXI4 memory and ring reader
-------------------------------

The memory accepts write addresses and data independently, with random
stalls on AWREADY and WREADY and a random delay before each response. It can
answer SLVERR on the next bursts or at random. It fails on any of the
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
transforms and product  Transforms Arithmetic 3.2 to 3.6, block     complete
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

In NOTPL frames the ASAT flag is not compared, because the Peak Detection
datasheet takes it from the transforms, which then use template spectrum
RAM contents that reset leaves undefined.

The model was checked in the self-test bench on handmade frames against
values worked out by hand, on the datasheet case D - h = 1, h = 619, S = 620
(63,783), and for the transforms against a direct float correlation (SQNR
of 63 to 74 dB at 256 to 2,048 points with a 256-chip template).

4 Float Model
=============

``mdt_float_model.py`` reads the stimulus file and a frame file with the
settings and the records read from the ring. It rebuilds each histogram
with the acceptance rules, applies -S ln(1 - h/D), filters with
``scipy.signal.correlate`` (PULSE) or correlates circularly with
``numpy.fft`` (CODED), finds the background as the lower median of the
segment sums, and selects local maxima with the threshold G (b W1 + k
sigma), the separation rule and the four-echo limit of the Peak Detection
datasheet. sigma is the Poisson deviation of the U12.4 data, whose variance
is 16 times its mean, scaled by S / D_s. Ranges are refined by parabolic
interpolation.

Every float detection off the edges with an SNR of 10 or more must have an
echo record of its channel within 1/16 bin. The script prints every miss and
exits with an error when fewer than 99 % are met, when a line cannot be
parsed or when there is no detection to compare.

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
              PREADY in reset caught; a read in the first cycle after reset
axi_mem       bursts with stalls, delayed and two SLVERR responses, memory     pass
              contents; 4 KB crossing, WLAST, ring bounds and overwrite caught
ring          records read back through head and tail in a ring of 8; a head   pass
              ahead of the responses caught
model_frame   handmade PULSE and FIRST_PHOTON frames: histogram, counts, close pass
              cycle, Coates values, clamp and dead bins, filter, background,
              echo records with interpolation and edge; each of five record
              faults caught
model_coded   template jobs at every size, correlation SQNR of the model       pass
              against a float correlation at least 55 dB, gain exponent
float_model   the float script passes on the model's own records (PULSE        pass
              MULTI_EVENT, FIRST_PHOTON, CODED) and fails on ranges shifted by
              40/256 bin
latency       bounds of 21,500 and 6,000 cycles, an excess caught; the         pass
              watchdog fires
============= ================================================================ =======

The results are from ``make test-dvself``.

Note that ``float_model`` sets the model's mean and sigma exponent offsets
to the values of open point 1 (section 8). With the Peak Detection datasheet
as written, the model reports noise maxima and the comparison fails.

6 Top-Level Cases
=================

Each case resets the block, waits for the sweep, programs the settings and
the ring, starts with RUN, reads records like firmware while the block runs,
and ends with STOP and a wait for STATUS idle with both buffers FREE. Every
record of every frame is compared bit-exactly with the model, in order per
channel. The frame record is compared field by field (type, flags, count,
frame number, saturated bins, zero TDC drops where the rate is within the
specification). At the end every fired frame must have had its frame
record, and STAT_FRAMES, STAT_SAT, STAT_STALL, STAT_DROP, STAT_SHOT_TMO,
STAT_REC_DROP and the CH_RATE and CH_OOG of the last frame must agree with
the model. The latency of every frame with an accepted event is printed and
checked against 21,500 cycles at 2,048 bins and 6,000 cycles at 512 bins.

The following table lists the cases.

================== ==================================================== ===============
Case               Scenario and checks                                  Review item
================== ==================================================== ===============
pulse_multi_2048   PULSE, MULTI_EVENT, 2,048 bins of 2 LSB, 16          latency
                   channels, echoes, ambient, dead time, foreign
                   lidar, AXI stalls; float ranges
pulse_multi_512    as above at 512 bins                                 latency
pulse_first_2048   PULSE, FIRST_PHOTON, 2,048 bins; float ranges
pulse_first_512    PULSE, FIRST_PHOTON, 512 bins; float ranges
coded_2048         CODED with a 64-chip template; float ranges          DR-9
coded_512          as above at 512 bins                                 DR-9
rate_burst         60 events a shot on one bin per channel, bursts of
                   4 every 16 cycles, CFG_TDC_LAT 255: no drop,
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
coded_short        CODED, CFG_SHOTS 10, period 64: no hang              DR-2 deadlock
no_template        CODED with no template: NOTPL, no echoes, NO_TPL     DR-3
axi_error          three SLVERR responses: AXI_ERR, STAT_AXI_ERR, ring
                   still advances
shot_timeout       one channel never sends last-of-shot: SHOT_TMO in
                   every frame record and in STAT_SHOT_TMO
pileup             FIRST_PHOTON, high ambient light and a strong near   DR-4
                   echo: CLAMP and NOBG records must appear
saturate_coded     CODED, 4,200 events on one bin per channel: HSAT,
                   STAT_SAT, ASAT from the transforms
================== ==================================================== ===============

dark_tail_512 is added to the cases above. It has three dark shots at the
end of every 16-shot frame at CFG_PERIOD 600 and a memory without stalls.

The latency bound of the Interface Specification (section 6.2) holds for a
memory that answers without stalls. It is therefore enforced in the cases
that run the memory without stalls (dark_last, foreign_late, stop and
dark_tail_512) and only printed in the others. ``make top-latency`` runs the
enforced cases and prints the largest latency of each. The bench builds from
the file list ``rtl/mdt_top.f``.

6.1 Results
-----------

The following table gives the results of ``make test-top`` and, for the
latency cases, of ``make top-latency`` on the design as it stood when this
plan was written. A failing case stays in the list with its reason.

================== ======== ======================================================
Case               Result   Note
================== ======== ======================================================
pulse_multi_2048   fail     every record bit-exact (320); float ranges 0 of 156,
                            see open point 1
pulse_multi_512    fail     every record bit-exact (448); float ranges 7 of 223,
                            open point 1
pulse_first_2048   fail     every record bit-exact (320); float ranges 43 of 117,
                            open point 1
pulse_first_512    pass     float ranges 428 of 429
coded_2048         fail     every record bit-exact (256); float ranges 0 of 5,
                            open point 1
coded_512          fail     every record bit-exact (320); float ranges 0 of 6,
                            open point 1
rate_burst         pass     38,400 events a frame, none lost
dark_last_2048     pass     largest latency 21,173 cycles (limit 21,500)
dark_last_512      pass     largest latency 5,832 cycles (limit 6,000)
foreign_late_2048  pass     largest latency 20,775 cycles
foreign_late_512   pass     largest latency 5,427 cycles
stop               pass     latency 20,772 cycles
dark_tail_512      fail     latency 7,211 cycles, see open point 4
mode_switch        pass
reset_mid          pass
corners_multi      pass
corners_first      pass
ring_full          pass
coded_short        pass
no_template        pass
axi_error          pass
shot_timeout       pass
pileup             pass     CLAMP and NOBG records seen and bit-exact
saturate_coded     pass     HSAT, STAT_SAT and ASAT seen and bit-exact
================== ======== ======================================================

7 Cover Points
==============

The cases are built to reach the following points. They are not collected
as coverage data. A point marked as checked is asserted by its case (the
case fails without it); the others follow from the stimulus of a passing
case and are not counted.

====================================================== ===================== =========
Cover point                                            Case                  Checked
====================================================== ===================== =========
event on bin 0, on bin N - 1, just outside the gate    corners_*             no
event on the last cycle of a shot and after it          model_frame (model)   yes
burst of 4 on one bin back to back                      rate_burst            yes
early shot in FIRST_PHOTON                              corners_first         no
clamp bin, dead bins, NOBG                              pileup                yes
histogram bin at 4,095 (HSAT, STAT_SAT)                 saturate_coded        yes
transform saturation (ASAT)                             saturate_coded        yes
echo at an edge lag, four echoes on a channel           pulse_*, coded_*      no
template job at a new size                              coded_*               no
NOTPL frame                                             no_template           yes
admission stall                                         dark_last_*           yes
shot timeout                                            shot_timeout          yes
ring wrap, ring full, record drop                       ring_full             yes
non-OKAY response                                       axi_error             yes
AW and W stalls, delayed responses                      random cases          no
STOP with a frame in flight                             stop                  yes
reset in mid-traffic, access right after reset          reset_mid             yes
settings change inside a frame, CFG_LOCK                mode_switch           yes
====================================================== ===================== =========

8 Open Points
=============

The following findings come from writing the model and the float model
against the specification.

1. The threshold of the Peak Detection datasheet (Arithmetic 3.3 and 3.4)
   differs from the one of the Interface Specification, section 9 (T = G (b
   W1 + 4 k sqrt(b W2 S / D_s)) with b in U12.4 units). The summary field bg
   is the per-bin mean of the U12.4 samples with four fraction bits (U12.8
   in counts), so M 2^e is the mean with four fraction bits, not eight, and
   the sigma with y = x + e - 2 is G sqrt(b W2 S / D_s), a quarter of the
   Poisson deviation. The mean term is 16 times and the sigma term 4 times
   too small, the threshold falls below the background, and noise maxima
   fill the four echo slots. Proposed: mean = sat36(M 2^(e+4)) and y = x + e.
   With this change the model meets the float ranges on every detection of
   the self-test (197 of 197).
2. The NOTPL records' ASAT flag follows undefined template spectrum RAM.
   Proposed: ASAT is 0 in NOTPL records.
3. The acquisition datasheet makes cycle F + K the last cycle that takes an
   event. The Interface Specification says only that the shot closes K
   cycles after the fire. The model follows the acquisition datasheet.
4. The latency is measured from the last accepted timestamp. When the last
   shots of a frame take no event, their periods count toward the latency,
   which no design can bound (dark_tail_512: 3 x 600 + 5,411 cycles). The
   admission rule of the Interface Specification (section 6.1) covers only
   the backlog. Proposed: state the bound from the close of the frame's last
   shot, or for frames whose last shot takes an event.
5. Latency with a stalling memory is not specified. The cases with random
   stalls print it only.

9 Running
=========

The benches are built and run by the project Makefile.

=================================== ===========================================
Command                             Runs
=================================== ===========================================
make test-dvself                    self-test bench, every case
make test-top                       every top-level case
make run-top.<case>                 one top-level case
make top-latency                    latency cases, largest latency per case
=================================== ===========================================

A case passes when its binary exits with 0, prints ``TEST PASSED`` and never
``TEST FAILED``. Every case has a cycle watchdog. The seeds of the photon
model, the memory stalls and the templates are fixed in the cases.
