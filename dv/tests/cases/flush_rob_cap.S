# One thread at its reorder buffer cap while the other mispredicts often

# Hart 0 runs chains of dependent divides with independent additions and
# nops behind each one, so its partition of the reorder buffer fills and
# dispatch stalls at the cap for most of the run. The nops write no register,
# so the thread reaches its reorder buffer cap before its register quota.
# Hart 1 runs a loop whose branch follows a pseudo-random bit and mispredicts
# about every other pass, so its flushes land while hart 0 holds every entry
# it may take. Both harts check their own results.

#include "bsm_test.h"

  .equ CHAINS, 40
  .equ PASSES, 1200

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  li s1, CHAINS
  li s2, 0
  li s5, 0
1:
  # Four dependent divides, each followed by independent work
  li t0, 0x7fffffffffff
  li t1, 3
  div t0, t0, t1
  .rept 12
  addi s2, s2, 1
  .endr
  .rept 36
  nop
  .endr
  div t0, t0, t1
  .rept 12
  addi s2, s2, 1
  .endr
  .rept 36
  nop
  .endr
  div t0, t0, t1
  .rept 12
  addi s2, s2, 1
  .endr
  .rept 36
  nop
  .endr
  div t0, t0, t1
  .rept 12
  addi s2, s2, 1
  .endr
  .rept 36
  nop
  .endr
  add s5, s5, t0
  addi s1, s1, -1
  bnez s1, 1b

  # 48 additions per chain and the quotient sum
  li t2, 48 * CHAINS
  bne s2, t2, 2f
  li t2, (0x7fffffffffff / 81) * CHAINS
  bne s5, t2, 3f
  li a0, 0
  ret
2:
  li a0, 1
  ret
3:
  li a0, 2
  ret

  .section .hart1.text, "ax"
  .globl main1
main1:
  li s1, PASSES
  li s2, 0
  li s4, 0
  li s3, 0x5851f42d4c957f2d
1:
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0
  andi t1, s3, 16
  beqz t1, 2f
  addi s2, s2, 1
  j 3f
2:
  addi s4, s4, 1
3:
  addi s1, s1, -1
  bnez s1, 1b

  # Every pass went exactly one way
  add t2, s2, s4
  li t3, PASSES
  beq t2, t3, 4f
  li a0, 1
  ret
4:
  li a0, 0
  ret
