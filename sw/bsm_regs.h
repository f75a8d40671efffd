/* Boyle-SMT redundancy controller registers */

#ifndef BSM_REGS_H
#define BSM_REGS_H

#include <stdint.h>

/* Byte offsets from the block's APB base */
#define BSM_REG_ID            0x000u
#define BSM_REG_MODE          0x004u
#define BSM_REG_STATUS        0x008u
#define BSM_REG_ERR_STATUS    0x00Cu
#define BSM_REG_ERR_SYNDROME  0x010u
#define BSM_REG_FATAL_CAUSE   0x014u
#define BSM_REG_FATAL_PC_LO   0x018u
#define BSM_REG_FATAL_PC_HI   0x01Cu
#define BSM_REG_CNT_CORRECTED 0x020u
#define BSM_REG_CNT_RECOVERY  0x024u
#define BSM_REG_CNT_REPLAY    0x028u
#define BSM_REG_WATCHDOG      0x02Cu
#define BSM_REG_DEV_BASE_LO   0x030u
#define BSM_REG_DEV_BASE_HI   0x034u
#define BSM_REG_DEV_MASK_LO   0x038u
#define BSM_REG_DEV_MASK_HI   0x03Cu
#define BSM_REG_T1_VECTOR_LO  0x040u
#define BSM_REG_T1_VECTOR_HI  0x044u
#define BSM_REG_STORE_ERR_LO  0x048u
#define BSM_REG_STORE_ERR_HI  0x04Cu

/* ID */
#define BSM_ID_VALUE 0x42534D01u

/* MODE, written only by a privileged access (PPROT bit 0 set) */
#define BSM_MODE_REDUNDANT (1u << 0)
#define BSM_MODE_T1_RUN    (1u << 1)

/* MODE values of the three configurations, as read back */
#define BSM_MODE_SPLIT_BOTH   0x2u
#define BSM_MODE_SPLIT_PARKED 0x0u
#define BSM_MODE_PAIR         0x3u

/* STATUS */
#define BSM_STATUS_REDUNDANT (1u << 0)
#define BSM_STATUS_T1_RUN    (1u << 1)
#define BSM_STATUS_SWITCHING (1u << 2)
#define BSM_STATUS_FATAL     (1u << 3)
#define BSM_STATUS_REBUILD   (1u << 4)

/* Error kinds, as ERR_STATUS bit numbers and in the kind fields */
#define BSM_ERR_MAP_CORRECTED   1u
#define BSM_ERR_MAP_SPECULATIVE 2u
#define BSM_ERR_MAP_COMMITTED   3u
#define BSM_ERR_FREELIST        4u
#define BSM_ERR_ALLOCATION      5u
#define BSM_ERR_ROB_PARITY      6u
#define BSM_ERR_RETIRE_PC       7u
#define BSM_ERR_IQ_PARITY       8u
#define BSM_ERR_STORE_RESPONSE  9u
#define BSM_ERR_DIVERGENCE      10u
#define BSM_ERR_WATCHDOG        11u
#define BSM_ERR_STORE_RELEASE   12u
#define BSM_ERR_STATUS_BIT(kind) (1u << (kind))

/* ERR_SYNDROME */
#define BSM_ERR_SYNDROME_VALUE_MASK 0x0000FFFFu
#define BSM_ERR_SYNDROME_KIND_SHIFT 16
#define BSM_ERR_SYNDROME_KIND_MASK  0x000F0000u
#define BSM_ERR_SYNDROME_THREAD     (1u << 20)
#define BSM_ERR_SYNDROME_VALID      (1u << 31)

/* FATAL_CAUSE */
#define BSM_FATAL_CAUSE_KIND_MASK 0x0000000Fu
#define BSM_FATAL_CAUSE_THREAD    (1u << 4)
#define BSM_FATAL_CAUSE_REPLAY    (1u << 5)

/* WATCHDOG */
#define BSM_WATCHDOG_LIMIT_MASK 0x000FFFFFu
#define BSM_WATCHDOG_RESET      16384u

/* Reset values of the 64-bit register pairs */
#define BSM_DEV_BASE_RESET  UINT64_C(0x0000000010000000)
#define BSM_DEV_MASK_RESET  UINT64_C(0xFFFFFFFFFFFFF000)
#define BSM_T1_VECTOR_RESET UINT64_C(0x0000000080000000)

#endif /* BSM_REGS_H */
