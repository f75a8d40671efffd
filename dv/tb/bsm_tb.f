dv/tb/bsm_ref_pkg.sv
dv/tb/bsm_mode_model_pkg.sv
dv/tb/bsm_apb_mailbox_pkg.sv
dv/tb/bsm_commit_monitor.sv
dv/tb/bsm_commit_monitor_bind.sv
dv/tb/bsm_diverge_inject.sv
dv/tb/bsm_diverge_bind.sv
dv/tb/bsm_rob_monitor.sv
dv/tb/bsm_rob_monitor_bind.sv
dv/tb/bsm_loss_pkg.sv
dv/tb/bsm_loss_monitor.sv
dv/tb/bsm_loss_monitor_bind.sv
dv/tb/bsm_recover_inject.sv
dv/tb/bsm_recover_bind.sv
dv/tb/bsm_restart_monitor.sv
dv/tb/bsm_restart_bind.sv
dv/tb/bsm_fetch_stream_monitor.sv
dv/tb/bsm_fetch_stream_bind.sv
dv/tb/bsm_irq_head_monitor.sv
dv/tb/bsm_irq_head_bind.sv
dv/tb/bsm_upset_inject.sv
dv/tb/bsm_upset_bind.sv
dv/tb/bsm_tb_mem_pkg.sv
dv/tb/bsm_imem_model.sv
dv/tb/bsm_dmem_model.sv
dv/tb/bsm_flush_cover.sv
dv/tb/bsm_corner_cover.sv
dv/tb/bsm_window_monitor.sv
dv/tb/bsm_irq_access_monitor.sv
dv/tb/bsm_irq_monitor.sv
dv/tb/bsm_switch_access_monitor.sv
dv/tb/bsm_tb_top.sv
