# Ordering violation in one copy of a redundant pair

# Each pass stores to a doubleword and loads it back at once. The store's
# address comes from one pointer and the load's from another. The testbench
# makes every load of the store pointer miss for thread 0 and every load of
# the load pointer miss for thread 1 (+DSLOW). Thread 0's copy of the load
# therefore executes before the store's address is known and is refetched
# when the store resolves, while thread 1's copy waits for its pointer and is
# forwarded from the store. The pair must retire the stored value each pass
# with no divergence.

#include "bsm_mode.h"

  .equ PASSES, 24

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  la s1, store_pointer
  la s2, load_pointer
  li s3, PASSES
  li s4, 0
1:
  ld a0, 0(s1)
  ld a1, 0(s2)
  addi a2, s3, 0x100
  sd a2, 0(a0)
  ld a3, 0(a1)
  beq a3, a2, 2f
  li a0, 0x20
  j TEST_FINISH
2:
  add s4, s4, a3
  addi s3, s3, -1
  bnez s3, 1b

  # Sum of 0x101 to 0x100 + PASSES
  li t0, PASSES * 0x100 + PASSES * (PASSES + 1) / 2
  beq s4, t0, 3f
  li a0, 0x21
  j TEST_FINISH
3:
  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
  .globl store_pointer
store_pointer:
  .dword order_target
  .balign 64
  .globl load_pointer
load_pointer:
  .dword order_target
  .balign 64
order_target:
  .dword 0
