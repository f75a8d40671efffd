# Pair operations and plain accesses at a chosen place in their fetch block

#include "bsm_mode.h"

#ifndef RACE_PAD
#define RACE_PAD 0
#endif

/* Start a site RACE_PAD words into a fresh 16-byte fetch block */
.macro SITE name
  .balign 16
  .rept RACE_PAD
  nop
  .endr
  .globl \name
\name:
.endm

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10

  # Turn the watchdog off, so that only the comparators can end a wait
  APB_WRITE APB_WATCHDOG, zero
  APB_EXPECT_ERROR 0, 0x11
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # Device store
  li s1, DEVICE_BASE
  .globl operand_device_store
operand_device_store:
  li s2, 0x5a5a
  SITE site_device_store
  sd s2, DEVICE_MASTER_ADDR(s1)

  # Device counter, read once per pair
  ld s2, DEVICE_COUNTER(s1)
  SITE site_device_load
  ld s3, DEVICE_COUNTER(s1)
  srli s2, s2, 32
  srli s3, s3, 32
  sub s3, s3, s2
  EXPECT s3, 1, 0x20

  # AMO
  la s1, pair_counter
  .globl operand_amo
operand_amo:
  li s2, 5
  SITE site_amo
  amoadd.d s3, s2, (s1)
  EXPECT s3, 0, 0x21
  ld t0, 0(s1)
  EXPECT t0, 5, 0x22

  # LR/SC, retried when a replay between them fails the SC
  la s1, sc_word
  li s4, 0
1:
  addi s4, s4, 1
  li t0, 3
  bgtu s4, t0, 2f
  SITE site_lr
  lr.d t0, (s1)
  .globl operand_sc
operand_sc:
  addi s2, t0, 9
  SITE site_sc
  sc.d s3, s2, (s1)
  bnez s3, 1b
  ld t0, 0(s1)
  EXPECT t0, 9, 0x23
  j 3f
2:
  li a0, 0x24
  j TEST_FINISH
3:

  # CSR write and read back, and a counter read
  .globl operand_csr
operand_csr:
  li s5, 0x1234
  SITE site_csr_write
  csrw mepc, s5
  SITE site_csr_read
  csrr s6, mepc
  EXPECT s6, 0x1234, 0x25
  SITE site_counter
  csrr s7, minstret
  beqz s7, 4f

  # Fences behind a plain store
  la s1, plain_words
  li s2, 0x77
  sd s2, 0(s1)
  SITE site_fence
  fence
  SITE site_fence_i
  fence.i

  # Environment call, which the trap handler skips
  csrr t5, mscratch
  ld s8, FRAME_COUNT(t5)
  SITE site_ecall
  ecall
  EXPECT_CAUSE 11, 0x26
  csrr t5, mscratch
  ld s9, FRAME_COUNT(t5)
  sub s9, s9, s8
  EXPECT s9, 1, 0x27

  # Plain store and load
  .globl operand_store
operand_store:
  li s2, 0x3c3c
  SITE site_store
  sd s2, 8(s1)
  SITE site_load
  ld s3, 8(s1)
  EXPECT s3, 0x3c3c, 0x28

  # Switch back unless the testbench did
  APB_READ APB_STATUS, 0x2a
  andi t5, t3, STATUS_REDUNDANT
  beqz t5, 5f
  MODE_SWITCH MODE_SPLIT, 0x14
5:
  li a0, 0
  ret
4:
  li a0, 0x29
  j TEST_FINISH

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
pair_counter:
  .dword 0
  .balign 64
sc_word:
  .dword 0
  .balign 64
plain_words:
  .dword 0, 0, 0
