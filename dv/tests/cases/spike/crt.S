  .option arch, +zicsr

  .section .text.start, "ax", @progbits
  .globl _start
_start:
  la t0, trap
  csrw mtvec, t0
  la sp, stack_top
  call main

  # exit code to the host, (code << 1) | 1
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  # any trap (a misaligned access, for one) ends the run with exit code 127
trap:
  li a0, 0xff
  la t0, tohost
  sd a0, 0(t0)
2:
  j 2b

  # host mailbox, found by the simulator through these symbol names
  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
