# MODE writes that the core must refuse from a program

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1

  # A hart is drained with its switch, so its own second write arrives only
  # after the switch has ended. The writes that a program can see refused are
  # those of the configuration already in effect.
  li t6, MODE_SPLIT
  APB_WRITE APB_MODE, t6
  APB_EXPECT_ERROR 1, 0x20
  MODE_SWITCH MODE_REDUNDANT, 0x21
  li t6, MODE_REDUNDANT
  APB_WRITE APB_MODE, t6
  APB_EXPECT_ERROR 1, 0x22
  MODE_WAIT MODE_REDUNDANT, 0x23
  PAIR_WORK work_buffer, 20, 0x24

  # The same on the way back
  MODE_SWITCH MODE_SPLIT, 0x25
  li t6, MODE_SPLIT
  APB_WRITE APB_MODE, t6
  APB_EXPECT_ERROR 1, 0x26
  MODE_WAIT MODE_SPLIT, 0x27
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
work_buffer:
  .zero 512
