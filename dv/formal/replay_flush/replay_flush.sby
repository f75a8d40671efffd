[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DBSM_SMALL bsm_pkg.sv bsm_redundancy.sv bsm_redundancy_flush.sv bsm_redundancy_replay.sv bsm_redundancy_switch.sv bsm_redundancy_watchdog.sv bsm_apb_regs.sv bsm_replay_flush_formal.sv --top bsm_replay_flush_formal
prep -top bsm_replay_flush_formal

[files]
rtl/bsm_pkg.sv
rtl/bsm_redundancy.sv
rtl/bsm_redundancy_flush.sv
rtl/bsm_redundancy_replay.sv
rtl/bsm_redundancy_switch.sv
rtl/bsm_redundancy_watchdog.sv
rtl/bsm_apb_regs.sv
dv/formal/replay_flush/bsm_replay_flush_formal.sv
