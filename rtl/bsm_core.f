rtl/bsm_pkg.sv
rtl/bsm_sync.sv
rtl/bsm_ram_1rw_model.sv
rtl/bsm_ram_1rw.sv
rtl/bsm_fetch.sv
rtl/bsm_decode.sv
rtl/bsm_thread_select.sv
rtl/bsm_rename.sv
rtl/bsm_rob.sv
rtl/bsm_csr.sv
rtl/bsm_issue_queue.sv
rtl/bsm_regfile.sv
rtl/bsm_bypass.sv
rtl/bsm_alu.sv
rtl/bsm_muldiv.sv
rtl/bsm_lsu.sv
rtl/bsm_redundancy.sv
rtl/bsm_core.sv
