# System instructions behind register reads

#include "bsm_test.h"

#define LOOPS 200
#define STEP 5
#define READS 8

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  li s1, LOOPS
  li s2, STEP
  li s3, 0
  csrw mtval, zero

  # Read s2 only with CSR writes, and write it never, so that every read
  # looks up the map and the first micro-op to see an upset of its entry is
  # a system instruction with more of them behind it. The ecall's flushes
  # restore the speculative map, so there is one per pass.
1:
  .rept READS
  csrrw a1, mtval, s2
  fence
  csrrs a2, mtval, zero
  add s3, s3, a2
  csrrc a3, mepc, zero
  fence rw, rw
  .endr
  ecall
  csrw mtval, s3
  addi s1, s1, -1
  bnez s1, 1b

  # Check the sum and the traps. The reference model checks every other result.
  li a4, STEP * READS * LOOPS
  bne s3, a4, fail_sum
  EXPECT_TRAPS LOOPS, 2

  li a0, 0
  ret

fail_sum:
  li a0, 1
  j finish0
