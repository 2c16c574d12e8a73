# LR/SC loops: increments, compare-and-swap and a spin lock

  .text
  .globl main
main:
  la a1, counters
  li s0, 0

  # Increment each of eight counters ten times through LR/SC
  li t5, 8
outer:
  li t4, 10
  addi a6, a1, 8
inner:
  lr.d t0, (a1)
  addi t0, t0, 3
  sc.d t1, t0, (a1)
  bnez t1, inner
  lr.w.aq t2, (a6)
  addi t2, t2, -1
  sc.w.rl t3, t2, (a6)
  bnez t3, inner
  addi t4, t4, -1
  bnez t4, inner
  ld t0, (a1)
  add s0, s0, t0
  addi a1, a1, 64
  addi t5, t5, -1
  bnez t5, outer

  # Compare-and-swap of a list of words
  la a2, cells
  li t5, 16
cas:
  lw t0, 0(a2)
  addi t1, t0, 100
retry:
  lr.w.aqrl t2, (a2)
  bne t2, t0, next
  sc.w.aqrl t3, t1, (a2)
  bnez t3, retry
next:
  lw t4, 0(a2)
  add s0, s0, t4
  addi a2, a2, 12
  addi t5, t5, -1
  bnez t5, cas

  # A spin lock around a store sequence, released with a fence and a plain store
  la a3, lock
  li t6, 12
section:
  li t0, 1
acquire:
  amoswap.w.aq t1, t0, (a3)
  bnez t1, acquire
  ld t2, 8(a3)
  addi t2, t2, 7
  sd t2, 8(a3)
  fence rw, w
  sw zero, (a3)
  addi t6, t6, -1
  bnez t6, section
  ld t2, 8(a3)
  li t3, 84
  bne t2, t3, fail

  # An SC without a reservation fails and leaves memory alone
  la a4, spare
  li t0, 0x55
  sc.d t1, t0, (a4)
  beqz t1, fail
  ld t2, (a4)
  bnez t2, fail

  la a4, result
  sd s0, 0(a4)
  li a0, 0
  ret
fail:
  li a0, 1
  ret

  .data
  .align 6
counters:
  .rept 8
  .dword 0, 0x0000000500000000, 0, 0, 0, 0, 0, 0
  .endr
  .align 6
cells:
  .rept 16
  .word 7, 8, 9
  .endr
  .align 6
lock:
  .dword 0, 0
  .align 6
spare:
  .dword 0
result:
  .dword 0
