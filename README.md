# Mylonite-GNSS

Mylonite-GNSS is a triple-band GPS baseband IP for RTK receivers. It tracks 72 channels,
24 on each of L1 C/A, L2C and L5, with three block-serial correlation engines whose
channel state lives in SRAM. It is written in Verilog-2005 for a 531.96 MHz core clock on
ASAP7 and a 40.92 MHz sample clock.

```
 rf_l1/l2/l5 (clk_sample, 4-bit I/Q)
      |
  ml_fe_input: one input FIFO for the three bands, 13-cycle slot pacing
      |
  ml_fe x3 --20.46 Msps--> ml_sched x3 --block samples, contexts--> ml_corr x3 (ml_cgen inside)
  DC removal, half-band,    512-sample ping-pong buffer,             NCOs, 3-bit wipe-off,
  requantizer               context SRAM, run states,                8 point or gated
                            command queue                            correlators, dumps
                                 |   \                                   |
                                 |    ml_cgen_slew x3 (INIT, 8-chip SLEW)|
                                 | commands                              | dumps
                                 v                                       v
                  ml_host: AXI4-Lite registers, commit, rings via an AXI4 manager, irq
```

The specification is [doc/interface.rst](doc/interface.rst). The unit boundaries are in
[doc/units.rst](doc/units.rst), and each unit has an engineering note in `doc/`. The
software register header is [sw/include/ml_baseband_regs.h](sw/include/ml_baseband_regs.h).

## Build and test

```
bash .ci/run
```

This is the test command. It checks the tools, installs missing Debian packages and runs
`make ci`, which is `make lint`, `make elab`, `make mutants` and `make test`.
[doc/build.rst](doc/build.rst) describes every target. Verilator 5.052, slang, Yosys
with `read_slang`, Verible and the OpenROAD flow scripts come with the machine image.

## What works today

- Shared input stage: one eight-entry FIFO for the three bands, so every read, gap and
  slip is common to them. Free-running 13-cycle slot, start at half full, gap and slip
  handling and counters. Each domain's reset alone, bridged to the other side.
- Front end per band: DC removal, 11-tap half-band decimation to 20.46 Msps and a 4-bit
  requantizer with programmable gain, bit exact to the specification.
- Scheduler per band: ping-pong sample buffer in one 256x32 SRAM, context SRAM of ten
  128-bit words a channel, run states in flops, the command queue with entries reserved
  for the loop processor, NCO updates with effective block, late and replaced reports,
  generation numbers, overrun handling.
- Engine per band: carrier and code NCOs, per-sample zero-mean dither, eight point or
  gated correlators on a data and a pilot arm, 27-bit accumulators, dumps on the exact
  epoch sample, secondary codes, and the programmable three-LFSR code generator for
  C/A, L2C (CM/CL chip by chip), the L2 detect profile and L5 (XA/XB with the 10,230
  restart).
- Slew engine per band: INIT of a parked channel and SLEW at eight chips a cycle through
  short cycles and restarts.
- Host: AXI4-Lite register map with SLVERR, shadowed front-end and profile settings
  applied together at a block boundary, channel windows as commands, three 64-byte
  record rings written by an AXI4 manager with drop counting, error halt and watermark,
  and the level interrupt.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Flip-flops after synthesis | under 40,000 | 24,930 | `make synth` |
| Flop bits at elaboration | under 40,000 | 23,664 plus 2,080 in flop arrays of unused intakes | `make elab` |
| Worst setup slack of the core clock at 531.96 MHz, slow corner, after synthesis and floorplan (ideal clocks, no wires) | 0 or better | +256 ps (slew engine distance loop) | `make synth` |
| Worst slot overhead (context, fill, drain) | at most 40 cycles | 26 cycles | `make test TESTS=sched_full_load` |
| Worst pass of 24 channels | at most 13,248 of 13,312 cycles | 12,912 cycles | `make test TESTS=sched_full_load` |
| SLEW of N chips | 8 chips a cycle | 2 + ceil(N/8) cycles for every slew, 95,909 for 767,250 chips | `make test TESTS=slew_seed1` |
| Full sky, 24 channels a band, every dump bit exact, no overrun | 40 ms | 40 ms, 521 dumps bit exact, no overrun (seed 8, 19 minutes) | `make full-sky-long` |
| Full sky in CI | fixed seed | 4 ms, 146 dumps bit exact | `make test TESTS=top_full_sky` |
| Mutants caught or waived | every row | 14 of 14 rows, 2 waived | `make mutants` |
| 72 dumps in one block, three bursts, no drop | every dump bit exact | 216 of 216 | `make test TESTS=top_dump_burst` |

The synthesis figures come from the stock OpenROAD flow on the whole block (`make
synth`), which stops after the floorplan. Placement, routing and sign-off timing have not
been run.

## Known issues

Features not built yet:

- Acquisition (`ml_acq`, `ml_fft`), the loop processor (`ml_loop`), the symbol path
  (`ml_sym`) and the time base (`ml_time`). Their register pages return SLVERR, `pps` is
  held low, `event_in` is ignored, the loop command ports are tied off and dumps without
  raw logging are discarded instead of going to the loop mailbox.
- Pulse blanking, the notch filters, the CIC acquisition stream and the histograms of the
  front end.
- CL phase requests (rejected with UNSUPPORTED) and the measurement latch.
- The acceptance tests of use cases 2 to 5 need the units above.
- Coverage and formal targets, and the SymbiYosys proofs of the scheduler's ordering and
  of the rings, are not written yet.

Measured gaps and weaknesses:

- Timing is known only after synthesis and floorplan, with ideal clocks and no wires. The
  reset recovery paths fail there by 421 ps because the reset nets are not buffered before
  placement. Placement, the clock and reset trees, routing, the fast corner and hold
  and the gate-level simulation of the netlist have not been run, and there is no `make
  pnr` target yet.
- CI takes 13 to 19 minutes against the aim of ten, mostly the 4 to 7 minute build of the
  top-level testbench and the mutant builds.
- The scheduler uses 1,278 flops a band against the plan's 500 and the host 4,080,
  within the block's total budget.
- Mutants M05 and M06 survive and are waived as equivalent (`dv/mutants/waivers.tsv`).
  Only 14 of the 30 rows exist, because the other units are not built.
- At the top, gaps, slips and block overruns cannot occur with the exact clock ratio and
  the pass budget, so they are checked only at unit level. `DUMP_DROPS` is never
  provoked at the top, `irq` is compared with the status registers only at quiet moments,
  and correlator changes on an active channel are not compared with the model.
- Two-state simulation starts flops from random values, and a flop whose reset input
  starts low is cleared only by the first clock edge. The top-level testbench therefore
  switches assertions on after two sample-clock edges in reset.
- The Verilator waiver for unused parameters covers all of `rtl/`, because the include
  files are read whole by every module. slang runs without waivers.
- The ASAP7 register-file Liberty does not state the polarity of its enables or the
  meaning of its write mask. The wrapper assumes active-high enables and holds the mask
  at all ones.
