// Replay flush checker

module bsm_replay_flush_checker
  import bsm_pkg::*;
#(
    parameter int unsigned FLUSH_BOUND   = 2,
    parameter int unsigned RESTART_BOUND = 12
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input config_e                              cfg_o,
    input err_t                                 rename_err_i,
    input err_t                                 rob_err_i,
    input err_t    [    NUM_IQS-1:0]            iq_err_i,
    input err_t                                 lsu_err_i,
    input err_t                                 csr_err_i,
    input logic    [NUM_THREADS-1:0]            performed_pending_i,
    input logic    [NUM_THREADS-1:0]            watchdog_expire,
    input logic                                 rebuild_start_o,
    input logic    [NUM_THREADS-1:0]            flush_keep_o,
    input logic                                 rebuild_wait,
    input flush_t  [NUM_THREADS-1:0]            flush_o,
    input logic    [NUM_THREADS-1:0]            fetch_stop_o,
    input logic                                 fault_fatal_o
);

  function automatic logic starts_recovery(err_t report);
    return report.valid && (report.kind inside {ERR_MAP_SPECULATIVE, ERR_FREELIST, ERR_ALLOCATION,
                                                ERR_ROB_PARITY, ERR_RETIRE_PC, ERR_IQ_PARITY,
                                                ERR_WATCHDOG, ERR_DIVERGENCE});
  endfunction

  logic reported;
  logic performed;
  logic rebuilding_q;
  logic detect_open_q;
  logic detect_start;
  logic [NUM_THREADS-1:0] recovery_flush;
  logic recovery_any;

  // Find the reports that start a recovery, the watchdog's expiry included
  always_comb begin
    reported = starts_recovery(rename_err_i) || starts_recovery(rob_err_i)
             || starts_recovery(lsu_err_i) || starts_recovery(csr_err_i);
    for (int q = 0; q < NUM_IQS; q++) reported |= starts_recovery(iq_err_i[q]);
    reported |= watchdog_expire != '0;
    performed = performed_pending_i != '0;
    detect_start = reported && !rebuilding_q && !detect_open_q && !fault_fatal_o;
    for (int t = 0; t < NUM_THREADS; t++) begin
      recovery_flush[t] = flush_o[t].valid && (flush_o[t].kind == FLUSH_RECOVERY)
                        && flush_o[t].redirect;
    end
    recovery_any = recovery_flush != '0;
  end

  // Track the recovery and its rebuild, and the oldest open detection
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuilding_q  <= 1'b0;
      detect_open_q <= 1'b0;
    end else begin
      if (recovery_any) rebuilding_q <= 1'b1;
      else if (!rebuild_wait) rebuilding_q <= 1'b0;
      if (recovery_any || fault_fatal_o) detect_open_q <= 1'b0;
      else if (detect_start) detect_open_q <= 1'b1;
    end
  end

  // Detection to recovery broadcast, a performed access included
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   detect_start |-> ##[1:FLUSH_BOUND] (recovery_any || fault_fatal_o));

  // A rebuild starts from a broadcast that keeps nothing, or once every kept
  // access has left its head
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rebuild_start_o |-> (recovery_any && flush_keep_o == '0) || !performed);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    // The recovery broadcast restarts every running thread
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     recovery_any && thread_runs(cfg_o, t[0]) |-> recovery_flush[t]);

    // Fetch runs for the restart window after the broadcast
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     recovery_flush[t] |=> (!fetch_stop_o[t] || fault_fatal_o) [* RESTART_BOUND]);
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni) detect_start && !performed ##2 recovery_any);
  cover property (@(posedge clk_i) disable iff (!rst_ni) detect_start && performed ##2 recovery_any);
  cover property (@(posedge clk_i) disable iff (!rst_ni) rebuild_start_o && !recovery_any);

endmodule

bind bsm_redundancy bsm_replay_flush_checker u_replay_flush_checker (
    .clk_i,
    .rst_ni,
    .cfg_o,
    .rename_err_i,
    .rob_err_i,
    .iq_err_i,
    .lsu_err_i,
    .csr_err_i,
    .performed_pending_i,
    .watchdog_expire,
    .rebuild_start_o,
    .flush_keep_o,
    .rebuild_wait,
    .flush_o,
    .fetch_stop_o,
    .fault_fatal_o
);
