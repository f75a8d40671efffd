# An interrupt in redundant mode, taken by both copies at one instruction

#include "bsm_mode.h"

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12

  # Raise the timer level during the work loop
  li t0, 0x80
  csrs mie, t0
  li t0, 0x8
  csrs mstatus, t0
  li t4, DEVICE_BASE
  li t5, IRQ_TIMER(0) | (200 << IRQ_DELAY_SHIFT)
  sd t5, DEVICE_IRQ(t4)
  PAIR_WORK work_buffer, 60, 0x20

  # Wait for it and check that it was taken once
  li t0, 4000
1:
  csrr t5, mscratch
  ld t5, FRAME_IRQ_COUNT(t5)
  bnez t5, 2f
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 0x21
  j TEST_FINISH
2:
  csrr t5, mscratch
  ld t5, FRAME_IRQ_COUNT(t5)
  EXPECT t5, 1, 0x22

  # The pair sleeps in wfi for many watchdog periods, then wakes once
  li t6, 256
  APB_WRITE APB_WATCHDOG, t6
  APB_EXPECT_ERROR 0, 0x23
  li t0, 0x8
  csrs mstatus, t0
  li t4, DEVICE_BASE
  li t5, IRQ_TIMER(0) | (3000 << IRQ_DELAY_SHIFT)
  sd t5, DEVICE_IRQ(t4)
  wfi
  li t0, 100
3:
  addi t0, t0, -1
  bnez t0, 3b
  csrr t5, mscratch
  ld t5, FRAME_IRQ_COUNT(t5)
  EXPECT t5, 2, 0x24
  csrw mie, zero

  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
work_buffer:
  .zero 512
