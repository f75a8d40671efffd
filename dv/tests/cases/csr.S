# CSR instructions

#include "bsm_test.h"

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  csrr s0, mscratch

  # Read-write, set and clear, register and immediate forms
  li a1, 0x00ff00ff00ff00ff
  csrrw a2, mscratch, a1
  bne a2, s0, fail_swap
  li a1, 0x0f00
  csrrs a2, mscratch, a1
  EXPECT a2, 0x00ff00ff00ff00ff, 1
  li a1, 0xff
  csrrc a2, mscratch, a1
  EXPECT a2, 0x00ff00ff00ff0fff, 2
  csrrwi a2, mscratch, 21
  EXPECT a2, 0x00ff00ff00ff0f00, 3
  csrrsi a2, mscratch, 10
  EXPECT a2, 21, 4
  csrrci a2, mscratch, 3
  EXPECT a2, 31, 5
  csrr a2, mscratch
  EXPECT a2, 28, 6

  # Set and clear with x0 and zimm 0 do not write
  csrrs a2, mscratch, zero
  csrrc a2, mscratch, zero
  csrrsi a2, mscratch, 0
  EXPECT a2, 28, 7
  csrw mscratch, s0

  # Exception registers
  li a1, 0x80001234
  csrw mepc, a1
  csrr a2, mepc
  EXPECT a2, 0x80001234, 8
  li a1, 0x1234567
  csrw mtval, a1
  csrr a2, mtval
  EXPECT a2, 0x1234567, 9
  csrr s5, mtvec
  la a1, other_vector
  csrw mtvec, a1
  csrr a2, mtvec
  bne a1, a2, fail_swap
  csrw mtvec, s5

  # Identity registers
  csrr a2, mhartid
  EXPECT a2, 0, 10
  csrr a2, misa
  srli a2, a2, 62
  EXPECT a2, 2, 11
  csrr a2, misa
  li a1, (1 << 0) | (1 << 8) | (1 << 12)
  and a2, a2, a1
  EXPECT a2, (1 << 0) | (1 << 8) | (1 << 12), 12

  # mstatus MIE, MPIE and MPP bits
  li a1, 0x8
  csrrs a2, mstatus, a1
  csrrc a2, mstatus, a1
  andi a2, a2, 0x8
  EXPECT a2, 0x8, 13

  # MPRV and TW are writable, SUM, MXR, TVM and TSR read 0
  li a1, 0x7e0000
  csrs mstatus, a1
  csrr a2, mstatus
  and a2, a2, a1
  EXPECT a2, 0x220000, 18
  csrc mstatus, a1
  csrr a2, mstatus
  and a2, a2, a1
  EXPECT a2, 0, 19

  # menvcfg bits other than FIOM read 0
  li a1, -2
  csrw menvcfg, a1
  csrr a2, menvcfg
  EXPECT a2, 0, 20

  # Counters and events read 0 and ignore writes, hpmcounters read 0 in M mode
  li a1, -1
  csrw mhpmcounter3, a1
  csrr a2, mhpmcounter3
  EXPECT a2, 0, 21
  csrw mhpmcounter31, a1
  csrr a2, mhpmcounter31
  EXPECT a2, 0, 22
  csrw mhpmevent3, a1
  csrr a2, mhpmevent3
  EXPECT a2, 0, 23
  csrrw a2, mhpmevent31, a1
  EXPECT a2, 0, 24
  csrr a2, mhpmevent31
  EXPECT a2, 0, 25
  csrr a2, hpmcounter3
  EXPECT a2, 0, 26
  csrr a2, hpmcounter31
  EXPECT a2, 0, 27

  # minstret counts the instructions between two reads
  csrr a1, minstret
  addi a2, zero, 1
  addi a2, a2, 1
  addi a2, a2, 1
  csrr a3, minstret
  sub a3, a3, a1
  EXPECT a3, 4, 14

  # mcycle advances
  csrr a1, mcycle
  csrr a3, mcycle
  bgeu a1, a3, fail_swap

  # Read-only and missing registers are illegal to write
  csrr a1, mvendorid
  csrw mvendorid, a1
  EXPECT_CAUSE 2, 15
  csrw 0x7c0, a1
  EXPECT_CAUSE 2, 16
  EXPECT_TRAPS 2, 17

  li a0, 0
  ret

fail_swap:
  li a0, 90
  j finish0

  .balign 4
other_vector:
  j other_vector
