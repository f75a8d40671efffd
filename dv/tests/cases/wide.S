# Three-wide retirement on a straight run

#include "bsm_test.h"

  .equ GROUPS, 400

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  mv s11, ra
  li a0, 0
  li a1, 0
  li s5, 1234
  li s6, 5678
  la s7, wide_data
  li a4, 0x600dcafe
  sd a4, 0(s7)

  # Two ALU chains, a multiply and a load per group, one for each port
  call mark
  .rept GROUPS
  addi a0, a0, 1
  addi a1, a1, 2
  mul a2, s5, s6
  ld a3, 0(s7)
  .endr
  call mark

  # Check the results
  mv ra, s11
  EXPECT a0, 400, 1
  EXPECT a1, 800, 2
  EXPECT a2, 7006652, 3
  EXPECT a3, 0x600dcafe, 4
  li a0, 0
  ret

mark:
  li t0, DEVICE_BASE
  sd zero, DEVICE_MARK(t0)
  ret

  .section .data, "aw"
  .balign 8
wide_data:
  .zero 8
