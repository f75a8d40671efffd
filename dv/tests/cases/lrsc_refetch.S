# LR reservation across each kind of refetch

# The reservation survives only the refetch with which an atomic retires, so
# an SC after the LR's own refetch or after an AMO succeeds, and an SC after
# a CSR access, fence or fence.i fails. Split mode runs the sequence on both
# harts and then checks that a store of hart 1 to hart 0's reserved
# doubleword clears the reservation. With REDUNDANT defined, hart 0 runs the
# sequence as a redundant pair.

#ifdef REDUNDANT
#include "bsm_mode.h"
#else
#include "bsm_test.h"
#endif

  .equ STORE_VALUE, 77

/* Fail through the given finish label unless the register holds the value */
.macro CHECK reg, value, code, finish
  li t6, \value
  beq \reg, t6, .Lcheck\@
  li a0, \code
  j \finish
.Lcheck\@:
.endm

/* The SC outcomes of every refetch kind on the doubleword at base */
.macro REFETCH_SEQUENCE base, finish
  # LR with its own refetch, then SC
  li a1, 10
  sd a1, 0(\base)
  lr.d a2, (\base)
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 0, 0x30, \finish
  ld a4, 0(\base)
  CHECK a4, 11, 0x31, \finish

  # An AMO to another doubleword retires with a refetch that keeps it
  addi t0, \base, 8
  lr.d a2, (\base)
  amoadd.d a4, a1, (t0)
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 0, 0x32, \finish
  ld a4, 0(\base)
  CHECK a4, 12, 0x33, \finish

  # Two AMOs in a row, acquire and release forms
  lr.d.aq a2, (\base)
  amoswap.d.aq a4, a1, (t0)
  amoor.d.rl a4, a1, (t0)
  addi a2, a2, 1
  sc.d.rl a3, a2, (\base)
  CHECK a3, 0, 0x34, \finish
  ld a4, 0(\base)
  CHECK a4, 13, 0x35, \finish

  # CSR read
  lr.d a2, (\base)
  csrr a4, mscratch
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 1, 0x36, \finish
  ld a4, 0(\base)
  CHECK a4, 13, 0x37, \finish

  # CSR write of the value it holds
  csrr a5, mscratch
  lr.d a2, (\base)
  csrw mscratch, a5
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 1, 0x38, \finish

  # fence
  lr.d a2, (\base)
  fence
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 1, 0x39, \finish

  # fence.i
  lr.d a2, (\base)
  fence.i
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 1, 0x3a, \finish

  # An AMO refetch, then a CSR refetch
  lr.d a2, (\base)
  amoadd.d a4, a1, (t0)
  csrr a4, mhartid
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 1, 0x3b, \finish

  # A new LR after the failures succeeds again
  lr.d a2, (\base)
  addi a2, a2, 1
  sc.d a3, a2, (\base)
  CHECK a3, 0, 0x3c, \finish
  ld a4, 0(\base)
  CHECK a4, 14, 0x3d, \finish
.endm

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
#ifdef REDUNDANT
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12
  la s0, refetch_word0
  REFETCH_SEQUENCE s0, finish0
  MODE_SWITCH MODE_SPLIT, 0x14
  li a0, 0
  ret

  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
#else
  la s0, refetch_word0
  REFETCH_SEQUENCE s0, finish0

  # Store of hart 1 to the reserved doubleword between LR and SC
  la s0, cross_word
  la s1, cross_request
  la s2, cross_ack
  li a1, 20
  sd a1, 0(s0)
  lr.d a2, (s0)
  CHECK a2, 20, 0x40, finish0
  li a3, 1
  sd a3, 0(s1)
1:
  ld a4, 0(s2)
  beqz a4, 1b
  addi a2, a2, 1
  sc.d a5, a2, (s0)
  CHECK a5, 1, 0x41, finish0
  ld a6, 0(s0)
  CHECK a6, STORE_VALUE, 0x42, finish0
  li a0, 0
  ret

  .section .hart1.text, "ax"
  .globl main1
main1:
  la s0, refetch_word1
  REFETCH_SEQUENCE s0, finish1

  # Store to hart 0's reserved doubleword when it asks
  la s0, cross_word
  la s1, cross_request
  la s2, cross_ack
1:
  ld a1, 0(s1)
  beqz a1, 1b
  li a2, STORE_VALUE
  sd a2, 0(s0)
  fence w, w
  li a3, 1
  sd a3, 0(s2)
  li a0, 0
  ret

  .section .hart1.data, "aw"
  .balign 64
refetch_word1:
  .zero 64

  .section .shared, "aw", @nobits
  .balign 64
cross_word:
  .zero 64
cross_request:
  .zero 64
cross_ack:
  .zero 64
#endif

  .section .data, "aw"
  .balign 64
refetch_word0:
  .zero 64
