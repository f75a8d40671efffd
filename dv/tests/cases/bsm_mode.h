/* Mode switches from test programs, through the device mailbox */

#ifndef BSM_MODE_H
#define BSM_MODE_H

#include "bsm_test.h"

#define DEVICE_APB_COMMAND 0x028
#define DEVICE_APB_DATA 0x030
#define DEVICE_APB_RESULT 0x038
#define APB_WRITE_BIT 0x1000
#define APB_RESULT_ERROR_SHIFT 32
#define APB_RESULT_PENDING_SHIFT 33

/* Core registers and values */
#define APB_MODE 0x004
#define APB_STATUS 0x008
#define APB_CNT_REPLAY 0x028
#define APB_WATCHDOG 0x02C
#define APB_T1_VECTOR_LO 0x040
#define APB_T1_VECTOR_HI 0x044
#define MODE_PARKED 0x0
#define MODE_SPLIT 0x2
#define MODE_REDUNDANT 0x3
#define STATUS_REDUNDANT 0x1
#define STATUS_T1_RUN 0x2
#define STATUS_SWITCHING 0x4
#define HART1_START 0x80400000

#ifdef __ASSEMBLER__

/* Wait for the mailbox. t3 holds the result: read data in bits 31:0 and
   pslverr in bit 32. Uses t4 and t5. */
.macro APB_WAIT
  li t4, DEVICE_BASE
.Lapb_wait\@:
  ld t3, DEVICE_APB_RESULT(t4)
  srli t5, t3, APB_RESULT_PENDING_SHIFT
  andi t5, t5, 1
  bnez t5, .Lapb_wait\@
.endm

/* APB write of a register's low word, result in t3 */
.macro APB_WRITE addr, value
  li t4, DEVICE_BASE
  sd \value, DEVICE_APB_DATA(t4)
  li t5, (\addr) | APB_WRITE_BIT
  sd t5, DEVICE_APB_COMMAND(t4)
  APB_WAIT
.endm

/* APB read, data zero-extended in t3, fail with the code on pslverr */
.macro APB_READ addr, code
  li t4, DEVICE_BASE
  li t5, (\addr)
  sd t5, DEVICE_APB_COMMAND(t4)
  APB_WAIT
  srli t5, t3, APB_RESULT_ERROR_SHIFT
  andi t5, t5, 1
  beqz t5, .Lapb_read\@
  li a0, \code
  j TEST_FINISH
.Lapb_read\@:
  slli t3, t3, 32
  srli t3, t3, 32
.endm

/* Fail with the code unless the last mailbox transfer had this pslverr */
.macro APB_EXPECT_ERROR error, code
  srli t5, t3, APB_RESULT_ERROR_SHIFT
  andi t5, t5, 1
  EXPECT t5, \error, \code
.endm

/* Send a MODE write and go on at once, without waiting for the transfer */
.macro MODE_REQUEST value
  li t4, DEVICE_BASE
  li t5, \value
  sd t5, DEVICE_APB_DATA(t4)
  li t5, APB_MODE | APB_WRITE_BIT
  sd t5, DEVICE_APB_COMMAND(t4)
.endm

/* Wait until STATUS shows the configuration and no switch in progress.
   Only bit 0 is compared for redundant mode. */
.macro MODE_WAIT value, code
.Lmode_wait\@:
  APB_READ APB_STATUS, \code
  andi t5, t3, STATUS_SWITCHING
  bnez t5, .Lmode_wait\@
.if (\value) & STATUS_REDUNDANT
  andi t5, t3, STATUS_REDUNDANT
  li t6, STATUS_REDUNDANT
.else
  andi t5, t3, (STATUS_REDUNDANT | STATUS_T1_RUN)
  li t6, \value
.endif
  bne t5, t6, .Lmode_wait\@
.endm

/* Switch and wait for the new configuration, fail with the code if the
   write is refused */
.macro MODE_SWITCH value, code
  li t6, \value
  APB_WRITE APB_MODE, t6
  APB_EXPECT_ERROR 0, \code
  MODE_WAIT \value, (\code + 1)
.endm

/* Give hart 1 time to reach its main before the first switch, so that it
   has marked its first start. Its flag is not polled, because the reference
   model does not order the two harts' accesses to shared memory. */
.macro WAIT_FOR_HART1
  li t0, 300
.Lwait_hart1\@:
  addi t0, t0, -1
  bnez t0, .Lwait_hart1\@
.endm

/* Point T1_VECTOR at the start-up code of hart 1 */
.macro SET_T1_VECTOR code
  li t6, HART1_START
  APB_WRITE APB_T1_VECTOR_LO, t6
  APB_EXPECT_ERROR 0, \code
  APB_WRITE APB_T1_VECTOR_HI, zero
  APB_EXPECT_ERROR 0, \code
.endm

/* Loop of ALU, multiply, divide, load, store and branch work on a buffer
   of 64 doublewords. Each stored value is loaded back and compared. */
.macro PAIR_WORK buffer, iterations, code
  la a1, \buffer
  li a2, \iterations
  li a3, 0x12345677
  li a4, 0
.Lwork\@:
  mul a5, a3, a2
  addi a5, a5, 7
  add a4, a4, a5
  andi t0, a2, 7
  bnez t0, .Lwork_store\@
  divu a6, a5, a2
  remu a7, a5, a2
  add a4, a4, a6
  xor a4, a4, a7
.Lwork_store\@:
  andi t0, a2, 63
  slli t0, t0, 3
  add t0, t0, a1
  sd a4, 0(t0)
  ld t1, 0(t0)
  beq t1, a4, .Lwork_ok\@
  li a0, \code
  j TEST_FINISH
.Lwork_ok\@:
  andi t1, a2, 3
  bnez t1, .Lwork_next\@
  srli a3, a3, 1
  addi a3, a3, 0x55
.Lwork_next\@:
  addi a2, a2, -1
  bnez a2, .Lwork\@
.endm

/* Stores and loads to lines of a buffer, forever */
.macro TRAFFIC buffer
  la a1, \buffer
  li a2, 0
.Ltraffic\@:
  andi t0, a2, 31
  slli t0, t0, 6
  add t0, t0, a1
  sd a2, 0(t0)
  ld t1, 32(t0)
  add a2, a2, t1
  addi a2, a2, 1
  j .Ltraffic\@
.endm

/* Hart 1: the first start marks itself and runs the given wait, a start
   after a switch back to split mode runs the given code */
.macro HART1_PROGRAM first, second
  .section .hart1.text, "ax"
  .globl main1
main1:
  la t0, hart1_started
  ld t1, 0(t0)
  bnez t1, .Lhart1_again
  li t1, 1
  sd t1, 0(t0)
  \first
.Lhart1_again:
  \second

  .section .hart1.data, "aw"
  .balign 64
hart1_started:
  .dword 0
  .balign 64
hart1_buffer:
  .zero 2048
.endm

.macro HART1_TRAFFIC
  TRAFFIC hart1_buffer
.endm

.macro HART1_SLEEP
.Lhart1_sleep\@:
  wfi
  j .Lhart1_sleep\@
.endm

.macro HART1_EXIT
  li a0, 0
  ret
.endm

#endif

#endif
