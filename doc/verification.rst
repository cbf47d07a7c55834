Verification
============

The block is verified against one transaction-level reference model, at unit level and at the top.

Reference model and engine tests
--------------------------------

The reference model (``dv/model/ml_model_pkg.sv``) is a set of plain SystemVerilog
classes written from the interface specification alone. It works on transactions, not
cycles: one input slot, one command, one slot of 512 samples or one engine pass at a
time. The classes are:

- ``ml_profile`` for the code profiles, converting between the profile registers and
  the ``profile_bus`` slice.
- ``ml_ctx`` for a channel context, with ``pack`` and ``unpack`` at the ``ml_ctx.vh``
  positions, so that a test can load and compare raw words.
- ``ml_cgen_model`` for the code generator, INIT and SLEW.
- ``ml_engine_model`` for one slot of the engine: dither, wipe-off, replicas,
  accumulation, NCO advance, promotion, activation, dump epochs and dump records.
- ``ml_fe_model`` for the front-end chain of each band, given one sample triple or gap
  per input slot, with settings applied from a given block.
- ``ml_band_model`` for the run states, commands, generations, activation and passes of
  one band.

The usage is summarized at the top of the package. ``ml_test_profiles`` holds test
profiles of the four signal kinds. Their polynomials have the lengths of the real
codes, and the self-test checks that each is of maximal length.

Where the model found the specification open, the specification was completed and the
model follows it: activation clears the flags, the first dump carries the start block,
commands are checked in a fixed order, and a command's data travels in argument 2.
Two readings remain the model's own.

- The last-block field of word 9 holds bits 14:0 of the block of the channel's latest
  slot.
- The dump millisecond count ends a period when it equals the dump period.

Engine testbench
~~~~~~~~~~~~~~~~

``ml_corr_tb`` (``dv/unit/engine``) drives ``ml_corr`` as the scheduler would. It keeps
the ten words of every channel in its own array, starts each slot with the channel's
flags, loads words 0 to 9, sends the 512 samples with random idle cycles, waits for
``eng_drained`` and requests words 3 to 9. The next slot may start in the data cycle of
the last request. Before each slot the model runs on a copy of the same context. Every
stored word, every ``eng_promoted`` pulse and every dump record with its raw-log bit is
compared bit for bit, and the scheduler's copy then takes the stored words, as the
scheduler would. A mismatch is reported with the seed, channel, block and the fields
that differ.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``engine_random1`` to ``3``
     - 24 channels of random profile over 120 blocks. Random dump periods, dither shifts,
       gate widths, raw logging, correlator offsets, arms and kinds. Code rates of 1 to
       16 times the chip rate, carrier rates from small to full scale. Contexts come
       from INIT and a slew, some near the CM and CL short cycles. During the run we
       issue NCO updates (on time, late and replaced), rewrite correlator lanes, drop
       blocks, and park and reactivate channels. Samples are uniform, RF-like, full
       scale, or RF-like with runs of gap and blank codes. The three seeds leave 20 %,
       60 % and no cycles idle between loads and samples.
   * - ``engine_directed``
     - Epochs on sample 511 and on the advance of sample 511 (dump labelled with
       position 0 of the next block), on C/A and L5. Promotions at a CM symbol edge:
       on time after a replaced update, late, and in the activation slot of an L2
       detect channel. Carrier rates stepped through zero and to both extremes with
       the phase near its wrap. Gap and blank runs long enough to saturate both
       counts. Overrun flags, and offsets of -512 and 512 on gated correlators.
       The test also checks that each case produced the intended dump.
   * - ``engine_long``
     - Two full-scale 20 ms integrations on a square-wave code (test profile in slot
       3), with samples of the sign that gives the largest product every sample. The
       accumulators must equal 42 (gated) and 21 (point) times 409,200 samples, which
       reaches bit 24. The same run holds the dither check below.

The dither check sweeps the code fraction of a noiseless C/A signal at zero code Doppler
over one sample (12.2/256 chip in 11 steps) and forms early minus late (offsets +128 and
-128) from the first 20 ms dump. Every sweep point starts from the same dither state.
With dither shift 8 the discriminator must be monotonic, change at almost every step, and
no step may exceed 35 % of the whole-sample step. With dither shift 0 it must change at
exactly one point, by the whole-sample step. The first result shows that a new dither
value for every sample removes the staircase, which one value per dump could not do.

Slew engine and model self-test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ml_cgen_slew_model_tb`` (``dv/unit/slew_model``) loads a channel into
``ml_cgen_slew``, runs INIT or SLEW, and compares words 3 to 9 with the model. Each of
the 24 channels is initialized over garbage engine words and slewed by 0, small and
random counts and across the profile's boundaries: the L5 XB restart at 10,230 and the
XA short cycle, the CM short cycle, the CL short cycle on two channels, and 20 ms of
C/A. A final slew uses the largest count. It also checks that ``slew_busy`` stays high
until ``slew_done`` and that a slew of N chips takes at most N/8 + 64 cycles.

``ml_model_tb`` checks the model on its own: polynomial lengths, the C/A period and the
L5 secondary codes, the XA and CM short cycles, the INIT window, the dump period table,
word packing, one hand-computed sample, the dither range, the front end on constant
inputs and a sequence of commands.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Run time
   * - ``model_selftest``
     - 1
     - 1 s
   * - ``engine_random1`` to ``3``
     - 1, 2, 3
     - 20 s each
   * - ``engine_directed``
     - 1
     - 5 s
   * - ``engine_long``
     - 1
     - 2 min
   * - ``slew_model1``, ``slew_model2``
     - 1, 2
     - 40 s each

Not covered at unit level:

- The front-end model is checked only against hand-computed values, not against
  ``ml_fe``. The top-level tests compare it with the design.
- The band model is checked only by the self-test and the top-level tests.
- Dumps closer than 512 samples apart, which the specification excludes, and a dump
  millisecond count above the dump period are never generated.

L1C in the model
~~~~~~~~~~~~~~~~

The model follows *Weil codes, subcarriers and L1C* of the interface specification. In
Weil mode ``ml_cgen_model`` keeps T, the TMBOC slot and the overlay in the word 5 fields of
the LFSRs, and the window holds signs. ``ml_engine_model`` forms each reference as the
sign times chip T + e, read from its own ``ml_code_table`` through the chip rule, and
multiplies a point correlator's reference by the subcarrier sign at the correlator's own
position. A promotion with a code move adds 2^22 to the code rate, or subtracts it, for
the block of the promotion only. ``ml_band_model`` adds lane 40, the new WRITE checks, the
code move of NCO, OVERLAY with its entry, and the table page. ``ml_test_profiles`` has an
L1C profile, and the tests pick their own Weil indices, insertion indices and 11-stage
overlay generators at random.

The self-test checks the L1C part against values computed another way. The Legendre
sequence of 10,223 matches Euler's criterion, the loaded table repeats bits 0 to 63 past
N, and every Weil code of that prime has 5,112 ones. Three code periods of both arms,
with insertion indices 1, 2, N and a random one, match the chip rule written out
directly, with the overlay sign on the pilot. The overlay repeats after its cut at 1,800,
the phase state equals k clocks, and SLEW clocks it at each chip 0. On a noiseless signal
at 20 samples a chip, the BOC(1,1) reference half a chip early or late gives between
-0.4 and -0.6 of the prompt, and the BOC(1,1)-only reference keeps 29/33 of the TMBOC
prompt within 0.03. A move shifts the integrated code phase by exactly 2^31 fraction
units either way and leaves the stored rate without it.

We read the specification as follows where it leaves room.

- A TMBOC arm on a profile that is not in Weil mode has no slot, so it acts as BOC(1,1).
- Modulation 3 acts as BPSK everywhere, so a gated correlator on such an arm is accepted.
- The LFSR restart bits have no effect in Weil mode.
- A CFG write that changes the profile of a parked channel that has been active since its
  ENABLE is refused with BAD_STATE at the state check, ahead of the value checks.
- An overlay entry installs only its 11-bit states, so bits 26:11 of word 5 stay zero.
- The soft symbol of mode 5 follows the formula y = sign(v) x min(\|v\| >> shift, 127)
  as written, so a value that shifts to 0 gives 0 whatever its sign.
- A CL or overlay state is computed from the context and profile as they were when the
  request executed, because the slew engine loads them then. A WRITE of INIT0 or INIT1
  while the state is computed changes only the next request.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``engine_l1c1``, ``engine_l1c2`` (``engine_l1c3`` in ``extended.list``)
     - ``ml_corr`` of band 0 with the table loaded. 24 channels over 100 blocks on C/A
       with a TMBOC data arm (which acts as BOC(1,1) outside Weil mode) and three Weil
       profiles: L1C, L1C with the modulations swapped, two overlays, a
       random pad and mask and a short cut, and a profile whose only Weil arm is the
       pilot with a secondary code. Random w and p with p = 1, 2, N - 1 and N favoured
       and pads placed just ahead of the prompt, overlays at any bit and just before
       their cut, contexts slewed near the code end, dither shifts 0 to 8, offsets at
       every position, BOC(1,1)-only references on TMBOC arms and gated correlators on
       BPSK arms. NCO updates carry moves ahead and back, on time, late and replacing
       another, and the channel whose chip 0 comes next receives an overlay entry for
       its epoch count or a neighbour. Two channels sweep every offset from -512 to 512.
       The test fails unless code ends, pads, each kind of move and installs were all
       reached.
   * - ``slew_l1c1`` (``slew_l1c2`` in ``extended.list``)
     - ``ml_cgen_slew`` of band 0. INIT over garbage words on the three Weil profiles,
       SLEW to each window entry around the code end, whole periods, the overlay cut
       from its last bits, a second INIT from another profile and the largest count.
       Overlay phases 0, the last bit and a random one, each within 2 + ceil(k / 8)
       cycles.
   * - ``sched_l1c1`` (``sched_l1c2`` in ``extended.list``)
     - ``ml_sched`` of band 0 with two Weil profiles. See *Scheduler unit tests*.
   * - ``sym_ref_l1c``
     - ``ml_sym`` against ``ml_sym_ref`` in mode 5 on twelve L1 channels: shifts from 0 to
       15, values that saturate at 127 and values that shift to 0, lost, repeated, stale
       and jumped epochs, generation events, configurations refused on L2, L5 and with
       the short flag, and mode changes in the middle of a record.

The engine test also loads the whole table through the table page and reads it back,
and during the run makes 60 random page accesses with ``table_busy`` high: refused
writes that keep the index, reads served between the engine's fetches within
``ML_UREG_TIMEOUT``, and an undefined offset. A change to the model's BOC(6,1) sign or
pad order makes ``engine_l1c1`` fail with about 900 and 100 mismatches.

.. list-table::
   :header-rows: 1

   * - Test
     - Run time
     - Result
   * - ``engine_l1c1``, ``engine_l1c2``
     - 9 s each
     - pass, about 16,700 words and 400 to 500 dumps each, 8 to 15 installs
   * - ``slew_l1c1``
     - 27 s
     - pass, 251 operations, 58 code ends, 17 overlay cuts, 72 overlay phases
   * - ``sched_l1c1``
     - 2 s
     - pass, worst slot overhead 36 cycles
   * - ``sym_ref_l1c``
     - 1 s
     - pass, 539 records

The run times and results are those of ``make test TESTS="..."`` on this RTL.

Top-level environment and tests
-------------------------------

The top-level testbench (``ml_tb_top``) holds one ``ml_baseband`` and drives it the way
a chip and its firmware would. Every test runs the full design from reset with the RAMs
filled with random words, and every expected value comes from the specification or from
the reference model.

Clocks and resets
~~~~~~~~~~~~~~~~~

``clk_core`` runs at 531.96 MHz (period 1,879.84 ps). ``clk_sample`` is generated from
``clk_core`` itself: it rises a fixed delay after every 13th rising core edge and falls
six core edges later, so the ratio is exact. The seed chooses which of the 13 core edges
and a delay of 100 to 900 ps, and both can be set with ``+sample_phase_cycle`` and
``+sample_phase_ps``. A check fails the run if one sample period differs from 13 core
periods.

Resets are asserted and released a quarter core period after a falling core edge, so a
release never coincides with either clock edge. The testbench counts rising
``clk_sample`` edges and records the count at every rise of ``rst_core_n AND
rst_sample_n``. It also keeps the six RF codes present at every sample edge. With
``REG_FE_START`` read after the stream starts, input slot n at or after the start holds
the codes of edge e + 2 + (n - FE_START), where e is the recorded count. This is the
sample stream the model is given.

Components
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Class or file
     - Role
   * - ``ml_axil_driver``
     - AXI4-Lite manager with random delays on AW, W and AR and random ``bready`` and
       ``rready``, one access at a time. A split write holds the address or data phase
       back to prove that the subordinate waits for both.
   * - ``ml_axi_memory``
     - Memory behind the AXI4 manager. Random ``awready`` and ``wready``, B responses in
       order after a random delay, an error response injected on a chosen burst,
       ``stall`` to hold every ready low. It checks burst fields, strobes, ``wlast``,
       stable payloads while waiting, silence during core reset, and that no burst
       writes a committed record not yet read.
   * - ``ml_ring_reader``
     - Reads records between ``R_READ`` and ``R_WRITE`` from memory as firmware does and
       advances ``R_READ``. While paused it still marks committed records as protected.
   * - ``ml_rf_gen``, ``ml_satellite``
     - Per band up to 24 satellites with code, 50 or 100 sps data signs, Doppler with
       rate and jerk, Gaussian noise and 4-bit quantization to the code c of level
       2c + 1. L5 puts I5 and Q5 in quadrature, C/A and L2C are BPSK.
   * - ``ml_code_gen``, ``ml_profile``
     - Composite chip generator written from the specification, used by the RF
       generator. The same profile objects give the register images programmed into
       the design, so the RF and the engine share polynomials and initial states.
   * - ``ml_firmware``
     - Register helpers: profiles and commit, channel enable, lane writes, INIT, SLEW,
       START, NCO, PARK, DISABLE. Each command waits for its own result in
       ``CMD_STATUS`` and checks status, opcode, channel and count, and every command is
       logged with the block number read before and after it.
   * - ``ml_tb_expect.svh``
     - Model harness. After the run it replays the recorded input slots through the
       model's front end and passes, applies each logged command before the pass over
       the block read after it, and compares every dump bit for bit.
   * - ``ml_regs_check.c``
     - DPI-C table of the names in ``ml_baseband_regs.h`` with their values, and the
       header's record field helpers. ``top_host_regs`` compares both with the include
       files.

Commands are placed by block number only, so the tests make every outcome independent of
where inside a block a command lands: start blocks are at least two blocks ahead, NCO
updates on active channels name a block three ahead, and late updates are given to
channels that are still waiting for their start block. A park or disable of an active
channel can meet the channel before or after its slot. For these the test reads the
parked context back into the model and declares a window of blocks in which the last
dump may be present or absent. INIT and SLEW are held open in the model until the
testbench has seen the channel parked or disabled again, so BUSY and the disable pending
bit are modelled as the design shows them.

Test codes
~~~~~~~~~~

The tests use polynomials of their own, given as Galois masks T of the step
s >> 1 XOR (s[0] ? T : 0). Each was checked for maximal length.

.. list-table::
   :header-rows: 1

   * - Register
     - Stages
     - Mask
     - Use
   * - G1, G2
     - 10
     - 0x204, 0x20D
     - C/A and the detect profile, G1 from all ones, G2 from a state per satellite
   * - CM
     - 27
     - 0x4000013
     - short cycle 10,230 on even chips
   * - CL
     - 27
     - 0x4000094
     - short cycle 767,250 on odd chips
   * - XA
     - 13
     - 0x101A
     - short cycle 8,190, restart every 10,230 chips
   * - XB
     - 13
     - 0x1045
     - natural 8,191, restart every 10,230 chips, separate states for I5 and Q5

The secondary codes are NH10 and NH20. Profiles 0 to 3 are C/A, L2C, L2 detect and L5.

Tests
~~~~~

Every test has a fixed seed in ``dv/tests/tests.list`` and prints ``TEST PASSED`` only
when it made checks and none failed.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``env_selftest``
     - Code periods and balance of every test polynomial, composite periods of each arm
       (C/A 1,023, L2C 20,460, L5 102,300 and 204,600 chips), CL short cycle, chip
       slots of L2C, quantizer, RF statistics, the AXI4-Lite driver against a register
       file and the memory model against a record writer with an error response.
   * - ``top_host_regs``
     - Header against the map, ID and VERSION, reset value and read-back of every RW
       register, SLVERR for undefined addresses, partial strobes, channels 24 to 31, band
       3, reserved pages and dynamic lanes (no command is queued), read-only and
       write-only registers, configuration lanes of a disabled channel, IRQ status,
       enable, W1C and the ``irq`` line.
   * - ``top_host_commit``
     - Shadow read-back, commit pending until the next block boundary and clear after
       it, merged requests, interrupt bit 15 and no commit without a request.
   * - ``top_host_rings``
     - Full ring (drop, count, no overwrite), watermark and drop interrupts, refused
       writes of ``R_ADDR``, ``R_SIZE`` and ``R_READ``, refused enable, wrap, error
       response (halt, sticky error, response code, drops, restart), memory stall and
       slow memory. Every dump is accounted for by its epoch: the missing ones must equal
       ``R_DROPS`` plus ``DUMP_DROPS`` plus the failed record. The dumps that arrive are
       compared with the model.
   * - ``top_reset_core``
     - Core reset with a dump in flight, an AXI4-Lite read in the first cycle after
       release, reset values of registers, rings and channels, restart of BLOCK and
       FE_START, then channels started on leftover and random context and every dump
       compared with the model.
   * - ``top_reset_command_hold``
     - Channel writes at full host speed right after a power-on reset and after a core
       reset alone. Three writes are answered before cycle 32, a ``CH_STATUS`` read in
       the hold returns 0, a lane read returns its queued write, and ``CMD_STATUS``,
       ``CMD_REJECTS`` and ``CH_STATUS`` match one band model per band.
   * - ``top_reset_sample``
     - Sample-domain reset in mid-traffic with DC removal off: AXI4-Lite reads during
       and right after it, BLOCK keeps counting, FE_RESTARTS 2, FE_START moves on,
       channels stay active, gaps appear in the dumps and every dump matches the model.
   * - ``top_band_align``
     - The same C/A signal on all three bands, tracked by the same channel settings on
       each band, gives dumps identical in every bit but the band field, before and
       after a sample-domain reset. Dumps are also compared with the model.
   * - ``top_reset_sample_phase``
     - Three sample-domain resets in one run, 1.1 ms apart while nine channels dump every
       millisecond. ``rst_sample_n`` falls 15 ps after a ``clk_sample`` edge, 15 ps
       before one and 15 to 35 ps after a core edge, and rises in the second half of a
       core cycle, 15 ps before a core edge and 15 ps after a ``clk_sample`` edge. The
       test fails if either clock changes within 5 ps of one of these instants. An
       AXI4-Lite read is presented in the cycle after each fall and each rise.
       FE_RESTARTS grows by exactly one a reset, FE_GAPS and FE_SLIPS stay 0, interrupt
       bit 17 is never set and BLOCK keeps counting. The flush slot of each reset follows
       from the core edge of its fall, because the inputs decided on the first two edges
       after the fall still read. The gap counts of the dumps that meet that reset alone
       must agree with it, and every dump matches the model.
   * - ``top_reset_sample_entry``
     - Four sample-domain resets in one run with DC removal on and a DC shift of 0 to 2 on
       every band, while nine channels dump every millisecond. The core reset is released
       so that every input is decided on the first core edge after a ``clk_sample`` edge,
       which that edge leads by 1,790 ps (``+sample_phase_ps=90``). Each reset is aimed at
       an input a multiple of 8 inputs after FE_START, which reads FIFO entry 0.
       ``rst_sample_n`` falls 436 ps, 600 to 1,300 ps and 1,400 to 1,900 ps before the
       ``clk_sample`` edge, so that the aimed input is decided on the second core edge
       after the fall, and 10 to 80 ps before it, so that it is decided on the first. The
       test prints where each fall landed and fails if one misses its window. The reset
       lasts 200 to 500 core cycles and is released between core edges. The aimed input
       must read the sample written to entry 0 before the reset, and the small DC shift
       carries that sample into the tracking samples after the restart. Counters,
       restarts and gap counts are checked as in ``top_reset_sample_phase``, and every
       dump matches the model.
   * - ``top_fe_notch_start``
     - A CW tone at 250 to 900 kHz on one band, and notch section 0 enabled with its rate
       and a start one step from the tone in a single commit while channels track. The
       first NOTCH0_FREQ read after the commit must lie within 2^R an input of the start,
       every NOTCH0_FREQ and NOTCH0_DEPTH read must be a value the model held during the
       read, the notch must end within 50 kHz of the tone and every dump must match the
       model.
   * - ``top_commands``
     - Rejected commands with their status, count and interrupt, BUSY while the slew
       engine works, disable while slewing, late and replaced NCO updates, park inside
       the slot followed by a slew whose result is checked lane by lane and whose start
       block passes during the slew, and disable and re-enable with the generation
       checked in the dumps.
   * - ``top_full_sky``
     - Use case 1: 72 channels tracked by the loop program with soft values to the
       symbol path, an aided acquisition job, measurement latches and a front-end
       commit, every record checked against the model (see *Full sky*).
   * - ``top_full_sky_host``
     - 24 channels a band on their legal kinds with random dump periods, offsets,
       kinds, dither and gates, NCO updates from the host ahead of their block, every dump
       compared bit for bit with the model, no overrun, no drop, no gap or slip.
   * - ``top_dump_burst``
     - All 72 channels with a 1 ms dump period and raw logging, started at one block with
       the same code fraction, chip count and nominal code rate, dump in the same block
       every millisecond. Three bursts go through a ring of 128 records. Each burst must
       hold exactly 72 dumps with one block number and the epoch fields of each channel
       must count on from its start. Every dump must match the model, and ``OVERRUNS``,
       ``DUMP_DROPS`` and ``R_DROPS`` must stay 0.

   * - ``top_dump_drops``
     - The dump ring fills while the host does not read: nothing unread is overwritten,
       the held records are the first dumps in order, and every missing dump is counted
       in ``R_DROPS``. Then the memory port stalls for 60 blocks: the intakes fill and the
       dumps after them are counted in ``DUMP_DROPS``. Every dump after each stall
       arrives bit exact.
   * - ``top_irq_status``
     - ``irq`` is checked in every cycle against what the status reads and enable writes
       prove, while traffic raises the watermark, ring-drop, reject, commit and
       intake-drop bits. Clears race a new event at offsets of -3 to +3 cycles, and a
       clear in the event's own cycle leaves the bit set.
   * - ``top_corr_active``
     - Forty correlator lane writes (offsets up to 512, arms, gated) and NCO updates to
       active channels, landing before and after the channel's load in a pass. Every
       dump matches the model, and CFG writes to active channels and bad lane values are
       rejected.
   * - ``corner_cm_symbol_edge``
     - Five L2C channels with their 20 ms CM edge from two samples before to two after
       the first sample of a block. An NCO update due at that block and a correlator
       change written in it take effect there, and every dump matches the model.
   * - ``corner_l5_xb_restart``
     - Six L5 channels slewed across the code restart, the XA short cycle and the XB
       wrap, from INIT and after tracking. Lanes after each slew, the final chip count
       and fraction, and every dump match the model.
   * - ``corner_epoch_last_sample``
     - Fifteen C/A, L2C and L5 channels with their first epoch at block positions 509 to
       1, every dump label and dump matched against the model.
   * - ``top_loop_queue``
     - The 72 channels of the sky run a loop program (``dv/tests/cases/top_loop_queue.s``)
       that sends six commands back to back for every dump, a READ, an undefined opcode
       and four READs, each with its sequence number. It stops at the first refusal,
       so the loop part of each band's queue fills, and its status record gives the first
       sequence number of the burst and the first one not sent. Each record must match
       its dump and continue its channel's sequence, so that a refused command is the
       first one of the channel's next dump. The commands the schedulers take, seen at
       the loop's command port, must be exactly those the records account for, in order.
       ``LOOP_REFUSALS`` must equal the bursts cut short, ``CMD_STATUS`` must count every
       command taken, ``CMD_REJECTS`` and ``LOOP_RESULT_ERRORS`` the undefined ones, every
       band must see a refusal, and every dump must match the model. With seed 81 all 61
       bursts were cut after their second command, so the two loop entries were full in
       every burst, and ``cover_loop_command_waits`` was hit 213 times.
   * - ``top_loop_late_nco``
     - The loop program tracks one C/A, one CM and one Q5 channel. A parked L1 channel
       is slewed by 8,388,607 chips meanwhile, and the L1 loop commands must still be
       taken within 64 cycles, because the slew engine leaves the band's command processor
       free. A long SLEW therefore cannot hold a loop update in its output slot past its
       block, so the test stops the processor three times for 36 blocks and the dumps
       wait in the mailbox instead. The host writes an NCO update due 4,000 blocks
       ahead in the first stop, which the loop's next update replaces. The commands taken
       at the loop's command ports are replayed into the model before the pass over the
       block in which they were taken, which must lie at least 600 cycles from a pass
       start, and each must match the model's word. Every dump, its late and replaced
       flags and every status record must match the model, at least one dump must report
       a late update and one a replaced update, and ``LOOP_REFUSALS`` must equal the
       model's count. With seed 31, 6 of 18 updates were taken 21 and 26 blocks after
       their block, and 6 dumps reported late, one of them also replaced. Run with
       ``+stops=0``, the test fails.

CI runs these tests except ``top_dump_drops``, ``top_irq_status``, ``top_corr_active``
and ``top_full_sky_host``, which run in ``make top-extended`` (see *CI list*). There
``top_full_sky_host`` runs 4 ms of traffic after the channels start, with dump periods of
1 to 4 ms (1 to 5 ms on L2C).

The testbench build takes 4 to 7 minutes on 8 cores and is shared by the top-level
tests. Simulation runs at 20 to 50 us of chip time a second, depending on load. Wall
times measured with the eight top-level tests running at once on 8 cores:

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Chip time
     - Wall time
   * - ``env_selftest``
     - 1
     - 6 us
     - 2 s
   * - ``top_host_regs``
     - 1
     - 15 us
     - 1 s
   * - ``top_host_commit``
     - 2
     - 3 ms
     - 91 s
   * - ``top_host_rings``
     - 3
     - 7 ms
     - 158 s
   * - ``top_reset_core``
     - 4
     - 4 ms
     - 116 s
   * - ``top_reset_sample``
     - 5
     - 3 ms
     - 104 s
   * - ``top_band_align``
     - 6
     - 3 ms
     - 94 s
   * - ``top_commands``
     - 7
     - 4 ms
     - 125 s
   * - ``top_full_sky_host``
     - 8
     - 4.3 ms
     - 138 s

Not covered
~~~~~~~~~~~

- At the top level the gap counts of the dumps fix the flush slot of a sample-domain
  reset only to within one slot, because a tracking sample pairs two inputs. With DC
  removal on, as in ``top_reset_sample_entry``, the dump comparison also catches a flush
  one slot off. ``top_reset_sample_phase`` checks that ``FE_GAPS`` stays 0. The exact
  flush cycle of the specification is checked in ``fe_seed1``, and a bound assertion of
  ``ml_fe_input`` fails any read-side register that changes between ``clk_core`` edges.
- Only one band is blanked in ``top_fe_blank`` and ``top_uc5_pulses``, one band is
  notched in ``top_uc5_tone``, and the histograms are checked at unit level only.
- The loop program runs at the top level for 12 ms in ``top_loop_track`` and 6 ms in the
  use case 5 tests, one channel a band, so pull-in from large errors is left to the long
  run ``top_loop_track_long`` (``make loop-top-long``), which has not been run.
- The handovers run through pull-in only in ``make uc4-long``, one seed a band.
- The channels' initial code phases are random, so they do not line up with their
  satellites and no correlation peak is checked. The dumps are checked bit for bit only.
- Gaps and slips after the start (``FE_GAPS``, ``FE_SLIPS``, interrupt 17) and block
  overruns cannot occur with the exact clock ratio and the pass budget, so the top tests
  only check that they stay at zero.

Test plan
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Area
     - Cover point
     - Where
   * - Front end
     - first sample at edge e + 2, FE_START, no gap or slip at 13:1, DC on and off, gain
       commit at a block boundary
     - all top tests, ``top_reset_sample``
   * - Front end
     - gap and slip counting when the clock ratio breaks
     - not covered at the top (the ratio is exact by construction)
   * - Scheduler
     - activation by modular start compare, start block passed during a slew, park and
       disable inside and outside the slot, queue full with back-pressure on writes
     - ``top_commands``, ``top_full_sky_host``
   * - Scheduler
     - block overrun
     - unit level only, the budget makes it unreachable at the top
   * - Engine
     - every profile, point and gated correlators, offsets to plus and minus 512, dither
       0 to 8, Doppler through zero, epochs on any sample of a block
     - ``top_full_sky_host``
   * - Commands
     - every opcode and status, BUSY, disable pending, late and replaced NCO
     - ``top_commands``
   * - Host
     - register map, strobes, SLVERR, W1C, interrupts, commit
     - ``top_host_regs``, ``top_host_commit``
   * - Rings
     - full, wrap, watermark, error response and restart, back-pressure, intake drops
     - ``top_host_rings``
   * - Resets
     - core reset under traffic, sample reset under traffic, access right after release
     - ``top_reset_core``, ``top_reset_sample``
   * - Resets
     - sample reset falling and rising at phases of neither clock, next to
       ``clk_sample`` and ``clk_core`` edges, restart count, no counted gap or interrupt
     - ``top_reset_sample_phase``
   * - Resets
     - sample reset falling after the core edge two before the decision of FIFO entry 0
       and before a ``clk_sample`` edge 1 ps to two core periods ahead of that decision,
       which is the first or second core edge after the fall, DC removal on with shift 0
       to 2, 40 such resets and 8 at other entries, every one of which must hit
     - ``fe_reset_entry``
   * - Resets
     - sample reset aimed at FIFO entry 0, input decided on the first or second core edge
       after the fall, DC removal on
     - ``top_reset_sample_entry``
   * - Loop processor
     - stale generation dropped, mailbox emptied by disable, cycle limit abort, halt and
       restart, refusals retried at the next dump, 72 dumps in one block
     - ``loop_*`` and ``loop_smoke_*`` (see *Loop program*), ``top_full_sky``,
       ``top_loop_monitor`` and
       ``top_loop_queue`` (command refusals against the real
       queues)
   * - Symbol path
     - soft values placed by epoch, a missing epoch gives one erased symbol and no shift
       of later bits, Viterbi against the model, bit sync, detection
     - ``sym_*``
   * - Acquisition
     - snapshot, Doppler bins, peak search against the model, ring records of type 6,
       every rejection, a reset in mid-job
     - ``acq_*``, ``fft_*``, ``top_acq_job``, ``top_full_sky``
   * - Time base
     - latch of 72 channels at one sample, on a block's last sample and at position 0,
       PPS edges, event timestamps
     - ``time_*``, ``engine_latch*``, ``top_full_sky``, ``top_time_latch`` in
       ``make top-extended``
   * - Front end
     - blanking, notch, histograms, CIC, commit of the unit page
     - ``fe_*``, ``top_full_sky`` (commit), ``top_fe_blank`` in ``make top-extended``
   * - Front end
     - notch section enabled in the commit that sets its start, new start for a section
       that stays enabled, disable and re-enable with a new start
     - ``fe_notch_enable_start``, ``top_fe_notch_start``
   * - Multipath
     - gated against wide code error with the code loop closed
     - ``mp_*`` (see *Multipath bench*)

Coverage
~~~~~~~~

Coverage is measured by the CI test run itself. ``make ci`` builds every unit testbench
once with Verilator line and user coverage, runs the CI list, and then merges the data
files of the unit tests not marked known with ``verilator_coverage`` (see *Coverage* in
the build note). The top-level testbench is built without coverage, because over the CI
list its tests reach only two points that the unit tests miss (an ``else if`` arm of
``ml_sched_slew`` reached by ``top_cl_phase`` and an implied ``else`` of
``ml_sched_chan`` reached by ``top_host_regs``), and coverage makes them run about 1.5
times as long. ``make coverage`` does the same without the checks and mutants. Only the
files under ``rtl/`` are measured. The testbench, models and checkers are built with
coverage off, but their cover properties still count. Hierarchy names differ between
testbenches and each parameter set is a module of its own, so every point is renamed to
its plain module before the merge and a line counts once whatever bench reached it.

The target is 90 % of the line points and 90 % of the branch points of the RTL, each
counted over the whole design and over the CI list alone, and every cover point below
hit at least once. CI fails if either total is lower, if a cover point was never hit, if
a test leaves no data file or if an exclusion row is malformed, has no reason or no
longer matches its line. It prints both figures per unit directory and a summary line,
and keeps the points that no test reached and the hit count of every cover point in
``build/tests/coverage``.

We merged the data files of the ``make ci`` run described in *CI list* for the unit tests
of the present list that are not marked known, with ``scripts/coverage.sh`` and without
the points of the twiddle table, which the present build leaves out. They give
1,464 of 1,466 line points (99.9 %), 1,891 of 1,910 branch points (99.0 %) and all 55
cover points. With the top-level tests of the list added, as in that run, the figures
are 1,465 and 1,892 points, the same as for the whole list before the cut.

Verilator counts an arm of an ``if`` or ``case`` as a line point when the arm holds
statements, and as a branch point when it is an implied empty ``else`` or one side of a
conditional operator. We report both as the tool counts them.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one row per line or range: the
file, the line or first-last, a piece of the text of the first line and the reason. The
text catches a row left behind by an RTL edit that moved its lines. A point is excluded
only if it cannot be reached by design, is debug-only or is a reset value, never to
reach the figure. The rows are applied to the data before the merge, so
``scripts/coverage.sh build/tests`` with the test names reports a finished run again
after the table changes.

Every cover property labelled ``cover_*`` in ``dv/sva`` is a cover point of the plan.

.. list-table::
   :header-rows: 1

   * - Area
     - Cover point
     - Condition
   * - Front end
     - ``cover_fe_gap_marked``, ``cover_fe_blank_marked``
     - a gap or blank code leaves on ``track_sample``
   * - Front end
     - ``cover_fe_acq_sample``
     - the CIC output delivers an acquisition sample
   * - Front end
     - ``cover_fe_reg_error``
     - a unit register access is answered with an error
   * - Front end
     - ``cover_fe_stream_start``
     - the stream starts (``FE_START``)
   * - Front end
     - ``cover_fe_slip``, ``cover_fe_gap_while_running``
     - a slip or a gap after the start, when the clock ratio breaks
   * - Scheduler
     - ``cover_sched_host_backpressure``
     - a host command waits on a full queue
   * - Scheduler
     - ``cover_sched_both_offered``
     - host and loop commands are offered in one cycle and the loop command is taken
   * - Scheduler
     - ``cover_sched_hold``
     - a pass is held, the path of a block overrun
   * - Scheduler
     - ``cover_sched_hold_waiting``
     - a command waits in the queue while the generations are cleared after reset
   * - Scheduler
     - ``cover_sched_slew_store``
     - the slew engine writes a context back
   * - Scheduler
     - ``cover_sched_buffer_both_full``
     - both halves of the sample buffer are held
   * - Engine
     - ``cover_corr_activate``, ``cover_corr_promote``
     - a slot activates its channel, an NCO update is promoted
   * - Engine
     - ``cover_corr_epoch_first_sample``, ``cover_corr_epoch_last_sample``
     - a dump epoch falls on sample 0 or sample 511 of a block
   * - Engine
     - ``cover_corr_second_holder``
     - a dump is captured in the second holding register
   * - Slew engine
     - ``cover_slew_init``, ``cover_slew_cl_init``
     - INIT, and INIT of a CL phase state
   * - Slew engine
     - ``cover_slew_zero``, ``cover_slew_long``
     - a SLEW of 0 chips and one of more than 200,000 chips
   * - Host
     - ``cover_host_write_slverr``, ``cover_host_read_slverr``
     - SLVERR on a write and on a read
   * - Host
     - ``cover_host_memory_backpressure``
     - write data waits on ``m_axi_wready``
   * - Host
     - ``cover_host_irq_rise``
     - ``irq`` rises
   * - Rings
     - ``cover_host_ring_halted``, ``cover_host_ring_wrap``
     - a ring halts on an error response, the write index of an enabled ring wraps
   * - Loop processor
     - ``cover_hold``, ``cover_three_beats``, ``cover_queue_write_pop``
     - pipeline hold, dumps of three bands in one cycle, a queue write with a pop
   * - Loop processor
     - ``cover_loop_generation_clear``, ``cover_loop_mailbox_all_full``
     - a disable clears a generation, all 72 mailboxes are full
   * - Loop processor
     - ``cover_loop_command_waits``
     - a routine runs while the loop part of its band's command queue is full (a loop
       command never waits, it is refused)
   * - Loop processor
     - ``cover_loop_acq_job``, ``cover_loop_record``
     - a job is handed to acquisition, a loop record is written
   * - Symbol path
     - ``cover_sym_soft_backpressure``, ``cover_sym_stale``
     - a soft value waits, a stale generation is dropped
   * - Symbol path
     - ``cover_sym_generation_clear``, ``cover_sym_record``, ``cover_sym_viterbi_done``
     - a generation is cleared, a record is written, a Viterbi job ends
   * - Acquisition
     - ``cover_acq_job_taken``, ``cover_acq_job_waits``
     - a job is taken, a job waits on a full slot
   * - Acquisition
     - ``cover_acq_aided_sum``
     - an aided search reaches its sum states
   * - Acquisition
     - ``cover_acq_record_ok``, ``cover_acq_record_rejected``
     - a record with status OK and one with a rejection
   * - Transform
     - ``cover_fft_load_with_read``, ``cover_fft_start_with_load``, ``cover_fft_done``
     - a load beside a read, the last load in the start cycle, a transform ends
   * - Time base
     - ``cover_time_latch_all_channels``
     - all 72 channels are captured in one latch
   * - Time base
     - ``cover_time_record``, ``cover_time_event_sent``, ``cover_time_pps_rise``
     - a measurement record, an event record, a PPS edge

The figures below come from a run made before coverage moved into CI, on all 125 unit
tests of the list as it then stood that are not marked known and on 13 top-level tests
(``top_host_regs``, ``top_host_commit``, ``top_host_rings``, ``top_irq_status``,
``top_dump_drops``, ``top_reset_core``, ``top_reset_sample``, ``top_commands``,
``top_full_sky``, ``top_time_latch``, ``top_fe_blank``, ``top_corr_active``,
``top_cl_phase``). Every test passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - acq
     - 192/192
     - 318/322
   * - cgen
     - 73/74
     - 150/150
   * - corr
     - 81/81
     - 106/106
   * - fe
     - 424/424
     - 183/184
   * - fft
     - 54/54
     - 1078/1078
   * - host
     - 169/169
     - 207/210
   * - lib
     - 5/5
     - 12/12
   * - loop
     - 183/183
     - 363/372
   * - sched
     - 119/119
     - 198/198
   * - sym
     - 101/101
     - 236/238
   * - time
     - 74/74
     - 91/92
   * - Total
     - 1475/1476 (99.9 %)
     - 2942/2962 (99.3 %)

``ml_loop_core.v`` and ``ml_loop_mailbox.v`` changed while the run was building, so the
loop figures merge two revisions of them: the top-level and loop benches were built from
one and the loop smoke bench from the other. The loop figures are therefore approximate
until the run is repeated on a fixed tree.

The generated tables count one point per entry (1,026 branch points in the twiddle
table, 257 line points in the notch table, all reached). Without them the totals are
99.9 % of lines and 99.0 % of branches.

The 21 points that no test reaches fall into four groups:

- Saturation at the top of a counter or sum, which needs up to 2^32 events or a
  full-scale input (11 points): the done and reject counts of ``ml_acq_regs``, the
  restart, gap and slip counts of ``ml_fe_input``, ``DUMP_DROPS``, the unit stale count
  and ``R_DROPS`` in the host, the loop cycle count (two points), the counters of
  ``ml_loop_regs``, the pilot power sum of ``ml_sym_job`` and ``TIME_CYCLE``.
- Zero values at the largest shift in ``ml_acq_power`` and ``ml_acq_sum``, and a
  program size above 4,095 written to the loop register page (3 points).
- Waits that never occur (6 points): a mode or flag access of the loop dispatcher that
  has to wait for its grant (three points), a symbol configuration access that has to
  wait for the array, and a generation override in the cycle of a serve in
  ``ml_loop_mailbox``, which counts once per revision (see below).
- The short-cycle restart of code register 2 in ``ml_cgen_step`` (1 point).

Of the cover points, ``cover_loop_command_waits`` was never hit in that run. As first
written it asked for a loop command offered while ``loop_cmd_ready`` was low, which the
checker's own ``command_ready`` assertion forbids, because the processor offers a command
only to a ready queue and otherwise refuses it. It now asks for a routine running while
the loop part of its band's queue is full, and ``top_loop_queue`` fills that part on
every band. Three cover points were corrected
after that run and checked on ``sched_random1``, ``sched_random2``, ``host_seed1``,
``host_seed2``, ``engine_random1`` and ``engine_directed`` (``cover_sched_both_offered``
1,935 hits, ``cover_host_ring_wrap`` 14, ``cover_corr_second_holder`` 126). All other
cover points were hit in the main run.

Scheduler unit tests
--------------------

The scheduler testbench (``dv/unit/sched_model``, top ``ml_sched_model_tb``) holds one
``ml_sched`` of band 1 and plays every unit around it against ``ml_band_model``. One clocked
loop samples all outputs at each edge and then drives the next cycle, so the order of the
checks never depends on the simulator.

- The sample source drives ``track_valid`` every 26 cycles with random levels and a few
  gap and blank codes, and keeps every sample it wrote.
- The engine stub checks each slot against the model: the slot fields and that they stay
  held, words 0 to 9 in order with the model's context, samples 0 to 511 of the pass block
  in order, ``eng_sample_last``, and store requests 3 to 9 only after ``eng_drained``. It
  pulses ``eng_promoted`` in the cycle after word 2, as ``ml_corr`` does, and raises
  ``eng_drained`` six cycles after the last sample (``+drain=N`` changes this). Its store
  data is the model engine run on the loaded words, and random words at other times.
- The slew stub checks the ten loaded words and the start fields, holds ``slew_busy``
  for a random time (at least N/8 cycles for SLEW), returns the model's INIT or SLEW
  result and then updates the model.
- Host and loop commands go through one expected queue, the loop first when both are
  taken in the same cycle. Every result is compared with the model, and so are
  ``CMD_STATUS``, the reject, stale and overrun counters, their pulses and the
  ``CH_STATUS`` of a random channel every cycle.
- Passes are followed from ``sched_pass_start``. The bench expects active channels in
  ascending order over the oldest complete block, and predicts a drop when the first
  sample of a block arrives while its half is held.

The execution cycle of a command cannot be seen at the ports. Commands are therefore
presented only while a slot streams samples 16 to 350, or between passes more than 150
cycles before a block ends, and an INIT completes only while no command is in flight. A
``CH_STATUS`` or counter comparison is skipped within 12 cycles of an event of its
channel. Words 3 to 9 of a channel are compared only after its first INIT, because the
SRAM powers up with random contents. Every test prepares all 24 channels first.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Checks
   * - ``sched_random1``, ``sched_random2``
     - 1, 2
     - 4,000 random host and loop commands over 24 channels and the undefined channels,
       with illegal lanes, values, states and opcodes, stale generations, overlapping INIT
       and SLEW, and NCO updates that promote, come late or replace. Then a burst that
       fills the host part while loop commands still enter, 20 same-cycle pairs on one
       lane read back afterwards, a park and a disable inside a slot, and a READ of every
       lane of every channel. The test fails if any status or event was not seen.
   * - ``sched_park_slew``
     - 3
     - PARK in the middle of a slot shows parking in ``CH_STATUS`` and parks after the
       store, whose words read back. DISABLE in a slot shows disable pending and ends
       disabled. A 250,000-chip SLEW runs across a block boundary, and START with the
       block already passed activates at the next pass.
   * - ``sched_hold``
     - 4
     - ``sched_hold`` stops a pass over block b after two of six slots until block b+2
       has begun. The last three slots still stream block b unchanged, block b+2 is
       dropped, counted and pulsed once, b+1 and b+3 are processed, and each of the six
       channels sees ``eng_overrun`` in its next slot.
   * - ``sched_full_load``
     - 5
     - 24 active channels with NCO updates and READs for four full passes. Every slot and
       pass in every test is checked against 40 cycles of overhead and 13,248 cycles.

``sched_l1c1`` runs the same bench on band 0 with profiles 2 and 3 in Weil mode. Every
channel is prepared with its profile written while disabled and its lane 40. On four
parked Weil channels it writes lanes 8 and 40 with w of 0, p of 0 and N + 1, a reserved
bit, and the extremes w = 8,191 and p = N, gated and BOC(1,1)-only correlators on both
arms, and CFG with another profile. NCO updates carry each move value and lane 11 is read
back. OVERLAY is sent to a C/A channel, with bit 1,800 and 20 against the two cuts, with a
nonzero bit 15:11, and twice in a row, followed by CL_PHASE. Three tracking channels then
receive an entry that ends installed, late and discarded, and 1,500 random commands mix
OVERLAY and moves into the usual set. At the end every Weil channel is disabled and one
is enabled again. The engine stub also checks that a Weil channel's slot loads its lane
40 once before the samples, and the CL entry's state 1 field. In every test
``sched_weil_busy`` is compared with the model's table lock wherever the counters are,
and the pulses of ``sched_entry_late_event`` are counted against the model's late
entries.

With the bench's drain of six cycles the slot overhead is 36 cycles and a full pass
takes 13,152 cycles (``make test TESTS=sched_full_load``). The Weil prime moved the first
sample to slot cycle 22, so the overhead is now 30 cycles plus the drain. The engine's
drain of seven cycles gives 37, and a drain of 10 cycles reaches exactly 40 cycles a slot
and 13,248 a pass (``sched_l1c2``). A drain of 20 cycles no longer fits, so the
scheduler's own testbench runs ``sched_drain10`` in its place.

The two random runs are listed as known failures. ``ml_sched`` answers UNSUPPORTED for
the undefined opcodes 10 to 15, and the model answers BAD_VALUE
(``dv/tests/cases/sched_unknown_opcode.txt``). With that one difference removed, seeds 1
to 16 pass.

Not covered by these tests:

- A command whose execution meets a slot boundary, a promotion or a pass start, because
  the bench keeps commands away from those cycles.
- An NCO to a channel while its INIT is queued or running. The specification does not
  say whether INIT takes the rates before or after such an update.
- Reset during traffic and a change of ``profile_bus`` while channels run.

Acquisition and transform
-------------------------

``ml_fft`` and ``ml_acq`` are checked against two class models written from their
interface sections alone. Both models are bit exact, so every transform output, every
exponent and every acquisition record is compared in full, and no tolerance is used
anywhere in the comparison.

Models
~~~~~~

``ml_fft_model`` (``dv/model/ml_fft_model.svh``) runs the six radix-4 passes with the
pass shifts, the rounding constant on a(0), the 14-bit twiddles and the digit-reversed
output order. The caller gives the pass-0 peak, because the design takes it over every
accepted load and not over the buffer contents. The model also holds a double-precision
radix-2 transform, and the transform bench compares the two on full-scale random data and
tones (error energy below 10^-6 of the signal energy after scaling by 2^E). This shows
that the exact model computes the transform it is meant to.

``ml_acq_model`` (``dv/model/ml_acq_model.svh``) works on one job at a time. It holds
the job checks in their specified order, the rejected record, the replica from the
profile and the job's initial states (through ``ml_cgen_model``, with the secondary
codes removed), the code spectrum with its shift and clamp, the wipe-off table, the
product, the exponent alignment, the saturating accumulation, the top-four peak scan and
the noise mean. It returns the 512-bit record. For an aided L5 job of N milliseconds the
caller gives the stream from the first sample of millisecond 0, and the model places
millisecond n at its specified offset (61,380 n samples plus the rounded drift), runs the
frequency-domain sums and the inverse of every millisecond and adds their powers. The
model also states the start rule (the position of a waiting sample, in tracking samples
for aided CM, and whether it starts the snapshot, ends the job as LATE or waits), with
which the top-level aided tests check their own start placement. Acquisition samples are levels in the
tracking format (-7 to 7), and a sample with I code -8 counts as zero whatever its Q
code.

Transform testbench
~~~~~~~~~~~~~~~~~~~

``ml_fft_tb`` (``dv/unit/fft``) loads each input in a random word order while it reads
the previous result in the same cycles, then starts the transform. The last load may
share the ``fft_start`` cycle. Every word read is compared with the model
``FFT_READ_LATENCY`` cycles after the request. Every cycle we check ``fft_busy`` and
``fft_done`` against the start (done exactly ``FFT_CYCLES`` after it), and the exponent
from done until the next start. The bound checker ``ml_fft_checker`` is included.

The inputs cover random data of 1 to 16 bits, impulses (-32,768 on both parts, 32,767,
random), tones on and between bins at full and random amplitude, constants, extreme
values, zeros, and a large point loaded and then overwritten, which must still set the
pass-0 shift. Both directions are used. The directed test also resets the unit in the
middle of a transform and runs the inverse of a forward result.

Acquisition testbench
~~~~~~~~~~~~~~~~~~~~~

``ml_acq_tb`` (``dv/unit/acq``) holds ``ml_acq`` with its ``ml_fft`` and both bound
checkers. The streams are driven from arrays filled before the run, and no class code
runs per cycle. Tracking sample m is presented every 26 cycles and acquisition sample k
five cycles after tracking sample 10k+9, which is one every 260 cycles, with the same
index in every band. The index of stream sample 0 is set with ``+index_base``.

``ml_acq_signal`` makes one satellite per band: its own composite chip generator (kept
apart from the model), the test polynomials and satellite states of ``ml_test_profiles``,
code Doppler, Doppler, 50 bps data, complex Gaussian noise of 3 levels per part and the
amplitude for the given C/N0 at 2.046 Msps. Samples are rounded to levels and limited
to -7 to 7, so noise never forms the marked code. The other bands carry other
satellites, which exposes a job that reads the wrong band.

A monitor samples every port at the rising edge and checks the following.

- Every register request is answered exactly one cycle later, and a write returns 0.
- ``loop_job_ready`` equals "slot empty and no POST acted on in this cycle" in every
  cycle. The slot fills in the cycle after a loop transfer or an accepted POST and
  empties in the cycle after beat 3.
- A POST is refused exactly when the slot is occupied in the cycle it is acted on.
- Beats come in order on four consecutive cycles. ``acq_irq_event`` and
  ``acq_loop_valid`` pulse only in beat 0, with the interrupt bit chosen by the status,
  and ``acq_loop_data`` equals record bits 159:0 for loop jobs only.

Each job is recorded with its words and the next stream sample when it enters the slot.
At its record the scoreboard decides LATE from the start field, finds snapshot sample 0
(for jobs with now set, the reported start must be the next sample or the one after),
runs the model on those samples and compares all 512 bits. A CANCEL acted on before the
last snapshot sample was presented must end the job with CANCELLED, and the tests keep
every CANCEL well away from that sample and from the check of the job. The search time
is counted from the cycle of the last snapshot sample to beat 0.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``fft_random1``, ``fft_random2``
     - 60 transforms of random kind and direction, with and without idle cycles
   * - ``fft_directed``
     - every input kind in both directions, reset in mid-transform, inverse of a forward
       result
   * - ``fft_busy_traffic``
     - loads and reads while busy, in the done cycle included, which must be ignored
   * - ``acq_jobs``
     - register page (reset values, job register masks, read-only registers, every
       undefined address), every rejection status and the order of the checks, LATE,
       a start ahead with negative spacing and a code phase, CANCEL while waiting,
       capturing, searching and with an empty slot, POST refused while busy
       with the staged registers rewritten, a loop job held off, POST and loop transfer
       in the same cycle and one cycle apart, ``acq_record_ready`` low, saturation,
       ``DONE``, ``REJECTS`` and ``STATUS``
   * - ``acq_random1``, ``acq_random2``
     - eight short jobs each over the C/A, L2C and L2 detect profiles and both arms, with
       random bins, spacing, code phase, start, band and source, marked samples, and in
       the second test a stream index that wraps at 2^24 and 2^32 inside a snapshot
   * - ``acq_reset``
     - reset while capturing and while searching, no record afterwards, registers and
       counters cleared, then a clean job
   * - ``acq_reject_arm``
     - the pilot arm of the C/A profile, whose slot mask is 0, rejected with
       BAD_PROFILE
   * - ``acq_trial_1`` to ``3``
     - use case trials with seeds 1 to 3 that must find the signal and finish the
       search within 12 ms
   * - ``acq_aided_cm``, ``acq_aided_cm_far``
     - aided CM jobs over 20 segments of the L2C stream, with data on and off and a code
       phase up to 16,383, the peak within a quarter chip and in the right bin, the
       search within 3 ms
   * - ``acq_aided_l5``, ``acq_aided_l5_wrap``
     - aided L5 jobs on the tracking stream on I5 and Q5, with a start index and with
       now set, and a start that wraps at 2^24, the peak within a quarter chip, the
       search within 2 ms
   * - ``acq_aided_rejects``
     - 22 malformed aided jobs (band, bins, coherent and noncoherent lengths, profile,
       the order of the checks), LATE on a past tracking index and CANCEL while
       capturing
   * - ``acq_aided_saturation``
     - a silent first window, so that the frequency-domain sums clamp and the saturated
       flag is set
   * - ``acq_aided_reset_cm``, ``acq_aided_reset_l5``
     - a core reset at three points of an aided job's own timeline (a snapshot sample,
       10 to 90 % of the segment loop, a beat of the record) with a loop job waiting:
       nothing leaves the unit in reset, the registers read as reset, no record of the
       old job appears, and the next job on another satellite is bit exact against the
       model
   * - ``acq_aided_low_cm``, ``acq_aided_low_l5``
     - aided searches at 33 dB-Hz (CM) and 48 dB-Hz (L5), the weakest whole dB-Hz at
       which the model itself finds the peak in at least 95 % of 800 trials, the peak
       within half a chip and one bin
   * - ``acq_reset_ready``
     - ``loop_job_ready`` low in every reset cycle while a loop job is offered

Acquisition trials
~~~~~~~~~~~~~~~~~~

A trial is one C/A job on L1 over 41 bins of 249.8 Hz from -4,995 Hz, one coherent
millisecond and 10 noncoherent sums, with the start four samples ahead. The satellite
(PRN 1 to 32), the code phase (uniform over the period) and the Doppler (uniform within
plus or minus 4,990 Hz) come from the seed, as does the source (host for even seeds,
loop for odd ones). The signal is at 38 dB-Hz. The trial is a hit when peak 0 lies
within half a chip of the true code phase at the middle segment and its bin within
250 Hz of the Doppler. Each trial prints a ``TRIAL`` line with the hit, the errors and
the search time, and its record is compared with the model like any other.

The 200 trials are ``dv/tests/acq_trials.list``, one seed a run, and are started with::

    BUILD_ROOT=build/acq_trials JOBS=8 scripts/acq_trials.sh

The script runs the list through ``scripts/run_tests.sh`` and then counts the hits and
lists every miss from the logs (``--summary`` only counts). A run without a ``TRIAL``
line counts as a miss. It fails when fewer than 95 % of the 200 trials hit. A trial
simulates about 11.8 million cycles and takes 45 to 50 s of CPU, so the 200 trials
need about 2.6 CPU hours. CI runs seeds 1 to 3 only.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - Cycles per transform, ``fft_start`` to ``fft_done``
     - at most 6,400
     - 6,204 in every transform
     - ``fft_random1``
   * - C/A search of 41 bins and 10 ms, last snapshot sample to beat 0 of the record
     - within 12 ms
     - 11.18 ms (5,946,862 cycles) in every trial
     - ``acq_trial_1``
   * - C/A at 38 dB-Hz found within half a chip and 250 Hz
     - at least 95 % of 200 trials
     - 199 of 200, the miss is seed 123 (lag error 0.500 chip)
     - ``make acq-trials``
   * - Aided CM at 33 dB-Hz and aided L5 at 48 dB-Hz, found within half a chip and one
       bin
     - none in the requirements
     - CM 49 of 50 (the miss is seed 29, the true cell second), L5 50 of 50
     - ``make acq-aided-trials``
   * - Aided L5 of 10 ms at 40 dB-Hz, found within half a chip and one bin
     - at least 95 %
     - 16 of 16 (seeds 1 to 16 of the 50 lines, the rest not yet run)
     - ``make acq-aided-trials``
   * - Aided L5 of 10 ms, first sample of millisecond 0 to beat 0 of the record
     - within 35 ms
     - 29.25 ms in each of those 16 trials, the search of the last millisecond
       610,198 to 610,420 cycles (1.15 ms)
     - ``make acq-aided-trials``
   * - Records bit exact against the model
     - every record
     - every record of every test and trial
     - all

The capture of the 22,510 snapshot samples takes another 11.0 ms before the search, and
a C/A job lasts about 22.2 ms from its POST. The other acquisition tests take 30 to 60 s
of CPU each and the transform tests a few seconds.

The records of aided L5 jobs of several milliseconds (``acq_aided_l5_ms``,
``acq_aided_ms_end1`` and ``2``, the 10 ms trials) are compared with the model like any
other, from the snapshots of every millisecond at the starts the scoreboard computes.

``acq_reset_ready`` holds the rule that no port accepts a transfer while the logic behind
it is in reset. ``loop_job_ready`` is held low through reset and its first cycle after.

Not covered:

- A profile commit while a job is in the slot, which software must not do.
- Saturation of ``DONE`` and ``REJECTS``.

Other unit testbenches
----------------------

The loop processor's testbench, its correlation-domain model, the use case 2 results
and the handover tests are described in the note *Loop program*, and the multipath
bench of use case 3 in *Multipath bench*. The symbol path and the time base each have a
testbench against a bit-exact model written by the unit's designer, and a second
testbench against a model written from the specification alone by someone who had not
read the RTL (``sym_ref_*`` and ``time_ref_*``), described in the notes *Symbol path* and
*Time unit*.

The symbol path also has an independent model (``dv/model/ml_sym_ref.svh``) and bench
(``dv/unit/sym_ref``), written from the specification and the unit's ports alone. The
bench drives random and directed streams (C/A with bit transitions at random offsets,
coded L2C and L5 messages with errors and erasures, lost values, stale generations,
register writes while values flow and record back-pressure) and compares every record
and register read with the model. The random test draws ``MESSAGE_LEVEL`` from 0 to 6
with every SYM_DETECT write, and the coded test runs at the reset level of 4.

In ``sym_ref_level`` the bench also checks the growth G, the magnitude A and the passed
bit of each channel's first window against values worked out from the stream, and the
final message result read from the design, so these checks do not rest on the model:

- SYM_DETECT reads 0x0044_4020 after reset, and every level from 0 to 15 reads back,
  with bits 19 and 31:24 read as 0,
- at level 4 with 24-step windows, a stream of magnitude 1 (A = 48) fails and ends
  uncoded although G is 0, and one of magnitude 2 (A = 96, exactly the limit) passes,
  on CM and on L5,
- a CM stream of magnitude 2 with one symbol of magnitude 1 in every 48 (A = 95)
  fails,
- when level 0 is written, the channels that failed on the level come back to coded,
  and a stream of magnitude 0 stays uncoded on the growth condition,
- at level 14 magnitude 7 (A = 336) passes and A = 335 fails, and at level 15 every
  window fails,
- with ``MESSAGE_STEPS`` 0 the limit is taken as ``MESSAGE_LEVEL`` x 256 (A = 512
  passes and A = 511 fails at level 2).

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``sym_ref_random1``, ``sym_ref_random2``
     - random configurations, epochs, generation events and back-pressure
   * - ``sym_ref_coded``
     - coded and uncoded messages, each ending with the right decision
   * - ``sym_ref_bit_sync``
     - C/A channels without jumps reach bit sync
   * - ``sym_ref_detect``, ``sym_ref_detect_overflow``
     - C/A against L2C on L2, and detection sums that reach their 24-bit limit
   * - ``sym_ref_level``
     - ``MESSAGE_LEVEL`` on clean coded CM and L5 streams of constant magnitude, whose
       windows have no growth, so that only the level decides

Input FIFO proof
----------------

``make formal`` proves with SymbiYosys that a sample-domain reset never changes a FIFO
entry that the reader can still take. The proof reads ``ml_fe_input`` with its FIFO and
both synchronizers, and a core reset synchronizer in front of ``rst_n``. It runs with
``multiclock on``, so both clocks, ``rst_sample_n``, ``rst_core_n`` and the RF codes are
free in every solver step, and each asynchronous reset acts in the step in which it
falls. It starts in core reset. By k-induction of depth 4 it proves:

- no entry changes while the write-side reset is low,
- from the fall of the write-side reset until the next entry write, every entry keeps
  its value, and every entry read at a ``clk_core`` edge is the one it held at the fall,
- with at least one ``clk_core`` edge in every ``clk_sample`` period, the same holds from
  the fall until ``fe_flush`` rises, so the writer cannot resume before the flush.

A write at the ``clk_sample`` edge that the fall meets counts as written before the
reset. The last property needs its clock assumption, because a sample clock much faster
than the core clock can end the reset before the flush synchronizer sees it. A cover
run under the same assumption reaches a fall while the reader runs with unread entries,
and a read of entry 0 before the flush after a ``clk_sample`` edge of the reset, within
31 steps. A broken copy in which the entry write follows the write pointer, which the
reset clears at the fall, must fail both proofs. It fails the first at step 1, in the
initial reset, and the last at step 10, where a ``clk_sample`` edge of the reset
overwrites entry 0.

Loop program at the top level
-----------------------------

``top_loop_track`` runs the project's loop program on one C/A, one CM and one Q5
channel of the RF generator at 45 dB-Hz with Doppler and Doppler rate, started a few
hertz and about 0.1 chip off. The model closes the same loop: each model dump runs the
instruction-set model with the assembled program, and its rate updates return to the
band model with the effective block of the dump plus eight. Every dump and every loop
status record must match bit for bit, and in the last 6 of 12 ms the RMS phase error
must stay below 20 degrees, the mean frequency error below 3 Hz and the code error
below 0.15 chip against the generator's truth. ``top_loop_fll_start``
(``make top-extended``) checks that the first FLL dump moves the carrier by less than 0.5 Hz.

The code loop of ``top_loop_track`` is checked at every dump after the first, because a
first-order loop has no pull-in and 12 ms is too short to see the error fall.

- The update the program sends, less the nominal rate and the carrier aiding, must be BL
  times the discriminator (E^2 - L^2) / (E^2 + L^2) of the dump in real arithmetic,
  within two code rate steps. This tests the gain and the aiding without noise.
- A regression of these updates on -4 BL tau must give 0.5 to 1.5. Here tau is the mean
  error over the dump against the code that the RF samples carry. The discriminator noise
  at 45 dB-Hz is about 0.3 a dump, so the standard error of this gain is 0.18 to 0.34 on
  the three channels.

The generator holds each chip for whole RF samples, so the code it sends moves in steps of
one RF sample (a quarter chip on L5) and is off the exact code by up to 1/8 chip, an error
that changes slowly with the code Doppler. On C/A and CM it is 1/80 chip. ``top_loop_track_long``
(``make loop-top-long``) pulls in from 100 Hz and half a chip over 450 ms and has not
been run.

The use case 5 tests close the loop the same way. CI runs all three, ``top_uc5_tone``
(known) over 6 ms and the other two over 4 ms, the shortest span that gives their checks
four status records and three full dumps, and ``make uc5-long`` runs all three over 40 ms.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``top_uc5_tone``
     - a CW tone 30 dB above the signal, notched through the front-end page: notch
       frequency and depth against the tone, at least 20 dB of suppression, lock held,
       phase error within its bound, every dump bit exact
   * - ``top_uc5_pulses``
     - pulses blanked while the loop tracks: blank counts against the specification's
       rule applied to the recorded input, lock held, every dump bit exact
   * - ``top_uc5_xcorr``
     - a weak C/A channel pulled by a signal 21 dB stronger is flagged by the
       cross-correlation detector, and the strong channel is not

Full sky
~~~~~~~~

``top_full_sky`` runs the block as the chip will run it in use case 1. The RF generator
carries 24 satellites a band, one for each channel: C/A on L1, CM-tracked L2C or C/A on
L2 at random, and L5 tracked on Q5. Every satellite has a tracking-arm C/N0 of 40 to 48
dB-Hz, a Doppler of 200 to 3,500 Hz with a rate of up to 30 Hz/s, navigation data
(uncoded on C/A, rate-1/2 coded on L2C and L5) and a random code phase within two
milliseconds of code. The channels start at one block, 1 to 2 Hz and about 0.1 chip off,
with the loop program's correlator layout, a 1 ms dump period and raw logging.

The loop program closes every loop and sends the data-arm prompt of every dump to the
symbol path. The host does only what firmware would do while the block tracks:

- it reads the dump, measurement and acquisition rings,
- it posts an aided L5 job for one of the sky's satellites, with its snapshot 1 ms ahead,
- it arms a measurement latch at a random position in the second millisecond and every
  8 ms after,
- it commits new front-end gains and DC shifts halfway through the run.

The symbol path runs with the generators 171 and 133 (octal), a bit sync threshold of 4,
the NH10 code for L5 and one decoder step a window. C/A channels take mode 1, with the
short flag or with one value a bit at random, CM channels mode 2 and L5 channels mode 3,
with the short flag or with one value a symbol. Because the loop program tracks every
signal at 1 ms, a CM or L5 channel without the short flag takes each 1 ms value as a
symbol. The mode table lists longer dump periods for these modes, but the configuration
is legal and it brings detection records every 2 ms rather than every 40 ms.

The model replays the run as in ``top_loop_track``. Each model dump runs the
instruction-set model, whose rate updates return to the band model at their effective
block and whose soft values go, with the channel's generation, to the symbol-path model
written from the specification (``ml_sym_ref``). The latches are armed in the band
models over their blocks, and the acquisition record is searched again on the front-end
model's samples. The checks are:

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - dumps
     - every dump up to the last compared block bit exact, at least one a millisecond on
       every channel, none late, replaced or overrun
   * - loop status and symbol records
     - in order per channel and bit exact, with at most one or two more from dumps after
       the last compared block
   * - acquisition and measurement records
     - the one acquisition record and every measurement record bit exact
   * - loss
     - ``OVERRUNS``, ``DUMP_DROPS``, ``R_DROPS`` of the three rings, ``FE_GAPS``,
       ``FE_SLIPS``, ``LOOP_MAILBOX_DROPS``, ``LOOP_STALE``, ``LOOP_REFUSALS``,
       ``LOOP_ABORTS``, ``LOOP_RESULT_ERRORS`` and ``CMD_REJECTS`` all 0
   * - rate updates
     - every loop update on the command ports within 8 blocks of the end of its dump's
       block, so it takes effect at its stated block, and at least as many as the model
       sent
   * - symbol counters
     - ``SYM_STALE``, ``SYM_LATE``, ``SYM_RESYNCS`` and ``SYM_IGNORED`` equal to the
       model's, the others at least the model's
   * - loop counters
     - ``LOOP_DISPATCHES`` within 24 of the model's, ``LOOP_MAX_CYCLES`` within the cycle
       limit

The test also reports the worst loop service delay (from the sample edge that presents
the last input slot of a dump's block to the transfer of the dump's rate update on the
command port), the worst ``LOOP_QUEUE`` read by the host every 3,000 cycles, the worst
level of each ring (the records taken in one poll of the reader) and how many channels
show phase lock and signal in their last status record.

CI runs 3 ms of tracking after the start block (``+run_ms=3``, 4 ms of chip time with
the bring-up), the shortest run in which every check has something to compare: every
channel dumps after its loop closed, the acquisition and measurement records arrive and
the first detection records are made. ``make full-sky-long`` runs 40 ms.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``top_full_sky`` (3 ms)
     - ``make full-sky-long`` (40 ms)
   * - records bit exact
     - 238 dumps, 72 loop status, 24 symbol (all detection), 1 acquisition, 24
       measurement
     - 2,920 dumps, 760 loop status, 609 symbol (22 C/A bit, 589 detection), 1
       acquisition, 120 measurement
   * - worst loop service, end of the dump's block to its update
     - 13,507 core cycles (1.01 blocks)
     - 13,650 core cycles (1.03 blocks)
   * - worst ``LOOP_QUEUE``, worst ``LOOP_MAX_CYCLES``
     - 1, 1,004 cycles
     - 2, 1,004 cycles
   * - worst ring level: dump, measurement, acquisition
     - 2, 24, 1 records
     - 4, 24, 1 records
   * - channels showing phase lock and signal in their last status record
     - 51 of 72
     - 72 of 72
   * - CPU time, wall time
     - 131 s, 155 s
     - 1,538 s, 1,794 s

Both runs use seed 8 and pass. They were timed on a shared eight-core machine with a
load of about 35, so the wall times are long. An earlier 40 ms run of the same test at a
load of about 50 took 2,673 s, which comes close to the 3,600 s limit of
``make full-sky-long``. The 8 blocks that an update may take are never
approached: the worst update comes about one block after its dump's block, on channel 23
of L5, the last of its band's pass. The 3 ms run costs less CPU than the host version
(``top_full_sky_host``, 161 s for 4 ms), which runs in ``make top-extended`` for the random dump
periods, offsets and gates that the loop program's fixed layout does not exercise.

Not covered by the full sky:

- The loop's tracking is not checked against the generator's truth here. Lock is
  reported only, and the truth checks are those of ``top_loop_track`` and the loop bench.
- Bit sync of C/A channels with the short flag (threshold 4 needs about eight data
  bits) and decoded bits from the Viterbi decoder (64 steps) take longer than 40 ms, so
  these runs make no such record.
- L5 channels with the short flag never align, because the test profile applies NH10 to
  I5 in the engine and their 1 ms values carry no secondary code.
- The loop's own acquisition jobs are not used: the loss count never asks for one.
- No channel is parked, disabled or restarted while the loop tracks it.

Symbol path at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The symbol-path tests (``dv/tb/ml_tb_sym_tests.svh``) run the loop program as
``top_loop_track`` does, on one C/A, one L2C and one L5 satellite at 45 dB-Hz started
locked, with the soft-value bit set in every MODE word (and the data-on-minus-Q bit on
L5, whose data arm lies a quarter cycle from the tracked pilot). The RF generator
modulates navigation data of its own random bits. C/A carries them uncoded, and CM and
I5 carry the symbols of the rate-1/2 K=7 code (The New L2 Civil Signal, section New
Signal Availability) with the generators 171 and 133 octal. That document gives the rate
and the constraint length but not the generators, so we use the customary pair of the
code it names. The model runs every model dump through the loop's instruction-set model
and hands the soft values it emits to the independent symbol-path model
(``ml_sym_ref``). The tests check:

- every decoded and detection record in the dump ring against the model, bit for bit
  and in order for each channel, and every dump and loop status record as in
  ``top_loop_track``,
- the bits of every decoded record against the bits or symbols the generator sent,
  placed by the record's epoch (epoch e of a channel started in dump period m0 of the
  satellite's code covers period m0 + e),
- the eight counters of the symbol page (ACCEPTED, RECORDS and STEPS within one value a
  channel, because the design runs a few blocks past the model), SYM_STATUS of each
  channel and the two symbol-path bits of IRQ_STATUS.

The symbol path takes one value a dump, and dumps are at least 1 ms apart, so a coded
channel reaches the decoder's 32nd step after 64 values and fills its first decoded
record after 126 at the earliest. At the 33 us of chip time a CPU second measured below,
that is over an hour of CPU, far beyond a CI test. Checking at the symbol path's own input
does not shorten it, because the values come no faster there. We therefore split the
work:

- ``top_sym_short`` tracks for 10 ms with one symbol a value and
  message windows of two steps. It covers the soft-value path from the loop program to
  ``ml_sym``, placement, decoder steps, detection records, the counters, the status and the
  interrupt against the model, but sees no decoded bit.
- ``make sym-top-long`` runs the tests that decode. The generator sends one symbol (or
  C/A bit) a millisecond, so every 1 ms value is one symbol (mode 1 and mode 3 without
  the short flag, mode 2 on 1 ms dumps), and the start block is chosen so that the
  first value falls on the wanted symbol of a pair.

Every test writes ``MESSAGE_LEVEL`` together with the window length, at the reset level
of 4 unless ``+message_level`` gives another. The signal's values average about 850 on
CM and 1,040 on L5 at a shift of 7, so symbol magnitudes are near 7 and a tracked
channel is far above the level.

.. list-table::
   :header-rows: 1

   * - Test
     - Signals and checks
   * - ``top_sym_short``
     - 10 ms, windows of 2 steps, everything above except decoded bits
   * - ``top_sym_fast``
     - 200 ms, windows of 31 steps, pair phase right from the start. Every channel gives
       at least two decoded records, and every bit of every decoded record must equal
       the bit sent
   * - ``top_sym_wrong_pair``
     - 220 ms, windows of 24 steps, CM and I5 starting on the second symbol of a pair.
       Every bit that the design does not count as unconfirmed must be right, and so must
       every bit of a record whose next detection record has its passed bit set. Every
       channel gives at least one decoded record
   * - ``top_sym_switch``
     - 150 ms, windows of 24 steps. After 50 ms, once the first window has passed and
       made CM coded, the L2 satellite switches to C/A with 50 bps data at a millisecond
       start, so the CM channel decodes noise: its windows fail, the message result
       becomes uncoded and the detection event is raised. L5
       carries an uncoded message, which must end uncoded with symbol-sign records equal
       to the symbols sent. A failed window discards the signs collected, so a window
       must hold more than 32 new symbols for a sign record to complete. C/A and L5 give
       at least one decoded record each
   * - ``top_sym_real``
     - 1.4 s at the signals' own rates: C/A at 50 bps on 1 ms dumps with bit sync, CM at
       50 sps on 20 ms dumps (loop parameter set 3, 5 Hz), I5 at 100 sps on 1 ms dumps
       with the data arm's NH10 left in the dumps for secondary alignment

A record that differs from the model only in the unconfirmed count or the passed bit
(*Confirmed bits* in the specification) is reported as such. On the design before it
marked unconfirmed bits, ``top_sym_short`` (seed 81) matched the model in its 27 dumps,
9 loop status records, counters and status words and differed only in the passed bit of
its four message detection records. On the design that marks them it passes in 308 s
(290 s of CPU): 27 dumps, 9 loop status records and 4 message detection records bit
exact, 24 soft values, and the eight counters, three status words and interrupt bits as
the model. With ``MESSAGE_LEVEL`` 4 it passes in 312 s of CPU, with the CM and L5 windows
passed and both channels coded.

``top_sym_lost_value`` checks that a lost soft value costs one
erased epoch and no shift. It runs the frame of ``top_sym_short`` and, 5 ms into the
track, lowers ``LOOP_LIMIT`` to 300 cycles around the dumps that end in one chosen block, then restores
it. The block is chosen from the true code phases so that no other dump ends within four
blocks before or nine blocks after the window, and the instruction-set model runs those
same dumps at the same limit. With seed 81 the three channels start in the same block and
their dumps end together, so all three routines are aborted after their ``nco`` and
before their soft value. The test requires that ``LOOP_ABORTS`` equals the model's aborts,
that ``LOOP_ABORT_CHANNEL`` names one of the aborted channels (dumps of one block reach
the loop in no specified band order), that each aborted channel's soft values skip
exactly one epoch, that ``SYM_ERASED`` equals the model's count and that every dump, loop
status record, symbol record, counter and status word matches the model bit for bit. The
loop records are compared without the lock checks of ``top_sym_short``, because a first
try of the shortened track put the L5 C/N0 estimate 2.2 dB above its arm.
In a run of 11 ms the design and the model agreed on three aborts, three erasures, 27 dumps,
the loop records, four detection records, the counters and the status words. Its only
error was a ``LOOP_ABORT_CHANNEL`` expected from the model's band order, which the check
no longer assumes. That run took 355 s of CPU, so the listed test tracks 9 ms. With the
corrected check it passes in 342 s (338 s of CPU): three aborts, three erasures, 24 dumps,
the loop records and four detection records bit exact, and the counters and status words
as the model.

``top_sym_short`` simulates 10 ms (nine dumps and eight soft values a channel) in about
300 s of CPU, 33 us of chip time a CPU second. On the shared machine one run got 29 % of
a core and took 19 minutes, beyond the default time-out of 900 s, so under such load the
time-out must be raised.

The RF generator draws its first symbol when it is built, before the test switches its
navigation data on, and logs none for it. Logged symbol k is therefore sent in symbol
period k + 1, and the checks and the choice of the start block place it there. The
decoding tests first ran to the end (on the design before the loop's output slots, 48 to
59 CPU minutes each) with the symbols placed one period early. Design and model agreed in
every record, counter and status word, but half of the C/A bits failed, CM and I5 began
on the other pair phase than the one asked for, and in ``top_sym_fast`` they gave no
decoded record. On the right pair phase the second decoded record of a channel needs 190
values, so ``top_sym_fast`` runs 200 ms. It passed in 5,791 s of CPU (540,280 checks):
CM and I5 each gave two decoded records whose 64 bits all equal the bits sent, the C/A
channel 192 bits without error, and all three channels ended locked with no slip.

With 17-step windows over 106 ms, ``top_sym_switch`` ended with CM coded, in the design
and in the model. After the switch the CM values are noise with a deviation of about an
eighth of the signal, which a shift of 7 quantizes to magnitudes of 0 and 1, and the
decoder finds a path without metric growth through such symbols. The L5 channel gave no
sign record either, because its first window passed on uncoded symbols. A window now
also needs A >= ``MESSAGE_LEVEL`` x ``MESSAGE_STEPS``, which a noise window misses by a
factor of about four at level 4, and the test uses 24-step windows, the shortest that the
specification finds useful against uncoded data.

The run length follows from the windows. One value is one symbol, so a 24-step window
takes 48 ms. The switch at 50 ms leaves the first CM window on the signal, and the check
that CM was coded at some window makes sure that the later result is a change. CM then
fails its second window, which sets the failure flag, and becomes uncoded at the end of
the third, 144 ms after the channel starts. L5 becomes uncoded after two windows (96 ms)
and fills its first sign record 32 symbols into the third (128 ms). The test therefore
runs 150 ms. It passed in 4,377 s of CPU (406,095 checks): the CM windows ended at
epochs 48, 96 and 143 with G 0 and A 292, 15 and 16, so the first passed and the next two
failed on the level, and CM ended uncoded (``SYM_STATUS`` 0xa1, as the model). L5 ended
uncoded with one sign record of 32 symbols, all equal to those sent, and the C/A channel
gave 128 bits without error.

``top_sym_wrong_pair`` ran 132 ms with 64-step windows and failed. Its first window
failed and moved the pair phase as intended, and design and model agreed in every record,
but the only decoded record of CM and of I5 had all 32 bits unconfirmed, so no decoded
bit was checked. A record fills in 32 steps and a window ends only after the decoded bit
of its last step, so with windows a multiple of 32 steps long every record after a
restart finishes before the window that decides it. The check now also takes every bit
of a record whose next detection record of the channel passed, and the run uses 24-step
windows over 220 ms, which has not been run yet. That run also ended with the CM
channel's phase lock flag clear (30 degrees from the true phase at the end, no slip),
which the test counts as an error.

A shortened run (seed 83, 58 ms, 9-step windows, switch at 20 ms) took 1,574 s of CPU
on the design with the level. Every record, counter and status word matched the model.
The CM windows gave:

.. list-table::
   :header-rows: 1

   * - Window end (epoch)
     - G
     - A
     - Passed
     - Result
   * - 18
     - 0
     - 105
     - yes
     - coded
   * - 36
     - 0
     - 6
     - no
     - coded
   * - 53
     - 0
     - 6
     - no
     - uncoded

The last two windows fail on the level alone, since their growth is 0. The run's one
error was L5, which ended coded because a 9-step window passed its uncoded symbols, as
the specification warns for windows under 24 steps.

``top_sym_detect`` (CI) reaches the L2 detection of mode 4 through the loop program.
One L2 channel tracks CM at 45 dB-Hz with the L2 detect routine (Costas in the L2 detect
profile, 1 ms dumps), which passes the data-arm and pilot-arm powers, and the symbol path
runs mode 4 with ``POWER_DUMPS`` 1. Once the ring holds two L2 signal records, the
generator switches the satellite's L2 to C/A at its next millisecond. A record reaches
the ring a few blocks after its dump, when the next dump has begun, so the third record
still covers CM and the fourth covers C/A. IRQ_STATUS is read and its detection bit
cleared after every record. The test requires every dump, loop status record, detection
record, counter and status word to match the model bit for bit, no loop refusal (so no
power met a busy symbol path) and no ignored value. Each read of IRQ_STATUS must show
the detection event exactly when the model raised one for the records since the read
before, the model must call the first two records L2C and the last C/A, and an event
must follow the switch. With seed 85 it passes in 166 s (162 s of CPU, without coverage)
over 6 ms: records 1 to 3 L2C (P_d 4,681, 2,765 and 2,718 against P_c 245, 92 and 0),
record 4 C/A (P_d 13 against P_c 6,497), events at records 1 and 4.
``top_sym_detect_long`` (``make sym-top-long``) runs the same test with windows of eight
dumps. With seed 86 it passed in 975 s of CPU over 34 ms: records 1 and 2 L2C (P_d
22,590 and 23,065 against P_c 1,157 and 1,373), record 3, whose window holds one CM dump
and seven C/A dumps, C/A (2,767 against 39,933), and record 4 C/A (969 against 39,786),
with events at records 1 and 3. Both runs were made before the loop changes of the last
merge from the main line, and ``top_sym_detect`` passed again after it with the same
records (187 s of CPU).

Handovers at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~

The use case 4 tests run one satellite on L1 and on L2 or L5 from the RF generator at
45 dB-Hz on each arm, with the target's code started 0.05 to 0.15 ms off. The loop program
tracks C/A on the source channel and runs the aided handover on the target: it moves the
code to the source timing, posts the aided job, applies the result and switches to its
tracking routine (and on L2C first searches the CL phase). The testbench watches the job
port, compares every loop acquisition record with the model run on the front-end model's
samples, places the peak against the generator's code and Doppler (within half a chip
and a quarter of the coherent resolution, 250 Hz on L5), and latches the source and the
target about every millisecond through the measurement latch. After a settling time the
target's code error must stay below 0.1 chip and its carrier phase error below 15
degrees RMS with no slip, and its last status record must show lock, signal and a C/N0
within 5 dB. On L2C the last CL request must name the true CL phase at its CM epoch.

``top_uc4_l5_handover`` stops 60 blocks after the handover, and ``top_uc4_l5`` and
``top_uc4_l2`` run through the pull-in, all three in ``make uc4-long``. The L5
run simulates 215 ms and takes about 100 minutes. From 30 to 60 ms after the handover
its phase error was still 32 degrees RMS while the PLL pulled in from the bin's
frequency, so the list sets a settling time of 200 ms and the check covers 100 to 200 ms.
The L2C run simulates 521 ms and takes about four hours. It runs 60 ms after the switch to
CL tracking, and in that time no loop status record of the target came, so its two checks
of the last record fail on a record from the CL search. It is listed as known.

Aided acquisition at the top level: ``top_acq_aided_l5`` and ``top_acq_aided_cm``
post an aided job while channels track, compare the record with the model run on the
front-end model's samples and check the peak against the truth. The CM job names its
start up to nine tracking samples before the acquisition sample that begins its
snapshot, and the record must report that sample. The CM test simulates 26 ms and takes
about 11 minutes, so it runs in ``make acq-top-long``. ``top_acq_aided_l5_weak`` posts a
10 ms aided L5 job on a satellite at 40 dB-Hz on its searched arm, with the code Doppler
of a Doppler up to 3 kHz and the drift field for it. The record must equal the model run
on all ten milliseconds, the peak must lie within half a chip and one bin of the truth,
and the unit must be idle within 35 ms of the first snapshot sample. It is in
``make acq-top-long`` as well.
``top_acq_ring_full`` fills an acquisition ring of four records and checks the drops,
the counters and the untouched records. It and ``top_acq_aided_l5`` run in
``make top-extended``.

CI list
-------

CI runs ``dv/tests/tests.list``. ``make ci`` must finish well inside two hours on a
two-core machine and we aim at about 90 minutes there, which leaves about 10,800 s of
CPU time for all of it. A test stays in CI when it is the only CI test of a feature, of a
corner case of the requirements or of a row of the design review, and a test listed
known stays in CI at the length its checks need. Every other run is kept in a list of
its own with a make target:

.. list-table::
   :header-rows: 1

   * - List
     - Target
     - Content
   * - ``tests.list``
     - ``make ci``, ``make test``
     - the CI tests
   * - ``extended.list``
     - ``make extended``
     - further seeds and variants of CI tests
   * - ``top_extended.list``
     - ``make top-extended``
     - top-level tests whose feature a CI test already checks
   * - ``long.list``, ``loop_long.list``, ``multipath_long.list``, ``acq_trials.list``,
       ``loop_top_long.list``, ``uc5_long.list``, ``acq_top_long.list``,
       ``uc4_long.list``, ``sym_top_long.list``, ``acq_aided_trials.list``
     - see the build note
     - acceptance runs of the use cases and other long runs

The top-level tests are listed longest first, so that the longest starts as soon as its
testbench is built and the run ends on short tests.

CPU time
~~~~~~~~

The test figures below come from a complete ``make ci`` run on the tree just before this
list was cut, which differed from it only in the runner and the coverage scope. Builds
were timed with ``JOBS=2 BUILDS=1`` on the shared machine: the top-level testbench
(828 s with coverage, 583 s without), the acquisition, symbol-path and engine
testbenches (188 s, 101 s and 64 s with coverage, each with one short test), and the
rebuilds for mutant M28 (26 s) and for four engine mutants (48 s each). The other unit
testbenches are estimated from the size of their generated C++, and a mutant rebuild is
taken at 35 s. A top-level test without coverage is taken at 0.69 of its time with it,
the larger of the ratios measured on ``corner_epoch_last_sample`` (0.65) and
``top_full_sky`` (0.69). Formal is the sum of the process times that SymbiYosys reports.
All figures are CPU seconds on a loaded eight-core machine.

.. list-table::
   :header-rows: 1

   * - Part
     - Before the cut
     - Present list
   * - Tests
     - 11,649 (162 tests with coverage)
     - about 6,200 (124 unit tests, 2,284 with coverage, and 22 top-level tests,
       about 3,920 without)
   * - Testbench builds
     - about 2,730 (top level 828, 24 unit testbenches about 1,900)
     - about 2,480 (top level 583)
   * - Mutants
     - about 1,460 (34 rebuilds about 1,200, runs 262)
     - about 1,300 (runs 97)
   * - Formal, lint, elab, coverage merge
     - about 440 (400, 14, 14, 12)
     - about 440
   * - Total
     - about 16,300 (136 minutes on two cores at best)
     - about 10,420 (87 minutes on two cores at best)

The longest CI test is ``top_uc4_l5_handover`` (816 s with coverage, so about 560 s
without), the only CI test of the aided L5 handover at the top level (review case R9).
Next come ``top_loop_track`` (686 s with coverage, 350 s measured without), which keeps
its 12 ms because its truth checks use the last 6 ms, then ``acq_aided_cm_epoch`` (267 s), which measures the aided CM search time, and
``top_uc5_tone`` (about 240 s without coverage), which is listed known.

Moved tests
~~~~~~~~~~~

A further seed of a test that is already in the list, with the same settings, adds CPU
time but no feature and no design-review case, so such seeds run outside CI from
``dv/tests/extended.list`` (``make extended``). These were moved, each with the test that
keeps its scenario in CI:

.. list-table::
   :header-rows: 1

   * - Moved
     - Kept in CI
   * - ``lib_seed2``
     - ``lib_seed1``
   * - ``host_seed2``
     - ``host_seed1``
   * - ``fe_seed2``, ``fe_seed3``
     - ``fe_seed1``
   * - ``slew_model2``
     - ``slew_model1``
   * - ``slew_seed2``
     - ``slew_seed1``
   * - ``sched_random2``
     - ``sched_random1``
   * - ``sched_reset_hold2``
     - ``sched_reset_hold1``
   * - ``fft_smoke_random2``
     - ``fft_smoke_random1``
   * - ``fft_random2``
     - ``fft_random1``
   * - ``acq_smoke_ca_seed2``
     - ``acq_smoke_ca``
   * - ``acq_trial_2``, ``acq_trial_3``
     - ``acq_trial_1``, with the 200 trials in ``make acq-trials``
   * - ``loop_smoke_random2``
     - ``loop_smoke_random1``
   * - ``loop_random2`` (10 random programs)
     - ``loop_random1``

Tests that differ from a kept one in more than the seed stay in CI, because each takes a
path of its own: idle cycles and ready gaps (``engine_random2`` and ``3``,
``engine_latch2``, ``engine_cl2``, ``corr_bringup_busy``, ``time_latch_busy``), the
engine drain (``sched_seed2``, ``sched_drain10``), the acquisition index wrap
(``acq_random2``, ``acq_aided_l5_wrap``) and the independent benches' settings
(``time_ref_seed1`` to ``3``, ``sym_ref_*``).

To fit two cores, the runs below left CI as well. None of them reaches a point of
``rtl/`` that the unit tests of the CI list miss, and the tests in the last column check
its feature in CI. The CPU times are
those with coverage from the run above.

.. list-table::
   :header-rows: 1

   * - Moved
     - CPU
     - Target
     - Kept in CI
   * - ``acq_aided_reset_cm``
     - 673 s
     - ``make extended``
     - ``acq_aided_reset_l5`` (the same three reset points on an aided L5 job),
       ``acq_reset``, ``acq_aided_cm``
   * - ``top_uc5_pulses``, ``top_uc5_xcorr``
     - 343 s, 337 s
     - ``make top-extended``, and over 40 ms in ``make uc5-long``
     - ``fe_blank``, ``loop_xcorr``, ``top_uc5_tone`` (known)
   * - ``top_fe_blank``
     - 170 s
     - ``make top-extended``
     - ``fe_blank`` (blank counts against the rule), ``fe_regs`` and ``fe_commit`` (the
       unit page and its commit), ``top_full_sky`` (a front-end commit at the top level)
   * - ``top_loop_monitor``, ``top_loop_fll_start``
     - 291 s, 215 s
     - ``make top-extended``
     - ``top_full_sky`` (the loop program on 72 channels), ``loop_*`` and ``loop_smoke_*``
       (mailbox, stale entries, refusals, FLL pull-in in ``loop_pull_in``),
       ``top_loop_queue`` (full queues at the top), ``top_loop_track`` (known)
   * - ``top_acq_aided_l5``, ``top_acq_ring_full``
     - 244 s, 102 s
     - ``make top-extended``
     - ``top_acq_job`` (a C/A job on the acquisition stream while 72 channels track),
       ``top_full_sky`` (an aided L5 job), ``acq_*``, ``acq_smoke_*``
   * - ``top_dump_drops``, ``top_irq_status``
     - 241 s, 156 s
     - ``make top-extended``
     - ``top_host_rings`` (full ring, drops, stall, every dump accounted for),
       ``host_seed1``, ``top_host_regs`` and ``top_host_commit`` (interrupts)
   * - ``top_full_sky_host``
     - 260 s
     - ``make top-extended``
     - ``top_full_sky`` (72 channels with the loop closed), ``top_commands`` and
       ``top_dump_burst`` (host-written commands and dumps at the top level),
       ``engine_random1`` to ``3`` (random dump periods, offsets and gates)
   * - ``top_corr_active``
     - 174 s
     - ``make top-extended``
     - ``engine_random1`` to ``3`` (lane rewrites and NCO updates while channels run),
       ``top_full_sky_host``
   * - ``top_time_latch``
     - 116 s
     - ``make top-extended``
     - ``time_*``, ``engine_latch*``, ``top_full_sky`` (measurement latches)
   * - ``acq_aided_low_cm``
     - 139 s
     - ``make extended``, and 50 seeds in ``make acq-aided-trials``
     - ``acq_aided_low_l5``, ``acq_aided_cm``
   * - ``acq_aided_cm_far``
     - 138 s
     - ``make extended``
     - ``acq_aided_cm``
   * - ``acq_smoke_weak``
     - 93 s
     - ``make extended``
     - ``acq_trial_1`` (C/A at 38 dB-Hz, which must be found), ``acq_smoke_ca``

No run was shortened. Five mutants now run against a cheaper test that kills them: M28
against ``acq_aided_l5`` (28 s of CPU time) instead of ``acq_jobs`` (116 s), and M07,
M09, M13 and M14 against ``engine_directed`` (3 to 4 s) instead of ``engine_random1``
(23 s).

