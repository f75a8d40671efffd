[gold]
read_slang gold/bsm_pkg.sv gold/bsm_lsu_pkg.sv gold/bsm_lsu_lq.sv gold/bsm_lsu_sq.sv gold/bsm_lsu_fwd.sv gold/bsm_lsu_ids.sv gold/bsm_lsu_lwp.sv gold/bsm_lsu_order.sv gold/bsm_lsu_wb.sv gold/bsm_lsu.sv --top bsm_lsu --blackboxed-module bsm_lsu_lq --blackboxed-module bsm_lsu_fwd --blackboxed-module bsm_lsu_ids --blackboxed-module bsm_lsu_lwp --blackboxed-module bsm_lsu_order --blackboxed-module bsm_lsu_wb
prep -top bsm_lsu
async2sync

[gate]
read_slang gate/bsm_pkg.sv gate/bsm_lsu_pkg.sv gate/bsm_lsu_lq.sv gate/bsm_lsu_sq.sv gate/bsm_lsu_fwd.sv gate/bsm_lsu_ids.sv gate/bsm_lsu_lwp.sv gate/bsm_lsu_order.sv gate/bsm_lsu_wb.sv gate/bsm_lsu.sv --top bsm_lsu --blackboxed-module bsm_lsu_lq --blackboxed-module bsm_lsu_fwd --blackboxed-module bsm_lsu_ids --blackboxed-module bsm_lsu_lwp --blackboxed-module bsm_lsu_order --blackboxed-module bsm_lsu_wb
prep -top bsm_lsu
async2sync

[match bsm_lsu]
gold-nomatch port_src
gold-nomatch head_ready
gold-nomatch head_is_sq
gold-nomatch head_thread
gold-nomatch sq_device_accept_idx
gold-nomatch u_sq.device_idx_i
gold-nomatch sq_device_accept
gold-nomatch u_sq.device_accept_i

[strategy sat]
use sat
depth 1
