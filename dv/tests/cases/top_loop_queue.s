; Bursts of six commands a dump, stopped at the first refusal and resumed at the
; next dump with the refused sequence number
.equ SEQUENCE, 1                ; channel word: next command to send
.equ RECORDS_LOST, 2            ; channel word: refused records
.equ UNDEFINED_OP, 15

.org 0
        jmp  queue              ; mode 0

.org 16
queue:
        ldc  r1, SEQUENCE
        mfs  r2, effblock
        andi r2, r2, 0xFFFF
        mfs  r3, epoch
        slli r3, r3, 16
        or   r3, r3, r2
        mts  aux, r1

        ; sequence numbers of the burst
        addi r11, r1, 1
        addi r12, r1, 2
        addi r13, r1, 3
        addi r14, r1, 4
        addi r15, r1, 5

        ; back to back, so the loop part of the queue fills
        cmd  read, 0, r1, r2
        bna  stop0
        cmd  UNDEFINED_OP, 0, r11, r2
        bna  stop1
        cmd  read, 0, r12, r2
        bna  stop2
        cmd  read, 0, r13, r2
        bna  stop3
        cmd  read, 0, r14, r2
        bna  stop4
        cmd  read, 0, r15, r2
        bna  stop5
        addi r4, r1, 6
        jmp  done

        ; first sequence number not sent
stop0:  addi r4, r1, 0
        jmp  done
stop1:  addi r4, r1, 1
        jmp  done
stop2:  addi r4, r1, 2
        jmp  done
stop3:  addi r4, r1, 3
        jmp  done
stop4:  addi r4, r1, 4
        jmp  done
stop5:  addi r4, r1, 5

done:
        stc  r4, SEQUENCE
        slli r5, r1, 16
        andi r6, r4, 0xFFFF
        or   r5, r5, r6
        rec  r3, r5
        ba   sent
        ldc  r6, RECORDS_LOST
        addi r6, r6, 1
        stc  r6, RECORDS_LOST
sent:
        end
