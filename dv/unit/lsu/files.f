rtl/bsm_pkg.sv
rtl/bsm_lsu_pkg.sv
rtl/bsm_lsu_find.sv
rtl/bsm_lsu_ring.sv
rtl/bsm_lsu_lq.sv
rtl/bsm_lsu_sq.sv
rtl/bsm_lsu_fwd.sv
rtl/bsm_lsu_ids.sv
rtl/bsm_lsu_lwp.sv
rtl/bsm_lsu_order.sv
rtl/bsm_lsu_pair.sv
rtl/bsm_lsu_wb.sv
rtl/bsm_lsu_agen.sv
rtl/bsm_lsu_port.sv
rtl/bsm_lsu_load.sv
rtl/bsm_lsu_resv.sv
rtl/bsm_lsu.sv
dv/assert/bsm_lsu_checker.sv
dv/unit/lsu/tb_lsu.sv
