Tracking engine
===============

Each band has one ``ml_corr`` with one ``ml_cgen`` inside it. The engine holds the
working set of exactly one channel in flops. The scheduler loads the Weil lane and
context words 0 to 9 at the start of the channel's slot, streams the 512 samples of the
block and reads words 3 to 9 back when ``eng_drained`` is high. Nothing of a channel
stays in the engine after its store. The L1 engine (parameter ``TABLE`` = 1) also holds
the Legendre table in one SRAM, which is the only RAM of an engine.

The RTL is split as follows.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ml_corr``
     - slot latch, context load decode, promotion and activation, channel settings,
       pipeline registers, context store, measurement capture
   * - ``ml_corr_wipe``
     - carrier wipe-off, dither and replica base of stage 2, combinational
   * - ``ml_corr_record``
     - dump millisecond count, gap and blank counts, flags, epoch count, CL entry, dump
       record
   * - ``ml_corr_nco``
     - carrier phase and whole cycles, code fraction and integrated chip count, active
       rates, dither state
   * - ``ml_corr_lane``
     - one complex correlator: settings, replica select, products, two 27-bit
       accumulators
   * - ``ml_corr_dump``
     - two record holding registers and the beat drain
   * - ``ml_corr_table``
     - Legendre table SRAM (``fakeram_256x64``), table page, copy of table words 0 and 1,
       L1 engine only
   * - ``ml_cgen``
     - generator state, the channel's profile and initial states, one ``ml_cgen_step``,
       window chips and TMBOC flags
   * - ``ml_cgen_step``
     - one composite chip, combinational, with the overlay step of Weil mode
   * - ``ml_cgen_weil``
     - Weil chips of both arms: prime pipeline, code index and slot, pad, table fetch,
       L1 engine only
   * - ``ml_cgen_weil_stream``
     - one stream of table bits with its current and next word

Pipeline
--------

A sample is accepted whenever ``eng_sample_valid`` is high, so idle cycles between
samples cost nothing. Every stage carries its own valid bit and every loop advances
only for a valid sample.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers in
     - Work
   * - 1
     - ``corr_*_s1``
     - carrier phase add, code fraction add and carry, dither xorshift, mark decode
   * - 2
     - ``corr_*_s2``, ``nco_*_s2``
     - whole cycles, chip count, generator step, dump millisecond count and epoch,
       wipe-off, dither value, replica base f + d, window snapshot
   * - 3
     - ``corr_*_s3``
     - per correlator: p = f + d + o, point entry, gate edge and gate test
   * - 4
     - ``corr_*_s4``, ``lane_*_s4``
     - per correlator: reference from the window snapshot, 3q and the subcarrier sign
   * - 5
     - ``corr_*_s5``, ``lane_*_s5``
     - per correlator: subcarrier applied to the reference, products with yI and yQ
   * - 6
     - ``corr_*_s6``, ``lane_*_s6``
     - 27-bit accumulation, gap and blank counts, dump capture and clear

``eng_drained`` is high when no valid bit is set in stages 1 to 6 and no sample is
offered on the port. It rises seven cycles after the last sample is accepted. The dump
of an epoch made by sample 511 is captured in stage 6 of that sample, so it is already
in a holding register when ``eng_drained`` rises.

Context words are written straight into the working registers from ``eng_load_data``
through a two-way select, and a sample is registered once before it enters stage 1.
In LFSR mode the first sample may therefore follow the load of word 9 in the next
cycle. In Weil mode the loads and samples must follow the rule of *Weil prime*.
``eng_store_data`` is registered from ``eng_store_index`` in the request cycle.

Loop-carried paths
------------------

Every path that feeds a register back into itself closes in one cycle. The rest of the
pipeline is feed-forward.

- Carrier phase: one 32-bit add with a 33rd carry bit. The carry is registered, and the
  whole-cycle count takes it one stage later as a separate 32-bit increment or
  decrement loop.
- Code fraction: one 32-bit add. Its carry is registered as ``nco_advance_s2``, which
  enables the chip count increment and the generator step in stage 2. The fraction
  loop itself never waits for the generator.
- Generator step: the step is a select between the Galois shift, the initial state and
  the held state, with the short-cycle and millisecond-end compares in front. The
  compares are equalities against ``L - 1`` and ``ms_chips - 1``, which ``ml_cgen``
  registers with the profile, so no decrement sits in the loop.
- Dump millisecond count: 5-bit increment and compare. The mark of the chip that
  becomes prompt is read from window entry 3 before the step, so the count does not wait
  for the step.
- Dither: three XOR levels of xorshift32.
- Accumulators: one 27-bit add of an 8-bit product, followed by the clear select of a
  dump.
- Weil step: the code index and slot increments with their wrap compares, the pad test
  of each arm (an equality of the next code index with p - 1), the stream pointers with
  their wrap and word-crossing compares, and a 32-to-1 bit select per stream. The
  overlay step is a select between the Galois shift, the initial states and the
  entry, in front of the pilot sign.

We placed the engine on ASAP7 RVT at the slow corner with a 1.88 ns clock (yosys and
abc mapping with the platform's don't-use cells, global placement, ``repair_design`` and
``repair_timing``, ideal clock, 200 ps port delays). It meets timing with 342 ps of
slack. The worst path is the profile fetch, from the registered profile index through
the bus select and the ``ms_chips - 1`` decrement. The profile is fetched in the cycle
after word 0 from a registered index, because selecting it straight from
``eng_load_data`` left no slack. These figures are for the engine before the Weil generator,
the table and the subcarriers were added, and have not been measured again.

Chip window and replicas
------------------------

The window holds five chips from prompt - 2 (entry 0) to prompt + 2 (entry 4), each with
a 2-bit reference per arm and the millisecond start mark. The generator runs two chips
ahead of prompt, so a prompt advance shifts one new chip in at entry 4.

Stage 2 forms the common part of every replica position, ``f + d``, from the top
eight bits of the code fraction before the advance and the dither of the sample. Each
lane adds its offset o to get p in 1/256 chip, a 12-bit signed value.

- A point correlator takes entry ``clamp(p >>> 8, -2, 2) + 2``.
- A gated correlator computes e from ``(p >>> 8) + p[7]``, which equals
  ``floor((p + 128) / 256)``, and clamps it to -1 to 2. With t = p - 256 e split into a
  whole part and the fraction of p, the gate test reduces to two cases: the whole part
  is 0 and the fraction is below g, or the whole part is -1 and the fraction plus g
  carries out of eight bits. Inside the gate the reference is R(e + 2) - R(e + 1).

The window snapshot travels with the sample from stage 2 to stage 4, because the
generator may step again before the sample reaches the reference select. References
are +1, -1, 0, +2 or -2, so each product is a select of yI, 2 yI, their negations or 0.
Marked samples carry a zero product.

Each window entry also has a TMBOC flag, which travels with the snapshot. In Weil mode
it is bit s of the profile's slot mask for the slot s of the entry's chip. In LFSR mode
every flag is clear, so a TMBOC arm on an LFSR profile acts as BOC(1,1).

Subcarriers
-----------

A point correlator takes q = p mod 256 from its own position in stage 3, before the
entry clamp, and registers it. Stage 4 forms 3q as q + 2q in a stage of its own and
picks the sign from the modulation of the correlator's arm:

- BPSK (and the reserved value 3): +1.
- BOC(1,1): -1 when q bit 7 is set.
- TMBOC: when the entry's TMBOC flag is set and the correlator's BOC(1,1)-only bit is
  clear, -1 when bit 6 of 3q is set, which is the parity of floor(3q / 64).
  Otherwise the BOC(1,1) sign.

Stage 5 negates the 3-bit reference when the sign is -1, ahead of the product select.
Gated correlators take no subcarrier. Only the L1 engine forms subcarriers, because
only L1 carries BOC signals. The L2 and L5 engines are built without the q register
and treat every modulation as BPSK.

Weil generator
--------------

The L1 engine generates Weil chips for a channel whose profile has a Weil arm. The LFSRs
are not clocked then, and ``ml_cgen_weil`` supplies the chip of each arm for the code
index t of the next chip. Each arm has two streams of table bits, one at u and one at
(u + w) mod N, and the chip is the XOR of their current bits, or pad chip t - (p - 1)
inside the pad. A stream keeps its pointer, the table word that holds it and the next
word. When a step moves the pointer into the next word, the next word becomes current
and a fetch of the one after it is queued. The four streams share the table port, one
word a cycle with current words first, and a fetched word lands in its stream one cycle
after the read. Fetches of one stream are at least 32 steps apart, so a queued word
always arrives before it is needed, at any code rate.

The wrap from N - 1 to 0 takes table words 0 and 1 from a copy that ``ml_corr_table``
keeps of every write to them, and no word is fetched after the move into the last
word. Without the copy, a stream whose last word ends a few bits after N - 1 would need
two fetches a few steps apart. The streams therefore never use the bits past N - 1,
which firmware still loads.

In Weil mode the window lane of word 4 holds the sign of each entry. The generator
keeps the code chips of the five entries beside the window, so the reference of an
entry is its sign times its chip, and the store gives the sign back as the reference
times the chip. The generator also keeps the code index T and slot of entry 0 for word
5. Every bit of word 5 that Weil mode does not name is stored as 0.

Weil prime
~~~~~~~~~~

After word 5 loads, the engine rebuilds the streams and the window from T, the slot, w
and p of both arms and N. The stages are those below, with L the cycle in which word 5
is on the load port.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - L
     - T and the slot of entry 0 registered
   * - L + 1
     - d = T - (p - 1) for each arm (pad test), u, pad position, u streams loaded
   * - L + 2
     - u + w for each arm, first table read
   * - L + 3
     - (u + w) mod N, shifted streams loaded
   * - L + 2 to L + 9
     - eight table reads, the current words of the four streams and then their next
       words
   * - L + 11 to L + 15
     - five prime steps make the chips and TMBOC flags of entries 0 to 4, and the last
       one writes the references into the window
   * - L + 16
     - the first sample may reach the generator (stage 2)

The Weil lane (load index 11), word 0 and word 2 must load before word 5, and word 4
before L + 15. The first sample may come on the port at L + 14 at the earliest. The
scheduler loads word 5 in slot cycle 8 and the first sample in cycle 22, so it meets
this exactly (see *Passes and slots* in the scheduler notes). The bound checker fails
a test in which a sample reaches stage 2 before the prime ends. A prime that finds a
stream in the last table word reads one word fewer and ends earlier, which the rule
allows.

Legendre table
~~~~~~~~~~~~~~

``ml_corr_table`` holds the 16,384 table bits in one ``fakeram_256x64`` macro, table
word j in half j mod 2 of row j >> 1. The engine reads whenever a stream asks, and the
table page uses the cycles it leaves free.

.. list-table::
   :header-rows: 1

   * - Access
     - Sequence
     - Answer
   * - TABLE_INDEX, TABLE_STATUS, undefined offset
     - none
     - next cycle, SLVERR for an undefined offset
   * - TABLE_DATA read
     - row read in a free cycle, half selected in the next
     - two cycles after the read, index + 1
   * - TABLE_DATA write, not busy
     - row read in a free cycle, other half kept, merged row written in a free cycle
     - in the cycle after the write, index + 1
   * - TABLE_DATA write while ``table_busy``
     - none
     - next cycle with SLVERR, index unchanged

Streams ask for at most eight rows in a row, during a prime, so an access waits at most
eight cycles for a free cycle and is answered well inside ``ML_UREG_TIMEOUT``. The L2
and L5 engines answer every page access with SLVERR in the next cycle.

Dumps
-----

The engine does not wait for the epoch sample to arrive. When the advance of sample n
makes a dump epoch, sample n carries a dump flag down the pipeline. In stage 5 the
record is built from the accumulator sums that include sample n, the holding register
captures it, and the accumulators, counts and flags are cleared instead of updated. The
record is labelled with position n + 1, and with block b + 1 and position 0 when n is
the last sample. The content is the same as a dump taken at the epoch sample, and the
end-of-slot case needs no extra sequencing.

The record has type 1, the band parameter, the slot's channel and generation, the four
flags, the epoch field, the block and position of the epoch sample, the saturating gap
and blank counts (``ML_COUNT_SAT_BITS``) and eight pairs of 27-bit sums. A dump
increments the epoch count, or sets it to 1 if the started flag was set.

The two holding registers are filled and drained in order. A full register drains as
four beats on consecutive cycles, beat j carrying record bits 128j + 127 to 128j, with
``dump_raw_log`` taken from CFG bit 19 of the channel. A drain starts in the cycle after
the capture. Dumps of one channel are at least 20,460 samples apart, and the slot
overhead separates two channels' dumps by more than four cycles, so a capture always
finds a free register.

Slot start and NCO updates
--------------------------

``eng_channel``, ``eng_generation`` and the low 16 bits of ``eng_block`` are latched on
``eng_slot_start``. The other slot inputs are used while the words load, when the
scheduler still holds them.

- Word 2 loads the pending rates into the active rate registers and decides the
  promotion from ``eng_pending`` and the 16-bit age ``eng_block - E``. Word 4 then loads
  the stored rates only if no promotion was decided. ``eng_promoted`` pulses in the cycle
  after word 2.
- A promotion sets the late flag when the age is not zero and the replaced flag when
  ``eng_replaced`` is set.
- ``eng_overrun`` sets the overrun flag.
- With ``eng_activate`` the accumulators, gap and blank counts and the late, replaced
  and overrun flags load as zero, the started flag is set and the epoch count takes the
  block. Events of the same slot (promotion and overrun) are then applied on top.

Word 9 stores the low 15 bits of the slot's block as the last block.

An update promoted with a code move (lane 11 bits 17:16) adds +2^22 or -2^22 to the
code rate when word 4 loads, so every sample of the block of the promotion uses the
moved rate and the sample loop stays a single add. The rate stored in word 4 has the
move taken off again, so it is the new rate of the update. The bound checker follows
the rate that is actually added.

CL install
----------

The scheduler may load index 10 in the cycle after ``eng_slot_start``, before word 0.
It carries the band's CL entry (LFSR 0 in bits 26:0, counter 0 in 50:32, epoch E in
79:64), and ``ml_cgen`` keeps LFSR 0 and counter 0 while ``ml_corr`` keeps E. When word
8 loads, the entry is armed if the epoch count after activation equals E. The slot start
clears the entry, the arm and the install mark, so an entry lives for one slot only.

In Weil mode the same entry is an overlay entry (state 0 in bits 10:0, the count in
42:32, state 1 in 106:96). It is installed by the step that produces chip 0. That step
takes the entry in place of the overlay clock inside ``ml_cgen_step``, because the
pilot sign of chip 0 already uses the new overlay bit. The arm, the install mark and
the one-slot life are the same as for CL.

While armed in LFSR mode, the generator step that clocks LFSR 1 with counter 1 at 0
writes the entry into LFSR 0 and counter 0 instead of their stepped values. On L2C that is the first CM
chip of a CM period, a slot on which CL is not clocked. The step also clears the arm and
sets the install mark, which is stored in word 8 bit 126 for the scheduler. The added
select sits after the step, at the input of the two registers, so the step loop grows
by one two-way select.

We read three points of the specification in a particular way.

- Activation clears the late, replaced and overrun flags of the earlier integration.
- Only the exact gap and blank codes are marked. Any other sample with I code -8 is
  accumulated as level -8, which the accumulator headroom covers.
- A dither shift above 8 gives no dither. Commands reject such a value.

Measurement capture
-------------------

At ``eng_slot_start`` the engine sets a latch flag when ``latch_armed`` is high and
``eng_block`` equals ``latch_block``, and keeps ``latch_position``. Nothing else reads
the latch inputs, so they can change during the slot.

The capture is taken in stage 1 of the sample whose index equals the kept position.
There the carrier phase and code fraction registers still hold the values the sample
uses, before its own advance, and both are copied into two 32-bit capture registers.
The whole cycles and chip count take the carries one stage later, so in stage 2 of the
same sample they still hold the values from before its advance. ``capture_valid``
therefore pulses in stage 2, two cycles after the sample is accepted, and
``capture_data`` is formed there from the two capture registers and the live whole-cycle
and chip-count registers. ``capture_channel`` and ``capture_generation`` are the slot
latch. The outputs come straight from flops and are valid only in the pulse cycle.

A latch at position 0 sees the state loaded from the context, which is the state after
sample 511 of the previous block. No extra sequencing is needed at the end of a slot,
because position 511 is captured before its advance like any other sample. The
capture never touches the sample pipeline or the store, so it cannot stall the engine.

Code generator step
-------------------

``ml_cgen_step`` makes one composite chip from a generator state and a profile, steps 1
to 5 of the code generator in the interface specification, and in Weil mode the chip
rule of the Weil section with the overlay in LFSR 0 and 1 and counter 0. It is purely combinational.
``ml_cgen`` uses one instance per prompt advance. The four last-count inputs must be
derived from ``step_profile``, and ``ml_cgen`` registers them with it. LFSR k sits at bits 27k and up of ``step_lfsr_in``, ``step_lfsr_out`` and
``step_init``, in the order of context word 5.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``step_profile``
     - in
     - 289
     - one profile of ``profile_bus`` (``ml_profile.vh``), Weil fields unused
   * - ``step_init``
     - in
     - 81
     - initial states of LFSR 0 to 2 (lanes INIT0, INIT1 and INIT2)
   * - ``step_ms_last``
     - in
     - 14
     - ``ms_chips - 1`` of the profile
   * - ``step_short_last0``, ``step_short_last1``, ``step_short_last2``
     - in
     - 20, 14, 13
     - short-cycle count of LFSR k minus 1, used only when the count is not 0
   * - ``step_lfsr_in``, ``step_lfsr_out``
     - in, out
     - 81
     - LFSR states
   * - ``step_count0_in``, ``step_count0_out``
     - in, out
     - 20
     - short-cycle counter of LFSR 0
   * - ``step_count1_in``, ``step_count1_out``
     - in, out
     - 14
     - short-cycle counter of LFSR 1
   * - ``step_count2_in``, ``step_count2_out``
     - in, out
     - 13
     - short-cycle counter of LFSR 2
   * - ``step_ms_chip_in``, ``step_ms_chip_out``
     - in, out
     - 14
     - generator millisecond count M
   * - ``step_parity_in``, ``step_parity_out``
     - in, out
     - 1
     - slot parity P
   * - ``step_sec_index0_in``, ``step_sec_index0_out``
     - in, out
     - 5
     - secondary index of the data arm
   * - ``step_sec_index1_in``, ``step_sec_index1_out``
     - in, out
     - 5
     - secondary index of the pilot arm
   * - ``step_window_in``, ``step_window_out``
     - in, out
     - 25
     - chip window, entry k at bits 5k and up, new chip enters at entry 4
   * - ``step_weil``, ``step_weil_arms``
     - in
     - 1, 2
     - Weil mode and the Weil arms of the profile
   * - ``step_weil_chip``, ``step_weil_zero``
     - in
     - 2, 1
     - Weil chip of each arm for the new chip, new chip is chip 0
   * - ``step_overlay_select``, ``step_overlay_setup``
     - in
     - 2, 44
     - overlay select, bits 21:0 of INIT0 and INIT1 (initial state and taps)
   * - ``step_overlay_last``, ``step_overlay_cut``
     - in
     - 11, 1
     - overlay length minus 1, overlay length not 0
   * - ``step_entry_take``, ``step_entry_state``, ``step_entry_count``
     - in
     - 1, 22, 11
     - overlay entry installed at this step, its states and count

Port additions
--------------

``ml_corr`` has these ports beyond the engine port of the unit boundaries.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``eng_generation``
     - in
     - 4
     - channel generation, valid with ``eng_slot_start``, copied into every dump of the
       slot
   * - ``latch_armed``, ``latch_block``, ``latch_position``
     - in
     - 1, 32, 9
     - measurement latch from ``ml_time``, sampled at ``eng_slot_start``
   * - ``capture_valid``
     - out
     - 1
     - capture pulse, two cycles after the latch sample is accepted
   * - ``capture_channel``, ``capture_generation``
     - out
     - 5, 4
     - channel and generation of the slot
   * - ``capture_data``
     - out
     - 128
     - chip count 31:0, code fraction 63:32, whole cycles 95:64, carrier phase 127:96,
       all from before the advance of the latch sample
   * - ``table_reg_request``, ``ureg_write``, ``ureg_address``, ``ureg_write_data``
     - in
     - 1, 1, 16, 32
     - table page access on the unit register bus, page offset in address bits 7:0
   * - ``table_reg_done``, ``table_reg_error``, ``table_reg_read_data``
     - out
     - 1, 1, 32
     - answer of the table page
   * - ``table_busy``
     - in
     - 1
     - ``sched_weil_busy`` of the band, refuses table writes

Flop count
----------

Counted by ``make elab`` (yosys after ``proc``, per module). Before the Weil generator,
the table and the subcarriers each engine counted 3,200, so the L1 engine grew by 910
flops and the L2 and L5 engines by 82 each, 1,074 for the three.

.. list-table::
   :header-rows: 1

   * - Block
     - L1 engine
     - L2 and L5 engines
   * - ``ml_cgen`` (profile, initial states, last counts, generator state, CL entry,
       window chips and TMBOC flags, Weil profile fields, overlay entry state 1)
     - 686
     - 586
   * - ``ml_cgen_weil`` (arm parameters, prime pipeline, code index and slot, pad,
       fetch tags, prime chips)
     - 203
     - none
   * - ``ml_cgen_weil_stream``, 4 of 80 (pointer, current and next word, two requests)
     - 320
     - none
   * - ``ml_corr_table`` (page state, index, answer, other half, copy of words 0 and 1)
     - 142
     - none
   * - ``ml_corr_lane``, 8 (the L1 lanes keep q and the subcarrier sign)
     - 960
     - 896
   * - ``ml_corr_dump``
     - 1,032
     - 1,032
   * - ``ml_corr_nco`` (with the code move)
     - 250
     - 250
   * - ``ml_corr`` and ``ml_corr_record`` own logic (with stage 6)
     - 517
     - 518
   * - ``ml_corr`` with ``ml_cgen``
     - 4,110
     - 3,282

Verification
------------

``dv/sva/ml_corr_checker.sv`` is bound into every ``ml_corr``. It checks sample order at
the port and at the accumulators, that the chip count and fraction together equal the
loaded code phase plus the code rate once per sample, at most one dump per slot, beat
order, that a capture never hits a full holding register, and accumulator headroom (a
product of at most 48, no overflow, and at most 48 per sample over an integration of up
to 409,200 samples). For the measurement capture it checks one pulse in a slot over the
latch block, two cycles after the latch sample, with the slot's channel, and that the
captured chip count and fraction equal the loaded code phase plus the code rate once
per earlier sample.

The engine testbench in ``dv/unit/engine`` compares every capture with the engine model
in its latch test. Each block gets a latch position, 0 and 511 in a quarter of the
blocks each, and some slots are armed for another block. The latch inputs are
scrambled after the slot start. The other engine tests leave the latch disarmed and
expect no capture.

The CL test (``+test=cl``) slews an L2C channel at sixteen times the nominal code rate to
a few hundred chips before a CM epoch and sends a CL entry with each of four slots. The
entry names the slot's epoch count, or one less or one more. Stored words and dumps are
compared with the model. The test requires exactly one install mark, in the slot whose
stored CM counter wrapped, when the entry names the slot's count, and none otherwise.
After the epoch the CL counter must equal 10,230 j (or 10,230 without an install) plus
the CM counter less the parity, and LFSR 0 must equal that many Galois steps from its
initial state. Cases 0 and 1 use phases 0 and 74.

``ml_corr_checker.sv`` also holds two checkers of the Weil logic. One is bound into
every ``ml_cgen_weil_stream`` and fails when a stream steps before its current word has
arrived or crosses into a next word that has not. The other is bound into
``ml_corr_table`` and fails on a page request while an access is open or an access not
answered within 64 cycles. The engine checker fails when a sample reaches the
generator before the Weil prime ends.

The Weil test (``engine_weil1`` and ``engine_weil2``, ``dv/unit/engine/ml_corr_weil_tb.sv``)
runs the L1 engine with the scheduler's slot timeline and compares every stored phase,
rate, window sign, word 5 and accumulator with a model written in the testbench from
the interface specification. The model computes the Legendre sequence of N itself,
forms Weil chips, pads, subcarrier signs at each correlator's position with a random
dither shift, overlay steps and entries, and accumulates random samples. The table is loaded and read back through the table page, and a write
while busy must be refused with the index and the word unchanged. The cases are:

- N = 10,223 and N = 1,031 with insertion indices 1 and N on both arms, across the code
  end at 0.9 and 0.94 chip a sample,
- entry 0 at every place from seven chips before the pad to eight after it when the
  context loads,
- a slow code that puts every correlator at every position q in the chip, with every q
  required for BOC(1,1), BOC(6,1) and BOC(1,1)-only references,
- code moves ahead and back on promoted updates,
- N = 251 with the overlay cut at 3, the overlay without a cut and an overlay entry
  installed at chip 0.

Moving the first sample one cycle earlier makes the engine checker fail, so the prime
rule of *Weil prime* is exact.

The bring-up testbench in ``dv/unit/corr_bringup`` plays generated slots into the
engine with random idle cycles and compares every dump record, every stored word and
every promotion pulse. ``corr_vectors.py`` writes the vectors from its own engine model,
which follows the specification sample by sample and takes the epoch dump at the epoch
sample. The vectors cover a C/A-like, an L5-like and an L2C-like profile, every
correlator kind, dither shifts 0, 1, 2, 3, 5 and 8, late, on-time, replaced and future NCO updates,
overruns, a second activation, gap and blank samples, block numbers that wrap at 16 bits,
and an epoch made by sample 511. One channel carries its own code at zero Doppler, and
its prompt sums are 6 N in-phase and -3 N in quadrature for N samples of amplitude 3.
