/* Register header values for the redundancy testbench */

#include "../../../sw/bsm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

static const uint32_t offsets[] = {
  BSM_REG_ID,            BSM_REG_MODE,          BSM_REG_STATUS,       BSM_REG_ERR_STATUS,
  BSM_REG_ERR_SYNDROME,  BSM_REG_FATAL_CAUSE,   BSM_REG_FATAL_PC_LO,  BSM_REG_FATAL_PC_HI,
  BSM_REG_CNT_CORRECTED, BSM_REG_CNT_RECOVERY,  BSM_REG_CNT_REPLAY,   BSM_REG_WATCHDOG,
  BSM_REG_DEV_BASE_LO,   BSM_REG_DEV_BASE_HI,   BSM_REG_DEV_MASK_LO,  BSM_REG_DEV_MASK_HI,
  BSM_REG_T1_VECTOR_LO,  BSM_REG_T1_VECTOR_HI,  BSM_REG_STORE_ERR_LO, BSM_REG_STORE_ERR_HI
};

int bsm_header_register_count(void) {
  return (int)(sizeof(offsets) / sizeof(offsets[0]));
}

int bsm_header_offset(int index) {
  return (int)offsets[index];
}

/* Field values in the order the testbench asks for them */
int bsm_header_field(int index) {
  switch (index) {
    case 0: return (int)BSM_ID_VALUE;
    case 1: return (int)BSM_MODE_REDUNDANT;
    case 2: return (int)BSM_MODE_T1_RUN;
    case 3: return (int)BSM_STATUS_SWITCHING;
    case 4: return (int)BSM_STATUS_FATAL;
    case 5: return (int)BSM_STATUS_REBUILD;
    case 6: return (int)BSM_ERR_STATUS_BIT(BSM_ERR_STORE_RELEASE);
    case 7: return (int)BSM_ERR_SYNDROME_KIND_MASK;
    case 8: return (int)BSM_ERR_SYNDROME_THREAD;
    case 9: return (int)BSM_FATAL_CAUSE_REPLAY;
    case 10: return (int)BSM_WATCHDOG_RESET;
    case 11: return (int)(BSM_DEV_MASK_RESET >> 32);
    case 12: return (int)BSM_T1_VECTOR_RESET;
    case 13: return (int)BSM_DEV_BASE_RESET;
    case 14: return (int)BSM_MODE_SPLIT_BOTH;
    case 15: return (int)BSM_MODE_SPLIT_PARKED;
    case 16: return (int)BSM_MODE_PAIR;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
