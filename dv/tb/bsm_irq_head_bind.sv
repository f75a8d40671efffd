// Interrupt head monitor binding

bind bsm_core bsm_irq_head_monitor u_irq_head_monitor (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg),
    .mode_redundant_i(mode_redundant_o),
    .trap_trace_i    (trap_trace)
);
