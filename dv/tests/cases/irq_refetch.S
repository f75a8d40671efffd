# Interrupts while an instruction that retires with a refetch waits at the head

# Each kind (AMO, LR, SC, CSR read, fence behind a store, mret) runs in
# rounds. A round arms the timer a little later than the one before and then
# runs the kind several times, so the interrupt rises while one of them waits
# at the head for its data miss or its refetch. Run with every data access and
# fetch missing, the interrupt must still be taken within the bound, in place
# of the refetch. With REDUNDANT defined, hart 0 runs the rounds as a pair,
# and with ONLY_KIND set to 1 to 6 only that kind runs.

#ifdef REDUNDANT
#include "bsm_mode.h"
#else
#include "bsm_test.h"
#endif

  .equ MIE_MTIE, 0x80
  .equ MSTATUS_MIE, 0x8
  .equ MSTATUS_MPIE_MPP, 0x1880
  .equ REPEATS, 6

# The timer sweeps in steps of 4 cycles over 32 rounds, so that a short wait
# at the head is met in some round. A run of all six kinds keeps the step of a
# run of one kind, because with steps of 8 no round met the few cycles in
# which an SC waits at the head.
  .equ ROUNDS, 32
#ifdef ONLY_KIND
#define RUN_KIND(kind) (ONLY_KIND == (kind))
#define KIND_COUNT 1
#else
#define RUN_KIND(kind) 1
#define KIND_COUNT 6
#endif

.macro DO_AMO
  li a2, 1
  amoadd.d a3, a2, (s0)
  addi s8, s8, 1
.endm

.macro DO_LR
  lr.d a2, (s6)
.endm

# The LR gives the SC a reservation, so that the SC waits for its data miss
.macro DO_SC
  lr.d a2, (s6)
  sc.d a3, a2, (s6)
.endm

.macro DO_CSR
  csrr a2, mscratch
.endm

.macro DO_FENCE
  sd a2, 16(s0)
  fence
.endm

# The setup runs with interrupts off, because an interrupt taken between the
# mepc write and the mret would point mepc at the mret itself. The mret turns
# them on again.
.macro DO_MRET
  csrci mstatus, MSTATUS_MIE
  la t0, .Lmret_next\@
  csrw mepc, t0
  li t0, MSTATUS_MPIE_MPP
  csrs mstatus, t0
  mret
.Lmret_next\@:
.endm

.macro IRQ_ROUNDS kind, code
  li s2, ROUNDS
.Lround\@:
  # Arm the timer a little later each round
  slli a1, s2, 2
  addi a1, a1, 12
  slli a1, a1, IRQ_DELAY_SHIFT
  ori a1, a1, IRQ_TIMER(0)
  sd a1, DEVICE_IRQ(s1)
  csrsi mstatus, MSTATUS_MIE

  # Run the kind until the interrupt has come
  .rept REPEATS
  \kind
  .endr

  # Wait for the interrupt if it has not come yet
  addi s3, s3, 1
  li s5, 4000
.Lwait\@:
  ld a4, FRAME_IRQ_COUNT(s7)
  beq a4, s3, .Ltaken\@
  addi s5, s5, -1
  bnez s5, .Lwait\@
  li a0, \code
  j TEST_FINISH
.Ltaken\@:
  csrci mstatus, MSTATUS_MIE
  addi s2, s2, -1
  bnez s2, .Lround\@
.endm

  .option norelax
  .text
  .globl main0
main0:
#ifdef REDUNDANT
  SET_T1_VECTOR 0x10
  WAIT_FOR_HART1
  MODE_SWITCH MODE_REDUNDANT, 0x12
#endif
  li s1, DEVICE_BASE
  la s0, refetch_data
  addi s6, s0, 8
  li a1, MIE_MTIE
  csrw mie, a1
  csrr s7, mscratch
  li s3, 0
  li s8, 0

  # Every kind in turn, or the one kind of ONLY_KIND
#if RUN_KIND(1)
  IRQ_ROUNDS DO_AMO, 0x20
#endif
#if RUN_KIND(2)
  IRQ_ROUNDS DO_LR, 0x21
#endif
#if RUN_KIND(3)
  IRQ_ROUNDS DO_SC, 0x22
#endif
#if RUN_KIND(4)
  IRQ_ROUNDS DO_CSR, 0x23
#endif
#if RUN_KIND(5)
  IRQ_ROUNDS DO_FENCE, 0x24
#endif
#if RUN_KIND(6)
  IRQ_ROUNDS DO_MRET, 0x25
#endif

  # One interrupt per round and exactly one update per AMO
  csrw mie, zero
  ld a4, FRAME_IRQ_COUNT(s7)
  EXPECT a4, KIND_COUNT * ROUNDS, 0x26
  ld a4, 0(s0)
  bne a4, s8, fail_count

#ifdef REDUNDANT
  MODE_SWITCH MODE_SPLIT, 0x14
#endif
  li a0, 0
  ret

fail_count:
  li a0, 0x27
  j TEST_FINISH

#ifdef REDUNDANT
  HART1_PROGRAM HART1_TRAFFIC, HART1_EXIT
#endif

  .data
  .balign 64
refetch_data:
  .zero 64
