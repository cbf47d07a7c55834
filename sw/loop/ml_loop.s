; CHANNEL WORDS
.equ W_MODE, 0
.equ W_FREQ, 1              ; carrier rate x 2^8
.equ W_ACCEL, 2             ; carrier rate x 2^22 per dump
.equ W_CODE_NOMINAL, 3      ; code rate word without Doppler
.equ W_AID, 4               ; chip rate / carrier frequency x 2^23 in 23:0
.equ W_PREV_I, 5
.equ W_PREV_Q, 6
.equ W_POWER, 7             ; prompt power average
.equ W_NOISE, 8             ; noise correlator power average
.equ W_NBD, 9               ; I^2 - Q^2 average
.equ W_CN0, 10              ; C/N0 15:0, lock flags 23:16, loss count 31:24
.equ W_XFREQ, 11            ; carrier frequency, 2^21 a kHz
.equ W_DLL_GAIN, 12
.equ W_CODE_ERROR, 13       ; discriminator x 2^16
.equ W_CARRIER, 14          ; carrier rate of the latest update
.equ W_CODE_RESIDUE, 15     ; code rate fraction carried to the next dump

; MODE BITS
.equ M_DATA_Q, 0x10         ; data symbols on -Q of the data arm
.equ M_GATED, 0x20          ; code loop on the gated correlator
.equ M_RECORD_DUE, 0x40
.equ M_JOB_WANTED, 0x80
.equ M_XCORR_FLAG, 0x800
.equ M_JOB_POSTED, 0x1000
.equ M_XCORR_CHECK, 0x2000
.equ M_SOFT, 0x4000

; LOCK FLAGS
.equ F_PHASE, 1
.equ F_SIGNAL, 2
.equ F_FLL, 4
.equ F_XCORR, 8

; PARAMETER SETS, 16 WORDS EACH
.equ PARAM_BASE, 0x600
.equ P_K1, 0
.equ P_K2, 1
.equ P_K3, 2
.equ P_KF1, 3
.equ P_KF2, 4
.equ P_FLL_DUMPS, 5
.equ P_SCALE, 6
.equ P_CN0_OFFSET, 7
.equ P_PLD_THRESHOLD, 8
.equ P_CN0_THRESHOLD, 9
.equ P_XCORR_MARGIN, 10
.equ P_XCORR_TOLERANCE, 11
.equ P_AVG_SHIFT, 12
.equ P_RECORD_MASK, 13
.equ P_SOFT_SHIFT, 14
.equ P_LOSS_DUMPS, 15

; JOB TEMPLATES, 8 WORDS A BAND
.equ JOB_BASE, 0x680

; ROUTINE TABLE
.org 0
        jmp  pll
        jmp  costas
        end

.org 16
pll:    addi r16, r0, 0
        jmp  track
costas: addi r16, r0, 1

; SETUP
track:  ldc  r1, W_MODE
        extu r2, r1, r0, 8, 3
        slli r2, r2, 4
        addi r2, r2, PARAM_BASE
        lui  r17, 1
        ori  r17, r17, 0xFFFF
        sub  r18, r0, r17
        ld   r19, [r2 + P_SCALE]
        addi r25, r0, 0

; CORRELATORS
        drd  r28, 2
        drd  r29, 3
        exts r4, r28, r29, 16, 27
        drd  r28, 4
        exts r5, r29, r28, 11, 27
        drd  r29, 5
        exts r6, r28, r29, 6, 27
        exts r7, r29, r0, 1, 27
        drd  r28, 6
        exts r8, r29, r28, 28, 27
        drd  r29, 7
        exts r9, r28, r29, 23, 27
        drd  r28, 8
        exts r10, r29, r28, 18, 27
        drd  r29, 9
        exts r11, r28, r29, 13, 27
        drd  r28, 10
        exts r12, r29, r28, 8, 27
        exts r13, r28, r0, 3, 27
        drd  r28, 14
        drd  r29, 15
        exts r14, r28, r29, 10, 27
        exts r15, r29, r0, 5, 27

; CARRIER DISCRIMINATOR
; The CORDIC runs while the correlators are scaled below.
        add  r20, r4, r0
        add  r21, r5, r0
        beq  r16, r0, phase
        bge  r4, r0, phase
        sub  r20, r0, r4
        sub  r21, r0, r5
phase:  vec  r20, r21

; SCALE TO 18 BITS
        sra  r4, r4, r19
        min  r4, r4, r17
        max  r4, r4, r18
        sra  r5, r5, r19
        min  r5, r5, r17
        max  r5, r5, r18
        sra  r6, r6, r19
        min  r6, r6, r17
        max  r6, r6, r18
        sra  r7, r7, r19
        min  r7, r7, r17
        max  r7, r7, r18
        sra  r8, r8, r19
        min  r8, r8, r17
        max  r8, r8, r18
        sra  r9, r9, r19
        min  r9, r9, r17
        max  r9, r9, r18
        sra  r10, r10, r19
        min  r10, r10, r17
        max  r10, r10, r18
        sra  r11, r11, r19
        min  r11, r11, r17
        max  r11, r11, r18
        sra  r12, r12, r19
        min  r12, r12, r17
        max  r12, r12, r18
        sra  r13, r13, r19
        min  r13, r13, r17
        max  r13, r13, r18
        sra  r14, r14, r19
        min  r14, r14, r17
        max  r14, r14, r18
        sra  r15, r15, r19
        min  r15, r15, r17
        max  r15, r15, r18

; CARRIER LOOP
        mfs  r20, cz
        srai r20, r20, 14
        ldc  r21, W_FREQ
        ldc  r22, W_ACCEL
        extu r27, r1, r0, 16, 12
        ld   r3, [r2 + P_FLL_DUMPS]
        blt  r27, r3, fll

; The pull-in leaves a noisy acceleration, which the PLL starts without.
        bne  r27, r3, pll_filter
        addi r22, r0, 0
pll_filter:
        ld   r28, [r2 + P_K3]
        mul  r20, r28
        mfp  r29, 7
        add  r22, r22, r29
        ld   r28, [r2 + P_K2]
        mul  r20, r28
        mfp  r29, 16
        srai r30, r22, 14
        add  r21, r21, r30
        add  r21, r21, r29
        ld   r28, [r2 + P_K1]
        mul  r20, r28
        mfp  r29, 14
        add  r23, r21, r29
        srai r23, r23, 8
        jmp  carrier_done

; Pull-in uses the phase change between dumps. The first dump has no
; previous prompt, so its stored zeros give no correction.
fll:    ori  r25, r25, F_FLL
        ldc  r28, W_PREV_I
        ldc  r29, W_PREV_Q
        mul  r28, r4
        mac  r29, r5
        mfp  r30, 5
        mul  r28, r5
        msu  r29, r4
        mfp  r31, 5
        beq  r16, r0, fll_vec
        bge  r30, r0, fll_vec
        sub  r30, r0, r30
        sub  r31, r0, r31
fll_vec:
        vec  r30, r31
        mfs  r20, cz
        srai r20, r20, 14
        ld   r28, [r2 + P_KF2]
        mul  r20, r28
        mfp  r29, 7
        add  r22, r22, r29
        ld   r28, [r2 + P_KF1]
        mul  r20, r28
        mfp  r29, 14
        srai r30, r22, 14
        add  r21, r21, r30
        add  r21, r21, r29
        srai r23, r21, 8

carrier_done:
        stc  r21, W_FREQ
        stc  r22, W_ACCEL
        stc  r4, W_PREV_I
        stc  r5, W_PREV_Q

; CODE LOOP
        mul  r4, r4
        mac  r5, r5
        mfp  r26, 5
        andi r3, r1, M_GATED
        bne  r3, r0, gated
        mul  r6, r6
        mac  r7, r7
        mfp  r28, 5
        mul  r8, r8
        mac  r9, r9
        mfp  r29, 5
        sub  r30, r28, r29
        add  r31, r28, r29
        jmp  code_divide
gated:  mul  r10, r4
        mac  r11, r5
        mfp  r30, 5
        add  r31, r26, r0
code_divide:
        div  r30, r31
        mfs  r20, cz
        min  r20, r20, r17
        max  r20, r20, r18
        stc  r20, W_CODE_ERROR
; A 0.1 Hz loop asks for a few code rate steps a dump, so the code rate is
; formed with 8 fraction bits and the fraction is carried to the next dump
; instead of being truncated. W_AID holds the nominal rate's fraction in 31:24.
        ldc  r28, W_DLL_GAIN
        mul  r20, r28
        mfp  r29, 16
        ldc  r28, W_AID
        extu r3, r28, r0, 24, 8
        add  r29, r29, r3
        extu r28, r28, r0, 0, 24
        srai r30, r23, 8
        mul  r30, r28
        mfp  r31, 7
        add  r29, r29, r31
        andi r30, r23, 255
        mul  r30, r28
        mfp  r31, 15
        add  r29, r29, r31
        ldc  r30, W_CODE_RESIDUE
        add  r29, r29, r30
        andi r30, r29, 255
        stc  r30, W_CODE_RESIDUE
        srai r29, r29, 8
        ldc  r24, W_CODE_NOMINAL
        add  r24, r24, r29

; NCO UPDATE
; A refused update is not repeated. The next dump sends fresh rates.
        nco  r23, r24
        ldc  r3, W_CARRIER
        sub  r3, r23, r3
        add  r24, r3, r0
        stc  r23, W_CARRIER

; POWER AVERAGES
        ld   r3, [r2 + P_AVG_SHIFT]
        mul  r14, r14
        mac  r15, r15
        mfp  r27, 5
        mul  r4, r4
        msu  r5, r5
        mfp  r28, 5
        ldc  r29, W_POWER
        sub  r30, r26, r29
        sra  r30, r30, r3
        add  r26, r29, r30
        stc  r26, W_POWER
        ldc  r29, W_NOISE
        sub  r30, r27, r29
        sra  r30, r30, r3
        add  r27, r29, r30
        stc  r27, W_NOISE
        ldc  r29, W_NBD
        sub  r30, r28, r29
        sra  r30, r30, r3
        add  r28, r29, r30
        stc  r28, W_NBD

; PHASE LOCK
        div  r28, r26
        mfs  r29, cz
        ld   r3, [r2 + P_PLD_THRESHOLD]
        blt  r29, r3, cn0
        ori  r25, r25, F_PHASE

; C/N0
; The ratio R = (P - N) / N x 2^16 is normalized, and log2 of its mantissa
; is m + 0.3466 m (1 - m).
cn0:    sub  r28, r26, r27
        div  r28, r27
        mfs  r28, cz
        addi r26, r0, 0
        bge  r0, r28, cn0_done
        addi r29, r0, 0
        srli r30, r28, 16
        bne  r30, r0, norm8
        slli r28, r28, 16
        addi r29, r29, 16
norm8:  srli r30, r28, 24
        bne  r30, r0, norm4
        slli r28, r28, 8
        addi r29, r29, 8
norm4:  srli r30, r28, 28
        bne  r30, r0, norm2
        slli r28, r28, 4
        addi r29, r29, 4
norm2:  srli r30, r28, 30
        bne  r30, r0, norm1
        slli r28, r28, 2
        addi r29, r29, 2
norm1:  srli r30, r28, 31
        bne  r30, r0, mantissa
        slli r28, r28, 1
        addi r29, r29, 1
mantissa:
        extu r30, r28, r0, 15, 16
        srli r31, r30, 2
        addi r3, r0, 16384
        sub  r3, r3, r31
        mul  r31, r3
        mfp  r31, 12
        addi r3, r0, 22715
        mul  r31, r3
        mfp  r31, 16
        add  r30, r30, r31
        addi r3, r0, 15
        sub  r3, r3, r29
        slli r3, r3, 16
        add  r30, r30, r3
        srai r30, r30, 4
        addi r3, r0, 12330
        mul  r30, r3
        mfp  r26, 16
        ld   r3, [r2 + P_CN0_OFFSET]
        add  r26, r26, r3
        max  r26, r26, r0
        lui  r3, 1
        addi r3, r3, -1
        min  r26, r26, r3
cn0_done:
        ld   r3, [r2 + P_CN0_THRESHOLD]
        blt  r26, r3, xcorr
        ori  r25, r25, F_SIGNAL

; CROSS-CORRELATION
; A channel whose carrier is a whole number of kHz from a channel of the same
; band that is stronger by the margin is taken to track that signal's
; cross-correlation.
xcorr:  srai r30, r23, 6
        min  r30, r30, r17
        max  r30, r30, r18
        lui  r3, 1
        ori  r3, r3, 16305
        mul  r30, r3
        mfp  r27, 7
        stc  r27, W_XFREQ
        andi r3, r1, M_XCORR_CHECK
        beq  r3, r0, xcorr_done
        ld   r4, [r2 + P_XCORR_MARGIN]
        ld   r5, [r2 + P_XCORR_TOLERANCE]
        mfs  r3, channel
        extu r28, r3, r0, 5, 2
        slli r28, r28, 9
        andi r29, r3, 31
        slli r29, r29, 4
        add  r29, r29, r28
        addi r31, r28, 384
        add  r30, r28, r0
xcorr_loop:
        beq  r30, r29, xcorr_next
        ld   r3, [r30 + W_MODE]
        andi r3, r3, M_XCORR_CHECK
        beq  r3, r0, xcorr_next
        ld   r3, [r30 + W_CN0]
        andi r3, r3, 0xFFFF
        sub  r3, r3, r26
        blt  r3, r4, xcorr_next
        ld   r3, [r30 + W_XFREQ]
        sub  r3, r27, r3
        slli r3, r3, 11
        srai r3, r3, 11
        abs  r3, r3
        blt  r3, r5, xcorr_hit
xcorr_next:
        addi r30, r30, 16
        bne  r30, r31, xcorr_loop
        jmp  xcorr_done
xcorr_hit:
        ori  r25, r25, F_XCORR
xcorr_done:

; LOSS OF LOCK
; The loss count rises on dumps without signal and falls on dumps with it, so
; noise that crosses the threshold now and then cannot hold it at zero.
        ldc  r3, W_CN0
        srli r28, r3, 24
        andi r3, r25, F_SIGNAL
        beq  r3, r0, losing
        addi r28, r28, -1
        max  r28, r28, r0
        jmp  loss_done
losing: addi r28, r28, 1
        addi r3, r0, 255
        min  r28, r28, r3
        ld   r3, [r2 + P_LOSS_DUMPS]
        blt  r28, r3, loss_done
        andi r3, r1, M_JOB_POSTED
        bne  r3, r0, loss_done
        ori  r1, r1, M_JOB_WANTED
loss_done:
        slli r3, r28, 24
        slli r29, r25, 16
        or   r3, r3, r29
        or   r3, r3, r26
        stc  r3, W_CN0

; SOFT VALUE
; A refused value is not repeated, because its epoch would be wrong. The
; symbol path erases the missing epoch. The first dump after activation
; carries the start block in its epoch field, so it passes no value.
        andi r3, r1, M_SOFT
        beq  r3, r0, job
        drd  r3, 0
        andi r3, r3, 0x8000
        bne  r3, r0, job
        add  r28, r12, r0
        andi r3, r1, M_DATA_Q
        beq  r3, r0, soft_scale
        sub  r28, r0, r13
soft_scale:
        ld   r3, [r2 + P_SOFT_SHIFT]
        sra  r28, r28, r3
        addi r29, r0, 32767
        min  r28, r28, r29
        sub  r29, r0, r29
        max  r28, r28, r29
        soft r28, prompt

; ACQUISITION JOB
; The job stays wanted until the port takes it.
job:    andi r3, r1, M_JOB_WANTED
        beq  r3, r0, record
        mfs  r28, channel
        extu r29, r28, r0, 5, 2
        slli r29, r29, 3
        addi r29, r29, JOB_BASE
        ld   r30, [r29]
        andi r31, r28, 31
        slli r3, r31, 16
        or   r30, r30, r3
        slli r3, r31, 8
        or   r30, r30, r3
        extu r3, r28, r0, 8, 4
        slli r3, r3, 21
        or   r30, r30, r3
        mts  job0, r30
        ld   r30, [r29 + 1]
        mts  job1, r30
        ld   r30, [r29 + 2]
        mts  job2, r30
        ld   r30, [r29 + 3]
        mts  job3, r30
        ld   r30, [r29 + 4]
        mts  job4, r30
        ld   r30, [r29 + 5]
        mts  job5, r30
        job
        bna  record
        xori r1, r1, M_JOB_WANTED
        ori  r1, r1, M_JOB_POSTED

; STATUS RECORD
; Sent every few dumps as the mask gives. A refused record stays due.
record: extu r27, r1, r0, 16, 12
        ld   r3, [r2 + P_RECORD_MASK]
        and  r3, r27, r3
        bne  r3, r0, record_check
        ori  r1, r1, M_RECORD_DUE
record_check:
        andi r3, r1, M_RECORD_DUE
        beq  r3, r0, finish
        andi r28, r1, 15
        slli r29, r25, 8
        or   r28, r28, r29
        slli r29, r26, 16
        or   r28, r28, r29
        ldc  r29, W_CODE_ERROR
        mts  aux, r29
        rec  r28, r24
        bna  finish
        xori r1, r1, M_RECORD_DUE

; MODE WORD
finish: addi r27, r27, 1
        addi r3, r0, 4095
        min  r27, r27, r3
        lui  r3, 0xF000
        ori  r3, r3, 0xFFFF
        and  r1, r1, r3
        slli r3, r27, 16
        or   r1, r1, r3
        andi r3, r25, F_XCORR
        beq  r3, r0, clear_flag
        ori  r1, r1, M_XCORR_FLAG
        jmp  store_mode
clear_flag:
        ori  r1, r1, M_XCORR_FLAG
        xori r1, r1, M_XCORR_FLAG
store_mode:
        stc  r1, W_MODE
        end
