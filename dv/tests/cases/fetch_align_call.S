# Calls, returns and indirect jumps at every slot of a fetch block

# Each case enters a block at one slot and calls from the same or a later
# slot, so the return lands at every slot. The callee is entered at each
# slot of its own block and returns from the same or a later slot. Half of
# the cases leave through an indirect jump. A chain of calls deeper than the
# return stack ends each pass.

#include "fetch_align.h"

  .option norelax

#ifndef PASS_COUNT
#define PASS_COUNT 8
#endif
#define CHAIN_DEPTH 12

.macro CALL_CASE entry, call, target
  .balign 16
  POISON \entry
1:
  .rept \call - \entry
  LAND
  .endr
  jal ra, 2f

  # Callee, placed apart from the callers
  .subsection 1
  .balign 16
  POISON \target
2:
  .rept (\entry + \call + \target) % (4 - \target)
  LAND
  .endr
  ret
  .subsection 0

  # Return landing, then on to the next case
  LAND
  FOLD
  .if (\entry + \call + \target) & 1
  la t1, 1f
  jr t1
  .else
  j 1f
  .endif
.endm

/* Function of the deep chain: save the link, land, call the next level */
.macro CHAIN_LEVEL level
  .subsection 2
  .balign 16
  POISON (\level) % 4
3:
  addi sp, sp, -16
  sd ra, 0(sp)
  LAND
  .if (\level) < CHAIN_DEPTH - 1
  jal ra, 3f
  .endif
  LAND
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
  .subsection 0
.endm

  .section TEST_TEXT, "ax"
  .globl TEST_MAIN
TEST_MAIN:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s6, PASS_COUNT

.Lpass:
  SUM_START
  j 1f

  .irp entry, 0, 1, 2, 3
  .irp call, 0, 1, 2, 3
  .if \call >= \entry
  .irp target, 0, 1, 2, 3
  CALL_CASE \entry, \call, \target
  .endr
  .endif
  .endr
  .endr

  # Run the deep chain, fold and check the pass
1:
  jal ra, 3f
  .irp level, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  CHAIN_LEVEL \level
  .endr
  FOLD
  SUM_EXPECT .Lpath_sum0, 0x10
  addi s6, s6, -1
  bnez s6, .Lpass

  li a0, 0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
