rtl/bsm_pkg.sv
rtl/bsm_fetch_pkg.sv
rtl/bsm_lsu_pkg.sv
rtl/bsm_rob_pkg.sv
rtl/bsm_rename_pkg.sv
rtl/bsm_alu.sv
rtl/bsm_apb_regs.sv
rtl/bsm_bypass.sv
rtl/bsm_csr.sv
rtl/bsm_csr_context.sv
rtl/bsm_decode.sv
rtl/bsm_divider.sv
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
rtl/bsm_iq_age.sv
rtl/bsm_iq_alloc.sv
rtl/bsm_issue_queue.sv
rtl/bsm_lsu.sv
rtl/bsm_lsu_agen.sv
rtl/bsm_lsu_find.sv
rtl/bsm_lsu_fwd.sv
rtl/bsm_lsu_ids.sv
rtl/bsm_lsu_lq.sv
rtl/bsm_lsu_load.sv
rtl/bsm_lsu_lwp.sv
rtl/bsm_lsu_order.sv
rtl/bsm_lsu_pair.sv
rtl/bsm_lsu_port.sv
rtl/bsm_lsu_resv.sv
rtl/bsm_lsu_ring.sv
rtl/bsm_lsu_sq.sv
rtl/bsm_lsu_wb.sv
rtl/bsm_muldiv.sv
rtl/bsm_multiplier.sv
rtl/bsm_predecode.sv
rtl/bsm_ram_1rw.sv
rtl/bsm_ram_1rw_model.sv
rtl/bsm_ram_1r1w.sv
rtl/bsm_ram_1r1w_model.sv
rtl/bsm_redundancy.sv
rtl/bsm_redundancy_flush.sv
rtl/bsm_redundancy_replay.sv
rtl/bsm_redundancy_switch.sv
rtl/bsm_redundancy_watchdog.sv
rtl/bsm_regfile.sv
rtl/bsm_rf_copy.sv
rtl/bsm_rename.sv
rtl/bsm_rename_ckpt.sv
rtl/bsm_rename_errors.sv
rtl/bsm_rename_freelist.sv
rtl/bsm_rename_lookup.sv
rtl/bsm_rename_maps.sv
rtl/bsm_rename_rebuild.sv
rtl/bsm_rename_regstate.sv
rtl/bsm_rob.sv
rtl/bsm_rob_array.sv
rtl/bsm_rob_compare.sv
rtl/bsm_rob_retire.sv
rtl/bsm_rob_keep.sv
rtl/bsm_secded_dec.sv
rtl/bsm_secded_enc.sv
rtl/bsm_sync.sv
rtl/bsm_thread_select.sv
rtl/bsm_core.sv
