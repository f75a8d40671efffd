# AMO, LR/SC and a device read across a replay, each performed once

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # AMO whose operand can diverge
  la s1, pair_counter
  .globl amo_operand
amo_operand:
  addi s2, zero, 5
  amoadd.d s3, s2, (s1)
  EXPECT s3, 0, 0x20
  ld t0, 0(s1)
  EXPECT t0, 5, 0x21

  # LR/SC with a store value that can diverge. A replay after the LR clears
  # the reservation, so the SC fails once and the loop retries.
  la s1, sc_word
  li s4, 0
1:
  addi s4, s4, 1
  li t0, 3
  bgtu s4, t0, 2f
  lr.d t0, (s1)
  .globl sc_operand
sc_operand:
  addi s2, t0, 9
  sc.d s3, s2, (s1)
  bnez s3, 1b
  ld t0, 0(s1)
  EXPECT t0, 9, 0x22
  j 3f
2:
  li a0, 0x23
  j TEST_FINISH
3:

  # Device counter, whose read count must grow by one per pair read
  li s1, DEVICE_BASE
  ld s2, DEVICE_COUNTER(s1)
  .globl device_address
device_address:
  addi s6, s1, DEVICE_COUNTER
  ld s3, 0(s6)
  srli s2, s2, 32
  srli s3, s3, 32
  sub s3, s3, s2
  EXPECT s3, 1, 0x24

  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
pair_counter:
  .dword 0
  .balign 64
sc_word:
  .dword 0
