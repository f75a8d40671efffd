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
  .globl work_begin
work_begin:
  PAIR_WORK work_buffer, LOOP_COUNT, 0x20
  .globl work_end
work_end:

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
