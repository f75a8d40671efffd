# Interrupts behind runs of device accesses

#ifdef REDUNDANT
#include "bsm_mode.h"
#else
#include "bsm_test.h"
#endif

  .equ MIE_ALL, 0x888
  .equ MSTATUS_MIE, 0x8
  .equ IRQ_COUNT, 8
  .equ PASS_LIMIT, 2000
#if defined(ACCESS_STORE)
  .equ LOADS, 0
#elif defined(MISPREDICT)
  .equ LOADS, 5
#else
  .equ LOADS, 4
#endif

#ifndef CHAIN_A
#define CHAIN_A 0
#endif
#ifndef CHAIN_B
#define CHAIN_B 0
#endif

# Offset of 0 or 4 from bit 32 of a counter value (the parity of its read
# count), delayed by a divide by one and extra additions
.macro PARITY dst, reg, extra
  srli \dst, \reg, 30
  andi \dst, \dst, 4
  divuw \dst, \dst, s10
  .rept \extra
  addi \dst, \dst, 0
  .endr
.endm

# Jump to the nop or past it. Both targets continue in line, but the target
# changes with the parity, which flips on every pass, so the jump mispredicts
# on every pass.
.macro STEER reg
  auipc t4, 0
  add t4, t4, \reg
  jalr x0, 12(t4)
  nop
.endm

# One pass of device accesses, counter loads unless ACCESS_STORE or
# MISPREDICT is given
.macro ACCESS_RUN
#if defined(ACCESS_STORE)
  sd s4, DEVICE_MASTER_ADDR(s1)
  sd s5, DEVICE_MASTER_ADDR(s1)
  sd s6, DEVICE_MASTER_ADDR(s1)
  sd s8, DEVICE_MASTER_ADDR(s1)
#elif defined(MISPREDICT)
  li s10, 1
  ld a2, DEVICE_COUNTER(s1)
  ld a3, DEVICE_COUNTER(s1)
  ld a4, DEVICE_COUNTER(s1)
  ld a5, DEVICE_COUNTER(s1)
  ld a6, DEVICE_COUNTER(s1)
  PARITY t3, a2, CHAIN_A
  PARITY t5, a3, CHAIN_B
  PARITY t6, a4, CHAIN_B
  STEER t3
  STEER t5
  STEER t6
#else
  ld a2, DEVICE_COUNTER(s1)
  ld a3, DEVICE_COUNTER(s1)
  ld a4, DEVICE_COUNTER(s1)
  ld a5, DEVICE_COUNTER(s1)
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
  li a1, MIE_ALL
  csrw mie, a1
  csrr s7, mscratch
  li s2, PASS_LIMIT
  li s3, 0
  li s4, 0x80300000
  li s5, 0x80300008
  li s6, 0x80300010
  li s8, 0x80300018

  # Mark the start, which starts the testbench's interrupts
  sd zero, DEVICE_MARK(s1)
  csrsi mstatus, MSTATUS_MIE

  # Run passes until every interrupt has come, enabling again after each
  .globl access_loop
access_loop:
  ACCESS_RUN
  ld t0, FRAME_IRQ_COUNT(s7)
  beq t0, s3, 1f
  mv s3, t0
  csrsi mstatus, MSTATUS_MIE
1:
  addi s2, s2, -1
  beqz s2, fail_passes
  li t1, IRQ_COUNT
  bne s3, t1, access_loop
  csrw mie, zero
  sd zero, DEVICE_MARK(s1)

  # Check that only the interrupts were trapped, their causes one byte each
  # from the low end, timer, software and external in the order of the lines
  ld t0, FRAME_COUNT(s7)
  EXPECT t0, IRQ_COUNT, 0x21
  addi a2, s7, FRAME_LOG
  li a3, IRQ_COUNT
  li a4, 0x03070b03070b0307
  li a5, 1
  slli a5, a5, 63
2:
  ld t1, 0(a2)
  andi t0, a4, 0xff
  or t0, t0, a5
  bne t0, t1, fail_cause
  srli a4, a4, 8
  addi a2, a2, 8
  addi a3, a3, -1
  bnez a3, 2b

  # Check that every counter load of every pass was performed once, from the
  # read count of one more load
  ld a2, DEVICE_COUNTER(s1)
  srli a2, a2, 32
  li a3, PASS_LIMIT
  sub a3, a3, s2
  li a4, LOADS
  mul a3, a3, a4
  addi a3, a3, 1
  bne a2, a3, fail_count

#ifdef REDUNDANT
  MODE_SWITCH MODE_SPLIT, 0x14
#endif
  li a0, 0
  ret

fail_passes:
  li a0, 0x20
  j TEST_FINISH

fail_cause:
  li a0, 0x22
  j TEST_FINISH

fail_count:
  li a0, 0x23
  j TEST_FINISH

#ifdef REDUNDANT
  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
#endif

