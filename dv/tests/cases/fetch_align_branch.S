# Conditional branches at every slot of a fetch block

# Each case enters a block at one slot, branches at the same or a later slot
# and lands at one slot of the next block. A pass either takes every branch
# or none, so the not-taken path runs the slots that the taken path skips.
# Path 0 of the sum is the taken pass and path 1 the not-taken pass.

#include "fetch_align.h"

  .option norelax

#ifndef PASS_PATTERN
#define PASS_PATTERN 0x6cb3
#endif
#ifndef PASS_COUNT
#define PASS_COUNT 16
#endif

.macro BRANCH_CASE entry, branch, target
  .balign 16
  POISON \entry
1:
  .rept \branch - \entry
  LAND 3
  .endr
  bnez s4, 2f
  .rept 3 - \branch
  LAND 2
  .endr

  # Next block, entered at slot 0 when not taken
  .rept \target
  LAND 2
  .endr
2:
  LAND 3
  FOLD 3
  j 1f
.endm

  .section TEST_TEXT, "ax"
  .globl TEST_MAIN
TEST_MAIN:
  mv s11, ra
  li s5, PASS_PATTERN
  li s6, PASS_COUNT

  # Take the direction of this pass from the pattern
.Lpass:
  andi s4, s5, 1
  srli s5, s5, 1
  SUM_START
  j 1f

  .irp entry, 0, 1, 2, 3
  .irp branch, 0, 1, 2, 3
  .if \branch >= \entry
  .irp target, 0, 1, 2, 3
  BRANCH_CASE \entry, \branch, \target
  .endr
  .endif
  .endr
  .endr

  # Check the pass against its path
1:
  beqz s4, .Lnot_taken
  SUM_EXPECT .Lpath_sum0, 0x10
  j .Lnext
.Lnot_taken:
  SUM_EXPECT .Lpath_sum1, 0x11
.Lnext:
  addi s6, s6, -1
  bnez s6, .Lpass

  li a0, 0
  mv ra, s11
  ret
