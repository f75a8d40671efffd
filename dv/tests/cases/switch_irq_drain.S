# An interrupt that rises while a switch drains is taken once afterwards

#include "bsm_mode.h"

# Queue stores to distinct lines, which miss and keep the drain waiting,
# raise the timer level of hart 0 after a delay, request the switch, and
# expect the interrupt count to reach the value and stay there
.macro SWITCH_WITH_IRQ value, count, code
  la a1, store_buffer
  li a2, 0
.Lstores\@:
  slli t0, a2, 6
  add t0, t0, a1
  sd a2, 0(t0)
  addi a2, a2, 1
  li t2, 8
  bne a2, t2, .Lstores\@
  li t0, 0x8
  csrs mstatus, t0
  li t4, DEVICE_BASE
  li t5, IRQ_TIMER(0) | (8 << IRQ_DELAY_SHIFT)
  sd t5, DEVICE_IRQ(t4)
  MODE_REQUEST \value
  APB_WAIT
  APB_EXPECT_ERROR 0, \code
  MODE_WAIT \value, (\code + 1)
  li t0, 4000
.Lirq_wait\@:
  csrr t5, mscratch
  ld t5, FRAME_IRQ_COUNT(t5)
  li t6, \count
  beq t5, t6, .Lirq_seen\@
  addi t0, t0, -1
  bnez t0, .Lirq_wait\@
  li a0, (\code + 2)
  j TEST_FINISH
.Lirq_seen\@:
  li t0, 300
.Lirq_settle\@:
  addi t0, t0, -1
  bnez t0, .Lirq_settle\@
  csrr t5, mscratch
  ld t5, FRAME_IRQ_COUNT(t5)
  EXPECT t5, \count, (\code + 3)
.endm

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  li t0, 0x80
  csrs mie, t0
  SWITCH_WITH_IRQ MODE_REDUNDANT, 1, 0x20
  SWITCH_WITH_IRQ MODE_SPLIT, 2, 0x24
  csrw mie, zero
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
store_buffer:
  .zero 512
