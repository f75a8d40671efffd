# Jumps that the predictor does not know yet, and jumps rewritten in place

# Each case enters a block at one slot and leaves it through a jal at the
# same or a later slot, to one slot of the next block (path 0). The program
# then rewrites every jal to reach a block of its own at another slot
# (path 1), then to an addi that falls through (path 2), and then back, each
# time followed by fence.i. The first run and every rewrite leave the
# predictor with a stale or missing entry, which fetch must correct.

#include "fetch_align.h"

  .option norelax

#define ROUND_COUNT 2
#define JAL_X0(offset) (((((offset) >> 20) & 1) << 31) | ((((offset) >> 1) & 0x3ff) << 21) | \
                        ((((offset) >> 11) & 1) << 20) | ((((offset) >> 12) & 0xff) << 12) | 0x6f)

#if HART == 0
#define SITE_SECTION .data.fetch_align_sites
#else
#define SITE_SECTION .hart1.data.fetch_align_sites
#endif

/* Patch table entry: site, jal to the second target, addi, saved word */
#define SITE_ADDRESS 0
#define SITE_JAL 8
#define SITE_ADDI 12
#define SITE_SAVED 16
#define SITE_SIZE 24

.macro JAL_CASE entry, jump, target
  .balign 16
  POISON \entry
1:
  .rept \jump - \entry
  LAND 7
  .endr
4:
  jal x0, 2f
  LAND_ID
  .set .Lpatch_id, .Lland_id
  PATH_ADD .Lpatch_id, 4
  .rept 3 - \jump
  LAND 4
  .endr

  # Next block, entered at slot 0 only when the jal is an addi
  .rept \target
  LAND 4
  .endr
2:
  LAND 5
  FOLD 5
  j 1f

  # Second target, at another slot
  .subsection 1
  .balign 16
  POISON (\target + 1) % 4
3:
  LAND 2
  FOLD 2
  j 1f
  .subsection 0

  .pushsection SITE_SECTION, "aw"
  .dword 4b
  .word JAL_X0(3b - 4b)
  .word ADDI_S0(.Lpatch_id)
  .word 0, 0
  .popsection
  .set .Lsite_count, .Lsite_count + 1
.endm

/* Store one field of every table entry at its site, then fence.i */
.macro PATCH field
  la a1, site_table
  li a2, .Lsite_count
.Lpatch\@:
  lwu t0, \field(a1)
  ld t1, SITE_ADDRESS(a1)
  sw t0, 0(t1)
  addi a1, a1, SITE_SIZE
  addi a2, a2, -1
  bnez a2, .Lpatch\@
  fence.i
.endm

/* Run the cases once and check the sum of a path */
.macro RUN_CASES path, code
  SUM_START
  jal s9, .Lcases
  SUM_EXPECT \path, \code
.endm

  .set .Lsite_count, 0
  .section SITE_SECTION, "aw"
  .balign 8
site_table:

  .section TEST_TEXT, "ax"
  .globl TEST_MAIN
TEST_MAIN:
  mv s11, ra
  j .Ldriver

.Lcases:
  j 1f
  .irp entry, 0, 1, 2, 3
  .irp jump, 0, 1, 2, 3
  .if \jump >= \entry
  .irp target, 0, 1, 2, 3
  JAL_CASE \entry, \jump, \target
  .endr
  .endif
  .endr
  .endr
1:
  jr s9

.Ldriver:
  # Keep each site's jal
  la a1, site_table
  li a2, .Lsite_count
1:
  ld t1, SITE_ADDRESS(a1)
  lwu t0, 0(t1)
  sw t0, SITE_SAVED(a1)
  addi a1, a1, SITE_SIZE
  addi a2, a2, -1
  bnez a2, 1b

  # Run the rewrites twice, the first time from an empty predictor
  li s10, ROUND_COUNT
.Lround:
  RUN_CASES .Lpath_sum0, 0x10
  RUN_CASES .Lpath_sum0, 0x11

  # Rewrite to the second target
  PATCH SITE_JAL
  RUN_CASES .Lpath_sum1, 0x12
  RUN_CASES .Lpath_sum1, 0x13

  # Rewrite to addi
  PATCH SITE_ADDI
  RUN_CASES .Lpath_sum2, 0x14

  # Restore the jal
  PATCH SITE_SAVED
  RUN_CASES .Lpath_sum0, 0x15
  addi s10, s10, -1
  bnez s10, .Lround

  li a0, 0
  mv ra, s11
  ret

