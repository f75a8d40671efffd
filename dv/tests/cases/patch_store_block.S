# Device store at the head of a patched fetch block

#include "bsm_mode.h"

  .option norelax
  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10

  # Turn the watchdog off, so that only the comparator can end a wait
  APB_WRITE APB_WATCHDOG, zero
  APB_EXPECT_ERROR 0, 0x11
  WAIT_FOR_HART1
  la s7, block_result
  li s3, 0
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # Run the pair up to the store's block
  .balign 16
run_in:
  li s6, DEVICE_BASE + 0x400
  li t1, 5
  li s2, 9
  .rept 8
  addi s3, s3, 1
  .endr

  # The patch takes the first fetch of this block, so the device store must
  # open it without padding in front
  .if (. - run_in) % 16
  .error "site_block_store is not at the start of a fetch block"
  .endif
  .globl site_block_store
site_block_store:
  sd t1, 0x10(s6)
  addi s3, s3, 1
  sd s3, 0(s7)

  # Check the pair's results
  EXPECT s3, 9, 0x20
  ld t0, 0(s7)
  EXPECT t0, 9, 0x21

  # Record one device store for the access monitor
  la t0, access_counts
  li t2, 1
  sd t2, 0(t0)

  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
block_result:
  .dword 0
  .balign 64
  .globl access_counts
access_counts:
  .zero 16
