# Thread 1 asleep in wfi at a switch to redundant mode

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10

  # Give thread 1 time to reach its wfi
  li t0, 400
1:
  addi t0, t0, -1
  bnez t0, 1b

  MODE_SWITCH MODE_REDUNDANT, 0x12
  PAIR_WORK work_buffer, 100, 0x21
  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_SLEEP, HART1_EXIT

  .data
  .balign 64
work_buffer:
  .zero 512
