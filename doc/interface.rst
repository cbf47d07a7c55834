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

Acquisition searches C/A on any band, aided CM on L2 and aided L5 on L5 (see
*Acquisition*).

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
     - pulse per second (see *Time base and measurements*)
   * - ``event_in``
     - in
     - 1
     - async
     - external event, timestamped by the time base

The AXI4-Lite subordinate has the signals ``awvalid``, ``awready``, ``awaddr[15:0]``,
``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``,
``bready``, ``bresp[1:0]``, ``arvalid``, ``arready``, ``araddr[15:0]``, ``arprot[2:0]``,
``rvalid``, ``rready``, ``rdata[31:0]`` and ``rresp[1:0]``, each prefixed ``s_axil_``.
Only full 32-bit writes are supported, and a write with ``wstrb`` other than ``4'hF``
returns SLVERR and changes nothing. Address bits 1:0 are ignored. The protection bits are
ignored. The subordinate accepts a write only when both address and data are present,
so an address or data phase alone waits. It serves one access at a time and accepts the
next one only after the response of the last has been taken. When a read and a write
wait together, the write is served first unless the access served last was a write, so
neither direction can hold off the other.

The AXI4 manager has ``awvalid``, ``awready``, ``awid[1:0]``, ``awaddr[31:0]``,
``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awcache[3:0]``, ``awprot[2:0]``,
``wvalid``, ``wready``, ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``, ``bvalid``,
``bready``, ``bid[1:0]`` and ``bresp[1:0]``, each prefixed ``m_axi_``. Every burst is one
64-byte record: ``awlen`` 3, ``awsize`` 4, ``awburst`` INCR, ``awcache`` 4'b0011,
``awprot`` 0, all strobes set, and ``awid`` equal to the ring number. Byte k of a record
is bits 8k+7 to 8k of the record, so beat j carries record bits 128j+127 to 128j. The
manager never issues a read.

The table gives the timing at the block's pins, measured from the clock edge at the pin,
with T the core period (1,879.8 ps) and Ts = 13 T (24,437.4 ps) the sample period. The
integration must keep every input within its limits, and the block keeps every output
within its own, so a register outside that receives an output needs at most 18.8 ps of
hold.

.. list-table::
   :header-rows: 1

   * - Pins
     - Clock
     - Valid after the edge, at most
     - Held after the edge, at least
   * - ``rf_*``
     - ``clk_sample``
     - 0.4 Ts (9,775 ps)
     - 0.05 Ts (1,222 ps)
   * - ``rst_core_n``, ``rst_sample_n``, ``event_in``
     - none
     - asynchronous
     -
   * - every other input but the clocks
     - ``clk_core``
     - 0.3 T (564 ps)
     - 0.01 T (18.8 ps)
   * - every output
     - ``clk_core``
     - 0.7 T (1,316 ps), leaving 0.3 T outside
     - 0.01 T (18.8 ps)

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
   The slot counter and the sample and block numbers restart from zero. Channel commands
   written just after the reset wait in their queues (see *Commands*).

Reset of the sample domain alone
   The write side of the input FIFO stops at once and writes no entry from the fall of
   ``rst_sample_n`` until it leaves reset. The read side is flushed at ``clk_core`` edges
   only: slots whose last cycle ends on the first or second ``clk_core`` edge after
   ``rst_sample_n`` falls are decided as usual from samples written before the reset, and
   every slot from the third edge on (the fourth if the fall lies within the capture
   window of the first edge) until the restart is a gap.
   The core keeps running on these gap samples, so block numbers, every NCO and every
   channel keep real time. When samples return, the
   reader waits until the FIFO is half full again and resumes. ``REG_FE_RESTARTS``
   counts the restarts and ``REG_FE_START`` holds the index of the first sample read
   after the latest one. Registers, channels and rings are unaffected.

An access presented in the first cycle after ``rst_core_n`` rises waits until the core
has left reset and is then served normally. A sample-domain reset never affects the
AXI ports.

A core reset does not wait for a transfer to end. An AXI4-Lite access in progress gets
no response, and an AXI4 burst whose address was accepted can be left without its
remaining data beats. The host side of the AXI4-Lite port and the interconnect behind the
manager must therefore be reset together with the core. A sample-domain reset asserted
during a ``clk_sample`` edge loses at most the sample of that edge. No slot reads that
sample, because the flush empties the read side before the write side leaves reset.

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
made it, plus the delay of the crossing, which the layout keeps within one core period.
After a sample-domain reset the flush ends two ``clk_core`` edges after the first write
of the new stream, so the restart follows the same rule as the first start. Bit 1 of
``REG_STATUS`` (sample stream running) falls on the edge from which slots read nothing.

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
   Q code 1. The blank code (I code -8 and Q code 0) marks a blanked sample (see
   *Pulse blanking*). The engine treats both as zero and counts them.

A tracking sample is one byte with I in bits 7:4 and Q in bits 3:0, both two's
complement. Tracking sample m belongs to block m >> 9 at position m & 511. The block
number is therefore the input index divided by 1024. Every band produces tracking
sample m at the same core cycle.

Settings
   The DC enable, DC shift and gain of each band are shadowed (see *Commit*). New DC
   settings apply from input sample 1024 B and the new gain from tracking sample 512 B,
   where B is the block boundary at which the commit takes effect. After a core reset the
   reset values apply from input sample 0.

Blanking, notch, histograms and the CIC stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each band's ``ml_fe`` adds pulse blanking, a two-section adaptive complex notch, amplitude
histograms of the raw input and a CIC stream for acquisition to the chain of *Front-end
chain (each band)*. With blanking and both notch sections disabled, which is their reset
state, every tracking sample is bit exact to that chain. It leaves two cycles later than
before (see *Tracking latency*). The chain becomes the following, where the notch works on the y values of DC
removal and hands its output to the half-band filter in their place.

- DC removal, with blanked inputs treated like gaps
- notch section 0, then notch section 1
- half-band decimation and requantization, with gap and blank marking
- CIC decimation by ten of the tracking samples

Pulse blanking
^^^^^^^^^^^^^^

The detector looks at the raw codes of every input sample. With codes cI and cQ the
magnitude is \|2cI + 1\| + \|2cQ + 1\|, from 2 to 30. Input n is a pulse if blanking is
enabled, n is not a gap and its magnitude is at least the threshold T. Every pulse loads a
hold count with H, and every other input decrements it down to 0. Input n is blanked if it
is a pulse or if the count is above 0 before it. A pulse at input j alone therefore blanks
inputs j to j + H, and the latest pulse decides where blanking ends. T and H are the values
in force at the input being tested.

A blanked input is handled like a gap inside the chain. Its y is 0, the DC estimate is
left unchanged, and the notch sections treat it as marked (see below).

Tracking sample m takes a mark from the inputs of its half-band window, 2m - 9 to 2m + 1.

- If input 2m or 2m + 1 is a gap, it is the gap code, as before.
- Otherwise, if any input from 2m - 9 to 2m + 1 is blanked, it is the blank code: I code
  -8, Q code 0.
- Otherwise it carries its levels.

The half-band window is the delay line ahead of the blanker. Tracking sample m is formed
only after input 2m + 1, but its centre tap lies on input 2m - 4, so a pulse first seen at
input n marks tracking samples centred from about five inputs before n. The same rule
marks about five inputs after the last blanked input. A burst of blanked inputs from n0 to
n1 with no gaps near it therefore gives the blank code to tracking samples
ceil((n0 - 1) / 2) to floor((n1 + 9) / 2).

Adaptive notch
^^^^^^^^^^^^^^

Both sections have the same structure and run one after the other. Section 1 takes the
output of section 0. A section keeps a complex state t (two signed 16-bit values), an
unsigned 20-bit phase word theta and an unsigned 16-bit depth D. Its zero is w = C + jS,
taken from theta by the sine table below, and its pole is (1 - 2^-5) w.

For each input x = xI + j xQ in y units, in input order, an enabled section computes the
following. Arithmetic shifts round toward minus infinity.

1. e = x - (t >>> 5), componentwise (the unlimited residual, 12 bits).
2. s = e + t, componentwise, kept as signed 16-bit values.
3. The output is e limited to -511 to 511 in each component, or 0 if x is marked.
4. If x is not marked, g = sgn(eI) sQ - sgn(eQ) sI with sgn(v) = 1 for v >= 0 and -1
   otherwise. theta decreases by 2^R if g > 0 and increases by 2^R if g < 0, modulo 2^20,
   where R is the adaptation rate. Then D = D + ((a - D) >>> 6), where
   a = (\|sI\| + \|sQ\|) >>> 1.
5. With C and S from the new theta, t = ((C sI - S sQ) >>> 11, (C sQ + S sI) >>> 11).

A marked input is a gap or a blanked input, and its y is already 0. A marked input still
runs steps 1, 2 and 5, so the state keeps turning at the tone frequency while it decays,
but the output is 0 and neither theta nor D changes.

A disabled section passes x unchanged. It holds t = 0 and D = 0, and theta equals its
start value, the 10-bit NOTCH_CTRL field placed in theta bits 19:10. A section that is
enabled starts from that state, and a section enabled by a commit starts from the start
value committed with it. With the state bounded by 32 times the largest input magnitude,
s and t never leave 16 bits.

The sine table has 256 entries, T[i] = floor(2047 sin(2 pi (i + 0.5) / 1024) + 0.5). With
p = theta[19:10], q = p[9:8] and i = p[7:0], the zero is

.. list-table::
   :header-rows: 1

   * - q
     - C
     - S
   * - 0
     - T[255 - i]
     - T[i]
   * - 1
     - -T[i]
     - T[255 - i]
   * - 2
     - -T[255 - i]
     - -T[i]
   * - 3
     - T[i]
     - -T[255 - i]

The magnitude of w stays below 1, so the pole is always inside the unit circle. theta
reads as the section's frequency in units of 40.92 MHz / 2^20 (39.02 Hz), a positive value
below 2^19 being a positive frequency. D is a smoothed magnitude of s. For a tone of
amplitude A in y units that the section has locked to, s is about 32 A e^(j phase), so D is
about 16 A (\|cos\| + \|sin\|) of the tone's phase, averaged.

Settings of the notch and the blanker are shadowed like the rest of the front-end unit page
(see *Front-end unit page*). Settings committed at block boundary B apply from input
1024 B.

Amplitude histograms
^^^^^^^^^^^^^^^^^^^^

Each band counts the raw input codes of I and of Q, 16 levels each, over a window of
2^L non-gap input samples, where L = 8 + min(HIST_CTRL length field, 14), so 256 to
4,194,304 samples. Gap inputs are not counted and do not advance the window. Blanked inputs
are counted, because the histogram serves the RF chip's AGC.

There are two banks. The counting bank starts every window from zero. When the last input
of a window has been counted the banks swap, so the completed counts become the snapshot
and a new window starts with the next non-gap input. At every swap the window count in
HIST_STATUS increments and ``fe_irq_event`` pulses (interrupt status bit 27 + band). Each
bin of a snapshot counts its code over exactly one window, and the 16 bins of one component
add up to 2^L.

Firmware reads the snapshot through HIST_INDEX and HIST_DATA. HIST_INDEX selects a bin,
bit 4 the component (0 I, 1 Q) and bits 3:0 the code as an unsigned value. Every read of
HIST_DATA returns the bin and then advances HIST_INDEX by one, modulo 32. A snapshot stays
unchanged until the next swap. To get a consistent set, firmware reads HIST_STATUS, the 32
bins and HIST_STATUS again, and repeats if the window count has changed.

The histogram settings are shadowed. A commit that changes HIST_CTRL discards the window
in progress. From input 1024 B counting restarts with a new window if enabled, and stops
if not. The snapshot and window count are kept until the next swap. After a core reset the
snapshot reads as zero in every bin and the window count is 0.

CIC acquisition stream
^^^^^^^^^^^^^^^^^^^^^^

Acquisition sample k is formed from tracking samples 10k to 10k + 9 of its band, with k
counted from 0 after a core reset. With l the level of each tracking sample (the signed
code, and 0 for a gap or blank code), the sum is sigma = l(10k) + ... + l(10k + 9), from
-70 to 70. This is a CIC of order one, decimating by ten. Its gain is 10, and the output is

   v = (5 sigma + 8) >>> 4,

limited to -7 to 7. The gain from input level to output level is therefore 50/16 with the
rounding of half a step up. If any of the ten tracking samples is the gap code, the
acquisition sample is the gap code. Otherwise, if all ten are blank codes, it is the blank
code. Blank codes among unmarked samples count as level 0.

``acq_valid`` is high for one cycle, ``FE_ACQ_LATENCY`` (3) cycles after the
``track_valid`` of tracking sample 10k + 9, with ``acq_sample`` (I 7:4, Q 3:0) and
``acq_index`` = k. Because every band produces tracking samples in the same cycle, every
band produces acquisition sample k in the same cycle, one every 260 cycles.

Tracking latency
^^^^^^^^^^^^^^^^

The notch adds two cycles to the chain. ``track_valid`` of tracking sample m is high
``FE_TRACK_LATENCY`` (12) cycles after ``fe_input_valid`` of input 2m + 1, in every band and
whether the notch is enabled or not.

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

A channel that stays active is processed in every pass, once, over samples 0 to 511 of
the pass's block in order. It therefore consumes every sample of every block that is not
dropped exactly once and in order, across block boundaries, holds and overruns.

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
band's commands are executed one after the other in queue order. After a core reset the
scheduler takes its first command 32 cycles after the core has left reset, so commands
queued earlier return their results correspondingly later. A host command and a loop
command presented in the same cycle are queued loop first. Commands are written
into the context SRAM only in cycles the engine does not use, and a command never delays
the engine.

Every executed command produces a result, shown in ``REG_CMD_STATUS`` + 4 x band (status,
opcode, channel, source and a 16-bit count of executed commands). A rejected command
changes nothing, increments ``REG_CMD_REJECTS`` + 4 x band and sets interrupt bit
``IRQ_REJECT_LSB`` + band. The loop processor's commands carry the channel's generation,
and one whose generation does not match is dropped with status STALE and counted in
``REG_STALE_DROPS`` (host commands carry none). A dropped command still produces a
result with status STALE, which advances the count in ``REG_CMD_STATUS`` and counts in
``LOOP_RESULT_ERRORS``.

.. list-table::
   :header-rows: 1

   * - Command
     - Register
     - Accepted in
     - Effect
   * - WRITE
     - lane 0, 2, 3, 8, 40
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
     - CL phase request (see *CL phase requests*)
   * - OVERLAY
     - ``CH_OVERLAY``
     - active, parked
     - overlay phase request (see *Overlay phase requests*)
   * - READ
     - lane read
     - any state
     - returns one context lane

Statuses are OK (0), BAD_STATE (1), BAD_VALUE (2), BUSY (3), STALE (4) and UNSUPPORTED
(5). A command in a state not listed is rejected with BAD_STATE. When a command breaks
several rules, the first check in this order decides its status: STALE, UNSUPPORTED
(the undefined opcodes 11 to 15, which only the loop port can carry), a lane that cannot
be written or read (BAD_VALUE), BAD_STATE, BUSY, then the value checks (BAD_VALUE). STALE
is not a reject and leaves ``REG_CMD_REJECTS`` and its interrupt alone. The loop
processor uses only its reserved entries. The result of INIT and SLEW is given when the
slew engine starts, so software waits for the parked state in ``CH_STATUS`` before it
relies on the new context.

Park and disable take effect only outside the channel's slot. A channel that is in the
engine (from the start of its context load to the end of its store) goes to parking and
reaches parked, or disabled, right after its store. A channel that is not in the engine
changes state at once. A disable of an initializing or slewing channel sets the disable
pending bit, and the channel becomes disabled, with its generation incremented, when the
operation ends. PARK of a parked channel is accepted and does nothing.

ENABLE and every move to disabled clear the channel's pending, replaced, overrun and
disable pending bits. INIT clears the pending, replaced and overrun bits.

INIT and SLEW use the band's one slew engine and are rejected with BUSY while it works on
another channel. SLEW with N of 2^24 or more is rejected with BAD_VALUE.

A WRITE is checked before it is written. A WRITE of CFG that changes the profile field of
a channel that has been active since its ENABLE gives BAD_STATE, decided at the state
check ahead of BUSY and the value checks (see *Signal changes*). A violation of any check
below gives BAD_VALUE.

- CFG: reserved bits 31:20 zero, dump period legal for the selected profile as it is
  active at that moment, dither shift at most 8.
- Correlator lanes: reserved bits zero and each offset in -512 to 512.
- INIT lanes and lane 40: bits 31:27 zero, and in Weil mode the w and p ranges of
  *Channel settings in Weil mode*.
- Correlator lanes: the subcarrier rules of *Subcarriers*.
- Lanes 1, 9, 10 and 11 are written only by START and NCO, and a WRITE to them is
  BAD_VALUE.

A write to a lane from 12 to 39 or above 40 is refused by the host port with SLVERR and
never becomes a command.

Context
~~~~~~~

A channel's context is ten 128-bit words, each made of four 32-bit lanes, and lane 40.
Lane l of word w is lane number 4w + l of the channel window. Lane 40 holds the pilot
arm's Weil parameters (see *Channel settings in Weil mode*) and is stored outside the ten
words. Words 0 to 2 are written only by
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
       (signed, 1/256 chip), arm 11 (0 data, 1 pilot), kind 12 (0 point, 1 gated),
       BOC(1,1)-only 13 (see *Subcarriers*)
   * - 9
     - PEND_CARRIER
     - pending carrier rate
   * - 10
     - PEND_CODE
     - pending code rate
   * - 11
     - PEND_BLOCK
     - effective block 15:0 of the pending update, code move 17:16 (see *Code moves*)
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

The engine, the slew engine's write-back and the commands share the one port of the
context SRAM. The engine always has it, and the other two start only in cycles the
sequencer leaves free and never overlap, so none of them waits on or corrupts another.
Each READ returns one lane. Two READs of an active channel can fall on either side of
one of its slot stores, so lanes read by separate READs may belong to different blocks.
Firmware that needs a consistent set of an active channel's phases uses the measurement
latch (see *Measurement latch*).

The dump period rule: with period_ms the profile's code period in milliseconds, a dump
period of d milliseconds is legal when 1 <= d <= 20 and d divides period_ms or period_ms
divides d. With period 20 (L2C) that allows 1, 2, 4, 5, 10 and 20. With period 1 (C/A,
L5) it allows every d from 1 to 20.

NCO updates
~~~~~~~~~~~

An NCO command carries the carrier rate (``REG_CMD_ARG0``), the code rate
(``REG_CMD_ARG1``), the effective block E (the data written to ``CH_NCO``, bits
15:0) and a code move in bits 17:16 (see *Code moves*). It writes lanes 9 to 11 and sets the channel's pending bit. If the pending bit was
already set, the earlier update is replaced and the replaced flag is set.

When an active channel's context is loaded for the pass over block b and the pending bit
is set with (b - E) mod 2^16 < 2^15, the pending rates are promoted. Phase advances from
the first sample of block b onward use them, so the phase used by that first sample is
still the one advanced at the old rate. If b is not E in its low 16 bits, the update is
late. The pending bit is cleared. The replaced flag travels with the pending update, and
the first dump after the promotion reports the late and replaced flags of the update it
promoted. An update that reaches the context after the channel was loaded for block E is
therefore applied at block E+1 and reported late.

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
  chip 2 of the code period and the generator millisecond count is 5 (5 modulo
  ``ms_chips`` for ``ms_chips`` from 1 to 5).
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

CL phase requests
~~~~~~~~~~~~~~~~~

A CL phase request sets the CL code of a tracking L2C channel to one of the 75 phases
that are aligned with CM, at a CM epoch that firmware names. We use it for the CM-to-CL
handover, where the CM code phase is known and the CL phase must be searched over 75
candidates without disturbing the CM track.

Each band has one CL entry. The slew engine computes the CL state for the requested
phase into the entry, the scheduler sends the entry to the engine with every slot of the
channel, and the engine installs it at the first CM chip of the named epoch. Tracking
goes on while the state is computed and installed, and the slew engine is free for INIT
and SLEW as soon as the state is computed.

Command
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Command
     - Register
     - Accepted in
     - Action
   * - CL_PHASE
     - ``CH_CL_PHASE``
     - active, parked
     - computes the CL state for phase j, installs it at epoch E

The data written to ``CH_CL_PHASE`` holds the phase and the epoch.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 6:0
     - phase j, 0 to 74
   * - 15:7
     - must be zero
   * - 31:16
     - epoch count E

The checks follow the usual order. A channel that is not active or parked gives
BAD_STATE, so a request during a disable (parking with disable pending, or disabled) is
refused. A request while the slew engine works on INIT, SLEW or another CL state, or
while the band's entry is computing or waiting, gives BUSY. A phase above 74, a nonzero
bit 15:7 or a channel whose profile is in Weil mode gives BAD_VALUE. The result is given when the slew engine starts, as for INIT.

CL state of phase j
^^^^^^^^^^^^^^^^^^^

The CL state of phase j is LFSR 0 and its short-cycle counter after 20,460 j composite
chips from the generator reset (every LFSR at its initial state, counters, millisecond
count, parity and secondary indices at 0). On the L2C profile this is 10,230 j CL clocks
from the initial state, with counter 0 at 10,230 j. The slew engine computes it at eight
chips a cycle in 2 + ceil(20,460 j / 8) cycles, which is at most 189,257 cycles (0.36 ms)
for phase 74.

Epoch count and install
^^^^^^^^^^^^^^^^^^^^^^^

The epoch count E is the epoch field of the dump that ends the integration in which the
CM epoch falls. It counts dumps since activation (the block number until the first dump)
and is held in the channel's context, so the engine compares it at no cost.

The engine installs the entry at the first step of the generator that clocks LFSR 1 with
its counter at 0, which on L2C is the first CM chip of a CM period. The install happens
only in a slot whose epoch count, after activation, equals E. At that step LFSR 0 and
counter 0 take the entry, and CL is not clocked on that slot, so the next CL chip is chip
0 of the requested phase.

- Dumps fall on millisecond marks, and a CM period is 20 ms, so exactly one integration in
  every 20 ms holds a CM epoch. It is the integration whose dump falls on the first chip
  of the CM period.
- With a dump period of 20 ms every integration holds one, and E is the epoch field of the
  next dump that firmware wants CL to start after.
- The CM epoch is generated two chips before the prompt reaches it, so the late and
  early correlators see the new CL chips just before that dump.

Until the first dump after activation the epoch count holds the start block, and an entry
is judged against that value like any other count. Firmware therefore makes a request
after the first dump. PARK followed by START activates the channel again and restarts the
epoch count, and a waiting entry of that channel is judged against the restarted count. A
request while the entry waits gives BUSY, so firmware discards the entry by DISABLE and
ENABLE before it requests again. While the channel stays parked, its waiting entry keeps
every CL and overlay request of the band BUSY.

Outcome
^^^^^^^

The state of the band's entry is shown in ``CH_STATUS`` bits 18:16 of the channel that
made the last CL request of the band, and as 0 for every other channel. It stays until
the next CL request of the band.

.. list-table::
   :header-rows: 1

   * - Value
     - State
     - Meaning
   * - 0
     - none
     - no CL request of this channel is the band's last
   * - 1
     - computing
     - the slew engine computes the state
   * - 2
     - waiting
     - the state is ready and is sent with every slot of the channel
   * - 3
     - installed
     - the engine installed the state at epoch E
   * - 4
     - late
     - the channel stored an epoch count past E without the install
   * - 5
     - discarded
     - the channel's generation changed before the install

A state that is not ready when its CM epoch passes is reported late, and so is a request
whose epoch had passed when it was made. If the channel's generation changes in the
cycle in which the install is seen, the entry is reported discarded. An epoch count counts as past E when (count - E)
mod 2^16 is from 1 to 2^15 - 1. Firmware then requests again for a later epoch. A
DISABLE or ENABLE of the channel while the entry is computing or waiting discards it.
The slew engine finishes a computation whose entry was discarded or found late, and the
result is dropped.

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
(``ms_chips``, 1,023 or 10,230 for the GPS signals) and the code period in milliseconds.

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
   index with a non-zero length increments, or becomes 0 if it was the length minus one.
5. P toggles.

The generator millisecond count, the short-cycle counters and the secondary indices wrap
at their field widths. A secondary index past bit 19 reads 0. A generator millisecond
count at or above ``ms_chips`` (possible only after a profile change) runs on to its
14-bit wrap without a millisecond end. A secondary index at or above its length (possible
only after a profile change) likewise counts on at each millisecond end to its 5-bit wrap.
With ``ms_chips`` 0 a millisecond ends only at the 14-bit wrap of the generator
millisecond count, every 16,384 chips.

A profile may use any ``ms_chips`` from 0 to 16,383. Values 1 to 7 slow SLEW to one chip a
cycle (see *Init and slew*), and in Weil mode the code length fixes the value (see *Weil
mode*). Small values are also limited by the spacing of one channel's dumps (see
*Dumps*).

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
   change across the chip edge before window entry e + 2. Otherwise it is 0. A point
   correlator on a BOC or TMBOC arm also takes the subcarrier sign of *Subcarriers*.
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

The engine takes at most one dump of a channel in a slot. Firmware therefore keeps the
dump epochs of one channel at least 512 samples apart, which for a dump period of d
milliseconds and a code rate r needs d x ``ms_chips`` x 2^32 / r >= 512, with ``ms_chips``
0 counted as 16,384. With the GPS chip rates a millisecond is 20,460 samples on every
profile of *Code generator*. The engine holds two records and drains each as four 128-bit
beats. It never stalls.

Activation at block b clears the accumulators, counts and flags, sets the started flag
and puts the low 16 bits of b in the epoch field. A promotion or overrun in the same slot
is then flagged as usual. The first dump after activation therefore
carries the partial integration from the first sample of block b, the started flag and
the block actually started. The epoch field of later dumps counts dumps since activation,
starting at 1.

Weil codes, subcarriers and L1C
-------------------------------

An L1C channel is an L1 channel like any other. It runs on the L1 engine and its 20.46
Msps stream, set up through a code profile in Weil mode and its context. The signal
facts are those of IS-GPS-800, *Navstar GPS Space Segment/User Segment L1C Interfaces*,
section 3.2.2 (ranging codes, overlay code) and section 3.2.1 (TMBOC and BOC(1,1)
modulation). Both L1C components are 10,230-chip codes at 1.023 Mcps, so a code period is
10 ms. Each is a length-10,223 Weil code with a 7-chip pad. The data component is
BOC(1,1) with one 100 sps symbol a code period, and the pilot is TMBOC with a 1,800-bit
overlay code at one bit a code period. Only the L1 engine has the code table, so only L1
channels can use a Weil profile.

Legendre table
~~~~~~~~~~~~~~

The L1 engine holds one table of 16,384 bits in a single-port SRAM. Bit k of the table is
bit k mod 32 of table word k >> 5. For a Weil length N, firmware loads bit k with L(k mod
N) for k from 0 to N + 63, where L is the Legendre sequence of the prime N: L(0) = 0, and
for k from 1 to N - 1, L(k) = 1 if k is a square modulo N and 0 otherwise. The 64 bits past
N repeat bits 0 to 63. N may be at most 16,320. L1C uses N = 10,223.

Firmware reaches the table through the table page (``REG_TABLE_BASE``), which the L1 band
serves.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - TABLE_INDEX
     - RW
     - word index 8:0
   * - +0x04
     - TABLE_DATA
     - RW
     - table word TABLE_INDEX, then TABLE_INDEX advances by one modulo 512
   * - +0x08
     - TABLE_STATUS
     - RO
     - busy 0: a write to TABLE_DATA would be refused now

A read of TABLE_DATA returns the word and advances the index. A write stores the word
and advances the index. While any L1 channel that is not disabled has a profile in Weil
mode (the profile in its CFG lane, as the profile page is active at that moment), a write
to TABLE_DATA is refused with SLVERR, stores nothing and leaves the index unchanged, so
no pass ever reads a table that is changing. Reads are always served. The engine has
the SRAM first, so a read waits for a cycle the engine leaves free and completes within
the unit register bus limit of ``ML_UREG_TIMEOUT`` cycles. A write to TABLE_STATUS is
ignored with OKAY. After a core reset TABLE_INDEX is 0 and the table contents are
unknown.

Weil mode
~~~~~~~~~

A profile is in Weil mode when either bit of its WEIL register's arm field is set. The
WEIL, TMBOC and OVERLAY registers extend the profile page (see *Profile page*).

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - WEIL (+0x2C)
     - 1:0
     - Weil arms, bit 0 the data arm and bit 1 the pilot arm
   * - 
     - 3:2, 5:4
     - modulation of the data arm and of the pilot arm: 0 BPSK, 1 BOC(1,1), 2 TMBOC, 3
       acts as BPSK
   * - 
     - 7:6
     - overlay select: bit 6 overlay LFSR 0, bit 7 overlay LFSR 1, XORed into the pilot
   * - 
     - 14:8
     - pad chips, chip j of the pad in bit 8 + j
   * - 
     - 29:16
     - Weil length N
   * - TMBOC (+0x30)
     - 31:0
     - TMBOC slot mask bits 31:0, bit s set for a BOC(6,1) slot s
   * - OVERLAY (+0x34)
     - 0
     - TMBOC slot mask bit 32
   * - 
     - 26:16
     - overlay length, 0 for no cut

The modulation fields apply to every profile, in Weil mode or not. For L1C, firmware sets
both arms in Weil mode, the data arm BOC(1,1) and the pilot TMBOC with slots 0, 4, 6 and 29
in the mask, overlay select 1 (or 3 for a satellite whose overlay is the sum of two
LFSRs), pad 0x16 (the chips 0, 1, 1, 0, 1, 0, 0), N = 10,223, overlay length 1,800,
``ms_chips`` 1,023, code period 10 ms, both arm slot masks 3 and no secondary codes.

In Weil mode the code length is N + 7 chips, which must equal ``ms_chips`` times the code
period. The three LFSRs are not clocked per chip and their restart bits have no effect.
LFSR 0 and 1 serve as the overlay generators (see *Overlay*), and an arm that is not a
Weil arm has reference 0.

Channel settings in Weil mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel on a Weil profile takes its code parameters from its configuration lanes. Each
arm has a Weil index w and an insertion index p.

.. list-table::
   :header-rows: 1

   * - Lane
     - Name
     - Contents in Weil mode
   * - 2
     - INIT0
     - overlay LFSR 0 initial state 10:0, taps 21:11
   * - 3
     - INIT1
     - overlay LFSR 1 initial state 10:0, taps 21:11
   * - 8
     - INIT2
     - data arm w 12:0, p 26:13
   * - 40
     - WEIL
     - pilot arm w 12:0, p 26:13

Lane 40 is written and read like the other configuration lanes (WRITE accepted in
disabled and parked, bits 31:27 zero). It is kept apart from the channel's ten words, in
lane c mod 4 of context array word 240 + c / 4, so every channel's context still fits the
256-word array. When the channel's profile is in Weil mode, a WRITE of lane 8 or 40 also
needs w from 1 to N - 1 (and at most 8,191, the 13-bit field) and p from 1 to N, with N
of the profile as active at that moment, or it gives BAD_VALUE. The other lanes keep their meaning.

Chips of a Weil arm
~~~~~~~~~~~~~~~~~~~

Chip t of a Weil arm, for t from 0 to N + 6, is the pad chip t - (p - 1) when p - 1 <= t
<= p + 5. Otherwise it is L(u) XOR L((u + w) mod N), with u = t when t < p - 1 and u =
t - 7 when t > p + 5. A chip bit 0 gives +1 and 1 gives -1, as for the LFSR arms.

The generator keeps the code index T of window entry 0 (the chip two before the prompt)
and the TMBOC slot of that chip, T mod 33 for L1C, in word 5 of the context.

.. list-table::
   :header-rows: 1

   * - Word 5 bits
     - Field in Weil mode
   * - 10:0
     - overlay LFSR 0 state (LFSR 0 field, bits 26:11 zero)
   * - 37:27
     - overlay LFSR 1 state (LFSR 1 field)
   * - 67:54
     - T, code index of window entry 0
   * - 73:68
     - TMBOC slot of window entry 0
   * - 91:81
     - overlay count (counter 0 field)

In Weil mode every bit of word 5 outside these fields is 0. A slot at or above 33 runs on
to its 6-bit wrap, and T at or above N + 7 is not defined. The generator millisecond
count, slot parity, secondary indices and the dump millisecond count run as in LFSR mode.
Each composite chip that the generator produces in Weil mode,
with code index t = T + 5 modulo N + 7 and slot s = the slot of entry 0 plus 5 modulo 33,
is made as follows.

1. If t is 0, the overlay is clocked (see *Overlay*), unless an overlay entry is
   installed at this step.
2. For each arm a with bit P of its slot mask set, the sign is -1 if the arm's secondary
   code bit is 1 (as in LFSR mode), negated again for the pilot arm when the profile's
   overlay select is not 0 and the overlay bit is 1. For a Weil arm the reference is the
   sign times the chip t of that arm. An arm whose slot mask bit is clear, or that is
   not a Weil arm, has reference 0.
3. The chip enters the window at entry 4 with both references, the millisecond start mark
   and its TMBOC flag, bit s of the TMBOC mask.
4. T and the slot of entry 0 advance by one (modulo N + 7 and 33). The generator
   millisecond count, parity and secondary indices step as in LFSR mode.

In Weil mode the window lane (word 4, bits 120:96) stores the sign of each entry, not its
reference: 01 for +1, 11 for -1, 00 for an arm with reference 0. The engine forms the
references of entries 0 to 4 when it loads the context, as sign times chip T + e, and
stores the signs back at the end of the slot. The TMBOC flag of entry e is bit (slot of
entry 0 + e) mod 33 of the mask. So the slew engine, which never reads the table, can
leave a correct window.

Subcarriers
~~~~~~~~~~~

Each correlator forms its reference from the chip reference of its window entry and a
subcarrier sign at its own position. With p = f + o + d as under *Sample processing* and
q = p mod 256, the position inside the chip in 1/256 chip, a point correlator on an arm of
modulation m takes the entry's reference times

- 1 for BPSK,
- the BOC(1,1) sign, -1 when bit 7 of q is 1 and +1 otherwise,
- on a TMBOC arm, the BOC(6,1) sign when the entry's TMBOC flag is set and the
  correlator's BOC(1,1)-only bit is clear, and the BOC(1,1) sign otherwise. The BOC(6,1)
  sign is -1 when floor(3q / 64) is odd, the parity of the twelfths of a chip, and +1
  otherwise.

q is taken from p before the entry clamp, so a correlator clamped to entry 0 or 4 still
sees its own subcarrier position. Gated correlators use no subcarrier. In LFSR mode every
window entry's TMBOC flag is clear, so a TMBOC arm acts as BOC(1,1). Only the L1 engine
forms subcarrier signs, so on L2 and L5 every modulation correlates as BPSK.

A WRITE of a correlator lane is refused with BAD_VALUE when a correlator is gated on an
arm of modulation 1 or 2, or has its BOC(1,1)-only bit (bit 13 of its field) set on an
arm whose modulation is not 2. The rule reads the arm modulation fields of the channel's
profile as active at that moment, on every band, so on L2 and L5 a gated correlator on
an arm of modulation 1 or 2 is refused too.

Overlay
~~~~~~~

The overlay generators are Galois LFSRs of 11 stages that take their taps and initial
states from INIT0 and INIT1 of the channel. They are clocked once at each primary epoch
(step 1 of the chip rule above). A clock steps both. When the overlay count plus one equals
the profile's overlay length, both take their initial states and the count becomes 0.
Otherwise each takes the Galois step of its own taps and the count increments (modulo
2,048 when the length is 0). The overlay bit is the XOR of bit 0 of the selected states.

After INIT the overlay is at its initial states with count 0, and the code period that
starts at chip 0 uses overlay bit 0. Overlay bit k of the channel is the bit after k
clocks from the initial states.

Overlay phase requests
~~~~~~~~~~~~~~~~~~~~~~

An overlay phase request sets the overlay of a tracking channel to bit k at a primary
epoch that firmware names, without disturbing the track. Firmware computes k from GPS
time. It is served exactly like a CL phase request and shares the band's one entry and
the status field in ``CH_STATUS`` bits 18:16.

.. list-table::
   :header-rows: 1

   * - Command
     - Register
     - Accepted in
     - Action
   * - OVERLAY
     - ``CH_OVERLAY``
     - active, parked
     - computes the overlay state for bit k, installs it at epoch E

The data written to ``CH_OVERLAY`` holds bit index k in 10:0 (bits 15:11 zero) and the
epoch count E in 31:16. The checks follow the usual order. A channel that is not active
or parked gives BAD_STATE. BUSY is given as for CL_PHASE. A channel whose profile is not in
Weil mode, a nonzero bit 15:11, or k at or above a nonzero overlay length gives
BAD_VALUE. The result is given when the slew engine starts.

The slew engine computes the overlay states and count after k clocks from the initial
states in 2 + ceil(k / 8) cycles, at most 227 cycles for k = 1,799, into the entry (state
0 in entry bits 26:0, the count in 51:32, E in 79:64, state 1 in 106:96). The engine
installs the entry at the first generator step that produces chip 0 in a slot whose
epoch count, after activation, equals E. At that step the overlay takes the entry
instead of being clocked, so the code period that starts there uses bit k. The states
none, computing, waiting, installed, late and discarded and their rules are those of
*CL phase requests*, with the primary epoch in place of the CM epoch. With a 10 ms dump
period every integration ends on a primary epoch, and E is the epoch field of the dump
after which firmware wants bit k. Once ``CH_STATUS`` shows the entry installed, firmware
tells the loop program through the channel's X3 word, as the loop program's note sets
out, and the program then moves from Costas to the PLL on the wiped pilot.

INIT and SLEW in Weil mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

INIT of a channel on a Weil profile makes chips 0 to 4 of the code period without
clocking the overlay at chip 0. It leaves T = 0, the slot of entry 0 at 0 and the overlay
at its initial states with count 0 (bit 0), so the prompt is chip 2 and the generator
millisecond count is 5. Every other field is set as in LFSR mode.

SLEW N advances the channel by N chips exactly as N generator steps of the chip rule
would, with T modulo N + 7, the slot modulo 33, the overlay clocked at each chip 0, and
the window signs, marks, millisecond and dump millisecond counts of the last five chips.
It runs at eight chips a cycle and adds N to the integrated chip count, as in LFSR mode.

Code moves
~~~~~~~~~~

An NCO command may carry a code move in bits 17:16 of its data (the PEND_BLOCK lane): 0
none, 1 half a chip ahead (the code phase gains half a chip), 3 half a chip back. Value 2
gives BAD_VALUE. When the update is promoted, on time or late, the code rate used for
every sample of the block of the promotion is the new code rate plus 2^22 (ahead) or
minus 2^22 (back), modulo 2^32.
The stored active rate is the new rate without the move. A block of 512 samples thus
moves the code by exactly 2^31 fraction units, half a chip, while the generator, its
streams, the slot and the overlay only ever advance and the integrated chip count stays
the integral of the rates used. A move is part of its update. An update that replaces it
before promotion removes it (the replaced flag is set), unless it carries a move itself.

Signal changes
~~~~~~~~~~~~~~

A channel changes its signal only under a new generation. A WRITE of CFG whose profile
field differs from the channel's present one is accepted in the disabled state, and in the
parked state only while the channel has not been active since its last ENABLE. Otherwise
it gives BAD_STATE. A channel that has tracked under its generation therefore goes
through DISABLE and ENABLE, which increments the generation, before its profile changes,
so a dump, mailbox entry, command or soft value of the old signal is dropped as stale.
Firmware writes the channel's loop mode before the channel's first START under the new
generation. A profile page commit that changes a
profile in use by a channel that is not disabled changes that channel's code at the next
pass, and firmware avoids it.

When requests meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - TABLE_DATA write while an L1 channel on a Weil profile is not disabled
     - SLVERR, nothing written, index unchanged
   * - TABLE_DATA write in the cycle in which a CFG WRITE puts a parked channel on a
       Weil profile
     - the two are ordered by the unit register bus and the command processor: the write
       is refused if the CFG WRITE completed before the write's check, stored otherwise.
       Firmware loads the table before it sets any channel on a Weil profile
   * - TABLE_DATA read while the engine loads a Weil channel
     - waits for a free cycle, at most ``ML_UREG_TIMEOUT`` cycles
   * - OVERLAY while the band's entry computes or waits, or while the slew engine works
     - BUSY (one entry a band for CL and overlay)
   * - CL_PHASE while an overlay entry computes or waits
     - BUSY
   * - two NCO commands for the same effective block, one with a move
     - the later replaces the earlier with the replaced flag, and only its own move
       applies
   * - NCO command with a move promoted late
     - the move applies to the block of the promotion, the dump reports late
   * - correlator lane WRITE during the channel's own pass
     - used from the next context load, as for every correlator lane

Loop processor
--------------

The loop processor ``ml_loop`` closes the carrier and code loops of all 72 channels.
Every dump that an engine emits is placed in a one-entry mailbox of its channel and the
band and channel are queued. The processor takes the queue in order and runs one routine
for each dump, selected by the mode of the channel. A routine reads the dump, updates the
channel's loop state in the data RAM and sends commands, acquisition jobs, soft values and
status records to the other units. It executes one instruction a cycle from a writable
control store.

Programmer's model
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
     - Contents
   * - control store
     - 2,048 words of 32 bits
     - the program, loaded by the host
   * - register file
     - 32 registers of 32 bits (``r0`` to ``r31``)
     - ``r0`` reads as 0 and ignores writes, the others keep their values across
       routines
   * - data RAM
     - 2,048 words of 32 bits
     - loop state of every channel, global constants, acquisition results
   * - product register P
     - 48 bits, signed
     - multiplier accumulator
   * - CORDIC results CX, CY, CZ
     - 32 bits each
     - results of VEC, ROT and DIV, CZ also the angle input of ROT
   * - special registers
     - see the table below
     - dump identity, effective block, AUX, job words
   * - flag A
     - 1 bit
     - accepted (1) or refused (0) by the latest unit instruction

The processor starts a routine with the flag A at 0. The registers, P and the CORDIC
results are not initialized by a dispatch and keep the values the previous routine left.

Data RAM layout
~~~~~~~~~~~~~~~

Data RAM address bits 10:9 select the band, bits 8:4 the channel and bits 3:0 the word,
so channel c of band b owns the 16 words at 512 b + 16 c. Addresses with band 3 (0x600
to 0x7FF) and channel numbers 24 to 31 of each band belong to no channel and are free for
the program, except the acquisition area below.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Contents
   * - 512 b + 16 c
     - MODE
     - routine selection 3:0, abort flag 31 (set by the hardware), other bits free for
       the program
   * - 512 b + 16 c + 1 to + 15
     -
     - loop state, owned by the program
   * - 0x780 + 8 j + k
     - acquisition result
     - result word k (0 to 4) of the latest loop job with a job field of j modulo 16

The MODE word is read when the channel's dump is dispatched. Its bits 3:0 give the
control-store address at which the routine starts, so addresses 0 to 15 of the control
store normally hold jumps to the routines.

When an acquisition result arrives on ``acq_loop_valid``, its bits 32k + 31 to 32k are
written to data RAM word 0x780 + 8 (job mod 16) + k for k from 0 to 4, with the job taken
from result bits 23:16. The five writes take five cycles and go ahead of every other use
of the data RAM. Words 5 to 7 of each slot are not written. The program can clear word 0
after reading a slot and test the record type in its bits 3:0 (6 when a result is
present). Two results must arrive at least six cycles apart.

Dump mailbox
~~~~~~~~~~~~

The mailbox holds one 512-bit dump for each of the 72 channels. Every dump of every
engine is offered to it, whether or not the channel has raw logging set. A dump is
accepted only if its channel's entry is empty and the channel is not the one the
processor is serving, and a dump naming a channel above 23 is never accepted. Beats 0 to
3 are written as they arrive. After beat 3 the entry is full and the band and channel are
queued, unless that channel is already in the queue. A dump that is not accepted is
dropped as a whole. It increments ``LOOP_MAILBOX_DROPS`` and pulses interrupt bit 2. The
engines are never stalled, and the three bands may deliver beats in the same cycle.

The queue holds up to 72 references and is served in order whenever the processor is
running and idle. A reference whose entry is no longer full is discarded without a count.
Otherwise the processor reads beat 0 of the entry. If the generation in the dump header
differs from the channel's present generation, the entry is emptied, ``loop_stale_event``
pulses (the host adds it to ``STALE_DROPS``) and ``LOOP_STALE`` increments. Otherwise
the MODE word is read and the routine starts. The entry stays full until the routine
ends, so its dump can be read at any time during the routine.

The present generation of each channel is taken from ``chan_event_valid`` and
``chan_event_generation`` and is 0 after reset. A generation event empties the channel's
entry. If the entry was full and not in service, the dump counts as stale as above. A
dump whose beats are still arriving at the event, or whose beat 3 arrives in the cycle
of the event, completes into the entry and is counted as stale when it is dispatched.
Each band writes only its own 24 entries, so beats of two bands never meet on one entry. A
routine already running for that channel finishes, and its commands carry the old
generation, so the scheduler drops them as STALE.

Dump words
~~~~~~~~~~

``DRD rd, k`` reads dump word k (0 to 15), which is record bits 32k + 31 to 32k of the dump
being served. The fields are those of the dump record in *Records*. An accumulator is
extracted with one EXT instruction from two dump words. Accumulator m (m = 2j for the
in-phase and m = 2j + 1 for the quadrature accumulator of correlator j) starts at record
bit 80 + 27m, so it is ``EXTS rd, rlow, rhigh, p, 27`` with rlow holding word w and rhigh
holding word w + 1.

.. list-table::
   :header-rows: 1

   * - m
     - w
     - p
   * - 0, 1, 2, 3
     - 2, 3, 4, 5
     - 16, 11, 6, 1
   * - 4, 5, 6, 7
     - 5, 6, 7, 8
     - 28, 23, 18, 13
   * - 8, 9, 10, 11
     - 9, 10, 10, 11
     - 8, 3, 30, 25
   * - 12, 13, 14, 15
     - 12, 13, 14, 15
     - 20, 15, 10, 5

Accumulator 15 lies wholly in word 15, so any register (``r0``) can be given as rhigh.

Instruction encoding
~~~~~~~~~~~~~~~~~~~~

Every instruction is one 32-bit word. The fields are the same for every opcode, and an
instruction uses only those it names.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - 31:26
     - op
     - opcode
   * - 25:21
     - rd
     - destination register
   * - 20:16
     - rs
     - first source register
   * - 15:11
     - rt
     - second source register (also store data)
   * - 10:0
     - imm11
     - unsigned 11-bit immediate, branch target, or sub-fields as stated
   * - 15:0
     - imm16
     - 16-bit immediate of the I-type instructions, overlapping rt

Fields that an instruction does not use are ignored. An opcode not listed below is
illegal and halts the processor. All arithmetic is two's complement and wraps at 32 bits
unless saturation is stated. ``sx`` is sign extension and ``zx`` zero extension to 32
bits.

Instruction set
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Op
     - Assembly
     - Operation
   * - 0x00
     - ``nop``
     - nothing
   * - 0x01
     - ``add rd, rs, rt``
     - rd = rs + rt
   * - 0x02
     - ``sub rd, rs, rt``
     - rd = rs - rt
   * - 0x03
     - ``and rd, rs, rt``
     - rd = rs AND rt
   * - 0x04
     - ``or rd, rs, rt``
     - rd = rs OR rt
   * - 0x05
     - ``xor rd, rs, rt``
     - rd = rs XOR rt
   * - 0x06
     - ``sll rd, rs, rt``
     - rd = rs << rt[4:0]
   * - 0x07
     - ``srl rd, rs, rt``
     - rd = rs >> rt[4:0], zero fill
   * - 0x08
     - ``sra rd, rs, rt``
     - rd = rs >> rt[4:0], sign fill
   * - 0x09
     - ``slt rd, rs, rt``
     - rd = 1 if rs < rt as signed numbers, else 0
   * - 0x0A
     - ``sltu rd, rs, rt``
     - rd = 1 if rs < rt as unsigned numbers, else 0
   * - 0x0B
     - ``min rd, rs, rt``
     - rd = the smaller of rs and rt, signed
   * - 0x0C
     - ``max rd, rs, rt``
     - rd = the larger of rs and rt, signed
   * - 0x0D
     - ``abs rd, rs``
     - rd = \|rs\|, and 0x7FFFFFFF for rs = 0x80000000
   * - 0x10
     - ``addi rd, rs, imm``
     - rd = rs + sx(imm16)
   * - 0x11
     - ``andi rd, rs, imm``
     - rd = rs AND zx(imm16)
   * - 0x12
     - ``ori rd, rs, imm``
     - rd = rs OR zx(imm16)
   * - 0x13
     - ``xori rd, rs, imm``
     - rd = rs XOR zx(imm16)
   * - 0x14
     - ``lui rd, imm``
     - rd = imm16 << 16
   * - 0x15
     - ``slli rd, rs, n``
     - rd = rs << imm16[4:0]
   * - 0x16
     - ``srli rd, rs, n``
     - rd = rs >> imm16[4:0], zero fill
   * - 0x17
     - ``srai rd, rs, n``
     - rd = rs >> imm16[4:0], sign fill
   * - 0x18
     - ``slti rd, rs, imm``
     - rd = 1 if rs < sx(imm16) as signed numbers, else 0
   * - 0x19
     - ``extu rd, rs, rt, p, n`` and ``exts rd, rs, rt, p, n``
     - the n bits (1 to 32) starting at bit p (0 to 31) of the 64-bit value {rt, rs},
       zero extended (extu) or sign extended (exts). imm11 holds p in 4:0, n mod 32 in
       9:5 (0 stands for 32) and 1 for exts in bit 10
   * - 0x20
     - ``ld rd, [rs + imm]``
     - rd = data RAM word (rs + imm11) mod 2048
   * - 0x21
     - ``st rt, [rs + imm]``
     - data RAM word (rs + imm11) mod 2048 = rt
   * - 0x22
     - ``ldc rd, k``
     - rd = word imm11[3:0] of the channel's own 16 words
   * - 0x23
     - ``stc rt, k``
     - word imm11[3:0] of the channel's own 16 words = rt
   * - 0x24
     - ``drd rd, k``
     - rd = dump word imm11[3:0]
   * - 0x25
     - ``mfs rd, s``
     - rd = special register imm11[4:0]
   * - 0x26
     - ``mts s, rs``
     - special register imm11[4:0] = rs, ignored for a read-only or undefined one
   * - 0x28
     - ``mul rs, rt``
     - P = rs[17:0] x rt[17:0], both signed
   * - 0x29
     - ``mac rs, rt``
     - P = P + rs[17:0] x rt[17:0]
   * - 0x2A
     - ``msu rs, rt``
     - P = P - rs[17:0] x rt[17:0]
   * - 0x2B
     - ``mfp rd, n``
     - rd = bits 31:0 of P >> imm11[5:0] with sign fill
   * - 0x2C
     - ``vec rs, rt``
     - CORDIC vectoring of x = rs, y = rt
   * - 0x2D
     - ``rot rs, rt``
     - CORDIC rotation of x = rs, y = rt by the angle in CZ
   * - 0x2E
     - ``div rs, rt``
     - CZ = rs x 2^16 / rt, see *CORDIC*
   * - 0x30
     - ``cmd op, lane, rs, rt``
     - channel command with opcode imm11[3:0] and lane imm11[9:4], sets A
   * - 0x31
     - ``nco rs, rt``
     - NCO command with carrier rate rs and code rate rt, sets A
   * - 0x32
     - ``job``
     - acquisition job from JOB0 to JOB5, sets A
   * - 0x33
     - ``soft rs, kind``
     - soft value rs[15:0] of kind imm11[1:0], sets A
   * - 0x34
     - ``rec rs, rt``
     - loop status record, sets A
   * - 0x35
     - ``jal rd, target``
     - rd = address of the next instruction, then jump to imm11
   * - 0x36
     - ``jr rs``
     - jump to rs[10:0]
   * - 0x37
     - ``end``
     - end of the routine
   * - 0x38
     - ``beq rs, rt, target``
     - jump to imm11 if rs = rt
   * - 0x39
     - ``bne rs, rt, target``
     - jump to imm11 if rs differs from rt
   * - 0x3A
     - ``blt rs, rt, target``
     - jump to imm11 if rs < rt, signed
   * - 0x3B
     - ``bge rs, rt, target``
     - jump to imm11 if rs >= rt, signed
   * - 0x3C
     - ``jmp target``
     - jump to imm11
   * - 0x3D
     - ``ba target``
     - jump to imm11 if A is 1
   * - 0x3E
     - ``bna target``
     - jump to imm11 if A is 0

Opcodes 0x0E, 0x0F, 0x1A to 0x1F, 0x27, 0x2F and 0x3F are illegal. ``mts`` writes CZ,
AUX and JOB0 to JOB5 only.

Special registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Access
     - Contents
   * - 0
     - CHANNEL
     - RO
     - channel 4:0, band 6:5 and generation 11:8 of the dump being served
   * - 1
     - EFFBLOCK
     - RO
     - bits 15:0 are the dump's block field plus 8, modulo 2^16
   * - 2
     - EPOCH
     - RO
     - bits 15:0 are the dump's epoch field
   * - 3
     - CX
     - RO
     - CORDIC result x
   * - 4
     - CY
     - RO
     - CORDIC result y
   * - 5
     - CZ
     - RW
     - CORDIC angle or quotient
   * - 6
     - AUX
     - RW
     - data of ``cmd``, code error of ``rec``
   * - 7
     - CYCLES
     - RO
     - cycles since the routine started, as defined under *Cycle limit*
   * - 8 to 13
     - JOB0 to JOB5
     - RW
     - job words of ``job``
   * - 14
     - MODE
     - RO
     - the MODE word as read at dispatch
   * - 15
     - FLAGS
     - RO
     - A in bit 0

Undefined special registers read as 0. AUX, CZ and JOB0 to JOB5 are 0 after reset and
keep their values across routines.

Unit instructions
~~~~~~~~~~~~~~~~~

``cmd``, ``nco``, ``job``, ``soft`` and ``rec`` never wait for a receiver. Every loop
output port has a one-word output slot, and commands have one slot a band. A unit
instruction puts its word into the slot and sets A to 1 if the slot is empty or the
receiver takes the slot's word in that cycle. Otherwise it sets A to 0, nothing is sent
and ``LOOP_REFUSALS`` increments. The program then leaves its state so that the work is
done again at the channel's next dump, because the processor never retries by itself.

From the cycle after the instruction the slot drives the word with its valid until the
receiver takes it in a cycle in which valid and ready are both high. Valid and data come
from registers and never depend on the ready of the same cycle. An accepted word is
delivered even if the processor stops or halts meanwhile, and only a core reset empties
the slots.

A word keeps the generation of its dump while it waits. If the channel's generation
changes meanwhile, the scheduler drops a command as STALE and the symbol path drops a soft
value as stale, while a job still runs and the program discards its result by the
generation tag (see *Acquisition*). A job or an NCO update can also be taken after the
time it names, and is then treated as late (status LATE for a job, a late update for
``nco``). A unit instruction in the cycle in which its routine is aborted sends nothing
and is not counted as a refusal (see *Cycle limit*). A core reset cuts off a status
record whose beats 1 to 3 are still leaving, and the host's intake, which is in the same
reset, keeps no part of it.

``cmd`` and ``nco`` go to the command queue of the band of the dump being served
(``loop_cmd_valid`` and ``loop_cmd_data`` slice b, taken with ``loop_cmd_ready`` of that
band). The command word has the source bit 1, the channel and generation of the dump,
arguments 0 and 1 from rs and rt, and the data (argument 2) from AUX for ``cmd``.
``nco`` sends opcode CMD_NCO with lane 0 and the data EFFBLOCK, so the update takes
effect at the dump's block plus 8, or late if it waits in the slot past that block (see
*NCO updates*). ``cmd`` accepts any opcode, and the scheduler rejects or executes it.
An update with a code move (see *Code moves*) is therefore sent as ``cmd`` with opcode NCO,
lane 0 and AUX holding the effective block in bits 15:0 and the move in bits 17:16. The
scheduler's result returns on ``loop_result_valid``. Results with a status other than OK
are counted in ``LOOP_RESULT_ERRORS`` and are otherwise not visible to the program.

``job`` sends JOB0 to JOB5, as they stand when it executes, on ``loop_job_data`` (JOB0 in
bits 31:0), taken with ``loop_job_ready``. ``soft`` sends ``soft_data`` with the value
rs[15:0], the epoch field, generation, channel and band of the dump and the kind, taken
with ``soft_ready``.

``rec`` emits a loop status record (type 2) on the loop record port. Beat 0 waits in the
slot and leaves in the first cycle that follows a cycle with ``loop_record_ready`` high,
and beats 1 to 3 follow in the next three cycles. The loop's intake at the host lowers
its ready only after taking one of the loop's records, so beat 0 never meets it low. A
``rec`` that finds beat 0 still waiting is refused, and a ``rec`` that executes while a
record is being sent waits until the cycle after its beat 3.

.. list-table::
   :header-rows: 1

   * - Record bits
     - Field
     - Source
   * - 3:0
     - type
     - 2
   * - 14:4
     - band, channel, generation
     - the dump being served
   * - 23:16
     - routine status (the loop program puts the routine in 19:16 and the latest code
       move in 21:20)
     - rs[7:0]
   * - 31:24
     - lock flags
     - rs[15:8]
   * - 47:32
     - C/N0 estimate, 1/256 dB-Hz
     - rs[31:16]
   * - 79:48
     - carrier frequency error
     - rt
   * - 111:80
     - code error
     - AUX
   * - 15 and 511:112
     - zero
     -

Timing and hazards
~~~~~~~~~~~~~~~~~~

Every instruction issues in one cycle, and the results of one instruction are visible to
the next in program order. The hardware interlocks every hazard, so a program never
needs padding for correctness. The following cost extra cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Extra cycles
   * - taken branch, ``jmp``, ``jal``, ``jr``
     - 2
   * - use of the result of ``ld``, ``ldc`` or ``drd`` by the next instruction
     - 1
   * - ``mfp`` after ``mul``, ``mac`` or ``msu``
     - until 5 cycles after the last multiply issued
   * - ``vec``, ``rot``, ``div``, reading CX, CY or CZ, or ``mts`` to CZ while the CORDIC works
     - until it is done, 31 cycles after ``vec`` or ``rot`` and 49 after ``div``
   * - ``rec`` while a record is being sent
     - until the cycle after its beat 3, which is 5 cycles after the previous ``rec`` when
       its beat 0 left at once
   * - ``ld``, ``st``, ``ldc`` or ``stc`` in a cycle taken by an acquisition result or a
       host access
     - 1 for each such cycle
   * - ``drd`` in a cycle in which the band's engine writes a beat
     - 1 for each such cycle

Multiplies issue one a cycle, and a chain of ``mac`` runs at full rate. The first
instruction of a routine executes in routine cycle 3 (see *Cycle limit*). A routine that
executes E instructions, counting ``end``, with B taken branches and S stall cycles
therefore reports ``LOOP_LAST_CYCLES`` = 3 + E + 2B + S. Routines served back to back
start ``LOOP_LAST_CYCLES`` + 8 cycles apart, which is the cost of a dispatch.

Multiplier
~~~~~~~~~~

The operands are the low 18 bits of rs and rt as signed numbers. The 36-bit product is
sign extended to 48 bits and written to, added to or subtracted from P, which wraps at
48 bits. ``mfp rd, n`` returns bits n + 31 to n of P with the sign of P filling above bit
47, for n from 0 to 63.

CORDIC
~~~~~~

Angles are in units of 2^-32 of a full cycle, so 0x40000000 is a quarter turn and an angle
wraps at 32 bits. The CORDIC works on 36-bit signed values X and Y and a 32-bit angle Z.
The table A_i = round(2^32 atan(2^-i) / (2 pi)) for i = 0 to 29 is 536870912,
316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245, 2670163,
1335087, 667544, 333772, 166886, 83443, 41722, 20861, 10430, 5215, 2608, 1304, 652,
326, 163, 81, 41, 20, 10, 5, 3, 1. Shifts of X and Y are arithmetic (floor).

``vec rs, rt``
   X = 4 rs and Y = 4 rt. If X < 0, X and Y are negated and Z = 0x80000000, otherwise
   Z = 0. Then for i = 0 to 29, with X' = X >> i and Y' = Y >> i taken before the step:
   if Y >= 0 then X = X + Y', Y = Y - X' and Z = Z + A_i, else X = X - Y', Y = Y + X' and
   Z = Z - A_i.

``rot rs, rt``
   X = 4 rs, Y = 4 rt and Z = CZ. If bits 31 and 30 of Z differ, X and Y are negated and
   Z = Z - 0x80000000. Then for i = 0 to 29: if Z as a signed number is >= 0 then
   X = X - Y', Y = Y + X' and Z = Z - A_i, else X = X + Y', Y = Y - X' and Z = Z + A_i.

After ``vec`` and ``rot``, CX = sat(X >> 2), CY = sat(Y >> 2) and CZ = Z, where sat
limits to -2^31 to 2^31 - 1. ``vec`` thus gives the angle of (rs, rt) in CZ and
1.6467602 times its magnitude in CX. ``rot`` turns (rs, rt) counter-clockwise by the
angle and scales it by the same gain.

``div rs, rt``
   With q = floor(\|rs\| x 2^16 / \|rt\|), CZ = q if rs and rt have the same sign (0
   counting as positive) and -q otherwise. If rt is 0 or q exceeds 2^31 - 1, q is taken
   as 2^31 - 1. CX and CY are unspecified after ``div``.

Cycle limit
~~~~~~~~~~~

A routine starts in the cycle its first instruction is fetched (CYCLES 0). The first
instruction executes three cycles later, so an ``mfs`` of CYCLES as the first instruction
reads 3. The routine ends in the cycle ``end`` executes. ``LOOP_LAST_CYCLES`` takes the count of that cycle plus one and
``LOOP_MAX_CYCLES`` the largest such value. If ``LOOP_LIMIT`` is not 0, the routine is
aborted in the cycle in which CYCLES equals ``LOOP_LIMIT``, even if ``end`` would have
executed in it, so a routine completes only if ``LOOP_LAST_CYCLES`` would be at most
``LOOP_LIMIT``. Every instruction that executed before takes full effect, and none after
it does. The entry is emptied, bit 31 of the channel's MODE word is set (read, modify and
write of the word as it is then), ``LOOP_ABORTS`` increments, ``LOOP_ABORT_CHANNEL`` takes
the band and channel and interrupt bit 0 pulses. The processor then goes on with the
queue. Multiplies and CORDIC operations in flight complete and their results stay
visible to the next routine.

Halt and restart
~~~~~~~~~~~~~~~~

Only an illegal opcode or a fetch from a control-store address at or above
``LOOP_PROG_SIZE`` halts the processor, and only when that instruction would execute,
so a fetch past a taken branch is harmless. The routine is abandoned with its entry
emptied, ``LOOP_CTRL`` bit 0 clears, ``LOOP_STATUS`` records the cause and the address,
and interrupt bit 1 pulses. The mailbox keeps accepting dumps while the processor is
halted or stopped, until entries are full.

Software restarts the processor by writing 1 to ``LOOP_CTRL`` bit 0, which also clears
the halted bit, the halt cause and the halt address. A halt in the cycle in which a write to
``LOOP_CTRL`` takes effect wins, so the processor stops with the halted bit, cause and
address recorded. Writing 0 stops it after the
routine in progress, if any, has ended. The processor is stopped after reset.

A core reset stops the processor, empties the mailbox and the queue, sets every present
generation to 0 and returns every register of the page to its reset value. The control
store and the data RAM keep their contents, which are unknown after power-up, so software
loads both and sets ``LOOP_PROG_SIZE`` before it sets the run bit.

Host access
~~~~~~~~~~~

The control store is written and read through ``LOOP_CS_ADDR`` and ``LOOP_CS_DATA`` only
while the processor is stopped (``LOOP_STATUS`` bit 2). An access to ``LOOP_CS_DATA``
otherwise returns SLVERR and changes nothing, including the address. The data RAM is
reached through ``LOOP_DATA_ADDR`` and ``LOOP_DATA_DATA`` at any time. A host access is
served ahead of the processor, which loses one cycle if it needed the data RAM in that
cycle. Each access to a data register, read or write, increments its address register
modulo 2,048 when it completes without error. A data RAM access by the host and a store
of the program to the same word in neighbouring cycles take effect in the order they are
served, so software changes a MODE word only while the channel is disabled or the
processor is stopped.

Register page
~~~~~~~~~~~~~

The loop page is 0x0600 to 0x06FF. Counters are 32 bits and saturate.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x600
     - LOOP_CTRL
     - RW
     - 0
     - bit 0 run
   * - 0x604
     - LOOP_STATUS
     - RO
     - 0x4
     - bit 0 busy (a dispatch or routine in progress), bit 1 halted, bit 2 stopped (not
       busy and run clear), halt cause 5:4 (1 illegal opcode, 2 illegal address), halt
       address 26:16
   * - 0x608
     - LOOP_LIMIT
     - RW
     - 1200
     - cycle limit 15:0, 0 for none
   * - 0x60C
     - LOOP_PROG_SIZE
     - RW
     - 0
     - control-store words in use 11:0, at most 2,048
   * - 0x610
     - LOOP_CS_ADDR
     - RW
     - 0
     - control-store address 10:0
   * - 0x614
     - LOOP_CS_DATA
     - RW
     - 
     - control-store word at LOOP_CS_ADDR
   * - 0x618
     - LOOP_DATA_ADDR
     - RW
     - 0
     - data RAM address 10:0
   * - 0x61C
     - LOOP_DATA_DATA
     - RW
     - 
     - data RAM word at LOOP_DATA_ADDR
   * - 0x620
     - LOOP_DISPATCHES
     - RO
     - 0
     - routines started
   * - 0x624
     - LOOP_ABORTS
     - RO
     - 0
     - routines aborted by the cycle limit
   * - 0x628
     - LOOP_ABORT_CHANNEL
     - RO
     - 0
     - channel 4:0 and band 6:5 of the latest abort
   * - 0x62C
     - LOOP_MAILBOX_DROPS
     - RO
     - 0
     - dumps dropped at the mailbox
   * - 0x630
     - LOOP_STALE
     - RO
     - 0
     - mailbox entries dropped as stale
   * - 0x634
     - LOOP_REFUSALS
     - RO
     - 0
     - unit instructions refused
   * - 0x638
     - LOOP_RESULT_ERRORS
     - RO
     - 0
     - loop command results with a status other than OK
   * - 0x63C
     - LOOP_LAST_CYCLES
     - RO
     - 0
     - cycles of the latest routine that ended, 15:0
   * - 0x640
     - LOOP_MAX_CYCLES
     - RO
     - 0
     - largest LOOP_LAST_CYCLES since reset, 15:0
   * - 0x644
     - LOOP_QUEUE
     - RO
     - 0
     - references in the dispatch queue, 7:0

``LOOP_PROG_SIZE`` values above 2,048 are taken, and read back, as 2,048. Writes to the
control store and the data RAM set bits 38:32 of the RAM word to 0, and they are never
read.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit of IRQ_STATUS
     - ``loop_irq_event``
     - Event
   * - 18
     - 0
     - a routine was aborted by the cycle limit
   * - 19
     - 1
     - the processor halted
   * - 20
     - 2
     - a dump was dropped at the mailbox

Assembly syntax
~~~~~~~~~~~~~~~

``scripts/ml_loop_asm.py`` turns a source file into the control-store image, a text file
with one word a line as eight hexadecimal digits, from address 0 to the highest address
used. Gaps are filled with ``nop``. The number of lines is the value for
``LOOP_PROG_SIZE``.

- One instruction or directive a line. A comment starts with ``;`` or ``#`` and runs to
  the end of the line. Mnemonics, register and special register names are not case
  sensitive.
- A label is a name followed by a colon, alone or before an instruction, and stands for
  the address of the next instruction. Names are letters, digits and underscores, not
  starting with a digit.
- Registers are ``r0`` to ``r31``. Special registers are named ``channel``,
  ``effblock``, ``epoch``, ``cx``, ``cy``, ``cz``, ``aux``, ``cycles``, ``job0`` to
  ``job5``, ``mode`` and ``flags``, or given by number.
- An expression is a number (decimal, ``0x`` hexadecimal or ``0b`` binary, with an
  optional minus sign), a label, a constant, or such terms joined by ``+`` and ``-``.
  Command opcodes may be written by name (``write``, ``enable``, ``disable``, ``park``,
  ``init``, ``slew``, ``start``, ``nco``, ``cl_phase``, ``read``, ``overlay``) and soft kinds as
  ``prompt``, ``data_power`` and ``pilot_power``.
- ``.equ name, expression`` defines a constant. ``.org expression`` continues at that
  address, which must not be below the current one. ``.word expression`` places a raw
  word.
- Memory operands are ``[rs + expression]``, ``[rs - expression]``, ``[rs]`` or
  ``[expression]`` (base ``r0``).
- An immediate that does not fit its field is an error, as is a duplicate label, an
  unknown name or a second instruction at one address. ``addi`` and ``slti`` take -32,768
  to 32,767, ``andi``, ``ori``, ``xori`` and ``lui`` take 0 to 65,535.

A small example::

    .equ KP, 0x1200
    .org 0
            jmp  pll            ; mode 0
    .org 16
    pll:    drd  r1, 2          ; I0 low word
            drd  r2, 3
            exts r3, r1, r2, 16, 27
            ldc  r4, 1
            addi r4, r4, KP
            mts  aux, r3
            nco  r4, r0
            bna  done
            stc  r4, 1
    done:   end

Acquisition
-----------

The acquisition unit ``ml_acq`` runs one job at a time. A job captures a snapshot of one
band into SRAM and searches it with the FFT unit ``ml_fft`` over a set of Doppler bins
and 2,048 lags. A result record goes to the acquisition ring and, for jobs of the loop
processor, to the loop. Constants are in ``ml_acq.vh``.

Every search correlates segments of the snapshot with a replica of 1,023 consecutive
composite chips at two samples a chip (2,046 points), zero-padded to 4,096 points. Three
modes are built:

- C/A (mode 0) uses the same 1,023 chips for every 1 ms segment. Each segment of a bin
  gets its own inverse transform, and the powers of N segments are summed.
- Aided CM (mode 1) covers one 20 ms CM period of L2C on band 1 with 20 segments.
- Aided L5 (mode 2) covers one 1 ms L5 code period on band 2 with 10 segments, taken from
  the 20.46 Msps tracking stream so that a lag step is half an L5 chip. A job can repeat
  this for N milliseconds, each captured on its own predicted code epoch, and sum their
  powers.

In the aided modes the replica of each segment continues the chip stream of the previous
one. The segment products of a bin are summed coherently in the frequency domain, and the
bin gets one inverse transform per millisecond.

Job words
~~~~~~~~~

A job is six 32-bit words, JOB0 to JOB5. The host writes them to the job registers and
posts them, and the loop processor presents them on ``loop_job_data`` with JOB0 in bits
31:0. Reserved bits are ignored and read back as 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - JOB0
     - 1:0
     - band
     - 0 L1, 1 L2, 2 L5, 3 rejected
   * - JOB0
     - 3:2
     - mode
     - 0 C/A, 1 aided CM, 2 aided L5, 3 rejected
   * - JOB0
     - 5:4
     - profile
     - code profile of the replica
   * - JOB0
     - 6
     - arm
     - 0 data arm, 1 pilot arm
   * - JOB0
     - 7
     - now
     - 1 starts the snapshot at the next sample, 0 at the start index
   * - JOB0
     - 15:8
     - job
     - tag copied to the record
   * - JOB0
     - 20:16
     - channel
     - tag copied to the record
   * - JOB0
     - 24:21
     - generation
     - tag copied to the record
   * - JOB0
     - 29:25
     - noncoherent
     - number of coherent sums accumulated in power, N
   * - JOB1
     - 26:0
     - initial state 0
     - initial state of LFSR 0
   * - JOB1
     - 31:27
     - coherent
     - coherent length in milliseconds
   * - JOB2
     - 26:0
     - initial state 1
     - initial state of LFSR 1
   * - JOB3
     - 12:0
     - initial state 2
     - initial state of LFSR 2, upper bits 0
   * - JOB3
     - 26:13
     - code phase
     - chips generated and discarded before the replica starts
   * - JOB3
     - 31:27
     - drift
     - signed, change of the millisecond spacing of mode 2 in 2^-5 tracking samples,
       ignored in modes 0 and 1
   * - JOB4
     - 19:0
     - first bin
     - carrier rate of bin 0, signed, in 2^-24 cycles a snapshot sample
   * - JOB4
     - 31:20
     - spacing
     - rate step between bins, signed, in 2^-20 cycles a snapshot sample
   * - JOB5
     - 23:0
     - start
     - low 24 bits of the stream index of the first snapshot sample, a tracking sample
       index in modes 1 and 2
   * - JOB5
     - 30:24
     - bins
     - number of Doppler bins, B

The carrier rate of bin k, in 2^-32 cycles a snapshot sample, is
r_k = (2^8 first + 2^12 k spacing) mod 2^32 with both fields sign-extended. A signal at
+f Hz is matched by a rate of +f / fs x 2^32, with fs the sample rate of the snapshot's
stream. One unit of the first bin field is 0.122 Hz at 2.046 Msps and 1.22 Hz at
20.46 Msps, so 250 Hz spacing on the acquisition stream is written as 128 (249.8 Hz).

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - C/A (0)
     - aided CM (1)
     - aided L5 (2)
   * - band
     - 0, 1 or 2
     - 1
     - 2
   * - snapshot stream
     - acquisition, 2.046 Msps
     - acquisition, 2.046 Msps
     - tracking, 20.46 Msps
   * - coherent, N
     - 1, 1 to 20
     - 20, 1
     - 1, 1 to ``ACQ_L5_NONCOHERENT_MAX`` (10)
   * - bins B
     - 1 to ``ACQ_BINS_MAX`` (64)
     - 1 to ``ACQ_AIDED_BINS_MAX`` (5)
     - 1 to ``ACQ_AIDED_BINS_MAX`` (5)
   * - profile ``ms_chips``
     - 1,023
     - 1,023
     - 10,230
   * - segments G
     - N
     - ``ACQ_CM_SEGMENTS`` (20)
     - ``ACQ_L5_SEGMENTS`` (10)
   * - snapshot length S
     - 2,046 (N - 1) + 4,096
     - 42,970
     - 22,510 for each millisecond
   * - replica of segment s
     - chips 0 to 1,022
     - chips 1,023 s to 1,023 s + 1,022
     - chips 1,023 s to 1,023 s + 1,022
   * - lag step
     - half a C/A chip
     - half a composite chip (a quarter CM chip)
     - half an L5 chip

In every mode S = 2,046 (G - 1) + 4,096. Chips are counted in the composite stream after
the discarded ``code phase`` chips. An aided CM job therefore spans 20,460 composite
chips, the CM and CL slots of one CM period, and with the data arm selected the CL slots
give reference 0. Each millisecond of an aided L5 job spans the 10,230 chips of one L5
period.

Intake and order
~~~~~~~~~~~~~~~~

The unit holds one job slot. A job enters the slot from the host or from the loop and
stays there until its record has been sent. The unit answers every register request
exactly one cycle after ``acq_reg_request``.

- A host job is taken by a write to POST. The request in cycle t is acted on in cycle
  t+1. If the slot is empty then, the six job registers are copied into the slot and the
  write returns OKAY. If the slot is occupied, the write returns SLVERR and nothing
  changes.
- A loop job is taken in a cycle in which ``loop_job_valid`` and ``loop_job_ready`` are
  both high. ``loop_job_ready`` is high when the slot is empty and no POST is acted on in
  that cycle. It is low during reset and in the first cycle after it.
- So jobs are taken in the order of the cycles in which they enter the slot. A POST
  requested in the same cycle as a loop transfer finds the slot occupied and returns
  SLVERR. A loop job presented in the cycle after a POST request waits for the next
  empty slot.

The job registers can be written at any time. A write after a POST changes only the
registers, never the job already in the slot.

Validation and status
~~~~~~~~~~~~~~~~~~~~~

A job is checked in the order of the table, and the first failing check gives its
status. A job that fails is never started. Its record is sent with the status, the tags,
the start field 0 and every result field 0. A job whose snapshot start has passed
(status 7) is found late while it waits for its start, and a cancelled job (status 8) is
ended during its capture. Both are ended the same way.

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Condition
   * - 0
     - OK
     - search completed
   * - 1
     - BAD_BAND
     - band 3
   * - 2
     - BAD_MODE
     - mode 3, mode 1 with a band other than 1, or mode 2 with a band other than 2
   * - 3
     - NOT_BUILT
     - reserved, never sent
   * - 4
     - BAD_BINS
     - B is 0, above 64 in mode 0, or above 5 in modes 1 and 2
   * - 5
     - BAD_LENGTH
     - mode 0 with coherent not 1 or N outside 1 to ``ACQ_NONCOHERENT_MAX`` (20), mode 1
       with coherent not 20 or N not 1, mode 2 with coherent not 1 or N outside 1 to
       ``ACQ_L5_NONCOHERENT_MAX`` (10)
   * - 6
     - BAD_PROFILE
     - the profile's ``ms_chips`` differs from the mode's value, or the selected arm's
       slot mask is 0
   * - 7
     - LATE
     - the start index of the snapshot (of any millisecond in mode 2) had passed when
       the job began waiting for it
   * - 8
     - CANCELLED
     - a write to CANCEL while a snapshot was capturing or waiting for its start

The profile is read from ``profile_bus`` (profile p in bits ``PBUS_BITS`` p upwards) when
the job is checked and again while the replicas are made. Software must not commit a
change to the job's profile while the job is in the slot.

Snapshot
~~~~~~~~

The snapshot holds S consecutive samples of the job's band b. Modes 0 and 1 take them from
the acquisition stream, on ``acq_valid[b]`` from ``acq_sample[8b+7:8b]`` with index
``acq_index[32b+31:32b]``. Mode 2 takes them from the tracking stream, on
``track_valid[b]`` from ``track_sample[8b+7:8b]`` with index ``track_index[32b+31:32b]``
(the tracking sample count m). The snapshot memory holds up to ``ACQ_SNAPSHOT_SAMPLES``
(43,008). A marked sample (I code -8, gap or blank) is stored and counts as one sample,
and its value in the search is zero.

Each sample presented while the unit waits has a position u, and D = (u - start) mod 2^24.
In modes 0 and 2, u is the low 24 bits of the sample's index. In mode 1, u is
(10 k) mod 2^24 for acquisition sample k, the tracking sample count of the first of the
ten tracking samples it is formed from (see *CIC acquisition stream*), so the start of an
aided CM job is named in tracking samples. With W = 10 in mode 1 and W = 1 in modes 0 and
2:

- with now set, snapshot sample 0 is the first sample of the stream presented after the
  job was checked, whatever its D,
- otherwise it is the first sample with D below W, and a sample with D from W to
  2^23 - 1 ends the job with status LATE.

The record reports the low 24 bits of the index of snapshot sample 0 (of millisecond 0 in
mode 2). That is an acquisition index k in modes 0 and 1 and a tracking sample index in
mode 2.

Placement on a code epoch
^^^^^^^^^^^^^^^^^^^^^^^^^

The aided searches apply no secondary code and no data symbol, so a coherent window should
run from one code epoch to the next. The job names the epoch it predicts from the aiding.
With T the tracking sample count at which the predicted epoch arrives (CM chip 0 of a CM
period in mode 1, chip 0 of an L5 period in mode 2), the job sets start = T - 10,240 in
mode 1 and start = T - 1,024 in mode 2, and a code phase that makes replica chip 0 the
chip of that epoch. The epoch then lies near lag 1,024, and the coherent window of lag t
covers snapshot samples t to t + 2,046 G - 1, exactly one CM period or one L5 period.
In mode 1 the snapshot starts at the first acquisition sample that begins at or after
start, so the epoch lies at lag 1,024 - (10 k - start) / 10 for a perfect prediction,
between 1,023.1 and 1,024.

Milliseconds of an aided L5 job
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A mode 2 job with N above 1 captures N snapshots one after the other into the same
memory, millisecond n from 0 to N - 1, and searches each before the next is captured.
Millisecond n waits for its start

- s_0 = start, or with now set, the low 24 bits of the index of the first sample of
  millisecond 0,
- s_n = (s_0 + ``ACQ_L5_SPACING`` n + floor((n drift + 16) / 32)) mod 2^24 for n from 1,
  with ``ACQ_L5_SPACING`` = 61,380 (three L5 periods) and drift the signed JOB3 field, so
  the drift is rounded to whole samples with halves up.

The unit starts waiting for millisecond n + 1 within four cycles after the last power
of millisecond n has been accumulated. The now bit applies to millisecond 0 only, and every
later millisecond waits with the rule above for its s_n, including the LATE rule. Every
millisecond captures S = 22,510 samples, and its snapshot sample j is the sample whose
index is s_n + j in its low 24 bits.

Drift follows the code Doppler. To keep every millisecond on a code epoch, the job sets
drift to 32 (3 P - 61,380) rounded to an integer, with P the predicted length of an L5
period in tracking samples (20,460 with no code Doppler). The range -16 to 15 covers
code Doppler of about 8 ppm either way.

Code spectrum
~~~~~~~~~~~~~

The replicas of a job come from one run of the code generator. It follows the *Code
generator* rules of the engine with the job's profile and the three initial states, with
every short-cycle counter, the millisecond count M and the slot parity P starting at 0.
Secondary codes are not applied. The first ``code phase`` composite chips are generated
and discarded. Each following composite chip i (i from 0) gives the reference R_i of the
job's arm (+1, -1 or 0, zero where the arm's slot bit is clear).

Mode 0 makes one replica, from chips 0 to 1,022. Modes 1 and 2 make one replica for each
segment s from 0 to G - 1, from chips 1,023 s to 1,023 s + 1,022, so the generator runs on
without restarting between segments. Replica point j of segment s is

- re = ``ACQ_REPLICA_LEVEL`` (16,384) x R_(1,023 s + (j >> 1)) and im = 0 for j below
  2,046,
- 0 for j from 2,046 to 4,095.

Each replica is loaded into ``ml_fft`` and transformed forward, giving Xc with exponent Ec.
From the 8,192 components v of Xc (both parts of every point) the unit forms the OR of
v XOR (v >>> 15), whose highest set bit is at position L (L = -1 if the OR is 0). With
s_c = max(0, L - 6), the stored code spectrum is, for each component,

- c = clamp((v + h) >>> s_c, -127, 127), with h = 2^(s_c - 1) for s_c above 0 and h = 0
  for s_c = 0.

The code scale of the replica is x = Ec + s_c. Mode 0 does not use it.

Window wipe-off and product
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every mode forms the products below for each bin k and segment m. Window (m, k) uses
snapshot samples 2,046 m to 2,046 m + 4,095.

Wipe-off
   For window point j the phase is phi_j = (j r_k) mod 2^32 in mode 0, so the phase
   restarts at every window. In modes 1 and 2 it is phi_j = ((2,046 m + j) r_k) mod 2^32,
   so the phase runs on across the snapshot. With q = phi_j[31:27], a = q mod 8 and the
   quadrant n = q >> 3, let T = (64, 61, 56, 49, 41, 30, 19, 6), c = T[a] and s = T[7 - a].
   (C, S) is (c, s), (-s, c), (-c, -s) or (s, -c) for n = 0, 1, 2, 3. With I and Q the
   sample levels (0 for a marked sample), the loaded point is re = 16 (I C + Q S) and
   im = 16 (Q C - I S).

Forward transform and product
   The window is transformed forward, giving Xf with exponent Ef. For each point, with
   the code spectrum (cr, ci) of segment m's replica (of the job's one replica in mode 0),
   the product is re = (Xf.re cr + Xf.im ci + 128) >>> 8 and
   im = (Xf.im cr - Xf.re ci + 128) >>> 8, which always fits 16 bits. This is Xf times
   the conjugate code spectrum.

C/A search
~~~~~~~~~~

In mode 0 the bins are searched in order k = 0 to B - 1, and within a bin the segments
m = 0 to N - 1.

Inverse transform and power
   The product is transformed inverse, giving Y with exponent Ei. Lag t, from 0 to
   2,047, is output point t, and its power is p_t = Y_t.re^2 + Y_t.im^2 (unsigned, up to
   2^31). A peak at lag t means that the replica's first sample lines up with snapshot
   sample 2,046 m + t. Lags 2,046 and 2,047 repeat lags 0 and 1 one code period later.

Exponent alignment
   The segment exponent is e = Ef + Ei. The reference e0 is the segment exponent of bin 0,
   segment 0. Each power is shifted by d = 2 (e - e0) - ``ACQ_POWER_GUARD`` (10): for d
   of 0 or above, w = min(p 2^d, 2^32 - 1), and for d below 0, w = p >> -d (0 when -d
   is 32 or more).

Accumulation
   Segment 0 of a bin sets A_t = w, and each later segment sets
   A_t = min(A_t + w, 2^32 - 1). After segment N - 1, A_t is the bin's power at lag t.

Aided search
~~~~~~~~~~~~

Modes 1 and 2 sum the products of the G segments of each bin before any inverse
transform. Every result below depends only on the segment order m = 0 to G - 1 within a
bin, and the bins are reported as if searched in order k = 0 to B - 1. In mode 2 the
steps from the code spectrum to the bin powers are done for each millisecond n in turn,
on that millisecond's snapshot. The replicas of every millisecond are made again from
the job's code phase, so they hold the same chips.

Sum alignment
   The product exponent of window (m, k) is f = Ef + x, with x the code scale of
   segment m. The reference F is f of segment 0, bin 0 (of the same millisecond in
   mode 2). With d = f - F, each product component p gives w = p 2^d for d of 0 or above
   and w = floor(p / 2^-d) for d below 0.

Frequency-domain sum
   Segment 0 (of every millisecond in mode 2) sets Z_k = clamp(w) for every component,
   and each later segment sets
   Z_k = clamp(Z_k + w), where clamp limits to -2^18 to 2^18 - 1 (``ACQ_SUM_BITS``, 19).
   Both parts of all 4,096 points of a bin are summed this way.

Inverse transform
   After the last segment, the 8,192 components v of Z_k give the OR of v XOR (v >>> 18),
   whose highest set bit is at position L (L = -1 if the OR is 0). With
   g = max(0, L - 14), point j is loaded as (Z.re >>> g, Z.im >>> g), which fits 16 bits,
   and transformed inverse, giving Y with exponent Ei. The bin exponent is
   e = F + g + Ei.

Power and alignment
   Lag t, from 0 to 2,047, is output point t with p_t = Y_t.re^2 + Y_t.im^2. The reference
   e0 is the bin exponent of bin 0 (of millisecond 0 in mode 2). Each power is shifted by
   d = 2 (e - e0) - 10 exactly as in mode 0, giving w.

Noncoherent sum
   Mode 1 and millisecond 0 of mode 2 set A_t = w for every bin. Each later millisecond n
   of mode 2 sets A_t = min(A_t + w, 2^32 - 1) for the same bin and lag, in the order
   n = 1 to N - 1. After the last millisecond, A_t is the bin's power at lag t. A job with
   N = 1 is therefore searched exactly as a one-millisecond job.

A peak at lag t means that replica chip 0 (the first chip after ``code phase``) begins at
snapshot sample t (of every millisecond in mode 2). Because every window starts 2,046
samples after the previous one and its replica 1,023 chips later in the stream, the same
lag lines up in all segments.

The saturated flag of the record is set if a min() of the power alignment or
accumulation, or a clamp of the frequency-domain sum, limited its value in any
millisecond.

The sums of a bin are held in a single-port memory. In every segment that adds to Z_k, a
word is read and written back with the new products three cycles later, and reads and
writes take alternate cycles. A read therefore never meets a write, and it always
returns the sum of the earlier segments. The shift d of a window is set when its forward
transform ends and holds until its last product has been added.

Peaks and noise
~~~~~~~~~~~~~~~

The final powers are scanned in the order bin 0 lag 0 to 2,047, then bin 1, and so on.
Four peak entries, sorted by power with entry 0 the largest, start at zero (power, lag
and bin all 0). A cell with power A enters if A is strictly greater than the power of
entry 3. It is placed after every entry whose power is greater than or equal to A, and
the entries below it move down by one, the last one falling out. Equal powers therefore
keep the earlier cell first.

The noise mean is floor(sum of all final A_t of every bin / (2,048 B)), taken over all
cells including the peaks.

Result record (type 6)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - type, 6
   * - 5:4
     - band of the job
   * - 10:6
     - channel tag of the job
   * - 14:11
     - generation tag of the job
   * - 15
     - source: 0 host, 1 loop
   * - 23:16
     - job tag
   * - 27:24
     - status
   * - 33:28
     - e0, limited to 63
   * - 34
     - saturated
   * - 63:40
     - low 24 bits of the stream index of snapshot sample 0
   * - 95:64
     - noise mean
   * - 96 + 64 i + 15 : 96 + 64 i
     - lag of peak i, for i from 0 to 3
   * - 96 + 64 i + 31 : 96 + 64 i + 16
     - bin of peak i
   * - 96 + 64 i + 63 : 96 + 64 i + 32
     - power of peak i

Bits 39:35 and 511:352 are 0. The lag and power of a peak are in the units of A above,
and the true power scales as A x 2^(2 e0 + 10). In mode 0 the code spectrum scale is
common to the job and left out of e0. In modes 1 and 2 e0 includes the code scale of
segment 0 (of millisecond 0 in mode 2). The start field is that of millisecond 0, and
the starts of the later milliseconds follow from it by the rule above.

The record leaves as four beats on four consecutive cycles. It is sent whatever the
level of ``acq_record_ready``, and the ring drops and counts a record whose beat 0 finds
it low. For a loop job, ``acq_loop_valid`` is pulsed in the cycle of beat 0 with record
bits 159:0 on ``acq_loop_data``. The slot is empty from the cycle after beat 3.

Acquisition page
~~~~~~~~~~~~~~~~

The page is 0x0800 to 0x08FF. Other addresses in it return SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00 + 4w
     - JOB0 to JOB5
     - RW
     - 0
     - staged job word w, reserved bits read 0
   * - 0x18
     - POST
     - WO
     - 
     - posts the staged job, data ignored, SLVERR if the slot is occupied
   * - 0x1C
     - STATUS
     - RO
     - 0
     - bit 0 slot occupied, bit 1 capturing (waiting for a start or capturing, in any
       millisecond), bit 2 searching, bits 7:4 status of the last record, bits 15:8 its
       job tag, bit 16 its source
   * - 0x20
     - DONE
     - RO
     - 0
     - records sent with status 0, saturating
   * - 0x24
     - REJECTS
     - RO
     - 0
     - records sent with a status other than 0, saturating
   * - 0x28
     - CANCEL
     - WO
     - 
     - data ignored, ends the job with status CANCELLED if STATUS bit 1 is set in the
       cycle the write is acted on, otherwise no effect

POST and CANCEL read as 0. A CANCEL is acted on one cycle after its request, like a
POST. It is the only way to end a job whose band stream has stopped, short of a core
reset. In mode 2 a CANCEL ends the job while any millisecond waits or captures, and has
no effect while a millisecond is searched. The record of a cancelled or late job carries
start 0 and result fields 0 whatever millisecond it was in, and the powers of the earlier
milliseconds are dropped.

Interrupts
~~~~~~~~~~

``acq_irq_event`` bit 0 (IRQ_STATUS bit 21) pulses in the cycle of beat 0 of a record
with status 0, and bit 1 (bit 22) of a record with any other status.

Reset
~~~~~

A core reset empties the slot, clears the job registers, STATUS and the counters, and
ends any capture or search without a record, in mode 2 also between milliseconds.
Snapshot, code spectrum, sum and accumulation memories are not cleared and are always
written before they are read.

The unit does not see channel states. A loop job whose channel is disabled while it runs
goes on to its record, which carries the job's old generation tag, and the loop program
discards it by that tag. A job whose band stream stops (a front end disabled) waits in
its capture until a CANCEL or a core reset.

Acquisition transform
~~~~~~~~~~~~~~~~~~~~~

``ml_fft`` computes a 4,096-point complex transform, forward or inverse, for
``ml_acq``. It holds two buffers of 4,096 points. Loads write the input buffer and
reads return the result of the most recent transform, so both ports can be used in
the same cycles. A transform reads the input buffer and leaves its contents unknown.
The arithmetic is radix-4 decimation in frequency over six passes with a block
exponent, and it is specified below exactly, so a model written from this section
reproduces every output bit. Constants are defined in ``ml_fft.vh``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and synchronized core reset
   * - ``fft_start``
     - in
     - 1
     - one-cycle pulse that starts a transform, only while ``fft_busy`` is low
   * - ``fft_inverse``
     - in
     - 1
     - valid with ``fft_start``, 0 forward, 1 inverse
   * - ``fft_busy``
     - out
     - 1
     - high from the cycle after ``fft_start`` up to and including the ``fft_done`` cycle
   * - ``fft_done``
     - out
     - 1
     - one-cycle pulse, ``FFT_CYCLES`` (6,204) cycles after ``fft_start``
   * - ``fft_exponent``
     - out
     - 6
     - block exponent E, valid from ``fft_done`` until the next ``fft_start``
   * - ``fft_load_valid``
     - in
     - 1
     - writes one word of the input buffer, only while ``fft_busy`` is low
   * - ``fft_load_address``
     - in
     - 10
     - word a, holding points 4a to 4a+3
   * - ``fft_load_data``
     - in
     - 128
     - point 4a+j in bits 32j+31:32j, I in the low 16 bits and Q in the high 16 bits
   * - ``fft_read_valid``
     - in
     - 1
     - reads one word of the result, only while ``fft_busy`` is low
   * - ``fft_read_address``
     - in
     - 10
     - word a, holding bins 4a to 4a+3
   * - ``fft_read_data``
     - out
     - 128
     - bins 4a to 4a+3, packed as the load data, ``FFT_READ_LATENCY`` (4) cycles after
       the request

All data are signed two's complement and the full 16-bit range is accepted, -32,768
included. ``fft_read_data`` is defined only in the cycle ``FFT_READ_LATENCY`` after a
read. A load or read in the ``fft_start`` cycle is allowed. That load takes part in the
transform, and that read returns the previous result. Loads and reads while
``fft_busy`` is high are ignored. A transform started with no load since reset works on
unknown data.

Passes
^^^^^^

Let x(n), n = 0 to 4,095, be the input buffer, each component an integer. Pass s
(s = 0 to 5) maps x to a new array x' with stride S = 4^(5-s). For every group start g
(a multiple of 4S) and every r from 0 to S-1 it takes the four points
a(l) = x(g + r + lS), l = 0 to 3, and writes z(m) to x'(g + r + mS), m = 0 to 3, as
follows.

1. Shift. The pass has a shift k of 0 to 3 bits (see *Shift rule*). For k > 0 the
   rounding constant c = 2^(k-1) is added to both components of a(0), for k = 0 c is 0.
2. Butterfly. For the forward transform

   - y(0) = a(0) + a(1) + a(2) + a(3)
   - y(1) = a(0) - j a(1) - a(2) + j a(3)
   - y(2) = a(0) - a(1) + a(2) - a(3)
   - y(3) = a(0) + j a(1) - a(2) - j a(3)

   with j a = (-Q, I) for a = (I, Q). The inverse exchanges the formulas of y(1) and
   y(3). These sums are exact.
3. Scaling. Each component v of y(m) becomes floor(v / 2^k), an arithmetic right shift.
   With step 1 this rounds halves upwards. The result is y'(m).
4. Twiddle. With e = m r 4^s, C = round(16384 cos(2 pi e / 4096)) and
   T = round(16384 sin(2 pi e / 4096)), the twiddle w = (wr, wi) is (C, -T) for the
   forward and (C, T) for the inverse transform. e is always below 3,072.
   Rounding is to the nearest integer, and no value falls on a half.
5. Product. With y'(m) = (yr, yi), pr = yr wr - yi wi and pi = yr wi + yi wr exactly,
   z(m) = (floor((pr + 8192) / 16384), floor((pi + 8192) / 16384)).

When e is 0 the twiddle is (16384, 0) and z(m) = y'(m) exactly. This holds for m = 0
and for every point of pass 5.

The result of pass 5 is in digit-reversed order. Element n holds bin k, where the six
base-4 digits of k are those of n in reverse order. The result X satisfies
DFT(x) ~ X 2^E, with E the sum of the six shifts, and the DFT carries no 1/N factor in
either direction (forward kernel e^(-j 2 pi nk/4096), inverse e^(+j 2 pi nk/4096)).

Shift rule
^^^^^^^^^^

The peak P is the largest magnitude \|v\| of any component written to the array that a
pass reads. The shift of the pass is

.. list-table::
   :header-rows: 1

   * - Peak P
     - Shift k
   * - below 4,096
     - 0
   * - 4,096 to 8,191
     - 1
   * - 8,192 to 16,383
     - 2
   * - 16,384 and above
     - 3

For pass s > 0, P is taken over every output of pass s-1. For pass 0, P is taken over
every load accepted since the most recent ``fft_done`` or reset, including a load in the
``fft_start`` cycle. A point loaded and later overwritten still counts, so P can exceed
the peak of the buffer contents. With no such load P is 0.

Ranges
^^^^^^

Under this rule every component of y'(m) lies in -16,384 to 16,384 and every output of
a pass has magnitude at most 23,171. No sum can overflow and the block has no
saturation. E is at most 18. Values are never shifted left, so an input of fewer than
12 bits keeps the resolution of its own integers until it has grown past 4,096.

Symbol path
-----------

The symbol path (``ml_sym``) turns the loop processor's soft values into data bits. It
places every value by the epoch of its dump, finds bit and symbol edges, decodes the
convolutionally coded messages of L2C and L5 with one time-shared K=7 rate-1/2 Viterbi
decoder, and tells C/A from L2C on L2 and coded from uncoded messages. The L1C data
symbols pass through as soft symbols for software to decode. Decoded bits, soft symbols
and detection results leave as records on the dump ring. Constants are in ``ml_sym.vh``.

Modes and dump periods
~~~~~~~~~~~~~~~~~~~~~~

Every channel has a configuration written through ``SYM_CONFIG``: a mode, a short flag
and a quantization shift. The short flag states that the channel dumps every 1 ms. A
configuration that the table does not list, or a write with any of bits 31:8 set, is
refused with SLVERR and changes nothing.

.. list-table::
   :header-rows: 1

   * - Mode
     - Name
     - Bands
     - Dump period
     - Values a symbol
     - Soft kinds used
   * - 0
     - off
     - any
     - any
     - 
     - none
   * - 1
     - C/A bits
     - L1, L2
     - 1 ms (short) or 20 ms aligned to the bits
     - 20 or 1 (one bit)
     - 0
   * - 2
     - L2C CM
     - L2
     - 20 ms (one CM period), short flag 0
     - 1
     - 0
   * - 3
     - L5 I5
     - L5
     - 1 ms with the secondary code not wiped (short), or 10 ms with the secondary
       code wiped by the engine
     - 10 or 1
     - 0
   * - 4
     - L2 detect
     - L2
     - any, with the L2 detect profile, short flag 0
     - 
     - 1 and 2
   * - 5
     - L1C symbols
     - L1
     - 10 ms (one L1C code period), short flag 0
     - 1
     - 0

A value of a kind that its channel's mode does not use, a value for a channel that is
off, and a value for an invalid channel are dropped and counted in ``SYM_IGNORED``.
Kind 3 is always ignored.

Generations
~~~~~~~~~~~

The symbol path keeps every channel's generation from the generation events, all 0
after reset. A value whose generation differs from its channel's is dropped, counted in
``SYM_STALE`` and reported by one ``sym_stale_event`` pulse. An event takes effect at
the edge that ends its cycle, so a value accepted in the same cycle as an event for its
channel is already checked against the new generation.

The channel state carries the generation and mode it was built under. When a value
finds state of another generation or mode, the state is reset before the value is used.
A reset state that had taken a value of an earlier generation counts as stale state
(``SYM_STALE`` and a pulse). ``SYM_STATUS`` reads 0 for a channel whose state is of an
earlier generation. Until a value resets a channel's state, ``SYM_STATUS`` shows that
state under the mode it was built with, also after the configured mode has changed.

The loop processor passes no value for the first dump after activation, because its
epoch field holds the start block and its integration is partial.

Placement by epoch
~~~~~~~~~~~~~~~~~~

Values of kind 0 are placed by their 16-bit epoch. A reset state takes the first value
at its epoch. Afterwards the state expects epoch E, and a value with epoch e gives the
distance d = (e - E) mod 2^16.

.. list-table::
   :header-rows: 1

   * - Distance
     - Outcome
   * - 0
     - the value is placed
   * - 1 to ``SYM_GAP_MAX`` (8)
     - d zero values are placed first, each counted in ``SYM_ERASED``, then the value
   * - 32,768 and above
     - late or repeated value, dropped and counted in ``SYM_LATE``
   * - otherwise
     - the state is reset and takes the value as its first, counted in ``SYM_RESYNCS``

Every placed value, real or zero, advances E by one and is processed as below. A zero
value has no sign. It adds nothing to a sum, counts no transition, and gives an erased
symbol (magnitude 0) where it forms a whole symbol. A lost value therefore costs one
weak or erased symbol and never moves a bit or symbol edge.

Bit sync on C/A
~~~~~~~~~~~~~~~

With 20 ms dumps every value is one bit. With 1 ms dumps a phase counter p runs from 0 at
the first value and wraps at 20. Until sync, a value whose sign differs from the sign of
the previous signed value increments transition bin p. Signs are taken as negative or
not, and zero values neither count nor replace the previous sign. When bin p reaches
``SYNC_THRESHOLD`` the channel is in sync, the value that completed the bin starts a bit,
the histogram is no longer used and ``sym_irq_event[1]`` pulses. The bit is then the sum
of its 20 values, and a sum below zero gives bit 1.

L5 secondary code alignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With 10 ms dumps every value is one symbol. With 1 ms dumps the symbol path finds the
10-chip secondary code (``SYM_SYNC`` bits 25:16, chip i in bit 16 + i). It keeps the
signs of the last 10 values. Their history matches when sign k, counted from the oldest,
equals chip k for every k, or differs from it for every k. Zero values clear the
history. A match that comes exactly 10 values after the previous match increments a
match count, and any other match sets it to 1. A tenth value after a match that does not
match clears the count. When the count reaches ``SYM_SECONDARY_CONFIRM`` (3) the channel
is in sync, the next value starts a symbol and ``sym_irq_event[1]`` pulses. The symbol
is the sum over its 10 values of the value, negated where the chip is 1.

Symbol forming and quantization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A symbol with sum S is quantized to a sign (1 when S is below zero) and a magnitude
a = min(\|S\| >> shift, 7), with the shift from the channel configuration. A symbol made
of one zero value has magnitude 0. Symbols are taken in pairs. The first symbol of a pair
is r1 and the second r2, and each pair is one decoder step.

Viterbi decoder
~~~~~~~~~~~~~~~

The decoder follows the rate-1/2 K=7 code of the reference documents, with generators
G1 and G2 from ``SYM_POLY``. For input bit u and state s (the previous six inputs, the
newest in bit 5), the register r = 64u + s gives the code symbols c1 = parity(r & G1)
and c2 = parity(r & G2), and the next state is r >> 1. A code symbol 1 is sent as a
negative value.

Each channel has 64 path metrics of 8 bits, unsigned, and a normalization value m. A
step with symbols (sign1, a1) and (sign2, a2) computes, for every new state t with
predecessors p0 = 2(t mod 32) and p1 = p0 + 1,

* the branch metric b(p, t) = (c1 != sign1 ? a1 : 0) + (c2 != sign2 ? a2 : 0), with
  c1 and c2 from r = 64 (t >> 5) + p,
* the new metric M'(t) = min(M(p0) + b(p0, t), M(p1) + b(p1, t)) - m,
* the decision D(t) = 1 when M(p1) + b(p1, t) is strictly smaller, else 0 (a tie takes
  p0).

Then m becomes the smallest M' and the best state is the lowest t with that metric. The
first step after a reset of the state uses M = 0 and m = 0. Metrics never exceed 112
inside a step.

Traceback starts from the best state of the step just made. From step n back to step
n - 30 it reads D and moves from state t to 2(t mod 32) + D(t). The bit 5 of the state
reached after these 31 moves is the decoded bit of step n - 31. No bit leaves before 32
steps are stored. Decisions of the last 32 steps of every channel are kept.

Coded and uncoded messages
~~~~~~~~~~~~~~~~~~~~~~~~~~

In modes 2 and 3 the decoder also watches its metric growth. Over a window of
``MESSAGE_STEPS`` steps it sums the normalization values m subtracted (growth G) and the
magnitudes a1 + a2 (magnitude A). At the end of the window the window passes when
both

* G x 2^``CODED_SHIFT`` < A, and
* A >= ``MESSAGE_LEVEL`` x ``MESSAGE_STEPS``.

The second condition keeps a window of weak values from passing. Without it, values of
noise that quantize mostly to 0 and 1 let the decoder find a path with no growth, so a
channel whose signal has gone (for example CM after L2 switches to C/A) stays coded. The
shift of the channel configuration should place the symbols of a tracked signal near the
top of the magnitude range, well above ``MESSAGE_LEVEL`` / 2 on average. A level of 0
turns the condition off. Windows shorter than 24 steps pass uncoded data too often to be
useful, even at full level.

* A pass sets the message result to coded and clears the failure flag.
* A failure shifts the pair phase by one symbol (the last r2 becomes the next r1) and
  restarts the decoder as after a reset of the state, so metrics start from 0, no bit
  leaves for the next 32 steps and the bits collected for the next decoded record are
  discarded. A failure with the failure flag already set makes the result uncoded,
  otherwise it sets the flag.

Every window end sends a detection record. A change of the result pulses
``sym_irq_event[0]`` and discards the bits collected for the next decoded record. While
the result is uncoded, the decoded bits are the symbol signs, one bit per symbol. The
decoder keeps running, so a later pass brings the channel back to coded.

A finished symbol is handled in this order: its sign bit while the result is uncoded,
then the decoder step if it completes a pair, the decoded bit of that step, and last the
window end.

Confirmed bits
~~~~~~~~~~~~~~

A decoded bit is confirmed once the message window in which it leaves the decoder has
passed. The traceback that gives the bit runs through the decisions of the 31 steps
after its own step, so the bit depends on the pair phase of every step up to the one
that outputs it. A window decides the pair phase of its own steps only, and the window
end of a step comes after the decoded bit of that step, so every decoder bit is
unconfirmed when it leaves the decoder.

A window that passes confirms every bit collected for the next decoded record, and a
window that fails discards them. A decoded record gives the number U (0 to 32) of its
bits that left the decoder after the last window end of the channel, or after its state
was reset if no window has ended since. These are its last U bits. Record bits 0 to
31 - U are confirmed and bits 32 - U to 31 are not. C/A bits, symbol signs and
soft symbols do not depend on the pair phase and always have U = 0.

Every unconfirmed bit of a channel left the decoder in its open window. The message
detection record that ends that window has its passed bit set when the bits are
confirmed. When the bit is clear the window failed, and software must drop the bits,
which may have been decoded in the wrong pair phase. A reset of the state (a new
generation, mode or short flag, or a distance above ``SYM_GAP_MAX``) ends the open window
without a record, and its unconfirmed bits are never confirmed.

L1C soft symbols
~~~~~~~~~~~~~~~~

In mode 5 every placed value is one L1C data symbol of 10 ms. Its LDPC and BCH codes
are decoded by software, so the symbol path neither syncs nor decodes. The loop
processor passes the data-arm prompt of each dump, and a value is placed by its epoch
like any other, with a zero value for a missing epoch.

A value v becomes the soft symbol y = sign(v) x min(\|v\| >> shift, 127), an 8-bit two's
complement number from -127 to 127, with the shift of the channel configuration. y has
the sign of v unless \|v\| >> shift is 0, which gives 0, and a missing value gives y = 0,
the erasure. Eight symbols
fill a decoded record with source 3 (see *Records*). Symbols that do not yet fill a
record are lost when the state is reset (new generation, mode or short flag, or a
distance above ``SYM_GAP_MAX``). ``SYM_STATUS`` shows only the started bit
in this mode.

C/A against L2C on L2
~~~~~~~~~~~~~~~~~~~~~

In mode 4 the data-arm powers (kind 1, CM in the detect profile) are summed in P_d and
the pilot-arm powers (kind 2, C/A) in P_c. A power is the value field taken as unsigned.
Both sums are 24 bits wide and stop at 2^24 - 1. Kind 2 values are counted, and when the
count reaches ``POWER_DUMPS`` the window ends with a detection record and the sums and
count clear. The counts of this window and of the message window (see *Coded and
uncoded messages*) are compared for equality, so a limit lowered below a running count
takes effect only after that count has wrapped at 256. Software changes the limits
between windows. The result is C/A when P_c > 2 P_d, L2C when P_d > 2 P_c and undecided
otherwise. A change of the result pulses ``sym_irq_event[0]``. Powers are not placed by
epoch.

Records
~~~~~~~

Decoded records (type 3) carry ``SYM_RECORD_BITS`` (32) bits, or ``SYM_SOFT_SYMBOLS``
(8) soft symbols in mode 5. The epoch field belongs to the first bit or symbol. It is
e + 1 - k, where e is the epoch of the value that completed that bit and k is 64 x
values a symbol for decoded bits, values a bit for C/A bits, values a symbol for symbol
signs and 1 for soft symbols. It is therefore the epoch of the first value of the bit,
of the symbol or of the decoder step.

.. list-table::
   :header-rows: 1

   * - Bits
     - Decoded record field
   * - 31:16
     - epoch of the first bit
   * - 40:32
     - bit count (32), or symbol count (8) for soft symbols
   * - 42:41
     - source: 0 C/A bits, 1 symbol signs, 2 Viterbi decoder, 3 soft symbols
   * - 53:48
     - unconfirmed bits U (0 to 32), the last U bits of the record, 0 for soft symbols
   * - 95:64
     - bits, the first at bit 64 (sources 0 to 2)
   * - 127:64
     - soft symbols (source 3), symbol i (0 to 7) in bits 71 + 8i to 64 + 8i, two's
       complement

Detection records use type 7 (``REC_DETECTION``).

.. list-table::
   :header-rows: 1

   * - Bits
     - Detection record field
   * - 17:16
     - kind: 1 L2 signal, 2 message
   * - 21:20
     - result: for the L2 signal 1 L2C, 2 C/A, 3 undecided; for the message 0 unknown,
       1 coded, 2 uncoded
   * - 24
     - pair phase after the window (message)
   * - 25
     - passed: the window passed and confirms the open window's bits (message)
   * - 47:32
     - epoch of the value that ended the window
   * - 95:64
     - P_d or G
   * - 127:96
     - P_c or A

Both records carry the channel header with the value's generation, and every other bit
is 0. Records are sent whatever ``sym_record_ready`` says. One whose beat 0 meets
``sym_record_ready`` low is dropped and counted by the ring. A value can produce several
records, which leave in the order they were made.

Registers
~~~~~~~~~

The page is 0x0700 to 0x07FF. Other addresses in the page return SLVERR.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset)
   * - 0x0700
     - SYM_POLY
     - RW
     - G1 6:0 (0), G2 14:8 (0)
   * - 0x0704
     - SYM_SYNC
     - RW
     - ``SYNC_THRESHOLD`` 5:0 (16), secondary code 25:16 (0)
   * - 0x0708
     - SYM_DETECT
     - RW
     - ``POWER_DUMPS`` 7:0 (32), ``MESSAGE_STEPS`` 15:8 (64), ``CODED_SHIFT`` 18:16 (4),
       ``MESSAGE_LEVEL`` 23:20 (4)
   * - 0x0710
     - SYM_SELECT
     - RW
     - channel 4:0, band 6:5 (0)
   * - 0x0714
     - SYM_CONFIG
     - RW
     - selected channel: mode 2:0, short 3, shift 7:4 (0)
   * - 0x0718
     - SYM_STATUS
     - RO
     - selected channel: started 0, sync 1, L2 result 3:2 (mode 4), message result 5:4,
       pair phase 6 and failure flag 7 (modes 2 and 3)
   * - 0x0720
     - SYM_ACCEPTED
     - RO
     - values used, real placed values and powers
   * - 0x0724
     - SYM_STALE
     - RO
     - stale values and stale states
   * - 0x0728
     - SYM_ERASED
     - RO
     - zero values placed for missing epochs
   * - 0x072C
     - SYM_LATE
     - RO
     - late or repeated values
   * - 0x0730
     - SYM_RESYNCS
     - RO
     - resets by a distance above ``SYM_GAP_MAX``
   * - 0x0734
     - SYM_IGNORED
     - RO
     - values for channels that are off or invalid, and unused kinds
   * - 0x0738
     - SYM_RECORDS
     - RO
     - records sent
   * - 0x073C
     - SYM_STEPS
     - RO
     - decoder steps

Counters are 16 bits and saturate. Transition bins saturate at 63, and a
``SYNC_THRESHOLD`` of 0 acts as 1. A window length of 0 stands for 256. SYM_CONFIG
accesses and SYM_STATUS reads refuse band 3 and channels 24 to 31 in SYM_SELECT with
SLVERR.

Interrupt events
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - a detection result changed (L2 signal or message)
   * - 1
     - bit sync or secondary code alignment found

When requests meet
~~~~~~~~~~~~~~~~~~

* A value and a generation event for its channel in the same cycle: the value is checked
  against the new generation.
* A generation event while a value of that channel is being processed: the processing
  ends with the old generation, its records carry it, and the next value finds stale
  state.
* A value for a channel that is off: dropped and counted in ``SYM_IGNORED``. Its state
  is kept.
* A SYM_CONFIG write while the channel decodes: the value in process uses the old
  configuration, and the next value uses the new one. A new mode or short flag resets
  the state, and a new shift applies to the next symbol.
* A write to SYM_POLY, SYM_SYNC or SYM_DETECT while a value is processed: the value
  uses the settings sampled when its processing started, and the next value uses the
  new ones. The settings are sampled in the cycle after the value is taken, so a write
  that updates the register in that cycle or later applies from the next value.
* A SYM_DETECT write as a window ends: the window end belongs to the value that
  completes the window, so it uses that value's ``POWER_DUMPS``, ``MESSAGE_STEPS``,
  ``CODED_SHIFT`` and ``MESSAGE_LEVEL``, which all come from the same write.
* SYM_CONFIG or SYM_STATUS in the first 32 cycles after reset: the answer waits until
  the configuration is cleared, at most 40 cycles after the request.

Reset
~~~~~

After reset every channel is off with generation 0. ``soft_ready`` stays low while the
channel state is cleared, for at most ``SYM_CLEAR_CYCLES`` (136) cycles. No generation
event arrives in the first 32 cycles, because the schedulers take no command then.

Time base and measurements
--------------------------

The time unit ``ml_time`` keeps time in tracking samples and core cycles. It runs the
1.5 s frame, drives ``pps``, stamps edges on ``event_in`` and runs the measurement
latch. A latch makes every engine capture the code and carrier phase of each active
channel at one sample, and ``ml_time`` writes the captures to the measurement ring.
Its registers are the time page (0x0900 to 0x09FF) and its interrupt events are
IRQ_STATUS bits 26:25.

Time
~~~~

Time is a pair (s, c) of a tracking sample index s and a core cycle c within that
sample. ``ml_time`` follows the tracking stream of band 0. Tracking sample m begins in
the cycle after ``track_valid`` for m, where the time is (m, 0), and c increments every
cycle. Tracking samples are 26 cycles apart, so c runs from 0 to 25. After a core reset
the time is (0, c) with c counting from 0 in the first cycle after reset and holding at
31 until the first tracking sample arrives.

Block numbers are s divided by 512 and wrap with s at 2^23. Every compare of two block
numbers in this unit is modulo 2^23, where a block b is past a block L when
(b - L) mod 2^23 is 1 to 2^22 - 1. Sample indices compare in the same way modulo 2^32.

The frame position counts tracking samples modulo 30,690,000 (1.5 s). It is 0 after a
core reset and for the first tracking sample, and each later tracking sample takes the
position of the one before plus 1, wrapping to 0 after 30,689,999. Firmware aligns the
frame with GPS time for CL alignment by writing ``FRAME_SET_SAMPLE`` and then
``FRAME_SET_PHASE``. The write of the phase arms the set. The tracking sample whose index
equals ``FRAME_SET_SAMPLE`` then takes ``FRAME_SET_PHASE`` as its position and the set
disarms. If a tracking sample past ``FRAME_SET_SAMPLE`` arrives while the set is armed,
the set disarms unapplied and ``TIME_STATUS`` shows it missed.

Pulse per second
~~~~~~~~~~~~~~~~

The rising edges of ``pps`` are scheduled in time. While ``PPS_CTRL`` bit 0 is set and
the time equals (``PPS_NEXT_SAMPLE``, ``PPS_NEXT_CYCLE``) in a cycle E, ``pps`` is high
from cycle E + 1 for ``PPS_WIDTH`` cycles. In cycle E + 1 the next edge advances by the
period, (samples, cycles) from ``PPS_PERIOD``, with the cycle part carried into the
sample part at 26. An edge that comes while a pulse is still high restarts the width.
A width of 0 gives no pulse, but the edges still advance. A pulse in progress
completes when PPS is disabled.

The nominal setting is a period of 20,460,000 samples and 0 cycles, which is the reset
value. Firmware writes the time of the first edge, then sets the enable. If a tracking
sample past ``PPS_NEXT_SAMPLE`` arrives while PPS is enabled and no edge is being
advanced, the edge was missed. The enable then clears and ``TIME_STATUS`` shows it.

Events
~~~~~~

``event_in`` passes a two-flop synchronizer. With ``EVENT_CTRL`` bit 0 set, a change of
the synchronized level in the direction selected by bit 1 (0 rising, 1 falling) is an
event. A level first sampled at clock edge k is seen at the synchronizer output after
edge k + 1, and the event is stamped with the time of the cycle that begins at edge
k + 1. Each level must be held for at least two core cycles. Level changes while events
are disabled are not events, and enabling never makes one.

Every event increments the 16-bit event count, which wraps. The count includes events
that are dropped. The unit holds one event record. An event whose record slot is empty
takes it, with its count and time, and pulses interrupt event 1 in the next cycle. The
slot empties in the cycle after beat 3 of its record, so an event in the cycle of that
beat 3 still finds it full. An event that finds the slot full is dropped and counted in
``EVENT_COUNT`` bits 31:16.

Measurement latch
~~~~~~~~~~~~~~~~~

Firmware writes ``LATCH_BLOCK`` (L) and ``LATCH_POSITION`` (P), then writes 1 to
``LATCH_CTRL`` bit 0. The latch is then armed. It is decided at the start of each engine
pass, in the cycle of ``sched_pass_start``, where the pass block is the block of the
newest tracking sample.

- If the pass block is L, the latch enters capture. ``latch_armed`` is high from the
  next cycle until the start of the next pass, so it is high at every slot start of the
  pass over block L.
- If the pass block is past L, the latch is missed. It returns to idle without records,
  ``LATCH_STATUS`` shows it missed and interrupt event 0 pulses.
- Otherwise the latch stays armed.

A cancel written in the cycle of ``sched_pass_start`` takes precedence over the decision
of that cycle, so the latch returns to idle without capture, missed flag or interrupt.

A latch armed for the block of the pass in progress is therefore missed at the next
pass, and so is a latch for a block that was dropped by an overrun. Captures are taken
only in passes that start after the arm.

Engine capture
   ``latch_armed``, ``latch_block`` and ``latch_position`` are sampled at
   ``eng_slot_start``. If ``latch_armed`` is high and ``eng_block`` equals
   ``latch_block``, the slot captures at the sample of position P. The capture holds the
   values that sample uses, which are the values after the advances of every earlier
   sample and before its own advance (see *Sample processing*). A capture at position 0
   of block L therefore equals the state after the advance of sample 511 of block L - 1,
   and a latch on the last sample of a block (P = 511) is taken before that sample's
   advance. The state after the advance of sample 511 of block L is latched as block
   L + 1, position 0. ``capture_valid`` pulses two cycles after the engine accepts the
   sample of position P. ``capture_channel`` and ``capture_generation`` are the slot's
   channel and generation, and ``capture_data`` holds the integrated chip count (bits
   31:0), code fraction (63:32), carrier whole cycles (95:64) and carrier phase (127:96).
   Only channels that run in the pass over block L capture, so a disabled, parked,
   initializing, slewing or ready channel has no capture. Capturing never delays the
   engine.

Captures are stored in SRAM, one word per channel of each band, as they arrive. At the
start of the next pass the latch enters write and ``ml_time`` sends 24 measurement
records in order. Record r (0 to 23) holds channels 3 (r mod 8), 3 (r mod 8) + 1 and
3 (r mod 8) + 2 of band r div 8 in entries 0, 1 and 2. An entry with a capture has
valid set and the capture's generation and values. An entry without one has its band and
channel, and every other bit is 0. After beat 3 of record 23 the latch returns to idle,
the latch count in ``LATCH_STATUS`` increments and interrupt event 0 pulses.

Firmware can cancel an armed latch by writing 1 to ``LATCH_CTRL`` bit 1. A latch in
capture or write cannot be cancelled.

Records and the measurement ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ml_time`` sends measurement records (type 4) and event records (type 5) on the
measurement record port. It sends beat 0 of a record only in the cycle after one in
which ``meas_record_ready`` was high and no beat 3 was sent. The intake at the host
lowers its ready only in the cycle after beat 3 of a record it has taken, never because
of the ring or a register access, so ``ml_time`` never has a record dropped there. The
beats of one record are sent in order and may have idle cycles between them. An event
record is sent between two measurement records of a latch, never inside one, and the
order of event and measurement records is otherwise free. Records of one type keep their
order.

While the ring is not ready, a latch stays in write and the event slot stays full, so
later events are dropped and counted. Measurement records are never dropped by
``ml_time``. A ring that is full or disabled still takes records at its intake and
drops and counts them there.

A measurement record holds a 64-bit header and three entries, entry k (0 to 2) at bits
64 + 144k to 207 + 144k. Bits 511:496 are 0.

.. list-table::
   :header-rows: 1

   * - Bits
     - Measurement record header
   * - 3:0
     - type, 4
   * - 15:4
     - 0
   * - 47:16
     - latch block L
   * - 56:48
     - latch position P
   * - 61:57
     - record number r within the latch, 0 to 23
   * - 63:62
     - 0

.. list-table::
   :header-rows: 1

   * - Bits of an entry
     - Field
   * - 1:0
     - band
   * - 6:2
     - channel
   * - 10:7
     - generation of the capture
   * - 11
     - valid
   * - 15:12
     - 0
   * - 47:16
     - integrated chip count
   * - 79:48
     - code fraction
   * - 111:80
     - carrier whole cycles
   * - 143:112
     - carrier phase

An event record carries the count and time of the event that took the slot.

.. list-table::
   :header-rows: 1

   * - Bits
     - Event record field
   * - 3:0
     - type, 5
   * - 15:4
     - 0
   * - 31:16
     - event count, including this event
   * - 63:32
     - block of the event's tracking sample
   * - 72:64
     - position of that sample in its block
   * - 77:73
     - core cycle within the tracking sample
   * - 511:78
     - 0

Register access
~~~~~~~~~~~~~~~

The unit answers every request on the unit register bus one cycle after it. A read
returns the value in the request cycle. A write takes effect at the end of the request
cycle, and when it meets a hardware update of the same register in that cycle the write
is kept. A write with an illegal value or in a state listed below returns SLVERR and
changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x900
     - TIME_SAMPLE
     - RO
     - 0
     - sample part of the time
   * - 0x904
     - TIME_CYCLE
     - RO
     - 0
     - cycle part of the time, bits 4:0
   * - 0x908
     - TIME_FRAME
     - RO
     - 0
     - frame position of the current tracking sample, bits 24:0
   * - 0x90C
     - TIME_STATUS
     - RO
     - 0
     - bit 0 frame set armed, bit 1 frame set missed (cleared by the next
       ``FRAME_SET_PHASE`` write), bit 2 PPS edge missed (cleared by a write of 1 to
       ``PPS_CTRL`` bit 0)
   * - 0x910
     - FRAME_SET_SAMPLE
     - RW
     - 0
     - tracking sample at which the frame set applies
   * - 0x914
     - FRAME_SET_PHASE
     - RW
     - 0
     - frame position of that sample, bits 24:0, a write arms the set, SLVERR if the
       value is 30,690,000 or more
   * - 0x920
     - PPS_CTRL
     - RW
     - 0
     - bit 0 enable, cleared by hardware when an edge is missed
   * - 0x924
     - PPS_NEXT_SAMPLE
     - RW
     - 0
     - sample part of the next edge, advanced by hardware
   * - 0x928
     - PPS_NEXT_CYCLE
     - RW
     - 0
     - cycle part of the next edge, bits 4:0, SLVERR if bits 4:0 are above 25
   * - 0x92C
     - PPS_PERIOD
     - RW
     - 20,460,000
     - samples 25:0 and cycles 30:26, SLVERR for cycles above 25 or samples below 2
   * - 0x930
     - PPS_WIDTH
     - RW
     - 53,196,000
     - pulse width in core cycles, bits 26:0
   * - 0x940
     - EVENT_CTRL
     - RW
     - 0
     - bit 0 enable, bit 1 falling edge
   * - 0x944
     - EVENT_COUNT
     - RO
     - 0
     - events 15:0 (wrapping), dropped events 31:16 (saturating)
   * - 0x948
     - EVENT_SAMPLE
     - RO
     - 0
     - sample part of the time of the latest recorded event
   * - 0x94C
     - EVENT_CYCLE
     - RO
     - 0
     - cycle part 4:0 and count 31:16 of the latest recorded event
   * - 0x960
     - LATCH_BLOCK
     - RW
     - 0
     - latch block, bits 22:0, SLVERR if bits 31:23 are not 0 or the latch is not idle
   * - 0x964
     - LATCH_POSITION
     - RW
     - 0
     - latch position, bits 8:0, SLVERR if the latch is not idle
   * - 0x968
     - LATCH_CTRL
     - WO
     - 0
     - bit 0 arm (SLVERR if the latch is not idle), bit 1 cancel an armed latch,
       SLVERR if both are set, reads 0
   * - 0x96C
     - LATCH_STATUS
     - RO
     - 0
     - state 1:0 (0 idle, 1 armed, 2 capture, 3 write), bit 2 the latest latch was
       missed (cleared by the next arm), latches finished with records 31:16 (wrapping)

Every other address of the page returns SLVERR. Reserved bits read as 0.

Every register is read on its own, and no pair is held for a later read. TIME_SAMPLE and
TIME_CYCLE read in two accesses can fall on either side of a tracking sample, so
software reads TIME_SAMPLE, TIME_CYCLE and TIME_SAMPLE again and repeats if the two
samples differ. EVENT_SAMPLE and EVENT_CYCLE change together when an event takes the
slot, and the count in EVENT_CYCLE names that event, so software reads EVENT_CYCLE,
EVENT_SAMPLE and EVENT_CYCLE again and repeats if the two counts differ.

A write meets the unit's own update in these cases.

.. list-table::
   :header-rows: 1

   * - Write in the cycle of
     - Outcome
   * - ``FRAME_SET_PHASE``, the tracking sample of the armed set
     - the sample takes the earlier phase, the set is armed again with the new phase and
       is reported missed at the next tracking sample
   * - ``PPS_CTRL`` bit 0 set, an edge found missed
     - the write is kept and the missed bit cleared, and the edge is found missed again at
       the next tracking sample unless ``PPS_NEXT_SAMPLE`` has been moved
   * - ``PPS_NEXT_SAMPLE`` or ``PPS_NEXT_CYCLE``, an edge advance
     - the written register keeps the written value and the other takes the advanced one
   * - ``LATCH_CTRL`` arm, ``sched_pass_start``
     - the latch is armed after that decision and is first decided at the next pass
   * - ``LATCH_CTRL`` cancel, ``sched_pass_start``
     - the cancel wins (see *Measurement latch*)
   * - ``LATCH_BLOCK``, ``LATCH_POSITION`` or ``LATCH_CTRL`` arm, beat 3 of record 23
     - SLVERR, because the latch is in write until the end of that cycle, and a read of
       ``LATCH_STATUS`` in that cycle returns state 3 and the count before the latch

Interrupt events
~~~~~~~~~~~~~~~~

Each event is a one-cycle pulse in the cycle after the one that causes it. For a latch
that is the cycle after ``sched_pass_start`` when it is missed, and the cycle after beat
3 of record 23 when it is written.

.. list-table::
   :header-rows: 1

   * - Bit
     - IRQ_STATUS bit
     - Event
   * - 0
     - 25
     - latch finished, after its last record or when it was missed
   * - 1
     - 26
     - event recorded

Reset
~~~~~

A core reset stops a latch in any state and clears every register, the event slot and
the PPS output. A record in progress is abandoned, and the host is in the same reset.
In the first 24 cycles after reset ``ml_time`` clears the valid bits of the capture
store, which no capture can reach that early, because the first pass starts after block
0 is complete. A sample-domain reset does not affect the unit, because the tracking
stream continues with gap samples.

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
   * - a unit page that does not answer within 64 cycles
     - SLVERR, a later answer ignored
   * - loop mailbox entry still full or in service when a dump arrives
     - dump dropped for the loop, ``LOOP_MAILBOX_DROPS`` counted, interrupt bit 20
   * - stale generation on a mailbox entry or a soft value
     - dropped and counted, ``STALE_DROPS``
   * - loop unit instruction finds its output slot still full
     - refused in flag A, ``LOOP_REFUSALS`` counted, the routine retries at the next dump
   * - loop routine reaches ``LOOP_LIMIT``
     - routine aborted, channel flagged in its MODE word, interrupt bit 18
   * - illegal loop opcode or control-store address
     - processor halts, interrupt bit 19
   * - bad acquisition job, or a job while one is held
     - rejected with a status (see *Acquisition*), never started

Two requests meet on one register, queue or memory in the following places. Where a
section is named, the outcome is given there in full.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - AXI4-Lite read and write waiting together
     - served one at a time, alternating (see *Ports*)
   * - host and loop commands for one band at the queue in the same cycle
     - the loop command is queued first, and a band's commands execute in queue order
   * - a command and the engine on the context SRAM
     - they never meet, and a configuration write to an active channel is used from its
       next context load, at a block boundary chosen by the hardware (see *Context*)
   * - READ of an active channel during a pass
     - the value of its last slot store, after the band's earlier commands (see *Context*)
   * - NCO command against the promotion or an INIT of the same channel
     - the update stays pending (see *NCO updates*)
   * - CL request while the band's entry is computing or waiting
     - BUSY, and a generation change wins over an install in the same cycle (see *CL
       phase requests*)
   * - register write and commit, or commit while one is pending
     - see *Commit*, and a register read returns the shadow value written
   * - interrupt event and a write-one-to-clear of the same bit
     - the bit stays set
   * - software write of ``R_READ`` and a hardware advance of ``R_WRITE``
     - the order is free and neither value is lost, and the full test uses the
       ``R_READ`` of the cycle in which a record is admitted
   * - ring enable written while responses are in flight
     - see *Ring page*
   * - dumps of two bands in one cycle at the mailbox
     - each band has its own entries, and a generation event during a dump makes it
       stale (see *Dump mailbox*)
   * - host and program access to the loop data RAM
     - the host is served first (see *Host access*)
   * - halt and a ``LOOP_CTRL`` write in one cycle
     - the halt wins (see *Halt and restart*)
   * - loop unit instruction in the cycle in which the receiver takes the word of its
       output slot
     - the new word enters the slot and A is 1 (see *Unit instructions*)
   * - ``rec`` while beat 0 of a record waits or while its beats leave
     - refused while beat 0 waits, otherwise held until the cycle after beat 3 (see
       *Unit instructions*)
   * - generation change or core reset while a loop output slot holds a word, or a unit
       instruction in the cycle of an abort
     - see *Unit instructions*
   * - POST and a loop job in one cycle
     - the loop job takes the slot and the POST returns SLVERR (see *Intake and order*)
   * - soft value against a symbol register write or a generation event, and a
       SYM_DETECT write as a window ends
     - see *When requests meet* under *Symbol path*
   * - read and write of the acquisition sum memory
     - they never meet (see *Aided search*)
   * - event in the cycle of beat 3 of the event slot's record
     - the event is dropped and counted (see *Events*)
   * - time base register write against the unit's own update, or a latch request
       while a latch is in progress
     - the write is kept, with the exceptions and SLVERR cases under *Register access* of
       *Time base and measurements*
   * - core or sample-domain reset during a transfer
     - see *Clocks and resets*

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
   * - 30
     - a CL or overlay entry of any band was reported late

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
   * - +0x2C
     - WEIL
     - Weil arms 1:0, modulations 3:2 and 5:4, overlay select 7:6, pad 14:8, Weil length
       29:16 (see *Weil mode*)
   * - +0x30
     - TMBOC
     - TMBOC slot mask bits 31:0
   * - +0x34
     - OVERLAY
     - TMBOC slot mask bit 32 in bit 0, overlay length 26:16

Commit
~~~~~~

The front-end and profile pages are shadowed. Writes go to the shadow copy and reads
return it. Writing 1 to CTRL bit 0 requests a commit. At the next block boundary B
(input index 1024 B) the front-end settings are copied, and at the start of the next
engine pass (the pass over block B-1) the profiles are copied. CTRL bit 0 and STATUS
bit 0 then clear and interrupt bit 15 is set. Writes completed before the boundary are
included.

The commit request and the copies are registered, so a write in the cycle of a copy
misses that copy. The cases are these.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - commit written in the cycle of a block boundary, none pending
     - the front-end copy waits for the next boundary
   * - front-end shadow written in the cycle of the front-end copy
     - not copied, stays in the shadow until the next commit
   * - profile shadow written between the front-end copy and the profile copy
     - copied by the profile copy
   * - profile shadow written in the cycle of the profile copy
     - not copied, stays in the shadow until the next commit
   * - commit written while one is pending, up to and including the cycle of its profile
       copy
     - merged with the pending commit, so one interrupt and no second commit

A merged commit copies the front-end settings only if it was written before the
boundary. Front-end settings written after the boundary of a pending commit therefore
stay in the shadow, and software writes a commit for them only once CTRL bit 0 reads 0.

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
written with a value of R_SIZE or above returns SLVERR and is ignored. A ring that is
disabled while records are in flight still commits them, so R_SIZE also returns SLVERR
and keeps its value until every record admitted before the disable has its response.
Software can repeat the write once R_WRITE has stopped moving.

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
restart are counted as drops when their responses arrive. This includes a response that
reaches the ring in the cycle of the enable write, which commits nothing and, if it is an
error response, neither halts the ring nor sets the error bit.

Records reach a ring in the order they are produced within one source. The dump ring
takes the three bands' dumps, and their interleaving across bands is free. Only dumps of
channels with raw logging set are written to the dump ring. Every dump, logged or not, is
also offered to the loop processor's mailbox. The loop processor's status records and the
symbol path's records share the dump ring with the dumps.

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
     - lane l (0 to 40)
     - RW lanes 0 to 11 and 40, RO lanes 12 to 39
     - context lane, read through a READ command, written through a WRITE command
   * - 0xC0
     - CH_STATUS
     - RO
     - run state 2:0, generation 7:4, NCO pending 8, disable pending 9, CL entry state
       18:16 for the channel of the band's latest CL request (see *CL phase requests*)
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
     - CL phase request with the phase and epoch in the data (see *CL phase requests*)
   * - 0xE4
     - CH_OVERLAY
     - WO
     - overlay phase request with the bit index and epoch in the data (see *Overlay
       phase requests*)

Write-only registers read as 0. A write to a channel window returns its response once the
command is queued, so it can wait while the queue is full. A lane read returns once the
READ command has executed. Command arguments are taken from CMD_ARG0 to CMD_ARG2 when
the command is queued.

Unit pages
~~~~~~~~~~

The front-end unit page (band b at 0x300 + 0x40 b), the loop page at 0x600, the symbol
page at 0x700, the acquisition page at 0x800, the time page at 0x900 and the table page
at 0xA00 (served by the L1 band, see *Legendre table*) are served by their units. Each page is described with its unit. The rules of the register map hold
there too. An access to a unit page is answered by the unit within 64 core cycles. If a
unit does not answer in that time the access returns SLVERR and a later answer is
ignored, so a unit can never hang the AXI4-Lite port. Addresses 0x3C0 to 0x3FF return
SLVERR.

Front-end unit page
~~~~~~~~~~~~~~~~~~~

Band b occupies 0x300 + 0x40 b. Every register resets to 0. CTRL registers are shadowed.
Writes go to the shadow copy and reads return it, and the copy becomes active at the edge
that ends a cycle with ``cfg_apply`` high, so input 1024 B is the first to use it. A write
requested in the ``cfg_apply`` cycle itself waits for the next commit. Status registers
are read live. Offsets 0x2C to 0x3C return SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - +0x00
     - BLANK_CTRL
     - RW, shadowed
     - bit 0 enable, threshold T 8:4, hold H 25:16 in input samples
   * - +0x04
     - NOTCH0_CTRL
     - RW, shadowed
     - bit 0 enable, rate R 7:4, start frequency 25:16 (theta bits 19:10)
   * - +0x08
     - NOTCH1_CTRL
     - RW, shadowed
     - section 1, as NOTCH0_CTRL
   * - +0x0C
     - HIST_CTRL
     - RW, shadowed
     - bit 0 enable, length 11:8 (window 2^(8 + min(length, 14)) samples)
   * - +0x10
     - NOTCH0_FREQ
     - RO
     - theta of section 0, 19:0
   * - +0x14
     - NOTCH0_DEPTH
     - RO
     - D of section 0, 15:0
   * - +0x18
     - NOTCH1_FREQ
     - RO
     - theta of section 1
   * - +0x1C
     - NOTCH1_DEPTH
     - RO
     - D of section 1
   * - +0x20
     - HIST_STATUS
     - RO
     - completed windows 15:0, modulo 2^16
   * - +0x24
     - HIST_INDEX
     - RW
     - snapshot bin 4:0, component 4, code 3:0, not shadowed
   * - +0x28
     - HIST_DATA
     - RO
     - count of the selected bin 22:0, advances HIST_INDEX

A write to NOTCHj_FREQ, NOTCHj_DEPTH, HIST_STATUS or HIST_DATA is ignored with OKAY and does
not advance HIST_INDEX.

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

The late and replaced flags belong to the NCO updates promoted since the previous dump
(see *NCO updates*). The overrun flag reports a block dropped after the start of the
previous dump's slot and before the start of this dump's slot. A dump carries a channel's
generation at the time it was made, so software drops dumps of an earlier generation.

Other records
~~~~~~~~~~~~~

Every other record is specified with the unit that writes it.

.. list-table::
   :header-rows: 1

   * - Type
     - Record
     - Ring
     - Specified in
   * - 2
     - loop status
     - dump
     - *Loop processor*, *Unit instructions*
   * - 3
     - decoded data
     - dump
     - *Symbol path*, *Records*
   * - 4
     - measurement
     - measurement
     - *Time base and measurements*, *Records and the measurement ring*
   * - 5
     - event
     - measurement
     - *Time base and measurements*, *Records and the measurement ring*
   * - 6
     - acquisition result
     - acquisition
     - *Acquisition*, *Result record (type 6)*
   * - 7
     - detection result
     - dump
     - *Symbol path*, *Records*

Soft values passed from the loop processor to the symbol path carry the epoch field of
their dump, so the symbol path places each value by epoch and inserts a zero-confidence
value for a missing one. A lost value then costs one erased symbol and never shifts the
later bit or symbol boundaries.
