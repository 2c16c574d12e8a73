# Misaligned, granule-, line- and page-crossing accesses

  .text
  .globl main
main:
  li s0, 0

  # Fill the first lines and the lines around the page boundary with a pattern
  la a0, area
  li t0, 0
  li t1, 256
  li t2, 0x9d
1:
  add t3, a0, t0
  mul t4, t0, t2
  xor t4, t4, t0
  sb t4, 0(t3)
  addi t0, t0, 1
  bne t0, t1, 1b
  li t1, 4096 + 128
  bgeu t0, t1, 7f
  li t0, 4096 - 128
  j 1b
7:

  # Read every width at every offset across the end of a granule
  addi a1, a0, 64
  li t6, 1
2:
  add t5, a1, t6
  lh t0, 0(t5)
  lhu t1, 0(t5)
  lw t2, 0(t5)
  lwu t3, 0(t5)
  ld t4, 0(t5)
  add s0, s0, t0
  xor s0, s0, t1
  add s0, s0, t2
  xor s0, s0, t3
  add s0, s0, t4
  addi t6, t6, 1
  li t4, 16
  bltu t6, t4, 2b

  # Read across line ends and the page end
  li t6, 57
3:
  add t5, a0, t6
  ld t0, 0(t5)
  lw t1, 4(t5)
  lh t2, 6(t5)
  add s0, s0, t0
  add s0, s0, t1
  add s0, s0, t2
  li t5, 4032
  add t5, t5, t6
  add t5, t5, a0
  ld t0, 0(t5)
  lw t1, 4(t5)
  lhu t2, 6(t5)
  add s0, s0, t0
  add s0, s0, t1
  add s0, s0, t2
  addi t6, t6, 1
  li t4, 64
  bltu t6, t4, 3b

  # Store misaligned and read back with other widths
  li s1, 0x0123456789abcdef
  li t6, 1
4:
  li t5, 4096
  sub t5, t5, t6
  add t5, t5, a0
  sd s1, 0(t5)
  ld t0, 0(t5)
  bne t0, s1, fail
  lbu t1, 0(t5)
  lhu t2, 1(t5)
  lw t3, 3(t5)
  lh t4, 6(t5)
  add s0, s0, t1
  add s0, s0, t2
  add s0, s0, t3
  add s0, s0, t4
  srli t0, s1, 8
  slli t1, s1, 56
  or s1, t0, t1
  sw s1, 2(t5)
  sh s1, 5(t5)
  ld t0, -1(t5)
  add s0, s0, t0
  addi s1, s1, 0x123
  addi t6, t6, 1
  li t4, 9
  bltu t6, t4, 4b

  # Line-crossing stores of every width in one line pair
  addi a1, a0, 128
  li t6, 57
5:
  add t5, a1, t6
  sw s1, 0(t5)
  lw t0, 0(t5)
  sh s1, 5(t5)
  lh t1, 5(t5)
  sd s1, 3(t5)
  lwu t2, 5(t5)
  add s0, s0, t0
  add s0, s0, t1
  add s0, s0, t2
  addi s1, s1, 77
  addi t6, t6, 1
  li t4, 64
  bltu t6, t4, 5b

  la t0, result
  sd s0, 0(t0)
  li a0, 0
  ret
fail:
  li a0, 1
  ret

  .bss
  .align 12
area:
  .space 8192
  .align 3
result:
  .space 8
