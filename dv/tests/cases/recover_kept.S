# Recoveries while one kind of performed access waits for its response

# The testbench raises a recovery while the access waits (+RECOVER_AT) and
# makes the access answer late (+DSLOW). The kind is chosen at build time:
# ACCESS_AMO (an AMO on a counter), ACCESS_SC (LR/SC on a shared counter),
# ACCESS_DEVICE_STORE, ACCESS_DEVICE_LOAD (the device counter),
# ACCESS_AMO_ERROR (an AMO that gets an error response) and
# ACCESS_DEVICE_ERROR (the device's error register). Each access must take
# effect once, and an error must trap at the access. Hart 1 runs a loop
# meanwhile, with a CSR read in it when HART1_REFETCH is defined. With
# REDUNDANT defined, hart 0 runs the accesses as a pair.

#ifdef REDUNDANT
#include "bsm_mode.h"
#else
#include "bsm_test.h"
#endif

#ifndef ROUNDS
#define ROUNDS 4
#endif

# Each refetch of hart 1 waits for a fetch miss, so that loop runs shorter
#ifdef HART1_REFETCH
#define HART1_PASSES 400
#else
#define HART1_PASSES 3000
#endif
  .equ DEVICE_ERROR, 0x060
  .equ ERROR_REGION, 0x20000000
  .equ CAUSE_LOAD_ACCESS, 5
  .equ CAUSE_STORE_ACCESS, 7

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
#ifdef REDUNDANT
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12
#endif
  la s0, kept_target
  la s6, kept_shared
  li s1, ROUNDS
  li s2, 0
  li s3, DEVICE_BASE
  csrr s4, mscratch
  ld s5, FRAME_COUNT(s4)

  # Device reads of this hart so far
  ld s7, DEVICE_COUNTER(s3)
  srli s7, s7, 32
1:
#if defined(ACCESS_AMO)
  # Three AMOs in a row, each old value shows how often it was performed
  li a1, 3
  amoadd.d a2, a1, (s0)
  bne a2, s2, 8f
  amoadd.d a2, a1, (s0)
  addi s2, s2, 3
  bne a2, s2, 8f
  amoadd.d a2, a1, (s0)
  addi s2, s2, 3
  bne a2, s2, 8f
  addi s2, s2, 3
  ld a3, 0(s0)
  bne a3, s2, 8f
#elif defined(ACCESS_SC)
  # LR/SC increment that must succeed at its first try
  lr.d a2, (s6)
  bne a2, s2, 8f
  addi a2, a2, 3
  sc.d a3, a2, (s6)
  bnez a3, 8f
  addi s2, s2, 3
  ld a4, 0(s6)
  bne a4, s2, 8f
#elif defined(ACCESS_DEVICE_STORE)
  # Store to the second master's address register, which has no side effect
  addi s2, s2, 64
  sd s2, DEVICE_MASTER_ADDR(s3)
  addi t0, s2, 1
  sd t0, 0(s0)
  ld a3, 0(s0)
  bne a3, t0, 8f
#elif defined(ACCESS_DEVICE_LOAD)
  # Counter read, whose read count grows by one per read
  ld a2, DEVICE_COUNTER(s3)
  srli a2, a2, 32
  addi s7, s7, 1
  bne a2, s7, 8f
#elif defined(ACCESS_AMO_ERROR)
  # AMO outside the memory map, which traps at itself and writes nothing
  li a1, 3
  li a2, 0x55
  li t2, ERROR_REGION
  amoadd.d a2, a1, (t2)
  li t0, 0x55
  bne a2, t0, 9f
  addi s5, s5, 1
  ld t1, FRAME_COUNT(s4)
  bne t1, s5, 9f
  ld t1, FRAME_CAUSE(s4)
  li t0, CAUSE_STORE_ACCESS
  bne t1, t0, 9f
  ld t1, FRAME_TVAL(s4)
  bne t1, t2, 9f
#elif defined(ACCESS_DEVICE_ERROR)
  # Load of the error register, which traps at itself and writes nothing
  li a4, 0x55
  ld a4, DEVICE_ERROR(s3)
  li t0, 0x55
  bne a4, t0, 9f
  addi s5, s5, 1
  ld t1, FRAME_COUNT(s4)
  bne t1, s5, 9f
  ld t1, FRAME_CAUSE(s4)
  li t0, CAUSE_LOAD_ACCESS
  bne t1, t0, 9f
  ld t1, FRAME_TVAL(s4)
  addi t0, s3, DEVICE_ERROR
  bne t1, t0, 9f
#else
#error "no ACCESS_ kind defined"
#endif

  addi s1, s1, -1
  bnez s1, 1b

#ifdef REDUNDANT
  MODE_SWITCH MODE_SPLIT, 0x14
#endif
  li a0, 0
  ret
8:
  li a0, 0x20
  ret
9:
  li a0, 0x21
  ret

#ifdef REDUNDANT
  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
#else
  .section .hart1.text, "ax"
  .globl main1
main1:
  la a1, hart1_buffer
  li a2, HART1_PASSES
  li a3, 0
1:
  andi t0, a2, 31
  slli t0, t0, 3
  add t0, t0, a1
  sd a2, 0(t0)
  ld t1, 0(t0)
  add a3, a3, t1
#ifdef HART1_REFETCH
  # A CSR read, which retires with a refetch of its next instruction
  csrr t2, mscratch
#endif
  addi a2, a2, -1
  bnez a2, 1b
  li t0, HART1_PASSES * (HART1_PASSES + 1) / 2
  beq a3, t0, 2f
  li a0, 0x30
  ret
2:
  li a0, 0
  ret

  .section .hart1.data, "aw"
  .balign 64
hart1_buffer:
  .zero 256
#endif

  .section .data, "aw"
  .balign 64
  .globl kept_target
kept_target:
  .dword 0

  .section .shared, "aw", @nobits
  .balign 64
  .globl kept_shared
kept_shared:
  .zero 64
