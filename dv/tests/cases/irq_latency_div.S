# Interrupts during dependent divides

#include "bsm_mode.h"

  .equ IRQ_COUNT, 10
  .equ ROUND_LIMIT, 1000
  .equ HART1_ROUNDS, 40
  .equ MIE_ALL, 0x888
  .equ MSTATUS_MIE, 0x8

# Divide three times in a chain. The ori and slli keep the dividend large,
# so that every divide runs its full length.
.macro DIVIDE_CHAIN value, divisor
  .rept 3
  div \value, \value, \divisor
  ori \value, \value, 0x5a5
  slli \value, \value, 3
  .endr
.endm

  .option norelax
  .text
  .globl main0
main0:
#ifdef REDUNDANT
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12
#endif
  li t0, MIE_ALL
  csrw mie, t0
  csrr s7, mscratch
  li s1, 0
  li s2, ROUND_LIMIT
  li s4, 0x7654321076543210
  li s5, 7

  # Mark the start, which starts the testbench's interrupts
  li t4, DEVICE_BASE
  sd zero, DEVICE_MARK(t4)
  csrsi mstatus, MSTATUS_MIE

  # Divide until every interrupt has come, enabling interrupts again after each
  .globl divide_loop
divide_loop:
  DIVIDE_CHAIN s4, s5
  ld t0, FRAME_IRQ_COUNT(s7)
  beq t0, s1, 1f
  mv s1, t0
  csrsi mstatus, MSTATUS_MIE
1:
  addi s2, s2, -1
  beqz s2, fail_rounds
  li t1, IRQ_COUNT
  bne s1, t1, divide_loop
  .globl divide_loop_end
divide_loop_end:
  csrw mie, zero
  li t4, DEVICE_BASE
  sd zero, DEVICE_MARK(t4)

  # Check the causes against the order of the lines
  addi t1, s7, FRAME_LOG
  la t2, expected_causes
  li t3, IRQ_COUNT
2:
  ld a4, 0(t1)
  ld a5, 0(t2)
  bne a4, a5, fail_cause
  addi t1, t1, 8
  addi t2, t2, 8
  addi t3, t3, -1
  bnez t3, 2b

  # Check that the last interrupt was taken in the loop
  ld a4, FRAME_EPC(s7)
  la a5, divide_loop
  bltu a4, a5, fail_epc
  la a5, divide_loop_end
  bgeu a4, a5, fail_epc

#ifdef REDUNDANT
  MODE_SWITCH MODE_SPLIT, 0x14
#endif
  li a0, 0
  ret

fail_rounds:
  li a0, 0x20
  j TEST_FINISH
fail_cause:
  li a0, 0x21
  j TEST_FINISH
fail_epc:
  li a0, 0x22
  j TEST_FINISH

#ifdef REDUNDANT
  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
#else
# Divide on hart 1 beside hart 0, with interrupts off
  .section .hart1.text, "ax"
  .globl main1
main1:
  li s2, HART1_ROUNDS
  li s4, 0x1234567812345678
  li s5, 11
3:
  DIVIDE_CHAIN s4, s5
  addi s2, s2, -1
  bnez s2, 3b
  li a0, 0
  ret
#endif

  .data
  .balign 8
expected_causes:
  .rept 3
  .dword 0x8000000000000007, 0x8000000000000003, 0x800000000000000b
  .endr
  .dword 0x8000000000000007
