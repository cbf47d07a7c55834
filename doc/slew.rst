Slew engine
===========

Each band has one ``ml_cgen_slew``. It holds one parked channel's context while it runs
INIT or SLEW, and it advances the code state by up to eight composite chips a cycle with
the same result as that many single prompt advances of the engine. The scheduler loads
words 0 to 9, pulses ``slew_start``, waits for ``slew_done`` and stores words 3 to 9 back.

It also computes the CL state of a CL phase request, for a parked or an active channel.
This is an INIT whose fill takes 20,460 j chips instead of five, and the scheduler reads
only word 5 back into its CL entry. Nothing is written to the context, so the engine can
track the channel meanwhile. The overlay state of an overlay phase request is computed in
the same way, by clocking the two overlay LFSRs k times.

On a profile in Weil mode INIT and SLEW keep the LFSRs still and step the code index, the
TMBOC slot and the overlay instead (see *Weil mode* below). Everything else, the
millisecond count, parity, secondary indices, window shift and dump millisecond count,
runs as in LFSR mode.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``profile_bus``
     - in
     - 4 x 289
     - active profiles, sampled for the channel's profile in the ``slew_start`` cycle
   * - ``slew_load_valid``, ``slew_load_index``, ``slew_load_data``
     - in
     - 1, 4, 128
     - context words 0 to 9, at most one a cycle, only while ``slew_busy`` is low
   * - ``slew_start``
     - in
     - 1
     - one-cycle pulse, taken only while ``slew_busy`` is low
   * - ``slew_init``, ``slew_channel``, ``slew_count``, ``slew_args``
     - in
     - 1, 5, 24, 96
     - operation, valid with ``slew_start``. With ``slew_init`` high, bit 23 of
       ``slew_count`` selects the CL computation and bits 22:0 give its chips. Bits 23
       and 22 both set select the overlay computation for bit k in bits 10:0
   * - ``slew_busy``
     - out
     - 1
     - high from the cycle after ``slew_start`` up to and including the ``slew_done`` cycle
   * - ``slew_done``
     - out
     - 1
     - one-cycle pulse, the words hold the result from the next cycle
   * - ``slew_store_request``, ``slew_store_index``
     - in
     - 1, 4
     - word 3 to 9 wanted, only while ``slew_busy`` is low
   * - ``slew_store_data``
     - out
     - 128
     - the requested word, in the cycle after the request

A store request must not share its cycle with a load or a start, because the data is read
from the word registers one cycle after the request.

Sequence
--------

The engine has four states (idle, setup, step and finish).

- In idle, loads write the word registers. Word 0 gives the profile, the dump period and
  the initial states of LFSRs 0 and 1, and word 2 gives the initial state of LFSR 2 and the
  pending rates.
- In the ``slew_start`` cycle the selected profile is copied, so a profile commit during a
  long slew changes nothing. INIT writes every engine-owned word from the arguments, the
  pending rates and the dither seed, with the generator reset (LFSRs at their initial
  states, and counters, millisecond count, parity, secondary indices, window and flags at
  0).
- In setup the distances below are formed from the counters and the profile, and the rate
  is chosen. SLEW adds N to the integrated chip count here, from the registered count,
  so the 32-bit add starts at a flop and not at the ``slew_count`` port.
- Each step cycle takes min(8, remaining) chips. INIT takes five chips without prompt
  checks, which leaves the prompt on chip 2 and the millisecond count at 5. The CL
  computation takes its 20,460 j chips in the same way, from the same reset.
- In finish, which is the ``slew_done`` cycle, the short-cycle counters are rebuilt from the
  distances.

The cycle counts below are counted from the ``slew_start`` cycle to the ``slew_done`` cycle,
which is 2 + ceil(N / 8) for SLEW N, 3 for INIT and 2 + ceil(20,460 j / 8) for CL
phase j.

.. list-table::
   :header-rows: 1

   * - Operation
     - Cycles
   * - SLEW 0
     - 2
   * - SLEW 1, 7 or 8
     - 3
   * - SLEW 9
     - 4
   * - SLEW 10,230
     - 1,281
   * - SLEW 767,250
     - 95,909
   * - SLEW 16,777,215
     - 2,097,154
   * - INIT
     - 3
   * - CL phase 0
     - 2
   * - CL phase 74
     - 189,257
   * - overlay bit 0
     - 2
   * - overlay bit 1,799
     - 227

The Weil-mode rows of ``dv/unit/slew`` check the same count for SLEW on an L1C profile
and for the overlay computation, which takes 2 + ceil(k / 8) cycles.

Eight-chip datapath
-------------------

``ml_cgen_slew_step`` takes the chip count of the cycle (0 to 8) and produces the whole
next code state. One ``ml_cgen_slew_lfsr`` per LFSR chains eight Galois steps, each of
which holds, steps or reloads the register. The only loop-carried logic is this chain and
the window shift behind it.

Every decision that steers the chain is made one cycle ahead and registered. While a
cycle runs, the step also works out the schedule of the next one from the next chip
count, parity and distances (the values about to be written to their registers). In the
setup state the same logic takes the distances formed there, so the first step cycle is
ready without an extra cycle. The schedule is 0 whenever the next chip count is 0, which
keeps it at 0 outside the step state.

- The sub-step enables are a thermometer code of the chip count. The window shift is
  picked by a one-hot select made from them, so the chips that leave the LFSR chains last
  pass a single OR gate.
- Slot parity is constant over a full cycle, because eight is even. The clocks before each
  sub-step therefore depend only on the parity and the slot mask.
- A short-cycle reload is due at clock d of the cycle when the distance is d and below 8.
  We compare the low three bits against a constant, instead of incrementing and comparing
  a 20-bit counter eight times.
- The millisecond ends at sub-step d when its distance is d. That sub-step restarts the
  LFSRs with the restart bit, advances the secondary indices and sets the start mark of
  the next chip. A short-cycle hit after a restart in the same cycle is suppressed,
  because the restart made the old distance stale.
- The secondary code bit is looked up for the current index and the next one, and each
  sub-step picks one depending on whether the millisecond has ended before it.
- The new window is entries k to k + 4 of the old window followed by the k new chips.
- The prompt after sub-step j is entry j + 3 of that chain. The dump millisecond count
  takes at most three increments a cycle, two for old window entries (which may carry any
  mark) and one for the new chips.

This works because no millisecond and no short cycle ends twice in eight chips. A profile
with ``ms_chips`` from 1 to 7, or a clocked LFSR with a short-cycle count from 1 to 7, is
run at one chip a cycle instead. No signal of this block needs that.

Weil mode
---------

A profile is in Weil mode when either bit of its Weil arm field is set. The slew engine
never reads the Legendre table. It keeps the window as signs, which the engine turns into
references when it loads the context, so it only has to know where the code period
starts. The step therefore follows the index of the next chip it makes, G = T + 5 modulo
N + 7, instead of T.

- At the start, G is picked from T + 5 and T + 5 - (N + 7), formed side by side, by the
  sign of the second. The setup cycle forms the distance N + 6 - G, the chips before the
  one with index N + 6.
- The index wraps at sub-step d when the distance is d and below the chip count. The chip
  made after it is chip 0, and so is sub-step 0 when G is 0. With N + 7 of at least 8 at
  most one chip 0 falls in a cycle. A shorter code runs one chip a cycle.
- At chip 0 the overlay is clocked once: both LFSRs take the Galois step of their own taps
  from INIT0 and INIT1 bits 21:11, or their initial states (bits 10:0) and count 0 when
  the count plus one equals the profile's overlay length. The chips before that sub-step
  use the old overlay bit, the others the new one.
- Each arm's sign is the secondary code bit as in LFSR mode, XORed on the pilot with the
  overlay bit of the selected LFSRs. An arm whose slot mask bit is clear, or that is not
  a Weil arm, gets 00.
- The TMBOC slot of entry 0 adds the chip count modulo 33. A slot at or above 33 runs on
  to its 6-bit wrap, like a millisecond count at or above ``ms_chips``.
- The finish cycle writes T = G - 5, or G + N + 2 when G is below 5.

In Weil mode word 5 holds the overlay states, T, the slot and the overlay count, and the
slew engine writes every other bit of the word as 0. The LFSR clock and reload schedules
are held at 0, so the LFSR chains pass their input through.

INIT on a Weil profile starts the fill at G = 0 and slot 28, with the overlay at its
initial states and count 0. The five fill chips are chips 0 to 4 and the fill does not
clock the overlay, so the result is T = 0, slot 0 and the overlay at bit 0, with the
prompt on chip 2.

The overlay computation for bit k (bits 23 and 22 of ``slew_count``) resets the overlay
to its initial states and applies up to eight Galois steps a cycle, one per enabled
sub-step, with the count increased by the chips of the cycle. The request checks keep k
below a nonzero overlay length, so the cut never falls inside the computation. The
result is left in word 5 in the Weil layout, where the scheduler takes overlay LFSR 0
from bits 10:0, the count from bits 91:81 and overlay LFSR 1 from bits 37:27.

Step registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``slew_distance0_s1`` to ``slew_distance2_s1``
     - 20, 14, 13
     - clocks of LFSR k before its reload clock, L_k - 1 - counter modulo the counter width
   * - ``slew_ms_distance_s1``
     - 14
     - chips before the one that ends the millisecond, ``ms_chips`` - 1 - M modulo 2^14
   * - ``slew_remaining_s1``
     - 24
     - chips still to take
   * - ``slew_chips_s1``
     - 4
     - chips of the cycle, 0 outside the step state
   * - ``slew_chip_on_s1``
     - 8
     - sub-steps taken in the cycle
   * - ``slew_ms_end_s1``
     - 8
     - sub-step that ends the millisecond, at most one
   * - ``slew_clocked_s1``, ``slew_reload_s1``
     - 3 x 8, 3 x 8
     - sub-steps that clock or reload each LFSR
   * - ``slew_weil_index_s1``
     - 14
     - G, index of the next chip made in Weil mode
   * - ``slew_weil_distance_s1``
     - 14
     - chips before the chip of index N + 6
   * - ``slew_weil_length_s1``
     - 15
     - N + 7, taken at the start

After a reload or restart a distance restarts from L_k - 1 less the clocks that followed
it in the cycle, otherwise it drops by the clocks of the cycle. Each update subtracts at
most 8, so the upper bits are decremented in parallel and picked by the borrow from the low
four bits. The modular form also covers a counter at or above its short-cycle count, and a
millisecond count at or above ``ms_chips`` runs on to its 14-bit wrap and marks the chip
after it, as the engine does. A secondary index past bit 19 reads as 0.

Registers and timing
--------------------

.. list-table::
   :header-rows: 1

   * - Group
     - Flops
   * - words 3 to 9
     - 896
   * - profile copy
     - 211
   * - initial states, pending rates, profile select and dump period
     - 152
   * - distances, remaining and chip counts
     - 89
   * - sub-step schedule
     - 64
   * - state, store select and flags
     - 11
   * - total, one band
     - 1,423

The table counts Yosys flops before Weil mode. The profile copy keeps only the fields the
step reads, so of the wider profile bus only the Weil arm, overlay select and overlay
length fields are added. Elaboration of ``ml_cgen_slew`` alone with ``scripts/elab.sh``,
the script of ``make elab``, counts 1,541 flop bits in one band against 1,501 before Weil
mode.

We measure timing on ``ml_cgen_slew`` alone with the OpenROAD flow on the ASAP7 slow
corner (RVT, SS libraries). The flow runs hierarchical Yosys synthesis without ABC and
the floorplan stage with its gate sizing and buffering, with ideal clocks and no wires.
The constraints hold only the core clock on ``clk`` at 1,879.8 ps, with input and output
delays of 30 % of the period. Synthesis gives 1,430 flops.

.. list-table::
   :header-rows: 1

   * - Version
     - Worst slack
     - Worst path
   * - enables decoded from the chip count
     - -85 ps
     - chip count, enable and millisecond end decode, LFSR 2 chain, window
   * - registered schedule
     - +255 ps
     - LFSR 0 clocks, distance update, next reload decision

With the schedule registered, the LFSR chains start at flops and the window closes with
more margin than the distance loop. The distance loop runs from the registered clocks
through the popcount and the small subtraction to the near test of the next distance.
If placement and wires need more, the near test can be formed from the borrow and the
upper bits before the subtraction finishes.

For Weil mode we ran only the synthesis step of the same flow (``syn/config.mk`` with
``UNIT=cgen_slew``, the first step of ``make pnr-cgen_slew``) and ``syn/report_timing.tcl``
on it, ideal clocks and no wires. The worst setup slack is +252.3 ps against +257.8 ps
for the unit before Weil mode under the same step, both on the next reload decision of
LFSR 0, with 1,490 flip-flops against 1,503. With the integrated chip count still added in
the start cycle, the input path from ``slew_count`` through that 32-bit add fell to
+120.2 ps, which is why the add now sits in the setup cycle. Layout was not rerun.

Verification
------------

The unit test ``dv/unit/slew`` compares every stored word against a chip-by-chip model of
the specification. It covers the four profiles of the profile table with its own primitive
polynomials (checked for maximal length at start), random starting states, random N, and
slews placed across the L5 restart at 10,230, the CM and CL short cycles and an L5 restart
just ahead of a due XA reload. CL phases 0, 74 and six random ones are run on the L2C
profile. Word 5 is compared with the chip model, and LFSR 0 also with 10,230 j plain Galois
steps from its initial state, with counter 0 at 10,230 j. Random profiles exercise the one-chip rate and counters or
millisecond counts outside their range. The bound checker ``ml_cgen_slew_checker`` covers
the busy and done protocol, the store rules and the integrated chip count.

The Weil-mode part of the same test has its own chip model, written from the chip rule of
the specification with T and the slot as plain counters. It runs INIT on an L1C-like
profile (N = 10,223, overlay length 1,800) with each overlay select, SLEW from there over
the first code end and over three code periods, SLEW ending on every chip from 10 before
to 10 after a chip 0 with the overlay count just below the cut, and 300 random Weil
profiles with codes of 8 to 407 chips, overlay lengths up to 40, secondary codes and LFSR
settings that must be ignored. Every stored word is compared, including the bits of word
5 that must be 0. The overlay state for bits 0, 1, 8, 9, 1,799 and random bits is compared
with the model and with k plain Galois steps, and with the cycle count. The test fails
unless some slews cross a code end and some an overlay cut.
