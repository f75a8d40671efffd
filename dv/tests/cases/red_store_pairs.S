# Back-to-back store pairs in redundant mode

#include "bsm_mode.h"

#ifndef LOOP_COUNT
#define LOOP_COUNT 600
#endif

#define FIRST_SEED 0x0123456789abcdef
#define SECOND_SEED 0x0f1e2d3c4b5a6978
#define SLOTS 32

/* One pass: two stores, then four instructions that update the data */
.macro STORE_PAIR offset
  sd t0, \offset(a1)
  sd t1, \offset + 8(a1)
  add t0, t0, a2
  xor t1, t1, t0
  addi a2, a2, -1
  addi t6, t6, 2
.endm

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # Write two doublewords per pass with two stores in a row. Only one store
  # retires per group, and four instructions between the passes put the
  # first store of a pass last in a full group, so the second store heads
  # the next one. A divide ahead of every four passes holds retirement back,
  # so that the passes behind it retire at full rate once it completes.
  la a0, pair_buffer
  mv a1, a0
  li a2, LOOP_COUNT
  li a4, 0
  li t0, FIRST_SEED
  li t1, SECOND_SEED
  li t6, 0
  .globl store_loop
store_loop:
  divu t5, t0, a2
  STORE_PAIR 0
  STORE_PAIR 16
  sd t0, 32(a1)
  .globl second_store
second_store:
  sd t1, 40(a1)
  add t0, t0, a2
  xor t1, t1, t0
  addi a2, a2, -1
  addi t6, t6, 2
  STORE_PAIR 48
  addi a4, a4, 64
  andi a4, a4, 16 * SLOTS - 1
  add a1, a0, a4
  bnez a2, store_loop

  # Check the count of stores, then run the sequence again and check what
  # the last pass of each slot left
  li t2, 2 * LOOP_COUNT
  li a0, 0x30
  bne t6, t2, TEST_FINISH
  la a0, pair_buffer
  li a2, LOOP_COUNT
  li a4, 0
  li t0, FIRST_SEED
  li t1, SECOND_SEED
  li t4, SLOTS
check_loop:
  bgtu a2, t4, 1f
  add a1, a0, a4
  ld t2, 0(a1)
  li a0, 0x31
  bne t2, t0, TEST_FINISH
  ld t3, 8(a1)
  li a0, 0x32
  bne t3, t1, TEST_FINISH
  la a0, pair_buffer
1:
  add t0, t0, a2
  xor t1, t1, t0
  addi a4, a4, 16
  andi a4, a4, 16 * SLOTS - 1
  addi a2, a2, -1
  bnez a2, check_loop

  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
pair_buffer:
  .zero 16 * SLOTS
