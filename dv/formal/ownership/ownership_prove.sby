# Register ownership proof, unbounded

[options]
mode prove
depth 1

[engines]
abc pdr

[script]
read_slang -DBSM_TINY -DOWNERSHIP_INDUCTION --unroll-limit=100000 bsm_pkg.sv bsm_rename_freelist.sv bsm_rename_regstate.sv bsm_ownership_formal.sv --top bsm_ownership_formal
prep -top bsm_ownership_formal

[files]
rtl/bsm_pkg.sv
rtl/bsm_rename_freelist.sv
rtl/bsm_rename_regstate.sv
dv/formal/ownership/bsm_ownership_formal.sv
