// Reorder-buffer port monitor binding

bind bsm_rob bsm_rob_monitor u_rob_monitor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .free_count_i(free_count_o),
    .flush_i     (flush_i),
    .wfi_wait_i  (wfi_wait_o),
    .refetch_i   (refetch_i),
    .tflush_req_i(tflush_req_o),
    .arch_pc_i   (arch_pc_o),
    .retire_i    (retire_o)
);
