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
.equ W_XFREQ, 11            ; filter frequency F, 2^21 a kHz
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
.equ M_SOURCE, 0x8000       ; publish the epoch sample for a handover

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

; HANDOVER AREAS
.equ X_BASE, 384            ; four extension words a channel, 512 b + 384 + 4 c
.equ X_STATE, 0
.equ X_EPOCH, 1             ; CM epoch parity in bit 31
.equ X_REMAINING, 2
.equ X_CANDIDATES, 3
.equ X_OVERLAY, 3           ; L1C, written by firmware
.equ AIDED_BASE, 0x6A0      ; aided job settings, 16 words at AIDED_BASE + 16 b
.equ CL_LAYOUT, 0x6D0       ; correlator lanes 4 to 7 for CL tracking
.equ SOURCE_BASE, 0x6E0     ; latest epoch sample of L1 channel c
.equ L1C_BASE, 0x700        ; L1C settings
.equ L_SIDE_DUMPS, 0        ; dumps in a row a side peak must win, 0 for no moves
.equ SOURCE_EPOCH, 0x740    ; epoch field of that sample

; AIDED JOB SETTINGS
.equ A_JOB0, 0
.equ A_JOB1, 1
.equ A_SPACING, 2
.equ A_BINS, 3
.equ A_START_LEAD, 4
.equ A_CHIP_LEAD, 5
.equ A_SAMPLE_RATIO, 6
.equ A_HALF_CHIPS, 7
.equ A_FIRST_OFFSET, 8
.equ A_BIN_STEP, 9
.equ A_CENTER_BIN, 10
.equ A_MS_CHIPS, 11
.equ A_DUMP_SAMPLES, 12
.equ A_POWER_SHIFT, 13
.equ A_TIMEOUT, 14

; CHANNEL WORDS DURING THE AIDED HANDOVER
.equ W_SOURCE, 5            ; source channel address 10:0, carrier ratio x 2^17 in 31:14
.equ W_INIT0, 6
.equ W_INIT1, 7
.equ W_INIT2, 8
.equ W_RATE_OFFSET, 10      ; code rate offset of the latest update

; DISCRIMINATOR KINDS IN R16
.equ KIND_CL_SEARCH, 2
.equ KIND_L2_DETECT, 3
.equ KIND_L1C_SEARCH, 4
.equ KIND_L1C_INVERTED, -2

; L1C ROUTINES AND CODE MOVES
.equ R_L1C_COSTAS, 7
.equ R_L1C_PLL, 8
.equ MOVE_AHEAD, 1
.equ MOVE_BACK, 3
.equ SIGN_DUMPS, 4          ; dumps the sign check waits for a move to show

; ACQUISITION RESULT SLOTS
.equ ACQ_RESULTS, 0x780
.equ ACQ_RECORD_TYPE, 6

; ROUTINE TABLE
.org 0
        jmp  pll
        jmp  costas
        end
        jmp  cl_search
        jmp  aided
        jmp  pll_inverted
        jmp  l2_detect
        jmp  l1c_costas
        jmp  l1c_pll
        jmp  l1c_inverted
        jmp  l1c_handover

.org 16
pll:    addi r16, r0, 0
        jmp  track
pll_inverted:
        addi r16, r0, -1
        jmp  track
cl_search:
        addi r16, r0, KIND_CL_SEARCH
        jmp  track
l2_detect:
        addi r16, r0, KIND_L2_DETECT
        jmp  track
l1c_costas:
        addi r16, r0, KIND_L1C_SEARCH
        jmp  track
l1c_pll:
        addi r16, r0, 0
        jmp  track
l1c_inverted:
        addi r16, r0, KIND_L1C_INVERTED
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
        blt  r16, r0, invert
        bge  r4, r0, phase
invert: sub  r20, r0, r4
        sub  r21, r0, r5
phase:  andi r3, r1, 15
        slti r3, r3, R_L1C_PLL
        beq  r3, r0, sign_check
carrier_vec:
        vec  r20, r21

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
        beq  r27, r0, fll_first
        mul  r28, r4
        mac  r29, r5
        mfp  r30, 5
        mul  r28, r5
        msu  r29, r4
        mfp  r31, 5
        bge  r0, r16, fll_vec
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

; The first dump has no previous prompt, so the FLL leaves the frequency alone
fll_first:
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
        andi r3, r1, 15
        slti r3, r3, R_L1C_COSTAS
        beq  r3, r0, side_peak
        nco  r23, r24
nco_done:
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
; cross-correlation. The scan compares the filter frequency F, because the
; proportional term of the rate moves by several Hz a dump on a weak channel.
xcorr:  srai r30, r21, 14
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
        addi r3, r0, KIND_L2_DETECT
        beq  r16, r3, powers
        add  r28, r12, r0
        andi r3, r1, M_DATA_Q
        beq  r3, r0, soft_sign
        sub  r28, r0, r13
soft_sign:
        addi r3, r0, KIND_L1C_INVERTED
        bne  r16, r3, soft_scale
        sub  r28, r0, r28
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
        extu r29, r1, r0, 28, 2
        slli r29, r29, 4
        or   r28, r28, r29
        slli r29, r25, 8
        or   r28, r28, r29
        slli r29, r26, 16
        or   r28, r28, r29
        ldc  r29, W_CODE_ERROR
        mts  aux, r29
        rec  r28, r24
        bna  finish
        xori r1, r1, M_RECORD_DUE
        lui  r3, 0xCFFF
        ori  r3, r3, 0xFFFF
        and  r1, r1, r3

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
        andi r3, r1, M_SOURCE
        bne  r3, r0, publish
tails:  addi r3, r0, KIND_CL_SEARCH
        beq  r16, r3, cl_tail
        addi r3, r0, KIND_L1C_SEARCH
        beq  r16, r3, l1c_tail
        end

; EPOCH OF A HANDOVER SOURCE
; Tracking sample of the epoch modulo 2^25, which the block field allows.
publish:
        mfs  r3, effblock
        addi r3, r3, -8
        slli r3, r3, 9
        drd  r28, 1
        extu r28, r28, r0, 19, 9
        add  r3, r3, r28
        slli r3, r3, 7
        srli r3, r3, 7
        mfs  r28, channel
        andi r28, r28, 31
        st   r3, [r28 + SOURCE_BASE]
        mfs  r3, epoch
        st   r3, [r28 + SOURCE_EPOCH]
        jmp  tails

; ARM POWERS OF THE L2 DETECT PROFILE
; The pilot arm correlates twice the chips of the CM arm, so its power is halved
; to give noise alone equal mean sums. The pilot power ends the symbol path's
; window, so it goes second and only after the data power was taken. Reading
; correlator 5 between the two keeps them further apart than the symbol path
; stays busy.
powers: ld   r3, [r2 + P_SOFT_SHIFT]
        addi r29, r0, 32767
        sub  r30, r0, r29
        lui  r31, 1
        addi r31, r31, -1
        sra  r4, r12, r3
        min  r4, r4, r29
        max  r4, r4, r30
        sra  r5, r13, r3
        min  r5, r5, r29
        max  r5, r5, r30
        mul  r4, r4
        mac  r5, r5
        mfp  r28, 8
        min  r28, r28, r31
        soft r28, data_power
        bna  job
        drd  r8, 10
        drd  r9, 11
        exts r6, r8, r9, 30, 27
        drd  r8, 12
        exts r7, r9, r8, 25, 27
        sra  r6, r6, r19
        min  r6, r6, r17
        max  r6, r6, r18
        sra  r7, r7, r19
        min  r7, r7, r17
        max  r7, r7, r18
        sra  r6, r6, r3
        min  r6, r6, r29
        max  r6, r6, r30
        sra  r7, r7, r3
        min  r7, r7, r29
        max  r7, r7, r30
        mul  r6, r6
        mac  r7, r7
        mfp  r28, 9
        min  r28, r28, r31
        soft r28, pilot_power
        jmp  job

; CM-TO-CL HANDOVER
; Runs after the Costas body on CM. X_STATE holds the stage in 1:0, the CL sign
; in 2, the candidates tried in 15:8 and the CL lanes written in 19:16.
cl_tail:
        mfs  r2, channel
        extu r3, r2, r0, 5, 2
        slli r3, r3, 9
        andi r4, r2, 31
        slli r4, r4, 2
        add  r2, r3, r4
        ld   r3, [r2 + X_BASE + X_STATE]
        ld   r4, [r2 + X_BASE + X_EPOCH]
        drd  r5, 0
        andi r5, r5, 0x8000
        bne  r5, r0, cl_done
        mfs  r6, epoch
        andi r7, r3, 3
        beq  r7, r0, cl_idle
        addi r8, r0, 3
        beq  r7, r8, cl_switch

; PILOT TEST
; The installed phase stays, so a test after a lost dump is still valid. Stage 1
; tests the first full integration after the install and stage 2 the next one.
; The probe must reach half way from the noise average to the prompt average.
        sub  r8, r6, r4
        slli r8, r8, 16
        srai r8, r8, 16
        blt  r8, r7, cl_done
        drd  r8, 10
        drd  r9, 11
        exts r12, r8, r9, 30, 27
        drd  r8, 12
        exts r13, r9, r8, 25, 27
        min  r12, r12, r17
        max  r12, r12, r18
        min  r13, r13, r17
        max  r13, r13, r18
        mul  r12, r12
        mac  r13, r13
        mfp  r15, 5
        ldc  r14, W_POWER
        ldc  r10, W_NOISE
        add  r14, r14, r10
        srai r14, r14, 1
        blt  r15, r14, cl_miss
        addi r8, r0, 2
        beq  r7, r8, cl_found
        lui  r8, 0xFFFF
        ori  r8, r8, 0xFFF8
        and  r3, r3, r8
        ori  r3, r3, 2
        bge  r12, r0, cl_store
        ori  r3, r3, 4
        jmp  cl_store
cl_found:
        lui  r8, 0xFFF0
        ori  r8, r8, 0xFFFC
        and  r3, r3, r8
        ori  r3, r3, 3
        jmp  cl_switch

; Candidates are taken in turn from the first one, and the search starts again
; after the last, because a request that the scheduler rejected looks like a miss.
cl_miss:
        extu r8, r3, r0, 8, 8
        addi r8, r8, 1
        ld   r9, [r2 + X_BASE + X_CANDIDATES]
        extu r9, r9, r0, 8, 7
        addi r10, r0, 75
        beq  r9, r0, cl_count
        min  r10, r10, r9
cl_count:
        blt  r8, r10, cl_next
        addi r8, r0, 0
cl_next:
        lui  r9, 0xFFFF
        ori  r9, r9, 0x00F8
        and  r3, r3, r9
        slli r8, r8, 8
        or   r3, r3, r8
        jmp  cl_request

; The lock flag is also set while the averages start from zero, so the search
; waits for 32 dumps of them. The CL sign taken in the test needs Costas settled.
cl_idle:
        andi r8, r25, F_PHASE
        beq  r8, r0, cl_done
        slti r8, r27, 32
        bne  r8, r0, cl_done

; CL PHASE REQUEST
; The CM epoch that ends dump k has number (k + p) / 2 when k + p is even, p
; being the parity bit. Candidate h stands for phase h + n at CM epoch n.
cl_request:
        srli r8, r4, 31
        add  r9, r6, r8
        andi r9, r9, 1
        addi r10, r6, 2
        sub  r10, r10, r9
        andi r10, r10, 0xFFFF
        add  r11, r10, r8
        srli r11, r11, 1
        ld   r12, [r2 + X_BASE + X_CANDIDATES]
        andi r12, r12, 127
        add  r11, r11, r12
        extu r12, r3, r0, 8, 8
        add  r11, r11, r12

; Modulo 75 by a reciprocal, which is at most one too large or too small
        addi r12, r0, 874
        mul  r11, r12
        mfp  r12, 16
        addi r13, r0, 75
        mul  r12, r13
        mfp  r12, 0
        sub  r11, r11, r12
        blt  r11, r13, cl_low
        sub  r11, r11, r13
cl_low: bge  r11, r0, cl_send
        add  r11, r11, r13
cl_send:
        slli r12, r10, 16
        or   r12, r12, r11
        mts  aux, r12
        cmd  cl_phase, 0, r0, r0
        bna  cl_done
        lui  r12, 0xFFFF
        ori  r12, r12, 0xFFF8
        and  r3, r3, r12
        ori  r3, r3, 1
        lui  r12, 0x8000
        and  r4, r4, r12
        or   r4, r4, r10
        jmp  cl_store

; TRACKING ARM TO CL
; One WRITE a lane. A refused one is sent again at the next dump, and Costas
; goes on meanwhile because it works on either arm.
cl_switch:
        extu r8, r3, r0, 16, 4
        bne  r8, r0, cl_lane5
        ld   r9, [r0 + CL_LAYOUT]
        mts  aux, r9
        cmd  write, 4, r0, r0
        bna  cl_progress
        addi r8, r0, 1
cl_lane5:
        addi r9, r0, 1
        bne  r8, r9, cl_lane6
        ld   r9, [r0 + CL_LAYOUT + 1]
        mts  aux, r9
        cmd  write, 5, r0, r0
        bna  cl_progress
        addi r8, r0, 2
cl_lane6:
        addi r9, r0, 2
        bne  r8, r9, cl_lane7
        ld   r9, [r0 + CL_LAYOUT + 2]
        mts  aux, r9
        cmd  write, 6, r0, r0
        bna  cl_progress
        addi r8, r0, 3
cl_lane7:
        ld   r9, [r0 + CL_LAYOUT + 3]
        mts  aux, r9
        cmd  write, 7, r0, r0
        bna  cl_progress
        addi r8, r0, 4

; Costas may have locked half a cycle off, which the sign of the CL prompt
; shows, and then the PLL runs on the negated prompt. The first dump of the
; new routine sends a status record, so firmware sees the switch.
        lui  r9, 0xFFFF
        ori  r9, r9, 0xFFF0
        and  r1, r1, r9
        andi r9, r3, 4
        beq  r9, r0, cl_routine
        ori  r1, r1, 5
cl_routine:
        ori  r1, r1, M_RECORD_DUE
        stc  r1, W_MODE
cl_progress:
        lui  r9, 0xFFF0
        ori  r9, r9, 0xFFFF
        and  r3, r3, r9
        slli r8, r8, 16
        or   r3, r3, r8
cl_store:
        st   r3, [r2 + X_BASE + X_STATE]
        st   r4, [r2 + X_BASE + X_EPOCH]
cl_done:
        end

; L1-TO-L2/L5 HANDOVER
; Stage 0 follows the source carrier until the source is locked, stage 1 moves the
; code to the source timing, stage 2 waits for the aided search, stage 3 applies
; its code offset, then the channel goes to the routine in MODE bits 30:28.
aided:  ldc  r1, W_MODE
        mfs  r2, channel
        extu r3, r2, r0, 5, 2
        slli r4, r3, 4
        addi r4, r4, AIDED_BASE
        slli r5, r3, 9
        andi r6, r2, 31
        slli r6, r6, 2
        add  r5, r5, r6
        ld   r6, [r5 + X_BASE + X_STATE]
        ld   r7, [r5 + X_BASE + X_EPOCH]
        ld   r8, [r5 + X_BASE + X_REMAINING]
        lui  r29, 0x8000
        and  r29, r7, r29
        andi r7, r7, 0xFFFF

; DUMP TIME
        mfs  r9, effblock
        addi r9, r9, -8
        andi r9, r9, 0xFFFF
        drd  r10, 1
        extu r10, r10, r0, 19, 9
        slli r11, r9, 9
        add  r11, r11, r10
        slli r11, r11, 7
        srli r11, r11, 7

; CARRIER FROM THE SOURCE
        ldc  r12, W_SOURCE
        andi r13, r12, 0x7FF
        srli r14, r12, 14
        ld   r15, [r13 + W_FREQ]
        srai r16, r15, 16
        andi r17, r15, 0xFFFF
        mul  r16, r14
        mfp  r18, 1
        mul  r17, r14
        mfp  r19, 17
        add  r18, r18, r19
        ld   r20, [r13 + W_CN0]
        addi r22, r0, 0
        andi r21, r6, 3
        beq  r21, r0, ho_align
        addi r23, r0, 2
        beq  r21, r23, ho_wait

; CODE SLEW
; The offset sent at the previous dump ran from its effective block to this
; one's, so what it moved is known exactly and the rest is sent again.
ho_slew:
        ldc  r22, W_RATE_OFFSET
        sub  r23, r9, r7
        andi r23, r23, 0xFFFF
        srai r24, r22, 14
        mul  r24, r23
        mfp  r24, 0
        slli r24, r24, 7
        andi r25, r22, 0x3FFF
        mul  r25, r23
        mfp  r25, 7
        add  r24, r24, r25
        sub  r8, r8, r24
        add  r7, r9, r0
        abs  r24, r8
        lui  r25, 1
        addi r26, r0, 3
        bne  r21, r26, ho_limit
        addi r25, r0, 0x1000
ho_limit:
        blt  r24, r25, ho_settled

; An offset of at most an eighth of the code rate keeps the next dump close to
; its nominal time, so each step removes most of the rest.
        ld   r26, [r4 + A_DUMP_SAMPLES]
        div  r8, r26
        mfs  r22, cz
        ldc  r26, W_CODE_NOMINAL
        srli r26, r26, 3
        min  r22, r22, r26
        sub  r26, r0, r26
        max  r22, r22, r26
        jmp  ho_send

ho_settled:
        addi r22, r0, 0
        addi r26, r0, 3
        beq  r21, r26, ho_track
        ldc  r26, W_RATE_OFFSET
        bne  r26, r0, ho_send
        jmp  ho_post

ho_align:
        extu r23, r20, r0, 16, 1
        beq  r23, r0, ho_send
        drd  r23, 0
        andi r23, r23, 0x8000
        bne  r23, r0, ho_send

; Code timing from the source. Both codes start their milliseconds together at
; the satellite, so the fraction of a millisecond since the source epoch is the
; offset of this channel's code.
        extu r23, r12, r0, 4, 5
        ld   r23, [r23 + SOURCE_BASE]
        sub  r23, r11, r23
        slli r23, r23, 7
        srai r23, r23, 7
        addi r24, r0, 20460
        div  r23, r24
        mfs  r23, cz
        slli r23, r23, 16
        srai r23, r23, 16
        ld   r24, [r4 + A_MS_CHIPS]
        mul  r23, r24
        mfp  r8, 0
        addi r6, r0, 1
        addi r21, r0, 1
        add  r7, r9, r0
        stc  r0, W_RATE_OFFSET
        jmp  ho_slew

; AIDED JOB
; The replica starts A_CHIP_LEAD chips after the local chip at the reference
; sample, the dump plus A_HALF_CHIPS x A_SAMPLE_RATIO samples. On L5 that is the
; dump's own chip 0. On L2 the job is posted only at a dump between CM epochs,
; whose chip is A_HALF_CHIPS, so the reference is a quarter period on and the
; replica starts at the next CM epoch, code phase 0. The reference keeps the
; sample count of the result within the multiplier's range.
ho_post:
        mfs  r23, epoch
        srli r24, r29, 31
        add  r23, r23, r24
        andi r23, r23, 1
        ld   r24, [r4 + A_HALF_CHIPS]
        beq  r24, r0, ho_phase
        beq  r23, r0, ho_send
ho_phase:
        ld   r23, [r4 + A_CHIP_LEAD]
        srli r24, r24, 1
        sub  r23, r23, r24
        slli r23, r23, 13
        ldc  r24, W_INIT2
        or   r23, r23, r24

; Drift of an aided L5 job of several milliseconds: 32 (3 P - 61,380) with P the
; period in samples, about -1,964,160 / 2^31 of the aided code rate offset, which
; is the carrier rate times W_AID / 2^23. Other modes ignore the field.
        srai r26, r18, 16
        ldc  r27, W_AID
        extu r27, r27, r0, 0, 24
        mul  r26, r27
        mfp  r26, 14
        addi r27, r0, 1918
        mul  r26, r27
        mfp  r26, 21
        addi r26, r26, 1
        srai r26, r26, 1
        sub  r26, r0, r26
        addi r27, r0, 15
        min  r26, r26, r27
        addi r27, r0, -16
        max  r26, r26, r27
        slli r26, r26, 27
        or   r23, r23, r26
        mts  job3, r23
        ldc  r23, W_INIT0
        ld   r24, [r4 + A_JOB1]
        or   r23, r23, r24
        mts  job1, r23
        ldc  r23, W_INIT1
        mts  job2, r23
        srai r23, r18, 16
        ld   r24, [r4 + A_SAMPLE_RATIO]
        mul  r23, r24
        mfp  r23, 0
        ld   r24, [r4 + A_FIRST_OFFSET]
        sub  r23, r23, r24
        slli r23, r23, 12
        srli r23, r23, 12
        ld   r24, [r4 + A_SPACING]
        or   r23, r23, r24
        mts  job4, r23
        ld   r23, [r4 + A_START_LEAD]
        add  r23, r23, r11
        slli r23, r23, 8
        srli r23, r23, 8
        ld   r24, [r4 + A_BINS]
        or   r23, r23, r24
        mts  job5, r23
        extu r24, r2, r0, 0, 7
        slli r23, r24, 8
        andi r25, r2, 31
        slli r25, r25, 16
        or   r23, r23, r25
        extu r25, r2, r0, 8, 4
        slli r25, r25, 21
        or   r23, r23, r25
        ld   r25, [r4 + A_JOB0]
        or   r23, r23, r25
        mts  job0, r23
        job
        bna  ho_send
        andi r24, r2, 15
        slli r24, r24, 3
        st   r0, [r24 + ACQ_RESULTS]
        addi r6, r0, 2
        ld   r24, [r4 + A_HALF_CHIPS]
        ld   r25, [r4 + A_SAMPLE_RATIO]
        mul  r24, r25
        mfp  r24, 0
        add  r8, r11, r24
        jmp  ho_send

; RESULT
; The slot is shared by channels with equal low channel bits, so the header must
; match in full. A failed, weak or missing result posts the job again.
ho_wait:
        andi r23, r2, 15
        slli r23, r23, 3
        addi r23, r23, ACQ_RESULTS
        ld   r24, [r23]
        extu r25, r2, r0, 0, 7
        slli r26, r25, 16
        extu r27, r2, r0, 5, 2
        slli r27, r27, 4
        or   r26, r26, r27
        andi r27, r2, 31
        slli r27, r27, 6
        or   r26, r26, r27
        extu r27, r2, r0, 8, 4
        slli r27, r27, 11
        or   r26, r26, r27
        ori  r26, r26, 0x8000 + ACQ_RECORD_TYPE
        extu r27, r24, r0, 0, 24
        beq  r27, r26, ho_result
        extu r24, r6, r0, 8, 8
        addi r24, r24, 1
        slli r25, r24, 8
        andi r6, r6, 3
        or   r6, r6, r25
        ld   r25, [r4 + A_TIMEOUT]
        blt  r24, r25, ho_send
ho_repost:
        addi r6, r0, 1
        addi r8, r0, 0
        add  r7, r9, r0
        jmp  ho_send

ho_result:
        st   r0, [r23]
        extu r27, r24, r0, 24, 4
        bne  r27, r0, ho_repost
        ld   r24, [r23 + 4]
        ld   r25, [r4 + A_POWER_SHIFT]
        srl  r24, r24, r25
        ld   r25, [r23 + 2]
        sltu r26, r24, r25
        bne  r26, r0, ho_repost

; Chip A_CHIP_LEAD after this channel's epoch chip began at snapshot sample
; lag, so the local code is moved by the lead less what it advanced since.
        ld   r24, [r23 + 1]
        srli r24, r24, 8
        ld   r25, [r23 + 3]
        andi r26, r25, 0xFFFF
        add  r24, r24, r26
        ld   r26, [r4 + A_SAMPLE_RATIO]
        addi r27, r0, 1
        beq  r26, r27, ho_sample
        slli r26, r24, 3
        slli r24, r24, 1
        add  r24, r24, r26
ho_sample:
        sub  r24, r24, r8
        slli r24, r24, 7
        srai r24, r24, 7
        ldc  r26, W_CODE_NOMINAL
        srli r27, r26, 16
        mul  r24, r27
        mfp  r27, 0
        andi r26, r26, 0xFFFF
        mul  r24, r26
        mfp  r26, 16
        add  r27, r27, r26
        ld   r8, [r4 + A_CHIP_LEAD]
        slli r8, r8, 16
        sub  r8, r8, r27
        srli r25, r25, 16
        ld   r26, [r4 + A_CENTER_BIN]
        sub  r25, r25, r26
        andi r25, r25, 255
        slli r25, r25, 16
        addi r6, r0, 3
        or   r6, r6, r25
        addi r21, r0, 3
        add  r7, r9, r0
        stc  r0, W_RATE_OFFSET
        jmp  ho_slew

; TO TRACKING
; The carrier moves to the peak bin, and the words the tracking routines use
; start from zero. The first dump of the next routine sends a status record.
ho_track:
        exts r23, r6, r0, 16, 8
        ld   r24, [r4 + A_BIN_STEP]
        mul  r23, r24
        mfp  r23, 0
        slli r23, r23, 8
        add  r18, r18, r23
        stc  r0, W_ACCEL
        stc  r0, 5
        stc  r0, 6
        stc  r0, 7
        stc  r0, 8
        stc  r0, 9
        stc  r0, W_RATE_OFFSET
        stc  r0, 11
        stc  r0, 13
        stc  r0, 15
        extu r23, r1, r0, 28, 3
        lui  r24, 0x8000
        ori  r24, r24, 0xFFF0
        and  r1, r1, r24
        or   r1, r1, r23
        ori  r1, r1, M_RECORD_DUE
        stc  r1, W_MODE
        addi r6, r0, 0
        addi r7, r0, 0
        addi r8, r0, 0

; NCO UPDATE
; A refused update leaves the previous offset running, which the next dump
; accounts for.
ho_send:
        stc  r18, W_FREQ
        srai r23, r18, 8
        ldc  r24, W_AID
        extu r25, r24, r0, 24, 8
        extu r24, r24, r0, 0, 24
        srai r26, r23, 8
        mul  r26, r24
        mfp  r27, 7
        add  r25, r25, r27
        andi r26, r23, 255
        mul  r26, r24
        mfp  r27, 15
        add  r25, r25, r27
        srai r25, r25, 8
        ldc  r24, W_CODE_NOMINAL
        add  r24, r24, r25
        add  r24, r24, r22
        nco  r23, r24
        bna  ho_store
        stc  r22, W_RATE_OFFSET
        stc  r23, W_CARRIER
ho_store:
        or   r7, r7, r29
        st   r6, [r5 + X_BASE + X_STATE]
        st   r7, [r5 + X_BASE + X_EPOCH]
        st   r8, [r5 + X_BASE + X_REMAINING]
        end

; SIDE PEAK ON L1C
; The BOC correlation has side peaks half a chip either side of the main peak,
; and the narrow discriminator holds on them as well. When the very early or
; very late power beats the prompt power on the set number of dumps in a row,
; the update moves the code half a chip toward it within its effective block.
; A side peak has the opposite sign, and the sign check below changes the PLL
; routine once the prompt shows the move. X0 holds the two counts in 7:0 and
; 15:8 and the dumps left to the sign check in 18:16. No move is counted while
; the check waits. Costas needs no check, so routine 7 clears the field at each
; dump, and a move there leaves it set only for a change to the PLL in the same
; dump.
; An L1C channel takes no part in the cross-correlation scan, which is for C/A
; lines, so its scan bit is cleared. That also keeps the routine well inside
; the cycle limit.
side_peak:
        ori  r1, r1, M_XCORR_CHECK
        xori r1, r1, M_XCORR_CHECK
        drd  r6, 10
        drd  r7, 11
        exts r8, r6, r7, 30, 27
        drd  r6, 12
        exts r9, r7, r6, 25, 27
        drd  r7, 13
        exts r10, r6, r7, 20, 27
        drd  r6, 14
        exts r11, r7, r6, 15, 27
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
        mul  r8, r8
        mac  r9, r9
        mfp  r8, 5
        mul  r10, r10
        mac  r11, r11
        mfp  r9, 5
        mfs  r6, channel
        extu r7, r6, r0, 5, 2
        slli r7, r7, 9
        andi r6, r6, 31
        slli r6, r6, 2
        add  r6, r6, r7
        ld   r7, [r6 + X_BASE + X_STATE]
        ld   r3, [r0 + L1C_BASE + L_SIDE_DUMPS]
        addi r27, r0, 0
        addi r10, r0, 0
        addi r11, r0, 0
        extu r30, r7, r0, 16, 3
        andi r28, r1, 15
        addi r29, r0, R_L1C_COSTAS
        bne  r28, r29, sp_pending
        addi r30, r0, 0
sp_pending:
        bne  r30, r0, sp_send
        beq  r3, r0, sp_send
        extu r10, r7, r0, 0, 8
        addi r10, r10, 1
        blt  r26, r8, sp_late
        addi r10, r0, 0
sp_late:
        extu r11, r7, r0, 8, 8
        addi r11, r11, 1
        blt  r26, r9, sp_decide
        addi r11, r0, 0

; Both sides due at once goes to the stronger one.
sp_decide:
        slt  r28, r10, r3
        slt  r29, r11, r3
        bne  r28, r0, sp_late_due
        bne  r29, r0, sp_ahead
        blt  r8, r9, sp_back
sp_ahead:
        addi r27, r0, MOVE_AHEAD
        jmp  sp_send
sp_late_due:
        bne  r29, r0, sp_send
sp_back:
        addi r27, r0, MOVE_BACK

; The move rides in bits 17:16 of the NCO data, so the update goes out as a
; command with the effective block in AUX. A refused move keeps its count and
; is tried again at the next dump.
sp_send:
        mfs  r28, effblock
        andi r28, r28, 0xFFFF
        slli r29, r27, 16
        or   r28, r28, r29
        mts  aux, r28
        cmd  nco, 0, r23, r24
        bna  sp_store
        beq  r27, r0, sp_store
        addi r10, r0, 0
        addi r11, r0, 0
        addi r30, r0, SIGN_DUMPS
        lui  r3, 0xCFFF
        ori  r3, r3, 0xFFFF
        and  r1, r1, r3
        slli r3, r27, 28
        or   r1, r1, r3
        ori  r1, r1, M_RECORD_DUE
sp_store:
        addi r3, r0, 255
        min  r10, r10, r3
        min  r11, r11, r3
        slli r11, r11, 8
        or   r10, r10, r11
        slli r30, r30, 16
        or   r10, r10, r30
        st   r10, [r6 + X_BASE + X_STATE]
        jmp  nco_done

; SIGN CHECK AFTER A MOVE
; Routines 8 and 9 change to each other when the prompt, as the routine takes
; it, turns negative and larger than its quadrature part within four dumps of a
; move. The move reaches the engine at its effective block or, when the command
; waited in its slot, later, so the change follows the prompt instead of the
; command. This dump's discriminator, soft value and the prompt kept for the FLL
; take the new sign at once. A move that a later update replaced before it
; reached the engine never shows, and counting starts again after the four
; dumps.
sign_check:
        mfs  r26, channel
        extu r27, r26, r0, 5, 2
        slli r27, r27, 9
        andi r26, r26, 31
        slli r26, r26, 2
        add  r26, r26, r27
        ld   r27, [r26 + X_BASE + X_STATE]
        extu r3, r27, r0, 16, 3
        beq  r3, r0, carrier_vec
        lui  r28, 7
        or   r27, r27, r28
        xor  r27, r27, r28
        addi r3, r3, -1
        bge  r20, r0, sign_wait
        abs  r28, r20
        abs  r29, r21
        blt  r28, r29, sign_wait
        sub  r20, r0, r20
        sub  r21, r0, r21
        xori r1, r1, 1
        addi r3, r0, KIND_L1C_INVERTED
        beq  r16, r0, sign_kind
        addi r3, r0, 0
sign_kind:
        add  r16, r3, r0
        ldc  r28, W_PREV_I
        sub  r28, r0, r28
        stc  r28, W_PREV_I
        ldc  r28, W_PREV_Q
        sub  r28, r0, r28
        stc  r28, W_PREV_Q
        addi r3, r0, 0
sign_wait:
        slli r3, r3, 16
        or   r27, r27, r3
        st   r27, [r26 + X_BASE + X_STATE]
        jmp  carrier_vec

; COSTAS TO PLL ON L1C
; Firmware sets X3 to the epoch E with bit 31 once the overlay entry is
; installed. The first dump after E is wholly on the wiped pilot, and the sign
; of its prompt tells whether Costas sits half a cycle off.
l1c_tail:
        mfs  r2, channel
        extu r3, r2, r0, 5, 2
        slli r3, r3, 9
        andi r4, r2, 31
        slli r4, r4, 2
        add  r2, r3, r4
        ld   r3, [r2 + X_BASE + X_OVERLAY]
        bge  r3, r0, l1c_done
        drd  r4, 0
        andi r4, r4, 0x8000
        bne  r4, r0, l1c_done
        mfs  r4, epoch
        sub  r4, r4, r3
        slli r4, r4, 16
        srai r4, r4, 16
        bge  r0, r4, l1c_done
        ldc  r4, W_PREV_I
        lui  r5, 0xFFFF
        ori  r5, r5, 0xFFF0
        and  r1, r1, r5
        ori  r1, r1, R_L1C_PLL + M_RECORD_DUE
        bge  r4, r0, l1c_switch
        ori  r1, r1, 1
l1c_switch:
        stc  r1, W_MODE
l1c_done:
        end

; C/A TO L1C HANDOVER
; The new channel follows the source carrier as it is. Its code offset is the
; millisecond of the source's latest epoch within the 10 ms period, from the
; epoch of the first value of a C/A bit in X3, plus the time from that epoch to
; this channel's epoch.
; The code then moves by rate offsets as in the aided handover, and the channel
; goes to Costas on the pilot.
l1c_handover:
        ldc  r1, W_MODE
        mfs  r2, channel
        extu r3, r2, r0, 5, 2
        slli r5, r3, 9
        andi r6, r2, 31
        slli r6, r6, 2
        add  r5, r5, r6
        ld   r6, [r5 + X_BASE + X_STATE]
        ld   r7, [r5 + X_BASE + X_EPOCH]
        ld   r8, [r5 + X_BASE + X_REMAINING]

; DUMP TIME
        mfs  r9, effblock
        addi r9, r9, -8
        andi r9, r9, 0xFFFF
        drd  r10, 1
        extu r10, r10, r0, 19, 9
        slli r11, r9, 9
        add  r11, r11, r10
        slli r11, r11, 7
        srli r11, r11, 7

; CARRIER FROM THE SOURCE
        ldc  r12, W_SOURCE
        andi r13, r12, 0x7FF
        ld   r18, [r13 + W_FREQ]
        addi r22, r0, 0
        andi r21, r6, 3
        bne  r21, r0, l1c_slew
        ld   r20, [r13 + W_CN0]
        extu r23, r20, r0, 16, 1
        beq  r23, r0, l1c_send
        drd  r23, 0
        andi r23, r23, 0x8000
        bne  r23, r0, l1c_send

; Millisecond m of the source epoch in the period, modulo 10 by a reciprocal
; that is at most one too large
        extu r14, r13, r0, 4, 5
        ld   r15, [r14 + SOURCE_BASE]
        ld   r16, [r14 + SOURCE_EPOCH]
        ld   r17, [r5 + X_BASE + X_OVERLAY]
        sub  r16, r16, r17
        addi r16, r16, 1
        slli r16, r16, 16
        srai r16, r16, 16
        ori  r17, r0, 40000
        add  r16, r16, r17
        addi r17, r0, 6554
        mul  r16, r17
        mfp  r17, 16
        addi r19, r0, 10
        mul  r17, r19
        mfp  r17, 0
        sub  r16, r16, r17
        bge  r16, r0, l1c_offset
        addi r16, r16, 10

; Chips from this epoch to the source's period start, 20 samples a chip,
; taken within half a period
l1c_offset:
        addi r17, r0, 20460
        mul  r16, r17
        mfp  r16, 0
        sub  r23, r11, r15
        slli r23, r23, 7
        srai r23, r23, 7
        add  r23, r23, r16
        addi r24, r0, 20
        div  r23, r24
        mfs  r8, cz
        lui  r24, 0x13FB
        blt  r8, r24, l1c_low
        lui  r24, 0x27F6
        sub  r8, r8, r24
l1c_low:
        lui  r24, 0xEC05
        bge  r8, r24, l1c_first
        lui  r24, 0x27F6
        add  r8, r8, r24
l1c_first:
        addi r6, r0, 1
        add  r7, r9, r0
        stc  r0, W_RATE_OFFSET

; CODE SLEW
; What the previous offset moved is subtracted, and the rest is sent again,
; at most an eighth of the code rate, until less than 1/128 chip is left.
l1c_slew:
        ldc  r22, W_RATE_OFFSET
        sub  r23, r9, r7
        andi r23, r23, 0xFFFF
        srai r24, r22, 14
        mul  r24, r23
        mfp  r24, 0
        slli r24, r24, 7
        andi r25, r22, 0x3FFF
        mul  r25, r23
        mfp  r25, 7
        add  r24, r24, r25
        sub  r8, r8, r24
        add  r7, r9, r0
        abs  r24, r8
        addi r25, r0, 0x200
        blt  r24, r25, l1c_settled
        lui  r26, 3
        ori  r26, r26, 0x1F38
        div  r8, r26
        mfs  r22, cz
        ldc  r26, W_CODE_NOMINAL
        srli r26, r26, 3
        min  r22, r22, r26
        sub  r26, r0, r26
        max  r22, r22, r26
        jmp  l1c_send
l1c_settled:
        addi r22, r0, 0
        ldc  r26, W_RATE_OFFSET
        bne  r26, r0, l1c_send

; TO COSTAS ON THE PILOT
; The tracking words start from zero with a dump count of 0, so the FLL runs
; first. The first dump of the new routine sends a status record.
        stc  r0, W_ACCEL
        stc  r0, 5
        stc  r0, 6
        stc  r0, 7
        stc  r0, 8
        stc  r0, 9
        stc  r0, 11
        stc  r0, 13
        stc  r0, 15
        lui  r24, 0x8000
        ori  r24, r24, 0xFFF0
        and  r1, r1, r24
        ori  r1, r1, R_L1C_COSTAS + M_RECORD_DUE
        stc  r1, W_MODE
        addi r6, r0, 0
        addi r7, r0, 0
        addi r8, r0, 0

; NCO UPDATE
l1c_send:
        stc  r18, W_FREQ
        srai r23, r18, 8
        ldc  r24, W_AID
        extu r25, r24, r0, 24, 8
        extu r24, r24, r0, 0, 24
        srai r26, r23, 8
        mul  r26, r24
        mfp  r27, 7
        add  r25, r25, r27
        andi r26, r23, 255
        mul  r26, r24
        mfp  r27, 15
        add  r25, r25, r27
        srai r25, r25, 8
        ldc  r24, W_CODE_NOMINAL
        add  r24, r24, r25
        add  r24, r24, r22
        nco  r23, r24
        bna  l1c_store
        stc  r22, W_RATE_OFFSET
        stc  r23, W_CARRIER
l1c_store:
        st   r6, [r5 + X_BASE + X_STATE]
        st   r7, [r5 + X_BASE + X_EPOCH]
        st   r8, [r5 + X_BASE + X_REMAINING]
        end
