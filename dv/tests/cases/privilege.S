# U-mode wfi, menvcfg and counter enables

# With REDUNDANT defined, hart 0 runs the sequence as a redundant pair
#ifdef REDUNDANT
#include "bsm_mode.h"
#else
#include "bsm_test.h"
#endif

  .equ MIE_MTIE, 0x080
  .equ MSTATUS_MPP, 0x1800
  .equ MSTATUS_MPRV, 0x20000
  .equ MSTATUS_TW, 0x200000
  .equ INSTR_WFI, 0x10500073
  .equ CAUSE_ILLEGAL, 2
  .equ CAUSE_ECALL_U, 8
  .equ CAUSE_TIMER, 0x8000000000000007
  .equ WAKE_DELAY, 1000

/* Fail with the code unless the last trap had the cause, from either mode.
   s6 holds the trap frame, because mscratch is out of reach in U mode. */
.macro EXPECT_FRAME_CAUSE cause, code
  ld t5, FRAME_CAUSE(s6)
  EXPECT t5, \cause, \code
.endm

/* Return to the label in U mode with the given mstatus bits set */
.macro ENTER_USER label, set
  li t0, MSTATUS_MPP | MSTATUS_MPRV | MSTATUS_TW
  csrc mstatus, t0
  li t0, \set
  csrs mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

.macro PRIVILEGE_SEQUENCE
  li s1, DEVICE_BASE
  csrr s6, mscratch

  # MPRV and TW read back in M mode, and wfi there ignores TW
  li a1, MSTATUS_MPRV | MSTATUS_TW
  csrs mstatus, a1
  csrr a2, mstatus
  and a2, a2, a1
  EXPECT a2, MSTATUS_MPRV | MSTATUS_TW, 0x10
  li a1, IRQ_TIMER(HART) | (WAKE_DELAY << IRQ_DELAY_SHIFT)
  sd a1, DEVICE_IRQ(s1)
  li a1, MIE_MTIE
  csrw mie, a1
  ld s4, FRAME_COUNT(s6)
  wfi
  ld a2, FRAME_COUNT(s6)
  bne a2, s4, fail_count
  sd zero, DEVICE_IRQ(s1)
  csrw mie, zero

  # menvcfg keeps FIOM alone
  li a1, -1
  csrw menvcfg, a1
  csrr a2, menvcfg
  EXPECT a2, 1, 0x11
  csrci menvcfg, 1
  csrr a2, menvcfg
  EXPECT a2, 0, 0x12
  csrsi menvcfg, 1
  csrr a2, menvcfg
  EXPECT a2, 1, 0x13

  # Counters and events read 0 after a write, in M mode
  csrw mhpmcounter3, a1
  csrr a2, mhpmcounter3
  EXPECT a2, 0, 0x14
  csrw mhpmevent31, a1
  csrr a2, mhpmevent31
  EXPECT a2, 0, 0x15
  csrr a2, hpmcounter3
  EXPECT a2, 0, 0x16

  # mcounteren keeps CY and IR, so its HPM bits read 0
  csrw mcounteren, a1
  csrr a2, mcounteren
  EXPECT a2, 5, 0x17

  # In U mode cycle and instret are readable, the other counters and
  # menvcfg are illegal
  li a1, MIE_MTIE
  csrw mie, a1
  ld s3, FRAME_COUNT(s6)
  ENTER_USER 1f, MSTATUS_MPRV
1:
  csrr a2, instret
  csrr a2, cycle
  ld a2, FRAME_COUNT(s6)
  bne a2, s3, fail_count
  csrr a2, hpmcounter3
  EXPECT_FRAME_CAUSE CAUSE_ILLEGAL, 0x20
  csrr a2, hpmcounter31
  EXPECT_FRAME_CAUSE CAUSE_ILLEGAL, 0x21
  csrr a2, menvcfg
  EXPECT_FRAME_CAUSE CAUSE_ILLEGAL, 0x22
  csrw mhpmevent3, zero
  EXPECT_FRAME_CAUSE CAUSE_ILLEGAL, 0x23

  # A wfi with TW clear waits for the timer, taken after the wfi
  ld s4, FRAME_IRQ_COUNT(s6)
  li a2, IRQ_TIMER(HART) | (WAKE_DELAY << IRQ_DELAY_SHIFT)
  sd a2, DEVICE_IRQ(s1)
  wfi
2:
  EXPECT_FRAME_CAUSE CAUSE_TIMER, 0x24
  ld a2, FRAME_EPC(s6)
  la a3, 2b
  bne a2, a3, fail_wake
  ld a2, FRAME_IRQ_COUNT(s6)
  addi s4, s4, 1
  bne a2, s4, fail_count
  ecall

  # Back in M mode, mret to U mode has cleared MPRV and TW stays clear
  EXPECT_FRAME_CAUSE CAUSE_ECALL_U, 0x25
  csrr a2, mstatus
  li a1, MSTATUS_MPRV | MSTATUS_TW
  and a2, a2, a1
  EXPECT a2, 0, 0x26

  # A wfi with TW set is illegal in U mode
  csrw mie, zero
  ENTER_USER 3f, MSTATUS_TW
3:
  wfi
  EXPECT_FRAME_CAUSE CAUSE_ILLEGAL, 0x27
  ld a2, FRAME_TVAL(s6)
  EXPECT a2, INSTR_WFI, 0x28
  ecall
  EXPECT_FRAME_CAUSE CAUSE_ECALL_U, 0x29
  csrr a2, mstatus
  li a1, MSTATUS_TW
  and a2, a2, a1
  EXPECT a2, MSTATUS_TW, 0x2a

  # Eight traps in all since the first drop to U mode
  ld a2, FRAME_COUNT(s6)
  addi s3, s3, 8
  bne a2, s3, fail_count

  # Leave the hart as it started
  csrc mstatus, a1
  csrw menvcfg, zero
  csrw mcounteren, zero
.endm

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
#ifdef REDUNDANT
  SET_T1_VECTOR 0x30
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x32
  PRIVILEGE_SEQUENCE
  MODE_SWITCH MODE_SPLIT, 0x34
#else
  PRIVILEGE_SEQUENCE
#endif
  li a0, 0
  ret

fail_count:
  li a0, 0x40
  j finish0

fail_wake:
  li a0, 0x41
  j finish0

#ifdef REDUNDANT
  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
#endif
