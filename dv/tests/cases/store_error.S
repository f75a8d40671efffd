# Store error after retirement

#include "bsm_test.h"

  .equ ERROR_REGION, 0x20000000

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  # A store to the error region retires without a trap and fails later, as a
  # fault event that the testbench requires
  li a1, ERROR_REGION
  sd a1, 16(a1)
  fence
  EXPECT_TRAPS 0, 1

  li a0, 0
  ret
