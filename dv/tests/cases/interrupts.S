# Interrupts and WFI

#include "bsm_test.h"

  .equ MIE_MSIE, 0x008
  .equ MIE_MTIE, 0x080
  .equ MIE_MEIE, 0x800
  .equ MSTATUS_MIE, 0x8
  .equ SPIN_LIMIT, 4000
  .equ LONG_DELAY, 20000

# Raise the levels after a delay, enable, then spin until the handler ran
.macro TAKE_ONE levels, enable, cause, code
  li a1, (\levels) | (40 << IRQ_DELAY_SHIFT)
  sd a1, DEVICE_IRQ(s1)
  li a1, \enable
  csrw mie, a1
  csrr s6, mscratch
  ld s3, FRAME_IRQ_COUNT(s6)
  csrsi mstatus, MSTATUS_MIE
  li s4, SPIN_LIMIT
.Lspin\@:
  ld a2, FRAME_IRQ_COUNT(s6)
  bne a2, s3, .Ltaken\@
  addi s4, s4, -1
  bnez s4, .Lspin\@
  li a0, \code
  j TEST_FINISH
.Ltaken\@:
  csrci mstatus, MSTATUS_MIE
  EXPECT_CAUSE (0x8000000000000000 | \cause), (\code + 1)
.endm

  .option norelax
  .section TEST_TEXT, "ax"
  .globl TEST_MAIN
TEST_MAIN:
  li s1, DEVICE_BASE

  # Each kind on its own
  TAKE_ONE IRQ_TIMER(HART), MIE_MTIE, 7, 10
  TAKE_ONE IRQ_SOFTWARE(HART), MIE_MSIE, 3, 20
  TAKE_ONE IRQ_EXTERNAL(HART), MIE_MEIE, 11, 30

  # All three at once, external first
  TAKE_ONE IRQ_TIMER(HART) | IRQ_SOFTWARE(HART) | IRQ_EXTERNAL(HART), MIE_MTIE | MIE_MSIE | MIE_MEIE, 11, 40

  # Software and timer, software first
  TAKE_ONE IRQ_TIMER(HART) | IRQ_SOFTWARE(HART), MIE_MTIE | MIE_MSIE, 3, 50

  # A disabled kind is not taken, then wakes no wfi either
  li a1, IRQ_SOFTWARE(HART) | (10 << IRQ_DELAY_SHIFT)
  sd a1, DEVICE_IRQ(s1)
  li a1, MIE_MTIE
  csrw mie, a1
  csrr s6, mscratch
  ld s3, FRAME_IRQ_COUNT(s6)
  csrsi mstatus, MSTATUS_MIE
  li s4, 200
1:
  addi s4, s4, -1
  bnez s4, 1b
  csrci mstatus, MSTATUS_MIE
  ld a2, FRAME_IRQ_COUNT(s6)
  bne a2, s3, fail_disabled
  sd zero, DEVICE_IRQ(s1)

  # WFI with interrupts off globally wakes on a pending enabled interrupt
  # that arrives later than the retirement watchdog limit, and takes no trap
  li a1, IRQ_TIMER(HART) | (LONG_DELAY << IRQ_DELAY_SHIFT)
  sd a1, DEVICE_IRQ(s1)
  li a1, MIE_MTIE
  csrw mie, a1
  ld s3, FRAME_IRQ_COUNT(s6)
  wfi
  ld a2, DEVICE_IRQ(s1)
  EXPECT a2, IRQ_TIMER(HART), 60
  ld a2, FRAME_IRQ_COUNT(s6)
  bne a2, s3, fail_disabled
  sd zero, DEVICE_IRQ(s1)

  # WFI with interrupts on takes the trap after the wait
  li a1, IRQ_EXTERNAL(HART) | (3000 << IRQ_DELAY_SHIFT)
  sd a1, DEVICE_IRQ(s1)
  li a1, MIE_MEIE
  csrw mie, a1
  csrsi mstatus, MSTATUS_MIE
  wfi
  csrci mstatus, MSTATUS_MIE
  EXPECT_CAUSE 0x800000000000000b, 61
  ld a2, FRAME_IRQ_COUNT(s6)
  addi s3, s3, 1
  bne a2, s3, fail_disabled

  csrw mie, zero
  li a0, 0
  ret

fail_disabled:
  li a0, 70
  j TEST_FINISH
