# Interrupts against a performed device access, AMO or SC

# Each round enables interrupts, arms the external interrupt with a device
# store, runs four additions and then the access, whose response comes 30
# cycles after acceptance (+DSLOW). The arming delay grows by one cycle per
# round, so the interrupt becomes pending before the access is sent, in the
# cycle its request enters the data port, while it waits, and after it has
# retired. ACCESS_STORE, ACCESS_AMO and ACCESS_SC replace the device load,
# and REDUNDANT runs the rounds as a pair.

#ifdef REDUNDANT
#include "bsm_mode.h"
#else
#include "bsm_test.h"
#endif

  .equ MIE_ALL, 0x888
  .equ MSTATUS_MIE, 0x8
  .equ ROUNDS, 48

# The instruction after the access needs its result, or executes only at the
# head, so that nothing younger retires in the access's group.
.macro ACCESS
#if defined(ACCESS_STORE)
  sd s4, DEVICE_MASTER_ADDR(s1)
  csrr a3, mscratch
  addi s5, s5, 1
#elif defined(ACCESS_AMO)
  amoadd.d a3, s2, (s6)
  bne a3, s8, fail_amo
  add s8, s8, s2
  addi s5, s5, 1
#elif defined(ACCESS_SC)
  sc.d a3, a2, (s6)
  seqz a4, a3
  add s5, s5, a4
#else
  ld a2, DEVICE_COUNTER(s1)
  srli a3, a2, 32
  addi s5, s5, 1
  bne a3, s5, fail_sequence
#endif
.endm

  .option norelax
  .text
  .globl main0
main0:
#ifdef REDUNDANT
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12
#endif
  li s1, DEVICE_BASE
  la s6, access_target
  li a1, MIE_ALL
  csrw mie, a1
  csrr s7, mscratch
  li s2, ROUNDS
  li s4, 0
  li s5, 0
  li s8, 0

round:
  # Arm the interrupt one cycle later than in the round before
  li a1, ROUNDS
  sub a1, a1, s2
  slli a1, a1, IRQ_DELAY_SHIFT
  ori a1, a1, IRQ_EXTERNAL(0)
  csrsi mstatus, MSTATUS_MIE
#ifdef ACCESS_SC
  lr.d a2, (s6)
#endif
  sd a1, DEVICE_IRQ(s1)
  addi s4, s4, 1
  addi a2, a2, 1
  addi a5, s4, 3
  addi a6, a5, 5

  .globl raced_access
raced_access:
  ACCESS

  # Wait for the interrupt if it has not come yet
  li a5, 4000
1:
  ld a4, FRAME_IRQ_COUNT(s7)
  beq a4, s4, 2f
  addi a5, a5, -1
  bnez a5, 1b
  li a0, 0x20
  j TEST_FINISH
2:
  addi s2, s2, -1
  bnez s2, round

  # Counts for the testbench, then one interrupt per round
  csrw mie, zero
  la a1, access_counts
  sd s5, 0(a1)
  sd s4, 8(a1)
  fence
  ld a4, FRAME_IRQ_COUNT(s7)
  EXPECT a4, ROUNDS, 0x21

#if defined(ACCESS_AMO) || defined(ACCESS_SC)
  # Memory took exactly the updates that returned success
  ld a4, 0(s6)
#ifdef ACCESS_AMO
  bne a4, s8, fail_amo
#else
  beqz s5, fail_sc
  bne a4, s5, fail_sc
#endif
#endif

#ifdef REDUNDANT
  MODE_SWITCH MODE_SPLIT, 0x14
#endif
  li a0, 0
  ret

fail_sequence:
  li a0, 0x22
  j TEST_FINISH

fail_amo:
  li a0, 0x23
  j TEST_FINISH

fail_sc:
  li a0, 0x24
  j TEST_FINISH

#ifdef REDUNDANT
  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
#endif

  .data
  .balign 64
  .globl access_target
access_target:
  .zero 64
  .globl access_counts
access_counts:
  .zero 16
