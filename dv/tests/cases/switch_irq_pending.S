# Interrupts pending through a mode switch

#include "bsm_mode.h"

#ifdef TO_SPLIT
#define SWITCH_TO MODE_SPLIT
#else
#define SWITCH_TO MODE_REDUNDANT
#endif

  .equ LOOP_COUNT, 400
  .equ MIE_ALL, 0x888
  .equ MIE_MTIE, 0x80
  .equ MSTATUS_MIE, 0x8
  .equ CAUSE_TIMER, 0x8000000000000007

# Store to a buffer of 32 doublewords
.macro STORE_LOOP buffer, count
  la a1, \buffer
  li a2, 0
  li a3, \count
.Lstore\@:
  addi a2, a2, 1
  andi t0, a2, 31
  slli t0, t0, 3
  add t0, t0, a1
  sd a2, 0(t0)
  addi a3, a3, -1
  bnez a3, .Lstore\@
.endm

# Store on hart 1 until a switch takes it over
.macro HART1_STORES
.Lhart1_forever\@:
  STORE_LOOP hart1_buffer, 1000
  j .Lhart1_forever\@
.endm

# Take hart 1's own timer, still high after the switch to split mode, once
# hart 1 enables it
.macro HART1_IRQ
  li t0, MIE_MTIE
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  csrr t1, mscratch
  li t2, 4000
.Lhart1_wait\@:
  ld t5, FRAME_IRQ_COUNT(t1)
  bnez t5, .Lhart1_taken\@
  addi t2, t2, -1
  bnez t2, .Lhart1_wait\@
  li a0, 0x30
  j finish1
.Lhart1_taken\@:
  csrw mie, zero
  EXPECT1 t5, 1, 0x31
  ld t5, FRAME_CAUSE(t1)
  EXPECT1 t5, CAUSE_TIMER, 0x32
  li a0, 0
  ret
.endm

  .option norelax
  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
#ifdef TO_SPLIT
  MODE_SWITCH MODE_REDUNDANT, 0x12
#endif
  li t0, MIE_ALL
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE

  # Request the switch and keep storing while it runs. The testbench raises
  # the lines in the cycle after the MODE write.
  MODE_REQUEST SWITCH_TO
  .globl store_loop
store_loop:
  STORE_LOOP store_buffer, LOOP_COUNT
  .globl store_loop_end
store_loop_end:
  APB_WAIT
  APB_EXPECT_ERROR 0, 0x20
  MODE_WAIT SWITCH_TO, 0x21

  # Wait for the interrupt
  csrr s7, mscratch
  li t0, 4000
1:
  ld t5, FRAME_IRQ_COUNT(s7)
  bnez t5, 2f
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 0x22
  j TEST_FINISH
2:
  csrw mie, zero

  # Check that it was the timer, taken once in the loop
  EXPECT t5, 1, 0x23
  ld t5, FRAME_CAUSE(s7)
  EXPECT t5, CAUSE_TIMER, 0x24
  ld a4, FRAME_EPC(s7)
  la a5, store_loop
  bltu a4, a5, fail_epc
  la a5, store_loop_end
  bgeu a4, a5, fail_epc
  li t0, 300
3:
  addi t0, t0, -1
  bnez t0, 3b
  ld t5, FRAME_IRQ_COUNT(s7)
  EXPECT t5, 1, 0x25

#ifndef TO_SPLIT
  MODE_SWITCH MODE_SPLIT, 0x14
#endif
  li a0, 0
  ret

fail_epc:
  li a0, 0x26
  j TEST_FINISH

#ifdef TO_SPLIT
  HART1_PROGRAM HART1_STORES, HART1_IRQ
#else
  HART1_PROGRAM HART1_STORES, HART1_EXIT
#endif

  .data
  .balign 64
store_buffer:
  .zero 256
