# Mylonite-GNSS

Mylonite-GNSS is a triple-band GPS baseband IP for RTK receivers. It tracks 72 channels,
24 on each of L1 C/A, L2C and L5, with three block-serial correlation engines whose
channel state lives in SRAM. One microcoded processor closes every carrier and code loop,
an FFT unit acquires, a time-shared K=7 Viterbi decoder forms the data bits, and a time
base latches all 72 channels at one instant. The L1 engine also tracks L1C, with a Weil
code generator fed from a Legendre table, BOC(1,1) and TMBOC subcarriers on every
correlator and the pilot's overlay code. It is written in Verilog-2005 for a 531.96 MHz
core clock on ASAP7 and a 40.92 MHz sample clock.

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

## Release 1.0

This is release 1.0 of the block. It contains every feature of the requirements: the
shared input stage, three front ends, the schedulers, engines and slew engines, the loop
processor with its program, acquisition with the FFT, the symbol path with the Viterbi
decoder and both detections, the time base and the host interface. No data corruption
or hang is known. Every figure in the table below names the make target that measured
it, and a figure taken on an earlier state of the RTL says so.

The release misses one of its own criteria, because `make pnr` signs off six of the 12
units on the current constraints. Three more passed on an earlier port hold budget and
have not been laid out again, and the other three did not finish on a 24 GB machine (see
known issues). The long simulations of release 1.0 ran on the RTL before the L1C change,
and those of use cases 1, 2 and 5 and of the decoding runs on the RTL before the ring
drop counter's last change. No record is dropped in those runs. After the L1C change the
CI tests of every band still compare every LFSR-mode dump with the model and pass. Only
the use case 5 tone run enables a notch and no long run resets the sample domain, so the
later notch start and input FIFO repairs change the figures of that run alone, which was
made again on the repaired RTL.

L1C tracking is the first feature after release 1.0. Its RTL, specification, model and
unit and top-level tests are in, and CI runs them. Its layout, the top-level handover and
side-peak runs and the 40 ms L1 sky run have not been made (see known issues). The block
elaborates to 38,423 flop bits and synthesizes to 37,097 flip-flops against the budget
of 40,000, with +137.9 ps of setup slack after synthesis.

## Build and test

```
bash .ci/run
```

This is the test command. It checks the tools, installs missing Debian packages and runs
`make ci`, which runs lint, elab, the formal proofs, the mutants and every test of
`dv/tests/tests.list` in one job pool. The unit testbenches are built once with line
and user coverage, and the run fails unless 90 % of the lines and branches of `rtl/` are
covered and every cover point of the test plan is hit. The top-level testbench is built
without coverage, which makes its tests about 1.5 times faster and reaches no point of
`rtl/` that the unit tests miss. [doc/build.rst](doc/build.rst) describes
every target. Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible and
the OpenROAD flow scripts come with the machine image.

Long runs stay outside CI: `make full-sky-long` (use case 1 over 40 ms), `make
loop-long` (use case 2), `make multipath-long` (use case 3), `make acq-trials` (use case
4, 200 C/A trials), `make uc4-long` (use case 4, the handovers), `make uc5-long` (use
case 5), `make sym-top-long` (decoded bits at the top level), `make loop-top-long`,
`make acq-top-long`, `make acq-aided-trials`, `make l1c-loop-long` (the L1C pilot
through the use case 2 dynamics), `make l1c-long` (L1C at the top level), `make extended`
(further seeds of CI tests), `make top-extended` (top-level tests whose feature a CI test checks), `make coverage`, `make m05-proof`, `make synth`, `make place`, `make pnr` and
`make gate`.

## What works today

- Shared input stage: one eight-entry FIFO for the three bands, so every read, gap and
  slip is common to them. Each domain's reset alone, bridged to the other side, with a
  sample-domain reset flushing the read side at core edges only. The FIFO's clock
  crossings are bounded in the constraints.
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
  iterative CORDIC with division, unit instructions that never wait and leave through
  one-word output slots, a cycle limit and halt with restart. The loop program runs a pure PLL with FLL pull-in on the pilots,
  Costas on the data arms, the third-order carrier loop with gains designed in z for
  the update delay, an L2 detect routine that passes the data-arm and pilot-arm powers
  for the C/A-against-L2C detection, a carrier-aided code loop down to 0.1 Hz, C/N0, lock and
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
- L1C on the L1 engine: a 16,384-bit Legendre table in one SRAM, loaded and read back
  through a register page and locked while an L1C channel runs, a Weil generator for
  either arm with the 7-chip pad at each arm's own insertion index, per-correlator
  BOC(1,1), BOC(6,1) and TMBOC subcarrier signs at each correlator's own position with a
  BOC(1,1)-only choice, the pilot overlay from one or two LFSRs with per-satellite taps
  in the context, overlay phase requests installed at a named primary epoch, INIT and
  SLEW in Weil mode, half-chip code moves as a one-block code rate offset, profile
  changes only under a new generation, and uncoded 100 sps soft symbols from the symbol
  path. The loop program hands a C/A channel with bit sync over to L1C, runs Costas on
  the pilot until the overlay is installed and then the third-order PLL with FLL assist,
  the carrier-aided code loop, C/N0, lock and side-peak moves.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Flop bits at elaboration | under 40,000 | 38,423 (36,151 before L1C: the L1 engine +910, the L2 and L5 engines +82 each, the host's profile registers +587, the schedulers and slew engines +381; the input FIFO's flush +1 and its entry address +3), plus 60 in small writable arrays (the 16,896 bits of the notch sine tables are read-only and become logic), 126 SRAM macros | `make elab` |
| Flip-flops after synthesis | under 40,000 | 37,097 (35,007 before L1C), 383,003 cells and 126 SRAM macros | `make synth` |
| Worst core-clock setup slack at 531.96 MHz, slow corner, after synthesis (ideal clocks, no wires) | 0 or better | +137.9 ps, in the front-end notch, from the slot phase through the start select and the sine table to the cosine register; the reset recovery group is reported apart, because its nets are buffered only at placement | `make synth` |
| Layout of each unit: every net routed, no DRC, setup and hold at both corners, both sides of every port held to one hold budget | 0 or better, no DRC | 6 of 12 units pass on the current RTL and constraints (cells, area, setup at WC / BC, hold at WC / BC, peak memory): `ml_fe_input` (2,541, 347 um^2, +242.3 / +369.0 ps, +23.5 / +18.4 ps, 2.1 GB, clock crossing +811.2 / +882.4 ps), `ml_fe` (14,288, 1,918 um^2, +29.9 / +315.8, +11.0 / +5.8, 4.7 GB), `ml_sched` (14,638, 4,074 um^2, +36.2 / +175.8, +11.4 / +2.6, 6.3 GB), `ml_time` (7,902, 5,682 um^2, +185.0 / +341.1, +26.0 / +10.3, 5.4 GB), `ml_cgen_slew` (17,649, 2,243 um^2, +138.3 / +374.9, +21.6 / +18.2, 5.8 GB) and `ml_loop` (30,996, 15,641 um^2, +62.1 / +276.2, +20.9 / +6.4, 15.1 GB), each with 0 DRC. `ml_corr`, `ml_acq_spectrum` and `ml_host` passed on the earlier budget, in which inputs were credited 37.6 ps of hold that no output had to keep, and were not laid out again (figures in [doc/build.rst](doc/build.rst)). `ml_fft` and `ml_sym` were stopped for memory in detailed routing, and `ml_acq` needs the FFT's layout (see known issues) | `make pnr` |
| Worst slot overhead (context, fill, drain) | at most 40 cycles | 37 cycles on every band (26 before L1C: the Weil lane load and the engine's 14-cycle Weil start add 10, the subcarrier stage 1) | `make test TESTS=top_l1c_sky` |
| Worst pass of 24 channels | at most 13,248 of 13,312 cycles | 13,177 cycles, over 430 full passes with 16 L1C channels | `make test TESTS=top_l1c_sky` |
| SLEW of N chips | 8 chips a cycle | 2 + ceil(N/8) cycles, 95,909 for 767,250 chips | `make test TESTS=slew_seed1` |
| Use case 1: full sky with the loop closed (72 channels tracked by the loop program, soft values to the symbol path, an aided L5 job, measurement latches, three rings read) | 40 ms, every record bit exact, no overrun, drop or late update | 40 ms: 2,920 dumps, 760 loop status, 727 symbol, 1 acquisition and 120 measurement records bit exact (442,460 checks); no overrun, mailbox drop, refusal or late update; worst loop update 13,650 cycles (1.03 blocks) after its dump's block against 8 blocks; worst `LOOP_QUEUE` 2; worst ring levels 4, 24 and 1; 72 of 72 channels locked; 1,410 s of CPU. CI runs the same test over 3 ms | `make full-sky-long` |
| Use case 2: RMS carrier phase error of the CL PLL through 29.8 Hz/s and 9.6 Hz/s^2 over 60 s, against thermal-plus-dynamic theory | within 20%, no cycle slip | 45 dB-Hz 3.69 deg against 3.19 (1.16), 35 dB-Hz 5.60 against 5.16 (1.09), 28 dB-Hz 11.88 against 10.55 (1.13), no slip | `make loop-long` |
| CL loop noise bandwidth, gains designed in z with the update delay | 8 Hz | designed 8.30 Hz; measured 8.23 Hz from a phase-step response and 8.48 Hz from the phase-error variance at 45 dB-Hz (see known issues) | `make test TESTS=loop_bandwidth` |
| Use case 3: gated peak code error against 1.25 x wide / 10 with the code loop closed | at most 1.0 | zero code Doppler 0.02894 against 0.02989 chip (0.97), with Doppler 0.02753 against 0.03046 (0.90), flanks 0.02233 against 0.02989 (0.75), on the release 1.0 RTL before the L1C change | `make multipath-long` |
| Use case 4: C/A at 38 dB-Hz found within half a chip and 250 Hz | at least 95% of 200 | 199 of 200 (99.5%), 200 of 200 records bit exact against the model; the miss is seed 123, lag error 0.500 chip at 3,281 Hz; on the release 1.0 RTL (the acquisition unit is unchanged by L1C) | `make acq-trials` |
| Use case 5: pulses blanked while the loop program tracks | every dump bit exact, right blank counts, lock held | over 40 ms: 10,622 blank codes in the band, 10,398 counted by the 40 dumps, 71 dumps bit exact with their blank counts, lock in 38 of 38 records, 6.82 deg RMS against a bound of 9.55 (theory 7.44) | `make uc5-long` (`top_uc5_pulses_40ms`) |
| Use case 5: CW tone 30 dB above the signal, notched | lock held, phase error within its bound | over 40 ms: 33.4 dB suppression, notch 14.0 kHz from the tone, 122 dumps bit exact, lock in 38 of 38 records, 9.21 deg RMS against a bound of 11.10 (theory 8.65); over the 6 ms CI run 15.10 deg against 11.76 (listed known) | `make uc5-long` (`top_uc5_tone_40ms`) |
| Use case 5: weak C/A pulled by a signal 21 dB stronger | flagged by the cross-correlation detector | over 40 ms: the pulled channel flagged in 38 of 38 records, the strong channel and the true weak channel in none of 39; 141 dumps bit exact; strong channel 2.76 deg RMS against 2.94; on the loop bench flagged at 50 of 50 samples in 11 seeds, at most 0.93 Hz from the line | `make uc5-long` (`top_uc5_xcorr_40ms`), `make test TESTS=loop_xcorr` |
| Loop program at the top on C/A, CM and Q5 at 45 dB-Hz | every dump and status record bit exact against the closed-loop model, code loop at its design gain | every dump and status record bit exact (40,809 checks); RMS phase 3.18, 1.43 and 1.60 deg; worst code error 0.103, 0.079 and 0.109 chip; each code-loop update is 0.9994, 0.9996 and 1.0001 of BL times its dump's discriminator (worst 0.0045 chip/s against 0.0095); regression of the updates on -4 BL tau against the code the RF samples carry 0.81, 0.97 and 0.58 (standard errors 0.18, 0.34 and 0.23, window 0.5 to 1.5) | `make test TESTS=top_loop_track` |
| Symbol path at the top: soft values from the loop program through `ml_sym` to the dump ring | every record bit exact against the model | 25 dumps, 7 loop status and 2 message detection records exact, 22 soft values, the symbol counters, status and interrupt bits as the model; no decoded bit in 10 ms | `make test TESTS=top_sym_short` |
| Decoded bits at the top: C/A, CM and I5 through the loop program, bit sync, secondary alignment and the Viterbi decoder | no bit error at 45 dB-Hz after the decoder's first 32 steps | 200 ms, windows of 31 steps: CM and I5 each 2 decoded records, 64 Viterbi-decoded bits each, 0 errors against the bits sent; C/A 192 bits, 0 errors; every dump and symbol record bit exact against the model (540,280 checks), no slip, all three locked; 5,791 s of CPU | `make sym-top-long` (`top_sym_fast`) |
| Coded against uncoded at the top, and C/A appearing on L2 while a channel decodes CM | CM coded, then uncoded after the switch; an uncoded L5 message found uncoded | 150 ms, windows of 24 steps, level 4: CM windows with A of 292, 15 and 16 against a limit of 96, so coded then uncoded (`SYM_STATUS` 0xa1 as the model); L5 uncoded with 32 symbol signs equal to those sent; C/A 128 bits, 0 errors; 406,095 checks, 4,377 s of CPU | `make sym-top-long` (`top_sym_switch`) |
| Soft value lost to an aborted routine at the top (review case S3) | next value placed by its epoch, nothing shifted | 3 routines aborted, 3 values erased, every later dump and record bit exact against the model | `make test TESTS=top_sym_lost_value` |
| Loop part of the command queues filled at the top | every refused command sent again at the next dump | 61 bursts, each cut by a refusal after three commands (two queue entries and the loop's output slot), every refused command sent again at the next dump (183 commands in all), 61 dumps and every status record as the model | `make test TESTS=top_loop_queue` |
| NCO updates that reach the scheduler after their effective block, at the top | promoted at the next pass, late and replaced flags as specified | the loop processor stopped three times for 36 blocks while dumps wait in the mailbox: 6 of 18 updates taken 21 and 26 blocks after their block, 6 late dumps and 1 replaced, every dump and status record and each flag as the model (41,097 checks); a SLEW of 8,388,607 chips on the same band delays no loop command by more than 64 cycles | `make test TESTS=top_loop_late_nco` |
| C/A appearing on L2 at the top (L2 detect routine, symbol-path mode 4) | detection records and interrupt as specified, bit exact against the model | 6 ms: 4 L2 signal records bit exact (L2C, L2C, L2C, then C/A after the switch), the detection interrupt bit after records 1 and 4 as the model, 5 dumps and the loop records exact, no loop refusal; with windows of 8 dumps over 34 ms also passes | `make test TESTS=top_sym_detect`, `make sym-top-long` (`top_sym_detect_long`) |
| Use case 4, second part, L5 at the top: aided L5 job posted by the loop's handover routine | code within half a chip (R9), Q5 tracking | record bit exact against the model, lag error 0.132 chip, peak one bin (195 Hz) from the true Doppler, code error -0.103 chip at the first latch after the handover, status record of the new routine checked; the test posts a one-millisecond job | `make test TESTS=top_uc4_l5_handover` |
| Use case 4, second part, L5 at the top through pull-in: aided L5 to Q5 tracking | code within half a chip (R9), Q5 tracking | handed over 11 ms after the target's start, peak in the true bin, lag error 0.025 chip; from 100 to 200 ms after the handover worst code error 0.048 chip, 12.25 deg RMS, no slip, lock and signal flags set, C/N0 45.1 dB-Hz (on the loop program and acquisition before this release; not rerun) | `make uc4-long` (`top_uc4_l5`) |
| Use case 4, second part, L2C at the top: aided L2C to CL with the CL phase resolved | CL phase resolved, CL tracking | handed over 77 ms after the target's start (lag error -0.244 chip, record bit exact), CL phase 22 confirmed on the first candidate and right at its CM epoch, inverted PLL on CL from 460 ms; from 30 to 60 ms after the switch worst code error 0.0032 chip, 5.54 deg RMS, no slip (on the loop program and acquisition before this release; not rerun, listed known) | `make uc4-long` (`top_uc4_l2`) |
| FFT, start to done | at most 6,400 cycles | 6,204 cycles | `make test TESTS=fft_random1` |
| C/A search, 41 bins, 10 ms noncoherent | within 12 ms | 11.18 ms after the last snapshot sample | `make test TESTS=acq_trial_1` |
| Aided CM search on a predicted CM epoch, 5 bins, 2,048 lags, 20 ms coherent | within 3 ms | 2.21 ms after the last snapshot sample, peak at the predicted lag within 0.02 chip | `make test TESTS=acq_aided_cm_epoch` |
| Aided L5 search, 5 bins, 2,048 lags, 1 ms at 20.46 Msps | within 2 ms | 1.15 ms after the last snapshot sample | `make test TESTS=acq_smoke_l5` |
| Aided L5 search, ten milliseconds summed in power | within 35 ms | 29.25 ms from the first snapshot sample to the record in every trial | `make acq-aided-trials` |
| Aided L5, ten milliseconds, at 40 dB-Hz found within half a chip and one bin | 95 % at 40 dB-Hz or below | 50 of 50, lag errors -0.380 to +0.342 chip, bin errors within 0.25 bin, every record bit exact, record 29.25 ms after the first sample in every trial; on the release 1.0 RTL | `make acq-aided-trials` |
| Aided CM at 33 dB-Hz found within half a chip and one bin | none in the requirements | 49 of 50 with the CM snapshot on a predicted epoch (the miss is seed 29, 50 chips off), every record bit exact; on the release 1.0 RTL | `make acq-aided-trials` |
| Loop routine, longest of the program | at most 1,200 cycles | 998 cycles (L2 detect with the cross-correlation scan) | `make test TESTS=loop_burst` |
| 72 dumps in one block serviced by the loop | within 8 blocks | worst update 46,963 cycles after its dump (3.53 blocks), no mailbox drop | `make test TESTS=loop_burst` |
| Handovers on the loop bench: CL phase resolved, code within 0.1 chip, carrier locked | right phase, no slip | CL phase found at 0.86 s; worst code error after handover 0.0149 chip (L2C) and 0.0241 chip (L5), no slip, measured before this release; the bench now also checks the status record of the new routine at the next dump after each change, and all three pass with the aided settings of this release | `make test TESTS="loop_handover_cl loop_handover_l2 loop_handover_l5"` |
| Viterbi throughput | 48 channels at 100 symbols/s with ten times margin | 16.8 M symbols/s, 351 times the need | `make test TESTS=sym_throughput` |
| L1 full sky with L1C (24 L1 channels: 16 L1C satellites on their own Weil and insertion indices and overlay polynomials, more than the four profiles, and 8 C/A; pilot and data, TMBOC and BOC(1,1)-only references; host-driven NCO updates) | every dump bit exact, no overrun | 3 ms: 178 dumps bit exact against the model, 117 of them from the L1C channels, no overrun; the 40 ms run (`top_l1c_sky_40ms`) has not been made | `make test TESTS=top_l1c_sky`, `make l1c-long` |
| TMBOC against BOC(1,1)-only pilot reference | reported | prompt power with the BOC(1,1)-only reference over the TMBOC reference 0.828 (0.812 on the profile reference), against 0.772 for the BOC(6,1) share of 4/33 lost; we think the half-band filter takes part of the BOC(6,1) power; data over pilot power 0.332 | `make test TESTS=top_l1c_tmboc` |
| L1C corner cases at the top: an epoch on a block's last sample, the pad across a dump, SLEW across the code end, overlay requests on time and late, writes during the channel's own pass, the table lock | every dump bit exact, outcomes as specified | first L1C epochs at positions 510, 511 and 0; SLEW across the code end after INIT and after tracking with code index, slot, overlay state and count as computed in the test; the on-time overlay request installed (pilot sign wrong in 9 dumps before, constant in 21 after, 21 data symbols as sent); the late one reported late with interrupt bit 30; 10 of 10 commands in the channel's own slot; table writes refused while L1C channels run | `make test TESTS=top_l1c_corners` |
| C/A to L1C and back on one channel number (review case L3) | nothing of the old signal in the new track | each signal's dumps with their own generation, the pending update of the old signal never promoted on the new track, a profile change after activation refused with BAD_STATE | `make test TESTS=top_l1c_switch` |
| L1C engine against the model | every dump bit exact | 24 random channels with random Weil and insertion indices (including 1 and N), code ends, pads, overlay cuts, moves on time, late and replaced, overlay entries and table-page refusals: about 400 to 560 dumps a seed bit exact; a directed run against an independent Weil implementation at every subcarrier position (1,793 checks a seed) | `make test TESTS="engine_l1c1 engine_l1c2 engine_weil1 engine_weil2"` |
| L1C pilot PLL through the use case 2 dynamics (29.8 Hz/s, 9.6 Hz/s^2), 60 s on the loop bench's correlation-domain model | within 20 % of thermal-plus-dynamic theory, no slip (the project's own target) | 45 dB-Hz 3.71 deg against 3.10 (1.196), 35 dB-Hz 4.99 against 4.52 (1.104), 28 dB-Hz 9.10 against 8.59 (1.060), no slip, no code move; a second 45 dB-Hz seed gives 1.212 and is listed known; 4 s in CI 1.157 | `make l1c-loop-long`, `make test TESTS=loop_l1c_uc2_short` |
| Side peaks on the loop bench, channels half a chip early and late on a BOC(1,1) side peak | moved toward the main peak, code error then under 0.05 chip at 45 dB-Hz | 4 moves, each the right way, worst code error after them 0.0063 chip, no slip, no move on the channel on the main peak, with the command port held for 50 ms | `make test TESTS=loop_l1c_side_peak` |
| C/A to L1C handover on the loop bench, then Costas to PLL after the overlay install | code within 0.1 chip, data signs right | from 3,014 chips ahead and 5,091 behind: done in 0.08 and 0.10 s, worst code error 0.038 and 0.042 chip; 128 of 128 data symbols right; routine 8 or 9 as the true sign says | `make test TESTS="loop_l1c_handover loop_l1c_handover_back loop_l1c_switch"` |
| Longest L1C loop routine | at most 1,200 cycles | 794 cycles | `make test TESTS=loop_l1c_burst` |
| L1C soft symbols (symbol-path mode 5) | every record as the specification | 131 records against a reference in the test, with erasures, generation changes and gaps; 539 records against the independent symbol reference | `make test TESTS="sym_l1c sym_ref_l1c"` |
| Formal proofs of the sample stream, command order, reset hold, CL entry and ring accounting | every proof closed, every broken copy failing | the sample stream (two channels, eight-sample blocks, k-induction at depth 3, unbounded), command order with reset hold and progress, CL entry, ring accounting without the two assumptions of the last release, and AXI4 manager order all closed (depths 3 to 14); a cover run of the stream reaches its 5 points by step 62 (the slot load is ten cycles longer with L1C); 7 broken copies fail; M05 proved; 6 min 15 s wall on the shared machine | `make formal` |
| Line and branch coverage of `rtl/` on the CI list, and the test plan's cover points | 90 %, every cover point hit | 99.8 % of line points (1,586 of 1,589) and 99.1 % of branch points (2,119 of 2,138) of `rtl/`, merged from the 146 unit tests of the CI list; 62 of 62 cover points hit; exclusions with their reasons in `dv/coverage/exclusions.tsv`. The top-level tests are built without coverage | `make ci` |
| Mutants caught or waived | every row of the table (49) | 47 killed, M05 and M06 waived as equivalent; the 12 rows drawn for the L1C units (M38 to M49) are all killed, M40 by the engine checker's late-flag assertion, M42 by the scheduler bench's result-data check and M49 by `sym_ref_events`, each added after the row first survived (the rows are deliberate test bugs applied to a copy) | `make ci` |
| `.ci/run` on a clean clone with an empty `HOME` | half an hour on eight cores, well inside 120 minutes on two | eight cores: 54 minutes on an otherwise idle machine, passed, with 181 tests (2 listed known), 49 mutants, lint, elab and formal, using 291 minutes of CPU (204 of them in the tests). The last test to end, `top_l1c_corners`, ran 24 minutes. Two cores: not measured again since 4,567 s (76 minutes) on an earlier state of the block; at 291 CPU minutes a two-core run cannot end in under about 146 minutes, so the two-core target is missed (see known issues) | `bash .ci/run` |

Theory for use case 2 is sigma^2 = BL/(C/N0) (1 + 1/(2 T C/N0)) plus the dynamic error of
the ideal continuous third-order loop over the same trajectory, with BL = 8 Hz and T = 10
ms, as set out in the note on the loop program. Use case 2 runs on the loop processor's
RTL fed by a correlation-domain model, and use case 3 on the engine RTL with the code
loop closed in the testbench.

## Known issues

Release criteria not met:

- CI takes 291 minutes of CPU (54 minutes of wall time on eight cores), so on a machine
  with two cores it would need at least about 146 minutes, over the 120 minutes allowed.
  The tests take 204 of those minutes, the five L1C top-level tests 49 of them
  (`top_l1c_corners` alone 24). The two-core time has not been measured.
- `make pnr` signs off six of the 12 units on the current constraints (`ml_fe_input`,
  `ml_fe`, `ml_sched`, `ml_time`, `ml_cgen_slew` and `ml_loop`). Three (`ml_corr`,
  `ml_acq_spectrum` and `ml_host`) passed on an earlier port hold budget, in which
  inputs were credited 37.6 ps of hold that no output had to keep, and have not been
  laid out again with every port held to 18.8 ps on both sides, so they are a miss of
  that budget until they are. `ml_fft` and `ml_sym` failed two more attempts each, on
  floorplans that stack their macros in abutting columns with the die sized around them
  (`syn/macro_place.tcl`) and two routing threads. The FFT's routing memory fell from
  14.1 GB at a tenth of its first pass to 8.0 GB at four tenths, and its second attempt
  passed clock tree and global routing with no negative setup and reached 70 % of its
  second routing pass with 7,365 violations at 11.6 GB, when it was killed for memory
  beside other jobs. The symbol path's router stopped twice on 30 and 20 macro pins that
  it could not reach, each with its access point on a boundary of the router's routing
  cells (8.5 to 10.0 GB). We think the column placement must keep those pins off the
  boundaries, which has not been tried. `ml_acq` needs the FFT as a hardened block and
  was not started. A reduced size of
  the FFT needs a size parameter on `ml_fft`, which it does not have. The units that
  passed peaked at 2.0 to 15.1 GB in routing (`ml_loop`). The port delays of each unit
  come from the logic on both sides of each port (`syn/unit_ports.tcl`, written by
  `scripts/port_classes.py` from the elaborated block), as
  [doc/build.rst](doc/build.rst) sets out, and `make lint` fails on any path straight
  through a unit that its ports leave less than a quarter of the period. Every unit that
  finished meets setup and hold at both corners. Of the units changed for L1C,
  `ml_corr`, `ml_host` and `ml_sym` have not been laid out on their L1C RTL.
- The synthesized netlist of the whole block leaves reset with every control output
  known: started from unknown state in Icarus, the core reset alone and the sample reset
  alone both pass (the reset steps of `make gate`, run alone on the current netlist). No
  tracking test has run on gates. `make gate` merges identical modules (267 to 111, but
  the band units synthesize differently per band and stay three) and gives Verilator
  each cell as its Liberty function. The conversion finished in 14 minutes at 7.9 GB and wrote 289 MB of
  C++, and the compile was stopped for memory at 31 of about 270 files. Verilator
  refuses `--hierarchical` together with `--timing`, and Icarus cannot read the model's
  classes, so the test cannot run there over a shorter span either.
- Long runs of use case 4 and the decoding runs were started on the release 1.0 RTL and
  stopped unfinished on a loaded machine: `top_uc4_l5` and `top_uc4_l2` at about 86 ms,
  `top_sym_wrong_pair` (220 ms) at 60 ms and `top_loop_track_long` at 61 ms of 450 ms.
  They check at the end of the run, so they have no figure. Each needs 2 to 4 CPU hours.

L1C, not yet made:

- The top-level handover (`top_l1c_handover`, a C/A channel with bit sync handed over to
  L1C through the loop program, the overlay installed and every data symbol's sign
  checked) ran 200 ms of signal on an earlier integration and reached PLL tracking with
  the overlay bit installed, then failed on a fault of the test itself, which is fixed
  but not run again. The side-peak run at the top (`top_l1c_side_peak`) has never run to
  the end. Both take about an hour of CPU and stay in `make l1c-long` with the 40 ms L1
  sky run, which has not been made. Their loop-bench versions pass in CI. The handover
  is therefore not in CI as planned.
- The Weil start (14 cycles after word 5) does not overlap the outgoing channel's drain
  and store, so every slot of every band costs 37 cycles of the 40 allowed.
- The L1 engine grew by 910 flop bits, mostly the four table streams, the Weil
  generator and the table page.
- `top_l1c_corners` takes about 780 s of CPU in CI, and the two-core CI time has not
  been measured again with the L1C tests.
- L1C soft symbols are not checked at the top level, and symbols that do not yet fill a
  record are lost when the channel's symbol state resets.
- A half-chip move held in the loop's command slot for more than four dumps would cost a
  half-cycle slip, and the loop bench's L1C model leaves out the engine's 20 samples a
  chip and the front-end filter.
- After a core reset the scheduler's copy of each channel's profile is 0 while the CFG
  lane in SRAM is unknown, so a channel enabled without a CFG write counts as profile 0
  for the new checks and the table lock.

Tests listed as known failures:

- `mp_unfiltered`: with an unfiltered signal source at zero code Doppler, the gated
  discriminator misses the use case 3 bound (0.153 against 0.125 of the wide peak). The
  passing runs average each ray over the sample interval to stand in for the front-end
  filter, so the use case 3 figure depends on that choice of signal model.
- `top_uc5_tone`: over its 6 ms the Costas phase error is 15.10 degrees RMS against a
  bound of 11.76. The excess sits in the first five dumps (mean -6.89 degrees), although
  the notch now starts two start steps from the tone. The 40 ms run
  (`top_uc5_tone_40ms`) passes with 9.21 degrees against 11.10, and dumps 6 to 35 stay
  between 4.1 and 11.1 degrees in groups of five.
- `top_uc4_l2` (`make uc4-long`) now checks the status record that the loop program
  sends at each change of routine, and it runs with the new CL gains and aided CM
  placement, but it has not been run again to the end (about four hours of CPU).
- `top_sym_wrong_pair` (`make sym-top-long`) ran 132 ms with 64-step windows and
  failed. The first window failed and moved the pair phase as intended, and design and
  model agreed on every record, but each coded channel's only decoded record had all 32
  bits unconfirmed, so no bit was checked, and the CM channel's phase lock flag was clear
  at the end (30 degrees from the true phase, no slip). With windows a multiple of 32
  steps every record after a restart finishes before the window that decides it, so the
  check now also takes the bits of a record whose next detection record passed, and the
  test uses 24-step windows over 220 ms. That run (about 2.5 CPU hours) has not been
  made. The 44 ms version (`top_sym_wrong_pair_44ms`) passed on the RTL before the
  message level. `top_sym_real` (1.4 s of signal, about ten CPU hours) has never run.
- `loop_l1c_uc2_45b` (`make l1c-loop-long`): the L1C pilot PLL at 45 dB-Hz on a second
  seed gives 1.212 of theory against the project's limit of 1.20. Over seeds 43 to 50
  the ratio runs from 1.150 to 1.212. The CL gains (8.30 Hz) are used for the pilot, and
  a bandwidth of 8.87 Hz gave 1.03 to 1.07 but lies further from 8 Hz, so the gains are
  unchanged.

Measured gaps and weaknesses:

- A NOTCHj_FREQ or NOTCHj_DEPTH read in the first cycle of the block after a commit that
  disables the section returns the running value for that one cycle, which the
  specification does not define.
- A commit that disables blanking leaves a running hold count in place, so up to H more
  inputs are blanked, as the specification's rule and the model say.
- The input FIFO's flush relies on the sample reset reaching the flush synchronizer at
  most one core edge after the pointer synchronizer. The constraints bound that path to
  half a period from the clock pin of `fe_writing`, while the real event is its
  reset-to-output arc.
- At the top level the dumps' gap counts fix the flush slot after a sample reset only to
  within one slot, because a tracking sample pairs two inputs. Only
  `top_reset_sample_entry`, which runs with DC removal on, also catches a flush one slot
  off through the dump comparison. The exact cycle and the register changes between core
  edges are checked at unit level (`fe_seed1`, `fe_reset_entry` and the bound checker).
- Seventeen rows of the mutant table (`dv/mutants/mutants.tsv`) in units other than the
  front end name line numbers that no longer match their files. `scripts/mutants.py`
  finds each mutant by its unique text and takes the line only as a hint, so every row
  still applies to the intended line.
- The notch's start select lies on the worst path after synthesis (+137.9 ps), and
  `ml_fe` keeps +29.9 ps of setup at the slow corner after layout.
- CL phase requests work, but each band holds one CL entry, so a second request waits
  for the first to be installed, reported late or discarded.
- The CL loop runs at a noise bandwidth of 8.30 Hz by design (8.23 Hz measured), not
  8.00 Hz. Gains for exactly 8 Hz at T = 10 ms and the fixed update delay lose the jerk
  response of the continuous loop that the use case 2 theory assumes, and use case 2 then
  fails at 45 dB-Hz (1.26 against 1.20). At 28 dB-Hz most of the excess over theory comes
  from the arctangent discriminator at a per-dump SNR of about 6, not from the
  bandwidth. The correlation-domain model leaves out the 4-bit input quantization and
  the phase bias of the wipe-off sectors.
- `make loop-top-long` (pull-in from 100 Hz, about four hours of CPU) has not been run
  to the end.
  `top_uc4_l5` (`make uc4-long`) has not been rerun with the ten-millisecond aided L5
  job, and the CI test `top_uc4_l5_handover` posts a one-millisecond job to stay short.
- The rule that makes a later millisecond of an aided L5 job LATE cannot be provoked,
  because a millisecond's search (1.15 ms) always ends before the next start (3 ms).
  `top_acq_aided_l5_weak` (`make acq-top-long`) passes on the release 1.0 RTL with its
  record bit exact, lag error 0.019 chip and the job idle 29.25 ms after its first
  sample, and `top_acq_aided_cm` with lag error -0.169 chip.
- An NCO update that reaches the scheduler after its effective block is promoted at the
  next pass and the dump reports it late, and the loop program does not react to that
  flag. `top_loop_late_nco` makes updates late by stopping the loop processor while dumps
  wait in the mailbox, and design and model agree on every late and replaced flag. The
  same can happen to an update held in the loop's command output slot, but we found no
  way at the top level to hold that slot for a block, because every command takes at
  most 13 cycles and a SLEW does not hold the command processor. A loop job can wait
  in its slot for a whole acquisition job and then end LATE.
- In `top_uc5_xcorr_40ms` the pulled channel's mean C/N0 is 22.5 dB-Hz, about 10 dB
  below the 32.8 dB-Hz that a line 22.2 dB under a 55 dB-Hz signal should give. We
  think the noise correlator two chips off lands on another line. The flag may be right
  for the wrong reason.
- A reset of a symbol-path channel's state (a new generation, mode or short flag, or a
  gap above `SYM_GAP_MAX`) ends its open message window without a record, so that
  window's unconfirmed bits are never decided and software must drop them.
- The loop part of each command queue holds two commands and the loop's output slot a
  third, so a routine that sends more (the CL switch's four writes) always needs
  further dumps.
- The use case 3 margin at zero code Doppler is small (0.121 of the wide peak against
  0.125), and with the dither off the gated error is 0.0410 chip against a limit of
  0.0302.
- The scheduler uses 1,498 flops a band against the plan's 500, the slew engine 1,428
  against the plan's 600 for the whole generator, the time base 807 against 700 (its
  record source leaves flops) and the acquisition unit without the FFT 2,656 against
  2,500 (the spectrum's aligned sum is registered at its port), within the block's
  total budget.
- The loop processor keeps its mailbox full and queued flags (144 bits) in flops,
  against the rule that per-channel state never goes in flops. A band can need and
  change a channel's full flag three times in one cycle, which one register file port
  cannot serve.
- The 40 ms full sky makes only detection records and C/A bit records from channels set
  to one value a bit. C/A bit sync with the short flag, L5 secondary alignment and
  Viterbi bits need longer than 40 ms, and its CM and L5 channels take 1 ms values as
  symbols, which the mode table does not list.
- A commit written while another is pending merges with it, so front-end settings
  written after the pending commit's block boundary wait in the shadow registers for the
  next commit, although `CTRL` bit 0 clears and interrupt 15 fires. Software must wait for
  bit 0 to read 0 before it writes the next settings. Resetting the core alone in the
  middle of an AXI4 burst can leave the interconnect waiting for data beats, so the
  interconnect behind the manager must be reset with the core.
- The L2 detect routine keeps Costas on CM after a switch to C/A, so its loops then run
  on noise, and firmware must move the channel to the C/A profile when the detection
  interrupt arrives.
- The RF generator holds each chip for whole 40.92 MHz samples, so its L5 code is off
  the exact code by up to 1/8 chip, changing with the code Doppler. `top_loop_track`
  checks the Q5 code loop against the code as sent, but the worst code error limits,
  including the 0.05 chip of `top_loop_track_long`, are against the exact code.
- The code loop's gain word must stay below 2^17 for the 18-bit multiplier, so the code
  loop bandwidth is at most 2.44 Hz. A larger word wraps and reverses the loop.
- CI holds every feature and every design-review row, and the top-level tests whose
  feature another CI test checks run in `make top-extended` (the list and the reasons
  are in the verification note). The two-core figure was measured with six cores busy
  beside it.
- `make formal` proves the scheduler's sample stream (two channels, eight-sample blocks,
  unbounded), command order, reset hold and progress, the CL entry's ownership and the
  ring accounting at small sizes. The stream proof models the command processor's start
  rules instead of reading `ml_sched_cmd`, and assumes samples at least two cycles
  apart.
- The time base has an independent model and testbench (`time_ref_*`) besides its
  designer's. Two cases the specification left open are settled as the RTL does them:
  the `PPS_NEXT_CYCLE` limit applies to bits 4:0 only, and a cancel written in the
  cycle of a pass start that misses the latch leaves no missed flag and no interrupt.
  The independent symbol-path bench (`sym_ref_*`) does not bind the symbol path's
  checker, and its register writes never race the acceptance of a value.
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
