Loop processor
--------------

The loop processor ``ml_loop`` closes the carrier and code loops of all 72 channels.
Every dump that an engine emits is placed in a one-entry mailbox of its channel and the
band and channel are queued. The processor takes the queue in order and runs one routine
for each dump, selected by the mode of the channel. A routine reads the dump, updates the
channel's loop state in the data RAM and sends commands, acquisition jobs, soft values and
status records to the other units. It executes one instruction a cycle from a writable
control store.

Programmer's model
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
     - Contents
   * - control store
     - 2,048 words of 32 bits
     - the program, loaded by the host
   * - register file
     - 32 registers of 32 bits (``r0`` to ``r31``)
     - ``r0`` reads as 0 and ignores writes, the others keep their values across
       routines
   * - data RAM
     - 2,048 words of 32 bits
     - loop state of every channel, global constants, acquisition results
   * - product register P
     - 48 bits, signed
     - multiplier accumulator
   * - CORDIC results CX, CY, CZ
     - 32 bits each
     - results of VEC, ROT and DIV, CZ also the angle input of ROT
   * - special registers
     - see the table below
     - dump identity, effective block, AUX, job words
   * - flag A
     - 1 bit
     - accepted (1) or refused (0) by the latest unit instruction

The processor starts a routine with the flag A at 0. The registers, P and the CORDIC
results are not initialized by a dispatch and keep the values the previous routine left.

Data RAM layout
~~~~~~~~~~~~~~~

Data RAM address bits 10:9 select the band, bits 8:4 the channel and bits 3:0 the word,
so channel c of band b owns the 16 words at 512 b + 16 c. Addresses with band 3 (0x600
to 0x7FF) and channel numbers 24 to 31 of each band belong to no channel and are free for
the program, except the acquisition area below.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Contents
   * - 512 b + 16 c
     - MODE
     - routine selection 3:0, abort flag 31 (set by the hardware), other bits free for
       the program
   * - 512 b + 16 c + 1 to + 15
     -
     - loop state, owned by the program
   * - 0x780 + 8 j + k
     - acquisition result
     - result word k (0 to 4) of the latest loop job with a job field of j modulo 16

The MODE word is read when the channel's dump is dispatched. Its bits 3:0 give the
control-store address at which the routine starts, so addresses 0 to 15 of the control
store normally hold jumps to the routines.

When an acquisition result arrives on ``acq_loop_valid``, its bits 32k + 31 to 32k are
written to data RAM word 0x780 + 8 (job mod 16) + k for k from 0 to 4, with the job taken
from result bits 23:16. The five writes take five cycles and go ahead of every other use
of the data RAM. Words 5 to 7 of each slot are not written. The program can clear word 0
after reading a slot and test the record type in its bits 3:0 (6 when a result is
present). Two results must arrive at least six cycles apart.

Dump mailbox
~~~~~~~~~~~~

The mailbox holds one 512-bit dump for each of the 72 channels. Every dump of every
engine is offered to it, whether or not the channel has raw logging set. A dump is
accepted only if its channel's entry is empty and the channel is not the one the
processor is serving, and a dump naming a channel above 23 is never accepted. Beats 0 to
3 are written as they arrive. After beat 3 the entry is full and the band and channel are
queued, unless that channel is already in the queue. A dump that is not accepted is
dropped as a whole. It increments ``LOOP_MAILBOX_DROPS`` and pulses interrupt bit 2. The
engines are never stalled, and the three bands may deliver beats in the same cycle.

The queue holds up to 72 references and is served in order whenever the processor is
running and idle. A reference whose entry is no longer full is discarded without a count.
Otherwise the processor reads beat 0 of the entry. If the generation in the dump header
differs from the channel's present generation, the entry is emptied, ``loop_stale_event``
pulses (the host adds it to ``STALE_DROPS``) and ``LOOP_STALE`` increments. Otherwise
the MODE word is read and the routine starts. The entry stays full until the routine
ends, so its dump can be read at any time during the routine.

The present generation of each channel is taken from ``chan_event_valid`` and
``chan_event_generation`` and is 0 after reset. A generation event empties the channel's
entry. If the entry was full and not in service, the dump counts as stale as above. A
routine already running for that channel finishes, and its commands carry the old
generation, so the scheduler drops them as STALE.

Dump words
~~~~~~~~~~

``DRD rd, k`` reads dump word k (0 to 15), which is record bits 32k + 31 to 32k of the dump
being served. The fields are those of the dump record in *Records*. An accumulator is
extracted with one EXT instruction from two dump words. Accumulator m (m = 2j for the
in-phase and m = 2j + 1 for the quadrature accumulator of correlator j) starts at record
bit 80 + 27m, so it is ``EXTS rd, rlow, rhigh, p, 27`` with rlow holding word w and rhigh
holding word w + 1.

.. list-table::
   :header-rows: 1

   * - m
     - w
     - p
   * - 0, 1, 2, 3
     - 2, 3, 4, 5
     - 16, 11, 6, 1
   * - 4, 5, 6, 7
     - 5, 6, 7, 8
     - 28, 23, 18, 13
   * - 8, 9, 10, 11
     - 9, 10, 10, 11
     - 8, 3, 30, 25
   * - 12, 13, 14, 15
     - 12, 13, 14, 15
     - 20, 15, 10, 5

Accumulator 15 lies wholly in word 15, so any register (``r0``) can be given as rhigh.

Instruction encoding
~~~~~~~~~~~~~~~~~~~~

Every instruction is one 32-bit word. The fields are the same for every opcode, and an
instruction uses only those it names.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - 31:26
     - op
     - opcode
   * - 25:21
     - rd
     - destination register
   * - 20:16
     - rs
     - first source register
   * - 15:11
     - rt
     - second source register (also store data)
   * - 10:0
     - imm11
     - unsigned 11-bit immediate, branch target, or sub-fields as stated
   * - 15:0
     - imm16
     - 16-bit immediate of the I-type instructions, overlapping rt

Fields that an instruction does not use are ignored. An opcode not listed below is
illegal and halts the processor. All arithmetic is two's complement and wraps at 32 bits
unless saturation is stated. ``sx`` is sign extension and ``zx`` zero extension to 32
bits.

Instruction set
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Op
     - Assembly
     - Operation
   * - 0x00
     - ``nop``
     - nothing
   * - 0x01
     - ``add rd, rs, rt``
     - rd = rs + rt
   * - 0x02
     - ``sub rd, rs, rt``
     - rd = rs - rt
   * - 0x03
     - ``and rd, rs, rt``
     - rd = rs AND rt
   * - 0x04
     - ``or rd, rs, rt``
     - rd = rs OR rt
   * - 0x05
     - ``xor rd, rs, rt``
     - rd = rs XOR rt
   * - 0x06
     - ``sll rd, rs, rt``
     - rd = rs << rt[4:0]
   * - 0x07
     - ``srl rd, rs, rt``
     - rd = rs >> rt[4:0], zero fill
   * - 0x08
     - ``sra rd, rs, rt``
     - rd = rs >> rt[4:0], sign fill
   * - 0x09
     - ``slt rd, rs, rt``
     - rd = 1 if rs < rt as signed numbers, else 0
   * - 0x0A
     - ``sltu rd, rs, rt``
     - rd = 1 if rs < rt as unsigned numbers, else 0
   * - 0x0B
     - ``min rd, rs, rt``
     - rd = the smaller of rs and rt, signed
   * - 0x0C
     - ``max rd, rs, rt``
     - rd = the larger of rs and rt, signed
   * - 0x0D
     - ``abs rd, rs``
     - rd = \|rs\|, and 0x7FFFFFFF for rs = 0x80000000
   * - 0x10
     - ``addi rd, rs, imm``
     - rd = rs + sx(imm16)
   * - 0x11
     - ``andi rd, rs, imm``
     - rd = rs AND zx(imm16)
   * - 0x12
     - ``ori rd, rs, imm``
     - rd = rs OR zx(imm16)
   * - 0x13
     - ``xori rd, rs, imm``
     - rd = rs XOR zx(imm16)
   * - 0x14
     - ``lui rd, imm``
     - rd = imm16 << 16
   * - 0x15
     - ``slli rd, rs, n``
     - rd = rs << imm16[4:0]
   * - 0x16
     - ``srli rd, rs, n``
     - rd = rs >> imm16[4:0], zero fill
   * - 0x17
     - ``srai rd, rs, n``
     - rd = rs >> imm16[4:0], sign fill
   * - 0x18
     - ``slti rd, rs, imm``
     - rd = 1 if rs < sx(imm16) as signed numbers, else 0
   * - 0x19
     - ``extu rd, rs, rt, p, n`` and ``exts rd, rs, rt, p, n``
     - the n bits (1 to 32) starting at bit p (0 to 31) of the 64-bit value {rt, rs},
       zero extended (extu) or sign extended (exts). imm11 holds p in 4:0, n mod 32 in
       9:5 (0 stands for 32) and 1 for exts in bit 10
   * - 0x20
     - ``ld rd, [rs + imm]``
     - rd = data RAM word (rs + imm11) mod 2048
   * - 0x21
     - ``st rt, [rs + imm]``
     - data RAM word (rs + imm11) mod 2048 = rt
   * - 0x22
     - ``ldc rd, k``
     - rd = word imm11[3:0] of the channel's own 16 words
   * - 0x23
     - ``stc rt, k``
     - word imm11[3:0] of the channel's own 16 words = rt
   * - 0x24
     - ``drd rd, k``
     - rd = dump word imm11[3:0]
   * - 0x25
     - ``mfs rd, s``
     - rd = special register imm11[4:0]
   * - 0x26
     - ``mts s, rs``
     - special register imm11[4:0] = rs, ignored for a read-only or undefined one
   * - 0x28
     - ``mul rs, rt``
     - P = rs[17:0] x rt[17:0], both signed
   * - 0x29
     - ``mac rs, rt``
     - P = P + rs[17:0] x rt[17:0]
   * - 0x2A
     - ``msu rs, rt``
     - P = P - rs[17:0] x rt[17:0]
   * - 0x2B
     - ``mfp rd, n``
     - rd = bits 31:0 of P >> imm11[5:0] with sign fill
   * - 0x2C
     - ``vec rs, rt``
     - CORDIC vectoring of x = rs, y = rt
   * - 0x2D
     - ``rot rs, rt``
     - CORDIC rotation of x = rs, y = rt by the angle in CZ
   * - 0x2E
     - ``div rs, rt``
     - CZ = rs x 2^16 / rt, see *CORDIC*
   * - 0x30
     - ``cmd op, lane, rs, rt``
     - channel command with opcode imm11[3:0] and lane imm11[9:4], sets A
   * - 0x31
     - ``nco rs, rt``
     - NCO command with carrier rate rs and code rate rt, sets A
   * - 0x32
     - ``job``
     - acquisition job from JOB0 to JOB5, sets A
   * - 0x33
     - ``soft rs, kind``
     - soft value rs[15:0] of kind imm11[1:0], sets A
   * - 0x34
     - ``rec rs, rt``
     - loop status record, sets A
   * - 0x35
     - ``jal rd, target``
     - rd = address of the next instruction, then jump to imm11
   * - 0x36
     - ``jr rs``
     - jump to rs[10:0]
   * - 0x37
     - ``end``
     - end of the routine
   * - 0x38
     - ``beq rs, rt, target``
     - jump to imm11 if rs = rt
   * - 0x39
     - ``bne rs, rt, target``
     - jump to imm11 if rs differs from rt
   * - 0x3A
     - ``blt rs, rt, target``
     - jump to imm11 if rs < rt, signed
   * - 0x3B
     - ``bge rs, rt, target``
     - jump to imm11 if rs >= rt, signed
   * - 0x3C
     - ``jmp target``
     - jump to imm11
   * - 0x3D
     - ``ba target``
     - jump to imm11 if A is 1
   * - 0x3E
     - ``bna target``
     - jump to imm11 if A is 0

Opcodes 0x0E, 0x0F, 0x1A to 0x1F, 0x27, 0x2F and 0x3F are illegal. ``mts`` writes CZ,
AUX and JOB0 to JOB5 only.

Special registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Access
     - Contents
   * - 0
     - CHANNEL
     - RO
     - channel 4:0, band 6:5 and generation 11:8 of the dump being served
   * - 1
     - EFFBLOCK
     - RO
     - bits 15:0 are the dump's block field plus 8, modulo 2^16
   * - 2
     - EPOCH
     - RO
     - bits 15:0 are the dump's epoch field
   * - 3
     - CX
     - RO
     - CORDIC result x
   * - 4
     - CY
     - RO
     - CORDIC result y
   * - 5
     - CZ
     - RW
     - CORDIC angle or quotient
   * - 6
     - AUX
     - RW
     - data of ``cmd``, code error of ``rec``
   * - 7
     - CYCLES
     - RO
     - cycles since the routine started, as defined under *Cycle limit*
   * - 8 to 13
     - JOB0 to JOB5
     - RW
     - job words of ``job``
   * - 14
     - MODE
     - RO
     - the MODE word as read at dispatch
   * - 15
     - FLAGS
     - RO
     - A in bit 0

Undefined special registers read as 0. AUX, CZ and JOB0 to JOB5 are 0 after reset and
keep their values across routines.

Unit instructions
~~~~~~~~~~~~~~~~~

``cmd``, ``nco``, ``job``, ``soft`` and ``rec`` never wait. Each presents its transfer in
the cycle it executes if the receiver is ready in that cycle, and then sets A to 1 and
the transfer has happened. If the receiver is not ready it sets A to 0, nothing is sent
and ``LOOP_REFUSALS`` increments. The program then leaves its state so that the work is
done again at the channel's next dump, because the processor never retries by itself.

``cmd`` and ``nco`` go to the command queue of the band of the dump being served
(``loop_cmd_valid`` and ``loop_cmd_data`` slice b). The receiver is ready when
``loop_cmd_ready`` of that band is high. The command word has the source bit 1, the
channel and generation of the dump, arguments 0 and 1 from rs and rt, and the data
(argument 2) from AUX for ``cmd``. ``nco`` sends opcode CMD_NCO with lane 0 and the data
EFFBLOCK, so the update takes effect at the dump's block plus 8. ``cmd`` accepts any
opcode, and the scheduler rejects or executes it. The scheduler's result returns on
``loop_result_valid``. Results with a status other than OK are counted in
``LOOP_RESULT_ERRORS`` and are otherwise not visible to the program.

``job`` presents JOB0 to JOB5 on ``loop_job_data`` (JOB0 in bits 31:0) and is ready with
``loop_job_ready``. ``soft`` presents ``soft_data`` with the value rs[15:0], the epoch
field, generation, channel and band of the dump and the kind, and is ready with
``soft_ready``.

``rec`` emits a loop status record (type 2) on the loop record port and is ready when
``loop_record_ready`` is high and no earlier record is still being sent. The record is
sent as beat 0 in the executing cycle and beats 1 to 3 in the next three cycles. A
``rec`` that executes while beats are still being sent waits until the last one has gone.

.. list-table::
   :header-rows: 1

   * - Record bits
     - Field
     - Source
   * - 3:0
     - type
     - 2
   * - 14:4
     - band, channel, generation
     - the dump being served
   * - 23:16
     - routine status
     - rs[7:0]
   * - 31:24
     - lock flags
     - rs[15:8]
   * - 47:32
     - C/N0 estimate, 1/256 dB-Hz
     - rs[31:16]
   * - 79:48
     - carrier frequency error
     - rt
   * - 111:80
     - code error
     - AUX
   * - 15 and 511:112
     - zero
     -

Timing and hazards
~~~~~~~~~~~~~~~~~~

Every instruction issues in one cycle, and the results of one instruction are visible to
the next in program order. The hardware interlocks every hazard, so a program never
needs padding for correctness. The following cost extra cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Extra cycles
   * - taken branch, ``jmp``, ``jal``, ``jr``
     - 2
   * - use of the result of ``ld``, ``ldc`` or ``drd`` by the next instruction
     - 1
   * - ``mfp`` after ``mul``, ``mac`` or ``msu``
     - until 5 cycles after the last multiply issued
   * - ``vec``, ``rot``, ``div``, reading CX, CY or CZ, or ``mts`` to CZ while the CORDIC works
     - until it is done, 31 cycles after ``vec`` or ``rot`` and 49 after ``div``
   * - ``rec`` while a record is being sent
     - until 4 cycles after the previous ``rec``
   * - ``ld``, ``st``, ``ldc`` or ``stc`` in a cycle taken by an acquisition result or a
       host access
     - 1 for each such cycle
   * - ``drd`` in a cycle in which the band's engine writes a beat
     - 1 for each such cycle

Multiplies issue one a cycle, and a chain of ``mac`` runs at full rate. The first
instruction of a routine executes in routine cycle 3 (see *Cycle limit*). A routine that
executes E instructions, counting ``end``, with B taken branches and S stall cycles
therefore reports ``LOOP_LAST_CYCLES`` = 3 + E + 2B + S. Routines served back to back
start ``LOOP_LAST_CYCLES`` + 8 cycles apart, which is the cost of a dispatch.

Multiplier
~~~~~~~~~~

The operands are the low 18 bits of rs and rt as signed numbers. The 36-bit product is
sign extended to 48 bits and written to, added to or subtracted from P, which wraps at
48 bits. ``mfp rd, n`` returns bits n + 31 to n of P with the sign of P filling above bit
47, for n from 0 to 63.

CORDIC
~~~~~~

Angles are in units of 2^-32 of a full cycle, so 0x40000000 is a quarter turn and an angle
wraps at 32 bits. The CORDIC works on 36-bit signed values X and Y and a 32-bit angle Z.
The table A_i = round(2^32 atan(2^-i) / (2 pi)) for i = 0 to 29 is 536870912,
316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245, 2670163,
1335087, 667544, 333772, 166886, 83443, 41722, 20861, 10430, 5215, 2608, 1304, 652,
326, 163, 81, 41, 20, 10, 5, 3, 1. Shifts of X and Y are arithmetic (floor).

``vec rs, rt``
   X = 4 rs and Y = 4 rt. If X < 0, X and Y are negated and Z = 0x80000000, otherwise
   Z = 0. Then for i = 0 to 29, with X' = X >> i and Y' = Y >> i taken before the step:
   if Y >= 0 then X = X + Y', Y = Y - X' and Z = Z + A_i, else X = X - Y', Y = Y + X' and
   Z = Z - A_i.

``rot rs, rt``
   X = 4 rs, Y = 4 rt and Z = CZ. If bits 31 and 30 of Z differ, X and Y are negated and
   Z = Z - 0x80000000. Then for i = 0 to 29: if Z as a signed number is >= 0 then
   X = X - Y', Y = Y + X' and Z = Z - A_i, else X = X + Y', Y = Y - X' and Z = Z + A_i.

After ``vec`` and ``rot``, CX = sat(X >> 2), CY = sat(Y >> 2) and CZ = Z, where sat
limits to -2^31 to 2^31 - 1. ``vec`` thus gives the angle of (rs, rt) in CZ and
1.6467602 times its magnitude in CX. ``rot`` turns (rs, rt) counter-clockwise by the
angle and scales it by the same gain.

``div rs, rt``
   With q = floor(\|rs\| x 2^16 / \|rt\|), CZ = q if rs and rt have the same sign (0
   counting as positive) and -q otherwise. If rt is 0 or q exceeds 2^31 - 1, q is taken
   as 2^31 - 1. CX and CY are unspecified after ``div``.

Cycle limit
~~~~~~~~~~~

A routine starts in the cycle its first instruction is fetched (CYCLES 0). The first
instruction executes three cycles later, so an ``mfs`` of CYCLES as the first instruction
reads 3. The routine ends in the cycle ``end`` executes. ``LOOP_LAST_CYCLES`` takes the count of that cycle plus one and
``LOOP_MAX_CYCLES`` the largest such value. If ``LOOP_LIMIT`` is not 0, the routine is
aborted in the cycle in which CYCLES equals ``LOOP_LIMIT``, even if ``end`` would have
executed in it, so a routine completes only if ``LOOP_LAST_CYCLES`` would be at most
``LOOP_LIMIT``. Every instruction that executed before takes full effect, and none after
it does. The entry is emptied, bit 31 of the channel's MODE word is set (read, modify and
write of the word as it is then), ``LOOP_ABORTS`` increments, ``LOOP_ABORT_CHANNEL`` takes
the band and channel and interrupt bit 0 pulses. The processor then goes on with the
queue. Multiplies and CORDIC operations in flight complete and their results stay
visible to the next routine.

Halt and restart
~~~~~~~~~~~~~~~~

Only an illegal opcode or a fetch from a control-store address at or above
``LOOP_PROG_SIZE`` halts the processor, and only when that instruction would execute,
so a fetch past a taken branch is harmless. The routine is abandoned with its entry
emptied, ``LOOP_CTRL`` bit 0 clears, ``LOOP_STATUS`` records the cause and the address,
and interrupt bit 1 pulses. The mailbox keeps accepting dumps while the processor is
halted or stopped, until entries are full.

Software restarts the processor by writing 1 to ``LOOP_CTRL`` bit 0, which also clears
the halted bit, the halt cause and the halt address. Writing 0 stops it after the
routine in progress, if any, has ended. The processor is stopped after reset.

A core reset stops the processor, empties the mailbox and the queue, sets every present
generation to 0 and returns every register of the page to its reset value. The control
store and the data RAM keep their contents, which are unknown after power-up, so software
loads both and sets ``LOOP_PROG_SIZE`` before it sets the run bit.

Host access
~~~~~~~~~~~

The control store is written and read through ``LOOP_CS_ADDR`` and ``LOOP_CS_DATA`` only
while the processor is stopped (``LOOP_STATUS`` bit 2). An access to ``LOOP_CS_DATA``
otherwise returns SLVERR and changes nothing, including the address. The data RAM is
reached through ``LOOP_DATA_ADDR`` and ``LOOP_DATA_DATA`` at any time. A host access is
served ahead of the processor, which loses one cycle if it needed the data RAM in that
cycle. Each access to a data register, read or write, increments its address register
modulo 2,048 when it completes without error. A data RAM access by the host and a store
of the program to the same word in neighbouring cycles take effect in the order they are
served, so software changes a MODE word only while the channel is disabled or the
processor is stopped.

Register page
~~~~~~~~~~~~~

The loop page is 0x0600 to 0x06FF. Counters are 32 bits and saturate.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x600
     - LOOP_CTRL
     - RW
     - 0
     - bit 0 run
   * - 0x604
     - LOOP_STATUS
     - RO
     - 0x4
     - bit 0 busy (a dispatch or routine in progress), bit 1 halted, bit 2 stopped (not
       busy and run clear), halt cause 5:4 (1 illegal opcode, 2 illegal address), halt
       address 26:16
   * - 0x608
     - LOOP_LIMIT
     - RW
     - 1200
     - cycle limit 15:0, 0 for none
   * - 0x60C
     - LOOP_PROG_SIZE
     - RW
     - 0
     - control-store words in use 11:0, at most 2,048
   * - 0x610
     - LOOP_CS_ADDR
     - RW
     - 0
     - control-store address 10:0
   * - 0x614
     - LOOP_CS_DATA
     - RW
     - 
     - control-store word at LOOP_CS_ADDR
   * - 0x618
     - LOOP_DATA_ADDR
     - RW
     - 0
     - data RAM address 10:0
   * - 0x61C
     - LOOP_DATA_DATA
     - RW
     - 
     - data RAM word at LOOP_DATA_ADDR
   * - 0x620
     - LOOP_DISPATCHES
     - RO
     - 0
     - routines started
   * - 0x624
     - LOOP_ABORTS
     - RO
     - 0
     - routines aborted by the cycle limit
   * - 0x628
     - LOOP_ABORT_CHANNEL
     - RO
     - 0
     - channel 4:0 and band 6:5 of the latest abort
   * - 0x62C
     - LOOP_MAILBOX_DROPS
     - RO
     - 0
     - dumps dropped at the mailbox
   * - 0x630
     - LOOP_STALE
     - RO
     - 0
     - mailbox entries dropped as stale
   * - 0x634
     - LOOP_REFUSALS
     - RO
     - 0
     - unit instructions refused
   * - 0x638
     - LOOP_RESULT_ERRORS
     - RO
     - 0
     - loop command results with a status other than OK
   * - 0x63C
     - LOOP_LAST_CYCLES
     - RO
     - 0
     - cycles of the latest routine that ended, 15:0
   * - 0x640
     - LOOP_MAX_CYCLES
     - RO
     - 0
     - largest LOOP_LAST_CYCLES since reset, 15:0
   * - 0x644
     - LOOP_QUEUE
     - RO
     - 0
     - references in the dispatch queue, 7:0

``LOOP_PROG_SIZE`` values above 2,048 are taken as 2,048. Writes to the control store and
the data RAM set bits 38:32 of the RAM word to 0, and they are never read.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit of IRQ_STATUS
     - ``loop_irq_event``
     - Event
   * - 18
     - 0
     - a routine was aborted by the cycle limit
   * - 19
     - 1
     - the processor halted
   * - 20
     - 2
     - a dump was dropped at the mailbox

Assembly syntax
~~~~~~~~~~~~~~~

``scripts/ml_loop_asm.py`` turns a source file into the control-store image, a text file
with one word a line as eight hexadecimal digits, from address 0 to the highest address
used. Gaps are filled with ``nop``. The number of lines is the value for
``LOOP_PROG_SIZE``.

- One instruction or directive a line. A comment starts with ``;`` or ``#`` and runs to
  the end of the line. Mnemonics, register and special register names are not case
  sensitive.
- A label is a name followed by a colon, alone or before an instruction, and stands for
  the address of the next instruction. Names are letters, digits and underscores, not
  starting with a digit.
- Registers are ``r0`` to ``r31``. Special registers are named ``channel``,
  ``effblock``, ``epoch``, ``cx``, ``cy``, ``cz``, ``aux``, ``cycles``, ``job0`` to
  ``job5``, ``mode`` and ``flags``, or given by number.
- An expression is a number (decimal, ``0x`` hexadecimal or ``0b`` binary, with an
  optional minus sign), a label, a constant, or such terms joined by ``+`` and ``-``.
  Command opcodes may be written by name (``write``, ``enable``, ``disable``, ``park``,
  ``init``, ``slew``, ``start``, ``nco``, ``cl_phase``, ``read``) and soft kinds as
  ``prompt``, ``data_power`` and ``pilot_power``.
- ``.equ name, expression`` defines a constant. ``.org expression`` continues at that
  address, which must not be below the current one. ``.word expression`` places a raw
  word.
- Memory operands are ``[rs + expression]``, ``[rs - expression]``, ``[rs]`` or
  ``[expression]`` (base ``r0``).
- An immediate that does not fit its field is an error, as is a duplicate label, an
  unknown name or a second instruction at one address. ``addi`` and ``slti`` take -32,768
  to 32,767, ``andi``, ``ori``, ``xori`` and ``lui`` take 0 to 65,535.

A small example::

    .equ KP, 0x1200
    .org 0
            jmp  pll            ; mode 0
    .org 16
    pll:    drd  r1, 2          ; I0 low word
            drd  r2, 3
            exts r3, r1, r2, 16, 27
            ldc  r4, 1
            addi r4, r4, KP
            mts  aux, r3
            nco  r4, r0
            bna  done
            stc  r4, 1
    done:   end
