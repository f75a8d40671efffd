# Kernel in one configuration: switch, run, switch back to split

#include "bsm_mode.h"

#ifndef RUN_MODE
#define RUN_MODE MODE_REDUNDANT
#endif

  .text
  .globl main0
main0:
  addi sp, sp, -16
  sd ra, 0(sp)
  sd s0, 8(sp)

  # Enter the configuration
  SET_T1_VECTOR 0x10
  MODE_SWITCH RUN_MODE, 0x12

  # Run the kernel
  call kernel_main
  mv s0, a0

  # Return to split mode, thread 1 starts again at its own code
  MODE_SWITCH MODE_SPLIT, 0x14

  mv a0, s0
  ld ra, 0(sp)
  ld s0, 8(sp)
  addi sp, sp, 16
  ret
