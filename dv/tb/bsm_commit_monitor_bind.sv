// Commit monitor binding

bind bsm_core bsm_commit_monitor u_commit_monitor (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .commit_trace_i  (commit_trace),
    .trap_trace_i    (trap_trace),
    .mode_redundant_i(mode_redundant_o)
);
