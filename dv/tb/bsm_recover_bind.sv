// Recovery injector binding

bind bsm_core bsm_recover_inject u_recover_inject (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .mode_redundant_i   (mode_redundant_o),
    .ifetch_req_valid_i (ifetch_req_valid_o),
    .ifetch_req_addr_i  (ifetch_req_addr_o),
    .ifetch_req_id_i    (ifetch_req_id_o),
    .ifetch_req_ready_i (ifetch_req_ready_i),
    .ifetch_rsp_valid_i (ifetch_rsp_valid_i),
    .ifetch_rsp_id_i    (ifetch_rsp_id_i),
    .dmem_req_valid_i   (dmem_req_valid_o),
    .dmem_req_ready_i   (dmem_req_ready_i),
    .dmem_req_id_i      (dmem_req_id_o),
    .dmem_req_op_i      (dmem_req_op_o),
    .dmem_req_hart_i    (dmem_req_hart_o),
    .dmem_req_device_i  (dmem_req_device_o),
    .dmem_req_addr_i    (dmem_req_addr_o),
    .dmem_rsp_valid_i   (dmem_rsp_valid_i),
    .dmem_rsp_id_i      (dmem_rsp_id_i),
    .dmem_rsp_error_i   (dmem_rsp_error_i),
    .commit_trace_i     (commit_trace),
    .trap_trace_i       (trap_trace),
    .flush_i            (flush),
    .performed_pending_i(performed_pending),
    .rebuild_start_i    (u_redundancy.rebuild_start_o)
);
