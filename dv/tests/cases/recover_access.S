# Recoveries at performed accesses

# The testbench raises a recovery in the cycle in which the data port accepts
# each AMO and each load of the device's error register (+RECOVER_AT). Hart
# 0 adds to a counter with AMOs that miss, and loads the error register,
# which answers late with an error. Every AMO must be performed once and
# every error load must trap at itself. Hart 1 runs a loop meanwhile, so
# that both harts restart after each recovery. With REDUNDANT defined, hart
# 0 runs the accesses as a redundant pair.

#ifdef REDUNDANT
#include "bsm_mode.h"
#else
#include "bsm_test.h"
#endif

  .equ ROUNDS, 4
  .equ DEVICE_ERROR, 0x060
  .equ CAUSE_LOAD_ACCESS, 5

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
#ifdef REDUNDANT
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12
#endif
  la s0, access_counter
  li s1, ROUNDS
  li s2, 0
  li s3, DEVICE_BASE + DEVICE_ERROR
  csrr s4, mscratch
  ld s5, FRAME_COUNT(s4)
1:
  # AMO, whose old value shows how often it was performed
  li a1, 3
  amoadd.d a2, a1, (s0)
  bne a2, s2, 8f
  addi s2, s2, 3
  ld a3, 0(s0)
  bne a3, s2, 8f

  # Load of the error register, which traps at itself and writes nothing
  li a4, 0x55
  ld a4, 0(s3)
  li t0, 0x55
  bne a4, t0, 9f
  addi s5, s5, 1
  ld t1, FRAME_COUNT(s4)
  bne t1, s5, 9f
  ld t1, FRAME_CAUSE(s4)
  li t0, CAUSE_LOAD_ACCESS
  bne t1, t0, 9f
  ld t1, FRAME_TVAL(s4)
  bne t1, s3, 9f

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
  li a2, 3000
  li a3, 0
1:
  andi t0, a2, 31
  slli t0, t0, 3
  add t0, t0, a1
  sd a2, 0(t0)
  ld t1, 0(t0)
  add a3, a3, t1
  addi a2, a2, -1
  bnez a2, 1b
  li t0, 3000 * 3001 / 2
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
  .globl access_counter
access_counter:
  .dword 0
