# Test program startup and trap handler

#include "bsm_test.h"

  .option norelax
  .globl trap_entry0
  .globl trap_entry1

# Start one hart: trap vector, frame, registers, stack, then its main
.macro HART_START hart
  la t0, trap_entry\hart
  csrw mtvec, t0
  la t0, trap_frame\hart
  csrw mscratch, t0
  li t0, 0x1800
  csrs mstatus, t0
  li x1, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la sp, stack_top\hart
  call main\hart

# Write the exit register: 1 when main returned 0, the code doubled otherwise
  .globl finish\hart
finish\hart:
  li t0, DEVICE_BASE
  li t1, 1
  beqz a0, 1f
  slli t1, a0, 1
1:
  sd t1, (8 * \hart)(t0)

# Park in a wait loop, mie is zero unless the test set it
2:
  wfi
  j 2b

# Skip the instruction that raised an exception. A fetch access fault returns
# to ra instead, because mepc holds the unreachable target. An interrupt
# clears the hart's levels in the device and leaves interrupts disabled after
# mret, because the level stays visible through the core's synchronizers for
# a few cycles. An ecall from U mode returns in M mode.
trap_entry\hart:
  csrrw sp, mscratch, sp
  sd t0, (FRAME_SAVE + 0)(sp)
  sd t1, (FRAME_SAVE + 8)(sp)
  sd t2, (FRAME_SAVE + 16)(sp)
  csrr t0, mcause
  ld t1, FRAME_COUNT(sp)
  addi t2, t1, 1
  sd t2, FRAME_COUNT(sp)
  andi t1, t1, (FRAME_LOG_ENTRIES - 1)
  slli t1, t1, 3
  add t1, t1, sp
  sd t0, FRAME_LOG(t1)
  sd t0, FRAME_CAUSE(sp)
  csrr t2, mtval
  sd t2, FRAME_TVAL(sp)
  csrr t2, mepc
  sd t2, FRAME_EPC(sp)
  bltz t0, 4f

  # Exception
  addi t2, t2, 4
  li t1, 1
  bne t0, t1, 3f
  mv t2, ra
3:
  csrw mepc, t2
  li t1, 8
  bne t0, t1, 5f
  li t1, 0x1800
  csrs mstatus, t1
  j 5f

  # Interrupt
4:
  ld t1, FRAME_IRQ_COUNT(sp)
  addi t1, t1, 1
  sd t1, FRAME_IRQ_COUNT(sp)
  li t0, DEVICE_BASE
  ld t1, DEVICE_IRQ(t0)
  andi t1, t1, ~(7 << (3 * \hart))
  sd t1, DEVICE_IRQ(t0)
  li t1, 0x80
  csrc mstatus, t1

5:
  ld t0, (FRAME_SAVE + 0)(sp)
  ld t1, (FRAME_SAVE + 8)(sp)
  ld t2, (FRAME_SAVE + 16)(sp)
  csrrw sp, mscratch, sp
  mret
.endm

  .section .text.init, "ax"
  .globl _start
_start:
  HART_START 0

  .section .hart1.text.init, "ax"
  .globl _start1
_start1:
  HART_START 1

# A hart without a program of its own exits at once and parks
  .section .text, "ax"
  .weak main0
main0:
  li a0, 0
  ret

  .section .hart1.text, "ax"
  .weak main1
main1:
  li a0, 0
  ret

  .section .data, "aw"
  .balign 64
  .globl trap_frame0
trap_frame0:
  .zero FRAME_SIZE

  .section .hart1.data, "aw"
  .balign 64
  .globl trap_frame1
trap_frame1:
  .zero FRAME_SIZE
