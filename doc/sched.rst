Scheduler
=========

Each band has one ``ml_sched``. It owns the sample buffer, the context SRAM, the run
states of the 24 channels and the command queue, and it drives the engine port and the
slew port. Everything that depends on the channel lives in the context SRAM or in a few
flags a channel, so the next channel of a pass comes from a priority encoder and no RAM
is ever searched.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ml_sched``
     - context SRAM (256 x 128), port arbiter, read data register, wiring
   * - ``ml_sched_buffer``
     - sample SRAM (256 x 32), holding register, half flags, drop decision, overrun count
   * - ``ml_sched_seq``
     - pass and slot sequence, channel selection, engine port, command window
   * - ``ml_sched_chan``
     - run state, generation, start block and flags of each channel, ``status_word``
   * - ``ml_sched_queue``
     - command queue of six entries in two 64 x 64 register files, four entries for the
       host and two for the loop
   * - ``ml_sched_cmd``
     - command checks, lane merge and write, READ, slew load, results and counters
   * - ``ml_sched_slew``
     - slew engine ownership, write-back of words 3 to 9, CL entry

Sample buffer
-------------

Block b goes to half b mod 2 of the buffer SRAM, so tracking sample m sits in byte
m mod 4 of word (m >> 2) mod 256. The front end fills a 32-bit holding register one
byte every 26 cycles, and the complete word is written in the next cycle the engine does
not read. During a slot the engine reads word w + 1 exactly when sample 4w + 2 is
presented, and the word replaces the output register after sample 4w + 3. Reads are
therefore at least four cycles apart and the write waits at most one cycle. We use one
output register for this because the read phase is fixed, which saves the second word of
a prefetch.

Each half has a full flag. It is set when the last word of a block is written and
cleared when the pass over that block ends. When the first sample of block b arrives and
half b mod 2 is full, the whole block is dropped: none of its samples is written, the
overrun counter increments, ``sched_overrun_event`` pulses and every active channel gets
its overrun flag. The flag is handed to the engine as ``eng_overrun`` at the channel's
next load. A block that completes while a pass is still running waits, and its pass
starts as soon as the running one ends.

Passes and slots
----------------

A pass starts when the last word of a block is written and no pass is running. With no
pass running, ``sched_pass_start`` comes four cycles after the ``track_valid`` of sample
511 of the block, which is the same cycle in every band. The cycle before
``sched_pass_start`` activates every ready channel whose start block S satisfies
(b - S) mod 2^16 < 2^15. In the ``sched_pass_start`` cycle the priority
encoder picks the lowest active channel and computes its context base 10c as
(c << 3) + (c << 1) and the address of its Weil lane word, 240 + c / 4. The same
selection runs in the last cycle of each slot for the lowest active channel above the
current one.

.. list-table:: Slot timeline, cycle 0 is ``eng_slot_start``
   :header-rows: 1

   * - Cycles
     - Phase
     - Activity
   * - 0
     - load
     - context read of the Weil lane, word 240 + c / 4
   * - 1
     - load
     - CL or overlay entry on the load port (index 10), if one waits for the channel
   * - 1 to 10
     - load
     - context reads of words 0 to 9, one a cycle
   * - 2 to 12
     - load
     - ``eng_load_valid`` for index 11 (lane c mod 4 in bits 31:0), then words 0 to 9
       (read, SRAM output, register)
   * - 8 to 23
     - load, stream
     - Weil prime of the engine, from word 5 in cycle 8 to the last prime step in cycle
       23, so sample 0 reaches the generator in cycle 24
   * - 20
     - load
     - buffer read of sample word 0
   * - 22 to 533
     - stream
     - samples 0 to 511, one a cycle
   * - 534 to 533 + D
     - drain
     - wait until ``eng_drained`` rises D cycles after the last sample (D = 7 with
       ``ml_corr``)
   * - 534 + D to 540 + D
     - store
     - ``eng_store_request`` for words 3 to 9, each written one cycle later
   * - 541 + D
     - last
     - write of word 9, end of store, selection of the next channel

The Weil prime is the longest chain of the load. From word 5 the engine needs 16
cycles before the first sample reaches its generator: the pad test and u, u + w, the
modulo step, eight table reads, one cycle for the last word to land and five prime
steps (see *Weil prime* in the engine notes). Word 5 is on the load port in cycle 8,
so the first sample can enter in cycle 22. The table reads use the engine's own SRAM
and never wait. Every slot uses this timeline, whether its channel is in Weil mode or
not, so the slot overhead does not depend on the signal.

The next slot starts at cycle 542 + D, so the slot overhead is 30 + D cycles. With the
engine's D of 7 it is 37 cycles, and 24 channels take 24 x 549 + 1 = 13,177 cycles of
the 13,312 of a block, within the 13,248 that the budget of 40 cycles a slot allows.
The budget allows D up to 10.

We did not overlap the prime with the outgoing channel's drain and store. That would
need the next channel before the selection in the last cycle of the slot, and the run
states take the selection as the moment a channel enters the engine.

``sched_hold`` is a test input. While it is high the sequencer does not start the next
slot and does not end the pass, so a test can hold a half for as long as it likes.

Context SRAM and arbiter
------------------------

Channel c occupies words 10c to 10c + 9, and its lane 40 (the pilot arm's Weil
parameters) is lane c mod 4 of word 240 + c / 4. Words 240 to 245 are written only by
commands, with the same read, merge and write as any lane, so a write to one channel's lane
40 rewrites the three neighbours in that word with the values just read. When the sequencer
reads one of these words, the read data register takes lane c mod 4 of it, c being
``eng_channel``, in bits 31:0 and zeros above. The engine then gets the lane as load
index 11 without a lane select behind the register. The port has three users with fixed
priority:

1. the sequencer (slot loads and stores),
2. the slew write-back (words 3 to 9 of the channel owned by the slew engine),
3. the command processor (lane writes, READ, and the ten loads for INIT and SLEW).

The sequencer never waits. The other two users start an access only inside the
command window, which is open during stream cycles 0 to 500 and while the sequencer is
idle. The idle part closes when sample 510 of a block arrives and opens again after the
pass over that block. The window guarantees a free port for the cycle of
the access and the two after it, which covers the three cycles of a lane write and the
one-cycle delay of a slew store. The slew write-back and the command processor exclude
each other: a command does not start while the slew engine stores, and the slew store
waits while a command read is in flight.

The macro has no write mask, so a lane write reads the word, merges the lane and writes
the word two cycles later. The read data register between the SRAM and every consumer
is shared, which is safe because the window keeps the engine off the port for those two
cycles.

Every word has one writer at a time. Commands write words 0 to 2 and words 240 to 245,
the engine writes words 3 to 9 of the channel in its slot, and the slew write-back writes
words 3 to 9 of a channel that is initializing or slewing and so cannot be in a slot.

Run states and flags
--------------------

The run state, generation, pending, replaced, overrun, disable pending and activate
flags and the 16-bit start block of every channel are flops in ``ml_sched_chan``. All
transitions follow the command table of the specification.

- A channel is in the engine from its selection to the last cycle of its store. PARK or
  DISABLE of such a channel moves it to parking, and the end of its store moves it to
  parked or, with disable pending, to disabled with the generation incremented.
- DISABLE of an initializing or slewing channel sets disable pending, and the end of the
  slew write-back completes it.
- ENABLE and every transition to disabled clear the pending, replaced, overrun, disable
  pending and activate flags. INIT clears pending, replaced and overrun.
- NCO sets pending, and sets replaced when pending was already set.
- ``eng_promoted`` clears pending and replaced of the channel in the slot. An NCO update
  that reached the context after the channel's load keeps pending set and only clears
  replaced, because its rates were not loaded. This includes the case of an NCO write
  and a promotion in the same cycle.

Run states change outside the command window only, except by commands. A command checks
the state when it starts and the check still holds when it writes.

Commands
--------

The queue is a ring of six rows in two ``fakeregfile_64x64`` macros (bits 63:0 and
115:64), which saves about 690 flops a band over a flop array. The head row is read in
every cycle, so an entry reaches the command processor two cycles after its push and the
next head two cycles after a pop. The host may hold four entries and the loop two, so a
loop entry is never taken by the host. The array takes one entry a cycle, and the host
port is not ready in a cycle in which the loop pushes. A loop command and a host command
arriving together are therefore queued loop first. The port sets the source bit of each
entry. The data written to a channel window travels in the argument 2 field, which INIT
uses for its third argument.

After a core reset the command processor starts no command for ``ML_GEN_CLEAR_CYCLES``
(32) cycles. The loop processor and the symbol path clear their register-file copies of
the generations in the first 24 cycles and cannot take a generation event meanwhile.
Every generation change comes from a command (ENABLE, DISABLE, or the end of a store or
slew with disable pending), so holding the command start is enough. Entries are queued
as usual in that time, and the ports wait only when their part of the queue is full.

A command is checked in the following order, and the first failing check gives the
status.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - channel 24 or above
     - BAD_VALUE
   * - loop command with a generation other than the channel's
     - STALE
   * - opcode above OVERLAY (11 to 15)
     - UNSUPPORTED
   * - WRITE to lane 1, 9 to 39, or 41 and above, READ of lane 41 and above
     - BAD_VALUE
   * - run state not accepted by the command table, and a CFG WRITE in parked that
       changes the profile of a channel active since its last ENABLE
     - BAD_STATE
   * - INIT or SLEW while the slew engine works, CL_PHASE or OVERLAY while it works or
       while the band's entry computes or waits
     - BUSY
   * - WRITE value rule, SLEW count of 2^24 or more, CL phase above 74 or data bits
       15:7 set, OVERLAY rule, NCO code move 2
     - BAD_VALUE

The WRITE value rules that depend on the channel use its profile index (see *Channel
profiles*) and the profile bus as it is in the cycle before the command executes.

- INIT0, INIT1, INIT2 and lane 40: bits 31:27 zero. On a Weil profile, lanes 8 and 40
  also need w (bits 12:0) from 1 to N - 1 and p (bits 26:13) from 1 to N, with N the
  profile's Weil length.
- Correlator lanes: bits 15:14 of each field zero, offsets from -512 to 512, no gated
  correlator on an arm of modulation 1 or 2, and no BOC(1,1)-only bit on an arm whose
  modulation is not 2 (TMBOC). Modulation 3 counts as BPSK.
- OVERLAY: the channel's profile in Weil mode, data bits 15:11 zero, and the bit index k
  (bits 10:0) below the overlay length unless that length is 0.
- NCO: bits 17:16 of the data are not 2. Bits 17:0 are stored in lane 11, so the code
  move travels with the effective block, and bits 31:18 are dropped.

The CFG rule uses the code period of the profile named in the written value, taken from
``profile_bus`` in the cycle before the command executes. A code period of 0 allows
every dump period from 1 to 20, because every d divides 0.

Each command produces one result, on ``host_result_valid`` or ``loop_result_valid``
after its last action. ``sched_cmd_status`` holds the last result with the 16-bit count
of executed commands. STALE is counted in ``sched_stale_count``. BAD_STATE, BAD_VALUE,
BUSY and UNSUPPORTED are rejects, counted in ``sched_reject_count`` and pulsed on
``sched_reject_event``. All counters saturate.

.. list-table:: Command execution
   :header-rows: 1

   * - Command
     - Cycles from its start
     - Action
   * - ENABLE, DISABLE, PARK, rejects
     - 1
     - state change only
   * - READ
     - 3
     - read, wait, return the lane
   * - WRITE, START, NCO
     - 3
     - read, wait, merge and write, flags and state in the write cycle
   * - INIT, SLEW
     - 13 or more
     - state change, ten loads in window cycles, ``slew_start`` and the result
   * - CL_PHASE, OVERLAY
     - 13 or more
     - entry tagged, ten loads in window cycles, ``slew_start`` and the result

The slew engine then runs on its own. After ``slew_done`` the write-back requests words
3 to 9 in window cycles, and the last write returns the channel to parked, or to
disabled with disable pending. Other commands run in the meantime, and INIT or SLEW of
another channel gets BUSY.

Channel profiles
----------------

``ml_sched_cmd`` keeps the profile index of every channel in flops (24 x 2). An accepted
CFG WRITE sets it, and a core reset sets every channel to profile 0. It is the channel's
present profile for the CFG rule above. ``ml_sched_chan`` keeps one more flag a channel,
set when the channel becomes active and cleared by ENABLE. A CFG WRITE that changes the
profile is accepted in disabled, and in parked only while that flag is clear, so the usual
ENABLE, CFG, INIT, START order still works and a channel that has tracked goes through
DISABLE and ENABLE first.

The table lock ``sched_weil_busy`` is registered. It is high when a channel that is not
disabled has a profile index whose profile is in Weil mode on the profile bus. A profile
commit that puts a profile in use into Weil mode therefore raises it one cycle later, as
a CFG WRITE or ENABLE does.

CL and overlay entry
--------------------

``ml_sched_slew`` holds the band's one entry in flops: its state, the channel, the
generation read when the request is accepted, the epoch E, whether it is an overlay
entry, state 0, counter 0 and state 1. CL_PHASE and OVERLAY share it and its state field
in ``CH_STATUS``. The command processor accepts either for an active or parked channel
and does not change the run state. It loads words 0 to 9 as for INIT and starts the slew
engine with ``slew_init`` and bit 23 of ``slew_count`` set. CL_PHASE puts 20,460 j in the
low bits, formed in a register during the loads. OVERLAY also sets bit 22 and puts k in
bits 10:0.

After ``slew_done`` the write-back requests word 5 only, in a window cycle, and copies
LFSR 0 and counter 0 into the entry, and for an overlay entry also overlay LFSR 1 (word 5
bits 37:27). The entry then waits. Nothing is written to the context and the run state is
left alone.

- In the cycle after ``eng_slot_start`` of the entry's channel and generation, a waiting
  entry is put on the engine load port as index 10 (LFSR 0 in bits 26:0, counter 0 in
  51:32, E in 79:64, overlay LFSR 1 in 106:96 and 0 there for a CL entry). That cycle
  carries no context load, so the slot timeline is unchanged.
- When the engine stores word 8 of that channel, the scheduler reads the install mark
  (bit 126) and the epoch count. A mark ends the entry as installed. An epoch count past
  E without the mark ends it as late, also while it still computes.
- Every late report pulses ``sched_entry_late_event`` for one cycle, one cycle after the
  state changes.
- A generation event of the entry's channel discards it.
- ``CH_STATUS`` bits 18:16 show the entry state for its channel.

Verification
------------

The bound checker ``ml_sched_checker`` asserts the handshakes under back-pressure, the
queue limits, one requester on the context port, the writer of every context word, the
buffer write in a cycle without a read and never into a held half, samples 0 to 511 in
order in every slot, one slot per channel in each pass and at most 40 overhead cycles a
slot. It also asserts that no command executes and no generation event leaves in the
first 32 cycles after reset.

The stream checker ``ml_sched_stream_checker`` states the invariant that every active
context consumes each sample once and in order, for every scheduler in every test that
binds it. It was run with the ten scheduler unit tests and with ``top_full_sky``,
``top_reset_core``, ``top_commands`` and ``top_host_rings``, all passing. It keeps its own copy of
each kept block, taken from ``track_sample`` by the buffer rule (block b in half b mod 2,
dropped when its first sample finds the half held), and asserts the following:

- a block is dropped exactly when its half is still held,
- the front end writes only the half of the block it receives, never the half of the
  running pass, and the engine reads only the half of its pass, never the one being
  written,
- passes run over the kept blocks in order, each once and only when complete,
- every slot streams all samples of its pass's block in order, and every sample equals
  the copy,
- a channel has one slot in each pass while it stays active, its first slot after
  activation carries ``eng_activate`` and no other does, and a block dropped while it
  was active sets ``eng_overrun`` at its next slot,
- a ready channel becomes active at the first pass over a block b with
  (b - S) mod 2^16 below 2^15, and no channel becomes active at another time.

``make formal`` proves the same properties with SymbiYosys on ``ml_sched_buffer``,
``ml_sched_seq`` and ``ml_sched_chan`` at a reduced size: two channels and blocks of
eight samples (a copy of ``ml_sizes.vh`` with ``ML_CHANNELS`` = 2,
``ML_BLOCK_SAMPLES`` = 8 and the buffer sizes to match, so the RTL is read unchanged).
The proof replaces ``ml_ram_sp`` by a model with the same timing that keeps its words
in one vector, so that the invariants can name them. Its environment is free within the
rules of the interfaces:

- samples at least two cycles apart with consecutive indices and free values, so gap
  and blank codes and every cadence from the front end's 26 cycles up are covered,
- ``eng_drained``, ``eng_promoted``, ``sched_hold`` and resets in any cycle, which
  covers overruns by a held engine,
- ENABLE, DISABLE, PARK, INIT, SLEW, START with any start block and NCO, offered in
  every cycle and started as the command processor starts them (in a window cycle, with
  the run state accepted by the command table and the slew engine free for INIT and
  SLEW), and the end of a slew in any later cycle.

Instead of a counting stream the proof watches one sample index chosen by the solver and
compares the value that reaches the engine with the value that arrived. The proof is
unbounded, by k-induction of depth 3 over a set of invariants that tie its helper
registers to the scheduler state. A cover run shows two channels in one pass, a
channel's slots in consecutive passes, a start block still ahead at a pass, a reported
drop and the watched sample reaching the engine, all within 52 cycles. Two broken copies
must fail a bounded run of depth 24: a ready block number one too high fails the pass
order, and an inverted start compare fails the activation rule, both at the first pass
(steps 17 and 19). The proof covers the sequencer, buffer and run states but not
``ml_sched_cmd`` itself, whose start rules it models, nor the context SRAM.

The unit testbench ``ml_sched_tb`` drives the front end with a known sample sequence and
holds a behavioural engine and slew engine. It keeps its own model of the run states from
the command table and a shadow of every context lane written since reset, and it checks
every sample, load, store, result status, READ value, ``status_word`` and counter against
them. It checks the CL_PHASE value rules only, and no request is accepted there.

The model testbench ``ml_sched_model_tb`` runs the scheduler against ``ml_band_model``.
Its random commands include CL_PHASE with mostly short phases and epochs at or just
past the channel's count. Every result, every CL entry sent with a slot and every word 5
read back from the slew engine are compared with the model, and the random test requires
at least one computed entry, one entry sent to the engine and one CL request refused
with BUSY. The run brings up 24 channels, runs full passes, exercises every reject, parks and
disables channels in mid-slot, sends about 10,000 random host and loop commands during
traffic and holds the engine for three block times.

The Weil test of ``ml_sched_tb`` (``+test=weil``) sets an L1C-like Weil profile, a short
Weil profile without an overlay cut and two profiles with modulations 3 and TMBOC. It
writes lane 40 of all 24 channels in a random order and checks every value by READ and in
the array word itself, rewrites one lane in every word and checks its neighbours, and
compares words 0 to 2 of every channel with the shadow. Because the sequencer does not
read the Weil words in this test, it forces one sequencer read of each channel's word and
checks that the read data register holds that channel's lane in bits 31:0. It then runs every new WRITE rule
with each status it can give (the profile change in parked before and after an
activation and after a new ENABLE, w and p at and past their
limits on both Weil profiles and on a BPSK one, each subcarrier case on both arms), the
code move with values 1, 2 and 3 and with the upper data bits set, and OVERLAY in every
state with stale, unsupported, busy and value cases in the order of the table. The entry
is then driven through computing, waiting (sent with every slot, content compared),
installed, late while waiting, late while computing, discarded by a disable after a park,
and a CL entry with its overlay field at 0, with the late pulses counted against the
model. ``sched_weil_busy`` is compared with the run states and profiles at six points.

The reset hold tests (``sched_reset_hold1``, ``sched_reset_hold2``) release the reset with
commands waiting and present more at every offset from 0 to 40 cycles. Nothing may be
taken before cycle 32, and the result of a command taken in cycle t comes in cycle t + 1
plus the count of the execution table, one cycle for the processor's step from idle to
its check. Every result, counter, ``CH_STATUS`` and generation event is compared with
``ml_band_model``, and the checker's ``cover_sched_hold_waiting`` must be hit.

.. list-table:: Measured slot overhead, D counted from the last sample to ``eng_drained``
   :header-rows: 1

   * - D
     - Worst slot overhead
     - Pass of 24 channels, ``sched_pass_start`` to the end of the last store
   * - 1
     - 31 cycles
     - 13,033 cycles
   * - 7 (``ml_corr``)
     - 37 cycles
     - 13,177 cycles
   * - 10
     - 40 cycles
     - 13,249 cycles

The figures come from ``ml_sched_tb`` with ``+drain=D`` on the slot timeline with the
Weil lane load. With D of 11 the checker reports a slot above the 40-cycle limit.

Flops
-----

Yosys counts 1,278 flops in one ``ml_sched``, of which 512 have a reset. The SRAMs are one
``fakeram7_256x32``, one ``fakeram_256x128`` and two ``fakeregfile_64x64``.

.. list-table::
   :header-rows: 1

   * - Group
     - Flops
   * - start blocks, 24 x 16
     - 384
   * - run states, generations and flags, 24 x 12
     - 288
   * - command results, CMD_STATUS, reject and stale counters
     - about 170
   * - sample holding and output words, block numbers, overrun counter
     - about 140
   * - context read data register
     - 128
   * - sequencer and its slot registers
     - about 95
   * - command processor, slew control, queue pointers, reset hold count
     - about 81
   * - CL entry, phase chips, delivery and status
     - 102

The start blocks stay in flops because every ready channel is compared in the one cycle
that activates the pass.

The CL entry adds 102 flops a band. Counted with yosys after ``opt_dff``, one ``ml_sched``
goes from 1,335 to 1,437 flops.

The reset hold adds a 6-bit counter to ``ml_sched_cmd``. Elaboration with
``scripts/elab.sh`` (no ``opt_dff``) counts 1,498 flop bits in one ``ml_sched``, 6 more
than without the hold.

The channel profiles (48), the active-since-ENABLE flags (24), the table lock (1),
overlay LFSR 1 of the entry (11), its overlay flag, the late pulse and the Weil read flag
(3) bring the same count to 1,585 flop bits, 87 more.

The synthesis step of the OpenROAD flow with ``UNIT=sched`` (the first step of
``make pnr-sched``), timed with ``syn/report_timing.tcl``, gives 1,506 flip-flops against
1,419 before, and a worst setup slack of +194.2 ps against +181.0 ps, ideal clocks and no
wires. A first version that selected the Weil lane between the read data register and
``eng_load_data`` missed the output budget by 43.7 ps, so the lane is now selected in
front of the register. Layout was not rerun.
