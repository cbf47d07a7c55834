# Mylonite-GNSS

Mylonite-GNSS is a triple-band GPS baseband IP for RTK receivers. It tracks 72 channels,
24 on each of L1 C/A, L2C and L5, with three block-serial correlation engines whose
channel state lives in SRAM. One microcoded processor closes every carrier and code loop,
an FFT unit acquires, a time-shared K=7 Viterbi decoder forms the data bits, and a time
base latches all 72 channels at one instant. It is written in Verilog-2005 for a 531.96
MHz core clock on ASAP7 and a 40.92 MHz sample clock.

```
 rf_l1/l2/l5 (clk_sample, 4-bit I/Q)
      |
  ml_fe_input: one input FIFO for the three bands, 13-cycle slot pacing
      |
  ml_fe x3 --20.46 Msps--> ml_sched x3 --block samples, contexts--> ml_corr x3 (ml_cgen inside)
  DC removal, blanking,     512-sample ping-pong buffer,             NCOs, 3-bit wipe-off,
  two-section notch,        context SRAM, run states,                8 point or gated
  half-band, requantizer,   command queue                            correlators, dumps,
  histograms, CIC               |   \                                measurement capture
      |                         |    ml_cgen_slew x3 (INIT, SLEW, CL)    |         |
      | 2.046 Msps              | commands                         dumps |         | captures
      v                         |                                        v         v
  ml_acq (ml_fft inside)  <--jobs--  ml_loop: mailbox, microcoded core,   ml_time: frame,
  snapshot, FFT search,   --results->   18x18 multiplier, CORDIC          PPS, events, latch
  top-four peaks                          | soft values
      |                                   v
      |                               ml_sym: epoch placement, bit sync, Viterbi, detection
      v                                   |
  ml_host: AXI4-Lite registers and unit pages, commit, rings via an AXI4 manager, irq
```

The specification is [doc/interface.rst](doc/interface.rst). The unit boundaries are in
[doc/units.rst](doc/units.rst), and each unit has an engineering note in `doc/`. The
software register header is [sw/include/ml_baseband_regs.h](sw/include/ml_baseband_regs.h),
and the loop program is [sw/loop/ml_loop.s](sw/loop/ml_loop.s), assembled by
`scripts/ml_loop_asm.py`.

## Build and test

```
bash .ci/run
```

This is the test command. It checks the tools, installs missing Debian packages and runs
`make ci`, which runs lint, elab, the formal proofs, the mutants and every test of
`dv/tests/tests.list` in one job pool. The tests are built once with line and user
coverage, and the run fails unless 90 % of the lines and branches of `rtl/` are covered
and every cover point of the test plan is hit. [doc/build.rst](doc/build.rst) describes
every target. Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible and
the OpenROAD flow scripts come with the machine image.

Long runs stay outside CI: `make full-sky-long` (use case 1 over 40 ms), `make
loop-long` (use case 2), `make multipath-long` (use case 3), `make acq-trials` (use case
4, 200 C/A trials), `make uc4-long` (use case 4, the handovers), `make uc5-long` (use
case 5), `make sym-top-long` (decoded bits at the top level), `make loop-top-long`,
`make acq-top-long`, `make acq-aided-trials`, `make extended` (further seeds of CI
tests), `make coverage`, `make m05-proof`, `make synth`, `make place`, `make pnr` and
`make gate`.

## What works today

- Shared input stage: one eight-entry FIFO for the three bands, so every read, gap and
  slip is common to them. Each domain's reset alone, bridged to the other side.
- Front end per band: DC removal, pulse blanking with a hold, a two-section adaptive
  complex notch, 11-tap half-band decimation, a 4-bit requantizer, double-buffered
  amplitude histograms and a CIC stream at 2.046 Msps for acquisition, all bit exact to
  the specification. Its settings are shadowed and committed at a block boundary.
- Scheduler, engine and slew engine per band: ping-pong sample buffer, context SRAM, run
  states, command queue with loop-reserved entries and generation events, NCOs with
  per-sample dither, eight point or gated correlators on two arms, dumps on the exact
  epoch sample, the programmable three-LFSR code generator, INIT and SLEW at eight chips
  a cycle, CL phase requests installed at a named CM epoch on a tracking channel, and the
  capture of every active channel for the measurement latch.
- Loop processor: one-entry dump mailbox per channel in SRAM, dispatch queue, a
  five-stage core with full forwarding and interlocks, a two-stage 18x18 multiplier, an
  iterative CORDIC with division, unit instructions that never wait, a cycle limit and
  halt with restart. The loop program runs a pure PLL with FLL pull-in on the pilots,
  Costas on the data arms, the third-order carrier loop with gains designed in z for
  the update delay, a carrier-aided code loop down to 0.1 Hz, C/N0, lock and
  cross-correlation detectors, the CM-to-CL and L1-to-L2/L5 handovers, and a status
  record at every change of routine.
- Acquisition: 4,096-point memory-based FFT with one radix-4 butterfly and a block
  exponent. C/A jobs from the host or the loop over up to 41 Doppler bins with
  noncoherent accumulation and a top-four peak search. Aided CM over one whole CM
  period placed on a predicted CM epoch, and aided L5 from the tracking stream with up
  to ten milliseconds summed in power, each placed on a predicted code epoch.
- Symbol path: soft values placed by epoch with erasures for missing ones, C/A bit sync,
  L5 secondary alignment, a time-shared K=7 rate-1/2 Viterbi decoder with programmable
  polynomials and SRAM traceback, C/A against L2C and coded against uncoded detection.
  A decoded record counts its bits that are not yet confirmed by a passed message
  window, and the message detection record says whether the window passed.
- Time base: sample time, the 1.5 s frame with a settable phase, PPS with core-cycle
  resolution, timestamped events and the measurement latch of all 72 channels.
- Host: AXI4-Lite register map with unit pages, three 64-byte record rings written by an
  AXI4 manager from seven intakes, and the level interrupt.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Flop bits at elaboration | under 40,000 | 34,964, plus 60 in small writable arrays (the 16,896 bits of the notch sine tables are read-only and become logic) | `make elab` |
| Flip-flops after synthesis | under 40,000 | 34,426 | `make synth` |
| Worst core-clock setup slack at 531.96 MHz, slow corner, after synthesis (ideal clocks, no wires) | 0 or better | +131 ps (loop CORDIC), +155 ps (notch product) | `make synth` |
| Worst slot overhead (context, fill, drain) | at most 40 cycles | 26 cycles | `make test TESTS=sched_full_load` |
| Worst pass of 24 channels | at most 13,248 of 13,312 cycles | 12,912 cycles | `make test TESTS=sched_full_load` |
| SLEW of N chips | 8 chips a cycle | 2 + ceil(N/8) cycles, 95,909 for 767,250 chips | `make test TESTS=slew_seed1` |
| Use case 1: full sky, every dump bit exact, no overrun | 40 ms | 40 ms, 521 dumps bit exact (measured before the loop, acquisition, symbol and time units joined the block) | `make full-sky-long` |
| Use case 2: RMS carrier phase error of the CL PLL through 29.8 Hz/s and 9.6 Hz/s^2 over 60 s, against thermal-plus-dynamic theory | within 20%, no cycle slip | 45 dB-Hz 3.19 deg against 3.19 (1.00), 35 dB-Hz 5.39 against 5.16 (1.05), 28 dB-Hz 12.15 against 10.55 (1.15), no slip | `make loop-long` |
| Use case 3: gated peak code error against 1.25 x wide / 10 with the code loop closed | at most 1.0 | zero code Doppler 0.0289 against 0.0299 chip (0.97), with Doppler 0.0275 against 0.0305 (0.90) | `make multipath-long` |
| Use case 4: C/A at 38 dB-Hz found within half a chip and 250 Hz | at least 95% of 200 | 199 of 200 (99.5%), every record bit exact against the model; the miss is seed 123, lag error 0.500 chip at 3,281 Hz | `make acq-trials` |
| Use case 5: pulses blanked while the loop program tracks | every dump bit exact, right blank counts, lock held | 1,744 blank codes, 11 dumps bit exact with their blank counts, lock in 4 of 4 records, 3.76 deg RMS against a bound of 15.2 | `make test TESTS=top_uc5_pulses` |
| Use case 5: CW tone 30 dB above the signal, notched | lock held, phase error reported | 33.4 dB suppression, notch 14.0 kHz from the tone, lock in 4 of 4 records, 15.7 deg RMS against a bound of 12.2 (listed known) | `make test TESTS=top_uc5_tone` |
| Use case 5: weak C/A pulled by a signal 21 dB stronger | flagged by the cross-correlation detector | flagged in 3 of 4 records, the strong and the true weak channel in none | `make test TESTS=top_uc5_xcorr` |
| Loop program at the top on C/A, CM and Q5 at 45 dB-Hz | every dump and status record bit exact against the closed-loop model | 36 dumps and 9 records exact; RMS phase 3.26, 1.28 and 1.56 deg; code error under 0.11 chip | `make test TESTS=top_loop_track` |
| Use case 4, second part, L5 at the top: aided L5 job posted by the loop's handover routine | code within half a chip (R9), Q5 tracking | record bit exact against the model, lag error 0.132 chip, peak one bin (195 Hz) from the true Doppler, code error -0.103 chip after the handover, Q5 PLL running after 15 ms | `make test TESTS=top_uc4_l5_handover` |
| Use case 4, second part, L5 at the top through pull-in: aided L5 to Q5 tracking | code within half a chip (R9), Q5 tracking | handed over 11 ms after the target's start, peak in the true bin, lag error 0.025 chip; from 100 to 200 ms after the handover worst code error 0.048 chip, 12.25 deg RMS, no slip, lock and signal flags set, C/N0 45.1 dB-Hz | `make uc4-long` (`top_uc4_l5`) |
| Use case 4, second part, L2C at the top: aided L2C to CL with the CL phase resolved | CL phase resolved, CL tracking | handed over 77 ms after the target's start (lag error -0.244 chip, record bit exact), CL phase 22 confirmed on the first candidate and right at its CM epoch, inverted PLL on CL from 460 ms; from 30 to 60 ms after the switch worst code error 0.0032 chip, 5.54 deg RMS, no slip; the last status record predates the switch (listed known) | `make uc4-long` (`top_uc4_l2`) |
| FFT, start to done | at most 6,400 cycles | 6,204 cycles | `make test TESTS=fft_random1` |
| C/A search, 41 bins, 10 ms noncoherent | within 12 ms | 11.18 ms after the last snapshot sample | `make test TESTS=acq_trial_1` |
| Aided CM search, 5 bins, 2,048 lags, 20 ms coherent | within 3 ms | 2.21 ms after the last snapshot sample | `make test TESTS=acq_smoke_cm` |
| Aided L5 search, 5 bins, 2,048 lags, 1 ms at 20.46 Msps | within 2 ms | 1.15 ms after the last snapshot sample | `make test TESTS=acq_smoke_l5` |
| Loop routine, longest of the program | at most 1,200 cycles | 952 cycles | `make test TESTS=loop_xcorr` |
| 72 dumps in one block serviced by the loop | within 8 blocks | worst update 36,700 cycles after its dump (2.76 blocks), no mailbox drop | `make test TESTS=loop_burst` |
| Handovers on the loop bench: CL phase resolved, code within 0.1 chip, carrier locked | right phase, no slip | CL phase found at 0.86 s; worst code error after handover 0.0149 chip (L2C) and 0.0241 chip (L5), no slip | `make test TESTS="loop_handover_cl loop_handover_l2 loop_handover_l5"` |
| Viterbi throughput | 48 channels at 100 symbols/s with ten times margin | 16.8 M symbols/s, 351 times the need | `make test TESTS=sym_throughput` |
| Worst core-clock setup slack after placement, slow corner, ideal clocks (RTL before the loop mailbox fix) | 0 or better | -48.8 ps on the loop mailbox's full flags, total -2.0 ns; reset recovery +641 ps | `make place` |
| Aided CM at 33 dB-Hz and aided L5 at 48 dB-Hz found within half a chip and one bin | none in the requirements | CM 49 of 50, L5 50 of 50, every record bit exact | `make acq-aided-trials` |
| Formal proofs of command order, reset hold, CL entry and ring accounting | every proof closed, every broken copy failing | 4 proofs by k-induction (depths 3 to 14), 4 broken copies fail, M05 proved, 1 min 40 s | `make formal` |
| Line and branch coverage of `rtl/`, and the test plan's cover points | 90 %, every cover point hit | 99.9 % of lines, 99.3 % of branches on 125 unit and 13 top-level tests; 52 of 53 cover points hit | `make coverage` |
| Mutants caught or waived | every row of the table (34) | 32 killed, M05 and M06 waived as equivalent | `make mutants` |

Theory for use case 2 is sigma^2 = BL/(C/N0) (1 + 1/(2 T C/N0)) plus the dynamic error of
the ideal continuous third-order loop over the same trajectory, with BL = 8 Hz and T = 10
ms, as set out in the note on the loop program. Use case 2 runs on the loop processor's
RTL fed by a correlation-domain model, and use case 3 on the engine RTL with the code
loop closed in the testbench.

## Known issues

Features not built yet:

- The handovers run through pull-in at the top level only in `make uc4-long`, one seed
  a band. The L2C run simulates 521 ms and takes about four hours, because the CL
  search waits 32 dumps of 10 ms after the handover.
- CL phase requests work, but each band holds one CL entry, so a second request waits
  for the first to be installed, reported late or discarded. The top-level CL tests run
  about 3 ms and compare three dumps each.
- There is no `make pnr` target, and the synthesized netlist has not been simulated.

Tests listed as known failures:

- `mp_unfiltered`: with an unfiltered signal source at zero code Doppler, the gated
  discriminator misses the use case 3 bound (0.153 against 0.125 of the wide peak). The
  passing runs average each ray over the sample interval to stand in for the front-end
  filter, so the use case 3 figure depends on that choice of signal model.
- `top_uc4_l2` (`make uc4-long`): the aided L2C handover, the CL search and the pull-in
  pass every check on the generator's truth, but the target's last loop status record
  still comes from the CL search (routine 3, phase lock flag clear), so two checks of
  that record fail. The list runs 60 ms after the switch to CL tracking to keep the run
  near four hours, and no status record of the channel came in that time. A longer
  settling time has not been run.
- `top_uc5_tone`: the notch takes a 30 dB tone down by 33.4 dB and lock holds, but the
  Costas phase error is 15.7 degrees RMS against a bound of 12.2. A notch inside the
  main lobe turns the carrier phase by about 16 degrees for this tone, and the loop has
  not removed that turn within the 6 ms of the run.

Measured gaps and weaknesses:

- Timing after placement was measured once (`make place`, ideal clocks, placement
  parasitics, slow corner) on the RTL as it stood before the loop core was split and
  its mailbox paths were cut. With a macro halo of 5 um and 30 % utilization on a die of
  632 um square, setup failed by 48.8 ps (total -2.0 ns) on the loop mailbox's full
  flags and by 42.5 ps on its entry RAM enable, on a path from the engine's dump beat
  through the mailbox read grant and the core's hold. Reset recovery met with 641 ps to
  spare after the placer buffered the reset nets. Both failing paths now end in a
  register or no longer pass through the hold (in `ml_loop` synthesized alone their
  slack went from +655 and +613 ps to +766 and +737 ps), but the block has not been
  placed again, so the clock and reset trees, routing, the fast corner, hold and the
  gate-level simulation of the netlist are not measured. The path from the dump beat
  through the hold into the loop's control store enable remains.
- `.ci/run` on a clean clone with an empty `HOME` took 31 minutes of wall time on an
  eight-core machine (lint, elab, formal, 34 mutants and 167 tests in one job pool),
  with two long top-level simulations running beside it, against the aim of ten minutes
  (half an hour once coverage and formal join). The test runs alone take well over
  2,500 s of CPU time, so a two-core machine cannot meet the aim, and a two-core run was
  not finished.
- The long runs `make loop-top-long` (pull-in from 100 Hz) and `make uc5-long` were
  not run.
- In `top_uc5_xcorr` the pulled channel is flagged in 3 of 4 status records, but its
  mean C/N0 of 4.6 dB-Hz is lower than the 25 dB-Hz the measured -22.2 dB line should
  give, because the noise correlator two chips off lands on another line. The flag may
  be right for the wrong reason.
- The aided searches were run down to 33 dB-Hz on CM and 48 dB-Hz on L5 (`make
  acq-aided-trials`), the weakest levels at which the model finds 95 % of peaks; with
  one coherent millisecond, aided L5 needs about 48 dB-Hz. The longest path of the
  frequency-domain sum (a shift of up to 19 places, a 20-bit add and a clamp into the
  SRAM) has not been timed.
- The aided CM job snapshots as soon as it is checked, so its 20 ms window crosses the
  CM epoch 600 chips before its end instead of holding one whole CM period. A data
  symbol change there costs at most 0.5 dB.
- Use case 2 at 28 dB-Hz passes with little margin (1.15 against 1.20): the loop's noise
  bandwidth is about 9.05 Hz instead of 8 Hz because of the digital filter and the
  eight-block update delay. The correlation-domain model leaves out the 4-bit input
  quantization and the phase bias of the wipe-off sectors.
- The use case 3 margin at zero code Doppler is small (0.121 of the wide peak against
  0.125), and with the dither off the gated error is 0.0410 chip against a limit of
  0.0302.
- The scheduler uses 1,498 flops a band against the plan's 500, the slew engine 1,428
  against the plan's 600 for the whole generator, within the block's total budget.
- The loop processor keeps its mailbox full and queued flags (144 bits) in flops,
  against the rule that per-channel state never goes in flops. A band can need and
  change a channel's full flag three times in one cycle, which one register file port
  cannot serve.
- The time base has an independent model and testbench (`time_ref_*`) besides its
  designer's. Two cases the specification left open are settled as the RTL does them:
  the `PPS_NEXT_CYCLE` limit applies to bits 4:0 only, and a cancel written in the
  cycle of a pass start that misses the latch leaves no missed flag and no interrupt.
  The independent symbol-path bench (`sym_ref_*`) does not bind the symbol path's
  checker, and its register writes never race the acceptance of a value.
- A decoded-data record finished before the first coded-message window decides can
  carry wrong bits if the symbol pairing started wrong.
- `make formal` proves the scheduler's command order, reset hold and progress, the CL
  entry's ownership and the ring accounting at small sizes: the scheduler's queue and
  command processor and ring 0 with the AXI4 manager, not the whole units. Its ring
  proof found that a record admitted in the cycle after an error response was neither
  committed nor counted as a drop, which is fixed. Two cases are kept out by
  assumption: R_SIZE rewritten while a disabled ring still waits for a live record (the
  next OKAY then wraps R_WRITE at the old size), and a response in the same cycle as a
  re-enable, which is neither committed nor dropped and which the specification does
  not cover.
- `make coverage` runs outside CI, against the requirement that CI runs it, because the
  coverage builds and the whole list take about two hours on eight cores. It was run on
  125 unit tests and 13 of the top-level tests, not on the full list, and the loop's files changed during that run: 99.9 % of line points and
  99.3 % of branch points of `rtl/`. It fails on the cover point
  `cover_loop_command_waits`, because no test fills the loop's part of a command queue.
  The 21 points no test reaches are counter and sum saturations, clamps at the largest
  shift, four waits for a grant that never happen, a generation override in the cycle
  of a serve, and one short-cycle restart of the code generator.
- `loop_xcorr` failed once (pulled channel not flagged) when run without the runner's
  Verilator seed, with the RTL before and after the mailbox change giving the same
  outputs. Its margin depends on the random initial state.
- Mutants M05 and M06 survive and are waived as equivalent (`dv/mutants/waivers.tsv`).
  M05 is proved equivalent by k-induction under the sample buffer's input rules
  (`make m05-proof`). M06 changes only when an idle register loads and has no proof.
- At the top, gaps, slips and block overruns cannot occur with the exact clock ratio and
  the pass budget, so they are checked only at unit level.
- Two-state simulation starts flops from random values, and a flop whose reset input
  starts low is cleared only by the first clock edge. The top-level testbench therefore
  switches assertions on after two sample-clock edges in reset.
- The Verilator waiver for unused parameters covers all of `rtl/`, because the include
  files are read whole by every module. slang runs without waivers.
- The ASAP7 register-file Liberty does not state the polarity of its enables or the
  meaning of its write mask. The wrapper assumes active-high enables and holds the mask
  at all ones.
