# AMOs of every operation and width, with ordering bits and fences

  .macro amo_pair op, value
  li t0, \value
  \op\().w t1, t0, (a1)
  add s0, s0, t1
  \op\().d.aq t2, t0, (a2)
  add s0, s0, t2
  addi a5, a1, 4
  \op\().w.rl t1, t0, (a5)
  add s0, s0, t1
  addi a6, a2, 8
  \op\().d.aqrl t2, t0, (a6)
  add s0, s0, t2
  lw t3, 0(a1)
  ld t4, 0(a2)
  add s0, s0, t3
  add s0, s0, t4
  sw t3, 8(a1)
  sd t4, 16(a2)
  addi a1, a1, 16
  addi a2, a2, 24
  .endm

  .text
  .globl main
main:
  la a1, words
  la a2, doubles
  li s0, 0

  # Every operation on fresh words, signed and unsigned extremes
  amo_pair amoswap, 0x1234
  amo_pair amoadd, -5
  amo_pair amoxor, 0x5a5a
  amo_pair amoand, 0xf0f0
  amo_pair amoor, 0x0f0f
  amo_pair amomin, -7
  amo_pair amomax, 9
  amo_pair amominu, 3
  amo_pair amomaxu, -1

  # Stores and loads around AMOs of one word, then fences
  la a3, shared
  li t0, 0x1111
  sd t0, 0(a3)
  amoadd.d t1, t0, (a3)
  ld t2, 0(a3)
  fence rw, rw
  sw t2, 8(a3)
  addi a5, a3, 8
  amoswap.w.aq t3, t0, (a5)
  lw t4, 8(a3)
  fence.tso
  sd t4, 16(a3)
  fence w, w
  addi a6, a3, 16
  amoor.d.rl t5, t2, (a6)
  fence r, r
  ld t6, 16(a3)
  fence rw, w
  add s0, s0, t1
  add s0, s0, t3
  add s0, s0, t5
  add s0, s0, t6

  # Counter bumped from a loop, with loads of neighbouring words
  li t0, 40
  addi a5, a3, 24
1:
  amoadd.w t1, t0, (a5)
  lw t2, 28(a3)
  add s0, s0, t2
  addi t0, t0, -1
  bnez t0, 1b
  lw t1, 24(a3)
  li t2, 820
  bne t1, t2, fail

  la a4, result
  sd s0, 0(a4)
  li a0, 0
  ret
fail:
  li a0, 1
  ret

  .data
  .align 6
words:
  .rept 40
  .word 0x80000001, 0x7ffffff0
  .endr
  .align 6
doubles:
  .rept 60
  .dword 0x8000000000000010
  .endr
  .align 6
shared:
  .dword 0, 0, 0, 0
result:
  .dword 0
