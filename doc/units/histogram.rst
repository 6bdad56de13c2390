=======================
Histogram Unit: mdt_hst
=======================

1 Design
========

``mdt_hst`` holds the ping-pong histograms of every channel and serves three
clients: an increment engine per channel (``mdt_hst_eng``), a readout per
lane (``mdt_hst_rd``) and the reset sweep. Its ports are those of the
Microarchitecture document, section 4.2.

Each channel owns two banks, one per buffer tag, each an ``mdt_ram_sp`` of
MAX_BINS/2 words of 24 bits. Word w holds bin 2w in bits 11:0 and bin 2w+1
in bits 23:12. The shipped build has 32 banks of 1,024 x 24, which map to
IHP SG13G2 single-port macros. Counts are 12 bit and saturate at 4,095.

The following table lists the parameters.

============== ========= ====================================================
Parameter      Shipped   Meaning
============== ========= ====================================================
NUM_CHANNELS   16        channels, two banks each
NUM_LANES      2         readout units
MAX_BINS       2,048     bins per bank, a power of two, at least 4
TABLE_DEPTH    4         pending-increment entries per engine
============== ========= ====================================================

The unit is parameterized in channels and bins so that the increment merge
can be proved at 2 channels and 4 bins (section 6.3).

2 Bank Port Selection
=====================

A bank has one port and one access a cycle. The sweep has priority, then a
readout lane whose channel and buffer name the bank, then the channel's
engine when its access carries the bank's tag. Buffer ownership keeps a lane
and the engine on different banks, so in normal operation the priority
decides nothing, and the bound checker fails any cycle in which both want
one bank.

The engine receives the read data of both of its banks and selects by the
tag of its read. A lane selects its read data from all banks by its
registered channel and buffer. Both selections are registered before any
arithmetic.

3 Increment Engine
==================

3.1 Pipeline
------------

The engine takes one event a cycle from its channel FIFO (first word falls
through, ``hst_tdc_pop`` takes the head). The following table gives the
stages for an event popped in cycle p whose word is read in cycle r.

======= ======= ==============================================================
Stage   Cycle   Action
======= ======= ==============================================================
pop     p       pop when the head is valid, the sweep is over and the table
                has room (section 3.3), head registered
s1      p + 1   merge into the open entry of the same tag and word, or
                allocate the next entry with an increment of one
read    r       the oldest unread entry reads its word from the bank of its
                tag, only on even cycles, r >= p + 2
s2      r + 1   read data selected by tag and registered
add     r + 2   both bins plus their increments, saturated at 4,095, entry
                freed
write   r + 3   word written back
======= ======= ==============================================================

A phase bit toggles every cycle from reset. Reads go only on even cycles and
their writes three cycles later on odd cycles, so the port never sees a read
and a write together and the engine retires one word every two cycles while
entries wait. The tag of the event selects the bank.

3.2 Pending-Increment Table
---------------------------

The table is a circular queue of TABLE_DEPTH entries in allocation order.
An entry holds its tag, word, and a low and a high increment of four bits.
Entries are read and freed in the same order, so no search is needed to
find the next read.

An entry is open from allocation until its add stage, and every hit on its
tag and word merges into it. At most one open entry exists per word. In the
add cycle the entry's increments are sampled, so it no longer matches, and a
hit on the same word in that cycle allocates a new entry. That entry is
read on the next even cycle at the earliest, which is after the old write.
No read can return a stale word, so the pipeline needs no interlock and no
forwarding path.

An entry with k unread entries ahead of it is read within 2k + 1 cycles and
sampled two cycles later. It therefore collects at most 2 x TABLE_DEPTH + 2
hits (10 in the shipped build), which sets the increment width of four bits.

3.3 Pop Condition
-----------------

A pop requires that the table holds fewer than TABLE_DEPTH entries after
counting the event in s1 as one more, since it may need an entry. The test
uses registers and the FIFO flag only, so the pop does not wait for the
merge compare. It is conservative (section 7).

3.4 Drain Status
----------------

``hst_drained[b]`` is low in the cycle after any FIFO head carries tag b, or
any engine holds an event of tag b in s1, in its table or in its write
stage. It is a register, so no path runs from the event ports of the unit
to the scheduler. The delay of one cycle is safe because the last event of
a frame enters its FIFO three cycles before ``tdc_frame_closed`` rises, so
in the drain state of a buffer the pending condition can only fall. The
register resets to drained for both tags.

4 Readout
=========

``sch_rd_start`` with channel, buffer and size code starts a readout of
N = 256 x 2^size bins. The bank alternates a read of word w with a write of
zero to the same word, so each bin is cleared behind its readout. The
following table gives the timing for a start in cycle S.

=============== ========================= ===================================
Cycle           Bank access               Output
=============== ========================= ===================================
S               none                      start registered
S + 1 + 2w      read word w
S + 2 + 2w      write zero to word w
S + 4 + 2w                                bin 2w, ``hst_rd_valid``
S + 5 + 2w                                bin 2w + 1
S + N + 3                                 bin N - 1 with ``hst_rd_last``
                                          and ``hst_rd_done``
=============== ========================= ===================================

The first bin comes four cycles after the start and the N bins follow on
consecutive cycles. ``hst_sat_inc`` is high with every bin that reads 4,095.
``hst_rd_done`` is high in the cycle of ``hst_rd_last``, three cycles after
the last clear write. The bank is held from S + 1 to S + N.

A new start is accepted from the cycle of ``hst_rd_last`` on. A start in
that cycle leaves three cycles without ``hst_rd_valid`` between two
channels.

5 Reset Sweep
=============

Reset sets ``hst_sweep_busy``. From the first edge after its release the
sweep writes zero to word k of every bank in cycle k, for k = 0 to
MAX_BINS/2 - 1, and then clears ``hst_sweep_busy``. This takes 1,024 cycles
in the shipped build. The engines do not pop while the sweep runs, so an
event queued in that time waits for the end of the sweep. A reset during the
sweep starts it over.

6 Verification
==============

6.1 Testbench
-------------

The unit testbench ``tb_mdt_hst`` puts a 16-entry ``mdt_fifo`` in front of
every channel in place of the ``mdt_tdc`` FIFOs and counts its own drops.
The events come from a token bucket of four refilled every four cycles,
which is the specified rate of one event per four cycles with bursts of four,
either aligned on every channel (four back to back, then twelve idle) or
random within the bucket. A scoreboard counts every accepted event per
channel, buffer and bin and checks each bin read against it, saturated at
4,095, together with ``hst_sat_inc``, ``hst_rd_last``, ``hst_rd_done``, the
four-cycle start latency and the gap-free stream. Each frame is acquired on
one buffer while the previous one is read on both lanes, channels dealt
alternately, with every start placed in the cycle of ``hst_rd_last``.

The following table lists the cases.

============== ===============================================================
Case           Stimulus and checks
============== ===============================================================
sweep          random bank contents, sweep length, every bank reads zero
one_bin        all channels on one bin, aligned bursts and bucket, no drop
bin0           all channels on bin 0, no drop
last_bin       all channels on bin N - 1 at 2,048, 1,024 and 256 bins
alt_words      hits alternate between two adjacent words, no drop
random         random bins and sizes, aligned bursts and bucket, no drop
fifo_full      one event per cycle on every channel, drops must occur, the
               accepted events are counted exactly, pop rate with a waiting
               event at least one per two cycles
saturate       4,094 to 16,000 hits on one bin or both bins of a word,
               saturated bins and ``hst_sat_inc`` count
sizes          every size, then a second readout that must read zero,
               with at least one nonzero count read before the clear
               (also in the hst512 bench, built with ``MAX_BINS`` 512)
reset_mid      reset during traffic and a readout, a second reset inside
               the sweep, an event in the first cycle after reset, then
               every bank reads zero except that event, then traffic
============== ===============================================================

6.2 Bound Checker
-----------------

``mdt_hst_chk`` is bound to ``mdt_hst`` and ``mdt_hst_eng_chk`` to every
engine. The following table lists their assertions.

===================== ========================================================
Assertion             Rule
===================== ========================================================
a_merge_conserved     an idle engine's banks equal a counter model of the
                      popped events on every word (the formal property)
a_read_conserved      every readout read finds exactly the accepted counts
a_owner               no readout on a bank with increments in flight
a_owner_port          no lane and engine access to one bank in one cycle
a_pop_empty           no pop of an empty FIFO
a_pop_sweep           no pop during the sweep
a_bin_range           every FIFO head bin is below MAX_BINS (reduced builds)
a_start_range         a readout of N bins starts on a bank whose counter
                      model is zero at every bin from N up
a_start_legal         a start only when idle or with ``hst_rd_last``
a_start_size          no readout larger than the bank (reduced builds)
a_start_drained       a start only on a drained buffer
a_first_bin           first bin at most four cycles after the start
a_stream, a_last_bin  N bins back to back, last on the final bin
a_done, a_sat         done with last, saturation pulse exactly on 4,095
a_lane_chan           two lanes never hold one channel
a_used, a_one_open    table count, one open entry per word
a_inc_bound           no entry above 2 x TABLE_DEPTH + 2 hits
a_port                no engine read and write in one cycle
===================== ========================================================

The counter model keeps 65,536 counts and a shadow of every bank word built
from the bank port writes. Words where the two differ are counted
incrementally, so the check costs a few operations per cycle.

In the full build (MAX_BINS = 2,048) every 11-bit bin and every size code
fits the bank, so a_bin_range and a_start_size could never fail there and
are generated only in reduced builds. a_start_range is their full-build
counterpart and runs in every build, in every ``hst`` case and in every
top-level case. It catches a count above the frame's N, which the readout
would never clear and a later frame with a larger N would read. It scans
at most 1,792 model counts per readout start, which adds no noticeable run
time. With a bench copy that sends one event in 500 to bin N, hst.random
fails on a_start_range.

6.3 Formal Proof
----------------

``dv/formal/hst/mdt_hst_merge.sby`` proves the increment merge for two
engines (2 channels) at MAX_BINS = 4 and TABLE_DEPTH = 4. The harness
models each bank as a single-port word array with the read data held until
the next read, presents any event sequence at the FIFO heads (held until
popped), and starts banks and counter model from the same arbitrary counts
taken in reset, so saturation is reachable. The property is that with an
engine idle every word of its banks equals the counter model, as an
immediate assertion.

The proof is unbounded. Task ``prove`` closes by k-induction at depth 4
with the yices engine. The induction is carried by further assertions on the
engine state: queue order, stage phases, the merge-count bound of section
3.2, one open entry per word, read data equal to the current word, and per
word the balance model = min(4,095, word after its pending write + held
increments). Task ``cover`` reaches a merge into an entry whose read is in
flight, a hit on a word in its add stage, and a merged add that saturates.

6.4 Measured Figures
--------------------

The following table lists the figures measured by ``make test-hst`` (cases
named, seed 1, on commit 955dc2c, whose RTL is the release RTL of commit
cac5787) and by the SymbiYosys tasks of section 6.3 (``make formal-hst``).

=============================== ============== ==================== =========
Figure                          Target         Measured             Source
=============================== ============== ==================== =========
events lost at specified rate   0              0                    one_bin,
                                                                    bin0,
                                                                    last_bin,
                                                                    alt_words,
                                                                    random
worst FIFO occupancy, spec rate none (of 16)   2                    alt_words,
                                                                    random
word retire rate, overload      1 per 2 cycles 0.501 pops per cycle fifo_full
sweep length                    1,024 cycles   1,024                sweep
first bin after start           <= 4 cycles    4                    all
merge proof                     nothing lost   pass, unbounded      prove
                                or doubled
=============================== ============== ==================== =========

7 Limitations
=============

* The pop condition counts the event in s1 as taking an entry even when it
  merges. With the s1 term removed the merge proof still passes, so the
  condition is stricter than correctness needs. It costs pops only while
  the table is full.
* The formal proof covers the engine. Port selection, readout and sweep are
  checked by simulation and the bound checker only.
* ``hst_rd_done`` is not a separate event: it coincides with
  ``hst_rd_last``.
* Sizes above MAX_BINS are not supported. The checker flags such a start.
