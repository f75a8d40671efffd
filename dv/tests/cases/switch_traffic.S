# Every switch with stores queued and misses outstanding

#include "bsm_mode.h"

# Request the switch between two bursts of stores and loads to distinct lines
.macro SWITCH_UNDER_TRAFFIC value, code
  la a1, traffic_buffer
  li a2, 0
.Lbefore\@:
  slli t0, a2, 6
  add t0, t0, a1
  sd a2, 0(t0)
  ld t1, 2040(t0)
  addi a2, a2, 1
  li t2, 16
  bne a2, t2, .Lbefore\@
  MODE_REQUEST \value
.Lafter\@:
  slli t0, a2, 6
  add t0, t0, a1
  sd a2, 0(t0)
  ld t1, 2040(t0)
  addi a2, a2, 1
  li t2, 32
  bne a2, t2, .Lafter\@
  APB_WAIT
  APB_EXPECT_ERROR 0, \code
  MODE_WAIT \value, (\code + 1)

  # Every store of both bursts landed once
  la a1, traffic_buffer
  li a2, 0
.Lcheck\@:
  slli t0, a2, 6
  add t0, t0, a1
  ld t1, 0(t0)
  beq t1, a2, .Lchecked\@
  li a0, (\code + 2)
  j TEST_FINISH
.Lchecked\@:
  addi a2, a2, 1
  li t2, 32
  bne a2, t2, .Lcheck\@
.endm

  .text
  .globl main0
main0:
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  SWITCH_UNDER_TRAFFIC MODE_REDUNDANT, 0x20
  PAIR_WORK work_buffer, 40, 0x30
  SWITCH_UNDER_TRAFFIC MODE_SPLIT, 0x24
  SWITCH_UNDER_TRAFFIC MODE_PARKED, 0x28
  SWITCH_UNDER_TRAFFIC MODE_SPLIT, 0x2c
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT

  .data
  .balign 64
work_buffer:
  .zero 512
  .balign 64
traffic_buffer:
  .zero 4096
