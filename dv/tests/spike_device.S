# Device registers as plain memory for Spike

#include "bsm_test.h"

# Preset the counter and the window register, so that a kernel runs one pass
  .section .spike_device, "aw"
  .org DEVICE_COUNTER
  .dword 0x1000
  .org DEVICE_WINDOW
  .dword 1
