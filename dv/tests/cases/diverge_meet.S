# Mispredicts timed against a divergence report

# Each block loads a value that one hart's copy waits for (+DSLOW on the
# block's meet_data_<n>), then runs one or two additions to it, an
# independent instruction (meet_operand_<n>, the injection target) and a
# forward branch behind a chain of additions to the loaded value. The pair's
# compare of the operand and the branch's resolution both wait for the slow
# copy's load, so their distance is fixed by the pipeline. Blocks 0 to 7 have
# one addition ahead of the operand and a chain of n, blocks 8 to 15 two and a
# chain of n - 8. Every branch is taken and runs once, so it is never in the
# predictor and always mispredicts. The mispredict_diverge runs no longer
# rely on the blocks' timing. The injector raises the divergence report in
# the cycle of the first mispredict of the chosen copy (+DIVERGE=mispredict).

#include "bsm_mode.h"

.macro MEET_BLOCK n, chain, lead
  ld a1, (8 * \n)(s1)
  addi a2, a1, 1
  .rept \lead - 1
  addi a2, a2, 1
  .endr
  .globl meet_operand_\n
meet_operand_\n:
  addi s3, zero, (\n + 1)
  .rept \chain
  addi a1, a1, 1
  .endr
  bnez a1, .Lmeet_taken\@
  li a0, (0x30 + \n)
  j TEST_FINISH
.Lmeet_taken\@:
  EXPECT s3, (\n + 1), (0x50 + \n)
.endm

.macro MEET_DATA n
  .globl meet_data_\n
meet_data_\n:
  .dword 1
.endm

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # Run the blocks
  la s1, meet_data_0
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  MEET_BLOCK \n, \n, 1
  .endr
  .irp n, 8, 9, 10, 11, 12, 13, 14, 15
  MEET_BLOCK \n, (\n - 8), 2
  .endr

  # Leave redundant mode
  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  MEET_DATA \n
  .endr
