  # a0 window, a1 round, a2 rounds, a3 pattern, a4 expected doubleword,
  # a5 slot address, a6 checksum, a7 failures, t0-t6 scratch

  # fold a store of value at byte offset into a4
  .macro merge value, offset, mask
  slli t3, \offset, 3
  li t4, \mask
  sll t5, t4, t3
  not t5, t5
  and a4, a4, t5
  and t6, \value, t4
  sll t6, t6, t3
  or a4, a4, t6
  .endm

  # load one field and compare it with the same field cut from a4
  .macro check op, offset, left, right, shift
  \op t1, \offset(a5)
  slli t2, a4, \left
  \shift t2, t2, \right
  beq t1, t2, 1f
  addi a7, a7, 1
1:
  add a6, a6, t1
  .endm

  .text
  .globl main
main:
  la a0, window
  li a1, 0
  li a2, 64
  la t0, start_pattern
  ld a3, 0(t0)
  li a6, 0
  li a7, 0

round:
  andi t0, a1, 7
  slli t0, t0, 3
  add a5, a0, t0

  # old contents, from the image on the first pass over a slot
  ld t1, 0(a5)
  lw t2, 4(a5)
  lhu t3, 2(a5)
  lb t4, 1(a5)
  ld t5, 8(a5)
  add a6, a6, t1
  add a6, a6, t2
  add a6, a6, t3
  add a6, a6, t4
  xor a6, a6, t5

  # doubleword store
  sd a3, 0(a5)
  mv a4, a3

  # byte store at offset (round >> 3) & 7
  srli t0, a1, 3
  andi t0, t0, 7
  srli t1, a3, 13
  add t2, a5, t0
  sb t1, 0(t2)
  merge t1, t0, 0xff

  # halfword store at offset ((round >> 1) & 3) * 2
  srli t0, a1, 1
  andi t0, t0, 3
  slli t0, t0, 1
  srli t1, a3, 29
  add t2, a5, t0
  sh t1, 0(t2)
  merge t1, t0, 0xffff

  # word store at offset ((round >> 4) & 1) * 4
  srli t0, a1, 4
  andi t0, t0, 1
  slli t0, t0, 2
  srli t1, a3, 41
  add t2, a5, t0
  sw t1, 0(t2)
  merge t1, t0, 0xffffffff

  # every field of the slot, signed and unsigned
  check ld, 0, 0, 0, srai
  .irp offset, 0, 4
  check lw, \offset, (32-8*\offset), 32, srai
  check lwu, \offset, (32-8*\offset), 32, srli
  .endr
  .irp offset, 0, 2, 4, 6
  check lh, \offset, (48-8*\offset), 48, srai
  check lhu, \offset, (48-8*\offset), 48, srli
  .endr
  .irp offset, 0, 1, 2, 3, 4, 5, 6, 7
  check lb, \offset, (56-8*\offset), 56, srai
  check lbu, \offset, (56-8*\offset), 56, srli
  .endr

  # next pattern
  li t1, 0x5851f42d4c957f2d
  mul a3, a3, t1
  li t1, 0x14057b7ef767814f
  add a3, a3, t1

  addi a1, a1, 1
  blt a1, a2, round

  la t0, checksum
  sd a6, 0(t0)
  mv a0, a7
  ret

  .data
  .balign 64
window:
  .dword 0x8091a2b3c4d5e6f7, 0x0718293a4b5c6d7e
  .dword 0xfedcba9876543210, 0x00ff00ff00ff00ff
  .dword 0x7fff80007fff8000, 0xffffffff00000000
  .dword 0x0000000180000000, 0x5a5aa5a55a5aa5a5
  .dword 0x1111111111111111, 0x2222222222222222
  .dword 0x3333333333333333, 0x4444444444444444
  .dword 0x5555555555555555, 0x6666666666666666
  .dword 0x7777777777777777, 0x8888888888888888
start_pattern:
  .dword 0xc0ffee00deadbeef

  .bss
  .balign 8
checksum:
  .dword 0
