rtl/bsm_pkg.sv
rtl/bsm_csr_context.sv
rtl/bsm_csr.sv
dv/assert/bsm_csr_checker.sv
dv/unit/csr/tb_csr.sv
