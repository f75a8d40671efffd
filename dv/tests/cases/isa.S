# Every instruction class with known answers

#include "bsm_test.h"

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  # Integer register and immediate operations
  li s0, 0x0123456789abcdef
  li s1, -5
  add a1, s0, s1
  EXPECT a1, 0x0123456789abcdea, 1
  sub a1, s1, s0
  EXPECT a1, 0xfedcba987654320c, 2
  sll a1, s0, s1
  EXPECT a1, 0x7800000000000000, 3
  srl a1, s0, s1
  EXPECT a1, 0, 4
  sra a1, s1, s1
  EXPECT a1, -1, 5
  slt a1, s1, s0
  EXPECT a1, 1, 6
  sltu a1, s1, s0
  EXPECT a1, 0, 7
  xor a1, s0, s1
  EXPECT a1, 0xfedcba9876543214, 8
  or a1, s0, s1
  EXPECT a1, -1, 9
  and a1, s0, s1
  EXPECT a1, 0x0123456789abcdeb, 10
  addi a1, s0, -2048
  EXPECT a1, 0x0123456789abc5ef, 11
  slti a1, s1, -4
  EXPECT a1, 1, 12
  sltiu a1, s1, -4
  EXPECT a1, 1, 13
  xori a1, s0, -1
  EXPECT a1, 0xfedcba9876543210, 14
  ori a1, zero, 0x7ff
  EXPECT a1, 0x7ff, 15
  andi a1, s0, 0xf0
  EXPECT a1, 0xe0, 16
  slli a1, s0, 63
  EXPECT a1, 0x8000000000000000, 17
  srli a1, s1, 60
  EXPECT a1, 0xf, 18
  srai a1, s0, 4
  EXPECT a1, 0x00123456789abcde, 19
  lui a1, 0x80000
  EXPECT a1, 0xffffffff80000000, 20
1:
  auipc a1, 0
  la a2, 1b
  bne a1, a2, fail_auipc

  # Word operations
  addw a1, s0, s0
  EXPECT a1, 0x13579bde, 21
  subw a1, zero, s0
  EXPECT a1, 0x0000000076543211, 22
  sllw a1, s0, s1
  EXPECT a1, 0x78000000, 23
  srlw a1, s0, s1
  EXPECT a1, 0x11, 24
  sraw a1, s1, s1
  EXPECT a1, -1, 25
  addiw a1, s0, 1
  EXPECT a1, 0xffffffff89abcdf0, 26
  slliw a1, s0, 4
  EXPECT a1, 0xffffffff9abcdef0, 27
  srliw a1, s0, 28
  EXPECT a1, 0x8, 28
  sraiw a1, s0, 28
  EXPECT a1, -8, 29

  # Branches, taken and not taken
  li a1, 0
  beq s0, s0, 2f
  li a1, 1
2:
  bne s0, s0, fail_branch
  blt s1, zero, 3f
  li a1, 1
3:
  bge s1, zero, fail_branch
  bltu zero, s1, 4f
  li a1, 1
4:
  bgeu zero, s1, fail_branch
  EXPECT a1, 0, 30

  # Jumps and links
  jal a2, 5f
6:
  j fail_branch
5:
  la a3, 6b
  bne a2, a3, fail_branch
  la a3, 7f
  jalr a2, 0(a3)
8:
  j fail_branch
7:
  la a3, 8b
  bne a2, a3, fail_branch

  # Loads and stores of every size
  la s2, isa_data
  li a1, 0x8899aabbccddeeff
  sd a1, 0(s2)
  lb a2, 0(s2)
  EXPECT a2, -1, 31
  lbu a2, 1(s2)
  EXPECT a2, 0xee, 32
  lh a2, 2(s2)
  EXPECT a2, 0xffffffffffffccdd, 33
  lhu a2, 6(s2)
  EXPECT a2, 0x8899, 34
  lw a2, 4(s2)
  EXPECT a2, 0xffffffff8899aabb, 35
  lwu a2, 0(s2)
  EXPECT a2, 0xccddeeff, 36
  li a1, 0x11
  sb a1, 3(s2)
  li a1, 0x2233
  sh a1, 4(s2)
  li a1, 0x44556677
  sw a1, 8(s2)
  ld a2, 0(s2)
  EXPECT a2, 0x8899223311ddeeff, 37
  lwu a2, 8(s2)
  EXPECT a2, 0x44556677, 38

  # Multiply and divide, with the defined corner results
  li a1, -3
  li a2, 7
  mul a3, a1, a2
  EXPECT a3, -21, 40
  mulh a3, a1, a2
  EXPECT a3, -1, 41
  mulhu a3, a1, a2
  EXPECT a3, 6, 42
  mulhsu a3, a1, a2
  EXPECT a3, -1, 43
  mulw a3, s0, a2
  EXPECT a3, 0xffffffffc3b2a189, 44
  div a3, a2, a1
  EXPECT a3, -2, 45
  divu a3, a1, a2
  EXPECT a3, 0x2492492492492491, 46
  rem a3, a2, a1
  EXPECT a3, 1, 47
  remu a3, a1, a2
  EXPECT a3, 6, 48
  div a3, a2, zero
  EXPECT a3, -1, 49
  rem a3, a2, zero
  EXPECT a3, 7, 50
  li a4, 0x8000000000000000
  li a5, -1
  div a3, a4, a5
  EXPECT a3, 0x8000000000000000, 51
  rem a3, a4, a5
  EXPECT a3, 0, 52
  divw a3, a2, a1
  EXPECT a3, -2, 53
  divuw a3, a1, a2
  EXPECT a3, 0x24924924, 54
  remw a3, a1, a2
  EXPECT a3, -3, 55
  remuw a3, a1, zero
  EXPECT a3, -3, 56

  # Fences and an instruction written before fence.i
  fence
  la s3, patch
  li a1, 0x02a00593
  sw a1, 0(s3)
  fence.i
patch:
  li a1, 0
  EXPECT a1, 42, 57

  li a0, 0
  ret

fail_auipc:
  li a0, 90
  j finish0
fail_branch:
  li a0, 91
  j finish0

  .section .data, "aw"
  .balign 8
isa_data:
  .zero 16
