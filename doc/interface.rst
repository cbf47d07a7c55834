Mylonite-GNSS interface specification
=====================================

Mylonite-GNSS is a triple-band GPS baseband. Samples of L1, L2 and L5 enter on one
sample clock, are filtered and decimated to 20.46 Msps and are gathered into blocks of
512 samples. Three block-serial engines, one per band, correlate each block for up to 24
channels a band, one channel after the other, with every channel's state held in SRAM.
Dumps leave through memory rings written by an AXI4 manager. Software controls the block
through AXI4-Lite registers.

This note specifies what is seen at the ports and registers. It is the reference for the
transaction-level model. Constants named here are defined once in the include files
``ml_sizes.vh``, ``ml_ctx.vh``, ``ml_cmd.vh``, ``ml_record.vh``, ``ml_profile.vh`` and
``ml_regs.vh``, and the software header ``ml_baseband_regs.h`` repeats the register map.

Parts marked *not built* are specified so that the interfaces stay fixed. In this release
their registers return SLVERR, their outputs are driven inactive and their commands are
rejected, as stated at each place.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk_core``
     - in
     - 1
     - 
     - core clock, 531.96 MHz (52 x 10.23 MHz)
   * - ``rst_core_n``
     - in
     - 1
     - async
     - core reset, active low
   * - ``clk_sample``
     - in
     - 1
     - 
     - sample clock, 40.92 MHz, exactly 1/13 of ``clk_core`` with unknown phase
   * - ``rst_sample_n``
     - in
     - 1
     - async
     - sample-domain reset, active low
   * - ``rf_l1_i``, ``rf_l1_q``, ``rf_l2_i``, ``rf_l2_q``, ``rf_l5_i``, ``rf_l5_q``
     - in
     - 4 each
     - sample
     - complex samples, two's complement code c standing for the level 2c + 1
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - core
     - AXI4-Lite subordinate, 16-bit address, 32-bit data
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - core
     - AXI4 manager, write only, 32-bit address, 128-bit data, 2-bit ID
   * - ``irq``
     - out
     - 1
     - core
     - level interrupt, active high
   * - ``pps``
     - out
     - 1
     - core
     - pulse per second (*not built*, held low)
   * - ``event_in``
     - in
     - 1
     - async
     - external event (*not built*, ignored)

The AXI4-Lite subordinate has the signals ``awvalid``, ``awready``, ``awaddr[15:0]``,
``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``,
``bready``, ``bresp[1:0]``, ``arvalid``, ``arready``, ``araddr[15:0]``, ``arprot[2:0]``,
``rvalid``, ``rready``, ``rdata[31:0]`` and ``rresp[1:0]``, each prefixed ``s_axil_``.
Only full 32-bit writes are supported, and a write with ``wstrb`` other than ``4'hF``
returns SLVERR and changes nothing. Address bits 1:0 are ignored. The protection bits are
ignored. The subordinate accepts a write only when both address and data are present,
so an address or data phase alone waits.

The AXI4 manager has ``awvalid``, ``awready``, ``awid[1:0]``, ``awaddr[31:0]``,
``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awcache[3:0]``, ``awprot[2:0]``,
``wvalid``, ``wready``, ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``, ``bvalid``,
``bready``, ``bid[1:0]`` and ``bresp[1:0]``, each prefixed ``m_axi_``. Every burst is one
64-byte record: ``awlen`` 3, ``awsize`` 4, ``awburst`` INCR, ``awcache`` 4'b0011,
``awprot`` 0, all strobes set, and ``awid`` equal to the ring number. Byte k of a record
is bits 8k+7 to 8k of the record, so beat j carries record bits 128j+127 to 128j. The
manager never issues a read.

Input and output delays are specified against ``clk_core`` for every core port and
against ``clk_sample`` for the six RF inputs. ``event_in`` is asynchronous and passes a
synchronizer.

Clocks and resets
-----------------

Both clocks come from one reference. Their ratio is exactly 13 and the integration must
guarantee it. Their phase is unknown.

Each reset is asynchronous in assertion and released through a two-flop synchronizer in
its own domain. The core logic leaves reset two ``clk_core`` edges after ``rst_core_n``
rises. While the core is in reset every AXI4-Lite ready and valid output is low, ``irq``
is low and the manager issues nothing.

Reset of the core alone
   All channels become disabled with generation 0, the command queues and result paths
   are emptied, every ring is disabled with its indices at 0, every counter and
   interrupt status is cleared and every register takes its reset value. SRAM contents
   are not cleared, so context and buffer contents are unknown. The sample side of the
   input FIFO is held in reset through a bridge for as long as the core reset lasts and
   two ``clk_sample`` edges longer, so no sample is accepted while the core is in reset.
   The slot counter and the sample and block numbers restart from zero.

Reset of the sample domain alone
   Both sides of the input FIFO are flushed. The core keeps running on gap samples, so
   block numbers, every NCO and every channel keep real time. When samples return, the
   reader waits until the FIFO is half full again and resumes. ``REG_FE_RESTARTS``
   counts the restarts and ``REG_FE_START`` holds the index of the first sample read
   after the latest one. Registers, channels and rings are unaffected.

An access presented in the first cycle after ``rst_core_n`` rises waits until the core
has left reset and is then served normally. A sample-domain reset never affects the
AXI ports.

Sample path
-----------

Input FIFO and pacing
~~~~~~~~~~~~~~~~~~~~~

The three bands share one input FIFO of eight entries, each holding the three complex
samples presented on one ``clk_sample`` edge. One FIFO for the three bands keeps them on
the same signal instant after every reset, gap and slip, so a band can never start one
sample apart from another.

The write side samples the six RF inputs on every rising ``clk_sample`` edge once its
reset is released. Its reset is the AND of ``rst_sample_n`` and ``rst_core_n``, released
through a two-flop synchronizer on ``clk_sample``. If that combined reset rises between
edges e-1 and e, the first sample written is the one sampled at edge e+2.

A free-running slot counter starts in the first core cycle after the core reset and
repeats every 13 cycles. Each slot is one input sample time, numbered n = 0, 1, 2 and so
on from the core reset (``fe_input_index``). In every slot exactly one of the following
happens for all three bands together.

- Before the stream has started, or after a restart, the reader waits until the FIFO
  level seen through the pointer synchronizer is at least ``ML_INPUT_FIFO_START`` (4).
  Until then each slot gives a gap sample. The slot in which the level first reaches 4
  reads the first sample, and its index is stored in ``REG_FE_START``.
- After the start, one sample is read each slot.
- If the FIFO is empty at a slot after the start, that slot gives a gap sample and
  ``REG_FE_GAPS`` increments.
- If the level is above ``ML_INPUT_FIFO_HIGH`` (6) at a slot, one sample is discarded and
  the next is read in the same slot, and ``REG_FE_SLIPS`` increments.

With the exact 13:1 ratio no gap or slip occurs after the start. A gap or slip after the
start sets interrupt status bit ``IRQ_STREAM_BIT``. Gap slots before the start or during
a restart are not counted and raise no interrupt. The start slot always reads one sample
and never slips. The write side has no full flag, because it writes on every edge, and
the slips keep the level below eight so the writer never reaches an unread entry. A
write is seen by the reader at most three core cycles after the ``clk_sample`` edge that
made it.

Front-end chain (each band)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each component (I and Q separately) of input sample n with code c is the level
x = 2c + 1, in -15 to 15. The chain is bit exact as follows.

DC removal
   The estimate ``dc`` is a signed 24-bit value in units of 1/4096 level, reset to 0.
   With DC removal enabled, y = 16x - (dc >>> 8) and then
   dc = dc + ((4096x - dc) >>> k), where k is the DC shift (0 to 15) and >>> is an
   arithmetic shift. With it disabled, y = 16x and ``dc`` holds its value. A gap sample
   gives y = 0 and leaves ``dc`` unchanged.

Half-band decimation
   Tracking sample m is formed when input sample 2m+1 has been processed:
   z = sum over k = 0 to 10 of h[k] y[2m+1-k], with
   h = (3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3). Values of y before the first slot
   after a core reset are 0.

Requantization
   v = (z G + 2^18) >>> 19 with the 8-bit unsigned gain G, and the output level is v
   limited to -7 to 7.

Marked samples
   If input sample 2m or 2m+1 is a gap, tracking sample m is the gap code: I code -8 and
   Q code 1. The blank code (I code -8 and Q code 0) is reserved for pulse blanking
   (*not built*). The engine treats both as zero and counts them.

A tracking sample is one byte with I in bits 7:4 and Q in bits 3:0, both two's
complement. Tracking sample m belongs to block m >> 9 at position m & 511. The block
number is therefore the input index divided by 1024. Every band produces tracking
sample m at the same core cycle.

Settings
   The DC enable, DC shift and gain of each band are shadowed (see *Commit*). New DC
   settings apply from input sample 1024 B and the new gain from tracking sample 512 B,
   where B is the block boundary at which the commit takes effect. After a core reset the
   reset values apply from input sample 0.

Blanking, the notch filters, the CIC acquisition stream and the histograms are *not
built*.

Blocks and the engine pass
--------------------------

The buffer of each band holds two blocks. Block b is written into half b mod 2. When
block b is complete, the engine of each band starts its pass over it, loading, running
and storing each active channel in ascending channel order. A pass takes at most
24 x (512 + 40) = 13,248 core cycles, so it always ends before block b+1 is complete.

A block is dropped when its half is still held by the engine when the first sample of
the block must be written. No sample of the held block changes. The band's overrun
counter (``REG_OVERRUNS``) increments, interrupt bit ``IRQ_OVERRUN_LSB`` + band is set,
and every channel active at that moment reports the overrun flag in its next dump. The
dropped block is never processed. Within the budget this cannot happen.

Channels
--------

Run states
~~~~~~~~~~

Each channel has a run state and a 4-bit generation number. Both are readable at once in
``CH_STATUS``.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - disabled
     - 0
     - not processed, context free for configuration
   * - parking
     - 1
     - a park or disable waits for the channel's slot store
   * - parked
     - 2
     - not processed, context consistent, code state owned by the slew engine
   * - initializing
     - 3
     - init in progress in the slew engine
   * - slewing
     - 4
     - slew in progress in the slew engine
   * - ready
     - 5
     - waiting for its start block
   * - active
     - 6
     - processed in every pass

A ready channel becomes active at the start of the first pass over a block b with
(b - S) mod 2^16 < 2^15, where S is its 16-bit start block. The compare uses the low 16
bits of b. A start block already passed, for example during a long slew, therefore starts
the channel at the next pass. Activation is decided only at the start of a pass.

Commands
~~~~~~~~

Writes to a channel window become commands. The host's commands and the loop
processor's enter one queue a band, ``CMD_QUEUE_HOST`` entries for the host and
``CMD_QUEUE_LOOP`` reserved for the loop. When the host part is full a write waits. A
band's commands are executed one after the other in queue order. A host command and a
loop command presented in the same cycle are queued loop first. Commands are written
into the context SRAM only in cycles the engine does not use, and a command never delays
the engine.

Every executed command produces a result, shown in ``REG_CMD_STATUS`` + 4 x band (status,
opcode, channel, source and a 16-bit count of executed commands). A rejected command
changes nothing, increments ``REG_CMD_REJECTS`` + 4 x band and sets interrupt bit
``IRQ_REJECT_LSB`` + band. The loop processor's commands carry the channel's generation,
and one whose generation does not match is dropped with status STALE and counted in
``REG_STALE_DROPS`` (host commands carry none).

.. list-table::
   :header-rows: 1

   * - Command
     - Register
     - Accepted in
     - Effect
   * - WRITE
     - lane 0, 2, 3, 8
     - disabled, parked
     - writes a configuration lane
   * - WRITE
     - lanes 4 to 7
     - any state
     - writes correlator settings, used from the channel's next context load
   * - ENABLE
     - ``CH_ENABLE``
     - disabled
     - to parked, generation + 1
   * - DISABLE
     - ``CH_DISABLE``
     - any but disabled
     - to disabled, generation + 1 (see below)
   * - PARK
     - ``CH_PARK``
     - ready, active, parked
     - to parked (see below)
   * - INIT
     - ``CH_INIT``
     - parked
     - initializing, then parked
   * - SLEW
     - ``CH_SLEW``
     - parked
     - slewing, then parked
   * - START
     - ``CH_START``
     - parked
     - writes the start block from the data, to ready
   * - NCO
     - ``CH_NCO``
     - any but disabled
     - writes the pending NCO update
   * - CL_PHASE
     - ``CH_CL_PHASE``
     - active, parked
     - CL phase request (*not built*, status UNSUPPORTED)
   * - READ
     - lane read
     - any state
     - returns one context lane

Statuses are OK (0), BAD_STATE (1), BAD_VALUE (2), BUSY (3), STALE (4) and UNSUPPORTED
(5). A command in a state not listed is rejected with BAD_STATE. When a command breaks
several rules, the first check in this order decides its status: STALE, UNSUPPORTED
(CL_PHASE and the undefined opcodes 10 to 15, which only the loop port can carry), a lane that cannot be written or read (BAD_VALUE), BAD_STATE, BUSY, then the
value checks (BAD_VALUE). STALE is counted only in ``REG_STALE_DROPS`` and is not a
reject. The loop processor uses only its reserved entries. The result of INIT and SLEW is
given when the slew engine starts, so software waits for the parked state in
``CH_STATUS`` before it relies on the new context.

Park and disable take effect only outside the channel's slot. A channel that is in the
engine (from the start of its context load to the end of its store) goes to parking and
reaches parked, or disabled, right after its store. A channel that is not in the engine
changes state at once. A disable of an initializing or slewing channel sets the disable
pending bit, and the channel becomes disabled, with its generation incremented, when the
operation ends. PARK of a parked channel is accepted and does nothing.

ENABLE and every move to disabled clear the channel's pending, replaced, overrun and
disable pending bits. INIT clears the pending, replaced and overrun bits.

INIT and SLEW use the band's one slew engine and are rejected with BUSY while it works on
another channel. SLEW with N of 2^24 or more is rejected with BAD_VALUE. A WRITE is
checked before it is written.

- CFG: reserved bits 31:20 zero, dump period legal for the selected profile as it is
  active at that moment, dither shift at most 8.
- Correlator lanes: reserved bits zero and each offset in -512 to 512.
- INIT lanes: bits 31:27 zero.
- Lanes 1, 9, 10 and 11 are written only by START and NCO, and a WRITE to them is
  BAD_VALUE.

Any violation gives BAD_VALUE. A write to a lane of 12 or above is refused by the host
port with SLVERR and never becomes a command.

Context
~~~~~~~

A channel's context is ten 128-bit words, each made of four 32-bit lanes. Lane l of word
w is lane number 4w + l of the channel window. Words 0 to 2 are written only by
commands. Words 3 to 9 are written by the engine while the channel is active and by the
slew engine while it is parked. Every lane can be read. A read returns the value in SRAM,
which for an active channel is the value at the end of its last slot.

.. list-table::
   :header-rows: 1

   * - Lane
     - Name
     - Contents
   * - 0
     - CFG
     - profile 1:0, dump period in milliseconds 6:2 (1 to 20), dither shift 10:7 (0 to
       8), gate half width 18:11 (1/256 chip), raw logging 19
   * - 1
     - START
     - start block 15:0
   * - 2, 3, 8
     - INIT0, INIT1, INIT2
     - initial states of LFSR 0, 1 and 2, bits 26:0
   * - 4 to 7
     - CORR
     - correlators 2k (bits 15:0) and 2k+1 (bits 31:16) in lane 4+k: offset 10:0
       (signed, 1/256 chip), arm 11 (0 data, 1 pilot), kind 12 (0 point, 1 gated)
   * - 9
     - PEND_CARRIER
     - pending carrier rate
   * - 10
     - PEND_CODE
     - pending code rate
   * - 11
     - PEND_BLOCK
     - effective block 15:0 of the pending update
   * - 12 to 15
     - word 3
     - carrier phase, carrier whole cycles, code fraction, integrated chip count
   * - 16 to 19
     - word 4
     - active carrier rate, active code rate, dither state, then in lane 19: window
       24:0, dump millisecond count 29:25, started 30, late 31
   * - 20 to 23
     - word 5
     - LFSR states and short-cycle counters (``ml_ctx.vh``)
   * - 24 to 39
     - words 6 to 9
     - accumulators and counters (``ml_ctx.vh``)

The exact bit positions of the engine-owned words are given in ``ml_ctx.vh``. The dither
state, window and counters there are internal and may be read for debug. The last-block
field of word 9 holds bits 14:0 of the block of the channel's latest slot.

The dump period rule: with period_ms the profile's code period in milliseconds, a dump
period of d milliseconds is legal when 1 <= d <= 20 and d divides period_ms or period_ms
divides d. With period 20 (L2C) that allows 1, 2, 4, 5, 10 and 20. With period 1 (C/A,
L5) it allows every d from 1 to 20.

NCO updates
~~~~~~~~~~~

An NCO command carries the carrier rate (``REG_CMD_ARG0``), the code rate
(``REG_CMD_ARG1``) and the effective block E (the data written to ``CH_NCO``, bits
15:0). It writes lanes 9 to 11 and sets the channel's pending bit. If the pending bit was
already set, the earlier update is replaced and the replaced flag is set.

When an active channel's context is loaded for the pass over block b and the pending bit
is set with (b - E) mod 2^16 < 2^15, the pending rates are promoted. Phase advances from
the first sample of block b onward use them, so the phase used by that first sample is
still the one advanced at the old rate. If b is not E in its low 16 bits, the update is
late. The pending bit is cleared. The next dump reports late and replaced. An update
that reaches the context after the channel was loaded for block E is therefore applied
at block E+1 and reported late.

An NCO command that reaches the context after the channel was loaded is not taken by
that load's promotion, even if the promotion clears the pending bit in the same or a later
cycle. The new update stays pending. In the same way, an NCO command executed while an INIT of the
same channel is in progress stays pending, and the INIT uses the rates it loaded.

Init and slew
~~~~~~~~~~~~~

INIT sets every engine-owned word of a parked channel. The arguments are the carrier
phase (``REG_CMD_ARG0``), the code fraction (``REG_CMD_ARG1``) and the integrated chip
count (``REG_CMD_ARG2``) as they were when the INIT was written.

- Each LFSR takes its initial state and its short-cycle counter 0. The generator
  millisecond count, slot parity and secondary indices are 0. The window is cleared.
- The generator then produces five composite chips into the window, so the prompt is
  chip 2 of the code period and the generator millisecond count is 5.
- The dump millisecond count is 0, the integrated chip count, code fraction and carrier
  phase take the arguments, the carrier whole cycles are 0.
- The active rates take the pending rates in lanes 9 and 10, and the pending and
  replaced bits are cleared.
- The dither state is ``ML_DITHER_SEED`` XOR {band, channel} (band in bits 6:5, channel
  in 4:0).
- Accumulators, gap and blank counts, epoch count, flags and last block are 0.

SLEW N (the data written to ``CH_SLEW``, bits 23:0) advances the prompt of a parked
channel by N chips exactly as N prompt advances without samples would (see *Engine*),
including every short cycle, millisecond restart and dump millisecond count, and adds N
to the integrated chip count. It runs at 8 chips a cycle when ``ms_chips`` and every
short-cycle count of a clocked LFSR are 0 or at least 8, which holds for every GPS
profile, and at one chip a cycle otherwise. INIT and SLEW use the profile as it was
when they started. The channel is parked again when the result is written back.

CL phase requests (*not built*)
   A CL_PHASE request names a CL phase j of 0 to 74 (bits 6:0) and the CM epoch count at
   which it applies (bits 31:16). It is accepted for an active or parked channel. The slew
   engine computes the CL state for phase j (the state after 10,230 j CL clocks from the
   initial state) into a pending entry of its own, tagged with the channel, its
   generation and the epoch. The engine installs it at the first CM chip of that epoch
   without interrupting tracking. A state not ready by then is discarded and reported
   late. In this release the command is rejected with UNSUPPORTED.

Engine
------

The engine processes the 512 samples of the block for each active channel, one sample a
cycle. All arithmetic below is bit exact and wraps at its width unless a limit is
stated.

Code generator
~~~~~~~~~~~~~~

A profile (``ml_profile.vh``) defines three Galois LFSRs and two arms. LFSR k has taps
T_k, a short-cycle count L_k (0 for none), a 2-bit slot mask (bit 0 clocks it on even
composite chips, bit 1 on odd ones) and a millisecond restart bit. Each arm has a 3-bit
select mask of LFSRs summed into it, a 2-bit slot mask, and a secondary code of up to 20
bits with its length. The profile also gives the composite chips a millisecond
(``ms_chips``, 1,023 or 10,230) and the code period in milliseconds.

The Galois step of a state s with taps T is s >> 1 if bit 0 of s is 0 and
(s >> 1) XOR T if it is 1. The output bit is bit 0 of s before the step.

The generator runs two chips ahead of the prompt. Each composite chip it generates, with
slot parity P and generator millisecond count M, is made as follows.

1. For each arm a with bit P of its slot mask set, the chip bit is the XOR of the output
   bits of the selected LFSRs. Bit 0 gives the reference +1 and bit 1 gives -1. If the
   arm's secondary length is not zero and bit i_a of its secondary code is 1, where i_a
   is its secondary index, the reference is negated. For an arm whose slot mask bit is
   clear the reference is 0.
2. The chip enters the window at entry 4 with both references and a millisecond start
   mark (set when M is 0). Entries shift down and entry 0 falls out.
3. Each LFSR with bit P of its slot mask set is clocked. If L_k is not zero and its
   counter plus one equals L_k, it takes its initial state and the counter 0. Otherwise it
   takes the Galois step and the counter increments.
4. M increments. When it reaches ``ms_chips`` it becomes 0, every LFSR with its restart
   bit set takes its initial state and counter 0 (overriding step 3), and each secondary
   index with a non-zero length increments modulo the length.
5. P toggles.

The generator millisecond count, the short-cycle counters and the secondary indices wrap
at their field widths. A secondary index past bit 19 reads 0. A generator millisecond
count at or above ``ms_chips`` (possible only after a profile change) runs on to its
14-bit wrap without a millisecond end.

Window entry 2 is the prompt chip, entries 0 and 1 are the two chips before it and 3 and 4
the two after. References are coded 00 for 0, 01 for +1 and 11 for -1, and 10 reads
as 0.

The four profiles cover every signal of this block.

.. list-table::
   :header-rows: 1

   * - Signal
     - LFSRs
     - Data arm
     - Pilot arm
     - ms_chips, period
   * - L1 or L2 C/A
     - 0 and 1: G1 and G2, every chip
     - LFSR 0 XOR 1, every chip
     - none (mask 0)
     - 1,023, 1 ms
   * - L2C
     - 0: CL on odd chips, short 767,250; 1: CM on even chips, short 10,230
     - CM on even chips
     - CL on odd chips
     - 1,023, 20 ms
   * - L2 detect
     - 0 and 2: G1 and G2, every chip; 1: CM on even chips, short 10,230
     - CM on even chips
     - C/A, LFSR 0 XOR 2, every chip
     - 1,023, 20 ms
   * - L5
     - 0: XA, short 8,190; 1: XB of I5; 2: XB of Q5; all restart each millisecond
     - I5, LFSR 0 XOR 1, NH10 secondary
     - Q5, LFSR 0 XOR 2, NH20 secondary
     - 10,230, 1 ms

Sample processing
~~~~~~~~~~~~~~~~~

For each sample of an active channel, in order, the engine does the following.

1. Dither. The 32-bit state x is updated as x ^= x << 13, x ^= x >> 17, x ^= x << 5
   (logical shifts). With u = x[31:24] and the dither shift k, the dither is d = 0 for
   k = 0 and otherwise d = 2 (u >> (9 - k)) - (2^(k-1) - 1), which is zero-mean and
   spans k bits of 1/256 chip. A new value is drawn for every sample, so the dither
   averages out within a dump. The state advances on every sample, marked or not.
2. Marked samples. A gap or blank sample (exactly the two marked codes) increments its
   count (saturating at 1,023) and is not accumulated.
3. Carrier wipe-off. With q = carrier phase bits 31:29, C = (2, 1, -1, -2, -2, -1, 1,
   2)[q] and S = (1, 2, 2, 1, -1, -2, -2, -1)[q], the wiped sample is
   yI = I C + Q S and yQ = Q C - I S, where I and Q are the sample levels.
4. Replicas. With f = code fraction bits 31:24 and the offset o of correlator j,
   p = f + o + d in 1/256 chip from the start of the prompt chip. A point correlator takes
   the reference of window entry clamp(floor(p / 256), -2, 2) + 2 of its arm. A gated
   correlator takes e = clamp(floor((p + 128) / 256), -1, 2) and t = p - 256 e. If
   -g <= t < g, with g the gate half width, its reference is R(e + 2) - R(e + 1), the
   change across the chip edge before window entry e + 2. Otherwise it is 0.
5. Accumulation. Each correlator adds reference x yI and reference x yQ to its 27-bit
   accumulators.
6. Advance. The carrier phase adds the carrier rate (signed). A carry out of bit 31 with
   a positive rate increments the whole cycles and a borrow with a negative rate
   decrements them. The code fraction adds the code rate (unsigned). A carry is a prompt
   advance.

A prompt advance increments the integrated chip count, makes the generator produce one
chip, and then checks the new prompt chip (window entry 2). If it carries the
millisecond start mark, the dump millisecond count increments, and when it reaches the
dump period it becomes 0 and the next sample is a dump epoch.

The rates are promoted, if due, before the advance of the block's first sample, as
specified under *NCO updates*.

Dumps
~~~~~

At a dump epoch the accumulators hold every sample since the previous epoch. The engine
emits a dump record, labelled with the block and position of the epoch sample, then
clears the accumulators, the gap and blank counts and the flags. When the epoch sample is
the first of the next block (the advance of the block's last sample made it), the dump
is emitted at the end of the channel's slot and labelled with position 0 of the next
block. An epoch may fall on any sample of a block, including the last.

Dumps of one channel are at least 20,460 samples apart, so at most one falls in a block.
The engine holds two records and drains each as four 128-bit beats. It never stalls.

Activation at block b clears the accumulators, counts and flags, sets the started flag
and puts the low 16 bits of b in the epoch field. A promotion or overrun in the same slot
is then flagged as usual. The first dump after activation therefore
carries the partial integration from the first sample of block b, the started flag and
the block actually started. The epoch field of later dumps counts dumps since activation,
starting at 1.

Ordering, limits and errors
---------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - FIFO empty at a slot after the start
     - gap sample for all three bands, ``REG_FE_GAPS`` counted, ``IRQ_STREAM_BIT``
   * - FIFO above its high mark
     - one sample dropped for all three bands, ``REG_FE_SLIPS`` counted, ``IRQ_STREAM_BIT``
   * - block overrun
     - block dropped, counted, overrun flag in every active channel's next dump, interrupt
   * - late NCO update
     - applied at the next block, dump flags it
   * - replaced NCO update
     - the later update is kept, dump flags it
   * - stale generation on a loop command
     - dropped, status STALE, counted
   * - illegal command or value
     - rejected with status, context and state unchanged, counted, interrupt
   * - INIT or SLEW while the slew engine is busy
     - rejected with BUSY
   * - dump intake full at the host
     - dump dropped, ``REG_DUMP_DROPS`` counted, ``IRQ_DUMP_DROP_BIT``
   * - ring full or disabled
     - record dropped and counted, never overwritten, ``IRQ_RING_DROP_LSB`` + ring
   * - AXI write error response
     - ring halts with a sticky error, interrupt, later records dropped and counted
   * - undefined register address, partial write, write to a dynamic lane
     - SLVERR, nothing changes

Two requests can meet on one resource in these places.

- Host and loop commands for one channel are executed in queue order. Same-cycle
  arrival queues the loop command first.
- A command and the engine never write the same word. A configuration write to an active
  channel is used from its next context load. The host cannot tell which block that is,
  so correlator changes on an active channel apply at a block boundary chosen by the
  hardware.
- A READ is queued behind the band's earlier commands, so it returns their effect. The
  engine-owned lanes of an active channel return the value of its last slot store.
- A register read during a commit returns the shadow value, which is the value written.
- Software writes ``R_READ`` and hardware advances ``R_WRITE``. The full test uses the
  ``R_READ`` value of the cycle in which a record is admitted. The order of a software
  write and a hardware advance in the same cycle is free, and neither value is lost.
- An interrupt event and a write-one-to-clear of the same status bit in one cycle leave
  the bit set.
- A commit written while one is pending is merged with it.

Register map
------------

All registers are 32 bits. Reserved bits read as zero. An address not listed returns
SLVERR for reads and writes. Writes to read-only registers are ignored and return OKAY.

Global page
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4D474E53
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - register map version
   * - 0x008
     - CTRL
     - RW
     - 0
     - bit 0 commit: writing 1 requests a commit, reads 1 until it has taken effect
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 commit pending, bit 1 sample stream running
   * - 0x010
     - BLOCK
     - RO
     - 0
     - number of the block being filled
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt status
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enables
   * - 0x020
     - FE_START
     - RO
     - 0
     - input index of the first sample read after the latest start
   * - 0x024
     - FE_GAPS
     - RO
     - 0
     - gap slots after the stream started, saturating
   * - 0x028
     - FE_SLIPS
     - RO
     - 0
     - discarded input samples, saturating
   * - 0x02C
     - FE_RESTARTS
     - RO
     - 0
     - stream starts, including the first
   * - 0x030 + 4b
     - OVERRUNS
     - RO
     - 0
     - dropped blocks of band b
   * - 0x040 + 4b
     - CMD_STATUS
     - RO
     - 0
     - last result of band b: status 2:0, opcode 7:4, channel 12:8, source 13, count
       31:16
   * - 0x050 + 4b
     - CMD_REJECTS
     - RO
     - 0
     - rejected commands of band b
   * - 0x060
     - CMD_ARG0
     - RW
     - 0
     - argument 0 of INIT and NCO
   * - 0x064
     - CMD_ARG1
     - RW
     - 0
     - argument 1 of INIT and NCO
   * - 0x068
     - CMD_ARG2
     - RW
     - 0
     - argument 2 of INIT
   * - 0x070
     - DUMP_DROPS
     - RO
     - 0
     - dumps dropped at the host intake
   * - 0x074
     - STALE_DROPS
     - RO
     - 0
     - stale loop commands, mailbox entries and symbols

Counters are 32 bits and saturate.

Interrupts
~~~~~~~~~~

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. A status bit is set
by its event and cleared by writing 1 to it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Event
   * - 2:0
     - ring r watermark: a record was committed with the ring level at or above R_MARK
   * - 5:3
     - ring r error response
   * - 8:6
     - ring r dropped a record
   * - 11:9
     - band b block overrun
   * - 14:12
     - band b command rejected
   * - 15
     - commit took effect
   * - 16
     - dump dropped at the host intake
   * - 17
     - stream gap or slip after the start
   * - 20:18
     - loop processor events (see *Loop processor*)
   * - 22:21
     - acquisition events (see *Acquisition*)
   * - 24:23
     - symbol path events (see *Symbol path*)
   * - 26:25
     - time base events (see *Time base and measurements*)
   * - 29:27
     - front-end unit event of band b (see *Front-end unit page*)

Front-end page (shadowed)
~~~~~~~~~~~~~~~~~~~~~~~~~

Band b has ``FE_CTRL`` at 0x100 + 16b (bit 0 DC removal enable, reset 1, bits 7:4 DC
shift, reset 10) and ``FE_GAIN`` at 0x104 + 16b (bits 7:0, reset 64).

Profile page (shadowed)
~~~~~~~~~~~~~~~~~~~~~~~

Profile p occupies 0x200 + 64p. Every register resets to 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - +0x00, +0x04, +0x08
     - TAPS0 to TAPS2
     - taps of LFSR k, bits 26:0
   * - +0x0C
     - SHORT0
     - short-cycle count of LFSR 0, bits 19:0, 0 for none
   * - +0x10
     - SHORT1
     - LFSR 1, bits 13:0
   * - +0x14
     - SHORT2
     - LFSR 2, bits 12:0
   * - +0x18
     - CLOCK
     - slot masks of LFSR 0, 1, 2 in bits 1:0, 3:2, 5:4, millisecond restart of LFSR k in
       bit 8+k
   * - +0x1C
     - ARM
     - data arm select 2:0 and slots 4:3, pilot arm select 10:8 and slots 12:11
   * - +0x20
     - PERIOD
     - ms_chips 13:0, code period in milliseconds 20:16
   * - +0x24
     - SEC0
     - data arm secondary code 19:0 (bit 0 first), length 28:24
   * - +0x28
     - SEC1
     - pilot arm secondary code and length

Commit
~~~~~~

The front-end and profile pages are shadowed. Writes go to the shadow copy and reads
return it. Writing 1 to CTRL bit 0 requests a commit. At the next block boundary B
(input index 1024 B) the front-end settings are copied, and at the start of the next
engine pass (the pass over block B-1) the profiles are copied. CTRL bit 0 and STATUS
bit 0 then clear and interrupt bit 15 is set. Writes completed before the boundary are
included.

Ring page
~~~~~~~~~

Ring r (0 dump, 1 measurement, 2 acquisition) occupies 0x400 + 32r.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - +0x00
     - R_ADDR
     - RW
     - base address, bits 5:0 read as 0
   * - +0x04
     - R_SIZE
     - RW
     - ring size in records, bits 15:0, 2 to 65,535
   * - +0x08
     - R_WRITE
     - RO
     - index of the next record to commit
   * - +0x0C
     - R_READ
     - RW
     - index of the next record software reads, written by software
   * - +0x10
     - R_CTRL
     - RW
     - bit 0 enable
   * - +0x14
     - R_STATUS
     - RO, W1C
     - bit 0 halted (RO), bit 1 error (W1C), bits 3:2 last error response
   * - +0x18
     - R_DROPS
     - RO
     - dropped records, saturating
   * - +0x1C
     - R_MARK
     - RW
     - watermark level, bits 15:0

R_ADDR and R_SIZE return SLVERR on a write while the ring is enabled, and enabling a ring
with R_SIZE below 2 or with R_READ at R_SIZE or above returns SLVERR. Enabling a ring sets R_WRITE to R_READ. R_READ
written with a value of R_SIZE or above returns SLVERR and is ignored.

Record k of a ring is written at R_ADDR + 64k. The level is (R_WRITE - R_READ) mod R_SIZE.
A record is admitted only while the level plus the records in flight is below
R_SIZE - 1, so the writer never reaches the record at R_READ. R_WRITE advances only
when the OKAY response of its record arrives. Records of one ring are written and
committed in order.

An error response (SLVERR or DECERR) halts the ring. R_WRITE stays at the failed record,
the error bit and response are recorded and interrupt bit 3+r is set. The failed record
itself is not counted as a drop. Records in flight after it are not committed and count as
drops, and later records are dropped and counted. Clearing the enable bit and setting it
again restarts the ring at R_WRITE = R_READ. Records still in flight from before the
restart are counted as drops when their responses arrive.

Records reach a ring in the order they are produced within one source. The dump ring
takes the three bands' dumps, and their interleaving across bands is free. Only dumps of
channels with raw logging set are written to the dump ring. The others go to the loop
processor's mailbox (*not built*, discarded in this release).

Channel windows
~~~~~~~~~~~~~~~

Channel c of band b occupies 0x8000 + 0x2000 b + 0x100 c, for c from 0 to 23. Channel
numbers 24 to 31 and band 3 return SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00 + 4l
     - lane l (0 to 39)
     - RW lanes 0 to 11, RO above
     - context lane, read through a READ command, written through a WRITE command
   * - 0xC0
     - CH_STATUS
     - RO
     - run state 2:0, generation 7:4, NCO pending 8, disable pending 9
   * - 0xC4
     - CH_ENABLE
     - WO
     - ENABLE, data ignored
   * - 0xC8
     - CH_DISABLE
     - WO
     - DISABLE, data ignored
   * - 0xCC
     - CH_PARK
     - WO
     - PARK, data ignored
   * - 0xD0
     - CH_INIT
     - WO
     - INIT with arguments 0 to 2, data ignored
   * - 0xD4
     - CH_SLEW
     - WO
     - SLEW by the data (chips)
   * - 0xD8
     - CH_START
     - WO
     - START at the block in data bits 15:0
   * - 0xDC
     - CH_NCO
     - WO
     - NCO with arguments 0 and 1, effective block in data bits 15:0
   * - 0xE0
     - CH_CL_PHASE
     - WO
     - CL phase request (*not built*)

Write-only registers read as 0. A write to a channel window returns its response once the
command is queued, so it can wait while the queue is full. A lane read returns once the
READ command has executed. Command arguments are taken from CMD_ARG0 to CMD_ARG2 when
the command is queued.

Unit pages
~~~~~~~~~~

The front-end unit page (band b at 0x300 + 0x40 b), the loop page at 0x600, the symbol
page at 0x700, the acquisition page at 0x800 and the time page at 0x900 are served by
their units. Each page is described with its unit. The rules of the register map hold
there too. An access to a unit page is answered by the unit within 64 core cycles. If a
unit does not answer in that time the access returns SLVERR and a later answer is
ignored, so a unit can never hang the AXI4-Lite port. Addresses 0x3C0 to 0x3FF return
SLVERR.

Records
-------

Every record is 64 bytes. Bits 3:0 give the type, bits 5:4 the band and 10:6 the
channel, and 14:11 the generation where a channel is named.

Dump record (type 1)
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15
     - started: first dump after activation
   * - 16
     - late: an NCO update in this integration was promoted after its effective block
   * - 17
     - replaced: an NCO update in this integration had replaced an earlier one
   * - 18
     - overrun: a block was dropped while the channel was active
   * - 34:19
     - epoch: the block actually started when started is set, else the dump count since
       activation
   * - 50:35
     - block of the epoch sample, low 16 bits
   * - 59:51
     - position of the epoch sample in its block
   * - 69:60
     - gap samples in the integration, saturating
   * - 79:70
     - blanked samples in the integration, saturating
   * - 80 + 54k + 26 : 80 + 54k
     - correlator k in-phase accumulator, 27 bits two's complement
   * - 107 + 54k + 26 : 107 + 54k
     - correlator k quadrature accumulator

The late, replaced and overrun flags report events between the previous dump and this
one. A dump carries a channel's generation at the time it was made, so software drops
dumps of an earlier generation.

Other records (*not built*)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layouts below are fixed now so that the rings and software stay stable.

Loop status (type 2)
   Channel header, routine status 23:16, lock flags 31:24, C/N0 estimate in 1/256
   dB-Hz 47:32, carrier frequency error 79:48, code error 111:80. The rest is zero.

Decoded data (type 3)
   Channel header, epoch of the first bit 31:16, bit count 40:32, decoded bits from bit
   64 up, first bit at bit 64.

Measurement (type 4)
   Latch block 47:16, position 56:48, record number within the latch 61:57, and three
   144-bit channel entries from bit 64. Each entry holds band 1:0, channel 6:2,
   generation 10:7, valid 11, integrated chip count 47:16, code fraction 79:48, carrier
   whole cycles 111:80 and carrier phase 143:112. A latch writes 24 records.

Event (type 5)
   Event count 31:16, block 63:32, position 72:64, core cycle within the tracking
   sample 77:73.

Acquisition result (type 6)
   Job 23:16, status 27:24, exponent 33:28, noise mean 95:64 and four peaks from bit 96,
   each a lag of 16 bits, a Doppler bin of 16 bits and a power of 32 bits.

Soft values passed from the loop processor to the symbol path carry the epoch field of
their dump, so the symbol path places each value by epoch and inserts a zero-confidence
value for a missing one. A lost value then costs one erased symbol and never shifts the
later bit or symbol boundaries.
