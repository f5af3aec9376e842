# each thread pads, expands and compresses its own message of one to four blocks with SM3 (GB/T 32905-2016)
.warps 2
.init r0 gtid
.memfile dv/tests/fixtures/sm3_lengths.hex 0x1000
.memfile dv/tests/fixtures/sm3_messages.hex 0x10000
.expect_digest dv/tests/fixtures/sm3_digests.hex 0x40000
.max_cycles 3000000

# per-thread pointers and block count
        shli    r6, r0, 2
        lw      r1, r6, 0x1000
        shli    r2, r0, 8
        addi    r2, r2, 0x10000
        shli    r3, r0, 10
        addi    r3, r3, 0x20000
        addi    r7, r1, 8
        shri    r7, r7, 6
        shli    r36, r1, 3
        movi    r40, -1
        movi    r41, 0x80000000
        movi    r42, 0
        movi    r45, 0x79cc4519
        movi    r46, 0x7a879d8a
        addi    r39, r3, 64
        addi    r47, r3, 272
        addi    r49, r3, 256
        movi    r5, 0
        movi    r43, 0

# initial value
        movi    r8, 0x7380166f
        movi    r9, 0x4914b2b9
        movi    r10, 0x172442d7
        movi    r11, 0xda8a0600
        movi    r12, 0xa96f30bc
        movi    r13, 0x163138aa
        movi    r14, 0xe38dee4d
        movi    r15, 0xb0fb0e4e

# padding, word by word
block:  mov     r24, r43
        mov     r25, r3
pad:    add     r26, r2, r24
        lw      r27, r26, 0
        sub     r28, r1, r24
        slti    r29, r28, 4
        slti    r30, r28, 0
        shli    r31, r28, 3
        shr     r33, r40, r31
        andn    r34, r27, r33
        shr     r35, r41, r31
        or      r34, r34, r35
        sel     r27, r34, r27, r29
        sel     r27, r42, r27, r30
        sw      r27, r25, 0
        addi    r24, r24, 4
        addi    r25, r25, 4
        bne     r25, r39, pad, padded

# bit length in the last word of the last block
padded: seq     r37, r5, r7
        lw      r38, r3, 60
        sel     r38, r36, r38, r37
        sw      r38, r3, 60

# expansion to 68 words
        addi    r25, r3, 64
expand: lw      r16, r25, -64
        lw      r17, r25, -36
        lw      r18, r25, -12
        lw      r19, r25, -52
        lw      r20, r25, -24
        rotli   r18, r18, 15
        xor3    r21, r16, r17, r18
        rotli   r22, r21, 15
        rotli   r23, r21, 23
        xor3    r21, r21, r22, r23
        rotli   r19, r19, 7
        xor3    r21, r21, r19, r20
        sw      r21, r25, 0
        addi    r25, r25, 4
        bne     r25, r47, expand, expanded

# 64 words W'[j] = W[j] ^ W[j+4]
expanded:
        mov     r25, r3
prime:  lw      r16, r25, 0
        lw      r17, r25, 16
        xor     r18, r16, r17
        sw      r18, r25, 272
        addi    r25, r25, 4
        bne     r25, r49, prime, rounds

# working registers A to H
rounds: mov     r16, r8
        mov     r17, r9
        mov     r18, r10
        mov     r19, r11
        mov     r20, r12
        mov     r21, r13
        mov     r22, r14
        mov     r23, r15
        movi    r44, 0
        mov     r25, r3

# rounds 0 to 15
low:    lw      r26, r25, 0
        lw      r27, r25, 272
        rotli   r28, r16, 12
        rotl    r29, r45, r44
        add3    r30, r28, r20, r29
        rotli   r30, r30, 7
        xor     r31, r30, r28
        xor3    r32, r16, r17, r18
        add3    r33, r32, r19, r31
        add     r33, r33, r27
        xor3    r34, r20, r21, r22
        add3    r35, r34, r23, r30
        add     r35, r35, r26
        mov     r19, r18
        rotli   r18, r17, 9
        mov     r17, r16
        mov     r16, r33
        mov     r23, r22
        rotli   r22, r21, 19
        mov     r21, r20
        rotli   r37, r35, 9
        rotli   r38, r35, 17
        xor3    r20, r35, r37, r38
        addi    r44, r44, 1
        addi    r25, r25, 4
        blti    r44, 16, low, high

# rounds 16 to 63
high:   lw      r26, r25, 0
        lw      r27, r25, 272
        rotli   r28, r16, 12
        rotl    r29, r46, r44
        add3    r30, r28, r20, r29
        rotli   r30, r30, 7
        xor     r31, r30, r28
        maj     r32, r16, r17, r18
        add3    r33, r32, r19, r31
        add     r33, r33, r27
        choose  r34, r20, r21, r22
        add3    r35, r34, r23, r30
        add     r35, r35, r26
        mov     r19, r18
        rotli   r18, r17, 9
        mov     r17, r16
        mov     r16, r33
        mov     r23, r22
        rotli   r22, r21, 19
        mov     r21, r20
        rotli   r37, r35, 9
        rotli   r38, r35, 17
        xor3    r20, r35, r37, r38
        addi    r44, r44, 1
        addi    r25, r25, 4
        blti    r44, 64, high, chain

# chaining value, then the next block on the threads that have one
chain:  xor     r8, r8, r16
        xor     r9, r9, r17
        xor     r10, r10, r18
        xor     r11, r11, r19
        xor     r12, r12, r20
        xor     r13, r13, r21
        xor     r14, r14, r22
        xor     r15, r15, r23
        addi    r43, r43, 64
        addi    r5, r5, 1
        bge     r7, r5, block, digest

# digest, big-endian word order
digest: shli    r6, r0, 5
        addi    r6, r6, 0x40000
        sw      r8, r6, 0
        sw      r9, r6, 4
        sw      r10, r6, 8
        sw      r11, r6, 12
        sw      r12, r6, 16
        sw      r13, r6, 20
        sw      r14, r6, 24
        sw      r15, r6, 28
        exit
