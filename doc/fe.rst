Front end
=========

The front end is one shared input stage, ``ml_fe_input``, and one ``ml_fe`` per band.
``ml_fe_input`` moves the RF samples from ``clk_sample`` into the core domain through a
single FIFO and hands one input sample to every band each 13-cycle slot. Each ``ml_fe``
removes DC, decimates by two through the half-band filter and requantizes to 4-bit I and
Q, producing one tracking sample every 26 cycles. The ports are those of ``units.rst``,
and the arithmetic is the bit-exact chain of the interface specification.

Input FIFO
----------

The FIFO has eight entries of 24 bits, one entry for the three complex samples of one
``clk_sample`` edge. Because the bands share every entry and every pacing decision, a
reset, gap or slip always moves them together and they never drift a sample apart.

- The entries are flops written on ``clk_sample``. The write side writes on every edge
  once its reset is released and has no full flag.
- The write pointer crosses to ``clk`` in Gray code through ``ml_sync`` (two stages). The
  reader converts it back to binary and registers the level every cycle.
- Nothing crosses from the read side to the write side. The reader slips when it sees
  more than six entries, so a writer that gains far less than one sample a slot never
  reaches an unread entry. The checker asserts this.
- A skip advances the read pointer by two and reads the entry after the head.

Two resets are built with ``ml_reset_sync``.

.. list-table::
   :header-rows: 1

   * - Reset
     - Clock
     - Source
     - Clears
   * - write side
     - ``clk_sample``
     - ``rst_sample_n`` AND ``rst_core_n``
     - write pointer and its Gray copy
   * - read side
     - ``clk``
     - ``rst_sample_n`` AND ``rst_n``
     - read pointer, pointer synchronizer, level, ``fe_running``

Both resets assert asynchronously, so a sample-domain reset empties the two sides at
once. The read side is released two core cycles after ``rst_sample_n`` rises, well before
the first write, and waits for the start level again. The slot counter, the indices and the
stream counters are on the core reset only and keep running through a sample-domain
reset.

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

Each ``ml_fe`` is a chain of three blocks that pass a stream of 10-bit values tagged with
component and input parity.

- ``ml_fe_dc`` captures the band's byte, the gap flag and the DC settings at
  ``fe_input_valid`` and processes I and Q one cycle apart through one datapath. The
  estimate update takes three stages and is done long before the next input.
- ``ml_fe_halfband`` keeps the last five odd inputs and the last two even inputs for each
  component. Only these are needed, because the zero taps drop every other even input and
  the centre tap falls on an even input. Each component has one shift-add accumulator.
- ``ml_fe_requant`` multiplies z by the gain in two stages (two 4-bit partial products,
  then the sum with the rounding constant), limits to -7 to 7 and forms the byte. Both
  components share it.

The gain, the marking and the tracking index of sample m are taken at the
``fe_input_valid`` of input 2m+1. A blanking or notch stage at the input rate would go
between ``ml_fe_dc`` and ``ml_fe_halfband`` on the same stream. Its latency shifts
``FE_CYCLE_MAC_FIRST`` and ``FE_TRACK_LATENCY`` in ``ml_fe.vh`` by the same amount.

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
     - y enters the history, difference shifted
   * - 3
     - DC estimate updated, operand 2 y[2m+1]
   * - 4
     - operand y[2m+1]
   * - 5
     - operand 256 y[2m-2], first term of sample m+1
   * - 6
     - z of sample m in the accumulator, multiplied by the gain nibbles
   * - 7
     - sum and rounding
   * - 8
     - limit, I nibble held
   * - 9
     - Q limited, byte registered
   * - 10
     - ``track_valid``
   * - 6 to 21
     - operands -25 y[2m+1], 150 y[2m-1], 150 y[2m-3], -25 y[2m-5] and 3 y[2m-7]

Each coefficient is applied as a sum of shifted copies (3 = 2 + 1, 25 = 16 + 8 + 1,
150 = 128 + 16 + 4 + 2, 256), 19 accumulate steps a tracking sample. Negative terms enter
inverted with the +1 on the carry in. Only the two steps of the newest odd input wait for
it, so the latency from ``fe_input_valid`` of input 2m+1 to ``track_valid`` is 10 cycles
in every band. The accumulator of I is busy in cycles 4 to 22 only.

The arithmetic widths follow from the input range. The DC estimate stays within
4096 x 15, so y fits in 10 bits and the DC difference in 24 bits. The largest z is
612 x 480, which fits in 20 bits, and z G fits in 28 bits.

Size
----

Flip-flop counts from a Yosys generic synthesis of each module.

.. list-table::
   :header-rows: 1

   * - Module
     - Flip-flops
     - Main contents
   * - ``ml_fe`` (each band)
     - 511
     - DC estimates 48, history 140, accumulators 40, pipeline and tracking index
   * - ``ml_fe_input``
     - 412
     - FIFO entries 192, output data 24, index and four 32-bit stream registers 160

Verification
------------

``dv/unit/fe/ml_fe_tb.sv`` runs ``ml_fe_input`` and three ``ml_fe`` on two clocks at
exactly 13:1 with a random phase. It has its own model of the FIFO writes, of the pacing
rules and of the chain arithmetic (a direct 11-tap sum and a full multiply), and compares
every slot output, stream register and tracking sample. The run contains a power-up with
both reset orders possible, a sample-domain reset in mid-traffic, periods with dropped and
added sample edges to reach gaps and slips, and a core reset in mid-traffic. Settings
change at random cycles.

The pacing check does not assume the synchronizer latency. At each decision the model
takes the level from writes at least four cycles old as the lowest possible view and from
writes at least two cycles old as the highest, and the decision must be allowed by one of
them. With the exact ratio no gap or slip is accepted after a start.

The bound checkers ``ml_fe_input_checker`` and ``ml_fe_checker`` cover the Gray pointer,
overwrite and underflow of the FIFO, the slot counter and block boundary, the common read
entry of the three bands, the fixed tracking cycle and latency, and the gap marking.
