Slew engine
===========

Each band has one ``ml_cgen_slew``. It holds one parked channel's context while it runs
INIT or SLEW, and it advances the code state by up to eight composite chips a cycle with
the same result as that many single prompt advances of the engine. The scheduler loads
words 0 to 9, pulses ``slew_start``, waits for ``slew_done`` and stores words 3 to 9 back.

It also computes the CL state of a CL phase request, for a parked or an active channel.
This is an INIT whose fill takes 20,460 j chips instead of five, and the scheduler reads
only word 5 back into its CL entry. Nothing is written to the context, so the engine can
track the channel meanwhile.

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
     - 4 x 216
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
       ``slew_count`` selects the CL computation and bits 22:0 give its chips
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
  long slew changes nothing. SLEW adds N to the integrated chip count in this cycle. INIT
  writes every engine-owned word from the arguments, the pending rates and the dither
  seed, with the generator reset (LFSRs at their initial states, and counters, millisecond
  count, parity, secondary indices, window and flags at 0).
- In setup the distances below are formed from the counters and the profile, and the rate
  is chosen.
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
