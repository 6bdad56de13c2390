===========================================
Meerschaum-DTOF Microarchitecture
===========================================

1 Partitioning
==============

The block is split into twelve units and a lane wrapper. Every unit is one
module (split into submodules past about 600 lines of logic) in ``rtl/``.
The widths, field offsets and codes named below are localparams of
``rtl/include/mdt_defs.vh``. All units run on ``clk`` and take the
synchronized active-low reset ``rst_n`` from ``mdt_rst_sync``.

The following table lists the RTL files per unit.

============ ==============================================================
Unit         Files
============ ==============================================================
common       mdt_rst_sync, mdt_ram_sp, mdt_ram_2p, mdt_ram_sp_macro,
             mdt_ram_2p_macro, mdt_fifo, mdt_mul2, mdt_div
mdt_tdc      mdt_tdc, mdt_tdc_chan
mdt_hst      mdt_hst, mdt_hst_eng, mdt_hst_rd
mdt_seq      mdt_seq
mdt_sch      mdt_sch, mdt_sch_feed
mdt_pil      mdt_pil, mdt_pil_bg, mdt_pil_tab (generated tables)
mdt_fir      mdt_fir
mdt_ffw      mdt_ffw, mdt_ffw_ctl, mdt_sdf_plan, mdt_sdf_core, mdt_sdf_bf,
             mdt_sdf_tw, mdt_sdf_dly, mdt_twiddle_rom (generated)
mdt_xsp      mdt_xsp
mdt_fiv      mdt_fiv, mdt_fiv_ctl
mdt_pk       mdt_pk, mdt_pk_thr, mdt_pk_cand, mdt_pk_rec, mdt_sqrt, mdt_div
             (common)
mdt_wr       mdt_wr
mdt_reg      mdt_reg, mdt_reg_stat
lane         mdt_lane
top          mdt_top
============ ==============================================================

The constant tables ``mdt_pil_tab`` and ``mdt_twiddle_rom`` are written by
``scripts/gen_pil_tables.py`` and ``scripts/gen_twiddle.py``, which are
committed with them. Every other file is written by hand.

2 Conventions
=============

Ports are declared in Verilog-2005 non-ANSI style so that the include file
can be read before the port declarations. Signals leaving a unit carry the
unit's prefix (``tdc_``, ``hst_``, ``seq_``, ``sch_``, ``pil_``, ``fir_``,
``ffw_``, ``xsp_``, ``fiv_``, ``pk_``, ``wr_``, ``reg_``). Pipeline registers
carry a stage suffix (``_s1``, ``_s2``). Per-channel and per-lane vectors are
flattened with channel or lane 0 in the least significant slice. A pulse is
high for exactly one cycle.

The frame snapshot bus ``sch_snap`` holds two snapshots, slot 0 in bits
``[MDT_SNAP_W-1:0]`` and slot 1 above it. The slot index equals the buffer
index of the frame. A slot is written when its frame is prepared and stays
unchanged until that frame's frame record has been handed to ``mdt_wr``, so
a lane stage may read the fields of ``sch_snap`` selected by the side-band
snapshot bit of the sample it is working on at any time.

3 Lane stream
=============

Inside a lane the samples are valid-qualified with no back-pressure. Gaps
are allowed anywhere. Every sample carries the side-band word
``[MDT_SB_W-1:0]``, whose fields are given in the following table.

============== ======= ======================================================
Field          Bits    Meaning
============== ======= ======================================================
first          0       first sample of a job
last           1       last sample of a job
chan           5:2     channel of a data job, zero otherwise
job            7:6     MDT_JOB_DATA, MDT_JOB_TPL or MDT_JOB_FLUSH
snap           8       snapshot slot (buffer index) of the frame
asat           9       arithmetic saturation met on this channel's data so far
============== ======= ======================================================

A data job is one channel of N = CFG_BINS samples. A template job is N
samples: the 256 committed template samples (signed 16 bit) followed by
zeros. A flush job is 2(N-1) + 16 zero samples. Each stage loads its
frame settings from the snapshot slot named by the sample with ``first``
set, and the flush that ends every frame's work in a lane guarantees that
no older sample is still inside a stage when the settings change. A lane
with no channel in a frame that has a template job gets that flush as
well, right behind the template job.

``asat`` is set by a stage that saturates while producing a sample and is
passed on by every later stage (in a butterfly, the OR of both operands).
``mdt_pk`` ORs it over a channel to set the record flag.

4 Unit ports
============

4.1 mdt_tdc
-----------

.. code-block:: verilog

   parameter NUM_CHANNELS = 16;
   input  clk, rst_n;
   input  [NC-1:0]            tdc_valid;        // top ports
   input  [NC*MDT_TS_W-1:0]   tdc_time;
   input  [NC-1:0]            tdc_last;
   input  [NC-1:0]            seq_owed;         // channel owes the last-of-shot of a timed-out shot
   input                      seq_fire;         // pulse, laser strobe
   input                      seq_frame_start;  // pulse with the first fire of a frame
   input  [MDT_DITHER_W-1:0]  seq_dither;       // valid with seq_fire
   input                      seq_acq;          // a frame is acquiring
   input                      seq_buf;          // its buffer tag
   input                      seq_last_shot;    // current shot is the frame's last
   input  [MDT_SNAP_W-1:0]    sch_acq_snap;     // snapshot of the acquiring frame
   input                      hst_sweep_busy;
   input  [NC-1:0]            hst_tdc_pop;
   output [NC-1:0]            tdc_hst_valid;    // FIFO not empty (first word falls through)
   output [NC*MDT_EVT_W-1:0]  tdc_hst_data;     // {tag, bin[10:0]} per channel
   output                     tdc_frame_closed; // pulse, every enabled channel closed its last shot
   output [15:0]              tdc_frame_drops;  // drops of the frame, saturating, valid with tdc_frame_closed
   output [NC-1:0]            tdc_drop;         // pulse per lost event
   output [NC*MDT_RATE_W-1:0] tdc_rate;         // per channel {out_of_gate, dropped, accepted}, 16 bit each, of the last closed frame
   output [2*NC*MDT_CNT_W-1:0] tdc_early;       // [buffer][channel] early-shot counts
   output [2*NC*MDT_ACC_W-1:0] tdc_accepted;    // [buffer][channel] events accepted into the FIFO, saturating

``tdc_early`` and ``tdc_accepted`` for buffer b are cleared at the first
fire of a frame on b and hold their values from that frame's closure until
the next frame on b starts.

4.2 mdt_hst
-----------

.. code-block:: verilog

   parameter NUM_CHANNELS = 16, NUM_LANES = 2, MAX_BINS = 2048;
   input  clk, rst_n;
   input  [NC-1:0]            tdc_hst_valid;
   input  [NC*MDT_EVT_W-1:0]  tdc_hst_data;
   output [NC-1:0]            hst_tdc_pop;      // takes the head this cycle
   input  [NL-1:0]            sch_rd_start;     // pulse, start a channel readout
   input  [NL*MDT_CHAN_W-1:0] sch_rd_chan;
   input  [NL-1:0]            sch_rd_buf;
   input  [NL*MDT_SIZE_W-1:0] sch_rd_size;
   output [NL-1:0]            hst_rd_valid;     // N consecutive cycles per readout
   output [NL*MDT_CNT_W-1:0]  hst_rd_count;
   output [NL-1:0]            hst_rd_last;
   output [NL-1:0]            hst_rd_done;      // pulse, bank word clears complete
   output [NL-1:0]            hst_sat_inc;      // pulse per bin read at 4,095
   output                     hst_sweep_busy;   // reset clear in progress
   output [1:0]               hst_drained;      // per tag: nothing pending in FIFO heads or engines

The first ``hst_rd_valid`` follows ``sch_rd_start`` by at most four cycles.
A new start for a lane may be issued from the cycle of that lane's
``hst_rd_last`` on. The two lanes never read the same channel.
``hst_rd_done`` is high in the cycle of ``hst_rd_last``, and the last clear
write went three cycles earlier.

4.3 mdt_seq
-----------

.. code-block:: verilog

   parameter NUM_CHANNELS = 16;
   input  clk, rst_n;
   input  [NC-1:0]            tdc_last;
   input                      reg_run;          // pulse, seeds the LFSR when idle
   input  [MDT_SEED_W-1:0]    reg_seed;
   input  [MDT_SNAP_W-1:0]    sch_acq_snap;
   input                      sch_seq_pending;  // a prepared frame waits
   input                      sch_seq_admit;    // it may fire its first shot
   input                      sch_seq_buf;      // its buffer
   output                     laser_fire, seq_fire;
   output [MDT_DITHER_W-1:0]  laser_dither, seq_dither;
   output [MDT_SHOTID_W-1:0]  laser_shot_id;
   output                     seq_acq, seq_buf, seq_last_shot;
   output                     seq_frame_start;  // pulse with the first fire of a frame
   output                     seq_shots_done;   // pulse, the last shot got last-of-shot or timed out
   output                     seq_shot_timeout; // pulse
   output                     seq_stall;        // pulse once per held frame
   output [MDT_STALL_W-1:0]   seq_stall_cycles; // held cycles of the frame, valid from seq_frame_start
   output [NC-1:0]            seq_owed;         // to mdt_tdc, per channel, from the timeout to the owed last-of-shot

4.4 mdt_sch
-----------

.. code-block:: verilog

   parameter NUM_CHANNELS = 16, NUM_LANES = 2, MAX_BINS = 2048;
   input  clk, rst_n;
   input  [MDT_CFG_W-1:0]     reg_cfg;
   input                      reg_cfg_lock, reg_run, reg_stop, reg_tpl_load, reg_tpl_valid;
   input  [MDT_TPL_W-1:0]     reg_tpl_rd_data;  // two cycles after sch_tpl_rd_en
   input                      hst_sweep_busy;
   input  [1:0]               hst_drained;
   input  [NL-1:0]            hst_rd_valid, hst_rd_last, hst_rd_done, hst_sat_inc;
   input  [NL*MDT_CNT_W-1:0]  hst_rd_count;
   input                      seq_frame_start, seq_shots_done, seq_shot_timeout;
   input  [MDT_STALL_W-1:0]   seq_stall_cycles;
   input                      tdc_frame_closed;
   input  [15:0]              tdc_frame_drops;
   input  [2*NC*MDT_CNT_W-1:0] tdc_early;
   input  [2*NC*MDT_ACC_W-1:0] tdc_accepted;
   input                      reg_tpl_scan;     // template statistics being formed, no template job may start
   input  [MDT_TMAX_W-1:0]    reg_tpl_tmax;     // max |t| of the committed template, valid while reg_tpl_scan is low
   input  [MDT_TSUM_W-1:0]    reg_tpl_tsum;     // sum |t| of the committed template
   input  [NL-1:0]            pk_rec_valid, pk_rec_last;
   output [MDT_SNAP_W-1:0]    sch_acq_snap;
   output [2*MDT_SNAP_W-1:0]  sch_snap;
   output                     sch_seq_pending, sch_seq_admit, sch_seq_buf;
   output [NL-1:0]            sch_rd_start, sch_rd_buf;
   output [NL*MDT_CHAN_W-1:0] sch_rd_chan;
   output [NL*MDT_SIZE_W-1:0] sch_rd_size;
   output                     sch_tpl_rd_en;
   output [MDT_TPL_AW-1:0]    sch_tpl_rd_addr;
   output                     sch_tpl_job;      // a template job reads the committed buffer
   output [NL-1:0]            sch_lane_valid;
   output [NL*MDT_PIL_W-1:0]  sch_lane_data;
   output [NL*MDT_SB_W-1:0]   sch_lane_sb;
   output [NL*MDT_CNT_W-1:0]  sch_lane_early;   // valid with the first sample of a data job
   output [NL*MDT_JINFO_W-1:0] sch_lane_info;   // valid with the first sample of a data or template job
   output                     sch_wr_frame_valid;
   output [MDT_REC_W-1:0]     sch_wr_frame;     // frame record, count and REC_DROP flag filled by mdt_wr
   output                     sch_running, sch_busy;
   output [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
   output                     sch_no_template;  // pulse, CODED frame prepared without a valid template

``sch_seq_pending`` rises five cycles after a preparation, together with the
first valid ``sch_seq_admit``, and falls the cycle after
``seq_frame_start``. ``tdc_early`` holds buffer b, channel c at bits
``[(b*NC + c)*MDT_CNT_W +: MDT_CNT_W]``. ``hst_rd_done`` may come in or after
the cycle of ``hst_rd_last``. The frame record is valid in the first cycle its
buffer reads FREE.

4.5 Lane units
--------------

``mdt_lane`` connects the six lane units in a row and has the ports
``lane_valid``, ``lane_data[MDT_PIL_W-1:0]``, ``lane_sb``,
``lane_early[MDT_CNT_W-1:0]``, ``lane_info[MDT_JINFO_W-1:0]``, ``sch_snap``,
``pk_rec_valid``, ``pk_rec_data[MDT_REC_W-1:0]`` and ``pk_rec_last``.

``lane_info`` is valid with the first sample of a job. For a data job it
holds the accepted count A in bits 22:0. For a template job it holds TMAX in
bits 15:0 and TSUM in bits 39:16. It is zero for a flush job. ``pil_scale``
and ``fir_scale`` carry the job's bounds of the Interface Specification,
section 9.1: S in bits 27:0, M in bits 44:28 and the template shift e in bits
49:45 (zero for data jobs), and are valid in the cycle of their unit's first
output sample of the job (zero for flush jobs). ``ffw_gain_valid`` pulses
once per data job, in job order, with the job's gain exponent g (0 in PULSE
mode, where ``mdt_pk`` uses -CFG_FIR_SHIFT), in the cycle after the job's
first sample enters ``mdt_ffw`` or, for a CODED data job with AUTO set, four
cycles after that sample leaves ``mdt_ffw``, because the gain depends on the
peak of the stored template spectrum, which is known only when the template
spectrum has left ``mdt_ffw``. ``ffw_plan`` and ``xsp_plan`` carry a data
job's inverse halving mask (bits 10:0) and product shift (bits 16:11) to
``mdt_xsp`` and ``mdt_fiv`` with the job's samples.
In a build with ``MAX_BINS`` below 2,048 the transforms have
log2(MAX_BINS) stages, and the mask bits from log2(MAX_BINS) up are zero.

.. code-block:: verilog

   // mdt_pil
   input  lane_valid; input [MDT_PIL_W-1:0] lane_data; input [MDT_SB_W-1:0] lane_sb;
   input  [MDT_CNT_W-1:0] lane_early; input [MDT_JINFO_W-1:0] lane_info;
   input  [2*MDT_SNAP_W-1:0] sch_snap;
   output pil_valid; output [MDT_PIL_W-1:0] pil_data; output [MDT_SB_W-1:0] pil_sb;
   output [MDT_XS_W-1:0] pil_scale;
   output pil_info_valid; output [MDT_PINFO_W-1:0] pil_info;

   // mdt_fir
   input  pil_valid; input [MDT_PIL_W-1:0] pil_data; input [MDT_SB_W-1:0] pil_sb;
   input  [MDT_XS_W-1:0] pil_scale; input [2*MDT_SNAP_W-1:0] sch_snap;
   output fir_valid; output signed [MDT_DATA_W-1:0] fir_data; output [MDT_SB_W-1:0] fir_sb;
   output [MDT_XS_W-1:0] fir_scale;
   output fir_info_valid; output [MDT_FINFO_W-1:0] fir_info;

   // mdt_ffw (parameter MAX_BINS)
   input  fir_valid; input [MDT_DATA_W-1:0] fir_data; input [MDT_SB_W-1:0] fir_sb;
   input  [MDT_XS_W-1:0] fir_scale; input [2*MDT_SNAP_W-1:0] sch_snap;
   output ffw_valid; output [MDT_DATA_W-1:0] ffw_re, ffw_im; output [MDT_SB_W-1:0] ffw_sb;
   output [MDT_PLAN_W-1:0] ffw_plan;
   output ffw_gain_valid; output signed [MDT_GAIN_W-1:0] ffw_gain;

   // mdt_xsp (parameter MAX_BINS)
   input  ffw_valid; input [MDT_DATA_W-1:0] ffw_re, ffw_im; input [MDT_SB_W-1:0] ffw_sb;
   input  [MDT_PLAN_W-1:0] ffw_plan; input [2*MDT_SNAP_W-1:0] sch_snap;
   output xsp_valid; output [MDT_IDATA_W-1:0] xsp_re, xsp_im; output [MDT_SB_W-1:0] xsp_sb;
   output [MDT_PLAN_W-1:0] xsp_plan;

   // mdt_fiv (parameter MAX_BINS)
   input  xsp_valid; input [MDT_IDATA_W-1:0] xsp_re, xsp_im; input [MDT_SB_W-1:0] xsp_sb;
   input  [MDT_PLAN_W-1:0] xsp_plan; input [2*MDT_SNAP_W-1:0] sch_snap;
   output fiv_valid; output [MDT_DATA_W-1:0] fiv_data; output [MDT_SB_W-1:0] fiv_sb;

   // mdt_pk (parameter MAX_BINS)
   input  fiv_valid; input [MDT_DATA_W-1:0] fiv_data; input [MDT_SB_W-1:0] fiv_sb;
   input  pil_info_valid; input [MDT_PINFO_W-1:0] pil_info;
   input  fir_info_valid; input [MDT_FINFO_W-1:0] fir_info;
   input  ffw_gain_valid; input signed [MDT_GAIN_W-1:0] ffw_gain;
   input  [2*MDT_SNAP_W-1:0] sch_snap;
   output pk_rec_valid; output [MDT_REC_W-1:0] pk_rec_data; output pk_rec_last;

``pil_info_valid`` pulses at most 64 cycles after the last sample of a data
job has left ``mdt_pil``, which is well before that channel's first sample
reaches ``mdt_pk`` (2(N-1) cycles later). ``mdt_pk`` holds at most two
pending channel summaries. ``fir_info_valid`` pulses with the first output
sample of every data job. ``pk_rec_valid`` carries at most one record a cycle,
a channel's records come in range order, and ``pk_rec_last`` marks its final
record. A channel's records are all out within N cycles of its last sample.

``mdt_pil`` has a fixed latency of 16 cycles and pulses ``pil_info_valid`` 4
cycles after the last sample of a data job has left. ``mdt_fir`` gives the
output of sample k 10 cycles after sample k + 15 is taken. ``pil_info`` must
reach ``mdt_pk`` at least 120 cycles before the channel's first data sample.
``mdt_pk`` holds a channel's records until its last sample has passed, and the
last record leaves at most 39 cycles later. At most three gains wait in
``mdt_pk``.

The channel summary ``pil_info`` has these fields.

=========== ========= =======================================================
Field       Bits      Meaning
=========== ========= =======================================================
chan        3:0       channel
snap        4         snapshot slot
bg          24:5      background per bin, U12.8, pil output units
dead        25        the channel has dead bins
first_dead  36:26     first dead bin
clamp       37        a bin was clamped
clamp_bin   48:38     the clamped bin
nobg        49        no segment is free of dead bins
hsat        50        a histogram bin read 4,095
dseg        242:51    16 x 12 bit, D at the end of each segment (CFG_SHOTS in MULTI_EVENT)
=========== ========= =======================================================

The filter weights ``fir_info`` are W1 (signed, bits 23:0), W2 (unsigned,
bits 63:24), the weight length (bits 72:64) and C_max, the largest absolute
weight (unsigned, bits 88:73). In PULSE mode they are the
sum and the sum of squares of the snapshot's FIR coefficients and the length
16. In CODED mode they are the values recorded by the last template job:
sum and sum of squares of the committed template and L, its last nonzero
sample index plus one.

4.6 mdt_wr
----------

.. code-block:: verilog

   parameter NUM_LANES = 2, AXI_ID_W = 4;
   input  clk, rst_n;
   input  [NL-1:0]            pk_rec_valid;
   input  [NL*MDT_REC_W-1:0]  pk_rec_data;
   input                      sch_wr_frame_valid;
   input  [MDT_REC_W-1:0]     sch_wr_frame;
   input  [31:0]              reg_ring_base;
   input  [MDT_RING_W-1:0]    reg_ring_size, reg_ring_tail;
   input                      reg_ring_cfg_wr;  // pulse, base or size written: head returns to 0
   // AXI4 write master ports as on mdt_top
   output [MDT_RING_W-1:0]    wr_ring_head;
   output                     wr_frame_done, wr_rec_drop, wr_axi_err;  // pulses
   output                     wr_busy;          // records queued or writes outstanding

4.7 mdt_reg
-----------

.. code-block:: verilog

   parameter NUM_CHANNELS = 16, NUM_LANES = 2;
   input  clk, rst_n;
   // APB4 slave ports as on mdt_top
   output [MDT_CFG_W-1:0]     reg_cfg;
   output                     reg_cfg_lock;
   output                     reg_run, reg_stop, reg_clr_stat, reg_tpl_load;  // pulses
   output                     reg_tpl_valid;
   output [MDT_TPL_W-1:0]     reg_tpl_rd_data;  // from a flop, two cycles after sch_tpl_rd_en
   output [MDT_SEED_W-1:0]    reg_seed;
   output [31:0]              reg_ring_base;
   output [MDT_RING_W-1:0]    reg_ring_size, reg_ring_tail;
   output                     reg_ring_cfg_wr;
   input                      sch_tpl_rd_en;
   input  [MDT_TPL_AW-1:0]    sch_tpl_rd_addr;
   input                      sch_tpl_job, sch_running, sch_busy, sch_no_template;
   output                     reg_tpl_scan;     // statistics scan after LOAD_TPL and the access phase of a LOAD_TPL write, from flops
   output [MDT_TMAX_W-1:0]    reg_tpl_tmax;
   output [MDT_TSUM_W-1:0]    reg_tpl_tsum;
   input  [2*MDT_BUF_STATE_W-1:0] sch_buf_state;
   input                      hst_sweep_busy;
   input  [NL-1:0]            hst_sat_inc;
   input  [NC-1:0]            tdc_drop;
   input  [NC*MDT_RATE_W-1:0] tdc_rate;
   input                      seq_stall, seq_shot_timeout;
   input                      wr_frame_done, wr_rec_drop, wr_axi_err, wr_busy;
   input  [MDT_RING_W-1:0]    wr_ring_head;
   output                     irq;

5 Common blocks
===============

The following table lists the shared blocks.

================ ================================================================
Block            Behaviour
================ ================================================================
mdt_rst_sync     asserts asynchronously, releases after two clock edges
mdt_ram_sp       single-port RAM, one access a cycle, read data one cycle after
                 the read; above 4,096 bits it is an IHP SG13G2 macro
                 (RM_IHPSG13_1P), else flops; ``MDT_RAM_MODEL`` selects the
                 behavioural model for simulation
mdt_ram_2p       one write port and one read port, same mapping (RM_IHPSG13_2P)
mdt_ram_sp_macro one single-port macro (RM_IHPSG13_1P) of the shape that
                 ``mdt_ram_sp`` selects, 64x64 to 4096x16; test inputs driven
                 by one register per pin group, bit masks tied high
mdt_ram_2p_macro one two-port macro (RM_IHPSG13_2P, port A writes, port B
                 reads) of the shape that ``mdt_ram_2p`` selects, 256x8 to
                 1024x32; bit masks, unused port-B data inputs and test inputs
                 driven by one register per pin group
mdt_fifo         synchronous FIFO, first word falls through, parameter depth
mdt_mul2         signed multiplier with two pipeline stages
mdt_div          pipelined restoring divider, one quotient bit a stage
================ ================================================================

The macro wrappers are instantiated only in the synthesis build, without
``MDT_RAM_MODEL``, and ``make ram-check`` simulates one of each (256x32)
against the SRAM models of the PDK. A shape without a macro, or deeper than
the largest macro (4,096 words single-port, 1,024 two-port), stops
elaboration on a missing module in both builds. Each pin-group register is
low in reset and high from the first edge after it, so a two-port write in
the first cycle after reset is masked off. The single-port masks stay tied
high because the reset sweep of ``mdt_hst`` writes in that cycle. The
following table gives the ports of the two wrappers, which are those of
``mdt_ram_sp`` and ``mdt_ram_2p``.

================ ===== ============ ==========================================
Port             Dir   Width        Description
================ ===== ============ ==========================================
``clk``          in    1            clock of the macro and the registers
``rst_n``        in    1            reset of the pin-group registers
``ram_en``       in    1            single-port access enable
``ram_we``       in    1            single-port write (else read)
``ram_addr``     in    log2 DEPTH   single-port address
``ram_wdata``    in    WIDTH        single-port write data
``ram_rdata``    out   WIDTH        single-port read data, one cycle after
                                    the read
``ram_wr_en``    in    1            two-port write enable (port A)
``ram_wr_addr``  in    log2 DEPTH   two-port write address
``ram_wr_data``  in    WIDTH        two-port write data
``ram_rd_en``    in    1            two-port read enable (port B)
``ram_rd_addr``  in    log2 DEPTH   two-port read address
``ram_rd_data``  out   WIDTH        two-port read data, one cycle after the
                                    read
================ ===== ============ ==========================================
