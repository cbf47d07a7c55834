; Status record computed from every dump, with no commands
.org 0
        jmp  monitor            ; mode 0

.org 16
monitor:
        ; I0 and Q0 accumulators
        drd  r1, 2
        drd  r2, 3
        drd  r3, 4
        exts r4, r1, r2, 16, 27
        exts r5, r2, r3, 11, 27

        ; power from the low 18 bits of each
        mul  r4, r4
        mac  r5, r5

        ; epoch and effective block identify the dump
        mfs  r6, epoch
        slli r6, r6, 16
        mfs  r7, effblock
        andi r7, r7, 0xFFFF
        or   r6, r6, r7

        sub  r8, r4, r5
        mfp  r9, 4
        mts  aux, r9
        rec  r6, r8
        end
