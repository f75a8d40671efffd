# Device accesses, AMOs and LR/SC pairs met by mode switches

#include "bsm_mode.h"

#define DEVICE_SCRATCH 0x100
#define LRSC_RETRIES 1000

#if !defined(ACCESS_DEVICE) && !defined(ACCESS_AMO) && !defined(ACCESS_LRSC) && \
    !defined(ACCESS_MIXED)
#define ACCESS_MIXED
#endif

#ifndef END_CYCLE
#define END_CYCLE 18000
#endif

#ifndef IRQ_EXPECTED
#define IRQ_EXPECTED 0
#endif

# Hart 0 keeps its counts in registers, which the pair copies at a switch
# to redundant mode: s0 counter loads, s1 device stores, s2 AMOs, s3
# successful SCs, s4 rounds. a0 holds the device base, a1 the AMO
# word, a2 the LR/SC word and s5 the AMO increment.

# Load the counter, each read one more than the last
.macro COUNTER_LOADS count
.rept \count
  ld t0, DEVICE_COUNTER(a0)
  srli t0, t0, 32
  addi s0, s0, 1
  bne t0, s0, fail_counter
.endr
.endm

# Issue four counter loads before checking any, so that they queue
.macro COUNTER_RUN
  ld t0, DEVICE_COUNTER(a0)
  ld t1, DEVICE_COUNTER(a0)
  ld t2, DEVICE_COUNTER(a0)
  ld t3, DEVICE_COUNTER(a0)
  srli t0, t0, 32
  srli t1, t1, 32
  srli t2, t2, 32
  srli t3, t3, 32
  addi s0, s0, 1
  bne t0, s0, fail_counter
  addi s0, s0, 1
  bne t1, s0, fail_counter
  addi s0, s0, 1
  bne t2, s0, fail_counter
  addi s0, s0, 1
  bne t3, s0, fail_counter
.endm

# Store to the device scratch doublewords in a run
.macro DEVICE_STORES count
.set offset, 0
.rept \count
  sd s4, (DEVICE_SCRATCH + offset)(a0)
.set offset, offset + 8
.endr
  addi s1, s1, \count
.endm

# Add to one word four times in a row. Each AMO returns the count before it.
.macro AMO_RUN
  amoadd.d t0, s5, (a1)
  amoadd.d t1, s5, (a1)
  amoadd.d t2, s5, (a1)
  amoadd.d t3, s5, (a1)
  bne t0, s2, fail_amo
  addi s2, s2, 1
  bne t1, s2, fail_amo
  addi s2, s2, 1
  bne t2, s2, fail_amo
  addi s2, s2, 1
  bne t3, s2, fail_amo
  addi s2, s2, 1
.endm

.macro AMO_ONE
  amoadd.d t0, s5, (a1)
  bne t0, s2, fail_amo
  addi s2, s2, 1
.endm

# Increment the LR/SC word, which always holds the successes so far
.macro LRSC_INCREMENT
  li t3, LRSC_RETRIES
.Lretry\@:
  lr.d t0, (a2)
  bne t0, s3, fail_lrsc
  addi t0, t0, 1
  sc.d t1, t0, (a2)
  beqz t1, .Ldone\@
  addi t3, t3, -1
  bnez t3, .Lretry\@
  li a0, 0x14
  j TEST_FINISH
.Ldone\@:
  addi s3, s3, 1
.endm

# Run one to eight passes of plain work by the round, so that the groups
# drift against the testbench's MODE writes
.macro SPACER
  andi t0, s4, 7
  addi t0, t0, 1
  la t1, work_buffer
.Lspacer\@:
  ld t2, 0(t1)
  mul t2, t2, t0
  addi t2, t2, 3
  sd t2, 0(t1)
  addi t1, t1, 8
  addi t0, t0, -1
  bnez t0, .Lspacer\@
.endm

  .text
  .globl main0
main0:
  li a0, DEVICE_BASE
  la a1, amo_word
  la a2, lrsc_word
  li s0, 0
  li s1, 0
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 1

  # Enable thread 0's timer, which the testbench raises at a switch
#if IRQ_EXPECTED
  li t0, 0x80
  csrs mie, t0
  li t0, 0x8
  csrs mstatus, t0
#endif

round:
#if defined(ACCESS_DEVICE)
  COUNTER_RUN
  DEVICE_STORES 4
  COUNTER_LOADS 2
#elif defined(ACCESS_AMO)
  AMO_RUN
  AMO_ONE
#elif defined(ACCESS_LRSC)
  LRSC_INCREMENT
  LRSC_INCREMENT
#else
  COUNTER_LOADS 1
  AMO_ONE
  LRSC_INCREMENT
  DEVICE_STORES 2
  AMO_ONE
  COUNTER_LOADS 1
#endif
  SPACER

  # Repeat until the testbench's last switch is long over
  addi s4, s4, 1
  csrr t0, mcycle
  li t1, END_CYCLE
  bltu t0, t1, round

  # Stop hart 1, so that its last stores reach the port before the exit.
  # A parked hart 1 never answers, and the wait then runs out.
  la t0, hart0_done
  li t1, 1
  sd t1, 0(t0)
  la t0, hart1_idle
  li t2, 4000
wait_hart1:
  ld t1, 0(t0)
  bnez t1, check_memory
  addi t2, t2, -1
  bnez t2, wait_hart1

  # Check that memory holds every AMO and every successful SC once
check_memory:
  ld t0, 0(a1)
  bne t0, s2, fail_amo
  ld t0, 0(a2)
  bne t0, s3, fail_lrsc

  # Check the interrupts taken and hart 1's flag
  csrr t5, mscratch
  ld t5, FRAME_IRQ_COUNT(t5)
  EXPECT t5, IRQ_EXPECTED, 0x15
  la t0, hart1_fail
  ld t0, 0(t0)
  EXPECT t0, 0, 0x16

  # Hand the counts to the testbench
  la t0, access_counts
  sd s0, 0(t0)
  sd s1, 8(t0)
  sd s2, 16(t0)
  sd s3, 24(t0)
  li a0, 0
  ret

fail_counter:
  li a0, 0x11
  j TEST_FINISH
fail_amo:
  li a0, 0x12
  j TEST_FINISH
fail_lrsc:
  li a0, 0x13
  j TEST_FINISH

# Hart 1, in split mode only, from T1_VECTOR after every restart: counter
# loads and AMOs of its own, each life checked from the values it finds
  .section .hart1.text, "ax"
  .globl main1
main1:
  li a0, DEVICE_BASE
  la a1, hart1_amo_word
  li s5, 1
  ld s2, 0(a1)
  ld s0, DEVICE_COUNTER(a0)
  srli s0, s0, 32
hart1_round:
  la t0, hart0_done
  ld t0, 0(t0)
  bnez t0, hart1_done
  ld t0, DEVICE_COUNTER(a0)
  amoadd.d t1, s5, (a1)
  ld t2, DEVICE_COUNTER(a0)
  amoadd.d t3, s5, (a1)
  srli t0, t0, 32
  srli t2, t2, 32
  addi s0, s0, 1
  bne t0, s0, hart1_failed
  addi s0, s0, 1
  bne t2, s0, hart1_failed
  bne t1, s2, hart1_failed
  addi s2, s2, 1
  bne t3, s2, hart1_failed
  addi s2, s2, 1
  la t4, hart1_buffer
  andi t5, s2, 31
  slli t5, t5, 3
  add t4, t4, t5
  sd s2, 0(t4)
  j hart1_round

# Tell hart 0 that every store has gone, or leave a flag for it, and stop
hart1_done:
  la t0, hart1_idle
  li t1, 1
  sd t1, 0(t0)
  j hart1_stop
hart1_failed:
  la t0, hart1_fail
  li t1, 1
  sd t1, 0(t0)
hart1_stop:
  wfi
  j hart1_stop

  .data
  .balign 64
amo_word:
  .dword 0
  .balign 64
lrsc_word:
  .dword 0
  .balign 64
  .globl access_counts
access_counts:
  .zero 32
  .balign 64
work_buffer:
  .zero 64

  .section .hart1.data, "aw"
  .balign 64
hart1_amo_word:
  .dword 0
  .balign 64
hart1_buffer:
  .zero 256

  .section .shared, "aw", @nobits
  .balign 64
hart1_fail:
  .zero 8
  .balign 64
hart0_done:
  .zero 8
  .balign 64
hart1_idle:
  .zero 8
