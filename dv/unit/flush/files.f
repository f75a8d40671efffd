rtl/bsm_pkg.sv
rtl/bsm_redundancy_flush.sv
dv/unit/flush/tb_flush.sv
