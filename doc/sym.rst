Symbol path
===========

The symbol path (``ml_sym``) takes one soft value at a time from the loop processor and
runs it to completion before it raises ``soft_ready`` again. A value reads its channel's
state from SRAM, is placed by epoch, updates the bit or symbol being formed and, when a
pair of symbols is complete, starts one step of the shared Viterbi decoder. The state is
written back at the end. Values arrive at most a few hundred thousand times a second, and
a value takes between 9 and 65 cycles, so one value in flight is enough and the design
stays small. The decoder step itself is pipelined and never waits on a search.

The unit has these parts:

* ``ml_sym_job``, the sequencer and its work words,
* ``ml_sym_calc``, the arithmetic of the sequencer: checks, placement, bit sync and
  secondary alignment, decoder statistics, decisions and the record payload,
* ``ml_sym_state``, the two channel state RAMs,
* ``ml_sym_viterbi``, the decoder step with its metric and decision RAMs,
* ``ml_sym_regs``, the register page, the settings sampled for a value, the counters and
  the per-channel configuration and status arrays,
* ``ml_sym_generations``, the copy of the schedulers' generations.

Sequencer
---------

A value goes through the following states. The numbers are cycles.

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - Work
   * - CHECK
     - 1
     - invalid channel and generation check, configuration read, settings sampled
   * - LOAD0, LOAD1
     - 2
     - words 0 and 2, then words 1 and 3, from the two state RAMs
   * - PREP
     - 1
     - mode and kind check, fresh or stale state, epoch distance
   * - PLACE
     - 1 a placed value
     - histogram, secondary match or sum, one per zero value and one for the value
   * - SYMBOL, QUANT
     - 2
     - magnitude and quantization of a finished symbol, or of an L1C soft symbol
   * - PAIR, STEP
     - 1 + decoder
     - first symbol held, or a decoder step started and awaited
   * - APPEND
     - 1
     - one decoded bit or one soft symbol into the record buffer
   * - WINDOW
     - 1
     - end of a message window
   * - RECORD
     - 4
     - one record, beat 0 built from the work words, beats 1 to 3 zero
   * - WRITE0, WRITE1
     - 2
     - state back to SRAM and the status array

A C/A value with 1 ms dumps raises ``soft_ready`` again 9 cycles after it was taken. The
longest value measured in ``sym_throughput`` took 65 cycles, one that completes a decoder
step with traceback. The settings (polynomials, thresholds, windows and the secondary code) are
sampled in ``ml_sym_regs`` in the CHECK cycle, so a register write never changes them
halfway through a value. The magnitude sum a message window needs, ``MESSAGE_LEVEL`` x
``MESSAGE_STEPS``, is multiplied out as it is sampled, and the WINDOW cycle only compares
it with the sum.

L1C soft symbols
----------------

Mode 5 reuses the path of an L5 symbol with 10 ms dumps up to QUANT. QUANT then keeps a
7-bit magnitude, min(\|S\| >> shift, 127), beside the sign, and goes straight to
APPEND. APPEND negates the magnitude when the sign is set and writes the byte into word 2
at the slot given by the record count, so the shift and the negation sit in different
cycles. Word 2 carries the decoder fields in modes 2 and 3 and the histogram in mode 1,
and in mode 5 it holds the eight symbols of the record being filled. The record count and
record epoch in word 1 work as for bits, except that the count wraps at 8. Nothing else
of the state is used. An L1C value raises ``soft_ready`` again 12 cycles after it was
taken, or 16 when it fills a record, and every zero value placed before it adds 5 (PLACE
to NEXT), or 9 when it fills a record.

Decoder step
------------

A step reads the eight 64-bit words of the channel's old metrics from one bank and writes
the new metrics to the other, chosen by the parity of the decision pointer. Each word
feeds four butterflies. The add-compare-select stage is registered after the SRAM output
register, and a two-level minimum tree follows it. Candidates compare as (metric, state),
so the lowest state wins a tie whatever order the words arrive in.

The new metrics of two consecutive words fill one low word and one high word, which are
written in the two cycles that follow. A hold register carries the high word. The read
and write banks are different macros, so a step reads one word a cycle without a
conflict.

After the last word the decision word (64 bits) is written to the decision RAM, and the
traceback reads the 31 previous decision words one a cycle. Addresses do not depend on
the state, so the reads are issued back to back and the state follows one cycle behind
the SRAM output register. A step takes 15 cycles from start to done without traceback
and 50 with it.

Confirmed bits
--------------

A decoded bit comes from a traceback through the 31 steps after its own, so it is only
known to be right once the message window in which it leaves the decoder has passed.
We mark such bits rather than hold them, because holding them would need up to a
window of bits (256) per channel, far more than the channel state has room for. Every
decoded record gives the number of its last bits that left the decoder since the last
window end, and the message detection record that ends the window says whether it
passed.

The count lives in state word 2 next to the window fields. It restarts with the record
buffer, grows by one for every decoder bit appended and goes to zero at every window
end, because a pass confirms the whole buffer and a failure discards it. Symbol signs
leave it at zero. In C/A mode the same bits hold the histogram, so C/A appends never
touch it and C/A records carry zero.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Macro
     - Address
     - Contents
   * - state A
     - 256x64 single port
     - word (0, 1), channel index
     - word 0: generation, mode, epoch, phase, sync, signs, sum. Word 1: bit buffer,
       record epoch, held symbol, step count
   * - state B
     - 256x64 single port
     - word (2, 3), channel index
     - word 2: normalization, pointer, message window, result, unconfirmed count, or the
       L1C soft symbols. Words 2 and 3: C/A histogram. Word 3: L2 power sums
   * - metrics
     - 4 x 256x64 single port
     - bank and slot bit 5 select the macro, slot bits 4:0 and word
     - 64 metrics of 8 bits a slot and bank
   * - decisions
     - 2 x 2048x39 single port
     - slot, step mod 32
     - 64 decisions a step, 32 bits in each macro
   * - configuration
     - 3 x 32x46 1R1W
     - channel, one macro a band
     - mode, short flag, shift
   * - status
     - 3 x 32x46 1R1W
     - channel, one macro a band
     - status bits and the generation they belong to
   * - generations
     - 3 x 32x46 1R1W
     - channel, one macro a band
     - present generation of the channel

The decoder slot is the L5 flag and the channel, so L2 channels use slots 0 to 23 and L5
channels 32 to 55. The configuration and status arrays are split by band so that their
clear after reset takes 32 cycles and a register access never waits longer than 40. The
state RAM clear writes word 0 of all 128 channel indices and holds ``soft_ready`` low for
128 cycles.

Generations
-----------

The copy of the generations lives in three 32x46 register files, one a band, so the
three bands' events each have their own write port. A value reads its channel's word in
the cycle it is taken (``soft_valid`` and ``soft_ready``), addressed straight from
``soft_data``, and CHECK compares the registered output. An event in that same cycle is
not in the output yet, so its generation is carried in a register and used instead. This
keeps the rule that a value taken with an event for its channel is checked against the
new generation.

``SYM_STATUS`` reads the same port in its decode cycle. A value taken in that cycle has
the port, and the register read waits one cycle.

After reset a clear writes generation 0 to channel k of every band in cycle k, and it has
the write ports to itself for those 24 cycles. No event can arrive meanwhile, because the
schedulers take no command in the first 32 cycles after reset (``ML_GEN_CLEAR_CYCLES``)
and every generation change comes from a command. Nothing reads the copy that early
either, since ``soft_ready`` waits for the 128 cycles of the state clear and
``SYM_STATUS`` for the 32 cycles of the array clear.

Throughput
----------

The figure is 48 channels at 100 symbols/s with ten times margin, 48,000 symbols/s. In
``sym_throughput`` the 48 coded channels (24 L2C CM and 24 L5 at one value a symbol)
present symbols back to back. We measured 7,680 symbols in 242,496 cycles, 31.6 cycles a
symbol and 63 cycles a decoder step with its two symbols. At 531.96 MHz that is
16.8 million symbols/s, 351 times the figure.

Flip-flops
----------

``make elab`` gives 1,295 flop bits for ``ml_sym`` and 28 bits in flop arrays, 1,323 in
all against the budget of 2,000. The L1C mode added the 7-bit soft magnitude.

.. list-table::
   :header-rows: 1

   * - Part
     - Flop bits
   * - generation clear and read override
     - 13
   * - sequencer (input, four work words, symbol, soft magnitude, records)
     - 421
   * - decoder (read register, results, holds, decisions, minimum)
     - 485 + 28
   * - registers, sampled settings and counters
     - 376

Verification
------------

``ml_sym_tb`` drives soft values, generation events and register accesses, and checks
every record against ``ml_sym_model`` in order. The L1C test uses a reference of its
own, written from the specification, because the model has no mode 5. The model is written from the
specification with its own Viterbi decoder over all 64 states. The testbench also
encodes its messages with an encoder of its own and checks the decoded bits against the
message. The model counts the unconfirmed bits of decoded records and sets the passed
bit of message records, and the testbench also checks both with a rule of its own written
in epochs (a bit is confirmed when it left the decoder no later than the last message
record of its channel). Counters, interrupt events and stale events are compared at the
end of every test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``sym_viterbi``
     - 15 channels of random messages with noise, lost values and weak symbols, and a
       new quantization shift on two channels while they decode. Bit exact to the model
       and error free where the signal allows
   * - ``sym_viterbi_poly``
     - the same with random generator polynomials
   * - ``sym_viterbi_backpressure``
     - the same with gaps in ``soft_valid`` and ``sym_record_ready`` low 30% of the time
   * - ``sym_bit_sync``
     - C/A bit sync on L1 and L2 at random bit offsets, bits checked against the data
   * - ``sym_lost_value``
     - one lost value each on C/A, L5 with the secondary code and L2C CM, counted once
       as erased with no shift of later bits
   * - ``sym_detect_l2``
     - L2C, then C/A appearing on L2 in the middle of the track, and two windows exactly
       at the ratio of two
   * - ``sym_coded_uncoded``
     - an uncoded message, a coded message one symbol out of phase, one in phase and a
       channel with every symbol erased
   * - ``sym_stale``
     - stale values, a value and an event in the same cycle, an event during a value,
       stale state
   * - ``sym_registers``
     - reset values, every SYM_DETECT field read back, SLVERR, refused configurations,
       reset in mid-traffic and an access in the first cycle after it
   * - ``sym_throughput``
     - the throughput figure above
   * - ``sym_unconfirmed``
     - coded channels started out of pair phase (CM and L5 with 1 ms dumps), a symbol
       lost without a gap in the epochs just after a window, and a channel disabled in
       the middle of a window, with windows of 63 steps so that one ends on the step that
       fills a record. Every decoder record is checked bit by bit against the message:
       a bit not marked unconfirmed must be right, and a record out of pair phase must be
       unconfirmed throughout
   * - ``sym_message_level``
     - clean coded messages whose first window has no growth and a known magnitude sum:
       a sum of half the limit fails at level 4 and passes at level 0, a sum exactly at
       the limit passes and one below it fails, also for a window length of 0 (256 steps)
   * - ``sym_l1c``
     - mode 5 on seven L1 channels at shifts 0 to 12 with lost values, values at both
       ends of the range, a repeated and a late value, a gap of nine epochs and one of
       exactly eight, other kinds on an L1C channel, a generation change in the middle of
       a record with stale values after it, a value and an event in one cycle, and the
       mode switched off and on. Records and counters are checked against an L1C
       reference in the testbench instead of the model, and every symbol also against
       the value sent at its epoch, 0 where the value was lost

The bound checker ``ml_sym_checker`` covers the register bus (one done a request within
64 cycles), the soft value handshake, record beats in order with zero tails, and the
decoder's metric bound of 112 and its bank separation. It keeps its own count of decoder
steps for each channel since its last message record, and asserts that a decoder record
marks exactly that many bits unconfirmed (all 32 from 32 steps on), that other records
mark none, and that the passed bit of a message record follows from its sums and the
sampled limit. It also asserts that the generation clear ends 24 cycles after reset and
sees neither an event nor a read.

Limits
------

* Only the started dump's value is missing from the epoch count, so the loop processor
  must not pass it. Its epoch field holds the start block.
* A reset of the channel state (resync, new mode or short flag) drops the open message
  window without a record, so its unconfirmed bits are never decided.
* A tie between two transition bins is broken by arrival, because the first bin to reach
  the threshold wins.
