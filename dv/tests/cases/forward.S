# Store-to-load forwarding at reuse distances of 1 to 24 instructions

  # Filler accesses to other lines, n of them
  .macro filler n
  .if \n > 0
  .rept \n
  ld t3, 0(a2)
  addi a2, a2, 8
  .endr
  .endif
  .endm

  # Same address and width
  .macro same d
  li t0, 0x1111111111111111 * \d + 0x0102030405060708
  sd t0, 0(a1)
  filler \d - 1
  ld t1, 0(a1)
  bne t0, t1, fail
  addi a1, a1, 8
  .endm

  # Narrower loads of one store
  .macro narrow d
  li t0, 0x8070605040302010 + \d
  sd t0, 0(a1)
  filler \d - 1
  lw t1, 4(a1)
  filler \d - 1
  lh t2, 2(a1)
  lb t3, 0(a1)
  lbu t4, 7(a1)
  add s0, s0, t1
  add s0, s0, t2
  add s0, s0, t3
  add s0, s0, t4
  addi a1, a1, 8
  .endm

  # One load from two stores and memory bytes
  .macro assemble d
  li t0, 0x7788 + \d
  sh t0, 1(a1)
  li t0, 0xa5 ^ \d
  sb t0, 6(a1)
  filler \d - 1
  ld t1, 0(a1)
  add s0, s0, t1
  addi a1, a1, 8
  .endm

  # The youngest of two stores wins
  .macro youngest d
  li t0, 0x5555 + \d
  sw t0, 0(a1)
  filler \d / 2
  li t0, 0x6666 + \d
  sh t0, 2(a1)
  filler \d / 2
  lw t1, 0(a1)
  add s0, s0, t1
  addi a1, a1, 8
  .endm

  # A misaligned store read by aligned loads
  .macro crossing d
  li t0, 0x0f1e2d3c4b5a6978 ^ \d
  sd t0, 5(a1)
  filler \d - 1
  ld t1, 0(a1)
  ld t2, 8(a1)
  add s0, s0, t1
  add s0, s0, t2
  addi a1, a1, 16
  .endm

  .text
  .globl main
main:
  li s0, 0
  la a1, slots
  la a2, other
  .irp d, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24
  same \d
  narrow \d
  assemble \d
  youngest \d
  crossing \d
  la a2, other
  .endr

  # Twenty stores to one bank before the load of the first
  la a1, bank_lines
  li t0, 0x1234
  sd t0, 0(a1)
  .rept 20
  addi a1, a1, 256
  addi t0, t0, 1
  sd t0, 0(a1)
  .endr
  la a1, bank_lines
  ld t1, 0(a1)
  li t0, 0x1234
  bne t0, t1, fail

  la t0, result
  sd s0, 0(t0)
  li a0, 0
  ret
fail:
  li a0, 1
  ret

  .data
  .align 6
slots:
  .rept 24 * 6
  .dword 0x0123456789abcdef
  .endr
  .align 6
other:
  .rept 64
  .dword 0xfedcba9876543210
  .endr

  .bss
  .align 8
bank_lines:
  .space 256 * 21
  .align 3
result:
  .space 8
