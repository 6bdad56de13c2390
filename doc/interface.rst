==========================================
Meerschaum-DTOF Interface Specification
==========================================

1 Design
========

Meerschaum-DTOF turns TDC timestamps from 16 channels into ranged point
records in system memory. It fires the laser, builds one histogram per
channel and frame in a ping-pong buffer, corrects first-photon pile-up,
correlates each histogram with a single-pulse filter (PULSE mode) or a coded
template (CODED mode), finds up to four echoes per channel and writes 128-bit
records to a ring in memory over AXI4. Firmware controls it over APB4 and is
told of each finished frame by one level interrupt.

Everything in this document is seen at the ports and registers. The
arithmetic of the processing chain is given in section 9 and, in full bit
detail, in the Lane Front, Transforms and Peak Detection datasheets, section
"Arithmetic" of each.

2 Ports
=======

Every signal is synchronous to ``clk`` (80 MHz). There is one clock domain.

The following table lists the clock, reset, TDC and laser ports.
``NC`` is the channel count (16).

=================== ===== ========= ============================================
Port                Dir   Width     Description
=================== ===== ========= ============================================
clk                 in    1         clock, 80 MHz
rst_n               in    1         reset, active low, asynchronous assertion
tdc_valid           in    NC        event present on channel c (bit c)
tdc_time            in    16 x NC   timestamp, 125 ps LSB, relative to the
                                    actual laser fire; channel c in bits
                                    [16c+15:16c]
tdc_last            in    NC        last-of-shot of channel c
laser_fire          out   1         one-cycle fire strobe
laser_dither        out   8         dither delay in 1 ns units, valid with
                                    laser_fire and held until the next fire
laser_shot_id       out   16        shot ID, valid with laser_fire and held
irq                 out   1         level interrupt
=================== ===== ========= ============================================

The following table lists the APB4 slave ports. The slave decodes a 4 KB
space (PADDR[11:0]).

=========== ===== ======= ====================================================
Port        Dir   Width   Description
=========== ===== ======= ====================================================
paddr       in    12      byte address, word aligned
psel        in    1       select
penable     in    1       access phase
pwrite      in    1       write
pwdata      in    32      write data
pstrb       in    4       byte strobes of a write
pprot       in    3       ignored
prdata      out   32      read data, valid in the access phase
pready      out   1       low in reset and in the first cycle after it,
                                  otherwise high (no wait states)
pslverr     out   1       error response, valid with pready in the access phase
=========== ===== ======= ====================================================

The following table lists the AXI4 write master ports. There is no read
channel. Constant outputs are listed with their values.

=============== ===== ======= =================================================
Port            Dir   Width   Description
=============== ===== ======= =================================================
m_axi_awvalid   out   1       address valid
m_axi_awready   in    1       address ready
m_axi_awid      out   4       always 0
m_axi_awaddr    out   32      burst start address, 8-byte aligned
m_axi_awlen     out   8       beats minus one, at most 15
m_axi_awsize    out   3       always 3 (8 bytes)
m_axi_awburst   out   2       always 1 (INCR)
m_axi_awlock    out   1       always 0
m_axi_awcache   out   4       always 4'b0011
m_axi_awprot    out   3       always 0
m_axi_awqos     out   4       always 0
m_axi_awregion  out   4       always 0
m_axi_wvalid    out   1       write data valid
m_axi_wready    in    1       write data ready
m_axi_wdata     out   64      write data
m_axi_wstrb     out   8       always 8'hFF
m_axi_wlast     out   1       last beat of a burst
m_axi_bvalid    in    1       response valid
m_axi_bready    out   1       response ready
m_axi_bid       in    4       response ID, expected 0
m_axi_bresp     in    2       response, OKAY (0) expected
=============== ===== ======= =================================================

A burst never crosses a 4 KB boundary or the end of the ring, and at most
eight bursts are outstanding. The order of address and data follows the AXI4
rules, so write data may be offered before its address is accepted.

3 Reset
=======

``rst_n`` is asserted asynchronously. Its release passes a two-flop
synchronizer and then one reset flop in every unit, so the block leaves
reset on the third rising edge of ``clk`` after ``rst_n`` rises. In this
section the rising edges after ``rst_n`` rises are numbered 1, 2, 3 and on,
and a port value is seen on edge n when it is present at edge n. Every
unit leaves reset on edge 3, so edge 4 is the first edge on which any unit
changes its state. There is one clock domain, so ``rst_n`` resets the whole
block.

Reset returns every unit to idle, clears every counter, status and
interrupt bit, sets every register to its reset value and clears the
template valid bit. RAM contents are undefined after reset. After reset the
histogram banks are swept to zero in the 1,024 cycles seen on edges 4 to
1,027 (STATUS.SWEEP). APB accesses are served during the sweep, TDC events
are ignored, and a RUN written during the sweep takes effect when it ends.

The sweep is MAX_BINS / 2 cycles long, where MAX_BINS is the top's
parameter (2,048 in the shipped build), so a reduced build made for layout
or gate-level runs sweeps for fewer cycles and its sweep edges end earlier.
Such a build also refuses a CFG_BINS write above MAX_BINS with PSLVERR, and
CFG_BINS resets to MAX_BINS in it. The edges below are those of the shipped
build.

3.1 Ports after the release
---------------------------

While the block is in reset no port accepts or starts a transfer, and no
port accepts a transfer while the logic behind it is in reset. The
following table gives, for each port, the edges on which it is held and
the first edge on which it can accept or start a transfer. F is the edge of
the first fire strobe after reset and R the edge on which the access phase
of a RUN ends.

=============== ================================ ===============================
Port            Held                             First transfer
=============== ================================ ===============================
APB             ``pready`` low in reset and on   access phase ending on edge 5,
                edges 1 to 4                     the first without a wait state
TDC inputs      events ignored in reset and up   an event seen on edge F + 1,
                to edge F                        so edge 1,029 at the earliest
laser_fire      low in reset and up to edge      edge F, with F >= 1,028 and
                1,027                            F >= R + 8
m_axi_awvalid,  low in reset and up to edge F    the first burst holds a record
m_axi_wvalid                                     of a frame fired after reset
m_axi_bready    low in reset and on edges 1 to   high from edge 5
                4
irq             low in reset                     high 2 edges after an enabled
                                                 cause is raised (section 12.1)
pslverr         low in reset and outside a       with ``pready`` from edge 5
                completing access phase
laser_dither,   0 in reset and up to edge F      valid with the fire on edge F
laser_shot_id                                    (shot ID 0)
=============== ================================ ===============================

``pready`` comes from a flop behind the unit's own reset, so it is low on
edge 4, the first cycle after the block leaves reset. An access phase seen
on edge 4 gets one wait state and completes on edge 5, and so does one
whose setup phase was seen on an earlier edge. A read whose access phase
ends on edge 5 returns the values after edge 3, which are the reset values,
and STATUS.SWEEP reads high in it. A STATUS read ending on edge 1,028 or
earlier shows SWEEP high and RUNNING low, and one ending on edge 1,029 or
later shows SWEEP low.

A TDC event is taken only in an open shot (section 5.2), so the first
event that can be taken is one of the first shot after reset, seen on
edge F + 1 (section 5.3). An event seen on edge F still belongs to the
previous shot and is discarded. Events ignored in reset, in the sweep or
outside a shot are counted nowhere (not in CH_RATE, CH_OOG, the drop counts
or the early-shot counts).

A RUN is accepted in any access from edge 5 on. Written up to edge 1,027 it
is held, and STATUS.RUNNING rises when the sweep ends. The first fire
strobe after reset is therefore seen on edge 1,028 at the earliest, and
also keeps the R + 8 rule of table 12.2.

``m_axi_bready`` is a flop behind the unit's own reset and is high from
edge 5 with or without a burst outstanding. A response that arrives with
no burst outstanding is accepted and ignored.

3.2 Reset in mid-traffic
------------------------

The following table gives what a reset asserted in mid-traffic leaves at
each port.

=============== ============================================================
Port            Outcome
=============== ============================================================
APB             A transfer in its access phase when reset is asserted waits
                with ``pready`` low and completes on edge 5, as a transfer
                of that cycle. A write takes effect on edge 5, and a read
                returns the reset value of its register.
TDC inputs      Every event from the assertion up to the first shot after
                reset is ignored. The frame that was acquiring is lost
                without a record, and CH_RATE, CH_OOG and STAT_DROP read 0
                after reset.
AXI             ``m_axi_awvalid`` and ``m_axi_wvalid`` fall with ``rst_n``
                without a clock edge. A burst that was outstanding or
                partly written is abandoned, and its records are lost. The
                first burst after reset starts at RING_BASE.
laser           ``laser_fire`` falls with ``rst_n`` and ``laser_dither`` and
                ``laser_shot_id`` are 0 from the assertion to the first fire
                after reset. The run ends, the next fire needs a new RUN and
                has shot ID 0, and the dither LFSR is loaded by that RUN.
irq, pslverr    Low from the assertion, because IRQ_STATUS and IRQ_ENABLE
                are cleared.
=============== ============================================================

The response of an abandoned burst is ignored only if the interconnect is
reset with the block or the response arrives before the first burst after
reset is formed, one cycle ahead of its AWVALID. Every burst has ID 0, so a
later response is taken as the response of the new burst, which advances
RING_HEAD early and can raise FRAME_DONE. A write burst cut short by reset
also leaves the slave waiting for beats that the next burst would supply.
The interconnect should therefore be reset together with the block.

4 TDC and Laser Contract
========================

4.1 Laser
---------

A shot starts with a one-cycle ``laser_fire`` strobe. The laser fires
``laser_dither`` x 1 ns after the strobe. ``laser_shot_id`` is 0 for the first
fire after reset and increases by one per fire (modulo 2^16).

With CFG_MODE.DITHER set, the dither of each fire is bits 7:0 of a 16-bit
Fibonacci LFSR with the polynomial x^16 + x^14 + x^13 + x^11 + 1. The LFSR is
loaded with CFG_DITHER_SEED when RUN is accepted while no frame is acquiring,
and advances once after every fire as ``lfsr <= {lfsr[14:0], lfsr[15] ^
lfsr[13] ^ lfsr[12] ^ lfsr[10]}``. Without DITHER the dither is 0 (the LFSR
still advances).

4.2 TDC
-------

Each channel reports photons of the current shot as events (``tdc_valid``
with ``tdc_time``), at most one per cycle. A timestamp is in 125 ps units and
is relative to the actual fire time (strobe plus dither), so no dither
correction is needed. An event is presented at most CFG_TDC_LAT cycles after
the photon's time. Every enabled channel signals ``tdc_last`` exactly once per
shot, either together with its last event or alone, and may report photons up
to the end of the 16-bit range (655 cycles). The TDC cannot be stalled. An
event of a channel after its last-of-shot and before the next fire is
outside the contract and is discarded.

When a shot times out (section 5.1), every channel that has not signalled
last-of-shot still owes it. The channel's next ``tdc_last``, alone or with
an event, is taken as the owed last-of-shot. It does not close the channel's
current shot, and the events of the channel from the timeout up to and
including that ``tdc_last`` belong to the timed-out shot and are discarded.
They are counted nowhere (not in CH_RATE, CH_OOG, the drop counts or the
early-shot counts). A channel that signals an owed last-of-shot during a
shot and then times out on that shot owes nothing further, so a TDC that
loses a last-of-shot costs its channel two timed-out shots, after which the
channel is back in step. The owed state is kept across frames, STOP and RUN
and is cleared by reset.

5 Acquisition
=============

5.1 Shots and frames
--------------------

A frame is CFG_SHOTS shots. Shots are fired CFG_PERIOD cycles apart, but a
shot is never fired before every enabled channel has signalled last-of-shot
for the previous one. If an enabled channel has not signalled last-of-shot
1,024 cycles after a fire, the shot is closed anyway: SHOT_TMO is raised,
STAT_SHOT_TMO is incremented and the frame record's SHOT_TMO flag is set.
A last-of-shot that arrives after its shot timed out never counts for a
later shot (section 4.2).

The frames alternate between histogram buffers 0 and 1. The settings of a
frame are captured into a snapshot when the frame is prepared (section 6.1),
and the frame's acquisition and processing use only that snapshot.

5.2 Event acceptance
--------------------

An event is taken into the histogram when a frame is acquiring, its channel
is enabled in the frame's CFG_CH_EN, the sweep is over, the channel's shot is
open, the channel owes no last-of-shot (section 4.2), and the following rules
keep it. N is CFG_BINS.

1. FIRST_PHOTON mode: the first event of a shot uses up the shot, whatever
   its timestamp. Later events of that shot are discarded. MULTI_EVENT mode
   keeps every event.
2. An event with timestamp < CFG_GATE is discarded. In FIRST_PHOTON mode, if
   it is the first event of its shot, it counts as an early shot of its
   channel.
3. The bin is (timestamp - CFG_GATE) >> log2(CFG_BINW). A bin >= N is
   discarded and counted as out of gate (CH_OOG).
4. The event enters the channel's 16-entry FIFO. If the FIFO is full the
   event is lost: STAT_DROP, the channel's drop count and the frame's drop
   count are incremented and TDC_DROP is raised. Otherwise it is accepted
   (counted in CH_RATE) and its bin is incremented, saturating at 4,095.

A channel's bins are stored two to a word in single-port RAM, so its FIFO
drains at one event every two cycles when consecutive events fall on
distinct 2-bin words, and at one event per cycle while they fall on a word
that is still waiting for its write. One event per 4 cycles per channel with
bursts of 4 back to back is never lost, and neither is a steady run of
events on distinct words one every two cycles. A longer run of back-to-back
events on distinct words fills the FIFO and loses events as described
above.

5.3 Shot close and frame end
----------------------------

For the histogram a channel's shot closes at the gate end, which is
CFG_TDC_LAT + ceil((8 x dither + CFG_GATE + N x CFG_BINW) / 100) cycles
after the fire strobe, or at its last-of-shot if that comes first. With the
fire strobe in cycle F, cycle F + K is the last cycle in which an event of
the shot is taken. Events after the close are discarded. When every enabled
channel has closed the last shot of the frame, the frame's histograms are
complete, so the time from the last accepted event to the start of
processing is bounded by the gate span and not by the TDC range.

6 Frame Scheduling
==================

6.1 Preparation, admission and stalls
-------------------------------------

While running, the next frame is prepared when its buffer is free, the
previous frame's histograms are complete and drained, the sweep is over and
no template job of a cancelled frame is still being fed (section 6.3).
Preparation takes the snapshot of every CFG_* register, the FIR coefficients
and a new frame number (0 for the first frame after reset). While CFG_LOCK is
set a preparation takes the settings of the previous snapshot again, so a
change spanning several registers is applied all at once when CFG_LOCK is
cleared. The preparation is not seen at the ports. Its timing against the
port edges is given in table 12.2.

A CODED frame needs a template spectrum made from the current committed
template at the frame's N and CFG_SCALE_FWD.AUTO and, with AUTO clear, the
frame's forward mask. If the stored spectrum is stale (LOAD_TPL since it was
made) or differs from the frame's snapshot in any of these, a template job
is queued at preparation. A CODED frame prepared with no valid template
raises NO_TPL, gets no template job, and all its channel records carry the
NOTPL flag with no echoes. PULSE frames never queue a template job.

The frame's first shot is fired when the frame is admitted: its buffer is
free and the processing backlog is at most (CFG_SHOTS - 1) x CFG_PERIOD
cycles. The backlog is the number of samples still to be fed to the busier
processing lane, counting N per channel job and template job and 2(N - 1) +
16 per flush. A frame whose first shot is due but not admitted is held:
STAT_STALL counts held frames and the frame record carries the held cycles.
Because the first shot waits for the backlog, the lanes are idle when a frame
completes, and its latency is its own processing time.

6.2 Latency
-----------

The latency from the last accepted timestamp of a frame to the write
response of its frame record is at most 21,500 cycles at N = 2,048 and 6,000
cycles at N = 512, with 16 enabled channels and a memory that answers
without stalls. The frame can only complete after its last shot, so shots
after the last accepted event (dark shots at the end of a frame) add their
periods to this figure. The known-issues list gives the case. The
measured figures are listed in the README with the make target that
measured them.

6.3 RUN and STOP
----------------

RUN starts preparing frames continuously, and RUN while running is ignored.
STOP ends the run. STATUS.RUNNING is high from the accepted RUN to the STOP.
STATUS.BUSY is high while any frame is prepared, acquiring or processing,
any template job is queued or being fed, or any record is queued or
outstanding.

In this section and in table 12.2 edges are rising edges of ``clk``. An APB
access is seen on the edge that ends its access phase, and a fire strobe on
the edge at which ``laser_fire`` is sampled high. For a STOP seen on edge A,
a frame whose first fire strobe is seen on edge A + 1 or earlier completes
and is processed with all its shots. Every other frame of the run is
cancelled, whether it is prepared, being prepared or not yet prepared, so
no frame starts from edge A + 2 until the next RUN. The window does
not depend on FIFO fill, lane load or the time the frame was prepared.

The following table gives what a cancelled frame leaves at the ports. A
template job is started or unstarted as of edge A + 1.

====================== ======================================================
Item                   Outcome
====================== ======================================================
laser                  no fire strobe, and ``laser_shot_id`` and the dither
                       LFSR do not advance
records                no channel record, no frame record and no FRAME_DONE
buffer                 stays FREE in STATUS.BUF0 and STATUS.BUF1, and the
                       next frame is prepared in the same buffer
frame number           given to the next frame, so the frame numbers of the
                       frame records stay consecutive
snapshot               discarded, so with CFG_LOCK set the next frame takes
                       the snapshot of the last frame that was fired
STATUS.BUSY            the cancelled frame keeps BUSY high up to edge A + 2
                       at most, so a STATUS read seen on edge A + 4 or later
                       shows BUSY low unless another cause holds it
unstarted template job removed from the queue and never fed. The stored
                       spectrum is marked stale, so the next CODED frame
                       queues a job.
started template job   fed to completion and then pushed through each lane
                       by a flush of 2(N - 1) + 16 samples, N being the
                       cancelled frame's. The stored spectrum is then that
                       of the cancelled frame's snapshot and serves later
                       frames by the rules of section 6.1. The next frame is
                       prepared only after both lanes have fed the job and
                       the flush, which count in the backlog.
STAT_STALL             a cancelled frame that was held at admission was
                       counted when its hold began and stays counted. Its
                       held cycles appear in no frame record, and the next
                       frame's held cycles count from its own hold.
NO_TPL                 raised if the cancelled frame was prepared as a CODED
                       frame without a valid template, and stays set
====================== ======================================================

A template job starts on the edge on which STATUS.TPL_JOB rises for it,
which is never during the scan of section 10.3, and a job queued for an
earlier frame is not affected by the STOP. A frame cancelled by a STOP and
then prepared again after the next RUN takes a new snapshot at that
preparation, so settings written in between are taken by the rules of table
12.2.

STOP does not restart the shot period. The first shot of a frame, the first
after a RUN included, is fired no earlier than the frame's CFG_PERIOD cycles
after the previous fire, so a RUN within CFG_PERIOD of the last shot waits
for the period, and shots never come closer than CFG_PERIOD whatever the
sequence of commands. A cancelled frame has no fire, so the period is
counted from the last fire strobe that was seen.

7 Records
=========

Records are 128 bits and are written as two 64-bit beats, bits 63:0 first,
at the lower address. Unused bits are zero. Every enabled channel of a frame
writes its echo records in range order (nearest first, at most four) or one
no-echo record, and the frame ends with one frame record written after every
record of the frame. Records of channels on different lanes may interleave.
Each lane writes its channels in ascending channel order, and the records
of one channel are not interleaved with those of another channel of the
same lane.

The following table gives the echo and no-echo record.

=========== ========= ======================================================
Field       Bits      Description
=========== ========= ======================================================
type        3:0       1 echo, 2 no-echo
channel     7:4       channel
index       9:8       echo index in range order (0 for no-echo)
flags       19:12     bit 0 EDGE, 1 HSAT, 2 CLAMP, 3 ASAT, 4 NOTPL, 5 NOBG
gain        27:20     gain exponent g of section 9.1, signed; 0 in a no-echo
                      record
frame       47:32     frame number
snr         63:48     signal to noise ratio, U8.8, saturating
range       82:64     range in bins, U11.8 (1/256 bin)
amplitude   113:96    correlation value at the peak, signed, in units of
                      2^g times template (or FIR coefficient) units times
                      U12.4 counts
=========== ========= ======================================================

The following table gives the meaning of the record flags.

====== =====================================================================
Flag   Meaning
====== =====================================================================
EDGE   the peak is at lag 0, at lag N - 1 or, in PULSE mode, above N - 16,
       and is not interpolated
HSAT   a bin of the channel's histogram was at 4,095
CLAMP  the pile-up correction reached a zero denominator, and later bins are
       dead
ASAT   an arithmetic stage saturated on the channel's data
NOTPL  a CODED frame without a valid template
NOBG   no background segment was free of dead bins, so no threshold exists
       and no echo is reported
====== =====================================================================

ASAT is 0 in a NOTPL record, because the transforms of such a frame run on
template spectrum RAM that no template job has written since reset. CLAMP
is set in every NOBG record. A FIRST_PHOTON channel whose early shots
reach CFG_SHOTS has a zero denominator from bin 0, so its record carries
CLAMP and NOBG with no live bin.

The following table gives the frame record.

=========== ========= ======================================================
Field       Bits      Description
=========== ========= ======================================================
type        3:0       15
flags       15:8      bit 0 CODED, 1 FIRST_PHOTON, 2 NOTPL, 3 SHOT_TMO,
                      4 REC_DROP, 5 buffer index
count       22:16     records of this frame offered to the ring before the
                      frame record, dropped ones included
frame       47:32     frame number
drops       79:64     TDC events lost in this frame, saturating
stall       95:80     cycles the first shot was held, saturating
saturated   111:96    histogram bins read at 4,095, saturating
=========== ========= ======================================================

8 Ring
======

The ring holds RING_SIZE records of 16 bytes from RING_BASE. RING_HEAD is the
index of the next slot whose write response has not yet returned, and
firmware writes RING_TAIL with the index of the next slot it will read.
Equal pointers mean an empty ring. The ring is full when it holds
RING_SIZE - 1 records, counting records whose writes are issued but not
answered, so one slot always stays free. A record that reaches the head of
the record FIFO while the ring is full is dropped. The record FIFO holds 128
records, each until its write data is read out, and every lane feeds it
through a queue of 4 records. An echo or no-echo record offered while the
queue of its lane is full is dropped on arrival. A frame record waits in a
hold of one record until the records offered before it or in its cycle have
entered the record FIFO, and a frame record offered while the previous one
still waits there is dropped. A drop increments STAT_REC_DROP,
raises REC_DROP and sets REC_DROP in the frame record of its frame. A
dropped frame record raises REC_DROP and no FRAME_DONE.

RING_HEAD advances as write responses return, in order. A response other
than OKAY raises AXI_ERR and increments STAT_AXI_ERR, and the ring still
advances. FRAME_DONE is raised and STAT_FRAMES incremented when the frame
record's response returns.

9 Processing
============

Each enabled channel's histogram of N bins is processed by one of two lanes.
The enabled channels in ascending order are dealt alternately to lane 0 and
lane 1.

FIRST_PHOTON histograms are corrected for pile-up. With S = CFG_SHOTS, E the
channel's early shots and h the count of a bin, D = S - E - (sum of the
counts of earlier bins) is the number of shots still armed at that bin, and
the corrected value is c = S ln(1 + h / (D - h)) = -S ln(1 - h / D) in U12.4.
The bin where D - h reaches zero with h > 0 is clamped to full scale (CLAMP),
and every later bin is dead (value 0). MULTI_EVENT histograms are used as
counts (c = 16 h in U12.4).

The background of a channel is found from 16 equal segments. Segments that
hold a dead or the clamped bin are left out, and the background per bin is
the lower median of the remaining segment sums divided by the segment length.

PULSE mode filters the corrected histogram with the 16-tap FIR, y[k] = sum
over j of c_j x[k + j], with samples past the channel end taken as zero.
CODED mode computes the circular correlation with the template over N bins,
y[k] = sum over n of t[n] x[(n + k) mod N], through a forward transform, a
product with the conjugate template spectrum and an inverse transform.

9.1 Scaling of the transforms
-----------------------------

The transforms carry 18-bit samples. With CFG_SCALE_FWD.AUTO set (the reset
value) every job gets its own halving schedule, derived from two bounds that
are known before its first sample enters the forward transform: the sum S of
the absolute values of its input samples and their full scale M, both in the
units of the forward input. With AUTO clear the register masks apply
unchanged to every job (section 10.2). Flush jobs are never scaled.

The bounds of a job are given in the following table. A is the number of
events of the channel accepted into its FIFO during the frame (section 5.2,
saturating at 2^23 - 1), E its early shots, n = log2 N, and TMAX and TSUM
are the largest absolute value and the sum of absolute values of the
committed template.

=================== ==========================================================
Job                 Bounds
=================== ==========================================================
data, MULTI_EVENT   S = 16 A, M = 65,535
data, FIRST_PHOTON  S = floor(16 CFG_SHOTS (lgu(D1) - lgd(max(D2, 1))) x
                    45,427 / 2^24) + 1 + 2N, plus 65,535 if D2 = 0, with
                    D1 = CFG_SHOTS - E and D2 = max(D1 - A, 0); M = 65,535
template            S = TSUM 2^e, M = TMAX 2^e, the template entering shifted
                    left by e (e = 2 with AUTO clear)
=================== ==========================================================

For x >= 1 let p = floor(log2 x) and m the 8 bits below the leading one of x
(x 2^(8 - p) - 256 for p <= 8, floor(x / 2^(p - 8)) - 256 above). Then
lgd(x) = 256 p + floor(256 log2(1 + m / 256)) and lgu(x) = 256 p +
ceil(256 log2(1 + (m + 1) / 256)), the lower and upper bounds of 256 log2 x,
and lgu(0) = 0. 45,427 is ceil(2^16 ln 2). The FIRST_PHOTON bound holds
because the corrected values of a channel telescope to at most 16
CFG_SHOTS ln(D1 / D2) plus 2 LSB of rounding per bin and the clamped bin.

The template shift e is the largest value in 0 to 17 with TMAX 2^e <= LIM
(0 for an all-zero template), where LIM = 130,816 (2^17 - 256) is the
largest bound a stage may reach. The margin of 255 takes the rounding of
the stages.

The active stages of a transform are numbered i = 1 to n in processing
order. Let H_0 = 0 and H_i the least integer H >= 0 with min(S, M 2^i) <=
LIM 2^H. Forward stage i halves its output when H_i > H_(i-1), so no stage
halves twice, and the job's forward exponent is H_n. A template job's
spectrum is stored with its S, M, e and forward exponent, named S_t, M_t,
e_t and H_t below, and with its peak T_pk, the largest abs(re) + abs(im)
over the stored (conjugated) spectrum samples.

For a data job with bounds S and M and forward exponent H_x, let P = S
min(S_t, T_pk 2^H_t) and C = min(S M_t, M S_t). The product shift s is the
least s >= 0 with P <= LIM 2^(s + H_x + H_t). Let HI_0 = 0 and HI_i the
least H >= 0 with min(N C, 2^i P) <= LIM 2^(H + s + H_x + H_t). Inverse
stage i halves its output when HI_i > HI_(i-1).

The bounds are worst cases, and a template of both signs has a spectrum and
a correlation far below them, so the inverse transform keeps three fraction
bits. The product is rounded to 1/8 LSB, the inverse stages carry 21-bit
samples (18 integer and 3 fraction bits, with LIM applying to the integer
part), and the output is rounded once to 18 bits. Every rounding of the
transforms is half to even. The Transforms datasheet gives the bit detail.

The correlation output of a channel then approximates 2^g y[k] with the
gain exponent

    g = n + e_t - H_t - H_x - s - HI_n

in the units of the template samples and of the U12.4 corrected counts.
With AUTO clear, H_x and H_t are the numbers of set CFG_SCALE_FWD bits of
active stages, HI_n that of CFG_SCALE_INV, e_t = 2 and s = CFG_SCALE_XSP + 2.
In PULSE mode g = -CFG_FIR_SHIFT.

9.2 Peaks
---------

Peaks are local maxima above the threshold

    T = max(16 G (b W1 + k sqrt(b W2 S / D_s)), F),  F = 16 G CFG_PK_MIN C_max,

where G = 2^g, b is the background in counts per bin (the factor 16 is the
U12.4 scale of the samples, so k counts Poisson standard deviations), W1 and
W2 are the sum and the sum of squares of the FIR coefficients or the
template, C_max the largest absolute coefficient or template sample, k =
CFG_PK_K, S = CFG_SHOTS and D_s the armed-shot count at the end of the
segment under the filter window (S in MULTI_EVENT mode). F is the response
to CFG_PK_MIN photons on the largest coefficient. It keeps single ambient
photons out where the expected count under the window is near zero, because
the k-sigma term is a Gaussian approximation that fails there. CFG_PK_MIN = 0
disables it: the threshold is then the first term alone, and the SNR
denominator is the sigma term. The SNR of an echo is (c0 - 16 G b W1) / max(16 G
sqrt(b W2 S / D_s), F), so no SNR is reported from a sigma below the floor.

A local maximum is a sample at least as large as its left neighbour and
larger than its right one, a missing neighbour at lag 0 or N - 1 counting as
passed, so a flat top is reported at its last sample.

Of two maxima closer than CFG_PK_SEP bins the smaller is removed, whether or
not the larger survives, and of two equal ones the later is removed. The
four largest remaining maxima are reported in range order, and of equal
ones the nearer is kept, so a strong return is never crowded out by nearer
sidelobes of a coded template. CODED mode reports
no maximum above lag N - L (L the template length), and no maximum is
reported whose filter window touches a dead bin. The range is refined by
parabolic interpolation to 1/256 bin.

The bit-exact definition of every step is given in the Lane Front, Transforms
and Peak Detection datasheets.

10 Registers
============

All registers are 32 bits wide at word-aligned byte offsets. An access to an
undefined offset, a write to a read-only register and a write of an illegal
value complete with PSLVERR and change nothing. PSTRB selects the bytes of a
read-write register that are written, and the legality check applies to the
resulting value. A write with PSTRB = 0 changes nothing and completes without
error. Reads of write-only registers return 0.

The following table gives the register map. Access types are RW (read-write),
RO (read-only), WO (write-only) and W1C (write one to clear).

========= ================= ====== ============ ==================================
Offset    Name              Access Reset        Legal values and meaning
========= ================= ====== ============ ==================================
0x000     ID                RO     0x4D445401   block identifier
0x004     CMD               WO     0            bit 0 RUN, 1 STOP, 2 LOAD_TPL,
                                                3 CLR_STAT; RUN with STOP illegal
0x008     STATUS            RO     0            see section 10.1
0x00C     IRQ_STATUS        W1C    0            bits 5:0, causes of section 11
0x010     IRQ_ENABLE        RW     0            bits 5:0
0x014     CFG_LOCK          RW     0            bit 0
0x020     CFG_MODE          RW     0            bit 0 CODED (else PULSE),
                                                1 FIRST_PHOTON (else MULTI_EVENT),
                                                2 DITHER
0x024     CFG_BINS          RW     2048         256, 512, 1024 or 2048, at most
                                                MAX_BINS (section 3)
0x028     CFG_BINW          RW     1            1, 2, 4 or 8 TDC LSBs
0x02C     CFG_GATE          RW     0            0 to 65,535 TDC LSBs
0x030     CFG_SHOTS         RW     400          1 to 4,095
0x034     CFG_PERIOD        RW     1000         32 to 65,535 cycles
0x038     CFG_TDC_LAT       RW     16           0 to 184 cycles, so that every
                                                gate end lies inside the shot
                                                timeout (section 5.3)
0x03C     CFG_CH_EN         RW     0xFFFF       nonzero channel mask
0x040     CFG_DITHER_SEED   RW     0xACE1       nonzero
0x044     CFG_SCALE_FWD     RW     0xDFF        bits 10:0 forward mask, bit 11
                                                AUTO (section 9.1)
0x048     CFG_SCALE_INV     RW     see 10.2     bits 10:0, inverse mask
0x04C     CFG_SCALE_XSP     RW     see 10.2     0 to 31, product shift
0x050     CFG_FIR_SHIFT     RW     8            0 to 31, FIR output shift
0x054     CFG_PK_K          RW     0x50         U4.4 sigmas
0x058     CFG_PK_SEP        RW     4            1 to 63 bins
0x05C     CFG_PK_MIN        RW     3            0 to 255 photons, detection
                                                floor (section 9.2), 0 off
0x080+4j  FIR_COEF[j]       RW     0            j = 0 to 15, signed 12 bit in
                                                bits 11:0, read sign-extended;
                                                any value whose bits 31:12 are a
                                                sign extension is legal
0x100     RING_BASE         RW     0            bits 3:0 zero
0x104     RING_SIZE         RW     4096         2 to 65,535 records
0x108     RING_HEAD         RO     0            section 8
0x10C     RING_TAIL         RW     0            below RING_SIZE
0x110     TPL_DATA          WO     0            signed 16-bit template sample
0x114     TPL_INDEX         RW     0            0 to 255
0x180     STAT_DROP         RO     0            TDC events lost
0x184     STAT_STALL        RO     0            frames held at admission
0x188     STAT_SAT          RO     0            histogram bins read at 4,095
0x18C     STAT_FRAMES       RO     0            frame records answered
0x190     STAT_REC_DROP     RO     0            records dropped
0x194     STAT_AXI_ERR      RO     0            non-OKAY write responses
0x198     STAT_SHOT_TMO     RO     0            shot timeouts
0x1A0     SNAP_DROP         RO     0            STAT_DROP at the last CLR_STAT
0x1A4     SNAP_STALL        RO     0            STAT_STALL at the last CLR_STAT
0x1A8     SNAP_SAT          RO     0            STAT_SAT at the last CLR_STAT
0x1AC     SNAP_FRAMES       RO     0            STAT_FRAMES at the last CLR_STAT
0x1B0     SNAP_REC_DROP     RO     0            STAT_REC_DROP at the last
                                                CLR_STAT
0x1B4     SNAP_AXI_ERR      RO     0            STAT_AXI_ERR at the last CLR_STAT
0x1B8     SNAP_SHOT_TMO     RO     0            STAT_SHOT_TMO at the last
                                                CLR_STAT
0x200+4c  CH_RATE[c]        RO     0            bits 15:0 accepted, 31:16 dropped
                                                events of channel c in the last
                                                completed frame, saturating
0x240+4c  CH_OOG[c]         RO     0            bits 15:0 out-of-gate events of
                                                channel c in the last completed
                                                frame, saturating
========= ================= ====== ============ ==================================

The statistics STAT_* and their snapshots SNAP_* are 32-bit and saturate at
2^32 - 1. CLR_STAT copies every STAT_* counter into its SNAP_* register and
clears it (section 10.4).

A register whose value is illegal for a field width (for example CFG_GATE
bits 31:16) is illegal when any of the unused bits is set, except for
FIR_COEF as noted and TPL_DATA. A TPL_DATA sample may be written
zero-extended (bits 31:16 zero) or sign-extended (bits 31:15 all ones, a
negative sample). Both 0x00008000 and 0xFFFF8000 write -32,768, while
0xFFFF0000 and 0x00018000 are illegal.

10.1 STATUS
-----------

The following table gives the STATUS bits.

======= ============ ============================================================
Bits    Name         Meaning
======= ============ ============================================================
0       RUNNING      RUN accepted and no STOP since
1       SWEEP        reset sweep of the histogram banks in progress
2       TPL_VALID    a template has been loaded since reset
3       TPL_JOB      a template job is reading the committed template
4       BUSY         a frame is prepared, acquiring or processing, a template
                     job is queued or being fed, or a record is queued or
                     outstanding
10:8    BUF0         state of buffer 0: 0 FREE, 1 ACQ, 2 DRAIN, 3 READY, 4 PROC
14:12   BUF1         state of buffer 1, same codes
======= ============ ============================================================

10.2 Settings and their timing
------------------------------

Every CFG_* register, FIR_COEF and the scaling schedules take effect at the
next frame preparation. With CFG_SCALE_FWD.AUTO set every job is scaled by
the rules of section 9.1, and the masks, CFG_SCALE_INV and CFG_SCALE_XSP are
ignored. With AUTO clear, bit k of CFG_SCALE_FWD or CFG_SCALE_INV halves,
with rounding, the output of the transform stage whose feedback delay is
2^k, for template and data jobs alike. Bits of stages unused at the frame's
N are ignored. The reset values of the masks and CFG_SCALE_XSP are given in
the Transforms datasheet.

RING_BASE and RING_SIZE can only be written while STATUS.RUNNING and
STATUS.BUSY are both low, and otherwise the write gets PSLVERR. RUNNING and
the scheduler's part of BUSY (frames prepared, acquiring or processing) are
taken in the access cycle of the write, and the writer's part (records
queued or outstanding) in the cycle before it. A write whose access cycle is
the first cycle of the writer's busy time is therefore taken. An accepted
write of either sets RING_HEAD and RING_TAIL to 0.

10.3 Template
-------------

The block keeps two 256-sample template buffers, one for staging and one
committed. A write of TPL_DATA stores a sample at TPL_INDEX of the staging
buffer and then increments TPL_INDEX (modulo 256). LOAD_TPL swaps the two
buffers, sets TPL_VALID, marks the stored template spectra stale and sets
TPL_INDEX to 0. The block then reads the new committed buffer once (256
cycles) to find TMAX and TSUM (section 9.1). STATUS.TPL_JOB is high during
this scan and while a template job reads the committed buffer, no template
job starts before the scan is over, and LOAD_TPL while STATUS.TPL_JOB is
high gets PSLVERR and changes nothing.

10.3.1 Template loading
~~~~~~~~~~~~~~~~~~~~~~~

The correlation of section 9 holds the main return at the echo's lag,
sidelobes at the lags where the code overlaps a shifted copy of itself, and
the mean term 16 G b W1 of section 9.2, which the threshold adds and the SNR
takes off. How an on-off keyed code of L chips, K of them ones, is loaded
decides the sidelobes and the mean term. The following table gives both for
photons that arrive on the ones chips, with the main return taken as 1.

========== ================================ ==========
Template   Sidelobes of a random code       W1
========== ================================ ==========
0 and 1    about 1/2 (K/2 ones overlap)     K
+A and -A  near 0                           A (2K - L)
========== ================================ ==========

Firmware should load an on-off keyed code as a zero-sum template: +A on the
ones chips and -A on the zeros chips, with a balanced code (K = L/2), so
that W1 and the mean term are exactly 0. A is at most 32,767, because
-32,768 has no positive counterpart. With a 0 and 1 template many sidelobe
maxima pass the threshold with nearly equal heights, and the four largest
maxima of section 9.2 are then chosen among them. Against a 0 and A
template of the same code the zero-sum template doubles W2, so the sigma
term is sqrt(2) times larger for the same main return.

Periodic templates and codes of a few long chips give a correlation of
lower precision than a random binary code (Transforms datasheet,
section 9).

10.4 Statistics
---------------

The statistics count events from reset. CLR_STAT copies every STAT_*
counter into its SNAP_* register and clears the counter in one cycle, so an
event is either in the snapshot or counted after the clear, never in both and
never lost. The copy takes the count including every event that the
counter has taken but not yet added, and it saturates like the counter.
Firmware reads and clears by writing CLR_STAT and then reading the SNAP_*
registers, and every transfer after the CLR_STAT returns the new
snapshots. The snapshots hold until the next CLR_STAT, and the STAT_*
registers keep reading the live count without side effects. A snapshot was
chosen over a clear on read because a read then never changes state (a
debug read or a retried transfer loses nothing) and because every counter
is taken on the same edge, so the snapshots form one consistent set. Over
any sequence of CLR_STAT commands the sum of the SNAP_* values read after
each of them, plus the live count, equals the events since reset, as long
as no counter saturates.

Edges are numbered as the ports see them. A port value is seen on edge n
when it is present at rising edge n of ``clk``. An APB access phase ends on
edge A when PSEL, PENABLE and PREADY are seen high on edge A, and a write
takes effect on that edge. A read whose access phase ends on edge R returns
the value a register holds after edge R - 2, because the read data is taken
in the setup phase. This holds for IRQ_STATUS, the STAT_* and SNAP_*
registers, CH_RATE, CH_OOG, RING_TAIL, RING_HEAD and the BUSY and TPL_JOB
bits of STATUS. STATUS.RUNNING and a RING_HEAD read right after a RING_BASE
or RING_SIZE write follow the rules of the Control datasheet.

The following table gives for each counter the event at the ports that it
counts, seen on edge E, and the offset d. An event counts after a CLR_STAT
whose access phase ends on edge A exactly when E >= A + d, and is in the
snapshot of that CLR_STAT otherwise. The counter itself changes on edge
E - d + 1, so a read of it ending on edge R shows the event when
E - d + 3 <= R. Where a counter has an interrupt cause, the cause is raised
in IRQ_STATUS on edge E - d (section 12.1).

============== ============================================================ ======
Counter        Counted event and its edge E                                 d
============== ============================================================ ======
STAT_DROP      ``tdc_valid`` of an event lost on a full FIFO (section 5.2)  -4
STAT_STALL     F - H, where F is the edge on which the first ``laser_fire``  0
               of the held frame is seen and H is the stall field of its
               frame record (below 65,535)
STAT_SAT       a histogram bin read at 4,095, not seen at the ports (below) --
STAT_FRAMES    the B handshake (``m_axi_bvalid`` and ``m_axi_bready``) of   -1
               the burst that holds a frame record
STAT_REC_DROP  a dropped record, not seen at the ports (below)              0
STAT_AXI_ERR   the B handshake of a response other than OKAY                -1
STAT_SHOT_TMO  ``laser_fire`` of the shot that times out                    -1024
============== ============================================================ ======

Several TDC events lost in one cycle on different channels count on the
same edge. A held frame that a STOP cancels before its first fire has still
counted in STAT_STALL, on an edge that is not seen at the ports. A dropped record is seen only through its counter and its cause.
Its edge E is the edge on which REC_DROP is raised (d = 0), and with
REC_DROP enabled and clear, ``irq`` is seen high from edge E + 2. Records
dropped in the same cycle raise and count on consecutive edges, one per
edge, starting with the first.

The saturated bins of a frame are counted while its histograms are read,
after the frame's close edge Z and before the AW handshake of its frame
record. A CLR_STAT whose access phase ends on edge Z or earlier leaves every
one of them to be counted after the clear, and one that ends on the edge of
that AW handshake or later puts every one of them in the snapshot. For a
CLR_STAT in between, the split is free, and the snapshot's share and the
count after the clear add up to the frame record's saturated field (below
65,535).

The close edge Z of a frame is the latest, over the frame's enabled
channels, of the edge on which the channel's last shot closes: the edge on
which its ``tdc_last`` for that shot is seen, or the gate end F + K of
section 5.3 if that is earlier, where F is the edge on which the shot's
``laser_fire`` is seen.

CH_RATE and CH_OOG are not counters of this kind. CLR_STAT leaves them
unchanged and they have no snapshot. Both halves of CH_RATE and CH_OOG of
every channel are replaced together on edge Z + 3 of each frame by the
counts of that frame, so a read ending on edge R returns the frame closed
on edge Z when Z + 5 <= R and the previous frame otherwise. The values of a
frame can therefore be read up to edge Z' + 4, where Z' is the close edge
of the next frame.

11 Interrupts
=============

``irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. A cause sets
its IRQ_STATUS bit, which stays set until firmware writes one to it.

The following table lists the causes.

===== ============ ==========================================================
Bit   Name         Raised when
===== ============ ==========================================================
0     FRAME_DONE   the frame record's write response returns
1     TDC_DROP     a TDC event is lost on a full FIFO
2     SHOT_TMO     a shot is closed by its timeout
3     NO_TPL       a CODED frame is prepared without a valid template
4     REC_DROP     a record is dropped
5     AXI_ERR      a write response is not OKAY
===== ============ ==========================================================

12 Concurrent Requests
======================

The following tables give the outcome wherever two requests meet on one
register or resource. Each outcome is stated against the edges at the ports
at which the two requests are seen.

12.1 Registers and statistics
-----------------------------

Edges and read timing are those of section 10.4. A is the edge on which the
access phase of the firmware's write ends. The following table gives the
requests that meet on a register.

======================================= =====================================
Requests                                Outcome
======================================= =====================================
W1C write of IRQ_STATUS (edge A) and a  the bit is set after edge A exactly
cause of the same bit raised on edge S  when S >= A, so a cause raised on
(table below)                           edge A stays set
CLR_STAT (edge A) and a counter event   the event counts after the clear
(edge E)                                exactly when E >= A + d (section
                                        10.4), and is in the snapshot
                                        otherwise
RING_TAIL write (edge A) and a          both take effect: RING_HEAD moves on
RING_HEAD update by a write response    edge B, RING_TAIL holds the written
(B handshake on edge B)                 value after edge A
RING_TAIL write (edge A) and the ring-  a ring-full check on edge A + 1 or
full check of a record                  later uses the written tail, one on
                                        an earlier edge the old tail
LOAD_TPL (edge A) and a running         refused with PSLVERR when
template job or scan                    STATUS.TPL_JOB is high after edge
                                        A - 1; nothing changes and the job
                                        reads the old committed buffer
LOAD_TPL (edge A) and a template job    the LOAD_TPL is taken and the job,
not yet started                         which waits for the scan, reads the
                                        new committed buffer; the spectra
                                        are stale again after it
======================================= =====================================

A W1C write with bits 31:6 zero and a CMD write of CLR_STAT alone are never
refused, and their rows have no window in which the order is free. When a
cause is raised on edge S and enabled, ``irq`` is seen high from edge
S + 2. After a W1C write on edge A that clears the last enabled pending
bit, ``irq`` is seen low from edge A + 2 unless a cause is raised on
edge A.

The following table gives the edge S on which each cause is raised. B is
the edge of the B handshake, V the edge on which ``tdc_valid`` of the lost
event is seen, F the edge on which ``laser_fire`` of the shot is seen, and P
the edge of the frame preparation. When STATUS.BUSY is low before a
preparation, the preparation sets it on edge P, so a STATUS read ending on
edge R shows BUSY high when P + 2 <= R.

============ ============================================================ =========
Cause        Event                                                        S
============ ============================================================ =========
FRAME_DONE   response to the burst that holds a frame record              B + 1
TDC_DROP     event lost on a full FIFO                                    V + 4
SHOT_TMO     shot closed by its timeout                                   F + 1024
NO_TPL       CODED frame prepared without a valid template                P + 1
REC_DROP     dropped record (section 10.4)                                E
AXI_ERR      response other than OKAY                                     B + 1
============ ============================================================ =========

The ring-full check of a record is made when the record is at the head of
the record FIFO, which is not seen at the ports. For a record that reaches
the head within a few cycles of a RING_TAIL write that frees a slot,
whether it is written or dropped is therefore free. It is never both, and a
dropped one is counted as in section 8. A STATUS read ending on edge R
returns TPL_JOB as it is after edge R - 2. An accepted LOAD_TPL on edge A
sets TPL_VALID and TPL_JOB (the scan) after edge A. A CODED frame prepared
on edge A + 1 or later sees the new TPL_VALID, one prepared on edge A + 2 or
later sees the spectra stale, and every template job that starts after
edge A reads the new committed buffer.

12.2 Frames and records
-----------------------

The following table gives the requests that meet on a frame or a record.
Edges are counted as in section 6.3. For frame n, F is the edge of its
first fire strobe, and X is the edge of the last fire strobe of the frame
fired before it or, for the first frame of a run, the later of that edge
and the edge of the RUN that started the run. A cancelled frame is not
counted as a frame here.

======================================= =====================================
Requests                                Outcome
======================================= =====================================
STOP seen on edge A and a frame         the frame runs if F <= A + 1, and
                                        every later frame of the run is
                                        cancelled (section 6.3)
RUN seen on edge R and the first frame  F >= R + 8, and F also keeps the
of the run                              shot period of section 6.3
Setting write seen on edge W and the    taken by frame n if W <= X, not
preparation of frame n, CFG_LOCK not    taken if W >= F - 6, and between
applied to frame n                      them the order is free
CFG_LOCK write seen on edge W and the   the new CFG_LOCK applies to frame n
preparation of frame n                  if W <= X, not if W >= F - 6, and
                                        between them the order is free
Two lanes' records in one cycle         both are queued, and their order is
                                        free
======================================= =====================================

A frame's snapshot is taken on one edge, so the settings of a frame are
either all as written before that edge or all as written after it. A
setting write or a CFG_LOCK write therefore never splits a frame, and under
CFG_LOCK the settings of a frame all come from the same earlier snapshot.
