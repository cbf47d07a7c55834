Loop program
============

The loop program (``sw/loop/ml_loop.s``) runs on ``ml_loop`` and closes the carrier and
code loops of every channel. It is assembled by ``scripts/ml_loop_asm.py`` into the
control-store image when a test starts, and firmware loads the image through
``LOOP_CS_ADDR`` and ``LOOP_CS_DATA``. The image is never committed.

Routines
--------

Control-store words 0 to 10 hold the routine table, so the routine field of a channel's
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
   * - 3, CL search
     - Costas on CM, then the CM-to-CL handover (see *Handovers*)
   * - 4, aided
     - L1-to-L2/L5 handover of a new L2C or L5 channel
   * - 5, inverted PLL
     - pure PLL on the negated prompt, for CL after Costas locked half a cycle off
   * - 6, L2 detect
     - Costas on CM in the L2 detect profile, passing the powers of both arms (see *Soft
       values*)
   * - 7, L1C Costas
     - Costas on the L1C pilot until the overlay is installed, then the change to
       routine 8 or 9 (see *L1C*)
   * - 8, L1C PLL
     - pure PLL on the L1C pilot with the overlay wiped, with side-peak moves
   * - 9, L1C inverted PLL
     - as 8 on the negated prompt, also negating the soft values
   * - 10, L1C handover
     - C/A-to-L1C handover of a new L1C channel

The tracking routines 0, 1, 3, 5, 6, 7, 8 and 9 share one body. For each dump it reads
the eight correlators, runs the carrier discriminator on the CORDIC, updates the loop
filter, forms the code rate and sends one ``nco``. It then updates the detectors, scans
for cross-correlation, sends its soft values and, every few dumps, a status record. A
channel also sends a status record at its first dump in a new routine, so firmware
learns that a handover has finished from the record stream. Neither search gives up on
its own, because the CL search starts again after its last candidate and a failed aided
job is posted again, so firmware decides when to stop one. A unit instruction is refused
only while the output slot of its port still holds an earlier word, so a word for a
receiver that is not ready waits there and leaves later. A refused ``nco`` is not
repeated, because the next dump sends fresh rates. A refused job or record stays due in
the MODE word and is sent at the next dump. A refused soft value is dropped, because a
later one would carry the wrong epoch, and the symbol path erases that epoch.

Correlators
~~~~~~~~~~~

Every tracking channel uses one layout, so the program reads fixed accumulators. Offsets
are in 1/256 chip, and the tracking arm is the pilot arm, or the data arm on C/A. An L2C
channel uses another layout while it tracks CM and searches for the CL phase (see
*Handovers*).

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

An L1C channel tracks on the pilot arm and uses the layout below, which keeps the prompt,
early, late, data prompt and noise correlators where the body reads them. Every pilot
correlator takes the TMBOC reference except correlator 3.

.. list-table::
   :header-rows: 1

   * - Correlator
     - Arm
     - Offset
     - Role
   * - 0, 1, 2
     - pilot
     - 0, +16, -16
     - prompt, early, late
   * - 3
     - pilot
     - 0, BOC(1,1)-only
     - prompt on the BOC(1,1) reference, not used by the program
   * - 4
     - data
     - 0
     - data prompt (soft value)
   * - 5, 6
     - pilot
     - +128, -128
     - very early and very late, for side peaks
   * - 7
     - pilot
     - +512
     - noise reference

The lanes are 0x0810_0800, 0x2800_0FF0, 0x0880_0000 and 0x0A00_0F80.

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
       scan 13, soft values 14, handover source 15, dump count 27:16, routine after
       the aided handover 30:28 (routine 4), code move not yet reported 29:28 (tracking
       routines)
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
     - filter frequency F in 2^21 a kHz, for the cross-correlation scan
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

The handovers use the free parts of the data RAM as well.

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
   * - 512 b + 384 + 4 c to + 3
     - extension words X0 to X3 of channel c of band b (see *Handovers*)
   * - 0x6A0 + 16 b
     - aided job settings of band b (1 and 2)
   * - 0x6D0 to 0x6D3
     - correlator lanes 4 to 7 of CL tracking
   * - 0x6E0 + c
     - epoch sample of L1 channel c, written when its MODE has the handover source bit
   * - 0x700
     - L1C side-peak count, the dumps in a row a side peak must win before a move, 0
       for no moves
   * - 0x740 + c
     - epoch field of the dump of that sample

Soft values
-----------

A channel with the soft values bit passes values to the symbol path at every dump except
the first after activation, whose epoch field holds the start block. Routines 0, 1, 3, 5
and 7 to 9 pass the data prompt (kind 0). It is the in-phase part of correlator 4, or
the negated quadrature part when the data sit on -Q, shifted right by the correlator
shift of the parameter set and held to 18 bits, then shifted right by the soft shift and
held to +/-32,767. Firmware gives such a channel symbol-path mode 1, 2 or 3, and an L1C
channel mode 5, one 100 sps symbol a 10 ms dump. Routine 9 negates the value, because
its carrier sits half a cycle from the pilot, so on routines 8 and 9 the sign is that of
the symbol sent when the data component is in phase with the pilot. On routine 7 the
sign is still open by half a cycle, and firmware decides it once the channel is on
routine 8 or 9.

Routine 6 serves symbol-path mode 4, which tells C/A from L2C on L2. Firmware starts the
channel in the L2 detect profile with the CM layout of *Handovers*, so the tracking arm
and correlator 4 are CM and correlator 5 is the pilot prompt, which is C/A in this
profile. The routine runs Costas on CM and passes two powers at each dump instead of the
prompt:

* kind 1, the data-arm power (I^2 + Q^2) / 2^8 of correlator 4,
* kind 2, the pilot-arm power (I^2 + Q^2) / 2^9 of correlator 5.

I and Q are scaled as the prompt is, and each power is held to 65,535. Firmware chooses
the soft shift so that a tracked signal stays below that. The pilot power is halved
because the pilot arm correlates every chip and the CM arm every second chip, so noise
alone gives sums of equal mean, which the symbol path calls undecided. With a CM prompt
power of S times the data arm's noise power, L2C is decided in the mean when S > 1. C/A of
the same signal power correlates over twice the chips, and C/A is decided when S > 1/2.

The data power goes first, because the symbol path ends its window on a kind 2 value, and
the pilot power is sent only when the data power was accepted, so both sums cover the
same dumps. A refused data power therefore drops both. The pilot power is refused when the
symbol path has not taken the data power from its slot by then, which leaves one data
power in the window without its pilot power and weighs that window toward L2C by one
dump. That cannot happen while the symbol path keeps its timing. The symbol path
takes a power in 8 cycles, and in 13 when it ends a window (CHECK, LOAD0, LOAD1, PREP,
POWER, DECIDE, four RECORD beats, WRITE0, WRITE1). The routine reads and scales correlator
5 between the two ``soft`` instructions, which puts them more than 13 cycles apart, and
the previous routine's last value leaves hundreds of cycles earlier.

Status records
--------------

The routine status byte of a status record (type 2, record bits 23:16) holds the routine
in bits 3:0 and, on routines 7 to 9, the latest code move in bits 5:4 (0 none, 1 half a
chip ahead, 3 half a chip back). A move is kept in MODE bits 29:28 until a record with it
has been accepted, and a move makes a record due, so the record of the dump that made
the move names it. Bits 7:6 are 0. The lock flags (record bits 31:24) are phase lock 0,
signal 1, FLL 2 and cross-correlation 3.

Fixed-point scaling
-------------------

The CORDIC angle is reduced to a phase error e in 2^-18 cycle, so it fits the 18-bit
multiplier. The third-order filter follows the usual integrator form with the natural
frequency w0 of the settings below.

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
15 dB stronger and its carrier is a whole number of kHz away within 5 Hz. The scan
compares the filter frequency F of both channels. The rate that is sent also carries the
proportional term, which on a channel tracking a 25 dB-Hz line moves by up to 8 Hz from
dump to dump and would clear the flag on about one dump in four.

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
     - 8.3 Hz, w0 9.63 rad/s, a3 0.85, b3 1.95
     - none
   * - 1
     - C/A, CM, I5, Q5
     - 1 ms
     - 10 Hz, w0 12.75 rad/s, a3 1.1, b3 2.4
     - none
   * - 2
     - pilot pull-in
     - 1 ms
     - 10 Hz, w0 12.75 rad/s, a3 1.1, b3 2.4
     - 8 Hz for 400 dumps
   * - 3
     - L1C pilot
     - 10 ms
     - 8.3 Hz, w0 9.63 rad/s, a3 0.85, b3 1.95
     - 4 Hz for 20 dumps

The code loop bandwidth is set per channel, down to 0.1 Hz.

CL gains
~~~~~~~~

CL uses the third-order loop with a one-sided noise bandwidth of 8 Hz from the
reference document (The New L2 Civil Signal, section Data and FEC Rates). The textbook
gains (w0 = BL / 0.7845, a3 1.1, b3 2.4) hold for a continuous loop. At T = 10 ms the
loop is far from that, because the discriminator measures the mean phase of the whole
integration and the rate takes effect 7 to 8 blocks after the epoch. We therefore design
the gains in z with that delay.

Let the rate w_k, in rad/s, be sent at the epoch t_k and take effect at t_k + D. The
NCO phase at the epoch is then phi_(k+1) = phi_k + D w_(k-1) + (T - D) w_k, and the mean
phase over the integration from t_k to t_(k+1) is phi_k + (D^2 / 2 + D (T - D)) w_(k-1) / T
+ (T - D)^2 w_k / (2 T). The filter is

   G(z) = b3 w0 + T a3 w0^2 / (1 - z^-1) + T^2 w0^3 / (1 - z^-1)^2

which the fixed-point scaling above implements. The closed loop H = L / (1 + L), with L the
filter times the NCO, gives the noise bandwidth as the mean of \|H\|^2 over the unit
circle divided by 2 T, the bandwidth whose phase variance is BL / (C/N0) for a
discriminator noise of 1 / (2 T C/N0). We take D as the mean of 7.5 blocks (187.7 us),
and 7 or 8 blocks change BL by 0.002 Hz. The script solves for w0:

.. code-block:: python

   import numpy as np

   T, D = 0.010, 7.5 * 512 / 20.46e6
   z = np.exp(1j * np.pi * (np.arange(1 << 15) + 0.5) / (1 << 15))

   def noise_bandwidth(w0, a3, b3):
       filt = b3 * w0 + T * a3 * w0**2 / (1 - 1 / z) + T**2 * w0**3 / (1 - 1 / z)**2
       nco = ((D / z + T - D) / (z - 1) + (D * D / 2 + D * (T - D)) / T / z
              + (T - D)**2 / (2 * T)) / z
       loop = filt * nco
       return np.mean(np.abs(loop / (1 + loop))**2) / (2 * T)

   def natural_frequency(a3, b3, target=8.0):
       low, high = 4.0, 12.0
       for _ in range(60):
           mid = (low + high) / 2
           low, high = (mid, high) if noise_bandwidth(mid, a3, b3) < target else (low, mid)
       return low

The steady error under a constant jerk is jerk / w0^3 whatever a3 and b3 are, so for a
given BL the best shape is the one that allows the largest w0. A search over a3 and b3
with every closed-loop pole inside the unit circle gives its largest w0 near a3 0.85,
b3 1.95, the shape that also gives the lowest BL at the textbook w0. We keep that shape
and lower w0.

.. list-table::
   :header-rows: 1

   * - a3, b3
     - w0
     - BL
     - jerk gain w0^3 against the continuous loop
     - phase margin
     - gain margins
   * - 1.1, 2.4
     - 10.20 rad/s
     - 9.66 Hz
     - 1.00
     - 63.4 deg
     - -9.0 dB, +17.5 dB
   * - 1.1, 2.4
     - 8.704 rad/s
     - 8.00 Hz
     - 0.62
     - 65.5 deg
     - -8.9 dB, +18.9 dB
   * - 0.85, 1.95
     - 10.20 rad/s
     - 8.87 Hz
     - 1.00
     - 61.6 deg
     - -5.2 dB, +19.3 dB
   * - 0.85, 1.95
     - 9.321 rad/s
     - 8.00 Hz
     - 0.76
     - 62.6 deg
     - -5.1 dB, +20.1 dB
   * - 0.85, 1.95
     - 9.63 rad/s
     - 8.30 Hz
     - 0.84
     - 62.2 deg
     - -5.1 dB, +19.8 dB

No shape with 8 Hz reaches the jerk gain of the continuous 8 Hz loop at this T, so the
dynamic error grows as BL comes down, while the error at 28 dB-Hz hardly changes. We
measured both with the real-arithmetic loop of ``loop_model_pll`` over the use-case
trajectory for 60 s (``+bw`` set to 0.7845 w0).

.. list-table::
   :header-rows: 1

   * - w0
     - BL
     - RMS at 45 dB-Hz, theory 3.19 deg
     - RMS at 28 dB-Hz, theory 10.55 deg
   * - 9.321 rad/s
     - 8.00 Hz
     - 4.06 deg (1.27)
     - 11.73 deg (1.11)
   * - 9.63 rad/s
     - 8.30 Hz
     - 3.72 deg (1.17)
     - 11.84 deg (1.12)
   * - 10.20 rad/s
     - 8.87 Hz
     - 3.23 deg (1.01)
     - 12.00 deg (1.14)

The excess at 28 dB-Hz comes from the discriminator rather than the bandwidth. At a
dump SNR 2 T C/N0 of 5.97 a Monte Carlo of the arctangent on Gaussian noise gives a phase
variance of 1.33 / (2 T C/N0), where the theory allows 1.17 / (2 T C/N0). An exact 8 Hz therefore costs the 45 dB-Hz case its
place within 20 % and buys little at 28 dB-Hz. Set 0 uses w0 9.63 rad/s, which keeps BL
within 4 % of 8 Hz and the jerk gain at 0.84. Its largest closed-loop pole radius is
0.989. ``loop_bandwidth`` measures the bandwidth on the loop bench (see *Results*).
Set 1 and set 2 keep the textbook gains, because at T = 1 ms their noise bandwidth in z
is 10.27 Hz.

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

Handovers
---------

CM to CL
~~~~~~~~

An L2C channel that starts on routine 3 tracks CM with Costas and then resolves the CL
phase. Firmware starts it with a dump period of 10 ms, parameter set 0 and the CM
layout below. It writes the CL layout to 0x6D0, clears X0 and writes the parity into
X1 and the candidates into X3. The tracking body runs as for Costas, and a search step
follows it on every dump.

.. list-table::
   :header-rows: 1

   * - Correlator
     - CM layout
     - CL layout
   * - 0, 1, 2, 3
     - data arm, as the tracking arm
     - pilot arm
   * - 4, 6
     - data prompt and late
     - data prompt and late
   * - 5
     - pilot prompt, the CL probe
     - data early
   * - 7
     - data arm, noise
     - pilot arm, noise

The CL phase j of a request names the CL state at a CM epoch (see *CL phase requests* in
the specification), and it advances by one each CM period. We therefore search over a
hypothesis h, the phase at CM epoch number 0, and request j = (h + n) mod 75 at CM epoch
n. The dump with epoch field k ends at a CM epoch when k + p is even, where p is the
parity bit in X1. After INIT the first epoch falls on chip 10,230 of the CM period, so
p is 1, and firmware inverts it when it slews the code by an odd number of 10 ms before
START. The CM epoch that ends dump k has number (k + p) / 2.

The search goes through these stages, held in X0.

#. Wait until the phase lock flag is set and the dump count is at least 32, so that the
   averages and Costas have settled.
#. Request the next candidate with ``cmd cl_phase``, for the next dump E that ends at a
   CM epoch (k + 1 or k + 2). The candidates are h0 + i for i = 0, 1, ... up to the
   count in X3, and the search starts again at h0 after the last one.
#. At the first dump after E, which integrates wholly over the installed phase, compare
   the probe power with the averages of words 7 and 8. The test passes when the probe
   power is at least (P + N) / 2, half way from the noise average N to the prompt
   average P. Both arms carry half the power, so the right phase brings the probe to P
   and a wrong one leaves only noise. A miss requests the next candidate in the same
   dump, so each candidate costs one CM period.
#. A hit is confirmed by the same test on the next dump, to keep false alarms at low
   C/N0 from ending the search.
#. Write the CL layout to lanes 4 to 7 with one WRITE each, then switch the MODE word to
   routine 0, or to routine 5 when the CL probe was negative, with the record due bit
   set. The filter state carries over, since both sides use parameter set 0.

The search step adds about 120 cycles to the body (685 against about 565 in
``loop_handover_cl``), so even an L2C channel with the cross-correlation scan would stay
near 1,080 cycles, below the limit. All 75 candidates
take at most 75 CM periods, which is 1.5 s, plus the confirmation.
Fewer are enough when firmware knows the time of transmission. The CL phase at a CM epoch
is the number of whole CM periods since the last 1.5 s CL epoch of the satellite, so it
follows from the transmission time modulo 1.5 s. With the time base frame aligned to GPS
time, the reception time of each CM epoch is known, and the travel time of 67 to 86 ms
for a satellite above the horizon spans at most two CM periods, so two candidates cover
it. Once the C/A channel of the same satellite has its time of week, the transmission
time is known directly and one candidate is enough. We use 75 only without either.

A refused ``cmd`` leaves the stage unchanged, so the request is sent again at the next
dump. A request that the scheduler rejects (BUSY while another channel of the band holds
the CL entry, or late) is not visible to the program. The test then fails and the search
moves on, and the missed candidate comes round again on the next pass. The WRITEs of the
switch are sent in lane order, and a refused one is sent again at the next dump.
Costas goes on meanwhile, because it works on either arm. A WRITE takes effect at the
channel's next context load, so the first CL dump holds a few blocks of the old layout.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - X0
     - stage 1:0 (0 waiting, 1 requested, 2 confirming, 3 switching), CL probe negative
       2, candidates tried 15:8, lanes written 19:16
   * - X1
     - epoch E of the latest request 15:0, parity p 31
   * - X3
     - first candidate h0 6:0, number of candidates 14:8 (0 stands for 75), written by
       firmware

L1 to L2 and L5
~~~~~~~~~~~~~~~

A locked C/A channel hands its carrier and code timing to a new L2C or L5 channel of the
same satellite. ``cmd`` and ``nco`` reach only the channel of the dump being served, so
the new channel does the work in its own routine 4. Firmware sets the handover source bit
in the MODE word of the C/A channel, which then writes the tracking sample of each epoch,
modulo 2^25, to 0x6E0 + c. It enables and starts the new channel with the settings below,
its MODE at routine 4, the tracking parameter set and the routine to follow in bits
30:28. On L2C it must start the CM period within half a millisecond of the right one,
which it takes from the C/A bit edge that the symbol path found, because the source gives
the code timing only modulo one millisecond.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents during the handover
   * - 1
     - carrier frequency, from the source
   * - 3, 4
     - nominal code rate and aiding gain, as for tracking
   * - 5
     - data RAM address of the source channel 10:0, carrier ratio x 2^17 in 31:14
       (102,135 for 1200/1540, 97,879 for 1150/1540)
   * - 6, 7, 8
     - initial states of LFSR 0, 1 and 2 for the replica (JOB1, JOB2, JOB3)
   * - 10
     - code rate offset of the latest update
   * - 12
     - code loop gain
   * - X0
     - stage 1:0, dumps waited for the result 15:8, peak bin less the centre bin 23:16
   * - X1
     - block of the latest dump 15:0, parity p 31
   * - X2
     - code offset left in 2^-16 chip, or the epoch sample of the job while it runs

On every dump until the switch the routine sets its carrier to the source's filter
frequency times the ratio and its code rate to the nominal rate plus carrier aiding and
the code rate offset of the stage.

#. Stage 0 waits for the source's phase lock flag and skips the first dump. The offset
   of the code is then the fraction of a millisecond from the source's latest epoch to
   this dump's epoch, times the chips of a millisecond, taken between -0.5 and 0.5 ms.
   All codes of a satellite start their milliseconds together, apart from an
   inter-signal bias of a few nanoseconds that the search removes.
#. Stage 1 moves the code by a code rate offset of the remaining offset x 2^32 / N,
   where N is the samples of a dump, limited to an eighth of the nominal rate. The offset
   sent at one dump runs from its effective block to the next dump's, so at each dump the
   routine subtracts exactly what it moved, 512 x blocks x offset / 2^32 chips. Once less
   than a chip is left and the last offset was zero, it posts the aided job.
#. Stage 2 waits for the result in slot 0x780 + 8 (c mod 16). The job tag is
   32 b + c, and the whole header (type, band, channel, generation, source and tag) must
   match, because channels with the same low channel bits share the slot. A result with a
   status other than OK, a peak power below 2^s times the noise mean (s in word 13 of the
   settings), or no result within the timeout posts the job again.
#. Stage 3 moves the code by the offset the search found in the same way, to within 1/16
   chip. The carrier then moves to the peak bin, the loop words are cleared and the MODE
   word takes the routine in bits 30:28 with a dump count of 0 and the record due bit
   set.

The job names the replica that should arrive a little after the snapshot starts. The
local chip at the dump epoch is 0 on L5 and, on L2C, 0 at a CM epoch and 10,230 at the
other dumps. The replica starts at that chip plus the chip lead. A peak at lag t means that
the replica's first chip began at tracking sample r (S + t), where S is the start field of
the record and r is 10 on L2 and 1 on L5, so the code offset is the chip lead less the
chips the local code advanced from its epoch to that sample. Both jobs name their
snapshot on a predicted code epoch, because the search applies no secondary code or data
symbol and a coherent window must run from one epoch to the next. The L5 snapshot is
named to start 19,436 samples after the dump's epoch, 1,024 samples before the next one,
and the chip lead of 10,230 (one whole period) puts that next epoch at lag 1,024. An NH20
chip change inside the millisecond would otherwise split the peak into bins on either
side of the true one. The L5 job sums ten such milliseconds in power, and its drift field
follows the code Doppler from the carrier aiding, so every millisecond stays on an epoch.
The L2 job is posted only at a dump between CM epochs. Its reference sample is half a CM
period later, at the next CM epoch, and the code phase (chip lead less half of word 7)
starts the replica at that epoch's chip 0, so the 20 ms window holds exactly one CM
period. Keeping the reference within half a period also keeps the sample count of the
result within the multiplier's range.

.. list-table::
   :header-rows: 1

   * - Word of 0x6A0 + 16 b
     - Use
     - L2 (aided CM)
     - L5 (aided L5)
   * - 0
     - JOB0 without the tags
     - mode 1, L2C profile, data arm, N 1
     - mode 2, L5 profile, pilot arm, N 10
   * - 1
     - coherent field of JOB1
     - 20
     - 1
   * - 2, 3
     - spacing of JOB4, bins of JOB5
     - 10 (19.5 Hz), 5
     - 10 (195 Hz), 5
   * - 4
     - snapshot start after the dump, samples
     - 194,360
     - 19,436
   * - 5
     - chip lead
     - 5,115
     - 10,230
   * - 6
     - tracking samples a snapshot sample, r
     - 10
     - 1
   * - 7
     - local chip at a dump that is not a CM epoch
     - 10,230
     - 0
   * - 8
     - centre rate less the rate of bin 0, 2^-24 cycle a sample
     - 320
     - 320
   * - 9
     - carrier step a bin, in units of 2^8 of word 1
     - 4,096
     - 40,960
   * - 10
     - centre bin
     - 2
     - 2
   * - 11
     - chips a millisecond
     - 1,023
     - 10,230
   * - 12
     - samples a dump, N
     - 204,600
     - 20,460
   * - 13
     - peak over noise, as a power of two
     - 3
     - 2
   * - 14
     - timeout in dumps
     - 8
     - 40

A refused ``nco`` leaves the previous offset running, and the next dump accounts for it.
A refused ``job`` is posted again at the next dump. A job that waits in its slot past its
snapshot start comes back late (status 7) and is posted again. These settings assume the dump
periods of the table (10 ms on L2C, 1 ms on L5).

L1C
---

An L1C channel tracks the pilot and passes the data prompt to the symbol path. Firmware
sets it up on the L1C code profile with a 10 ms dump period, parameter set 3, the L1C
layout of *Correlators* and the soft values bit. It normally enters through the handover
from a C/A channel (routine 10), runs Costas on the pilot (routine 7) until firmware has
installed the overlay phase, and then runs the PLL on the wiped pilot (routine 8, or 9
when Costas sat half a cycle off). Routines 7 to 9 run the common body with FLL
assist over the first 20 dumps, the carrier-aided code loop, C/N0 and lock, as on CL.
C/N0 and lock are those of the pilot.

Code loop
~~~~~~~~~

The pilot early and late correlators sit at +/-1/16 chip, inside the main lobe of the
BOC(6,1) correlation (1/12 chip), so both parts of the TMBOC correlation add to the
slope. The discriminator (E^2 - L^2) / (E^2 + L^2) is then 16.0 tau near zero on the
TMBOC correlation and keeps its sign out to a third of a chip. Firmware sets the code loop
gain from that slope instead of the 4 tau of the BPSK layout. The correlation falls to
0.66 at 1/16 chip and to -0.38 at half a chip.

Costas to PLL
~~~~~~~~~~~~~

Until the overlay phase is installed the wiped pilot changes sign from period to period,
so routine 7 runs Costas. Firmware then does the following.

#. It waits for the phase lock flag in a status record of routine 7.
#. It computes the overlay bit k of the code period after the dump of epoch field E from
   GPS time, with E at least two dumps after the latest record, and writes ``CH_OVERLAY``.
#. It reads ``CH_STATUS`` bits 18:16 until the entry is installed. A late entry
   (interrupt bit 30) needs a new request with a later E.
#. It writes X3 of the channel with bit 31 set and E in bits 15:0, through
   ``LOOP_DATA_ADDR`` and ``LOOP_DATA_DATA``.

Routine 7 reads X3 at every dump. At the first dump whose epoch field is 1 to 32,767
after E, which is wholly on the installed overlay, it changes to routine 8 when the
in-phase part of the pilot prompt is positive or zero and to routine 9 otherwise, with the
record due bit set. The dump count, the filter and the averages carry over. A wrong sign
(about one change in 700 at 28 dB-Hz, from a dump SNR 2 T C/N0 of 8.9 on the pilot)
costs one half-cycle slip, after which the PLL holds half a cycle from where it started
and the data sign is right again, because each routine's soft values follow its own lock
point. The program never writes X3, and firmware writes it only after the install, so
the two never race. A dump between the install and the write stays on Costas, which does
no harm. Firmware keeps bit 31 of X3 clear until then (the handover uses bits 15:0).

Side peaks
~~~~~~~~~~

The BOC correlation has side peaks half a chip either side of the main peak, and the
narrow discriminator holds on them as well (its stable point there is 0.55 chip out). On
routines 7 to 9 the program counts, for each side, the dumps in a row on which the very
early (correlator 5) or very late (correlator 6) power exceeds the prompt power, each
power formed from the scaled correlator as I^2 + Q^2. When a count reaches the side-peak
count at 0x700, the update of that dump moves the code half a chip toward that side
(very early ahead, very late back, the stronger one when both are due). The update goes
out as ``cmd nco`` with the effective block and the move in AUX, because ``nco`` carries
no move. The scheduler applies it as a code rate offset over exactly the effective block
(see *Code moves* in the interface specification), so the generator only advances.

A move restarts both counts, makes a status record due and reports the move there (see
*Status records*). A refused update keeps its counts, so the move is tried again at the
next dump. The side-peak step also clears the channel's scan bit, because the
cross-correlation scan is meant for C/A lines, and without the scan the longest L1C
routine stays under 800 cycles.

A side peak has the opposite sign of the main peak, so routines 8 and 9 must change to
each other when the move reaches the prompt. We let the prompt decide instead of the
command, because a move that waits in the command slot reaches the engine late, and one
that a later update replaces before its promotion never does. After a move, a sign check
runs ahead of the carrier discriminator for up to 4 dumps. When the prompt, as the routine
takes it, is negative and larger than its quadrature part, the routine changes to the
other one, and this dump's discriminator, soft value and the prompt kept for the FLL take
the new sign at once. After 4 dumps without it the move is taken as lost and counting
starts again, so a lost move is followed by a second one and a second record. No move is
counted while the check waits. Routine 7 needs no check and clears it at every dump, but
a move in the dump that changes to the PLL leaves the check to the new routine. X0 holds
the two counts in bits 7:0 and 15:8 and the dumps left to the check in bits 18:16.

On the main peak the very early and very late powers are 0.14 of the prompt power. With
a count of 8 a false move needs 8 dumps in a row of noise beating that margin, and none
was seen in the 60 s runs at 28 dB-Hz.

C/A to L1C
~~~~~~~~~~

A locked C/A channel with bit sync hands its carrier and code timing to a new L1C channel
of the same satellite on another L1 channel number. Both signals keep their code epochs on
GPS time, so the L1C code periods start on C/A epochs a whole number of 10 ms from a C/A
bit edge, and the C/A millisecond within the 10 ms period and the C/A chip give the L1C
code index. As for the
L2 and L5 handovers, the new channel does the work in its own routine (10).

The source runs with 1 ms dumps and the handover source bit, so at each dump it writes its
epoch sample to 0x6E0 + c and the dump's epoch field to 0x740 + c. Firmware enables a free
L1 channel, writes its CFG (L1C profile, 10 ms), the L1C layout, the Weil and overlay
lanes, INITs it and STARTs it with an NCO at the source's rates. It writes the words below
and sets the MODE word to routine 10, parameter set 3 and the soft values bit.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents during the handover
   * - 1
     - carrier frequency, from the source
   * - 3, 4
     - nominal code rate and aiding gain of L1
   * - 5
     - data RAM address of the source channel 10:0
   * - 10
     - 0, the code rate offset of the latest update
   * - 12
     - code loop gain of the L1C layout
   * - X0, X1, X2
     - 0 at the start, then the stage, the block of the latest dump and the code offset
       left in 2^-16 chip
   * - X3
     - epoch field of the first value of a C/A bit of the source, as the symbol path's
       C/A bit records give it, at most 32,767 dumps before the handover ends, with bit
       31 clear

#. Stage 0 follows the source's carrier, waits for its phase lock flag and skips the
   first dump. It takes the latest epoch sample S and epoch field E of the source and
   m = (E - X3 + 1) mod 10, the millisecond of that epoch within the L1C period, so the
   source epoch is L1C chip 1,023 m. This channel's epoch sample S' is its local chip
   0, so the code offset is (20,460 m + S' - S) / 20 chips at 20 samples a chip, taken
   within half a period (5,115 chips).
#. Stage 1 moves the code by rate offsets exactly as stage 1 of the aided handover, at
   most an eighth of the code rate (1,279 chips a dump), until less than 1/128 chip is
   left and the last offset was zero.
#. The tracking words are then cleared with a dump count of 0, so the FLL runs first, X0
   to X2 are cleared and the MODE word takes routine 7 with the record due bit set.

The carrier is the source's filter frequency F at every dump until the change, since both
signals share the L1 carrier. The inter-signal bias of the two signals and the code
Doppler over the offset (at most 0.03 chip) are left to the code loop. No acquisition job
is needed, because the C/A timing fixes the code index.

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
their closed forms, and ``loop_model_pll`` closes a real-arithmetic third-order loop on
it. That loop keeps w0 = 8 / 0.7845 rad/s with a3 0.85 and b3 1.95, whose jerk response is
the one the theory assumes, because the test checks the model rather than the CL gains.

For the handovers the bench also acts on the commands a routine sends and on its jobs.

- A CL phase request is installed when the channel's dump of epoch count E ends at a
  local CM epoch, and is dropped as late otherwise. The CL arm then correlates only if
  the installed phase, carried back to the local CM period 0, equals the true CL phase.
- A WRITE of lanes 4 to 7 changes the correlator layout from the next block.
- An aided job is answered from the truth. The bench finds the tracking sample at which
  the replica's first chip arrives after the snapshot start (two blocks after the dump
  for a job with now set), converts it to a lag, adds a uniform error of up to 0.3 lag
  and rounds it, so the lag is off by up to 0.8 lag (0.4 chip). The bin is the one
  nearest the true Doppler, the peak is 200 times the noise mean, and the record arrives
  when the snapshot and the search of the budget would have ended. A job whose start
  has already passed gets a late record (status 7) at once.
- The source and the new channel follow one trajectory scaled by the carrier ratio, and
  their true codes keep their milliseconds together apart from an inter-signal bias of
  0.15 chip on L2C and 1.3 chips on L5. The new channel starts at the block that puts its
  code 0.31 ms (L2C) or 0.37 ms (L5) off.

For the L2 detect routine the pilot arm of the model correlates every chip and carries no
signal until the test moves the signal from CM to C/A on the pilot arm. ``loop_l2_detect``
computes both powers of every dump from its correlators, checks the two ``soft``
instructions' distance in cycles, and holds the soft port not ready for 5 ms. At the top,
``top_sym_detect`` runs the routine into ``ml_sym`` and checks that no power is refused.

For L1C each correlator correlates with its arm through the correlation of its own
reference subcarrier with the signal's over one chip of random code: BOC(1,1) with
BOC(1,1) on the data arm and on 29 of every 33 pilot chips, and BOC(6,1) (BOC(1,1) for a
BOC(1,1)-only correlator) with BOC(6,1) on the other 4. These are exact sums on a grid of
1/3,072 chip, tabulated every 1/256 chip and interpolated, and the noise covariance takes
the same tables for each pair of references. The pilot has three quarters of the power
and the data one quarter, in phase with it, with one data symbol a code period. Code
errors wrap at the 10,230-chip period. Until the overlay is installed the pilot takes a
random sign for each true code period. The bench installs an overlay request after the
dump of its epoch count E and drops it as late once that dump has passed. An update with
a code move runs the block of its promotion at the rate plus or minus 2^22. The
subcarriers are continuous in the model, so the engine's 20 samples a chip and its
subcarrier sign per 1/256 chip are not modelled. ``loop_model_l1c`` checks the pilot and
data amplitudes, the early, late, BOC(1,1)-only and very early and very late correlations
and the noise correlation of two pilot references against their closed forms.

- ``loop_l1c_uc2_short`` and the runs of ``dv/tests/l1c_loop_long.list`` hold the pilot
  PLL (routine 8, overlay wiped from the start) through the use case 2 trajectory, with
  the theory of *Theory* at the pilot C/N0 (the total less 1.25 dB and the 0.245 dB of
  the wipe-off).
- ``loop_l1c_side_peak`` starts two pairs of channels on the side peaks, 0.5 chip ahead
  and behind, on routine 9 with the carrier on the truth, and a fifth on the main peak
  on routine 8. The first pair runs on set 3 with its FLL and the second on set 0
  without one. The L1 command port is not ready from 70 to 120 ms, over the dumps that
  reach the count, so moves are refused, and the first update into the waiting slot
  leaves late and is replaced by the channel's next one. The bench counts the moves the
  engine makes and those replaced before their promotion. The phase error is taken with
  no offset across the move, so a missed change of routine or of the FLL's prompt shows
  as a slip or a large error. Without the change of routine, without the FLL prompt
  negation or without the sign check the test fails.
- ``loop_l1c_handover`` hands a 45 dB-Hz C/A channel over to an L1C channel started
  3,000 to 3,500 chips off, whose code periods start on the C/A bit edges plus a bias of
  0.02 chip. ``loop_l1c_handover_back`` starts it 5,091 chips behind instead. The bench
  gives X3 from the source's millisecond count. It then sends an
  overlay request for an epoch already passed and one on time, writes X3 after the
  install, and expects routine 8 or 9 from the Costas lock point of the truth over the
  last 0.2 s. Every soft value after the change must have the sign of the symbol sent,
  and the C/N0 estimate must be within 1 dB of the pilot's.
  ``loop_l1c_switch`` does the same from routine 7 with the carrier 0.47 cycle off.
- ``loop_l1c_burst`` runs the burst of ``loop_burst`` at 10 ms with 24 L1C channels on
  L1, each on a side peak with a side-peak count of 1, the scan bit set, a job wanted
  that the port refuses and bit 31 of X3 set with E = 0. The bench leaves the code in
  place, so every L1C routine moves the code and sends a status record, and the second
  burst also runs the FLL and the change to the PLL. The scan bits must be clear at
  the end.

The handover tests take the code and phase errors from the truth over 0.6 s, starting
0.6 s after the channel reached its final routine. ``loop_handover_l2`` loses the first
aided result, as when another channel overwrites the slot, and ``loop_handover_l5``
holds the job port not ready for 15 ms, so its first job waits in the output slot past
its start and comes back late. Both retry paths are therefore taken. After each routine change
the first status record of the channel must name the new routine and come from the
channel's next dump.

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
     - 3.69 deg, ratio 1.16, no slip
     - ``loop_uc2_45``
   * - same at 35 dB-Hz
     - no slip, RMS within 20 % of 5.16 deg
     - 5.60 deg, ratio 1.09, no slip
     - ``loop_uc2_35``
   * - same at 28 dB-Hz
     - no slip, RMS within 20 % of 10.55 deg
     - 11.88 deg, ratio 1.13, no slip
     - ``loop_uc2_28``
   * - same, 4 s at 45 dB-Hz
     - no slip, within 20 %
     - 3.86 deg against 3.46 deg (1.12), no slip
     - ``loop_uc2_short``
   * - noise bandwidth of set 0
     - 8 Hz, checked within 5 %
     - 8.23 Hz from the response to a 0.05-cycle phase step without noise, 8.48 Hz
       from the phase error variance over 20 s at 45 dB-Hz (spread about 8 %)
     - ``loop_bandwidth``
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
     - flagged at every sample, others never
     - flagged at 50 of 50 samples over the last 0.5 s, at most 0.62 Hz from the line
       against 5 Hz, C/N0 margin 10.7 dB, strong and true weak channels never
     - ``loop_xcorr``
   * - 72 dumps in one block, three bursts, L2 on the L2 detect routine
     - every update within 8 blocks (105,944 cycles after its dump)
     - 46,963 cycles worst, no mailbox drop
     - ``loop_burst``
   * - longest routine
     - 1,200 cycles
     - 1,006 (L2 detect with the cross-correlation scan), 966 (Costas with the scan), 582
       (PLL), 621 (L2 detect), 703 (CL search), 688 and 600 (runs with the aided
       handover to L2C and L5)
     - ``loop_burst``, ``loop_uc2_short``, ``loop_l2_detect``, ``loop_handover_*``
   * - longest L1C routine
     - 1,200 cycles
     - 794 (routine 7 with the FLL, a code move, a refused job, a record and the change
       to the PLL), 752 (routine 9 with a move or the sign check), 737 (routine 7), 735
       (routine 8), 262 (routine 10)
     - ``loop_l1c_burst``, ``loop_l1c_side_peak``, ``loop_l1c_handover``
   * - L1C pilot through 29.8 Hz/s and 9.6 Hz/s^2, 60 s, 45 dB-Hz
     - no slip, RMS within 20 % of 3.10 deg
     - 3.71 deg, ratio 1.196, no slip, no code move
     - ``loop_l1c_uc2_45``
   * - same at 35 dB-Hz
     - no slip, RMS within 20 % of 4.52 deg
     - 4.99 deg, ratio 1.104, no slip, no code move
     - ``loop_l1c_uc2_35``
   * - same at 28 dB-Hz
     - no slip, RMS within 20 % of 8.59 deg
     - 9.10 deg, ratio 1.060, no slip, no code move
     - ``loop_l1c_uc2_28``
   * - same, 4 s at 45 dB-Hz
     - no slip, within 20 %
     - 3.90 deg against 3.37 deg (1.157), no slip
     - ``loop_l1c_uc2_short``
   * - L1C side peaks at +0.5 and -0.5 chip, 45 dB-Hz, count 8, with and without the FLL,
       L1 command port not ready from 70 to 120 ms
     - one move each toward the main peak in the engine, a status record for each move
       the program made, the PLL held, code within 0.05 chip from 0.3 s after the move;
       no move on the main peak
     - four moves in the right direction at 0.14 to 0.20 s, one after a first move that
       waited in the slot and was replaced, with a record for each of the five; worst
       code after 0.0063 chip, 1.32 to 1.58 deg RMS, no slip, routine 8 at the end;
       main-peak channel no move, 0.0104 chip worst; 24 refusals in the window
     - ``loop_l1c_side_peak``
   * - C/A to L1C at 45 dB-Hz, started 3,014 chips ahead and 5,091 chips behind
     - code within 0.1 chip after the handover
     - handed over 0.080 s and 0.100 s after the start, 0.0381 and 0.0421 chip worst
       over the next 0.1 s
     - ``loop_l1c_handover``, ``loop_l1c_handover_back``
   * - L1C Costas to PLL, a late overlay request, then one on time
     - late request changes nothing, routine from the Costas lock point, PLL held, every
       data symbol with the sign sent
     - Costas at -0.02 cycle, routine 8, 2.08 deg RMS, 128 soft values right; from 0.47
       cycle off Costas at 0.53 cycle, routine 9, 4.37 deg RMS, 128 soft values right; no
       slip; C/N0 43.20 and 42.80 dB-Hz against 43.51 on the pilot
     - ``loop_l1c_handover``, ``loop_l1c_switch``
   * - L2 detect powers, CM at 45 dB-Hz with 1 ms dumps, then C/A on the pilot arm
     - each power that of its dump, the two more than 13 cycles apart, sums deciding
       L2C before the switch and C/A after, one refusal a refused dump
     - 254 dumps exact; data and pilot powers 3,341 and 249 a dump before the switch,
       223 and 6,969 after; 29 cycles apart; 5 refusals in 5 refused dumps
     - ``loop_l2_detect``
   * - CM to CL at 45 dB-Hz, 75 candidates from 0, command port refused for 60 ms
     - CL phase resolved, PLL on CL locked
     - right phase (22) at 0.86 s, PLL inverted after Costas locked half a cycle off,
       1.59 deg RMS, no slip, status record of routine 5 from the next dump
     - ``loop_handover_cl``
   * - L1 to L2C, started 0.31 ms off, first result lost, then CM to CL over 5
       candidates
     - code within 0.1 chip after pull-in, carrier locked, CL phase resolved
     - job posted again after the timeout, handed over 0.19 s after the start, lag error
       -0.26, right phase, code 0.0150 chip worst, 2.39 deg RMS, no slip, status records
       of routines 3 and 0 from the dumps after each change
     - ``loop_handover_l2``
   * - L1 to L5, started 0.37 ms (3,774 chips) off, job port not ready for 15 ms
     - code within 0.1 chip after pull-in, carrier locked
     - first job waited in its slot past its start and came back late, second job
       handed over 55 ms after the start, lag error 0.14, code 0.0240 chip worst,
       7.69 deg RMS, no slip, status record of routine 0 from the next dump
     - ``loop_handover_l5``
   * - routines matching the instruction-set model, cycles included
     - every routine
     - every routine of every test, 640 of them random programs
     - all ``loop_*`` tests
   * - cycle limit and halt
     - as specified
     - 5 aborts and one halt, counters, MODE bit 31 and restart as the model
     - ``loop_limits``

The 60 s runs are in ``dv/tests/loop_long.list`` (``make loop-long``) and
``dv/tests/l1c_loop_long.list`` (``make l1c-loop-long``).

Known issues
~~~~~~~~~~~~

- Routine 6 keeps Costas on CM after the satellite has switched to C/A, so the carrier
  and code loops then run on noise. The C/A power holds only while the code stays within
  a chip, and firmware must answer the detection interrupt by moving the channel to the
  C/A profile.

- An ``mts`` to the read-only CX or CY waits for the CORDIC in the RTL, although the
  timing table lists only ``mts`` to CZ. After ``vec r1, r2`` and ``mts cx, r1`` a read of
  CYCLES gives 170 where the table gives 140. ``loop_cycles`` fails on this, and the
  random programs leave out ``mts`` to CX and CY.
- Use case 2 stays within 20 % of the theory with little margin at both ends. At
  45 dB-Hz the jerk error of set 0 is above that of the continuous 8 Hz loop the theory
  assumes (see *CL gains*), and at 28 dB-Hz the arctangent's noise at a dump SNR of 6 is
  above the theory's squaring-loss term.
- The cross-correlation model holds the code lag between the two signals fixed, so the
  line does not fade as it would with a code Doppler difference.
- The handovers count dumps. The CM epoch parity and the code slew of the aided
  handover are wrong after a dump of the channel is dropped at the mailbox, and the
  aided settings hold only for 10 ms dumps on L2C and 1 ms dumps on L5.
- The aided handover to L2C moves the code by less than half a millisecond. Firmware
  must start the CM period at the right millisecond from the C/A bit edge.
- The CL search cannot tell a request that the scheduler rejected from a wrong
  candidate, so such a rejection costs one more pass over the candidates.
- The CL test is one 10 ms dump and its confirmation. Outside CI we ran
  ``loop_handover_cl`` with ``+cn0``: at 35 dB-Hz three seeds resolved on the first
  pass, and at 30 dB-Hz of three seeds one resolved on the first pass, one on the
  second and one not within 3 s. A longer dwell would be needed at such levels.
- L1C at 45 dB-Hz sits at the edge of 20 % of the theory, because the pilot has more
  power than CL while the jerk error of the 8.3 Hz gains is the same (see *CL gains*).
  Over eight seeds (43 to 50) the ratio was 1.150 to 1.212, 1.18 on average, and seed 44
  (1.212) misses. That run stays in ``dv/tests/l1c_loop_long.list`` as a known failure
  (``loop_l1c_uc2_45b``). With w0 10.20 rad/s (8.87 Hz in z, the plusarg ``+l1c_w0``
  of the bench) seeds 43 and 44 gave 1.030 and 1.041 at 45 dB-Hz and seed 41 gave 1.073
  at 28 dB-Hz, so those gains would meet the figure with margin at a bandwidth further
  from 8 Hz.
- The C/A-to-L1C handover needs 1 ms source dumps and the epoch of a bit's first value
  in X3 from the same activation of the source, at most 32,767 dumps old. A wrong X3
  puts the code whole milliseconds off, and the channel then tracks no signal, which
  firmware sees as no phase lock on routine 7. The data sign of routines 8 and 9 assumes
  the data component in phase with the pilot, and firmware sets the data-on-Q bit
  otherwise.
- A move is reported when the program sends it. One that a later update replaces before
  its promotion is reported but never made, and the next move is reported again. One that
  waits in the command slot for more than 4 dumps reaches the engine after the sign check
  has given up, and the PLL then slips half a cycle and its soft values change sign. The
  bench shows only the first case, since a command slot held for a whole dump is not
  seen at the top level.
- The L1C model has continuous subcarriers, so the BOC(6,1) sign of the engine, which
  holds each twelfth of a chip for under two samples, is not modelled, and neither is
  the front-end filter's effect on the narrow discriminator.
- The bench answers aided jobs from the truth with the record format of the
  specification and a stated lag and bin error. It does not run ``ml_acq``, so the
  handovers have not been run with real search results.
