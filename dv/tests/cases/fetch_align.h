/* Fetch alignment program definitions */

#ifndef FETCH_ALIGN_H
#define FETCH_ALIGN_H

#include "bsm_test.h"

#define FOLD_FACTOR 0x6F4F2A35
#define POISON_VALUE 0x7ff
#define ADDI_S0(id) (((id) << 20) | (8 << 15) | (8 << 7) | 0x13)

#ifdef __ASSEMBLER__
/* The checksum lives in s0 and the fold factor in s2. The assembler follows
   up to four intended paths through the code in the order in which the
   macros are written, so a program must be laid out in execution order. It
   keeps the low 32 bits only, which is all that a check compares, and the
   factor stays below 2^31 so that a fold never leaves 64 bits. */
  .set .Lpath_sum0, 0
  .set .Lpath_sum1, 0
  .set .Lpath_sum2, 0
  .set .Lpath_sum3, 0
  .set .Lland_count, 0

/* Add to the sum of every path in the mask */
.macro PATH_ADD value, paths
  .if (\paths) & 1
  .set .Lpath_sum0, (.Lpath_sum0 + (\value)) & 0xffffffff
  .endif
  .if (\paths) & 2
  .set .Lpath_sum1, (.Lpath_sum1 + (\value)) & 0xffffffff
  .endif
  .if (\paths) & 4
  .set .Lpath_sum2, (.Lpath_sum2 + (\value)) & 0xffffffff
  .endif
  .if (\paths) & 8
  .set .Lpath_sum3, (.Lpath_sum3 + (\value)) & 0xffffffff
  .endif
.endm

/* Take the next landing identifier */
.macro LAND_ID
  .set .Lland_id, (.Lland_count * 0x2b5 + 0x155) & 0x7ff
  .set .Lland_count, .Lland_count + 1
.endm

/* Landing point: add the next identifier on the paths that run it */
.macro LAND paths=15
  LAND_ID
  addi s0, s0, .Lland_id
  PATH_ADD .Lland_id, \paths
.endm

/* Multiply the sum, so that the order of the landings counts */
.macro FOLD paths=15
  mul s0, s0, s2
  .if (\paths) & 1
  .set .Lpath_sum0, (.Lpath_sum0 * FOLD_FACTOR) & 0xffffffff
  .endif
  .if (\paths) & 2
  .set .Lpath_sum1, (.Lpath_sum1 * FOLD_FACTOR) & 0xffffffff
  .endif
  .if (\paths) & 4
  .set .Lpath_sum2, (.Lpath_sum2 * FOLD_FACTOR) & 0xffffffff
  .endif
  .if (\paths) & 8
  .set .Lpath_sum3, (.Lpath_sum3 * FOLD_FACTOR) & 0xffffffff
  .endif
.endm

/* A slot that no path runs */
.macro POISON count=1
  .rept \count
  addi s0, s0, POISON_VALUE
  .endr
.endm

/* Start a fresh sum */
.macro SUM_START
  li s0, 0
  li s2, FOLD_FACTOR
.endm

/* Fail with the code unless the low word of the sum is the value */
.macro SUM_EXPECT value, code
  slli t5, s0, 32
  srli t5, t5, 32
  EXPECT t5, \value, \code
.endm
#endif

#endif
