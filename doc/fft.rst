Acquisition transform (ml_fft)
==============================

``ml_fft`` is a memory-based radix-4 transform. One radix-2^2 butterfly takes four
points a cycle from one buffer and writes four results a cycle to the other, so each of
the six passes moves the whole array once. The buffers swap roles at every pass, and
after six passes the result lies in the buffer that held the input. That buffer then
becomes the result buffer and the other one takes the next loads. The port behaviour
and the bit-exact arithmetic are specified in *Acquisition transform* of the interface
specification.

Memory organization
-------------------

Each buffer holds 4,096 points of 32 bits in four banks of 1,024 points, and each bank
is four ``fakeram7_256x32`` macros behind ``ml_ram_sp``. A bank does one access a
cycle. The read and the write of a pass always go to different buffers, so every
macro sees at most one of them.

.. list-table::
   :header-rows: 1

   * - Memory
     - Macros
     - Bits
   * - buffer 0, banks 0 to 3
     - 16 x ``fakeram7_256x32``
     - 131,072
   * - buffer 1, banks 0 to 3
     - 16 x ``fakeram7_256x32``
     - 131,072

Bank address bits 9:8 select the macro and bits 7:0 the word. The read data of the
addressed macro is selected by an 8-to-1 multiplexer (buffer and macro) in front of the
first register, which is the only logic between a macro and a flop.

Bank mapping
^^^^^^^^^^^^

Point n is placed in bank (sum of the six base-4 digits of n) modulo 4, at bank address
n >> 2. For a fixed bank and address the lowest digit is fixed by the digit sum, so
the mapping is one to one. The mapping is conflict-free for every access the block
makes, because in each case the four points differ in exactly one base-4 digit, which
takes the values 0 to 3.

- A butterfly of pass s reads points whose digit 5-s runs from 0 to 3. With b the
  butterfly count and that digit set to 0, the point of lane l sits in bank
  (digit sum of b + l) modulo 4.
- A load of word a writes points 4a to 4a+3, which differ in the lowest digit. All four
  banks use address a.
- A read of word a returns bins 4a to 4a+3. Bin 4a+j is stored at n = 1024 j plus the
  reversed digits of a, so the four points differ in the top digit and bank b reads
  address {j, a[1:0], a[3:2], a[5:4], a[7:6]} with j = (b - digit sum of a) modulo 4.

The four lanes therefore reach the banks through a rotation by the digit sum, applied
by a 4-to-1 multiplexer per lane on the read side and per bank on the write side. The
results are written back to the same indices they were read from, so the output is in
digit-reversed order and the read port undoes this.

Pipeline
--------

Stage numbers count cycles from the address register. The read port shares stages s1
to s4, so its latency is four cycles and its data register is the lane register of the
transform.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - butterfly count, bank addresses and rotation
   * - s1
     - address registers drive the macros
   * - s2
     - macro output, buffer and macro select
   * - s3
     - bank data register
   * - s4
     - rotation into lanes, rounding constant added to lane 0
   * - s5
     - first radix-2 stage (a0 + a2, a0 - a2, a1 + a3, a1 - a3)
   * - s6
     - second radix-2 stage with the trivial -j, block shift
   * - s7
     - partial products, twiddle split at bit 8 into a signed and an unsigned half
   * - s8
     - products
   * - s9
     - complex sums
   * - s10
     - product rounding, rotation into banks, write registers

The twiddles come from a separate pipeline that starts at s2 from a butterfly counter
and delivers at s6. The exponent r 4^s is the counter shifted up by 2s, then folded
into one octant (index 0 to 512), looked up in a generated table
(``ml_fft_twiddle_rom.v`` from ``scripts/ml_fft_twiddle.py``) and given its quadrant
and direction signs. The table is a chain of selects rather than a case statement,
because synthesis turns a constant case into a 30,720-bit memory and the flow refuses
memories over 4,096 bits. The generator checks that the folded table equals direct
rounding at all 4,096 angles.

Every stage holds at most one adder of up to 31 bits. The lane stage adds a 3-bit
constant after the rotation multiplexer, and the last stage adds 8,192 to a 31-bit sum
before the rotation. Each 16x16 multiply is split over s7 and s8.

Block floating point
--------------------

Three sticky flags record whether any component written to a buffer reached 2^12, 2^13
or 2^14 in magnitude. Loads and the writes of a pass both set them. At the first cycle
of a pass the flags, together with the write register of that cycle, give the shift of
the pass and are cleared. The write register is included because a load in the
``fft_start`` cycle is still in it then. The flags are also cleared at ``fft_done``.
The exponent adds up the six shifts.

The thresholds keep every shifted butterfly output within 16 bits and every pass output
within 23,171, so there is no saturation logic. Values are never shifted left. An input
of a few bits keeps shift 0 through several passes and the product rounding then costs
it precision, so ``ml_acq`` should scale its input to use at least 12 bits.

Cycle count
-----------

A pass issues 1,024 reads and then waits ten cycles for its last write, which also
lets the flags settle before the next pass takes its shift. A pass is therefore
``FFT_PASS_CYCLES`` (1,034) cycles long. The first read address is registered in the
cycle after ``fft_start`` and ``fft_done`` is asserted in the last cycle of pass 5, so
a transform takes 6 x 1,034 = 6,204 cycles from ``fft_start`` to ``fft_done``, within
the budget of 6,400. Reads of the result can start in the cycle after ``fft_done``.

Flip-flops
----------

Yosys elaboration (``scripts/elab.sh rtl/fft/ml_fft.f ml_fft``) counts 2,249 flop bits
against the budget of 2,500, with 32 SRAM macros and no flop arrays.

.. list-table::
   :header-rows: 1

   * - Part
     - Flop bits
   * - twiddle products and lane 0 delay (s7 to s9)
     - 1,182
   * - butterfly (s5, s6)
     - 268
   * - twiddle pipeline
     - 266
   * - write stage (s10)
     - 170
   * - memory read select and bank data (s2, s3)
     - 137
   * - lane stage (s4)
     - 130
   * - read address stage (s1)
     - 48
   * - sequencer, flags and exponent
     - 48

Verification
------------

The bound checker ``ml_fft_checker`` asserts the handshake (start only while idle,
busy from the cycle after start through done, done exactly ``FFT_CYCLES`` after start,
exponent held, loads and reads only while idle) and that a read and a write never
address the same buffer.

The bring-up bench ``dv/unit/fft_smoke`` compares each result times 2^E with a
double-precision DFT computed in the bench. A pass adds at most 2.41 LSB of error at
a point (half an LSB per component from the shift, half an LSB per component from the
product, and twiddles off by half of 2^-14 per component on values up to 23,171). A
later pass with shift k multiplies an earlier error by at most 4/2^k at one point and by
exactly 2/2^k in RMS over the array, because the radix-4 butterfly is twice a unitary
map. The bench sums these per pass into a bound on every bin and a bound on the RMS
error, taking the shifts from the design and checking that they add up to the
exponent. Loads and reads of the previous result run in the same cycles, and the last
load and the last read sometimes fall in the ``fft_start`` cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
     - Largest error (LSB)
   * - ``fft_smoke_impulse``
     - impulses of full scale and of one LSB, forward and inverse
     - 3.3
   * - ``fft_smoke_tone``
     - tones on and between bins
     - 1.5
   * - ``fft_smoke_random1``, ``fft_smoke_random2``
     - random data of 12 to 16 bits, forward and inverse
     - 10.3
   * - ``fft_smoke_small``
     - random data of 2 and 4 bits, zero input
     - 44
