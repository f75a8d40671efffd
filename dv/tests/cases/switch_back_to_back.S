# Switches one after another

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x20
  MODE_SWITCH MODE_SPLIT, 0x22
  MODE_SWITCH MODE_REDUNDANT, 0x24
  PAIR_WORK work_buffer, 20, 0x26
  MODE_SWITCH MODE_SPLIT, 0x28
  MODE_SWITCH MODE_PARKED, 0x2a
  MODE_SWITCH MODE_SPLIT, 0x2c
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
work_buffer:
  .zero 512
