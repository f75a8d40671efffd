# Every exception cause

#include "bsm_test.h"

  .equ ERROR_REGION, 0x20000000
  .equ MSTATUS_MPRV, 0x20000
  .equ MSTATUS_TW, 0x200000

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  mv s11, ra
  la s2, exception_data

  # Instruction address misaligned, raised by the jump
  la a1, 1f
  jalr zero, 2(a1)
1:
  EXPECT_CAUSE 0, 1
  csrr t5, mscratch
  ld a2, FRAME_TVAL(t5)
  addi a1, a1, 2
  bne a1, a2, fail_tval

  # Instruction access fault, the handler returns to ra
  li a1, ERROR_REGION
  jalr ra, 0(a1)
  EXPECT_CAUSE 1, 2

  # Illegal instructions
  .word 0x00000000
  EXPECT_CAUSE 2, 3
  csrw mhartid, zero
  EXPECT_CAUSE 2, 4
  csrr a1, 0x7c0
  EXPECT_CAUSE 2, 5

  # Breakpoint
  ebreak
  EXPECT_CAUSE 3, 6

  # Load address misaligned and load access fault
  ld a1, 4(s2)
  EXPECT_CAUSE 4, 7
  lw a1, 2(s2)
  EXPECT_CAUSE 4, 8
  li a1, ERROR_REGION
  ld a2, 8(a1)
  EXPECT_CAUSE 5, 9

  # Store address misaligned and store access fault, from an atomic
  sh a1, 1(s2)
  EXPECT_CAUSE 6, 10
  addi a3, s2, 2
  amoadd.w a2, a1, (a3)
  EXPECT_CAUSE 6, 11
  li a1, ERROR_REGION
  amoswap.d a2, a1, (a1)
  EXPECT_CAUSE 7, 12

  # Environment calls from M mode and from U mode
  ecall
  EXPECT_CAUSE 11, 13
  li a1, 0x1800
  csrc mstatus, a1
  la a1, 2f
  csrw mepc, a1
  mret
2:
  ecall
  EXPECT_CAUSE 8, 14

  # Privileged instructions and M-mode CSRs in U mode are illegal. wfi is
  # illegal there only with TW set, and the mret into U mode clears MPRV.
  li a1, 0x1800
  csrc mstatus, a1
  li a1, MSTATUS_MPRV | MSTATUS_TW
  csrs mstatus, a1
  la a1, 3f
  csrw mepc, a1
  csrr s3, mscratch
  mret
3:
  wfi
  ld a2, FRAME_TVAL(s3)
  EXPECT a2, 0x10500073, 20
  csrr a2, mscratch
  mret
  csrr a2, menvcfg
  csrr a2, mhpmcounter3
  csrw mhpmevent31, zero
  csrr a2, hpmcounter3
  csrr a2, hpmcounter31
  ecall
  csrr t5, mscratch
  ld a2, FRAME_COUNT(t5)
  EXPECT a2, 23, 15

  # Check the last nine causes in the log
  ld a1, (FRAME_LOG + 8 * 14)(t5)
  EXPECT a1, 2, 16
  ld a1, (FRAME_LOG + 8 * 15)(t5)
  EXPECT a1, 2, 17
  ld a1, (FRAME_LOG + 8 * 0)(t5)
  EXPECT a1, 2, 18
  ld a1, (FRAME_LOG + 8 * 1)(t5)
  EXPECT a1, 2, 21
  ld a1, (FRAME_LOG + 8 * 2)(t5)
  EXPECT a1, 2, 22
  ld a1, (FRAME_LOG + 8 * 3)(t5)
  EXPECT a1, 2, 23
  ld a1, (FRAME_LOG + 8 * 4)(t5)
  EXPECT a1, 2, 24
  ld a1, (FRAME_LOG + 8 * 5)(t5)
  EXPECT a1, 2, 25
  ld a1, (FRAME_LOG + 8 * 6)(t5)
  EXPECT a1, 8, 19

  # MPRV reads 0 after the mret into U mode, TW keeps its value
  csrr a2, mstatus
  li a1, MSTATUS_MPRV | MSTATUS_TW
  and a2, a2, a1
  EXPECT a2, MSTATUS_TW, 26
  csrc mstatus, a1

  mv ra, s11
  li a0, 0
  ret

fail_tval:
  li a0, 90
  j finish0

  .section .data, "aw"
  .balign 8
exception_data:
  .zero 16
