# Fetch errors entered at every slot of a block

# A jump into the error region at each slot must trap with an instruction
# access fault at the target, and a run that falls from the last RAM block
# into the unmapped block above it must trap at that block's first address.
# The trap handler returns to ra. The second pass meets the same targets
# with the jumps known to the predictor.

#include "fetch_align.h"

  .option norelax

#define ERROR_BASE 0x20000000
#define RAM_END 0x81000000
#define RAM_TAIL (RAM_END - 12)
#define CAUSE_FETCH_ACCESS 1
#define PASS_COUNT 2

/* Jump from the given slot to the target, which must fault there */
.macro ERROR_CASE slot, target, code
  li t3, \target
  .balign 16
  .rept \slot
  LAND
  .endr
  jalr ra, 0(t3)
  LAND
  EXPECT_CAUSE CAUSE_FETCH_ACCESS, \code
  csrr t5, mscratch
  ld t4, FRAME_TVAL(t5)
  EXPECT t4, \target, \code + 1
  ld t4, FRAME_EPC(t5)
  EXPECT t4, \target, \code + 2
.endm

  .section TEST_TEXT, "ax"
  .globl TEST_MAIN
TEST_MAIN:
  mv s11, ra
  li s6, PASS_COUNT

  # Copy three additions into the last RAM block, behind one slot
  li t3, RAM_TAIL
  LAND_ID
  li t0, ADDI_S0(.Lland_id)
  sw t0, 0(t3)
  .set .Ltail_sum, .Lland_id
  LAND_ID
  li t0, ADDI_S0(.Lland_id)
  sw t0, 4(t3)
  .set .Ltail_sum, .Ltail_sum + .Lland_id
  LAND_ID
  li t0, ADDI_S0(.Lland_id)
  sw t0, 8(t3)
  .set .Ltail_sum, .Ltail_sum + .Lland_id
  fence.i

.Lpass:
  SUM_START
  ERROR_CASE 0, ERROR_BASE + 0x00, 0x10
  ERROR_CASE 3, ERROR_BASE + 0x14, 0x14
  ERROR_CASE 1, ERROR_BASE + 0x28, 0x18
  ERROR_CASE 2, ERROR_BASE + 0x3c, 0x1c
  ERROR_CASE 2, ERROR_BASE + 0x104, 0x20

  # Enter the last RAM block at slot 1 and fall into the unmapped block
  li t3, RAM_TAIL
  .balign 16
  LAND
  jalr ra, 0(t3)
  PATH_ADD .Ltail_sum, 15
  EXPECT_CAUSE CAUSE_FETCH_ACCESS, 0x24
  csrr t5, mscratch
  ld t4, FRAME_TVAL(t5)
  EXPECT t4, RAM_END, 0x25
  ld t4, FRAME_EPC(t5)
  EXPECT t4, RAM_END, 0x26

  FOLD
  SUM_EXPECT .Lpath_sum0, 0x30
  addi s6, s6, -1
  bnez s6, .Lpass

  # Check the trap count of both passes
  EXPECT_TRAPS 6 * PASS_COUNT, 0x31

  li a0, 0
  mv ra, s11
  ret
