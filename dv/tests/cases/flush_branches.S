# Two mispredicts of one thread in consecutive cycles

# Both branches wait for one divide and are taken on their first and only
# execution, so each is predicted not taken and mispredicts. The older branch
# reads the quotient through OLDER more additions and the younger one through
# YOUNGER more, so the pair resolves in either order with the given gap. The
# gaps 0 to 3 cover the same cycle and consecutive cycles whatever the issue
# ports add. The younger branch sits on the older one's wrong path. When the
# older branch resolves first, the younger resolution lands in the cycle of
# the older kill and is dropped before the flush arbiter, so only the outcome
# is checked for that order. The younger-first order must reach the arbiter
# as two mispredicts in consecutive cycles. The gap that gives consecutive
# cycles is not the same for every pair, so every younger-first gap is also
# run at a second alignment.

#include "bsm_test.h"

  .option norelax
  .section .text, "ax"

.macro PAIR older, younger, code
  li t0, 1000 + \code
  li t1, 7
  div t2, t0, t1
  addi t3, t2, 1
  .rept \older
  addi t3, t3, 1
  .endr
  addi t4, t2, 1
  .rept \younger
  addi t4, t4, 1
  .endr
  li a1, 0
  bnez t3, 1f
  addi a1, a1, 1
  bnez t4, 2f
  addi a1, a1, 2
2:
  addi a1, a1, 4
1:
  addi s1, s1, 1
  EXPECT a1, 0, \code
.endm

  .globl main0
main0:
  li s1, 0

  # Older branch first, younger one 0 to 3 cycles later
  PAIR 0, 0, 10
  PAIR 0, 1, 11
  PAIR 0, 2, 12
  PAIR 0, 3, 13

  # Younger branch first, older one 1 to 3 cycles later
  PAIR 1, 0, 21
  PAIR 2, 0, 22
  PAIR 3, 0, 23

  # Again with a fresh set of branches, behind a load that misses
  la t5, flush_scratch
  ld t6, 0(t5)
  PAIR 0, 1, 31
  PAIR 1, 0, 32
  PAIR 0, 2, 33
  PAIR 2, 0, 34

  # Younger branch first again, one slot further into the fetch blocks
  nop
  PAIR 1, 0, 35
  PAIR 2, 0, 36
  PAIR 3, 0, 37

  EXPECT s1, 14, 40
  li a0, 0
  ret

  .section .data, "aw"
  .balign 64
flush_scratch:
  .dword 0
