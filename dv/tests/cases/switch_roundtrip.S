# Split to redundant and back, then the thread 1 kernel

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # Both copies report hart 0
  csrr t0, mhartid
  EXPECT t0, 0, 0x20

  PAIR_WORK work_buffer, 200, 0x21
  MODE_SWITCH MODE_SPLIT, 0x14

  csrr t0, mhartid
  EXPECT t0, 0, 0x22
  li a0, 0
  ret

.macro HART1_KERNEL
  tail kernel_main1
.endm

  HART1_PROGRAM HART1_TRAFFIC, HART1_KERNEL

  .data
  .balign 64
work_buffer:
  .zero 512
