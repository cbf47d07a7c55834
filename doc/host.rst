Host interface
==============

``ml_host`` connects software and memory to the three bands. It holds the AXI4-Lite
register map, the shadowed front-end and profile settings, the path from the channel
windows to the schedulers, an intake for every record source, the write-only AXI4
manager that fills the three rings, and the interrupt. Everything runs on ``clk_core``
with the synchronized core reset.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ml_host``
     - top, interrupt event wiring, read-data merge
   * - ``ml_host_axil``
     - AXI4-Lite subordinate, address decode, responses
   * - ``ml_host_regs``
     - global page, front-end and profile shadows, commit
   * - ``ml_host_irq``
     - IRQ_STATUS, IRQ_ENABLE, ``irq``
   * - ``ml_host_channel``
     - channel windows, commands, lane reads, CH_STATUS
   * - ``ml_host_units``
     - unit register bus to the unit pages, answer collection and time-out
   * - ``ml_host_intake``
     - record intake of one source (seven instances)
   * - ``ml_host_ring``
     - registers, indices and response accounting of one ring (three instances)
   * - ``ml_host_axim``
     - admission, issue queue, AW, W and B channels

Register access
---------------

We serve one register access at a time. The ready outputs come from flops. A request
seen in one cycle is accepted in the next, which is safe because a valid must stay high
until its handshake. A write is armed only when both its address and its data are
present. When a read and a write are both waiting, they take turns.

The access then passes a fixed pipeline:

- s1 holds the address, data and strobe check.
- s2 holds the registered page decode. Every block sees the same access bus and acts on
  its own select in this cycle, so a write takes effect at the end of s2.
- s3 holds each block's registered read data and error flag. The blocks drive zero when
  not selected and the top ORs them.

The response is registered after s3. With a ready manager, ``bvalid`` or ``rvalid``
rises five cycles after the request's valid. A partial strobe or an address outside the
decoded pages is answered with SLVERR from s2 and reaches no block. The blocks flag
their own undefined offsets and refused writes. Channel windows and unit pages answer
through their own paths and can take longer.

Unit pages and the table page
-----------------------------

An access to a unit page becomes one request on the unit register bus, and the answer
comes back as done, error and read data from the unit. A unit that does not answer
within ``ML_UREG_TIMEOUT`` cycles gets SLVERR, and its late answer is ignored.

The table page (0x0A00) goes to the L1 band through ``table_reg_request``. Only
TABLE_INDEX, TABLE_DATA and TABLE_STATUS are decoded. Every other offset of the page is
refused in s2 like an undefined page, so the band sees only its three registers. The
band refuses a TABLE_DATA write while a Weil channel runs, and its error answer becomes
SLVERR. Bands 1 and 2 have no table, and their table ports are tied off at the top.

Commit
------

Writes to the front-end and profile pages go to shadow flops, and reads return the
shadows. Writing CTRL bit 0 sets the commit pending bit, and a second request while
pending merges with the first. The front-end shadows are copied in the
``fe_block_boundary`` cycle, so input 1024 B is the first to use them. The profile
shadows are copied at the next ``sched_pass_start`` of band 0, which may be the same
cycle as the boundary. That copy clears the pending bit and sets interrupt bit 15.

Only the defined fields are stored. A profile is held packed as on ``profile_bus``
(289 bits), so the active copy is a plain register load. The WEIL, TMBOC and OVERLAY
registers (profile registers 11 to 13) fill bits 216 to 288. The WEIL fields lie on the
bus in register order with bit 15 dropped, and OVERLAY bit 0 (TMBOC slot 32) lands
directly above the 32 slot bits of TMBOC, so each register is one contiguous store.

Command path
------------

A write to a configuration lane (0 to 11 and 40) or a command register becomes one
command word for the band's ``ml_sched``. CH_OVERLAY at 0xE4 gives the OVERLAY opcode. A
write to lanes 12 to 39 or to an offset between lane 40 and CH_STATUS is refused with
SLVERR, and reads of lanes 0 to 40 become READ commands. Arguments 0 and 1 carry CMD_ARG0 and CMD_ARG1. Argument 2 carries
CMD_ARG2 for INIT and the written data for every other command. A lane read becomes a
READ command. The generation field and the source bit are zero.

``host_cmd_valid`` of the band is held until ``host_cmd_ready``. A write is answered in
the cycle after the handshake, so it waits while the host queue is full. Each band
returns one result per host command, in order. We count the results outstanding for each
band. When a READ is queued, the results still due for earlier commands are skipped and
the next one carries the lane data. Because only one access is open at a time, a single
skip counter is enough.

CH_STATUS drives ``status_channel`` from the held address and samples ``status_word`` two
cycles later. Writes to CH_STATUS are ignored, and the write-only command registers read
as zero. Refused channel accesses never reach the scheduler.

Record intake
-------------

Every source writes four beats a record and cannot wait. The intake decides on the first
beat and keeps the decision for the rest of the record.

- A dump without ``dump_raw_log`` is ignored here. The loop processor takes every dump
  from the engines' ports on its own.
- A record that finds the intake full is dropped. For the bands this counts in
  DUMP_DROPS and sets interrupt bit 16. For the other sources it counts in the ring's
  R_DROPS and sets bit 6 + r. The loop processor and the symbol path share the dump
  ring, and when both drop a record in one cycle its R_DROPS rises by two.
- ``*_record_ready`` is the intake's not-full flag, so a source that looks at it before
  its first beat is never dropped here. It falls only in the cycle after the intake took
  beat 3 of a record. ``ml_time`` and the loop processor rely on this, because they send
  beat 0 on the ready of the cycle before.

Each intake keeps three record pointers. Records are written at the write pointer,
admitted or refused at the decide pointer and released at the free pointer once their
last beat has been read for the bus. Each beat is split over two 64-bit arrays behind
``ml_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Source
     - Records
     - Storage
   * - dump, each band
     - 16
     - two ``fakeregfile_64x64``
   * - measurement, acquisition, loop status, symbol path
     - 16
     - two ``fakeregfile_64x64``

Every intake has the shape of the register file, so none costs flops. The loop
processor's and the symbol path's records share the dump ring with the bands' dumps.

Manager
-------

The manager decides on one record every other cycle. In the select cycle it picks, round
robin, one of the seven intakes that holds an undecided record. A record whose ring is
enabled, not halted and has room is admitted once the issue queue has space and fewer
than eight records are outstanding. Until then its intake is not selected, so a stalled
memory port fills the intakes and the bands' dumps are then dropped at the intake and
counted in DUMP_DROPS. A record whose ring does not accept it is refused, dropped and
counted in R_DROPS with interrupt bit 6 + r. A refusal waits until every admitted record
of that intake has been read, so records are always released in order. In the apply cycle the
address R_ADDR + 64 x index is formed and the record enters the issue queue. The gap
cycle lets the next select see the indices left by the last admission.

The issue queue holds four records. The AW channel and the W channel take entries from
it independently, so the data of a record may lead its address. W beats are read from
the intake array one cycle ahead into the output register and a two-entry skid. A beat
is read only while the three have room for it and the beat already read. The W port
therefore runs at one beat a cycle without ``wready`` reaching the array.

At most eight records are in flight between admission and response, over all rings. The
responses of one ID return in order, and ``bready`` is always high after reset. Each B
response is registered before it reaches its ring.

Ring accounting
---------------

Besides R_WRITE and R_READ each ring keeps an allocation index, the index of the next
record to admit. It runs ahead of R_WRITE by the records in flight. The full test (level
plus records in flight below R_SIZE - 1) then reduces to the allocation index plus one,
modulo R_SIZE, differing from R_READ. The test uses R_READ of
the select cycle.

R_WRITE advances on each OKAY response. An error response halts the ring, keeps R_WRITE
on the failed record, records the response code and sets interrupt bit 3 + r. The
records still in flight become a discard count, and each of their responses is counted
as a drop when it arrives. The manager decides an admission a cycle ahead, so a record
can still be admitted in the cycle after the fault. It joins the discard count too, and
``make formal`` proves that every record offered is written or counted as a drop.
Enabling a ring sets R_WRITE and the allocation index to
R_READ, clears the halt and also moves records still in flight to the discard count, so
a late response of an earlier run can never advance the new one. A response that arrives
in the cycle of the enable write is treated as one of those late responses. It is counted
as a drop and does not halt the ring or set the error bit, even when it is an error.

A ring that is disabled but not halted keeps committing the records it admitted before
the disable, and each commit wraps R_WRITE at R_SIZE. R_SIZE therefore stays locked, with
SLVERR on a write, while the in-flight count is not zero. R_ADDR is free again at the
disable, because the addresses of those records are already in the issue queue.

The watermark compare uses the level formed over two stages after the commit and sets
interrupt bit r when it is at or above R_MARK.

Interrupts
----------

A status bit is set by its event and cleared by writing one to it, and an event in the
cycle of the clear leaves the bit set. ``irq`` is the registered OR of status AND enable.
The commit, dump-drop and ring events are registered once before they reach the status
register. Bit 30 is the OR of the three bands' ``sched_entry_late_event``, so a late CL or
overlay entry of any band sets it.

Area
----

``make elab`` (Yosys after ``proc`` and ``flatten``) counts 4,651 flop bits for
``ml_host`` and fourteen SRAM macros. The profile fields of the Weil mode added 584 of
them, 73 bits for each of four profiles in the shadow and in the active copy.

.. list-table::
   :header-rows: 1

   * - Group
     - Flop bits
   * - profile shadows and active profiles
     - 2,312
   * - front-end shadows and active settings
     - 78
   * - three rings
     - about 810
   * - manager (issue queue, output and skid registers)
     - about 580
   * - register access, global page, interrupts and commands
     - about 570
   * - intake pointers
     - about 70
   * - unit register bus (request, address, data, answer and time-out)
     - about 100

Ports
-----

Band ports are concatenated with band b in the b-th slice.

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
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite subordinate as specified
   * - ``m_axi_*``
     - 
     - 
     - AXI4 write manager as specified
   * - ``irq``
     - out
     - 1
     - level interrupt
   * - ``fe_block``, ``fe_start_index``, ``fe_gap_count``, ``fe_slip_count``, ``fe_restart_count``
     - in
     - 32
     - from ``ml_fe_input``
   * - ``fe_block_boundary``, ``fe_running``, ``fe_stream_event``
     - in
     - 1
     - from ``ml_fe_input``
   * - ``cfg_dc_enable``, ``cfg_dc_shift``, ``cfg_gain``
     - out
     - 3, 12, 24
     - active front-end settings
   * - ``profile_bus``
     - out
     - 1,156
     - active profiles, 289 bits each
   * - ``sched_pass_start``
     - in
     - 1
     - from band 0
   * - ``host_cmd_valid``, ``host_cmd_ready``, ``host_cmd_data``
     - out, in, out
     - 3, 3, 348
     - host commands
   * - ``host_result_valid``, ``host_result_data``
     - in
     - 3, 135
     - host results
   * - ``status_channel``, ``status_word``
     - out, in
     - 15, 96
     - CH_STATUS lookup
   * - ``sched_cmd_status``, ``sched_reject_count``, ``sched_overrun_count``, ``sched_stale_count``
     - in
     - 96
     - scheduler registers
   * - ``sched_reject_event``, ``sched_overrun_event``
     - in
     - 3
     - scheduler interrupt events
   * - ``sched_entry_late_event``
     - in
     - 3
     - a band's CL or overlay entry was reported late (IRQ bit 30)
   * - ``table_reg_request``
     - out
     - 1
     - table page access for the L1 band, on the shared ``ureg_*`` lines
   * - ``table_reg_done``, ``table_reg_error``, ``table_reg_read_data``
     - in
     - 1, 1, 32
     - answer of the L1 band
   * - ``dump_valid``, ``dump_beat``, ``dump_data``, ``dump_raw_log``
     - in
     - 3, 6, 384, 3
     - dump beats from ``ml_corr``
   * - ``meas_record_valid``, ``meas_record_beat``, ``meas_record_data``
     - in
     - 1, 2, 128
     - measurement records, tied low until built
   * - ``acq_record_valid``, ``acq_record_beat``, ``acq_record_data``
     - in
     - 1, 2, 128
     - acquisition records, tied low until built

Verification
------------

The bound checkers in ``ml_host_checker.sv`` cover both bus protocols, the ring indices
and the interrupt status. They also check that ``meas_record_ready`` and
``loop_record_ready`` fall only in the cycle after their intake took beat 3 of a record.
The unit testbench drives the host from bus, scheduler, engine and memory models and
compares against values written into the test from the register map and the ring rules.
It also compiles the software header and compares its offsets and record helpers with
the register map.

The sections of the unit testbench (``host_seed1``, ``host_seed2``) are these.

- The first access after reset, reset values, status registers, SLVERR cases, channel
  commands and their errors, commit and interrupts.
- Ring registers, basic writes, a full ring with wrap, error responses, back-pressure
  from memory, the measurement and acquisition rings and the unit sources.
- Same-cycle drops. The loop, symbol and measurement intakes fill behind a stalled W
  channel, then a loop and a symbol record drop in one cycle next to a measurement
  record, and a loop record drops alone. A model of the intakes gives the rise of
  R_DROPS in rings 0 and 1 (3 and 1). All held records must then be written in order.
- Unit pages, result crossings, random traffic, the software header, R_SIZE while
  records are in flight and a response in the cycle of a restart.
- The Weil profile registers read back and reach ``profile_bus`` at the commit, lane 40
  and CH_OVERLAY become WRITE and OVERLAY commands, and the offsets around them are
  refused. The table page reaches only the L1 band's port, a band error and a band that
  never answers both give SLVERR, and undefined table offsets never reach the band. Each
  band's late entry sets IRQ bit 30.
- The software header's Weil, overlay, code move, table and soft-symbol definitions are
  compared with values written from the specification.
