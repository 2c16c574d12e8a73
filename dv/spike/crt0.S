# Start-up code for the commit-log flow

  .section .text.start, "ax"
  .globl _start
_start:
  # Trap straight to the exit path with a distinct code
  la t0, trap
  csrw mtvec, t0

  la sp, stack_top
  call main

  # Report main's result to the host: (code << 1) | 1
exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .align 2
trap:
  li a0, 0x7ff
  j exit

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
