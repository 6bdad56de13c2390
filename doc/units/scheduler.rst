==========================================
Scheduler Unit: mdt_sch
==========================================

1 Design
========

``mdt_sch`` owns the two buffer indices of the histogram memory, takes a
settings snapshot for every frame, decides when a prepared frame may fire
its first shot, and feeds both correlation lanes with channel, template and
flush jobs. When every channel of a frame has left the lanes it hands the
frame record to ``mdt_wr`` and frees the buffer. Its ports are those of the
Microarchitecture document, section 4.4. It runs on ``clk`` with the
synchronized active-low reset, and every control register is reset.

The unit is split into ``mdt_sch`` (buffer states, preparation, admission,
job queue, template reader, frame completion) and one ``mdt_sch_feed`` per
lane, which turns the queued jobs of its lane into histogram readouts and
lane samples. The admission product uses one ``mdt_mul2``.

The channels are dealt to the lanes by rank, so ``NUM_LANES`` must be a
power of two from 2 up, and ``NUM_CHANNELS`` must be 1 to 16, the range
of the channel field. Any other value stops elaboration on a missing
module.

2 Buffer ownership
==================

Each buffer index has one state, shown on ``sch_buf_state`` and in STATUS.
A state is left only for the next one in the table, which the bound
checker and the formal proof check.

======= ===================================== ==========================================
State   Owner                                 Left when
======= ===================================== ==========================================
FREE    nobody, all bins zero                 ``seq_frame_start`` for the pending frame
ACQ     ``mdt_tdc`` and the increment engines ``tdc_frame_closed``
DRAIN   increment engines                     ``hst_drained`` of that tag is high
READY   ``mdt_sch``                           next cycle, the frame's jobs are queued
PROC    the lanes                             the frame record is handed to ``mdt_wr``
======= ===================================== ==========================================

A frame leaves PROC when, for its buffer, both lanes have produced the last
record (``pk_rec_last``) of every channel dealt to them, every readout of
the frame has reported ``hst_rd_done``, and ``seq_shots_done`` has been seen
for the frame. Its frame record is valid in the first cycle the buffer
reads FREE. Frames complete in the order they were prepared.

3 Frame preparation
===================

A frame is prepared in a cycle in which all of the following hold: the unit
is running, the reset sweep is over, no prepared frame is waiting, the next
buffer (buffers alternate 0, 1, 0, ...) is FREE, and the other buffer is
FREE or PROC. The other buffer is READY for one cycle only, so waiting for
PROC is the same as waiting for READY, and it guarantees that the previous
frame's jobs are already queued ahead of a new template job.

At preparation the snapshot slot of the buffer is written with the live
settings ``reg_cfg``, or, while ``reg_cfg_lock`` is set and a snapshot
exists, with the settings of the previous snapshot. The slot also holds
NOTPL (a CODED frame prepared while ``reg_tpl_valid`` is low) and FRAME, a
16-bit number that is 0 for the first frame after reset and counts every
preparation. ``sch_acq_snap`` is the slot of the last prepared frame, so it
changes only at a preparation. A CODED frame prepared without a valid
template raises ``sch_no_template`` for one cycle and gets no template job.

The preparation pipeline takes five cycles from the decision to the first
admission result. The following table gives what each cycle does, with the
decision in cycle 0.

====== ===================================================================
Cycle  Action
====== ===================================================================
0      decision, snapshot slot written, template decision
1      template job queued, lane channel masks computed
2      channel counts per lane and lane amounts
3      admission limit from ``mdt_mul2``
4      limit registered
5      first admission result, ``sch_seq_pending`` and ``sch_seq_admit``
====== ===================================================================

``sch_seq_pending`` rises only with the first admission result, so a frame
is never counted as held by ``mdt_seq`` while the pipeline runs.

``reg_stop`` cancels the prepared frame unless ``seq_frame_start`` is high
in the same cycle. No frame is prepared in a cycle with ``reg_stop``, and
``sch_seq_pending`` and ``sch_seq_admit`` are forced low in it, so the
first fire of the frame cannot be decided in that cycle either. A cancel
undoes the preparation: the buffer pointers, the frame number and the
"snapshot exists" flag return to their values before it, the pipeline
cycles 2 to 5 still to come are dropped, and the buffer never leaves FREE.
The next frame is therefore prepared in the same buffer with the same
number, and under ``reg_cfg_lock`` it takes the last fired frame's
snapshot. The cancelled frame's slot keeps its contents until then.

4 Template jobs
===============

The stored spectrum is described by the size code, AUTO and the forward
mask (CFG_SCALE_FWD bits 10:0) of the last attached template job, and by a
stale bit. The stale bit is set by reset, by ``reg_tpl_load`` and by a
cancel that drops the frame's unstarted job, and it is cleared when a job
is attached. A load in the cycle of an attach leaves it set. The following table gives the attach rule at preparation, in order.

============================================ =================================
Frame at preparation                         Outcome
============================================ =================================
PULSE                                        no job
CODED, ``reg_tpl_valid`` low                 NOTPL, ``sch_no_template``, no job
CODED, valid, stale                          job
CODED, valid, size code differs              job
CODED, valid, AUTO differs                   job
CODED, valid, AUTO clear, mask differs       job (all 11 bits are compared)
CODED, valid, none of the above              no job
============================================ =================================

With AUTO set in both the snapshot and the stored spectrum the mask is not
compared, because every job is then scaled from its own bounds.

A job is queued to both lanes at once and does not wait for admission. It
starts when both feeders have reached it and ``reg_tpl_scan`` is low, and
the two lanes receive the same sample in the same cycle. The scan of the
register block reads the committed template after LOAD_TPL to form TMAX and
TSUM, and holding the job until it ends keeps the template read port to one
reader. The job still counts N in the backlog while it waits.

The reader issues ``sch_tpl_rd_en`` with addresses 0 to 255 on consecutive
cycles, takes ``reg_tpl_rd_data`` two cycles later, and pads with zeros up
to N samples. ``sch_tpl_job`` is high for 258 cycles, from the cycle after
the start until the cycle in which the word of address 255 arrives, so
LOAD_TPL cannot change the committed buffer during the read. The first
template sample reaches the lane four cycles after the start and the last
N + 3 cycles after it.

A cancel finds the frame's template job in one of three states, and the
following table gives what is done with it. Template jobs start in queue
order, and the frame's own job is always the newest entry, so it has not
started while a count of queued, unstarted jobs is above the one starting
in the cancel cycle.

======================== ===================================================
Job at the cancel        Action
======================== ===================================================
not yet queued           not queued, stale bit set
queued, not started      queue write pointer and both backlogs stepped back
                         by the entry, stale bit set
started, or starting in  fed to the end, then an empty frame entry of the
the cancel cycle         cancelled buffer is queued with both channel masks
                         cleared, so each lane flushes 2(N - 1) + 16 samples
                         behind it. No frame is prepared until the queue is
                         empty and both feeders are idle.
======================== ===================================================

The hold after a kept job stops the next preparation from writing the slot
that the job and its flush still read through ``sch_snap``.

5 Admission and backlog
=======================

Each lane has a backlog counter of feed samples queued and not yet sent.
A job adds its length when it is queued, and every lane sample subtracts
one. The following table gives the amounts, with N the frame's size and n
the channels dealt to the lane.

=================== ===========================================
Job                 Amount per lane
=================== ===========================================
frame, n > 0        n N + 2(N - 1) + 16 = (n + 2) N + 14
frame, n = 0, with  2(N - 1) + 16 = 2 N + 14 (the flush of the
template job        template job)
frame, n = 0        0 (no channel, no flush)
template            N, on both lanes
flush behind a      2 N + 14, on both lanes
cancelled frame's
kept template job
=================== ===========================================

The amounts are formed without an adder, since (n + 2) N has its low eight
bits clear. The counters are 17 bits wide, enough for two frames and two
template jobs at 2,048 bins (45,084).

``sch_seq_admit`` is high while the pending frame's buffer is FREE and the
larger of the two backlogs is at most (CFG_SHOTS - 1) x CFG_PERIOD of the
pending snapshot. The product is formed once per preparation. The
comparison uses the backlog registered two cycles earlier, which can only
be larger than the present one because nothing is queued while a frame is
pending, so admission is never early.

6 Job feeding
=============

The job queue holds four entries (frame or template, buffer), which covers
the most that can be outstanding: two frames and one template job ahead of
each. Each lane has its own read pointer, and an entry is consumed by each
lane separately.

A frame entry gives a feeder its channel mask. Enabled channels are dealt
in ascending order to lane 0, lane 1, lane 0 and so on, so lane 0 holds the
odd channel of an odd count. The following table gives the feeder states.

======= =================================================================
State   Action
======= =================================================================
IDLE    takes the head entry, skips a frame with no channel for the lane
        unless a template job came before it, flushes that template
        job instead, waits for the other lane at a template entry
START   issues the readout of the lowest channel of the mask
DATA    relays ``hst_rd_count`` zero-extended to 16 bits, one register
        late, and issues the next readout in the cycle of ``hst_rd_last``
FLUSH   sends 2(N - 1) + 16 zero samples right behind the last data sample
TPL     relays the template reader's samples
======= =================================================================

The side-band follows the Microarchitecture document, section 3: first and
last per job, the channel for data jobs, the job type, the buffer as the
snapshot bit, and asat zero. ``sch_lane_early`` takes ``tdc_early`` of the
buffer and channel with the first sample of a data job and holds it until
the next one.

``sch_lane_info`` is loaded with the first sample of every job and held
until the next first sample. The following table gives its contents.

========= ==================================================================
Job       ``sch_lane_info``
========= ==================================================================
data      ``tdc_accepted`` of the buffer and channel (the accepted count A)
          in bits 22:0, zero above
template  ``reg_tpl_tmax`` in bits 15:0 and ``reg_tpl_tsum`` in bits 39:16
flush     zero
========= ==================================================================

The data job's count is selected with the readout start, like the early
count, and ``mdt_tdc`` holds it from the frame's close until the next frame
on the buffer starts, which cannot happen while the buffer is in PROC.

Between two channel jobs the lane sees no sample while the next readout
starts, at most four cycles by the readout's specification. Inside a job
and between the last data sample and the flush there is no gap.

Saturated bins are counted per buffer from ``hst_sat_inc`` of each lane,
attributed to the buffer of that lane's last readout start.

7 Frame record
==============

The record follows the block's frame record layout. The following table
gives the fields that ``mdt_sch`` fills. The record count and the REC_DROP
flag are left zero for ``mdt_wr``.

============== =========== =================================================
Field          Bits        Source
============== =========== =================================================
type           3:0         15
CODED          8           mode bit 0 of the snapshot
FIRST_PHOTON   9           mode bit 1 of the snapshot
NOTPL          10          NOTPL of the snapshot
SHOT_TMO       11          ``seq_shot_timeout`` between the frame's start
                           and its ``seq_shots_done``
buffer         13          buffer index
frame number   47:32       FRAME of the snapshot
TDC drops      79:64       ``tdc_frame_drops`` at ``tdc_frame_closed``
stall cycles   95:80       ``seq_stall_cycles``, one cycle after the start
saturated bins 111:96      ``hst_sat_inc`` during the readouts, saturating
============== =========== =================================================

8 Run control
=============

The following table gives the response to the commands.

=============================== =============================================
Event                           Outcome
=============================== =============================================
RUN while stopped, no sweep     running from the next cycle
RUN during the reset sweep      remembered, running when the sweep ends
RUN while running               nothing
STOP                            not running, a remembered RUN is dropped,
                                no new preparation, an acquiring frame
                                completes with its record, a prepared frame
                                is cancelled (section 3)
=============================== =============================================

``sch_busy`` is high while a buffer is not FREE, a frame is prepared, a job
is queued or being fed, the template reader runs, or a frame record is
being handed over.

9 Verification
==============

The unit testbench (``make test-sch``) drives ``mdt_sch`` with behavioural
stand-ins for ``mdt_seq``, ``mdt_tdc``, the readout of ``mdt_hst``, the
template buffers of ``mdt_reg`` and the lanes' ``mdt_pk``. The lane stand-in
releases a channel's records only after 2(N - 1) + 16 further samples, so a
short flush hangs the test. A reference model written from the
specification predicts every snapshot, every lane sample with its
side-band, the buffer state in every cycle, admission against the modelled
backlog, and every frame record. The following table lists the cases.

=============== ==============================================================
Case            Content
=============== ==============================================================
pingpong        12 frames, buffer states checked, every state visited
lock            CFG_LOCK over a mode, 16 FIR taps, size and bin width change
                crossing frame boundaries, every frame all-old or all-new
tpl_rules       one frame per step through the attach rules, including AUTO
                set and cleared, the mask changed with AUTO clear (job) and
                with AUTO set (no job), N changed under AUTO, and peak
                settings that do not matter
tpl_scan        template jobs held behind the scan after LOAD_TPL for
                random, all -32,768 and all-zero templates, loads refused
                during a job and during the scan
short_coded     CODED frames with CFG_SHOTS 10 and 1 and a template job each
backlog         acquisition much shorter than processing
stop_mid        STOP during acquisition and during processing
run_sweep       RUN during the sweep, STOP cancelling it
flush_order     all four sizes, random channel masks
odd_channels    one, three and five channels, lane 1 empty
tpl_one_channel CODED frames with one channel and a template job, the
                flush of lane 1 behind it, one-channel frames at new N
reset_mid       resets during a template read, an acquisition and a lane feed
random          random settings (AUTO and CFG_PK_MIN included), loads,
                locks, STOP and RUN, shot timeouts
slow_ends       late ``seq_shots_done`` and late ``hst_rd_done``
=============== ==============================================================

The model sees a preparation as a step of ``sch_seq_buf``, because a frame
prepared again after a cancel can write the same slot contents. At a STOP
it cancels the pending frame and one cycle later keeps or withdraws its
template job by the order of template starts, and every case prints the
frames it cancelled. Seeds 1 to 7 of ``random`` cancelled 0 to 5 frames
and withdrew one template job (seed 4). No unit case keeps a started
template job of a cancelled frame, so that path is checked only by the
bound assertions.

The model checks ``sch_lane_info`` with the first sample of every job. Its
accepted counts are random 23-bit values, zero and 2^23 - 1 written at
each frame close, and its register stand-in raises ``reg_tpl_scan`` for 259
cycles from each load, with TMAX and TSUM random until the scan ends. It
returns read data only in the second cycle after a request and random
values otherwise, and the bench checks the read addresses, the 258 cycles of
``sch_tpl_job`` and the cycle of every template sample.

The bound checker ``mdt_sch_chk`` asserts the state order, one frame
acquiring at a time, starts only on a FREE and admitted buffer, readouts
only of a PROC buffer, unchanged snapshot slots while owned or pending,
joint template samples on every lane, no template job started during the
scan, template read data taken exactly in the second cycle after its
request, the job information of flush, template and data jobs, a job of
the template's frame after every template job on a lane, no backlog
underflow, queue bound, and the frame record after all channel records of
its frame. It takes NUM_LANES, the snapshot width and the job information
width as parameters. It elaborates with three and four lanes (Verilator
lint), but it has been simulated with two lanes only.

The formal harness in ``dv/formal/sch`` proves buffer ownership at 2
channels and 2 lanes with free inputs, under the sequencer's rule that a
frame starts only when pending and admitted: defined states, the state
order, at most one buffer in ACQ or DRAIN, start and admission only on a
FREE buffer, and unchanged slots while owned. Task ``prove`` uses abc pdr
and is unbounded. Task ``bmc`` runs to depth 40, and task ``cover``
reaches both buffers returning to FREE and an overlap of PROC and ACQ.
With the read data free, it also proves that each lane template sample is
the word requested three cycles earlier or zero, and that no template job
starts after a cycle with ``reg_tpl_scan`` high. Cover reaches a template
sample with non-zero data. That reads occur only during ``sch_tpl_job`` is
checked in simulation only, because the unbounded proof of it did not
finish in ten minutes.
The readout-only-of-PROC property depends on ``hst_rd_done`` and the
lanes, so it is checked in simulation only.
