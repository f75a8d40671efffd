+define+BSM_SMALL
rtl/bsm_pkg.sv
rtl/bsm_thread_select.sv
dv/assert/bsm_thread_select_checker.sv
dv/unit/thread_select/tb_thread_select.sv
