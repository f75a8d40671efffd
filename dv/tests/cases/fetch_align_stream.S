# Long straight runs and dense taken transfers

# Each straight run waits for a chain of divides, so that the back end holds
# its instructions while fetch fills the fetch queue, and then drains it one
# dependent addition per cycle. The dense part leaves every block through a
# jump or a taken branch, entered and left at every pair of slots, so that the
# queue runs nearly empty.

#include "fetch_align.h"

  .option norelax

#ifndef PASS_COUNT
#define PASS_COUNT 8
#endif
#define DIVIDEND 0x7654321
#define DIVISOR 7

.macro STRAIGHT entry, length, exit
  .balign 16
  POISON \entry
1:
  li t0, DIVIDEND
  li t1, DIVISOR
  divu t0, t0, t1
  divu t0, t0, t1
  add s0, s0, t0
  PATH_ADD DIVIDEND / DIVISOR / DIVISOR, 1
  .rept \length
  LAND 1
  .endr

  # Pad up to the exit slot
5:
  .rept (\exit - \entry - (5b - 1b) / 4) & 3
  LAND 1
  .endr
  j 1f
.endm

.macro DENSE entry, exit, kind
  .balign 16
  POISON \entry
1:
  .if \exit - \entry >= 2
  FOLD 1
  .rept \exit - \entry - 1
  LAND 1
  .endr
  .else
  .rept \exit - \entry
  LAND 1
  .endr
  .endif
  .if \kind
  bnez s4, 1f
  .else
  j 1f
  .endif
.endm

  .section TEST_TEXT, "ax"
  .globl TEST_MAIN
TEST_MAIN:
  mv s11, ra
  li s4, 1
  li s6, PASS_COUNT

.Lpass:
  SUM_START
  j 1f

  STRAIGHT 0, 96, 3
  STRAIGHT 1, 128, 1
  STRAIGHT 2, 80, 0
  STRAIGHT 3, 112, 2

  .irp round, 0, 1, 2, 3
  .irp entry, 0, 1, 2, 3
  .irp exit, 0, 1, 2, 3
  .if \exit >= \entry
  DENSE \entry, \exit, (\round + \entry + \exit) & 1
  .endif
  .endr
  .endr
  .endr

  # Fold and check the pass
1:
  FOLD 1
  SUM_EXPECT .Lpath_sum0, 0x10
  addi s6, s6, -1
  bnez s6, .Lpass

  li a0, 0
  mv ra, s11
  ret
