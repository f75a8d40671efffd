rtl/bsm_pkg.sv
rtl/bsm_iq_alloc.sv
rtl/bsm_iq_age.sv
rtl/bsm_issue_queue.sv
dv/assert/bsm_issue_queue_checker.sv
dv/unit/issue_queue/tb_issue_queue.sv
