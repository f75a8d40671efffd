rtl/bsm_pkg.sv
rtl/bsm_iq_alloc.sv
rtl/bsm_iq_age.sv
rtl/bsm_issue_queue.sv
rtl/bsm_regfile.sv
rtl/bsm_bypass.sv
rtl/bsm_alu.sv
rtl/bsm_multiplier.sv
rtl/bsm_divider.sv
rtl/bsm_muldiv.sv
dv/assert/bsm_issue_queue_checker.sv
dv/assert/bsm_regfile_checker.sv
dv/assert/bsm_bypass_checker.sv
dv/assert/bsm_alu_checker.sv
dv/assert/bsm_muldiv_checker.sv
dv/unit/execute/tb_execute.sv
