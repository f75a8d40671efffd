# Stores followed by an AMO, LR or fence and load to the same address

#include "bsm_test.h"

  .equ ROUNDS, 32

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  la s0, ordering_data
  li s1, ROUNDS
  li s2, 0
  li s5, 0x5a5a000000000000

1:
  # Pick a doubleword that moves through several lines
  andi a1, s2, 31
  slli a1, a1, 3
  mul a1, a1, s2
  andi a1, a1, 0x7f8
  add s3, s0, a1
  add s4, s5, s2

  # Store then AMO, the AMO sees the store
  sd s4, 0(s3)
  li a2, 1
  amoadd.d a3, a2, (s3)
  bne a3, s4, fail_amo

  # Store then LR and SC, the LR sees the store
  addi s4, s4, 7
  sd s4, 0(s3)
  lr.d a3, (s3)
  bne a3, s4, fail_lr
  addi a3, a3, 1
  sc.d a4, a3, (s3)
  bnez a4, fail_lr

  # Store then fence and load
  addi s4, s4, 100
  sw s4, 0(s3)
  fence
  lwu a3, 0(s3)
  slli a5, s4, 32
  srli a5, a5, 32
  bne a3, a5, fail_fence

  # Two stores then AMO on the upper word
  sw s2, 4(s3)
  sw s1, 4(s3)
  addi a1, s3, 4
  amoswap.w a3, zero, (a1)
  bne a3, s1, fail_amo

  addi s2, s2, 1
  addi s1, s1, -1
  bnez s1, 1b

  li a0, 0
  ret

fail_amo:
  li a0, 1
  j finish0
fail_lr:
  li a0, 2
  j finish0
fail_fence:
  li a0, 3
  j finish0

  .section .data, "aw"
  .balign 64
ordering_data:
  .zero 2048
