Front end
=========

The front end is one shared input stage, ``ml_fe_input``, and one ``ml_fe`` per band.
``ml_fe_input`` moves the RF samples from ``clk_sample`` into the core domain through a
single FIFO and hands one input sample to every band each 13-cycle slot. Each ``ml_fe``
blanks pulses, removes DC, runs two adaptive notch sections, decimates by two through the
half-band filter and requantizes to 4-bit I and Q, producing one tracking sample every 26
cycles. It also decimates the tracking stream by ten for acquisition, counts amplitude
histograms of the raw input and serves its band's front-end unit page. The ports are those
of ``units.rst`` and ``interface_fe.rst``, and the arithmetic is the bit-exact chain of
the interface specification.

Input FIFO
----------

The FIFO has eight entries of 24 bits, one entry for the three complex samples of one
``clk_sample`` edge. Because the bands share every entry and every pacing decision, a
reset, gap or slip always moves them together and they never drift a sample apart.

- The entries are flops written on ``clk_sample``. The write side writes on every edge
  once its reset is released and has no full flag. The entry written is chosen by
  ``fe_write_addr``, a 3-bit count of its own that equals the low bits of the write
  pointer whenever the write side is out of reset.
- The write pointer crosses to ``clk`` in Gray code through ``ml_sync`` (two stages). The
  reader converts it back to binary and registers the level every cycle.
- Nothing crosses from the read side to the write side. The reader slips when it sees
  more than six entries, so a writer that gains far less than one sample a slot never
  reaches an unread entry. The checker asserts this.
- A skip advances the read pointer by two and reads the entry after the head.

The write side has its own reset. The read side is reset asynchronously by the core
reset only, and a sample-domain reset reaches it as a synchronous flush.

.. list-table::
   :header-rows: 1

   * - Reset
     - Clock
     - Source
     - Clears
   * - write side
     - ``clk_sample``
     - ``rst_sample_n`` AND ``rst_core_n`` through ``ml_reset_sync``
     - write pointer, its Gray copy and ``fe_writing`` at once, ``fe_write_addr`` at
       every edge while low
   * - read side
     - ``clk``
     - ``rst_n``
     - read pointer, both synchronizers, level, ``fe_running``
   * - flush
     - ``clk``
     - ``fe_writing`` through ``ml_sync`` (two stages), as ``fe_flush``
     - read pointer, level, ``fe_running`` at every edge while high

No entry is written while the write-side reset is low, because the slots decided before
the flush still read entries written before the fall. Each entry write is enabled by
``fe_write_rst_n`` and the address, so the reset is also data to the entry flops and to
``fe_write_addr``. The address has no asynchronous reset, because an address cleared at
the fall would select entry 0 while the reset still races the write of that edge. A fall
inside the capture window of a sample edge can leave that edge's entry partly written and
the address unknown. The entry is never read, because the reader cannot see it before the
flush and the new stream writes it again first. ``ml_reset_sync`` keeps the reset low over
at least two more edges, and these load the address with 0 for the first write of the new
stream.

``fe_writing`` is a flop on ``clk_sample`` that the write-side reset clears and that rises
with the first write after it. While ``fe_flush`` is high no slot decision is taken, so a
slot that ends in a flush cycle gives a gap that is not counted and raises no event. The
slot counter, the indices and the stream counters are on the core reset only and keep
running through a sample-domain reset. An asynchronous clear of the read side would
reach the slot outputs and counters between core edges, which is why we flush instead.

With E1 the first core edge after ``rst_sample_n`` falls, the reset moves through the two
synchronizers as follows.

.. list-table::
   :header-rows: 1

   * - Edge
     - Flush synchronizer
     - Pointer synchronizer
     - Read side
   * - E1
     - first stage low
     - first stage takes the reset pointer, possibly caught mid-change
     - slot ending here decided as usual
   * - E2
     - ``fe_flush`` high
     - second stage takes the value of E1
     - slot ending here decided as usual
   * - E3
     - ``fe_flush`` high
     - second stage 0
     - cleared, slot ending here reads nothing

The slots ending at E1 and E2 read entries written before the reset. If ``rst_sample_n``
falls inside the capture window of E1, the flush may be caught one edge later and every
step of its column moves to the next edge. The level taken at E3 can then come from a
pointer caught mid-change, but the only decision that would use it, in the cycle after E3,
is blocked, and E4 clears the level. This holds as long as the reset reaches the flush
synchronizer at most one core edge after the pointer synchronizer, which the crossing
constraints below guarantee.

``fe_writing`` rises with the first write of the new stream (edge e+2 of the write-side
rule), and ``fe_flush`` falls on the same core edge at which that write's pointer reaches
the second pointer stage. The level therefore counts the first write within the usual
three cycles, and the restart follows the same start rule as after the core reset.

Clock crossing
~~~~~~~~~~~~~~

Three paths between the clocks are timed on the data path alone
(``set_max_delay -ignore_clock_latency``), and every other path between them is cut, hold
checks included.

.. list-table::
   :header-rows: 1

   * - Path
     - Bound
     - Reason
   * - ``fe_write_gray`` to the first pointer stage
     - one core period
     - the crossing delay that the read latency of a write allows for
   * - ``fe_fifo_entries`` to ``fe_input_data``
     - two core periods
     - an entry is read three core edges after the first edge that can catch its
       pointer, and one period is left for the capture window
   * - ``fe_writing`` to the first flush stage
     - half a core period
     - the flush must catch a reset at most one core edge after the pointer
       synchronizer

The sign-off summary of a routed unit with ``clk_sample`` gives the worst slack of these
paths at each corner (``crossing_WC`` and ``crossing_BC``).

Pacing
------

The slot counter runs 0 to 12 from the first cycle after the core reset. The pacing
decision is taken in phase 12 from the registered level, and the chosen entry, the gap
flag and the new index are registered so that they appear with ``fe_input_valid`` in
phase 0. ``fe_block_boundary`` is registered in phase 11 and is high in phase 12 of the
slot before index 1024 B.

A write reaches the decision after its Gray pointer has passed the two synchronizer flops
and the level register, about three core cycles. The start of the stream is counted in
``fe_restart_count`` and its slot index stored in ``fe_start_index``. Gap slots before
the start and during a restart are not counted as gaps.

Band chain
----------

Each ``ml_fe`` is a chain of blocks that pass a stream of 10-bit values tagged with
component and input parity.

- ``ml_fe_blank`` looks at the raw codes in the ``fe_input_valid`` cycle. Each magnitude
  \|2c + 1\| is the low code bits with a 1 appended, complemented for a negative code, so the
  test is one 5-bit add and a compare. A blanked input goes to ``ml_fe_dc`` as a gap, which
  gives y = 0 and freezes the DC estimate.
- ``ml_fe_dc`` captures the band's byte, the gap flag and the DC settings at
  ``fe_input_valid`` and processes I and Q one cycle apart through one datapath. The
  estimate update takes three stages and is done long before the next input.
- ``ml_fe_notch`` runs the two sections in series on the y stream and adds two cycles.
- ``ml_fe_halfband`` keeps the last five odd inputs and the last two even inputs for each
  component. Only these are needed, because the zero taps drop every other even input and
  the centre tap falls on an even input. Each component has one shift-add accumulator.
- ``ml_fe_requant`` multiplies z by the gain in two stages (two 4-bit partial products,
  then the sum with the rounding constant), limits to -7 to 7 and forms the byte. Both
  components share it.

The gain, the marking and the tracking index of sample m are taken at the
``fe_input_valid`` of input 2m+1. The blank mark comes from an age counter in
``ml_fe_blank`` that counts inputs since the latest blanked one and saturates at 11. A
tracking sample is marked when the count shows a blanked input among the 11 of its
half-band window.

We chose not to delay the samples for blanking. The half-band history already trails the
newest input by five inputs at its centre tap, so marking every tracking sample whose window
holds a blanked input covers about five inputs of the leading edge at no cost in latency or
flops. A real delay line would have moved every tracking sample later in index and broken
the bit-exact chain. Note that the inputs of the leading edge still reach the notch, because
their blanking decision is not known yet.

Notch
-----

The two sections share one datapath. Each section keeps t (2 x 16 bits), theta (20 bits)
and D (16 bits). The state register first holds t, then s = e + t after the residual, then
the new t after the products, so s needs no register of its own. The shared part is the
direction and amplitude stage, the table output C and S and one pair of 12 x 16 products.
Each pair of products is registered, and its sum or difference is taken in the next cycle,
as in the requantizer.

We adapt theta with the sign of the residual rather than the residual itself. The update
then needs no multiplier and its speed does not depend on the tone power, which leaves the
rate R as the only tuning. Using s in place of t in the direction only adds a term whose
mean is zero for noise.

The quarter-wave table ``ml_fe_notch_table`` is generated by
``scripts/ml_fe_notch_table.py``, and the model computes the same values with ``$sin``.
Yosys reads each of its two copies as a 256 x 11 ROM.

The steps of section 0 are placed in the 13 phases of the slot as follows. Section 1 runs
every step one phase later, except the table and the products, which wait until section 0
has finished with them.

.. list-table::
   :header-rows: 1

   * - Phase (section 0)
     - Phase (section 1)
     - Step
   * - 2, 3
     - 3, 4
     - residual of I and Q, output to the next stage
   * - 3, 4
     - 4, 5
     - s of I and Q written over t
   * - 5
     - 6
     - direction g and amplitude \|sI\| + \|sQ\|
   * - 6
     - 7
     - theta and a - D
   * - 7
     - 8
     - D
   * - 7
     - 10
     - C and S from the table
   * - 8, 9
     - 11, 12
     - products for tI, then tQ
   * - 9, 10
     - 12, 0
     - new tI, new tQ

Section 1 writes its tQ in phase 0 of the next slot, before its residual in phase 3 needs
it. A disabled section forces t and D to 0 and loads theta from its start field in every
cycle. Because the enable rises at the copy edge, ``ml_fe_regs`` hands the notch the start
of the shadow copy in the ``cfg_apply`` cycle instead of the active one. A section enabled
by a commit therefore leaves the copy edge with t = 0, D = 0 and the start committed with
it, and input 1024 B is the first it processes. A running section does not read its start,
so a commit that changes only the start of an enabled section leaves it where it is. A
commit that disables a section clears t and D and loads the start in phase 0, before the
residual of input 1024 B.

Histograms
----------

The counts are in one ``ml_ram_1r1w`` of 32 words of 46 bits, which maps to
``fakeregfile_32x46``. Word {bank, code} holds the Q count in bits 45:23 and the I count
in bits 22:0, so one word serves both components of a code.

- Phase 0 captures the codes.
- I is read in phase 1, the word is registered in phase 2 and written back incremented in
  phase 3. Q follows in phases 4 to 6, so a Q increment sees the I write of the same word.
- Phase 7 advances the window and swaps the banks when the window is complete.
- Phase 8 reads the snapshot word for a pending HIST_DATA read. It is registered in
  phase 9, and the count is selected from it in the done cycle.

The word register keeps the register file output away from the 23-bit incrementers.

A bank is never cleared. Instead 16 flags mark the words written in the current window,
and a word not yet written counts from zero. At a swap the flags move to a second set of 16
that marks the valid words of the snapshot, and a read of any other word returns 0. This
costs 32 flops and no clearing cycles, and it also hides the undefined RAM contents after
power-up.

CIC
---

``ml_fe_cic`` adds the levels of ten tracking samples in two 8-bit accumulators and
restarts them with the first sample of each group. The group position is a counter from
the core reset, which matches the index because every tracking sample is produced. The
scaling 5 sigma + 8 is one add of a shifted copy, and the limit and marking take the third
cycle, so ``acq_valid`` follows the ``track_valid`` of sample 10k + 9 by three cycles.
``acq_index`` counts acquisition samples and advances after each one.

Unit page
---------

``ml_fe_regs`` decodes bits 5:2 of the address. A write reaches the shadow at the edge
that ends the request cycle, and ``cfg_apply`` copies all four shadows to the active set
at its own edge. In the ``cfg_apply`` cycle the notch start outputs already carry the
shadow copy (see *Notch*). The histogram restart is the compare of the histogram shadow
with its active copy in the ``cfg_apply`` cycle. Every access is answered in the next
cycle, except a HIST_DATA read, which waits for phase 8 and is answered two cycles later.

Schedule
--------

Cycles are counted from the ``fe_input_valid`` of odd input 2m+1 (cycle 0), so the even
input 2m+2 arrives in cycle 13. ``fe_cycle`` is rebuilt every cycle from the slot phase
and the parity of ``fe_input_index``. Q runs one cycle behind I in every shared unit.

MAC operands are formed and registered in one cycle and accumulated in the next.

.. list-table::
   :header-rows: 1

   * - Cycle (I)
     - Step
   * - 0
     - capture of the sample, gap flag and settings
   * - 1
     - y and the DC difference
   * - 2
     - residual of notch section 0, difference shifted
   * - 3
     - residual of section 1, DC estimate updated
   * - 4
     - y enters the history
   * - 5
     - operand 2 y[2m+1]
   * - 6
     - operand y[2m+1]
   * - 7
     - operand 256 y[2m-2], first term of sample m+1
   * - 8
     - z of sample m in the accumulator, multiplied by the gain nibbles
   * - 9
     - sum and rounding
   * - 10
     - limit, I nibble held
   * - 11
     - Q limited, byte registered
   * - 12
     - ``track_valid``
   * - 8 to 23
     - operands -25 y[2m+1], 150 y[2m-1], 150 y[2m-3], -25 y[2m-5] and 3 y[2m-7]

Each coefficient is applied as a sum of shifted copies (3 = 2 + 1, 25 = 16 + 8 + 1,
150 = 128 + 16 + 4 + 2, 256), 19 accumulate steps a tracking sample. Negative terms enter
inverted with the +1 on the carry in. Only the two steps of the newest odd input wait for
it, so the latency from ``fe_input_valid`` of input 2m+1 to ``track_valid`` is 12 cycles
in every band, whether the notch is enabled or not. The accumulator of I is busy in cycles
6 to 24 only.

The arithmetic widths follow from the input range. The DC estimate stays within
4096 x 15, so y fits in 10 bits and the DC difference in 24 bits. The notch output is
limited to 511, so the largest z is 612 x 511, which fits in 20 bits, and z G fits in
28 bits. The notch residual needs 12 bits, and the state stays below 32 x 724 in
magnitude, which fits in 16.

Size
----

Flip-flop counts from a Yosys generic synthesis of each module.

.. list-table::
   :header-rows: 1

   * - Module
     - Flip-flops
     - Main contents
   * - ``ml_fe`` (each band)
     - 1,179
     - the modules below and 49 of its own (pair settings, tracking index)
   * - ``ml_fe_dc``
     - 130
     - DC estimates 48, capture and pipeline
   * - ``ml_fe_halfband``
     - 241
     - history 140, accumulators 40
   * - ``ml_fe_requant``
     - 106
     - partial products, tracking index
   * - ``ml_fe_blank``
     - 14
     - hold count 10, window age 4
   * - ``ml_fe_notch``
     - 283
     - section state 2 x 52, residuals 24, products 56, C and S 24
   * - ``ml_fe_hist``
     - 134
     - word register 46, flags 32, window position 22, window count 16 (counts in a
       32 x 46 register file)
   * - ``ml_fe_regs``
     - 141
     - shadow and active settings 2 x 51, response 34
   * - ``ml_fe_cic``
     - 81
     - acquisition index 32, sums 16, output 8
   * - ``ml_fe_input``
     - 412
     - FIFO entries 192, output data 24, index and four 32-bit stream registers 160

Blanking, notch, histograms and the unit page take 574 flops a band with the two marking
flops in ``ml_fe``, within the 600 allowed. The CIC adds 81. The two copies of the sine
table appear in the Yosys count as 5,632 bits of arrays. They have no write port and become
logic.

Verification
------------

``dv/unit/fe/ml_fe_tb.sv`` runs ``ml_fe_input`` and three ``ml_fe`` on two clocks at
exactly 13:1 with a random phase. It has its own model of the FIFO writes, of the pacing
rules and of the chain arithmetic (a direct 11-tap sum and a full multiply), and compares
every slot output, stream register and tracking sample. The run contains a power-up with
both reset orders possible, a sample-domain reset in mid-traffic, periods with dropped and
added sample edges to reach gaps and slips, and a core reset in mid-traffic. Settings
change at random cycles. Blanking and the notch stay disabled, so this test also shows
that the chain is unchanged by them.

The pacing check does not assume the synchronizer latency. At each decision the model
takes the level from writes at least four cycles old as the lowest possible view and from
writes at least two cycles old as the highest, and the decision must be allowed by one of
them. With the exact ratio no gap or slip is accepted after a start.

``dv/unit/fe/ml_fe_unit_tb.sv`` drives three ``ml_fe`` with the slot signals directly and
plays the host on the unit register bus and ``cfg_apply``. Every input goes into the
band's ``ml_fe_band_model`` in the cycle of its ``fe_input_valid``, and every tracking
sample, acquisition sample and histogram event must appear at its exact cycle with the
model's value. Register reads are compared with the shadow copy and the model. The
stimulus is noise, up to two tones, pulses with a rising edge and random gaps.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
     - Checks besides the model
   * - ``fe_blank``
     - pulses and gaps, random thresholds and holds committed eight times
     - more than 200 blank codes
   * - ``fe_notch``
     - a tone in two bands and noise in the third, section 0 enabled
     - theta within 0.002 of the tone, tone in the tracking output down to a fifth
   * - ``fe_notch_move``
     - a tone that drifts by 0.012 cycles a sample
     - theta within 0.003 of the tone at six points
   * - ``fe_notch_two``
     - two tones and both sections, then one tone removed, then both sections disabled
     - each tone found by a section, the remaining tone kept, start value held
   * - ``fe_hist``
     - windows of 256 to 1,024 samples, a restart and a stop by commit
     - snapshot sums equal and a power of two, HIST_INDEX wraps
   * - ``fe_regs``
     - every offset read and written, HIST_DATA reads and writes
     - SLVERR above 0x28, one-cycle answers, HIST_DATA within 15 cycles
   * - ``fe_commit``
     - random settings committed at random boundaries, some written in the ``cfg_apply``
       cycle
     - the model applies them from input 1024 B

The bound checkers ``ml_fe_input_checker`` and ``ml_fe_checker`` cover the Gray pointer,
overwrite and underflow of the FIFO, the entries held while the write side is in reset,
the slot counter and block boundary, the common read
entry of the three bands, the fixed tracking cycle and latency, the gap and blank marking,
the notch timing, the CIC cycle and index, and the one-access rule and timeout of the unit
register bus.
