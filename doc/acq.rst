Acquisition unit
================

``ml_acq`` runs one acquisition job at a time around the shared transform unit
``ml_fft``. A job captures a snapshot into SRAM, makes and transforms the code replica
once, and then runs every Doppler bin over its 1 ms segments: wipe-off, forward
transform, product with the stored conjugate code spectrum, inverse transform and power
accumulation. The final powers of each bin stream through a top-four search and a noise
sum, and a 64-byte record leaves for the acquisition ring. The arithmetic is specified
in the *Acquisition* section of the interface specification. This note covers how the
RTL does it.

In this release only C/A jobs are built. Aided CM and aided L5 jobs are rejected with
status NOT_BUILT.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``ml_acq``
     - register page, job slot, validation, sequencer, transform port, record
   * - ``ml_acq_snap``
     - band select, start match, capture into SRAM, window reads four samples a cycle
   * - ``ml_acq_wipe``
     - carrier NCO and 32-step wipe-off of four samples a cycle
   * - ``ml_acq_code``
     - replica from ``ml_cgen_step``, one chip a cycle
   * - ``ml_acq_spectrum``
     - code spectrum scaling and store, product with the conjugate spectrum
   * - ``ml_acq_power``
     - lag powers, exponent alignment, accumulation in SRAM
   * - ``ml_acq_peak``
     - top-four merge, noise sum and the noise division

The file list is ``rtl/acq/ml_acq.f``. It carries the transform unit's files, so the list
elaborates alone.

Job flow
--------

The sequencer walks these states for every job.

1. Check. The job in the slot is validated in one cycle. A failing job goes straight to
   the record.
2. Capture. The snapshot unit waits for the start index (or takes the next sample) and
   writes S = 2,046 (N - 1) + 4,096 samples. This is the only step that depends on the
   stream, so it is the only one a CANCEL write can end.
3. Replica. 1,023 chips are generated after the code phase and loaded as 2,046 points
   and 2,050 zeros, then transformed forward.
4. Scan and store. The replica spectrum is read twice. The first pass finds the highest
   magnitude bit and the second stores 8-bit parts.
5. Segments. For each bin and segment: load the wiped window, forward transform, read
   it back through the product into the input buffer, inverse transform.
6. Accumulate. The inverse result of a segment is read at one word every two cycles while
   the next window loads. Powers are aligned and added into the accumulation SRAM. In a
   bin's last segment the sums also go to the peak search.
7. Finish. After the last accumulation the noise sum is divided by 2,048 B and the record
   is sent in four consecutive beats.

The transform's read data is a register output of ``ml_fft``, so we use it in the cycle
it arrives and do not register it again. Code spectrum words are fetched two cycles
ahead of it to line up with the product stage.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Macros
     - Contents
   * - snapshot
     - 6 x fakeram7_2048x39
     - four samples a word, 10,752 words for 43,008 samples
   * - code spectrum
     - 4 x fakeram_256x64
     - four points of 8-bit parts a word, 1,024 words
   * - accumulation
     - 2 x fakeram_256x128
     - four 32-bit lag powers a word, 512 words

Accumulation is a read-modify-write at one word every two cycles. The write of word w
comes four cycles after its read, in the same cycle as the read of word w+2, so word w is
placed in bank w[1] and the two accesses always hit different macros.

Windows start at multiples of 2,046 samples, which is two samples off a word boundary
for odd segments. The snapshot unit then reads 1,025 words and splices the upper half of
each word with the lower half of the next.

Schedule
--------

One segment costs the window load (1,024 cycles, with the previous accumulation running
alongside), two transforms of 6,204 cycles each and the product pass (1,024 cycles plus
the pipeline), about 14,480 cycles in all. The job adds the replica, the two spectrum
passes and the final accumulation, about 10,000 cycles.

.. list-table::
   :header-rows: 1

   * - Search
     - Figure
     - Measured
   * - C/A, 41 bins of 250 Hz, 10 ms noncoherent
     - 12 ms
     - 5,946,862 cycles, 11.18 ms
   * - aided CM, 5 bins, 20 ms coherent
     - 3 ms
     - not built
   * - aided L5, 5 bins, 1 ms at 20.46 Msps
     - 2 ms
     - not built

The time is counted from the last snapshot sample to beat 0 of the record. The capture
itself follows the sample stream and takes S samples at 2.046 Msps (11 ms for N = 10).
The C/A margin is 6%. The two transforms take 86% of every segment, so the margin holds
only while a transform takes 6,204 cycles.

Flip-flops
----------

Yosys counts 2,495 flop bits in ``ml_acq`` with ``ml_fft`` as a black box, against a
budget of 2,500. The largest groups are the accumulation pipeline (about 580, mostly
the SRAM read register and the two 64-bit write halves), the job registers and slot
(about 360), the product pipeline (about 360) and the peak entries with the divider
(about 340). The load data register (128 bits) is shared by the replica, the wipe-off and
the product.

Multipliers are split into two stages. The product splits each 16-bit transform part
into bytes, so stage one sums 8 x 8 products and stage two adds the halves and rounds.
The power stage squares the byte halves of both parts and adds them in the next stage.

Verification
------------

The bring-up bench ``dv/unit/acq_smoke`` drives C/A snapshots of known code phase and
Doppler at high C/N0 into band 0, runs jobs from the host and from the loop, and checks
the peak against the stimulus. It also carries a model of the job written from the
specification, including the transform arithmetic, and compares every record with it bit
for bit. The checker ``dv/sva/ml_acq_checker.sv`` is bound into the unit.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``acq_smoke_ca``, ``acq_smoke_ca_seed2``
     - full C/A search, peak and record, search time against 12 ms
   * - ``acq_smoke_weak``
     - two full C/A searches at 38 dB-Hz with fractional code phase and Doppler offsets
       up to half a bin, found within half a chip and one bin
   * - ``acq_smoke_short``
     - two loop jobs and one host job of 5 bins and 3 ms, one with a code phase of 100
       chips, POST refused while busy
   * - ``acq_smoke_rejects``
     - every rejection status, LATE, CANCELLED, register access and reserved bits
   * - ``acq_smoke_reset``
     - core reset during a search, register access in the first cycle after it, next job

A longer run of the weak-signal test (16 trials, seed 21) found all 16 within half a chip
and one bin, with every record equal to the model. The 200-trial acceptance run is not
part of this bench.

Known limits
------------

- Aided CM and aided L5 searches are not built and are rejected.
- The tracking stream inputs (``track_*``) are unused.
- Powers are aligned to the exponent of the first segment. A bin whose exponent exceeds it
  by five or more can saturate at its peak, which sets the saturated flag.
