# Mispredict in the cycle of a trap or refetch of the same thread

# An ecall, fence or fence.i right behind a divide leaves the reorder buffer
# a fixed number of cycles after the quotient is written. A younger branch
# reads the quotient through DELAY additions and mispredicts. The sweep of DELAY
# from 0 to 9 places its resolution on every cycle around the thread flush of
# the older instruction, one of which is the flush cycle itself.

#include "bsm_test.h"

  .option norelax
  .section .text, "ax"

.macro RACE kind, delay, code
  li t0, 900 + \code
  li t1, 9
  div t2, t0, t1
  \kind
  li a1, 0
  addi t3, t2, 1
  .rept \delay
  addi t3, t3, 1
  .endr
  bnez t3, 1f
  addi a1, a1, 1
1:
  EXPECT a1, 0, \code
.endm

.macro SWEEP kind, base
  RACE \kind, 0, \base
  RACE \kind, 1, \base + 1
  RACE \kind, 2, \base + 2
  RACE \kind, 3, \base + 3
  RACE \kind, 4, \base + 4
  RACE \kind, 5, \base + 5
  RACE \kind, 6, \base + 6
  RACE \kind, 7, \base + 7
  RACE \kind, 8, \base + 8
  RACE \kind, 9, \base + 9
.endm

  .globl main0
main0:
  # Traps, each skipped by the handler
  SWEEP ecall, 10
  EXPECT_TRAPS 10, 1
  EXPECT_CAUSE 11, 2

  # Refetches after fence and fence.i
  SWEEP fence, 30
  SWEEP fence.i, 50
  EXPECT_TRAPS 10, 3

  li a0, 0
  ret
