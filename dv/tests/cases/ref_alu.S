# Reference model check: integer and multiply/divide

  .section .text
  .globl _start
_start:
  # Load operands
  li    s0, 0x8000000000000000
  li    s1, -1
  li    s2, 0x123456789abcdef0
  li    s3, 7
  li    s4, -13
  li    s5, 0x80000000

  # Register-register
  add   t0, s2, s3
  sub   t1, s3, s2
  sll   t2, s2, s3
  slt   t3, s4, s3
  sltu  t4, s4, s3
  xor   t5, s2, s4
  srl   t6, s4, s3
  sra   a0, s4, s3
  or    a1, s2, s4
  and   a2, s2, s4

  # Immediates
  addi  a3, s2, -2048
  slti  a4, s4, -12
  sltiu a5, s3, 8
  xori  a6, s2, -1
  ori   a7, s3, 0x7f0
  andi  t0, s2, 0x0ff
  slli  t1, s2, 63
  srli  t2, s1, 1
  srai  t3, s0, 63
  lui   t4, 0xfffff
  auipc t5, 0x1

  # Word forms
  addw  t6, s5, s5
  subw  a0, s3, s4
  sllw  a1, s2, s3
  srlw  a2, s1, s3
  sraw  a3, s5, s3
  addiw a4, s5, -1
  slliw a5, s2, 31
  srliw a6, s1, 31
  sraiw a7, s5, 4

  # Multiply
  mul    t0, s2, s4
  mulh   t1, s2, s4
  mulhsu t2, s4, s2
  mulhu  t3, s1, s1
  mulh   t4, s0, s0
  mulhsu t5, s1, s1
  mulw   t6, s5, s3

  # Divide corners
  div   a0, s2, s4
  divu  a1, s2, s4
  rem   a2, s2, s4
  remu  a3, s2, s4
  div   a4, s3, zero
  divu  a5, s3, zero
  rem   a6, s4, zero
  remu  a7, s4, zero
  div   t0, s0, s1
  rem   t1, s0, s1
  divw  t2, s5, s1
  remw  t3, s5, s1
  divuw t4, s4, s3
  remuw t5, s4, s3
  divw  t6, s4, zero
  remuw a0, s4, zero

  # Branches and jumps
  li    a1, 0
  beq   s3, s3, 1f
  addi  a1, a1, 1
1:
  bne   s3, s3, 2f
  addi  a1, a1, 2
2:
  blt   s4, s3, 3f
  addi  a1, a1, 4
3:
  bge   s4, s3, 4f
  addi  a1, a1, 8
4:
  bltu  s4, s3, 5f
  addi  a1, a1, 16
5:
  bgeu  s4, s3, 6f
  addi  a1, a1, 32
6:
  jal   ra, 7f
  addi  a1, a1, 64
7:
  la    t0, 8f
  jalr  a2, 0(t0)
  addi  a1, a1, 128
8:

  # Finish
  li    t1, 1
  la    t0, tohost
  sd    t1, 0(t0)
9:
  j     9b

  .data
  .align 6
  .globl tohost
tohost:   .dword 0
  .globl fromhost
fromhost: .dword 0
