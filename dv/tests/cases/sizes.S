# Byte, half, word and double accesses with sign extension

  .text
  .globl main
main:
  la a0, pattern
  la a1, scratch

  # Load every width at every aligned offset of two granules
  li t6, 0
1:
  add t5, a0, t6
  lb t0, 0(t5)
  lbu t1, 0(t5)
  sb t0, 0(a1)
  sb t1, 1(a1)
  andi t4, t6, 1
  bnez t4, 2f
  lh t0, 0(t5)
  lhu t1, 0(t5)
  sh t0, 2(a1)
  sh t1, 4(a1)
  andi t4, t6, 3
  bnez t4, 2f
  lw t0, 0(t5)
  lwu t1, 0(t5)
  sw t0, 8(a1)
  sw t1, 12(a1)
  andi t4, t6, 7
  bnez t4, 2f
  ld t0, 0(t5)
  sd t0, 16(a1)
  ld t2, 16(a1)
  bne t0, t2, fail
2:
  addi a1, a1, 24
  addi t6, t6, 1
  li t4, 16
  bltu t6, t4, 1b

  # Build a double from bytes and read it back in every width
  la a1, built
  li t0, 0x80
  sb t0, 0(a1)
  li t0, 0x7f
  sb t0, 1(a1)
  li t0, 0xff
  sb t0, 2(a1)
  li t0, 0x01
  sb t0, 3(a1)
  li t0, -2
  sh t0, 4(a1)
  li t0, 0x8000
  sh t0, 6(a1)
  ld t1, 0(a1)
  lw t2, 0(a1)
  lw t3, 4(a1)
  lwu t4, 4(a1)
  lh t5, 2(a1)
  lhu t6, 6(a1)
  lb a2, 0(a1)
  lbu a3, 0(a1)
  lb a4, 1(a1)
  li a5, 0x8000fffe01ff7f80
  bne t1, a5, fail
  li a5, 0x01ff7f80
  bne t2, a5, fail
  li a5, -0x7fff0002
  bne t3, a5, fail
  li a5, 0x8000fffe
  bne t4, a5, fail
  li a5, 0x01ff
  bne t5, a5, fail
  li a5, 0x8000
  bne t6, a5, fail
  li a5, -128
  bne a2, a5, fail
  li a5, 128
  bne a3, a5, fail
  li a5, 127
  bne a4, a5, fail

  # Overwrite the middle of a double in narrower pieces
  la a1, built
  li t0, 0x1122334455667788
  sd t0, 8(a1)
  li t0, 0xaa
  sb t0, 11(a1)
  li t0, 0xbbcc
  sh t0, 12(a1)
  li t0, 0xdeadbeef
  sw t0, 8(a1)
  ld t1, 8(a1)
  li a5, 0x1122bbccdeadbeef
  bne t1, a5, fail
  lw t2, 12(a1)
  li a5, 0x1122bbcc
  bne t2, a5, fail

  li a0, 0
  ret
fail:
  li a0, 1
  ret

  .data
  .align 4
pattern:
  .byte 0x80, 0x7f, 0xff, 0x00, 0x01, 0xfe, 0x81, 0x7e
  .byte 0x00, 0x80, 0x00, 0x80, 0xff, 0xff, 0xff, 0x7f
  .byte 0x12, 0x34, 0x56, 0x78, 0x9a, 0xbc, 0xde, 0xf0
  .align 3
built:
  .space 16

  .bss
  .align 6
scratch:
  .space 24 * 16
