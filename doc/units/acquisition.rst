======================================
Acquisition Units: mdt_tdc and mdt_seq
======================================

1 Design
========

``mdt_seq`` fires the laser and groups shots into frames. ``mdt_tdc``
takes the TDC events of every enabled channel while a shot is open, maps
each timestamp to a histogram bin and queues it as ``{tag, bin}`` in a
16-entry FIFO per channel, which ``mdt_hst`` empties. Both units run on
``clk`` with the synchronized active-low reset. Their ports are those of
the Microarchitecture document, section 4.

``mdt_tdc`` is one shared control block and 16 instances of
``mdt_tdc_chan``. The shared block holds the shot settings, the gate-end
countdown, the frame-close logic and the frame drop total. Each channel
holds its shot state, a three-stage bin pipeline, its frame counters,
early-shot and accepted counts per buffer, and its ``mdt_fifo``.

2 mdt_tdc
=========

2.1 Shot gating
---------------

A fire (``seq_fire`` with ``seq_acq``) opens a shot on every channel
enabled in ``sch_acq_snap`` at that cycle and closes whatever remained of
the previous one. With the fire in cycle F, an event presented in cycle
F + j belongs to the new shot for j >= 1. Events in cycle F still belong to
the previous shot.

An event is taken when all of the following hold in its cycle:

* the channel's shot is open (after the fire, not past the gate end, no
  last-of-shot in an earlier cycle of the shot),
* the channel owes no last-of-shot (``seq_owed[c]`` low, section 3.3),
* ``seq_acq`` is high and ``hst_sweep_busy`` is low,
* in FIRST_PHOTON mode, no earlier event of the shot was taken.

A last-of-shot closes the channel's shot after its own cycle, so an event
carried with the last-of-shot is still taken. A last-of-shot in a cycle with
``seq_owed[c]`` high is the late one of a timed-out shot. It closes nothing,
and the event that comes with it is discarded like every other event of the
channel while ``seq_owed[c]`` is high. An event on a disabled channel,
outside a frame, during the sweep, after its shot closed or while a
last-of-shot is owed is discarded without a count.

2.2 Gate end
------------

The shot closes at the gate end, K = CFG_TDC_LAT + ceil((8 dither +
CFG_GATE + N x CFG_BINW) / 100) cycles after the fire, or at its
last-of-shot if that is earlier. Cycle F + K is the last cycle in which an
event is taken. K is not divided out. At the fire, the two partial sums
CFG_GATE + 8 dither and N x CFG_BINW + 100 CFG_TDC_LAT - 100 are
registered. In the next cycle their sum loads a 17-bit remainder, which
falls by 100 every cycle, and the gate stays open while the remainder is
positive. Cycles F + 1 to F + 3 are always open because N x CFG_BINW is at
least 256. One countdown serves all channels, since dither and settings are
common to a shot.

2.3 Bin pipeline
----------------

The following table gives the channel pipeline. An event presented in
cycle t is written to the FIFO at the end of cycle t + 3 and is at the FIFO
head in cycle t + 4.

======= ====================================================================
Stage   Work
======= ====================================================================
s0      take decision from the port, shot state and FIRST_PHOTON flag
s1      registered timestamp, buffer tag and mode, diff = ts - CFG_GATE
s2      early = borrow of diff; bin = diff >> CFG_BINW code; out of gate
        when a bit at or above log2(N) is set
s3      FIFO write, or drop when the FIFO is full; counters
======= ====================================================================

Gate, width and size are kept per buffer tag and loaded at every fire of a
frame. An event still in the pipeline when the next frame fires therefore
keeps its own frame's settings.

2.4 Outcomes of a taken event
-----------------------------

The following table gives what happens to a taken event.

============================== ===================================================
Case                           Result
============================== ===================================================
timestamp < CFG_GATE           discarded; in FIRST_PHOTON an early shot of the
                               channel and buffer (``tdc_early``, 12-bit saturating)
bin >= N                       discarded, out-of-gate count
kept, FIFO not full            written as {tag, bin}, accepted count
kept, FIFO full                lost, ``tdc_drop[c]`` pulse in cycle t + 4,
                               dropped count
============================== ===================================================

The FIFO full state is the one at the start of the write cycle. A pop in
the same cycle does not make room for the write, because ``mdt_fifo``
refuses a push while full.

2.5 Frame close
---------------

The fire of the frame's last shot (``seq_last_shot`` high at the fire)
arms the frame with the enabled channels. The frame closes in the cycle C in
which the last armed channel closes its last shot, by a last-of-shot that
is not owed, gate end or a new fire. ``tdc_frame_closed`` pulses in cycle
C + 6. By then every event of the frame is in its FIFO or counted as
dropped. A late foreign
photon and its last-of-shot at the end of the 16-bit TDC range therefore do
not delay the close beyond the gate end.

2.6 Counters
------------

Each channel counts accepted, dropped and out-of-gate events of the current
frame, 16 bits saturating. The counts, including the events written in cycle
C + 3, are copied to ``tdc_rate`` at the end of cycle C + 3 (visible from
C + 4) and cleared in the same edge, so the first events of a following
frame are never mixed in. ``tdc_rate`` holds its value until the next frame
closes. ``tdc_frame_drops`` is the 16-bit saturated sum of the latched
dropped counts and is valid with ``tdc_frame_closed``. This equals the
saturated frame total, because a single saturated channel already puts the
sum at the limit.

Each channel also keeps two counts per buffer for the lanes, both cleared
by the fire with ``seq_frame_start`` on buffer b and counted by the tag of
each event, so that events of the previous frame still in the pipeline go
to their own buffer. They are stable from C + 4 until the next frame on b
starts. The following table gives them.

================= ======= ===================================================
Output            Width   Counts, saturating
================= ======= ===================================================
``tdc_early``     12      early shots (FIRST_PHOTON, timestamp < CFG_GATE on
                          the first event of a shot)
``tdc_accepted``  23      events written to the FIFO, the accepted count A
                          of the Interface Specification, section 5.2
================= ======= ===================================================

Buffer b, channel c is at bits ``[(b*NC + c)*W +: W]`` of either bus.
``tdc_accepted`` counts exactly the events that enter the FIFO. Dropped,
out-of-gate, early and FIRST_PHOTON-discarded events are not counted, and
it saturates at 2^23 - 1, while CH_RATE keeps its own 16-bit count.

3 mdt_seq
=========

3.1 Fire rules
--------------

Every output of ``mdt_seq`` is registered. A fire is decided in one cycle
and seen (``laser_fire``, ``seq_fire``) in the next. A fire of the current
frame is decided when all of the following hold:

* fewer than CFG_SHOTS shots of the frame have been fired,
* at least CFG_PERIOD cycles will lie between the previous fire and this one,
* every enabled channel has given last-of-shot for the previous shot in an
  earlier cycle, or that shot timed out.

The first shot of a frame needs ``sch_seq_pending`` and ``sch_seq_admit``,
the previous frame done (``seq_acq`` low), the same last-of-shot rule and
the period of the new frame's snapshot counted from the previous fire. A
``reg_run`` in the cycle delays the decision by one cycle so that the first
fire after RUN uses the new seed. The cycle counter since the last fire
starts saturated after reset, so the first fire after reset is immediate.
It is not cleared by RUN, so the period also holds across STOP and RUN.
With the previous fire in cycle L and a RUN in cycle R, and the new frame
pending and admitted from cycle R, the first fire of the new frame comes in
cycle max(L + CFG_PERIOD, R + 2).

The frame's CFG_SHOTS, CFG_PERIOD, CFG_CH_EN and DITHER are copied from
``sch_acq_snap`` at the first fire. ``seq_acq`` and ``seq_buf`` rise with
that fire, ``seq_last_shot`` is high from the fire of the last shot, and
``seq_shots_done`` pulses, with ``seq_acq`` and ``seq_last_shot`` falling,
once the last shot is clear. A last-of-shot in cycle X allows the next fire
in cycle X + 2.

3.2 Dither and shot ID
----------------------

The 16-bit Fibonacci LFSR (x^16 + x^14 + x^13 + x^11 + 1) is loaded from
``reg_seed`` by ``reg_run`` while ``seq_acq`` is low, and holds
``MDT_RST_SEED`` after reset. ``mdt_reg`` gives no ``reg_run`` for a RUN
while ``sch_running`` is high (Interface Specification, section 6.3), so
the LFSR is never reloaded between frames of a running acquisition. Every
fire uses dither = lfsr[7:0] when DITHER is set, else 0, and advances the
LFSR once whether DITHER is set or not.
The shot ID is 0 for the first fire after reset and rises by one per fire.
Dither and shot ID are valid with the fire and held until the next one.

3.3 Shot timeout
----------------

A last-of-shot of an enabled channel counts if it arrives by cycle P + 1023
for a fire in cycle P. Otherwise ``seq_shot_timeout`` pulses in cycle
P + 1024 and the shot is clear from that cycle, so the next fire can come in
cycle P + 1025.

Every channel still waiting at the timeout owes its last-of-shot, and
``seq_owed[c]`` is high from cycle P + 1024. The next last-of-shot of the
channel pays the debt. It counts for no shot, and ``seq_owed[c]`` falls in
the following cycle. A channel that paid a debt during a shot and still
times out on that shot owes nothing new, because the last-of-shot it paid
with was most likely its own. A TDC that loses one last-of-shot
therefore costs its channel two timed-out shots, and the channel is back in
step from the third. The owed state is kept across frames, STOP and RUN and
is cleared only by reset.

3.4 Admission hold
------------------

A first shot that is due by every rule except ``sch_seq_admit`` is held.
Each held cycle adds one to a 16-bit saturating count, and the first held
cycle of a frame gives one ``seq_stall`` pulse. At the first fire the count
moves to ``seq_stall_cycles``, which holds it until the next frame starts,
and restarts from zero. A frame waiting for the period or for last-of-shot
is not held. In any cycle in which no first shot is decided, none is held
and ``sch_seq_pending`` is low, the count and the held flag are cleared.
This is how a held frame that STOP cancels leaves ``mdt_seq``, and the next
frame's held cycles and ``seq_stall`` pulse then count from its own hold.

4 Interface with mdt_sch
========================

``seq_owed`` of ``mdt_seq`` drives the port of the same name of ``mdt_tdc``,
so both units take exactly the same last-of-shot as the owed one.

``mdt_seq`` reads the pending frame's settings from ``sch_acq_snap`` while
``seq_acq`` is low, and ``mdt_tdc`` reads the acquiring frame's settings at
every fire. ``sch_acq_snap`` must therefore show the pending frame's
snapshot while a frame is pending and no frame is acquiring, and the
acquiring frame's snapshot in every cycle with ``seq_fire``. ``mdt_tdc``
needs no snapshot after the last fire of a frame.

5 Measured figures
==================

The following table gives the figures measured by the unit benches. The
cycle models of section 6 compare these outputs in every cycle, so the
named case fails when a figure changes. Every case of both benches passed
with seed 1 on commit 955dc2c, whose RTL is the release RTL of commit
cac5787. The requirement for the event rate is one event per 4 cycles per
channel with bursts of 4.

================================================ ============= ========================
Figure                                           Value         Make target
================================================ ============= ========================
event rate into the FIFO, every channel          1 per cycle   ``make test-tdc``
                                                               (tdc.burst)
required pattern with a pop every other cycle    no loss       ``make test-tdc``
                                                               (tdc.burst)
event port to FIFO head                          4 cycles      ``make test-tdc``
closing cycle to ``tdc_frame_closed``            6 cycles      ``make test-tdc``
                                                               (tdc.gate_close)
last-of-shot to the next fire                    2 cycles      ``make test-seq``
                                                               (seq.wait_last)
fire to ``seq_shot_timeout``                     1,024 cycles  ``make test-seq``
                                                               (seq.timeout)
================================================ ============= ========================

The 80 MHz target is checked for the whole block before placement by
``make sta`` (Synthesis and Timing document, section 3). ``mdt_seq`` meets
it after layout (Layout document, section 6). The layout runs of
``mdt_tdc`` were ended in detailed routing and have no figures (known issue
K6). The deepest paths by construction are the 17-bit remainder add and
the per-channel 16-bit counters.

6 Verification
==============

Each bench has a cycle model written from the rules above. Every cycle the
``mdt_tdc`` model compares FIFO valid and head, drop pulses, ``tdc_rate``
and ``tdc_accepted`` of both buffers, and at each close
``tdc_frame_closed``, ``tdc_frame_drops`` and ``tdc_early``. The
``mdt_seq`` model compares every output every cycle. The bound checkers
``mdt_tdc_chk`` and ``mdt_seq_chk`` run in every case.

The following table lists the cases.

==================== ==========================================================
Case                 Stimulus
==================== ==========================================================
tdc.gating           disabled channels, events outside frames, during the
                     sweep and after last-of-shot
tdc.first_photon     FIRST_PHOTON with pre-gate first events on both buffers
tdc.multi_event      every CFG_BINS and CFG_BINW, bins 0 and N-1, one LSB
                     outside the gate on both sides, the end of the TDC range
tdc.fifo_full        dense events against a pop side that stalls
tdc.burst            one event per cycle on every channel, and bursts of 4 at
                     one per 4 cycles with a pop every other cycle
tdc.gate_close       foreign photon at 65,535 with last-of-shot on the last
                     shot at 512 and 2,048 bins, spans around a multiple of
                     100 LSBs, last-of-shot before the gate end
tdc.rate_latch       six frames with drops and out-of-gate events
tdc.reset            reset in mid-frame, fire and events in the first cycle
                     after reset
tdc.random           random settings, gaps, pop stalls and forced closes
tdc.accepted         accepted counts of three channels preset to 2^23 - 31,
                     2^23 - 1 and 2^23 - 251 through the hierarchy in a quiet
                     part of a frame, then 40 events per shot: saturation,
                     the other buffer untouched, clear at the next frame
tdc.late_last        one-shot frames; channel 5 or every channel owes the
                     last-of-shot of the first frame, which comes 1 or 500
                     cycles after the next fire or never; FIRST_PHOTON and
                     MULTI_EVENT; accepted counts and CH_RATE per frame: the
                     events before and with the owed last-of-shot are
                     discarded, later ones counted, the third frame normal
seq.period           spacing at CFG_PERIOD 37 and 1,000
seq.shots            CFG_SHOTS 1, 2, 7 and 3 on alternating buffers
seq.lfsr             300 dithered fires against a reference LFSR, its period
                     of 65,535, reseed by RUN
seq.nodither         zero dither without DITHER, LFSR still advancing
seq.wait_last        last-of-shot after the period, random last-of-shot
seq.timeout          missing last-of-shot, disabled channel, last-of-shot at
                     1,023 and 1,024 cycles
seq.admit            admission hold, stall pulse and held cycles, hold inside
                     the period, saturation of the held-cycle count
seq.reset            reset in mid-frame, RUN and fire in the first cycle after
                     reset
seq.random           random settings, admission and missing last-of-shot
seq.run_period       RUN 1, CFG_PERIOD - 1, CFG_PERIOD and 2 CFG_PERIOD
                     cycles after the last fire, first fire exactly in cycle
                     max(L + CFG_PERIOD, R + 2)
seq.late_last        last-of-shot of one channel or of all channels 1 or 500
                     cycles after the next fire, or never: spacing of the next
                     two shots, timeouts (1, 1, 2) and ``seq_owed``
==================== ==========================================================

The accepted counts are compared in every case, so drops (tdc.fifo_full,
tdc.rate_latch), out-of-gate events (tdc.multi_event, tdc.rate_latch) and
FIRST_PHOTON discards (tdc.first_photon) are covered. Counting to 2^23 - 1
would take millions of cycles, so tdc.accepted presets the counters with a
hierarchical force and turns the assertions off for the three cycles of
the force.

The checkers assert that every accepted count steps only by a FIFO write of
its own tag or by its clear, that no kept event is lost at a full FIFO
without a drop pulse, that no write happens while full, that every written
event carries the tag of a frame that has started and not yet closed, that
fires keep CFG_PERIOD and never come while a last-of-shot is outstanding,
that a timeout comes exactly 1,024 cycles after its fire, that ``seq_owed``
follows the owed-last-of-shot rule of section 3.3 (``a_owed``), and that no
event offered while ``seq_owed[c]`` is high reaches the FIFO
(``a_owed_discard``).

The ``mdt_seq`` responder of the bench gives each channel's last-of-shot in
shot order, as a TDC does, so a late one delays the following ones. With
the owed rule in place, seq.timeout expects one further timeout at the start
of its second frame, from the debt that the first frame leaves.

7 Limitations
=============

* The TDC port carries no shot ID, so the owed-last-of-shot rule relies on
  the TDC giving exactly one last-of-shot per shot. A TDC that gives two for
  one shot closes the following shot early, and one that loses one costs two
  shots (section 3.3).
* A last-of-shot in the cycle of a fire that is not owed counts for the new
  shot in ``mdt_seq`` but leaves the new shot open in ``mdt_tdc`` until its
  gate end. The TDC contract excludes such a last-of-shot.
* CFG_TDC_LAT is limited to 184 by the register file, which keeps the gate
  end inside the shot timeout. ``mdt_tdc`` itself takes any 8-bit value
  (the bench uses 255). Above 184 the gate end could lie past the timeout,
  events after ``seq_acq`` falls would be discarded and a new fire would
  close any shot still open.
