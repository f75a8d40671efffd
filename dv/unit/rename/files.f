rtl/bsm_pkg.sv
rtl/bsm_rename_pkg.sv
rtl/bsm_secded_enc.sv
rtl/bsm_secded_dec.sv
rtl/bsm_rename_lookup.sv
rtl/bsm_rename_maps.sv
rtl/bsm_rename_ckpt.sv
rtl/bsm_rename_errors.sv
rtl/bsm_rename_freelist.sv
rtl/bsm_rename_regstate.sv
rtl/bsm_rename_rebuild.sv
rtl/bsm_rename.sv
rtl/bsm_rf_copy.sv
dv/assert/bsm_rename_checker.sv
dv/unit/rename/tb_rename.sv
