/* Test program definitions */

#ifndef BSM_TEST_H
#define BSM_TEST_H

#define DEVICE_BASE 0x10000000
#define DEVICE_EXIT0 0x000
#define DEVICE_EXIT1 0x008
#define DEVICE_COUNTER 0x010
#define DEVICE_IRQ 0x018
#define DEVICE_MARK 0x020
#define DEVICE_WINDOW 0x040
#define DEVICE_MASTER_ADDR 0x048
#define DEVICE_MASTER_DATA 0x050
#define DEVICE_MASTER_DELAY 0x058

/* Interrupt control register fields */
#define IRQ_TIMER(hart) (1 << (3 * (hart)))
#define IRQ_SOFTWARE(hart) (2 << (3 * (hart)))
#define IRQ_EXTERNAL(hart) (4 << (3 * (hart)))
#define IRQ_DELAY_SHIFT 16

/* Trap frame fields, in bytes from the frame base in mscratch */
#define FRAME_SAVE 0
#define FRAME_COUNT 32
#define FRAME_CAUSE 40
#define FRAME_TVAL 48
#define FRAME_EPC 56
#define FRAME_IRQ_COUNT 64
#define FRAME_LOG 72
#define FRAME_LOG_ENTRIES 16
#define FRAME_SIZE (FRAME_LOG + 8 * FRAME_LOG_ENTRIES)

/* Hart that a directed program is assembled for */
#ifndef HART
#define HART 0
#endif

#ifdef __ASSEMBLER__
#if HART == 0
#define TEST_TEXT .text
#define TEST_MAIN main0
#define TEST_FINISH finish0
#else
#define TEST_TEXT .hart1.text
#define TEST_MAIN main1
#define TEST_FINISH finish1
#endif

/* Compare a register with a constant and fail with the code on a mismatch */
.macro EXPECT reg, value, code
  li t6, \value
  beq \reg, t6, .Lexpect\@
  li a0, \code
  j TEST_FINISH
.Lexpect\@:
.endm

/* The same for code that runs on hart 1 in a two-hart program */
.macro EXPECT1 reg, value, code
  li t6, \value
  beq \reg, t6, .Lexpect\@
  li a0, \code
  j finish1
.Lexpect\@:
.endm

/* Fail with the code unless the last trap had the cause */
.macro EXPECT_CAUSE cause, code
  csrr t5, mscratch
  ld t5, FRAME_CAUSE(t5)
  EXPECT t5, \cause, \code
.endm

/* Fail with the code unless the trap count is the value */
.macro EXPECT_TRAPS count, code
  csrr t5, mscratch
  ld t5, FRAME_COUNT(t5)
  EXPECT t5, \count, \code
.endm
#else
static inline void device_write(unsigned long offset, unsigned long value)
{
  *(volatile unsigned long *)(DEVICE_BASE + offset) = value;
}

static inline unsigned long device_read(unsigned long offset)
{
  return *(volatile unsigned long *)(DEVICE_BASE + offset);
}

/* Mark the start and end of a measured region */
static inline void mark_region(void)
{
  device_write(DEVICE_MARK, 0);
}

/* True once the measurement window has closed, and always outside a
   throughput run, so that a kernel runs one pass by default */
static inline int window_done(void)
{
  return device_read(DEVICE_WINDOW) != 0;
}
#endif

#endif
