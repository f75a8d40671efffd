rtl/bsm_pkg.sv
rtl/bsm_fetch_pkg.sv
rtl/bsm_ram_1rw_model.sv
rtl/bsm_ram_1rw.sv
rtl/bsm_ram_1r1w_model.sv
rtl/bsm_ram_1r1w.sv
rtl/bsm_predecode.sv
rtl/bsm_fetch_queue.sv
rtl/bsm_fetch_ftq.sv
rtl/bsm_fetch_ras.sv
rtl/bsm_fetch_slots.sv
rtl/bsm_fetch_request.sv
rtl/bsm_fetch_update_queue.sv
rtl/bsm_fetch_btb.sv
rtl/bsm_fetch_gshare.sv
rtl/bsm_fetch_block.sv
rtl/bsm_fetch_train.sv
rtl/bsm_fetch.sv
dv/assert/bsm_fetch_checker.sv
dv/assert/bsm_fetch_train_checker.sv
dv/unit/fetch/tb_fetch_model_pkg.sv
dv/unit/fetch/tb_fetch.sv
