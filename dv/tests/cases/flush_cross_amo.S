# Trap of one hart in the cycle of the other hart's mispredict

# Hart 1 takes an ecall trap every few tens of cycles. Hart 0 runs a loop
# whose branch follows a pseudo-random bit, so it mispredicts about every
# other pass, and an AMO sits on its not-taken path. Loop and trap handler
# differ in length, so the thread flush of hart 1 meets a branch kill of
# hart 0 many times. The AMO target must count exactly the passes on which
# the AMO was on the correct path, because a wrong-path AMO must never reach
# memory.

#include "bsm_test.h"

  .equ PASSES, 1500
  .equ HART1_TRAPS, 250

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  la s0, amo_target
  li s1, PASSES
  li s2, 0
  li s3, 0x2545f4914f6cdd1d
  li a1, 1

1:
  # Next pseudo-random value, then branch on one of its bits
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0
  andi t1, s3, 8
  beqz t1, 2f
  amoadd.d a2, a1, (s0)
  addi s2, s2, 1
2:
  addi s1, s1, -1
  bnez s1, 1b

  # Memory holds one update per correct-path AMO
  fence
  ld a3, 0(s0)
  beq a3, s2, 3f
  li a0, 1
  j finish0
3:
  li a0, 0
  ret

  .section .hart1.text, "ax"
  .globl main1
main1:
  li s3, HART1_TRAPS
  li s4, 0
1:
  ecall
  addi s4, s4, 1
  andi t0, s4, 3
  beqz t0, 2f
  addi t1, t1, 1
2:
  addi s3, s3, -1
  bnez s3, 1b

  # Check the trap count of this hart
  csrr t5, mscratch
  ld t5, FRAME_COUNT(t5)
  li t6, HART1_TRAPS
  beq t5, t6, 3f
  li a0, 1
  j finish1
3:
  li a0, 0
  ret

  .section .data, "aw"
  .balign 64
amo_target:
  .dword 0
