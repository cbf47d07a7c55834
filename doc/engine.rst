Tracking engine
===============

Each band has one ``ml_corr`` with one ``ml_cgen`` inside it. The engine holds the
working set of exactly one channel in flops. The scheduler loads context words 0 to 9
at the start of the channel's slot, streams the 512 samples of the block and reads
words 3 to 9 back when ``eng_drained`` is high. Nothing of a channel stays in the engine
after its store, and the engine holds no RAM.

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
   * - ``ml_cgen``
     - generator state, the channel's profile and initial states, one ``ml_cgen_step``
   * - ``ml_cgen_step``
     - one composite chip, combinational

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
     - per correlator: reference from the window snapshot, products with yI and yQ
   * - 5
     - ``corr_*_s5``, ``lane_*_s5``
     - 27-bit accumulation, gap and blank counts, dump capture and clear

``eng_drained`` is high when no valid bit is set in stages 1 to 5 and no sample is
offered on the port. It rises six cycles after the last sample is accepted. The dump of
an epoch made by sample 511 is captured in stage 5 of that sample, so it is already in
a holding register when ``eng_drained`` rises.

Context words are written straight into the working registers from ``eng_load_data``
through a two-way select, and a sample is registered once before it enters stage 1.
The first sample may therefore follow the load of word 9 in the next cycle.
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

We placed the engine on ASAP7 RVT at the slow corner with a 1.88 ns clock (yosys and
abc mapping with the platform's don't-use cells, global placement, ``repair_design`` and
``repair_timing``, ideal clock, 200 ps port delays). It meets timing with 342 ps of
slack. The worst path is the profile fetch, from the registered profile index through
the bus select and the ``ms_chips - 1`` decrement. The profile is fetched in the cycle
after word 0 from a registered index, because selecting it straight from
``eng_load_data`` left no slack.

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

CL install
----------

The scheduler may load index 10 in the cycle after ``eng_slot_start``, before word 0.
It carries the band's CL entry (LFSR 0 in bits 26:0, counter 0 in 50:32, epoch E in
79:64), and ``ml_cgen`` keeps LFSR 0 and counter 0 while ``ml_corr`` keeps E. When word
8 loads, the entry is armed if the epoch count after activation equals E. The slot start
clears the entry, the arm and the install mark, so an entry lives for one slot only.

While armed, the generator step that clocks LFSR 1 with counter 1 at 0 writes the entry
into LFSR 0 and counter 0 instead of their stepped values. On L2C that is the first CM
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
to 5 of the code generator in the interface specification. It is purely combinational.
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
     - 216
     - one profile of ``profile_bus`` (``ml_profile.vh``)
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

Flop count
----------

Counted with yosys after ``proc``, ``flatten`` and ``opt_dff``, per band. The elaboration
check counts 3,200 for ``ml_corr`` because it keeps constant and duplicate bits, such as
the record type and band in both holding registers.

.. list-table::
   :header-rows: 1

   * - Block
     - Flops
   * - ``ml_cgen`` (profile 216, initial states 81, last counts 61, generator state 178,
       fetch 3)
     - 539
   * - ``ml_corr_dump`` (two records of 506 variable bits, raw-log bits, control)
     - 1,032
   * - ``ml_corr_lane``, 8 of 90 (accumulators 54, products 16, settings 13, gate 7)
     - 720
   * - ``ml_corr_nco``
     - 246
   * - ``ml_corr`` and ``ml_corr_record`` own logic (settings, flags, counts, pipeline,
       store register)
     - 386
   * - measurement capture (slot flag, position, phase and fraction, pulse)
     - 75
   * - CL install (LFSR 0 27, counter 0 20 in ``ml_cgen``, epoch 16, ready, arm and
       mark in ``ml_corr_record``)
     - 66
   * - ``ml_corr`` with ``ml_cgen``
     - 3,064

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

The bring-up testbench in ``dv/unit/corr_bringup`` plays generated slots into the
engine with random idle cycles and compares every dump record, every stored word and
every promotion pulse. ``corr_vectors.py`` writes the vectors from its own engine model,
which follows the specification sample by sample and takes the epoch dump at the epoch
sample. The vectors cover a C/A-like, an L5-like and an L2C-like profile, every
correlator kind, dither shifts 0, 1, 2, 3, 5 and 8, late, on-time, replaced and future NCO updates,
overruns, a second activation, gap and blank samples, block numbers that wrap at 16 bits,
and an epoch made by sample 511. One channel carries its own code at zero Doppler, and
its prompt sums are 6 N in-phase and -3 N in quadrature for N samples of amplitude 3.
