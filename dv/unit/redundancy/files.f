rtl/bsm_pkg.sv
rtl/bsm_apb_regs.sv
rtl/bsm_redundancy_flush.sv
rtl/bsm_redundancy_watchdog.sv
rtl/bsm_redundancy_replay.sv
rtl/bsm_redundancy_switch.sv
rtl/bsm_redundancy.sv
dv/assert/bsm_redundancy_checker.sv
dv/unit/redundancy/tb_redundancy.sv
dv/unit/redundancy/bsm_regs_header.c
