// Fetch stream monitor binding

bind bsm_core bsm_fetch_stream_monitor u_fetch_stream_monitor (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .mode_redundant_i  (mode_redundant_o),
    .ifetch_req_valid_i(ifetch_req_valid_o),
    .ifetch_req_ready_i(ifetch_req_ready_i),
    .ifetch_req_addr_i (ifetch_req_addr_o),
    .ifetch_req_id_i   (ifetch_req_id_o),
    .ifetch_rsp_valid_i(ifetch_rsp_valid_i),
    .ifetch_rsp_id_i   (ifetch_rsp_id_i),
    .ifetch_rsp_data_i (ifetch_rsp_data_i),
    .ifetch_rsp_error_i(ifetch_rsp_error_i),
    .commit_trace_i    (commit_trace)
);
