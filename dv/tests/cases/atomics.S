# LR/SC and AMOs

#include "bsm_test.h"

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  la s0, atomic_data

  # Back-to-back LR and SC succeed
  li a1, 55
  lr.d a2, (s0)
  sc.d a3, a1, (s0)
  EXPECT a3, 0, 40
  ld a2, 0(s0)
  EXPECT a2, 55, 41

  # LR/SC pair succeeds and writes
  li a1, 100
  sd a1, 0(s0)
  lr.d a2, (s0)
  EXPECT a2, 100, 1
  addi a2, a2, 5
  sc.d a3, a2, (s0)
  EXPECT a3, 0, 2
  ld a2, 0(s0)
  EXPECT a2, 105, 3

  # SC without a reservation fails and does not write
  li a1, 7
  sc.d a3, a1, (s0)
  bnez a3, 1f
  li a0, 4
  j finish0
1:
  ld a2, 0(s0)
  EXPECT a2, 105, 5

  # A second SC after a successful one fails
  addi t0, s0, 8
  lr.w a2, (t0)
  lr.w a2, (s0)
  sc.w a3, a1, (s0)
  EXPECT a3, 0, 6
  sc.w a3, a1, (s0)
  beqz a3, fail_sc
  ld a2, 0(s0)
  EXPECT a2, 7, 7

  # Word LR/SC on the upper half of a doubleword
  addi s1, s0, 4
  li a1, -2
  lr.w.aq a2, (s1)
  EXPECT a2, 0, 8
  sc.w.rl a3, a1, (s1)
  EXPECT a3, 0, 9
  ld a2, 0(s0)
  EXPECT a2, 0xfffffffe00000007, 10

  # Doubleword AMOs
  addi s2, s0, 16
  li a1, -10
  sd a1, 0(s2)
  li a4, 3
  amoadd.d a2, a4, (s2)
  EXPECT a2, -10, 20
  amoswap.d a2, a4, (s2)
  EXPECT a2, -7, 21
  li a4, 6
  amoxor.d a2, a4, (s2)
  EXPECT a2, 3, 22
  li a4, 0xc
  amoor.d a2, a4, (s2)
  EXPECT a2, 5, 23
  li a4, 0x6
  amoand.d.aqrl a2, a4, (s2)
  EXPECT a2, 0xd, 24
  li a4, -1
  amomin.d a2, a4, (s2)
  EXPECT a2, 4, 25
  li a4, 9
  amomax.d a2, a4, (s2)
  EXPECT a2, -1, 26
  li a4, -1
  amominu.d a2, a4, (s2)
  EXPECT a2, 9, 27
  li a4, -1
  amomaxu.d a2, a4, (s2)
  EXPECT a2, 9, 28
  ld a2, 0(s2)
  EXPECT a2, -1, 29

  # Word AMOs sign-extend the old value and leave the other half alone
  addi s3, s0, 24
  li a1, 0x1111111180000000
  sd a1, 0(s3)
  li a4, 1
  amoadd.w a2, a4, (s3)
  EXPECT a2, 0xffffffff80000000, 30
  li a4, 5
  amomin.w a2, a4, (s3)
  EXPECT a2, 0xffffffff80000001, 31
  li a4, 5
  amomaxu.w a2, a4, (s3)
  EXPECT a2, 0xffffffff80000001, 32
  li a4, 2
  amominu.w a2, a4, (s3)
  EXPECT a2, 0xffffffff80000001, 33
  li a4, -3
  amomax.w a2, a4, (s3)
  EXPECT a2, 2, 34
  ld a2, 0(s3)
  EXPECT a2, 0x1111111100000002, 35
  addi s4, s3, 4
  li a4, 0x22
  amoswap.w a2, a4, (s4)
  EXPECT a2, 0x11111111, 36
  ld a2, 0(s3)
  EXPECT a2, 0x0000002200000002, 37

  li a0, 0
  ret

fail_sc:
  li a0, 90
  j finish0

  .section .data, "aw"
  .balign 64
atomic_data:
  .zero 64
