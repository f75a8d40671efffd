// Upset injector binding

bind bsm_core bsm_upset_inject u_upset_inject (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ifetch_req_valid_i (ifetch_req_valid_o),
    .ifetch_req_addr_i  (ifetch_req_addr_o),
    .ifetch_req_id_i    (ifetch_req_id_o),
    .fault_fatal_i      (fault_fatal_o),
    .fault_event_valid_i(fault_event_valid_o),
    .fault_event_class_i(fault_event_class_o),
    .commit_trace_i     (commit_trace),
    .rename_err_i       (rename_err),
    .rob_err_i          (rob_err),
    .iq_err_i           (iq_err),
    .lsu_err_i          (lsu_err),
    .flush_i            (flush),
    .performed_pending_i(performed_pending)
);
