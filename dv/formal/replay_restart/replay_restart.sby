[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -DBSM_SMALL bsm_pkg.sv bsm_fetch_pkg.sv bsm_fetch.sv bsm_fetch_block.sv bsm_fetch_btb.sv bsm_fetch_ftq.sv bsm_fetch_gshare.sv bsm_fetch_queue.sv bsm_fetch_ras.sv bsm_fetch_slots.sv bsm_fetch_request.sv bsm_fetch_train.sv bsm_fetch_update_queue.sv bsm_predecode.sv bsm_ram_1r1w.sv bsm_ram_1r1w_model.sv bsm_ram_1rw.sv bsm_ram_1rw_model.sv bsm_replay_restart_formal.sv --top bsm_replay_restart_formal
prep -top bsm_replay_restart_formal

[files]
rtl/bsm_pkg.sv
rtl/bsm_fetch_pkg.sv
rtl/bsm_fetch.sv
rtl/bsm_fetch_block.sv
rtl/bsm_fetch_btb.sv
rtl/bsm_fetch_ftq.sv
rtl/bsm_fetch_gshare.sv
rtl/bsm_fetch_queue.sv
rtl/bsm_fetch_ras.sv
rtl/bsm_fetch_slots.sv
rtl/bsm_fetch_request.sv
rtl/bsm_fetch_train.sv
rtl/bsm_fetch_update_queue.sv
rtl/bsm_predecode.sv
rtl/bsm_ram_1r1w.sv
rtl/bsm_ram_1r1w_model.sv
rtl/bsm_ram_1rw.sv
rtl/bsm_ram_1rw_model.sv
dv/formal/replay_restart/bsm_replay_restart_formal.sv
