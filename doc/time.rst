Time unit
=========

``ml_time`` keeps its own copy of the time as the index of the newest tracking sample of
band 0 and a cycle count that restarts at every ``track_valid``. Everything else in the
unit is a compare against that pair. The frame position, the PPS schedule and the event
stamps are small registers. The measurement captures are the only per-channel data and
sit in SRAM. The unit has no clock of its own and no state outside the core reset.

The RTL is split as follows.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ml_time``
     - register page, event synchronizer and record slot, latch state, interrupts
   * - ``ml_time_base``
     - sample and cycle time, frame position and frame set, PPS schedule and pulse
   * - ``ml_time_record``
     - three capture stores, clear sweep, measurement record sequence, event record,
       output select

Time and frame
--------------

``time_sample`` copies ``track_index`` and ``time_cycle`` clears in the cycle after
``track_valid``. The frame position steps on every ``track_valid`` after the first one,
so the first tracking sample after reset is position 0. A frame set compares
``track_index`` with ``FRAME_SET_SAMPLE`` in the ``track_valid`` cycle and loads the
phase in place of the step. The same 32-bit difference tells a missed set, which is a
sample past the target while still armed.

PPS
---

The edge is an equality of the 37-bit time with the next edge. We advance the next edge
one cycle after the match, so the compare and the 32-bit add with the cycle carry never
sit in one cycle. A period is at least two samples, so no edge can fall in the cycle of
the advance. The missed-edge check is held off in the match and advance cycles, because
``PPS_NEXT_SAMPLE`` is one sample behind there. The pulse is a 27-bit down counter
loaded with the width at the edge. ``pps`` is a flop set from the next value of that
counter, so the pin has no logic behind it.

Events
------

``event_in`` goes through ``ml_sync`` (two flops) and one more flop for the edge. The
stamp is the time of the detection cycle, so the fixed offset from the pin is two
edges plus the sampling uncertainty of one cycle. One record slot holds the stamp and
the count until beat 3 of its record has left. An event that finds the slot full is
only counted, so a burst costs records but never stalls the latch.

Measurement latch
-----------------

The latch is decided at ``sched_pass_start``, from the block of ``time_sample``. A pass
starts four or five cycles after ``track_valid`` of its block's last sample and 26
cycles come between two tracking samples, so that block is the pass block. The checker
asserts that position 511 is the newest sample at every pass start. ``latch_armed`` is
the capture state itself, so it rises in the cycle of the first ``eng_slot_start`` and
falls with the next pass start.

The engine side is described in ``engine.rst``. Each band writes its captures straight
into its own store without a holding register, because the three bands can capture in
the same cycle.

Capture store
~~~~~~~~~~~~~

Each band has one ``ml_ram_sp`` of 64 x 256 (``fakeram7_64x256``), addressed by channel.
A word holds the 128 capture bits, the generation and a valid bit. Three stores let
every band write in its capture cycle, and the port is shared in time without conflict:

- captures are written only in the capture state,
- record reads and valid clears only in the write state,
- the clear sweep only in the first 24 cycles after reset.

The band select in front of ``record_word_s1`` is the only logic between a macro
output and a flop. We clear valid bits instead of keeping a valid vector in flops. The sweep after reset
clears all 24 words of each band, and the record sequence clears each word in the cycle
after it reads it. At the start of a capture every valid bit is therefore 0.

Record sequence
~~~~~~~~~~~~~~~

A measurement record takes eight steps. Beats are formed at steps 2, 4, 6 and 7 and
leave from the output registers in the next cycle, and the ring intake is checked only
before beat 0. The sequence was chosen so that only one entry and one leftover are held.

.. list-table::
   :header-rows: 1

   * - Step
     - Store port
     - Registers
     - Beat
   * - 0
     - read entry 0
     -
     -
   * - 1
     - clear entry 0
     - entry 0 into ``record_word_s1``
     -
   * - 2
     - read entry 1
     - bits 143:64 of entry 0 into ``record_left``
     - 0: header and entry 0 bits 63:0 (waits for ready)
   * - 3
     - clear entry 1
     - entry 1 into ``record_word_s1``
     -
   * - 4
     - read entry 2
     - bits 143:48 of entry 1 into ``record_left``
     - 1: entry 0 bits 143:64 and entry 1 bits 47:0
   * - 5
     - clear entry 2
     - entry 2 into ``record_word_s1``
     -
   * - 6
     -
     -
     - 2: entry 1 bits 143:48 and entry 2 bits 31:0
   * - 7
     -
     -
     - 3: entry 2 bits 143:32

A word without a capture is all zero, because the sweep and the clears write zeros, so
an empty entry shows only its band and channel without any masking. A latch of 24
records takes at least 192 cycles.

The event record has all its fields in beat 0 and goes out as four consecutive beats at
a record boundary. After an event record the next boundary goes to the latch, so a
stream of events cannot hold a latch back.

Valid, beat and data leave from registers, so no path runs through the unit from
``meas_record_ready`` to the record port. Beat 0 is formed on the ready of the cycle
before it leaves. That ready still holds when the beat arrives, because the intake's
count rises only after a beat 3 of this source, and we start no record in the cycle of a
beat 3 at the port. The same rule keeps an event record from going out twice, because
its slot empties only in the cycle after its beat 3. ``record_event_sent`` and
``record_latch_done`` are registered with the beats, so the slot, the latch state and
interrupt event 0 follow beat 3 as it leaves the port.

Flop count
----------

Counted with yosys after ``proc``, ``flatten`` and ``opt_dff``. The elaboration check
gives the same 807.

.. list-table::
   :header-rows: 1

   * - Block
     - Flops
   * - ``ml_time_base`` (time 38, frame and frame set 84, PPS settings and schedule 126)
     - 248
   * - ``ml_time_record`` (entry 133, leftover 96, output registers 131, sequence and
       sweep 19, slot and latch reports 2)
     - 381
   * - ``ml_time`` own logic (response 34, events 91, latch 51, interrupts 2)
     - 178
   * - ``ml_time``
     - 807

Each engine adds 75 flops for the capture (slot flag, latch position, two 32-bit
values taken before the advance and the capture pulse).

Verification
------------

``dv/sva/ml_time_checker.sv`` is bound into ``ml_time``. It checks the one-cycle
register response, beat order and the ready rule before beat 0, that pass starts follow
the last sample of a block, that the broadcast follows the capture state, and that every
capture comes in a capture pass, once per channel, for channels below 24 and after the
sweep.

The unit testbench ``dv/unit/time`` runs ``ml_time`` against ``ml_time_model`` cycle by
cycle. It drives a tracking stream, pass starts four cycles after each block, emulated
engines that apply the capture rule at their slot starts, random ring readiness and
asynchronous event edges. ``pps``, the latch broadcast, the interrupt events and every
register response are compared in every cycle, and records are compared by type in
order.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``time_basic``
     - all registers, undefined addresses and illegal values, frame sets on time, missed
       and rearmed, frame wrap, sample index wrap at 2^32
   * - ``time_pps``
     - 30 random PPS settings with periods of 2 to 30 samples, zero and long widths,
       missed first edges and edge changes while enabled
   * - ``time_event``
     - events disabled, rising and falling, ready low for long stretches, drops
   * - ``time_latch``, ``time_latch_busy``
     - latches at positions 0, 511 and random, 0 to 72 active channels, latch blocks
       ahead, in the pass in progress, past and dropped, cancel, events in between,
       the ring ready 100% and 60% of the time
   * - ``time_reset``
     - reset in the middle of the records and of the capture pass, an access in the
       first cycle after reset, a latch after each reset
   * - ``time_meet``
     - events 4 to 11 cycles apart so that some meet beat 3 of the event slot's record
       and the cycle after it, register requests one cycle before, in and after the
       latch end, with the number of each meeting counted
   * - ``engine_latch1``, ``engine_latch2``
     - engine captures against the engine model at random blocks and positions, with
       0 and 511 in a quarter of the blocks each, latch inputs scrambled after the slot
       start
   * - ``time_ref_seed1`` to ``time_ref_seed3``, ``time_ref_directed``
     - independent model ``ml_time_ref`` written from the specification alone, random
       and directed register races, resets in every state, compared every cycle
