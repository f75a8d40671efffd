# Retirement order proof

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DBSM_SMALL bsm_pkg.sv bsm_rob_pkg.sv bsm_rob_array.sv bsm_rob_compare.sv bsm_rob_retire.sv bsm_secded_enc.sv bsm_secded_dec.sv bsm_rob_keep.sv bsm_rob.sv bsm_retire_order_formal.sv --top bsm_retire_order_formal
prep -top bsm_retire_order_formal

[files]
rtl/bsm_pkg.sv
rtl/bsm_rob_pkg.sv
rtl/bsm_rob_array.sv
rtl/bsm_rob_compare.sv
rtl/bsm_rob_retire.sv
rtl/bsm_secded_enc.sv
rtl/bsm_secded_dec.sv
rtl/bsm_rob_keep.sv
rtl/bsm_rob.sv
dv/formal/retire_order/bsm_retire_order_formal.sv
