# A MODE write during a switch is refused

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1

  # The second write reaches the core while the first switch drains
  MODE_REQUEST MODE_REDUNDANT
  li t6, MODE_SPLIT
  APB_WRITE APB_MODE, t6
  APB_EXPECT_ERROR 1, 0x20
  MODE_WAIT MODE_REDUNDANT, 0x21
  PAIR_WORK work_buffer, 20, 0x22

  # The same on the way back
  MODE_REQUEST MODE_SPLIT
  li t6, MODE_REDUNDANT
  APB_WRITE APB_MODE, t6
  APB_EXPECT_ERROR 1, 0x24
  MODE_WAIT MODE_SPLIT, 0x25
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
work_buffer:
  .zero 512
