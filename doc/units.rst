Unit boundaries
===============

The top ``ml_baseband`` holds one shared input stage, one ``ml_band`` per band, the loop
processor, the acquisition unit with its transform, the symbol path, the time base and the
host interface. Each ``ml_band`` holds a front end, a scheduler, an engine and a slew
engine.

.. code-block:: text

   rf_* --> ml_fe_input --+--> ml_fe (L1) --> ml_sched --> ml_corr (with ml_cgen) --> captures
                          |      |  CIC          |   \          |                       |
                          |      v               |    ml_cgen_slew | dumps               v
                          |   ml_acq (ml_fft)    |              |                    ml_time
                          +--> ml_fe (L2) ...    | commands     v                       |
                          +--> ml_fe (L5) ...    +-------- ml_loop --soft--> ml_sym     |
                                                                |              |        |
                                        ml_host (AXI4-Lite, unit pages, rings, AXI4 manager, irq)

Every unit runs on ``clk_core`` with the synchronized core reset ``rst_n``, except the
write side of ``ml_fe_input``. Signals below are named as on the unit's ports. Widths come
from ``ml_sizes.vh``.

ml_fe_input
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_sample``, ``rst_sample_n``
     - in
     - 1
     - sample clock and raw sample reset
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and synchronized core reset
   * - ``rst_core_n``
     - in
     - 1
     - raw core reset, bridged into the sample domain
   * - ``rf_l1_i`` to ``rf_l5_q``
     - in
     - 4
     - RF samples
   * - ``fe_slot_phase``
     - out
     - 4
     - 0 to 12, position in the 13-cycle slot
   * - ``fe_input_valid``
     - out
     - 1
     - one cycle a slot, at slot phase 0
   * - ``fe_input_data``
     - out
     - 24
     - band b in bits 8b+7 to 8b, I code in the upper nibble
   * - ``fe_input_gap``
     - out
     - 1
     - the slot carries a gap sample
   * - ``fe_input_index``
     - out
     - 32
     - input sample index n of the slot
   * - ``fe_block``
     - out
     - 32
     - block being filled, n >> 10
   * - ``fe_block_boundary``
     - out
     - 1
     - one-cycle pulse in the cycle before ``fe_input_valid`` of an index that is a
       multiple of 1024
   * - ``fe_running``
     - out
     - 1
     - stream started and not restarting
   * - ``fe_start_index``, ``fe_gap_count``, ``fe_slip_count``, ``fe_restart_count``
     - out
     - 32
     - registers FE_START, FE_GAPS, FE_SLIPS, FE_RESTARTS
   * - ``fe_stream_event``
     - out
     - 1
     - pulse on a gap or slip after the start

ml_fe
-----

One per band. It takes its band's byte of ``fe_input_data`` and the shared slot signals.
It samples ``cfg_dc_enable`` and ``cfg_dc_shift`` with each input sample and
``cfg_gain`` with each odd input sample 2m+1, which it uses for tracking sample m.
``ml_host`` changes these registers at the edge that ends the ``fe_block_boundary``
cycle, so input 1024 B is the first to see them.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``fe_slot_phase``, ``fe_input_valid``, ``fe_input_gap``, ``fe_input_index``
     - in
     - 
     - from ``ml_fe_input``
   * - ``fe_input_sample``
     - in
     - 8
     - this band's sample
   * - ``cfg_dc_enable``, ``cfg_dc_shift``, ``cfg_gain``
     - in
     - 1, 4, 8
     - active front-end settings
   * - ``track_valid``
     - out
     - 1
     - one cycle for each tracking sample, every 26 cycles
   * - ``track_sample``
     - out
     - 8
     - tracking sample, I in bits 7:4
   * - ``track_index``
     - out
     - 32
     - tracking sample index m

``track_valid`` for sample m comes a fixed latency, at most 26 cycles, after the
``fe_input_valid`` of input 2m+1, and at the same cycle in every band.

ml_sched
--------

One per band (parameter ``BAND``). It owns the sample buffer, the context SRAM, the run
states, the command queue and the slot sequence. Its engine port drives ``ml_corr`` and
its slew port drives ``ml_cgen_slew``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``track_valid``, ``track_sample``, ``track_index``
     - in
     - 
     - from ``ml_fe``
   * - ``profile_bus``
     - in
     - 4 x 216
     - active profiles, profile p at bits 216p and up (``ml_profile.vh``)
   * - ``host_cmd_valid``, ``host_cmd_ready``, ``host_cmd_data``
     - in, out, in
     - 1, 1, 116
     - host commands (``ml_cmd.vh``)
   * - ``host_result_valid``, ``host_result_data``
     - out
     - 1, 45
     - one result for each host command, in order, with data 0 unless an executed READ
   * - ``loop_cmd_valid``, ``loop_cmd_ready``, ``loop_cmd_data``
     - in, out, in
     - 1, 1, 116
     - loop processor commands (tied off until the loop is built)
   * - ``loop_result_valid``, ``loop_result_data``
     - out
     - 1, 45
     - one result for each loop command
   * - ``status_channel``
     - in
     - 5
     - channel whose CH_STATUS is wanted
   * - ``status_word``
     - out
     - 32
     - CH_STATUS of ``status_channel`` one cycle earlier
   * - ``sched_cmd_status``, ``sched_reject_count``, ``sched_overrun_count``, ``sched_stale_count``
     - out
     - 32
     - registers CMD_STATUS, CMD_REJECTS, OVERRUNS and this band's stale count
   * - ``sched_reject_event``, ``sched_overrun_event``
     - out
     - 1
     - one-cycle pulses
   * - ``sched_pass_start``
     - out
     - 1
     - pulse in the cycle before the first slot of a pass, the same cycle in every band
   * - ``sched_hold``
     - in
     - 1
     - test input that stretches the pass while high, tied low in ``ml_baseband``
   * - ``chan_event_valid``, ``chan_event_channel``, ``chan_event_generation``
     - out
     - 1, 5, 4
     - one event for each change of a channel's generation, see *Generation events*
   * - engine port
     - 
     - 
     - see below
   * - slew port
     - 
     - 
     - see below

Engine port
~~~~~~~~~~~

For each channel of a pass the scheduler runs one slot.

1. ``eng_slot_start`` is a one-cycle pulse. ``eng_channel``, ``eng_block`` (32),
   ``eng_generation`` (4), ``eng_activate``, ``eng_pending``, ``eng_replaced`` and
   ``eng_overrun`` are valid with it and held until the next slot start. ``eng_activate`` marks the channel's first
   block after activation.
2. Index 11 (the channel's Weil lane in bits 31:0) and then words 0 to 9 follow in order
   on ``eng_load_valid``, ``eng_load_index`` (4) and ``eng_load_data`` (128), at most one
   a cycle. In Weil mode the first sample comes at least 14 cycles after word 5, which
   the engine needs to start its table streams.
3. The 512 samples follow on ``eng_sample_valid``, ``eng_sample_data`` (8),
   ``eng_sample_index`` (9) and ``eng_sample_last``. There may be idle cycles between
   samples.
4. ``eng_drained`` (from the engine) is high when the engine holds no sample in flight and
   its state is final, including a dump at the end of the slot.
5. The scheduler then requests words 3 to 9 with ``eng_store_request`` and
   ``eng_store_index``. ``eng_store_data`` in the next cycle is the word as it was in the
   request cycle. The next slot's loads may start in the cycle after the last request.

``eng_promoted`` is a one-cycle pulse from the engine when the pending rates were
promoted, so the scheduler clears the pending and replaced bits. The engine emits dumps
on ``dump_valid``, ``dump_beat`` (2), ``dump_data`` (128) and ``dump_raw_log``, four
beats a record in order, with no back-pressure.

Slew port
~~~~~~~~~

For INIT and SLEW the scheduler loads words 0 to 9 of the channel on
``slew_load_valid``, ``slew_load_index`` and ``slew_load_data``, then pulses
``slew_start`` with ``slew_init`` (1 for INIT), ``slew_channel`` (5), ``slew_count`` (24)
and ``slew_args`` (96, arguments 0 to 2 from bit 0 up). ``slew_busy`` is high from the
cycle after ``slew_start`` up to and including the cycle of ``slew_done``, a one-cycle
pulse. No word is loaded while the engine is busy. From the cycle after ``slew_done`` the
scheduler requests words 3 to 9 with ``slew_store_request`` and ``slew_store_index``,
never in the cycle of a load or of ``slew_start``, and writes ``slew_store_data``, the
word as it was in the request cycle, back to the context. The slew engine copies the
channel's profile at ``slew_start``, so a commit during a slew does not affect it.

ml_corr
-------

One per band (parameter ``BAND``), with ``ml_cgen`` inside it. It takes the engine port
(including ``eng_generation``) and ``profile_bus`` and drives ``eng_store_data``, ``eng_drained``, ``eng_promoted`` and
the dump outputs.

ml_cgen_slew
------------

One per band (parameter ``BAND``). It takes the slew port and ``profile_bus``.

ml_host
-------

``ml_host`` takes the AXI4-Lite and AXI4 manager ports and ``irq`` of the top, the
``ml_fe_input`` status outputs, ``fe_block_boundary`` and ``fe_block``, and for each band
the command, result, status and counter ports of ``ml_sched`` and the dump outputs of
``ml_corr`` (band ports are concatenated, band b at the b-th slice). It drives the active
front-end settings and ``profile_bus``. It takes ``sched_pass_start`` of band 0.

Shared unit ports
-----------------

Unit register bus
~~~~~~~~~~~~~~~~~

``ml_host`` serves one AXI4-Lite access at a time. For an address in a unit page it
pulses that unit's request (``fe_reg_request`` for band b, ``loop_reg_request``,
``sym_reg_request``, ``acq_reg_request`` or ``time_reg_request``) for one cycle, with
``ureg_write``, ``ureg_address`` (16 bits, the full byte address with bits 1:0 zero) and
``ureg_write_data`` (32 bits). These are valid only in the request cycle. The unit answers
with a one-cycle ``*_reg_done`` pulse one to 64 cycles later, with ``*_reg_error`` (SLVERR)
and ``*_reg_read_data`` (zero for a write) valid in the same cycle. Every request gets
exactly one answer, including addresses in the page that the unit does not define.

Record sources
~~~~~~~~~~~~~~

A source delivers a 512-bit record as four beats on ``*_record_valid``,
``*_record_beat`` and ``*_record_data`` (128 bits), in beat order, not necessarily on
consecutive cycles and never interleaved with another record of the same source. There is
no back-pressure. ``*_record_ready`` is high while the source's intake can take one more
record. A record whose first beat arrives while it is low is dropped and counted by its
ring. The sources are the three engines' dumps, ``loop_record`` and ``sym_record`` for
the dump ring, ``meas_record`` for the measurement ring and ``acq_record`` for the
acquisition ring. Every intake holds 16 records.

Generation events
~~~~~~~~~~~~~~~~~

Each ``ml_sched`` reports every change of a channel's generation (ENABLE, and every move
to disabled) on ``chan_event_valid``, ``chan_event_channel`` and
``chan_event_generation``, the new generation. Because up to three channels of a band can
change in one cycle, changes are marked and sent one a cycle, lowest channel first, each
with the generation current when it is sent. The event follows the change by at most 25
cycles. The loop processor and the symbol path keep their own copies of the generations
from these events.

Interrupt events
~~~~~~~~~~~~~~~~

Units drive one-cycle event pulses that ``ml_host`` sets in IRQ_STATUS:
``loop_irq_event`` (3 bits), ``acq_irq_event`` (2), ``sym_irq_event`` (2),
``time_irq_event`` (2) and ``fe_irq_event`` (one a band). ``loop_stale_event`` and
``sym_stale_event`` each add one to STALE_DROPS.

Settings commit
~~~~~~~~~~~~~~~

``cfg_apply`` from ``ml_host`` is high in the ``fe_block_boundary`` cycle in which a
pending commit takes effect. A unit with shadowed settings copies them at the edge that
ends that cycle.

ml_fe, unit-page and acquisition ports
--------------------------------------
The new ports of ``ml_fe`` are listed here. The existing ports are unchanged.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``fe_reg_request``
     - in
     - 1
     - access to this band's front-end unit page, one cycle
   * - ``ureg_write``
     - in
     - 1
     - 1 write, 0 read, valid with the request
   * - ``ureg_address``
     - in
     - 16
     - byte address, bits 5:2 select the register
   * - ``ureg_write_data``
     - in
     - 32
     - write data, valid with the request
   * - ``fe_reg_done``
     - out
     - 1
     - one-cycle answer to every request
   * - ``fe_reg_error``
     - out
     - 1
     - SLVERR, valid with done
   * - ``fe_reg_read_data``
     - out
     - 32
     - read data, valid with done, 0 for writes
   * - ``cfg_apply``
     - in
     - 1
     - copy the shadow settings at the edge that ends this cycle
   * - ``acq_valid``
     - out
     - 1
     - acquisition sample, one cycle
   * - ``acq_sample``
     - out
     - 8
     - I 7:4, Q 3:0, two's complement or a marked code
   * - ``acq_index``
     - out
     - 32
     - acquisition sample number k
   * - ``fe_irq_event``
     - out
     - 1
     - a histogram window completed

A register access is answered one cycle after the request, except a read of HIST_DATA,
which waits for a free cycle of the histogram RAM and is answered at most 15 cycles after
the request.

ml_sym
------
.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and synchronized core reset
   * - ``sym_reg_request``, ``ureg_write``, ``ureg_address``, ``ureg_write_data``
     - in
     - 1, 1, 16, 32
     - unit register bus request
   * - ``sym_reg_done``, ``sym_reg_error``, ``sym_reg_read_data``
     - out
     - 1, 1, 32
     - unit register bus answer
   * - ``soft_valid``, ``soft_data``
     - in
     - 1, 48
     - soft value (fields ``SOFT_*``)
   * - ``soft_ready``
     - out
     - 1
     - soft value accepted when high with ``soft_valid``
   * - ``chan_event_valid``
     - in
     - 3
     - generation event, bit b for band b
   * - ``chan_event_channel``, ``chan_event_generation``
     - in
     - 15, 12
     - channel (5 bits) and new generation (4 bits) of band b at 5b and 4b
   * - ``sym_record_valid``, ``sym_record_beat``, ``sym_record_data``
     - out
     - 1, 2, 128
     - record beats to the dump ring
   * - ``sym_record_ready``
     - in
     - 1
     - ring intake can take a whole record
   * - ``sym_irq_event``
     - out
     - 2
     - interrupt events, bit i to ``IRQ_SYMBOL_LSB`` + i
   * - ``sym_stale_event``
     - out
     - 1
     - one pulse per stale value or stale state dropped

Channels are numbered 32 x band + channel. Band 3 and channels 24 to 31 are invalid.

ml_time
-------
.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and synchronized core reset
   * - ``time_reg_request``, ``ureg_write``, ``ureg_address``, ``ureg_write_data``
     - in
     - 1, 1, 16, 32
     - unit register bus request
   * - ``time_reg_done``, ``time_reg_error``, ``time_reg_read_data``
     - out
     - 1, 1, 32
     - unit register bus response
   * - ``event_in``
     - in
     - 1
     - external event, asynchronous
   * - ``pps``
     - out
     - 1
     - pulse per second, from a flop
   * - ``track_valid``, ``track_index``
     - in
     - 1, 32
     - tracking stream of band 0
   * - ``sched_pass_start``
     - in
     - 1
     - pass start of band 0
   * - ``latch_armed``, ``latch_block``, ``latch_position``
     - out
     - 1, 32, 9
     - latch broadcast to the three engines
   * - ``capture_valid``, ``capture_channel``, ``capture_generation``, ``capture_data``
     - in
     - 3, 15, 12, 384
     - engine captures, band b in slice b
   * - ``meas_record_valid``, ``meas_record_beat``, ``meas_record_data``
     - out
     - 1, 2, 128
     - record source to the measurement ring
   * - ``meas_record_ready``
     - in
     - 1
     - the intake can take one more record
   * - ``time_irq_event``
     - out
     - 2
     - interrupt events

Each ``ml_corr`` adds the inputs ``latch_armed``, ``latch_block[31:0]`` and
``latch_position[8:0]`` and the outputs ``capture_valid``, ``capture_channel[4:0]``,
``capture_generation[3:0]`` and ``capture_data[127:0]``.

ml_loop
-------

``ml_loop`` takes the unit register bus (``loop_reg_*``), every engine's dump port
(``dump_valid``, ``dump_beat``, ``dump_data``, band b at slice b), the three schedulers'
generation events and loop command ports (``loop_cmd_*``, ``loop_result_*``). It drives
``loop_job_valid`` and ``loop_job_data`` (192 bits) to ``ml_acq`` and takes
``loop_job_ready``, takes ``acq_loop_valid`` and ``acq_loop_data`` (160 bits), drives
``soft_valid`` and ``soft_data`` (48 bits) to ``ml_sym`` and takes ``soft_ready``, and is
the ``loop_record`` source of the dump ring. ``loop_irq_event`` (3 bits) and
``loop_stale_event`` go to ``ml_host``. Its valid and data outputs are driven from
registers, never from a ready input of the same cycle.

ml_acq and ml_fft
-----------------

``ml_acq`` takes the unit register bus (``acq_reg_*``), ``profile_bus``, the three bands'
tracking streams (``track_valid``, ``track_sample``, ``track_index``) and CIC streams
(``acq_valid``, ``acq_sample``, ``acq_index``), and the loop's job port. Aided L5 jobs
capture the tracking stream and every other job the CIC stream. It drives
``acq_loop_valid`` and ``acq_loop_data``, is the ``acq_record`` source of the acquisition
ring and drives ``acq_irq_event`` (2 bits). ``ml_fft`` sits inside it with the ports listed
in *Acquisition transform* of the interface specification.
