# Reservations against stores of the other hart and of another master

# First, hart 0 takes a reservation and asks hart 1 to store to the reserved
# doubleword, so its SC must fail. Second, hart 0 takes a reservation and arms
# the other bus master of the data model to write the doubleword at once, so
# the SC must fail and the master's value must stay. Third, the master is
# armed with a delay of 0 to 60 cycles before the LR, so its write lands
# before the LR, between LR and SC, or after the SC. The program checks that
# memory is consistent with the SC result, and the scoreboard checks the SC
# result against the order in which memory saw the accesses.

#include "bsm_test.h"

  .equ MASTER_VALUE, 0x5a5a
  .equ SWEEP, 16

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  la s0, lrsc_word
  la s1, lrsc_request
  la s2, lrsc_ack
  li s3, DEVICE_BASE

  # Store of the other hart between LR and SC
  li a1, 10
  sd a1, 0(s0)
  lr.d a2, (s0)
  EXPECT a2, 10, 1
  li a3, 1
  sd a3, 0(s1)
1:
  ld a4, 0(s2)
  beqz a4, 1b
  addi a2, a2, 1
  sc.d a5, a2, (s0)
  EXPECT a5, 1, 2
  ld a6, 0(s0)
  EXPECT a6, 77, 3

  # Write of the other master between LR and SC
  li a1, 20
  sd a1, 0(s0)
  sd s0, DEVICE_MASTER_ADDR(s3)
  li a3, MASTER_VALUE
  sd a3, DEVICE_MASTER_DATA(s3)
  lr.d a2, (s0)
  EXPECT a2, 20, 4
  sd zero, DEVICE_MASTER_DELAY(s3)
  li t0, 40
2:
  addi t0, t0, -1
  bnez t0, 2b
  addi a2, a2, 1
  sc.d a5, a2, (s0)
  EXPECT a5, 1, 5
  ld a6, 0(s0)
  EXPECT a6, MASTER_VALUE, 6

  # The master's write swept across the LR and SC
  li s4, 0
  li s5, 0
3:
  li a1, 30
  sd a1, 0(s0)
  fence
  sd s0, DEVICE_MASTER_ADDR(s3)
  li a3, MASTER_VALUE
  sd a3, DEVICE_MASTER_DATA(s3)
  slli t1, s4, 2
  sd t1, DEVICE_MASTER_DELAY(s3)
  lr.d a2, (s0)
  addi a2, a2, 1
  sc.d a5, a2, (s0)

  # Wait for the master, then compare memory with the SC result
  li t0, 120
4:
  addi t0, t0, -1
  bnez t0, 4b
  ld a6, 0(s0)
  li t2, MASTER_VALUE
  beq a6, t2, 5f
  bnez a5, 6f
  bne a6, a2, 6f
  addi s5, s5, 1
5:
  addi s4, s4, 1
  li t0, SWEEP
  bne s4, t0, 3b
  li a0, 0
  ret
6:
  li a0, 7
  ret

  .section .hart1.text, "ax"
  .globl main1
main1:
  la s0, lrsc_word
  la s1, lrsc_request
  la s2, lrsc_ack
1:
  ld a1, 0(s1)
  beqz a1, 1b
  li a2, 77
  sd a2, 0(s0)
  fence w, w
  li a3, 1
  sd a3, 0(s2)
  li a0, 0
  ret

  .section .shared, "aw", @nobits
  .balign 64
lrsc_word:
  .zero 64
lrsc_request:
  .zero 64
lrsc_ack:
  .zero 64
