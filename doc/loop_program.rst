Loop program
============

The loop program (``sw/loop/ml_loop.s``) runs on ``ml_loop`` and closes the carrier and
code loops of every channel. It is assembled by ``scripts/ml_loop_asm.py`` into the
control-store image when a test starts, and firmware loads the image through
``LOOP_CS_ADDR`` and ``LOOP_CS_DATA``. The image is never committed.

Routines
--------

Control-store words 0 to 2 hold the routine table, so the routine field of a channel's
MODE word selects one of the following.

.. list-table::
   :header-rows: 1

   * - Routine
     - Use
   * - 0, PLL
     - pure PLL on a pilot arm (CL, Q5), with FLL pull-in for the first dumps
   * - 1, Costas
     - Costas loop on a data arm (C/A, CM, I5)
   * - 2, idle
     - ends at once

Both tracking routines share one body. For each dump it reads the eight correlators,
runs the carrier discriminator on the CORDIC, updates the loop filter, forms the code
rate and sends one ``nco``. It then updates the detectors, scans for cross-correlation,
sends the data-arm prompt as a soft value and, every few dumps, a status record. A
refused ``nco`` is not repeated, because the next dump sends fresh rates. A refused
job or record stays due in the MODE word and is sent at the next dump. A refused soft
value is dropped, because a later one would carry the wrong epoch, and the symbol path
erases that epoch.

Correlators
~~~~~~~~~~~

Every channel uses one layout, so the program reads fixed accumulators. Offsets are in
1/256 chip, and the tracking arm is the pilot arm, or the data arm on C/A.

.. list-table::
   :header-rows: 1

   * - Correlator
     - Arm
     - Offset
     - Role
   * - 0, 1, 2
     - tracking
     - 0, +128, -128
     - prompt, early, late
   * - 3
     - tracking
     - 0, gated
     - gated code discriminator
   * - 4, 5, 6
     - data
     - 0, +128, -128
     - data prompt (soft value), early, late
   * - 7
     - tracking
     - +512
     - noise reference, two chips off the peak

Data RAM
~~~~~~~~

Each channel owns 16 words, written by firmware before the channel is enabled and then
by the program alone.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - MODE: routine 3:0, data on -Q 4, gated code loop 5, record due 6, job wanted 7,
       parameter set 10:8, cross-correlation flag 11, job posted 12, cross-correlation
       scan 13, soft values 14, dump count 27:16
   * - 1
     - carrier frequency F, NCO rate x 2^8
   * - 2
     - carrier acceleration A, NCO rate x 2^22 a dump
   * - 3, 4
     - nominal code rate, its fraction x 2^8 in bits 31:24 of word 4, and the aiding
       gain 2^23 x chip rate / carrier frequency in bits 23:0
   * - 5, 6
     - previous prompt for the FLL
   * - 7, 8, 9
     - averages of prompt power, noise power and I^2 - Q^2
   * - 10
     - C/N0 in 1/256 dB-Hz 15:0, lock flags 23:16, loss count 31:24
   * - 11
     - carrier frequency in 2^21 a kHz, for the cross-correlation scan
   * - 12
     - code loop gain
   * - 13
     - code discriminator x 2^16
   * - 14, 15
     - carrier rate of the latest update, code rate fraction carried to the next dump

Parameter sets of 16 words start at 0x600 and hold the filter gains, shifts, thresholds
and intervals of one dump period. Job templates of 8 words a band start at 0x680.
Firmware also sets every unused channel to the idle routine, because the
cross-correlation scan reads the MODE words of the whole band.

Fixed-point scaling
-------------------

The CORDIC angle is reduced to a phase error e in 2^-18 cycle, so it fits the 18-bit
multiplier. The third-order filter follows the usual integrator form with the loop
natural frequency w0 = BL / 0.7845.

.. list-table::
   :header-rows: 1

   * - Step
     - Operation
     - Gain
   * - acceleration
     - A += K3 e >> 7
     - K3 = 8 T^2 w0^3 S
   * - frequency
     - F += (A >> 14) + (K2 e >> 16)
     - K2 = T a3 w0^2 S / 4
   * - rate
     - (F + (K1 e >> 14)) >> 8
     - K1 = b3 w0 S / 16

Here T is the dump period and S = 2^40 / 20.46 MHz is the value of 1 Hz in F. The FLL
uses the phase change between dumps in the same two integrators, with a2 = 1.414 and
wf = BLf / 0.53, and A is cleared when the PLL takes over.

The code rate is the nominal rate plus carrier aiding plus the code loop term, all
formed with 8 fraction bits. The fraction left over is carried to the next dump, because
a 0.1 Hz loop asks for only a few code rate steps a dump and truncating them would slow
it by about 40 %. The code discriminator is (E^2 - L^2) / (E^2 + L^2), which is
4 tau at 0.5 chip spacing, or Re(G P*) / \|P\|^2 from the gated correlator, which is
2 tau inside the gate. Both are formed with ``div``.

C/N0 is (P - N) / (N T) from the averaged prompt and noise powers, with log2 taken from
the normalized ratio as m + 0.3466 m (1 - m). The phase lock flag is set when the
average of I^2 - Q^2 exceeds half the average power. A channel is flagged as
cross-correlation when another channel of its band, with the scan bit set, is at least
15 dB stronger and its carrier is a whole number of kHz away within 5 Hz.

Loop settings
-------------

.. list-table::
   :header-rows: 1

   * - Set
     - Use
     - T
     - Carrier loop
     - FLL
   * - 0
     - CL
     - 10 ms
     - 8 Hz, a3 0.85, b3 1.95
     - none
   * - 1
     - C/A, CM, I5, Q5
     - 1 ms
     - 10 Hz, a3 1.1, b3 2.4
     - none
   * - 2
     - pilot pull-in
     - 1 ms
     - 10 Hz, a3 1.1, b3 2.4
     - 8 Hz for 400 dumps

CL uses the third-order loop at 8 Hz of the reference document (The New L2 Civil
Signal, section Data and FEC Rates). At T = 10 ms the 8-block update delay and the
integrate-and-dump discriminator raise the noise bandwidth of the textbook gains to
about 9.8 Hz. We keep w0 and therefore the jerk response, and lower a3 and b3 to 0.85 and
1.95, which gives 9.05 Hz, the lowest found at this T. Longer dumps raise it further
and shorter ones lose SNR at 28 dB-Hz. The code loop bandwidth is set per channel,
down to 0.1 Hz.

Theory
~~~~~~

The acceptance figure compares the RMS carrier phase error, taken from the model's
truth as the mean phase error over each integration, with

   sigma^2 = BL / (C/N0) x (1 + 1 / (2 T C/N0)) + sigma_dyn^2

with BL = 8 Hz. C/N0 is that of the CL arm, the total less 3.01 dB for the CL share and
0.245 dB for the 3-bit wipe-off. sigma_dyn^2 is the mean square error of the
continuous third-order loop (a3 1.1, b3 2.4) run over the same trajectory, whose steady
state under a constant jerk is jerk / w0^3. The trajectory swings the acceleration
between +29.8 and -29.8 Hz/s at 9.6 Hz/s^2 with 2 s holds.

Verification
------------

The testbench ``ml_loop_tb`` (``dv/unit/loop``) loads the image through the register
port, sends dumps on the dump port as an engine would, answers commands as the
scheduler would and closes the loop through a correlation-domain model. Every routine
is checked against an instruction-set model of the processor
(``dv/model/ml_loop_model.svh``) written from the specification. Commands, soft values,
jobs, records and the routine's ``LOOP_LAST_CYCLES`` must match exactly, and the
counters and the channel words are read back and compared at the end of each test.
Random programs with forward branches, random dumps, random receiver readiness and
acquisition results check the instructions that the loop program does not use.

The specification does not say how many cycles pass from the fetch of a routine's
first instruction, where CYCLES is 0, to its execution. ``loop_cycles`` measures 3, and
the model uses that offset for CYCLES, ``LOOP_LAST_CYCLES`` and the cycle limit. Every
other figure of the timing table is checked as written.

The correlation-domain model works one block at a time. It keeps each channel's NCOs
in integer units as the engine does, promotes rate updates at their effective block
and places each dump epoch on its exact sample. For every stretch of samples at one
rate it adds the signal to the eight correlators from the true phase, frequency and
code delay, with the triangle or gated shape, arm power and duty, data symbols and an
optional cross-correlation line. Thermal noise is drawn once per dump with the
covariance of the correlator references. Real arithmetic is used throughout, and the
4-bit input quantization and the phase bias of the wipe-off sectors are not modelled.
``loop_model_stats`` checks its prompt amplitude, noise and correlator shapes against
their closed forms, and ``loop_model_pll`` closes a real-arithmetic copy of the CL loop
on it.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - CL through 29.8 Hz/s and 9.6 Hz/s^2, 60 s, 45 dB-Hz
     - no slip, RMS within 20 % of 3.19 deg
     - 3.19 deg, ratio 1.00, no slip
     - ``loop_uc2_45``
   * - same at 35 dB-Hz
     - no slip, RMS within 20 % of 5.16 deg
     - 5.39 deg, ratio 1.05, no slip
     - ``loop_uc2_35``
   * - same at 28 dB-Hz
     - no slip, RMS within 20 % of 10.55 deg
     - 12.15 deg, ratio 1.15, no slip
     - ``loop_uc2_28``
   * - same, 4 s at 45 dB-Hz
     - no slip, within 20 %
     - 3.32 deg against 3.46 deg, no slip
     - ``loop_uc2_short``
   * - Costas on C/A through zero Doppler at 29.8 Hz/s, 40 dB-Hz
     - no slip, within 20 %
     - 1.83 deg against 1.91 deg, no slip
     - ``loop_zero_doppler``
   * - code loop time constant at 0.1 Hz
     - 1 / (4 BL) = 2.5 s within 20 %
     - 2.50 s early-late, 2.42 s gated
     - ``loop_code_loop``, ``loop_code_gated``
   * - FLL pull-in of Q5 from 300 Hz
     - within 5 Hz, then phase lock
     - 1.43 Hz after 0.4 s, 7.3 deg RMS after, no slip
     - ``loop_pull_in``
   * - C/N0 against real arithmetic
     - within 0.1 dB
     - 0.023 dB worst
     - ``loop_detectors``
   * - C/N0 against truth, mean
     - within 1 dB
     - -0.04 dB on C/A, -0.44 dB on CL
     - ``loop_detectors``
   * - weak C/A on the line of a signal 21 dB stronger
     - flagged, others not
     - flagged, strong and true weak channels not
     - ``loop_xcorr``
   * - 72 dumps in one block, three bursts
     - every update within 8 blocks (105,944 cycles after its dump)
     - 36,401 cycles worst, no mailbox drop
     - ``loop_burst``
   * - longest routine
     - 1,200 cycles
     - 945 (Costas with the cross-correlation scan), 592 (PLL)
     - ``loop_burst``, ``loop_refusals``
   * - routines matching the instruction-set model, cycles included
     - every routine
     - every routine of every test, 640 of them random programs
     - all ``loop_*`` tests
   * - cycle limit and halt
     - as specified
     - 5 aborts and one halt, counters, MODE bit 31 and restart as the model
     - ``loop_limits``

The 60 s runs are in ``dv/tests/loop_long.list`` and run with
``TEST_LIST=dv/tests/loop_long.list TEST_TIMEOUT=3600 scripts/run_tests.sh``.

Known issues
~~~~~~~~~~~~

- An ``mts`` to the read-only CX or CY waits for the CORDIC in the RTL, although the
  timing table lists only ``mts`` to CZ. After ``vec r1, r2`` and ``mts cx, r1`` a read of
  CYCLES gives 170 where the table gives 140. ``loop_cycles`` fails on this, and the
  random programs leave out ``mts`` to CX and CY.
- At 28 dB-Hz the RMS error is within 20 % of the theory but with little margin, because
  the loop's noise bandwidth is 9.05 Hz rather than 8 Hz.
- The cross-correlation model holds the code lag between the two signals fixed, so the
  line does not fade as it would with a code Doppler difference.
- The CM-to-CL and L1-to-L2/L5 handovers are not written.
