==========================================
Control Units: mdt_reg and mdt_wr
==========================================

1 Design
========

``mdt_reg`` is the APB4 slave of the block. It holds the settings, the two
template buffers with their statistics, the command pulses, the ring
registers, the statistics counters and the interrupt. ``mdt_wr`` queues the
echo, no-echo and frame records of both lanes, gives them ring slots and
writes them to memory as AXI4 bursts. Both units run on ``clk`` with the
synchronized active-low reset, and their ports are those of the
Microarchitecture document, sections 4.6 and 4.7. The register map and the
record layout are those of the Interface Specification, sections 7, 8 and
10, and ``sw/mdt_regs.h`` gives the same offsets, fields and reset values to
software.

``mdt_reg`` is split into ``mdt_reg`` (APB decode, settings, template
buffers and their scan, commands, interrupt) and ``mdt_reg_stat``
(statistics counters and their snapshots).
``mdt_wr`` is one module.

2 mdt_reg
=========

2.1 APB4 timing
---------------

Every transfer completes in its first access cycle. PREADY comes from a
flop that reset clears, so it is low in reset and in the first cycle after
the reset release, which gives a transfer whose access phase meets that
cycle one wait state.

The address, the write data and the byte strobes are decoded in the setup
phase (and in a wait cycle), because APB4 holds them stable until the
transfer completes. The read multiplexer, the merged write value and the
address error are registered there. The legality check is made in the
access phase on the registered value, which keeps the paths from the APB
inputs short and gives the same result, because neither the value nor
RING_SIZE can change between the phases. Two checks are made in the access
phase against busy flags: LOAD_TPL against ``sch_tpl_job`` and the
template scan, and RING_BASE or RING_SIZE against ``sch_running``,
``sch_busy`` and ``wr_busy``. The three ``sch_*`` flags come straight from
flip-flops of ``mdt_sch`` and are used live. ``wr_busy`` is decoded from
several flip-flops of ``mdt_wr``, so it is registered in ``mdt_reg`` and the
check uses its value of the cycle before the access phase, which keeps it
off the path to PSLVERR. A template job that starts in the access cycle of
LOAD_TPL is therefore seen, and so is the scheduler turning busy in the
access cycle of a ring write, but the writer turning busy in that cycle is
not. PRDATA is the registered read value, so a
register read shows its value in the setup cycle. PSLVERR is high only in
the completing access phase.

A write takes effect at the clock edge that ends its access phase. Command
pulses (``reg_run``, ``reg_stop``, ``reg_clr_stat``, ``reg_tpl_load``) and
``reg_ring_cfg_wr`` are high for one cycle after that edge.

Two read values belong to units that act on these pulses one edge later, so
a read whose setup phase is the pulse cycle would still see the old state.
The read multiplexer therefore gives the state those units take at the end
of the pulse cycle. RING_HEAD reads 0 while ``reg_ring_cfg_wr`` is high,
because ``mdt_wr`` clears the head at the next edge. STATUS.RUNNING reads
``(sch_running && !reg_stop) || (reg_run && !hst_sweep_busy)``, which is
the value ``sch_running`` takes at the next edge. A read directly after an
accepted RUN therefore returns RUNNING = 1, one directly after STOP returns
0, and a RUN written during the sweep leaves RUNNING low until the sweep
ends.

2.2 Access rules
----------------

The following table gives the outcome of a transfer by register kind.

============== ======================== =====================================
Kind           Read                     Write
============== ======================== =====================================
undefined      PSLVERR, data 0          PSLVERR, nothing changes
RO             value                    PSLVERR, nothing changes
RW             value                    merged with PSTRB, then checked
W1C            value                    bits set in PWDATA and enabled by
                                        PSTRB are cleared, bits 31:6 must be
                                        zero
WO (CMD)       0                        bits enabled by PSTRB are the command
WO (TPL_DATA)  0                        sample written when PSTRB[1:0] = 11
============== ======================== =====================================

An offset with PADDR[1:0] nonzero is undefined. A PSTRB of 0 on a writable
register changes nothing and completes without error, whatever the busy
flags hold. Such a write is captured in the setup phase as no write, so a
RING_BASE or RING_SIZE write with PSTRB = 0 neither pulses
``reg_ring_cfg_wr`` nor gets PSLVERR while the block is running or busy.
Undefined offsets and read-only registers answer PSLVERR whatever PSTRB
holds.

The legality check applies to the 32-bit value the register would take.
For CMD, IRQ_STATUS and TPL_DATA the bytes that PSTRB disables count as
zero, so PWDATA 0x00018000 with PSTRB = 0011 writes -32,768 to TPL_DATA.
Bits above a field must be zero, and a FIR coefficient must lie in -2,048 to
2,047 (bits 31:11 all equal). TPL_DATA must have bits 31:16 zero or bits
31:15 all ones, which is the sign extension of a negative sample, and a
TPL_DATA write with any byte enabled must enable both low bytes
(PSTRB[1:0] = 11). CMD must have bits 31:4 zero, RUN and STOP together are
illegal, and LOAD_TPL while ``sch_tpl_job`` is high or the template scan
runs is refused. An illegal
write changes nothing, including any other command bits of the same CMD
write.

The following table gives the value limits that are more than a field
width.

=============== ============================ ====================================
Register        Legal values                 Reason
=============== ============================ ====================================
CFG_BINS        256, 512, 1,024, 2,048, at   transform sizes the build holds
                most ``MAX_BINS``
CFG_BINW        1, 2, 4, 8                   shift of the bin mapping
CFG_SHOTS       1 to 4,095                   12-bit shot counter
CFG_PERIOD      32 to 65,535                 shortest shot period
CFG_TDC_LAT     0 to 184                     gate end inside the shot timeout
CFG_CH_EN       nonzero                      a frame needs a channel
CFG_DITHER_SEED nonzero                      LFSR lock-up state
CFG_SCALE_FWD   0 to 0xFFF                   mask in bits 10:0, AUTO in bit 11
CFG_PK_SEP      1 to 63                      peak separation window
CFG_PK_MIN      0 to 255                     detection floor in photons
RING_SIZE       2 to 65,535                  one slot always stays free
RING_TAIL       below RING_SIZE              ring index
=============== ============================ ====================================

The gate end lies CFG_TDC_LAT + ceil((8 x dither + CFG_GATE + N x
CFG_BINW) / 100) cycles after the fire, which is at most CFG_TDC_LAT +
ceil((8 x 255 + 65,535 + 2,048 x 8) / 100) = CFG_TDC_LAT + 840 cycles. The
shot timeout is 1,024 cycles, so 184 is the largest CFG_TDC_LAT that keeps
every gate end inside the timeout whatever the other settings are.

2.3 Settings
------------

CFG_BINS and CFG_BINW are stored as 2-bit codes and read back as the written
values. CFG_BINS resets to 2,048, or to ``MAX_BINS`` where the top's
parameter is smaller, so the reset value is always legal. The parameter
reaches ``mdt_reg`` from ``mdt_top``. ``reg_cfg`` carries the settings at
the MDT_CFG_* offsets of ``mdt_defs.vh``, FIR coefficient j in bits 123 +
12j up. FIR_COEF reads are sign-extended. The FIR coefficients reset to 0.
CFG_SCALE_FWD resets to 0xDFF, so AUTO is set, and its bit 11 drives
``reg_cfg[MDT_CFG_AUTO]`` while bits 10:0 stay at MDT_CFG_SFWD_LSB.
CFG_PK_MIN resets to 3 and sits at MDT_CFG_PKMIN_LSB.

2.4 Template buffers
--------------------

Both 256-sample buffers are the two halves of one ``mdt_ram_2p`` of 512 x
16, which maps to RM_IHPSG13_2P_512x16. A pointer bit selects the committed
half and is the top address bit of every port. The staging half is written
through the write port by TPL_DATA at TPL_INDEX, and TPL_INDEX then advances
modulo 256. The committed half is read through the read port, by
``sch_tpl_rd_en`` at ``sch_tpl_rd_addr`` or by the scan of section 2.5, and
``reg_tpl_rd_data`` follows two cycles later from the half that was
committed at the read. The macro read data is registered before the port,
because the macro access leaves too little of the period for the output
budget of the unit. That register loads only in the cycle after a
``sch_tpl_rd_en`` read, so the scan leaves it unchanged. Because writes
always go to the staging half and reads to the committed half, the ports
never address the same word.

LOAD_TPL flips the pointer, sets the valid bit, returns TPL_INDEX to 0,
starts the scan and pulses ``reg_tpl_load``. Reset clears the valid bit,
the pointer and the scan. The contents are undefined after reset.

2.5 Template statistics
-----------------------

The edge that commits LOAD_TPL starts a scan of the new committed half. It
reads addresses 0 to 255 on consecutive cycles, forms abs(t) one cycle after
each word returns and accumulates

* ``reg_tpl_tmax``, the largest abs(t) (16 bits, 32,768 for -32,768), and
* ``reg_tpl_tsum``, the sum of abs(t) (24 bits, at most 256 x 32,768).

Both are cleared at the start and are final when the scan ends, 258 cycles
after the committing edge. The following table gives the signals of the
scan.

=================== ==========================================================
Signal              High
=================== ==========================================================
``reg_tpl_scan``    in the access cycle of any LOAD_TPL write and for the 258
                    cycles of the scan
STATUS.TPL_JOB      while ``sch_tpl_job`` is high or the scan runs
=================== ==========================================================

``mdt_sch`` starts no template job while ``reg_tpl_scan`` is high, so the
scan owns the read port. The flag covers the access cycle of every LOAD_TPL
write, refused or not, because a job deciding to start in that cycle would
otherwise read the committed half together with the scan. The term comes
from a flop set in the setup phase (or a wait cycle) of a LOAD_TPL write,
because an APB4 setup phase is always followed by its access phase, so
``reg_tpl_scan`` is driven from flops. A LOAD_TPL while
the scan runs gets PSLVERR and changes nothing, so a second load cannot
restart it. The scan runs at LOAD_TPL time and adds no latency to frames.
``reg_tpl_tmax`` and ``reg_tpl_tsum`` are constant during a template job,
since LOAD_TPL is refused then.

2.6 Interrupt and statistics
----------------------------

IRQ_STATUS is updated every cycle as (status and not cleared bits) or new
causes, so a cause in the cycle of a W1C write stays set. ``irq`` is the
registered OR of IRQ_STATUS and IRQ_ENABLE and follows a change of either
by one cycle.

The following table lists the statistics counters and their inputs.

================ ========== =================================================
Register         Offset     Increment per cycle
================ ========== =================================================
STAT_DROP        0x180      number of bits set in ``tdc_drop`` (up to 16)
STAT_STALL       0x184      ``seq_stall``
STAT_SAT         0x188      number of bits set in ``hst_sat_inc``
STAT_FRAMES      0x18C      ``wr_frame_done``
STAT_REC_DROP    0x190      ``wr_rec_drop``
STAT_AXI_ERR     0x194      ``wr_axi_err``
STAT_SHOT_TMO    0x198      ``seq_shot_timeout``
================ ========== =================================================

The increment is registered before the 32-bit saturating add, so a counter
shows an event two cycles after its input pulse. At the edge that ends the
access phase of CLR_STAT every counter loads 0 and its SNAP_* register
(0x1A0 to 0x1B8, same order) loads the saturated sum the counter would
have taken at that edge, which includes the registered increment. The
increment stage is not cleared, so an input pulse in the access cycle is
added after the clear. Each input pulse therefore ends up in exactly one of
the snapshot and the new count, which gives the offsets of the Interface
Specification, section 10.4, from the latency of each unit's pulse behind
its port event. CH_RATE and CH_OOG are read directly from ``tdc_rate`` and
are not touched by CLR_STAT.

The following table gives the input edge of each counter's pulse behind the
port event of the Interface Specification, section 10.4. An input pulse
seen by ``mdt_reg_stat`` on edge X counts after a CLR_STAT whose access
phase ends on edge A exactly when X >= A.

================ ============================================================
Register         Input edge X
================ ============================================================
STAT_DROP        tdc_valid edge + 4 (three stages and the drop flop of
                 ``mdt_tdc_chan``)
STAT_STALL       first held cycle + 1 (``seq_stall`` flop), which is the
                 first fire edge less the held cycles
STAT_SAT         readout of the bin in ``mdt_hst_rd`` + 1
STAT_FRAMES      B handshake + 1 (``wr_frame_done`` flop)
STAT_REC_DROP    drop decision + 1, one pulse per edge for several drops
STAT_AXI_ERR     B handshake + 1 (``wr_axi_err`` flop)
STAT_SHOT_TMO    fire edge + 1024 (``seq_timer`` end and the timeout flop)
================ ============================================================

3 mdt_wr
========

3.1 Record path
---------------

The following table lists the stages of a record.

================ ============================================================
Stage            Contents
================ ============================================================
lane queues      one ``mdt_fifo`` of 4 records per lane
frame hold       one frame record and a fence count per lane
record FIFO      ``mdt_ram_2p`` of 128 x 128 and one frame bit per entry
burst builder    ring slot assignment, drops at the head
descriptors      three ``mdt_fifo`` of 8 (address, data, response)
beat buffer      ``mdt_fifo`` of 2 records feeding W
================ ============================================================

Lane records enter their lane queue in the cycle they are offered. A record
offered to a full lane queue is dropped. The lane queues and the frame hold
move one record a cycle into the record FIFO, so the two lanes together can
offer 8 records in one burst and one record a cycle on average. When the
frame record arrives the hold notes how many records of each lane queue are
ahead of it, including records offered in the same cycle. Only those
records may pass it, after which it enters the FIFO ahead of any later
lane record. A frame record that arrives while an earlier one is still held
is dropped.

This drop cannot happen with ``mdt_sch`` while the record FIFO has room.
At most 8 lane records can be ahead of a held frame record, so the hold is
empty again within 9 cycles of the frame record's arrival. ``mdt_sch``
offers consecutive frame records at least one channel job apart (N >= 256
cycles), because the jobs of a frame start only after the lanes have
finished the previous frame. Only a record FIFO that stays full behind
stalled AXI writes can keep a frame record held long enough. If a second
frame record were dropped, STAT_REC_DROP would count it and REC_DROP would
be raised, but its frame would get no FRAME_DONE and the ring would hold the
frame's channel records with no frame record behind them. The next frame
record would count only its own frame's records. The assertion
``a_frame_kept`` of ``mdt_wr_chk`` checks at the top level that a frame
record is dropped on arrival only after the record FIFO was full while the
previous one was held, and ``a_frame_head_kept`` that a frame record is
dropped at the FIFO head only when the ring is full.

``mdt_wr`` fills in the frame record's count and REC_DROP fields. The count
is the number of lane records offered since the previous frame record, up
to and including its own cycle, saturating at 127. REC_DROP is set if one of
those records was dropped on arrival, and it is set again at the FIFO head
if one of them was dropped there.

The record FIFO, the lane queues and the frame hold hold 137 records in
all, more than the 65 records a frame can have.

3.2 Bursts
----------

The burst builder takes one record a cycle from the FIFO head. If the ring
is full the record is dropped. Otherwise it is given the next ring slot and
appended to the open burst. A burst closes when it holds a frame record,
when it reaches 8 records (16 beats), at the ring end, before a 4 KB
boundary, when the FIFO head is empty, and before a drop. A new burst is
opened only while fewer than 8 bursts are outstanding. The ring is full
when the slot after the next one to be assigned is RING_TAIL, so slots
assigned and not yet answered count as used.

A closed burst is queued for the address, data and response channels. The
address channel sends AWADDR = RING_BASE + 16 x slot and AWLEN = 2 x records
- 1, from registers. The data of a burst is read from the FIFO only after
its address handshake, so write data never leads its address. The records
are read into the 2-record beat buffer at one record per two cycles, which
sustains one beat per cycle. WSTRB is 8'hFF.

Responses arrive in order. Each advances RING_HEAD by the records of its
burst, wrapping at RING_SIZE. A response other than OKAY pulses
``wr_axi_err``, and the response of a burst that ends with a frame record
pulses ``wr_frame_done``, one cycle after the handshake. BREADY is a flop
that reset clears and is high otherwise. A response that arrives with no
burst outstanding belongs to a burst abandoned by a reset and is accepted
and ignored. Every burst has ID 0, so a response to an abandoned burst that
arrives once a new burst is queued is taken as the new burst's response
(Interface Specification, section 3).

Every dropped record pulses ``wr_rec_drop`` once. Up to 4 records can be
dropped in one cycle (both lane queues, the frame hold and the FIFO head),
so the pulses are spread over the following cycles by a counter.
``reg_ring_cfg_wr`` returns RING_HEAD and the slot counter to 0 and loads
the slot address from RING_BASE. ``wr_busy`` is high while a record is
queued anywhere, a burst is open or a burst is outstanding.

4 Verification
==============

The unit benches are ``dv/unit/reg`` and ``dv/unit/wr``, run with
``make test-reg`` and ``make test-wr``. Both start from random initial
state with assertions on, and both compare against models written from the
Interface Specification. The bound checkers ``mdt_reg_chk`` and
``mdt_wr_chk`` hold the APB4 and AXI4 rules.

The following table lists the register bench cases.

=============== =============================================================
Case            What is checked
=============== =============================================================
reset_values    every register after reset, ``reg_cfg`` and outputs
access          every word offset read, unaligned offsets, writes to RO
                and undefined offsets change nothing, WO reads 0
legal           boundary and random values of every RW register, CMD,
                IRQ_STATUS and TPL_DATA against the legality rules
pstrb           random byte strobes on every RW register, PSTRB = 0,
                strobes on CMD, TPL_DATA and IRQ_STATUS
w1c             every cause sets its bit and ``irq``, W1C with the same
                cause in the access cycle, W1C of other bits
stat            every counter, 16 drops in one cycle, CLR_STAT with an
                increment of every counter in the access cycle (counted
                after the clear, the snapshots hold the counts before it),
                increment one cycle later, saturation, CH_RATE and CH_OOG
cmd             command pulses, RUN with STOP refused, ``reg_cfg`` image
tpl             staging writes with wrap, LOAD_TPL, committed reads on
                consecutive cycles and with random gaps during staging
                writes, each word checked in the second cycle after its
                request, LOAD_TPL refused during a
                job and in the cycle a job starts, swap, reset clears valid
tpl_stats       TMAX and TSUM against the bench for random, all-zero, all
                -32,768, 0/1, all 32,767 and small templates with one
                -32,768, LOAD_TPL refused during the scan (with CLR_STAT in
                the same write), staging writes during the scan, reset in
                the middle of a scan
limits          CFG_PK_MIN reset, legal values and every illegal class
                (bits 8 to 31, byte strobes), CFG_PK_SEP 63 legal, 0, 64
                and 255 illegal, CFG_TDC_LAT 184 legal, 185 and 255
                illegal, CFG_SCALE_FWD with AUTO and bit 12, AUTO reset
                value and its ``reg_cfg`` bit
ring            RING_BASE and RING_SIZE refused while running or busy,
                refused when ``sch_busy`` rises in the access cycle or
                ``wr_busy`` falls there, taken when ``wr_busy`` rises there,
                tail reset, limits
strb_zero       RING_BASE and RING_SIZE with PSTRB = 0 while idle, running
                and busy: no PSLVERR, no ``reg_ring_cfg_wr``, RING_HEAD and
                RING_TAIL read unchanged directly after; every writable
                register with PSTRB = 0 while every busy flag and a template
                job are high changes nothing; RO and undefined offsets still
                refused
tpl_sign        TPL_DATA zero-extended, sign-extended and illegal values
                and byte strobes against fixed outcomes, TPL_INDEX after
                each, stored samples read back after LOAD_TPL
back_to_back    reads directly after a write: RING_HEAD after accepted and
                refused RING_BASE and RING_SIZE writes, STATUS.RUNNING after
                RUN, RUN while running, STOP, RUN during the sweep and STOP
                before its end, a ring write directly after RUN refused
bins_max        every CFG_BINS size up to ``MAX_BINS`` taken and read back,
                every larger size refused (whole word and through PSTRB)
                with no change, reset value (also in the 512-bin bench
                ``reg512``)
reset_mid       reset in an access phase, a transfer in the first cycle
                after reset, a transfer held across the reset release
random          4,000 mixed transfers with changing status inputs
header          ``sw/mdt_regs.h`` values and record field macros against
                ``mdt_defs.vh`` (through DPI-C)
=============== =============================================================

The saturation case presets two counters near 2^32 through a hierarchical
force, because counting there takes too long.

The register bench is also built for a block of 512 bins (bench
``reg512``, ``MAX_BINS`` 512), where CFG_BINS refuses 1,024 and 2,048 and
resets to 512. It runs six of the cases above: reset_values, bins_max,
legal, pstrb, limits and random. Both builds are part of ``make test``
(``make test-reg``, ``make test-reg512``) and so of ``make check`` and
``.ci/run``.

The model gives STATUS.RUNNING and RING_HEAD in the cycle after an
accepted RUN, STOP or ring write as section 2.1 states. In the back_to_back
case the bench also stands in for the run control of ``mdt_sch`` and the
head clear of ``mdt_wr``.

The model predicts ``reg_tpl_scan`` before every clock edge, the scan
length of 258 cycles and the refusal of LOAD_TPL during it. Whenever the
scan is over and every committed sample has been written, TMAX and TSUM are
compared with values computed by the bench from its copy of the buffer.
The checker ``mdt_reg_chk`` asserts that the scan and a template job never
read in the same cycle, that LOAD_TPL is never taken during either, that
``reg_tpl_scan`` is high in every LOAD_TPL access phase, that
``reg_tpl_rd_data`` changes only two cycles after a read, and
that the settings never hold CFG_PK_SEP above 63 or CFG_TDC_LAT above
184. For every statistics counter it asserts that the snapshot changes
only at a CLR_STAT and then holds the saturated sum of the count and the
increment in flight, that the counter reads 0 after the clear, and that
the first count after it is the increment taken on the clear edge.

The following table lists the writer bench cases. Its AXI4 slave memory
stalls AW and W at random, delays responses at random and can answer
SLVERR or DECERR. A firmware model reads the ring from RING_TAIL to
RING_HEAD and checks every record against what was offered.

=============== =============================================================
Case            What is checked
=============== =============================================================
basic           two lanes, no stalls, no drop
both_lanes      bursts on both lanes in the same cycle, paced to one record a
                cycle on average, stalls and response delays, no drop
wrap4k          a 21-slot ring across a 4 KB boundary, then a 300-slot ring
                starting 16 bytes below one. Both rings must wrap and end a
                burst on a 4 KB boundary inside the ring, and every phase
                must write records and frame records
ring_full       tail held at 0, exactly 15 records written and the rest
                dropped and counted, frame records dropped, then recovery
fifo_full       AW stalled, drops counted, at least 65 records held
outstanding     responses held, exactly 8 bursts outstanding
axi_err         30 % error responses, ring advances, frame done still given
reset_mid       reset in mid-traffic, nothing issued in reset, a stale
                response ignored, clean traffic after
random          six phases with random ring, stalls, errors and traffic
=============== =============================================================

The cases that require no drop (basic, both_lanes, outstanding, axi_err and
reset_mid after its reset) offer paced traffic, which the writer takes
without loss. A lane starts a channel of 1 to 4 records no sooner than two
cycles per record of its previous channel, so the two lanes offer one record
a cycle on average and 8 in one burst, and frame records come 256 cycles
apart, one channel job at N = 256 as from mdt_sch. Two lanes that both offer
a record every cycle overflow a lane queue within a few cycles, and the other
cases rely on that to exercise arrival drops.

In the other cases the writer bench offers frame records as close as one cycle apart to
exercise the drop behind a held frame record (two in each of several
phases), so it is built with ``MDT_WR_FRAMES_UNSPACED`` and runs without
``a_frame_kept``. The top-level bench runs it. Built without that define,
wr.wrap4k fails on ``a_frame_kept``, as it should.

At the end of every phase the bench checks that each record offered was
written once or dropped, that lane order and the frame record position are
kept, that each frame record's count and REC_DROP field are right, and that
drop, frame-done and error pulses match the model. The slave checks that
each burst starts at the next ring slot, that the ring never holds more
than RING_SIZE - 1 records, and RING_HEAD after every response.
