# Reads of the read-to-clear counter

#include "bsm_test.h"

  .equ READS, 16

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  li s1, DEVICE_BASE
  li s2, 1
  li s3, READS

  # Every read returns the next sequence number in the upper word
1:
  ld a1, DEVICE_COUNTER(s1)
  srli a2, a1, 32
  bne a2, s2, fail_sequence
  addi s2, s2, 1

  # A read right after another sees no ticks in between
  ld a1, DEVICE_COUNTER(s1)
  srli a2, a1, 32
  bne a2, s2, fail_sequence
  addi s2, s2, 1

  # A word read of the upper half gives the sequence alone
  lwu a2, (DEVICE_COUNTER + 4)(s1)
  bne a2, s2, fail_sequence
  addi s2, s2, 1

  # Some work between reads lets the counter tick
  li a3, 20
2:
  addi a3, a3, -1
  bnez a3, 2b
  ld a1, DEVICE_COUNTER(s1)
  srli a2, a1, 32
  bne a2, s2, fail_sequence
  slli a1, a1, 32
  beqz a1, fail_ticks
  addi s2, s2, 1

  addi s3, s3, -1
  bnez s3, 1b

  # Reads that a mispredicted branch skips must never be performed
  li s4, 0x9b5a6d
  li s5, 32
3:
  andi a3, s4, 1
  srli s4, s4, 1
  bnez a3, 4f
  ld a1, DEVICE_COUNTER(s1)
  srli a2, a1, 32
  bne a2, s2, fail_sequence
  addi s2, s2, 1
4:
  addi s5, s5, -1
  bnez s5, 3b

  li a0, 0
  ret

fail_sequence:
  li a0, 1
  j finish0
fail_ticks:
  li a0, 2
  j finish0
