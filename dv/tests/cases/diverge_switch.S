# Divergence reported while a switch to split mode waits in its stop step

# The pair reads the device counter, which the testbench makes answer late
# (+DSLOW), and the instruction behind the read diverges in thread 1's copy.
# The testbench writes MODE right after the injection (+MODE_AFTER_INJECTION),
# so the stop step waits for the read, and the divergence is found when the
# read has retired and before the drain flush. The replay must run first in
# redundant mode and the switch must complete after it.

#include "bsm_mode.h"

#ifndef SWITCH_MODE
#define SWITCH_MODE MODE_SPLIT
#endif

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  li s1, DEVICE_BASE
  ld s2, DEVICE_COUNTER(s1)
  .globl switch_operand
switch_operand:
  addi s3, zero, 7
  add s4, s3, s3
  addi s5, s4, 1
  srli s2, s2, 32
  EXPECT s4, 14, 0x20
  EXPECT s5, 15, 0x21

  # Wait for the testbench's switch, to split mode or to parked
  MODE_WAIT SWITCH_MODE, 0x22
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
