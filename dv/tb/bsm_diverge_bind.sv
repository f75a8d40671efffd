// Divergence injector binding

bind bsm_core bsm_diverge_inject u_diverge_inject (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .mode_redundant_i   (mode_redundant_o),
    .fault_fatal_i      (fault_fatal_o),
    .fault_event_valid_i(fault_event_valid_o),
    .fault_event_class_i(fault_event_class_o),
    .exec_i             (exec),
    .complete_i         (complete),
    .wb_i               (wb),
    .sq_entry_i         (u_lsu.sq_entry),
    .resolve_i          (resolve),
    .rob_err_i          (rob_err),
    .lsu_err_i          (lsu_err),
    .csr_err_i          (csr_err),
    .flush_i            (flush)
);
