Design review
=============

The architecture was reviewed before any RTL was written by reviewers who had no part in
it. They worked concrete cases through the plan and reported only faults they could show.
A second reading of the plan against the requirements added four cases (S1 to S4), and
the L1C addition was reviewed the same way before its RTL (L1 to L4). Each
row gives the failing case, its severity, the fix and the test or run that covers it.
Tests are named as in the lists of ``dv/tests``, and a test named without a make
target runs in CI.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The loop processor posts a job or command into a full queue, or emits to a halted
       ring. A blocking handshake waits for milliseconds, the cycle limit trips and every
       loop stops.
     - high
     - Loop instructions never block and return accepted or refused. Each band's command
       queue reserves entries for the loop. A halted ring drops and counts.
     - ``sched_random1`` (host part of the queue full while loop commands still enter), ``top_host_rings`` (a halted ring drops and counts), ``loop_refusals`` (command queue full, acquisition port, symbol port and ring not ready, each refused and retried at the channel's next dump), ``loop_smoke_units``, ``top_loop_queue`` (the loop part of every band's command queue filled at the top, each refused command sent again at the next dump), ``loop_handover_cl`` (refused CL requests retried), ``loop_handover_l2`` and ``loop_handover_l5`` (refused or lost acquisition jobs posted again)
   * - R2
     - L5 with a 1,023-chip dump period dumps every four blocks. Updates written eight
       blocks ahead replace each other, and in a 72-dump burst the mailbox is still full
       at the next dump.
     - high
     - Dump periods from 1 ms to 20 ms of code on every signal, others rejected, so dumps
       of one channel are at least 20,460 samples apart. One pending update and a
       one-entry mailbox then suffice, and a replaced update is reported.
     - ``sched_random1`` and ``top_commands`` (illegal dump periods rejected), ``top_dump_burst`` (72 channels with 1 ms periods dump in one block three times, every dump reaches the ring bit exact with no drop or overrun), ``loop_burst`` and ``loop_smoke_burst`` (72 dumps in one block into the mailbox, no drop, every update before its effective block), ``top_loop_late_nco`` (updates that reach the scheduler after their effective block are promoted at the next pass and reported late and replaced, as the model says)
   * - R3
     - A channel parked in mid-slot and slewed at once has its slew overwritten by the
       engine's slot-end store. A start block that passes during a long slew never
       matches an equality compare.
     - high
     - Run states with parking. Park takes effect after the slot store. Init and slew
       only when parked. Start at the first block at or after the start block by a
       16-bit modular compare, reported in the first dump.
     - ``sched_park_slew``, ``top_commands``
   * - R4
     - Nothing initializes a new channel's engine-owned words. After a core reset the
       first dumps come from unknown SRAM and a slew is relative to an unknown state.
     - high
     - INIT writes every engine-owned word from configuration and its arguments, zeroes
       accumulators and counters and clears the pending bits.
     - ``top_reset_core`` (channels started on leftover and random context after a core reset, every dump bit exact)
   * - R5
     - A CL state computed for phase j is ready after its CM epoch and is installed a CM
       period late, 10,230 chips off.
     - medium
     - The request names its CM epoch. The state is installed only at that epoch, and a
       late one is discarded and reported.
     - ``top_cl_phase`` (phase installed exactly at its CM epoch while the channel tracks, every dump bit exact), ``top_cl_late`` (reported late, CL left at its phase), ``engine_cl1``, ``engine_cl2``, ``sched_random1``, ``loop_handover_cl`` (the loop names the epoch and finds the phase)
   * - R6
     - A channel is disabled and reloaded while an old dump waits for the loop. The old
       loop writes the old satellite's rates into the new track.
     - high
     - A 4-bit generation per channel, incremented on enable and disable, carried by
       dumps, mailbox entries, loop commands and symbols. Stale items are dropped and
       counted.
     - ``top_commands`` (disable and re-enable, generation checked in the dumps), ``sched_random1`` (stale loop commands dropped and counted), ``loop_stale`` and ``loop_smoke_mailbox`` (stale mailbox entries dropped and counted), ``sym_stale`` (stale soft values and symbol state)
   * - R7
     - A sample-domain reset loses samples. Blocks, time and PPS shift by the lost time
       and channels return tens of chips off.
     - high
     - The core takes a sample every 13 cycles from a free-running slot counter. An
       empty FIFO gives a gap sample and time keeps following the core clock. Dumps
       count gap samples.
     - ``top_reset_sample``, ``fe_seed1`` in CI, ``fe_seed2`` and ``fe_seed3`` in ``make extended``
   * - R8
     - 20.46 Msps is a multiple of every chip rate. Near zero code Doppler the replica
       moves in whole-sample steps, the discriminators become staircases and the gated
       correlator misses its multipath budget.
     - medium
     - Replica dither, zero-mean and up to one sample. S2 changed it from one value per
       integration to one value per sample.
     - ``engine_long`` (dither smoothing check), ``mp_zero_doppler`` and ``mp_doppler`` (gated against wide code error with the code loop closed, at zero code Doppler and with Doppler), ``make multipath-long`` (the full sweep)
   * - R9
     - L5 at 2.046 Msps is five chips a sample, so an aided L5 search locates the code
       only to 2.5 chips, beyond the engine's window.
     - medium
     - Aided L5 snapshots come from the 20.46 Msps stream with ten segments summed over
       1 ms.
     - ``acq_smoke_l5`` (aided L5 search on the tracking stream, peak lag and bin against
       the stimulus, record against the bench model, 1.15 ms against 2 ms),
       ``loop_handover_l5`` (the aided result applied by the loop, Q5 tracking),
       ``top_uc4_l5_handover`` and ``top_uc4_l5`` (``make uc4-long``) (the loop's aided
       job at the top, record against the model, peak against the generator, Q5
       tracking after the pull-in)
   * - R10
     - 200 acquisition trials at about five million RTL cycles each do not fit the CI
       time.
     - medium
     - A bit-exact acquisition and FFT model, trials on the two units' RTL in parallel, a
       fixed subset in CI and the full set as a release target.
     - ``acq_trial_1`` in CI, ``acq_trial_2`` and ``acq_trial_3`` in ``make extended``, ``make acq-trials`` for the 200, every
       record compared with the model
   * - R11
     - A 26-bit accumulator overflows on a 20 ms gated integration at the largest
       product.
     - low
     - 27-bit accumulators.
     - ``engine_long`` (20 ms at the largest product, gated and point), the accumulator headroom assertion in ``ml_corr_checker``
   * - R12
     - A block overrun was found only when the new block completed, after it had
       overwritten the buffer the engine was reading.
     - medium
     - The front end writes a buffer half only after the engine released it and
       otherwise drops the whole block.
     - ``sched_hold``, ``sched_seed1``
   * - S1
     - Each band had its own input FIFO and pointer synchronizer. After a reset one band
       could start reading one slot later than another and stay one 40.92 MHz sample
       (7.3 m) late, a bias that changes at every reset.
     - high
     - One input FIFO carries the three bands' samples, so every read, gap and slip is
       common to the three bands by construction.
     - ``top_band_align`` (identical dumps on the three bands before and after a sample-domain reset), the common-pacing assertions in ``ml_fe_input_checker``
   * - S2
     - With one dither value per integration, L2C at 20 ms and near-zero code Doppler
       moves every replica edge by a whole sample or not at all, so the code error is
       about 2.5 times its thermal value.
     - medium
     - A new dither value for every sample from a xorshift generator kept in the
       context, so the dither averages out within each dump. The per-dump dither report
       is gone.
     - ``engine_long`` (with a new dither value each sample the early-minus-late output over a 20 ms dump is monotonic with no whole-sample steps, and with the dither off it is one step)
   * - S3
     - A soft value lost by a refused emit or an aborted routine makes the symbol path
       count the next value in its place. Every later bit boundary moves by 1 ms and
       L2C symbol pairs swap.
     - high
     - Soft values carry their dump's epoch. The symbol path places them by epoch and
       inserts a zero-confidence value for a missing one.
     - ``sym_lost_value`` (one missing value costs one weak symbol and no shift), ``loop_refusals`` (a refused soft value is dropped, never sent late with a wrong epoch), ``top_sym_lost_value`` (a routine aborted by the cycle limit at the top level loses its value, which the symbol path erases, and every later record matches the model)
   * - S4
     - CL phase requests were accepted only for parked channels, but the CM-to-CL
       handover needs them on an active channel, and the result had no owner there.
     - medium
     - Parked-only applies to init and slew. CL requests are accepted on active
       channels, and the result waits in a pending entry owned by the slew engine,
       tagged with generation and epoch, which the engine installs.
     - ``top_cl_phase`` (request on an active channel, entry owned by the slew engine and installed by the engine), ``sched_random1`` (acceptance rules, BUSY and discard), ``slew_seed1``
   * - L1
     - Overlay taps taken from the four code profiles. A fourth L1C satellite shares
       another's taps with its own start state, so its overlay is another sequence, the
       wiped pilot flips sign on half the dumps and the PLL slips. The slew engine's
       overlay states are wrong the same way.
     - high
     - Overlay taps sit in the channel's context beside the overlay initial states
       (INIT0 and INIT1 in Weil mode). Profiles keep only what every satellite shares:
       TMBOC mask, pad, Weil length and overlay length.
     - ``top_l1c_sky`` (24 L1 channels, 16 of them L1C on their own Weil and insertion
       indices and overlay polynomials, more satellites than profiles, every dump bit
       exact), ``make l1c-long`` (``top_l1c_sky_40ms``), ``engine_l1c1``,
       ``slew_l1c1`` (overlay states after INIT, SLEW and a phase request against the
       model)
   * - L2
     - A side-peak correction half a chip back needs the generator to step backwards,
       which neither the generator nor the slew engine can do. Dropping the borrow loses
       lock, and keeping it only in the integrated count leaves a one-chip range error.
     - medium
     - The move is a code rate offset of 2^22 a sample over exactly the block of the
       update's promotion, so everything only advances and the integrated chip count stays
       the integral of the rates used.
     - ``engine_weil1`` (moves both ways, integrated chip count against the rate
       integral), ``engine_l1c1``, ``loop_l1c_side_peak`` (channels half a chip early and
       late on a side peak moved toward the main peak, code within 0.05 chip after),
       ``make l1c-long`` (``top_l1c_side_peak``)
   * - L3
     - A channel switched from C/A to L1C keeps its generation. Its queued C/A dump runs
       the L1C routine, a C/A symbol enters the L1C stream, and the old routine's rate
       update lands four blocks into L1C tracking.
     - medium
     - A profile change is accepted only on a disabled channel, or on a parked one that
       has not been active since its ENABLE, so a channel that tracked goes through
       DISABLE and ENABLE and a new generation first.
     - ``top_l1c_switch`` (C/A to L1C and back on one channel number with a dump queued
       and an update pending, nothing of the old signal in the new track),
       ``sched_l1c1`` (profile changes before the first activation accepted, refused
       after it), ``sched_weil``
   * - L4
     - New fields put in spare lanes of a word with another writer. Command writes then
       zero the engine's TMBOC slot and overlay, or the engine's slot-end store
       overwrites a rate update written during the channel's pass, lost with no flag.
     - low
     - Engine state of Weil mode lives in the engine-owned word 5, configuration in
       command-owned lanes, and the pilot's Weil lane in words 240 to 245 of the array,
       which only commands write.
     - ``top_l1c_corners`` (rate updates and configuration writes during an L1C channel's
       own pass, every dump and update as the model), ``sched_weil`` (lane 40 of each of
       the 24 channels written without touching its neighbours)

