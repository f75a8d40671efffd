# Store release proof, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DBSM_TINY bsm_pkg.sv bsm_lsu_pkg.sv bsm_lsu.sv bsm_lsu_agen.sv bsm_lsu_find.sv bsm_lsu_fwd.sv bsm_lsu_ids.sv bsm_lsu_load.sv bsm_lsu_lq.sv bsm_lsu_lwp.sv bsm_lsu_order.sv bsm_lsu_pair.sv bsm_lsu_port.sv bsm_lsu_resv.sv bsm_lsu_ring.sv bsm_lsu_sq.sv bsm_lsu_wb.sv bsm_store_release_formal.sv --top bsm_store_release_formal
prep -top bsm_store_release_formal

[files]
rtl/bsm_pkg.sv
rtl/bsm_lsu_pkg.sv
rtl/bsm_lsu.sv
rtl/bsm_lsu_agen.sv
rtl/bsm_lsu_find.sv
rtl/bsm_lsu_fwd.sv
rtl/bsm_lsu_ids.sv
rtl/bsm_lsu_load.sv
rtl/bsm_lsu_lq.sv
rtl/bsm_lsu_lwp.sv
rtl/bsm_lsu_order.sv
rtl/bsm_lsu_pair.sv
rtl/bsm_lsu_port.sv
rtl/bsm_lsu_resv.sv
rtl/bsm_lsu_ring.sv
rtl/bsm_lsu_sq.sv
rtl/bsm_lsu_wb.sv
dv/formal/store_release/bsm_store_release_formal.sv
