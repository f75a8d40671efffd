# Reference model check: CSRs, traps and privilege

  .section .text
  .globl _start
_start:
  la    t0, handler
  csrw  mtvec, t0
  csrr  a0, mtvec

  # Machine information registers
  csrr  a0, mstatus
  csrr  a0, misa
  csrr  a0, mhartid
  csrr  a0, mvendorid
  csrr  a0, mimpid
  csrr  a0, mie
  csrr  a0, menvcfg
  csrr  a0, mhpmcounter3
  csrr  a0, mhpmevent3
  csrr  a0, hpmcounter3
  csrr  a0, hpmcounter31

  # Read-modify-write forms
  li    t1, 0x55aa
  csrrw a1, mscratch, t1
  csrrs a1, mscratch, t0
  csrrc a1, mscratch, t1
  csrrwi a1, mscratch, 17
  csrrsi a1, mscratch, 12
  csrrci a1, mscratch, 1
  csrr  a1, mscratch
  li    t1, 0x888
  csrw  mie, t1
  csrr  a1, mie
  csrw  mie, zero
  li    t1, 0x880
  csrs  mstatus, t1
  csrr  a1, mstatus
  li    t1, 0x800
  csrw  mstatus, t1
  csrr  a1, mstatus
  csrw  mstatus, zero
  li    t1, 0x7e0000
  csrs  mstatus, t1
  csrr  a1, mstatus
  csrc  mstatus, t1
  csrr  a1, mstatus

  # menvcfg bits other than FIOM, and the performance counters
  li    t1, -2
  csrw  menvcfg, t1
  csrr  a1, menvcfg
  csrw  mhpmcounter3, t1
  csrr  a1, mhpmcounter3
  csrw  mhpmcounter31, t1
  csrr  a1, mhpmcounter31
  csrw  mhpmevent3, t1
  csrr  a1, mhpmevent3
  csrw  mhpmevent31, t1
  csrr  a1, mhpmevent31

  # Counters
  csrr  a2, minstret
  csrw  minstret, zero
  csrr  a2, minstret
  csrr  a2, instret
  csrr  a2, cycle
  csrwi mcountinhibit, 4
  csrr  a2, mcountinhibit
  nop
  csrwi mcountinhibit, 0
  csrr  a2, minstret

  # Exceptions in M mode
  ecall
  ebreak
  .word 0x00000000
  .word 0xffffffff
  csrw  mhartid, zero
  csrr  a3, 0x7c0
  csrrs a3, mvendorid, zero
  la    s0, data
  lw    a3, 2(s0)
  lh    a3, 1(s0)
  ld    a3, 4(s0)
  sd    a3, 4(s0)
  sw    a3, 2(s0)
  sh    a3, 3(s0)
  addi  s1, s0, 2
  amoadd.w a3, a3, (s1)
  addi  s1, s0, 4
  lr.d  a3, (s1)
  sc.d  a3, a3, (s1)
  la    t0, target
  jalr  x0, 2(t0)
target:
  sret
  dret

  # Drop to U mode with MPRV and TW set
  csrwi mcounteren, 0
  la    t0, user
  csrw  mepc, t0
  li    t1, 0x1800
  csrc  mstatus, t1
  li    t1, 0x220000
  csrs  mstatus, t1
  mret
user:
  csrr  a4, mstatus
  csrr  a4, cycle
  csrr  a4, instret
  csrr  a4, hpmcounter3
  csrr  a4, menvcfg
  csrr  a4, mhpmcounter3
  mret
  wfi
  ecall
  csrr  a4, mstatus
  li    t1, 0x200000
  csrc  mstatus, t1

  # Back in M mode
  csrwi mcounteren, 5
  la    t0, user2
  csrw  mepc, t0
  li    t1, 0x1800
  csrc  mstatus, t1
  mret
user2:
  csrr  a4, instret
  csrr  a4, hpmcounter31
  csrr  a4, mscratch
  lw    a4, 0(s0)
  ecall

  # Finish
  li    t1, 1
  la    t0, tohost
  sd    t1, 0(t0)
1:
  j     1b

  # Skip the trapping instruction, and return to M mode after an ecall
  .align 2
handler:
  csrr  t3, mcause
  csrr  t4, mtval
  csrr  t5, mepc
  addi  t5, t5, 4
  csrw  mepc, t5
  li    t6, 8
  bne   t3, t6, 1f
  li    t6, 0x1800
  csrs  mstatus, t6
1:
  mret

  .data
  .align 4
data: .dword 0x0123456789abcdef, 0
  .align 6
  .globl tohost
tohost:   .dword 0
  .globl fromhost
fromhost: .dword 0
