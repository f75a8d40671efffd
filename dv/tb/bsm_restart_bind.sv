// Restart bound monitor binding

bind bsm_core bsm_restart_monitor u_restart_monitor (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg),
    .mode_redundant_i  (mode_redundant_o),
    .rename_err_i      (rename_err),
    .rob_err_i         (rob_err),
    .iq_err_i          (iq_err),
    .lsu_err_i         (lsu_err),
    .csr_err_i         (csr_err),
    .rename_busy_i     (rename_busy),
    .rebuild_start_i   (u_redundancy.rebuild_start_o),
    .flush_i           (flush),
    .dmem_req_valid_i  (dmem_req_valid_o),
    .dmem_req_ready_i  (dmem_req_ready_i),
    .dmem_req_op_i     (dmem_req_op_o),
    .dmem_req_hart_i   (dmem_req_hart_o),
    .dmem_req_device_i (dmem_req_device_o),
    .fault_fatal_i     (fault_fatal_o),
    .ifetch_req_valid_i(ifetch_req_valid_o),
    .ifetch_req_ready_i(ifetch_req_ready_i),
    .ifetch_req_addr_i (ifetch_req_addr_o),
    .ifetch_req_id_i   (ifetch_req_id_o),
    .ifetch_rsp_valid_i(ifetch_rsp_valid_i),
    .ifetch_rsp_id_i   (ifetch_rsp_id_i),
    .trap_trace_i      (trap_trace)
);
