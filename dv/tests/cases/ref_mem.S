# Reference model check: loads, stores and atomics

  .section .text
  .globl _start
_start:
  la    s0, buffer
  li    s1, 0x8877665544332211
  li    s2, 0xf0e0d0c0b0a09080
  li    s3, -5

  # Stores of every size
  sd    s1, 0(s0)
  sd    s2, 8(s0)
  sw    s3, 16(s0)
  sh    s2, 20(s0)
  sb    s1, 22(s0)
  sb    s2, 23(s0)

  # Loads of every size and sign
  lb    t0, 8(s0)
  lbu   t1, 8(s0)
  lh    t2, 14(s0)
  lhu   t3, 14(s0)
  lw    t4, 12(s0)
  lwu   t5, 12(s0)
  ld    t6, 16(s0)
  lw    a0, 16(s0)
  lbu   a1, 23(s0)

  # Word atomics
  addi  s4, s0, 32
  li    a2, 100
  sw    a2, 0(s4)
  li    a3, -7
  amoadd.w  a4, a3, (s4)
  amoswap.w a4, a3, (s4)
  amoxor.w  a4, s1, (s4)
  amoor.w   a4, s2, (s4)
  amoand.w  a4, s3, (s4)
  amomin.w  a4, a2, (s4)
  amomax.w  a4, a2, (s4)
  amominu.w a4, a3, (s4)
  amomaxu.w a4, a3, (s4)
  lw    a5, 0(s4)

  # Doubleword atomics
  addi  s5, s0, 40
  sd    s2, 0(s5)
  amoadd.d  a4, s1, (s5)
  amoswap.d a4, s3, (s5)
  amoxor.d  a4, s1, (s5)
  amoor.d   a4, a2, (s5)
  amoand.d  a4, s2, (s5)
  amomin.d  a4, s1, (s5)
  amomax.d  a4, s3, (s5)
  amominu.d a4, s3, (s5)
  amomaxu.d a4, a2, (s5)
  ld    a5, 0(s5)

  # LR and SC
  lr.d  a6, (s5)
  sc.d  a7, s1, (s5)
  sc.d  a7, s2, (s5)
  lr.w  a6, (s4)
  sc.w  a7, s3, (s4)
  lw    a5, 0(s4)
  lr.d.aq  a6, (s5)
  sc.d.rl  a7, a2, (s5)
  ld    a5, 0(s5)

  # Fences
  fence
  fence rw, w
  fence.i

  # Finish
  li    t1, 1
  la    t0, tohost
  sd    t1, 0(t0)
1:
  j     1b

  .data
  .align 4
buffer: .zero 64
  .align 6
  .globl tohost
tohost:   .dword 0
  .globl fromhost
fromhost: .dword 0
