rtl/bsm_pkg.sv
rtl/bsm_rob_pkg.sv
rtl/bsm_rob_array.sv
rtl/bsm_rob_compare.sv
rtl/bsm_rob_retire.sv
rtl/bsm_rob_keep.sv
rtl/bsm_secded_enc.sv
rtl/bsm_secded_dec.sv
rtl/bsm_rob.sv
dv/assert/bsm_rob_checker.sv
dv/unit/rob/tb_rob.sv
