# Pair operations at fetch patch sites

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10

  # Turn the watchdog off, so that only the comparator can end a wait
  APB_WRITE APB_WATCHDOG, zero
  APB_EXPECT_ERROR 0, 0x11
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # Device store, sent once by the pair
  li s1, DEVICE_BASE
  li s2, 0x5a5a
  .globl site_device_store
site_device_store:
  sd s2, DEVICE_MASTER_ADDR(s1)

  # Device counter, whose read count must grow by one per pair read
  ld s2, DEVICE_COUNTER(s1)
  .globl site_device_load
site_device_load:
  ld s3, DEVICE_COUNTER(s1)
  srli s2, s2, 32
  srli s3, s3, 32
  sub s3, s3, s2
  EXPECT s3, 1, 0x20

  # AMO, performed once
  la s1, pair_counter
  li s2, 5
  .globl site_amo
site_amo:
  amoadd.d s3, s2, (s1)
  EXPECT s3, 0, 0x21
  ld t0, 0(s1)
  EXPECT t0, 5, 0x22

  # LR/SC. A replay between LR and SC fails the SC, and the loop retries.
  la s1, sc_word
  li s4, 0
1:
  addi s4, s4, 1
  li t0, 3
  bgtu s4, t0, 2f
  .globl site_lr
site_lr:
  lr.d t0, (s1)
  addi s2, t0, 9
  sc.d s3, s2, (s1)
  bnez s3, 1b
  ld t0, 0(s1)
  EXPECT t0, 9, 0x23
  j 3f
2:
  li a0, 0x24
  j TEST_FINISH
3:

  # Plain instruction, against which one copy holds a system instruction
  li s5, 0
  .globl site_plain
site_plain:
  addi s5, s5, 0x77
  EXPECT s5, 0x77, 0x25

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
