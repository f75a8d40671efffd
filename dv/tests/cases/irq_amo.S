# Interrupt while an AMO miss is outstanding

#include "bsm_test.h"

  .equ MIE_MTIE, 0x80
  .equ MSTATUS_MIE, 0x8
  .equ ROUNDS, 12
  .equ AMOS, 24

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  li s1, DEVICE_BASE
  la s0, amo_counter
  li a1, MIE_MTIE
  csrw mie, a1
  csrr s7, mscratch
  li s2, ROUNDS
  li s3, 0

1:
  # Arm the timer a little later each round
  slli a1, s2, 3
  addi a1, a1, 20
  slli a1, a1, IRQ_DELAY_SHIFT
  ori a1, a1, IRQ_TIMER(0)
  sd a1, DEVICE_IRQ(s1)
  csrsi mstatus, MSTATUS_MIE

  # A run of AMOs on one doubleword, the interrupt lands among them
  li s4, AMOS
2:
  li a2, 1
  amoadd.d a3, a2, (s0)
  addi s3, s3, 1
  addi s4, s4, -1
  bnez s4, 2b

  # Wait for the interrupt if it has not come yet
  li s5, 2000
3:
  ld a4, FRAME_IRQ_COUNT(s7)
  li a5, ROUNDS + 1
  sub a5, a5, s2
  beq a4, a5, 4f
  addi s5, s5, -1
  bnez s5, 3b
  li a0, 1
  j finish0
4:
  csrci mstatus, MSTATUS_MIE

  # Exactly one update per AMO
  ld a4, 0(s0)
  bne a4, s3, fail_count
  addi s2, s2, -1
  bnez s2, 1b

  csrw mie, zero
  li a0, 0
  ret

fail_count:
  li a0, 2
  j finish0

  .section .data, "aw"
  .balign 64
amo_counter:
  .zero 64
