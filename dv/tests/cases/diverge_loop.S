# Redundant work loop for injected divergences

#include "bsm_mode.h"

#ifndef LOOP_COUNT
#define LOOP_COUNT 400
#endif

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12
#ifdef IRQ_ENABLE
  # Enable interrupts for the replay runs
  li t0, 0x888
  csrw mie, t0
  csrsi mstatus, 0x8
#endif
  .globl work_begin
work_begin:
  PAIR_WORK work_buffer, LOOP_COUNT, 0x20
  .globl work_end
work_end:
#ifdef IRQ_ENABLE
  # Check that the one interrupt was taken
  csrw mie, zero
  csrr t5, mscratch
  ld t5, FRAME_IRQ_COUNT(t5)
  EXPECT t5, 1, 0x24
#endif

  # The testbench may have switched back already
  APB_READ APB_STATUS, 0x22
  andi t5, t3, STATUS_REDUNDANT
  beqz t5, 1f
  MODE_SWITCH MODE_SPLIT, 0x14
1:
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
work_buffer:
  .zero 512
