// Replay flush checker

module bsm_replay_flush_checker
  import bsm_pkg::*;
#(
    parameter int unsigned FLUSH_BOUND   = 2,
    parameter int unsigned RESTART_BOUND = 8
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
    input logic                                 rename_busy_i,
    input logic                                 rebuild_start_o,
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
  logic quiet;
  logic quiet_q;
  logic rebuilding_q;
  logic detect_open_q;
  logic detect_start;
  logic wait_ended;
  logic [NUM_THREADS-1:0] recovery_flush;

  // Find the reports that start a recovery, the watchdog's expiry included
  always_comb begin
    reported = starts_recovery(rename_err_i) || starts_recovery(rob_err_i)
             || starts_recovery(lsu_err_i) || starts_recovery(csr_err_i);
    for (int q = 0; q < NUM_IQS; q++) reported |= starts_recovery(iq_err_i[q]);
    reported |= watchdog_expire != '0;
    quiet = performed_pending_i == '0;
    detect_start = reported && !rebuilding_q && !detect_open_q && !fault_fatal_o;
    wait_ended = detect_open_q && quiet && !quiet_q;
    for (int t = 0; t < NUM_THREADS; t++) begin
      recovery_flush[t] = flush_o[t].valid && (flush_o[t].kind == FLUSH_RECOVERY)
                        && flush_o[t].redirect;
    end
  end

  // Track the rebuild window and the oldest open detection
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuilding_q  <= 1'b0;
      detect_open_q <= 1'b0;
      quiet_q       <= 1'b1;
    end else begin
      quiet_q <= quiet;
      if (rebuild_start_o) rebuilding_q <= 1'b1;
      else if (!rename_busy_i) rebuilding_q <= 1'b0;
      if (rebuild_start_o || fault_fatal_o) detect_open_q <= 1'b0;
      else if (detect_start) detect_open_q <= 1'b1;
    end
  end

  // Detection to recovery broadcast, counted from the response of a
  // performed access
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   detect_start && quiet
                   |-> ##[1:FLUSH_BOUND] (rebuild_start_o || fault_fatal_o || !quiet));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wait_ended |-> ##[1:FLUSH_BOUND] (rebuild_start_o || fault_fatal_o || !quiet));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    // The recovery broadcast restarts every running thread
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rebuild_start_o && thread_runs(cfg_o, t[0]) |-> recovery_flush[t]);

    // Fetch runs for the restart window after the broadcast
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     recovery_flush[t] |=> (!fetch_stop_o[t] || fault_fatal_o) [* RESTART_BOUND]);
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni) detect_start && quiet ##2 rebuild_start_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni) detect_start && !quiet);
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_ended ##[1:2] rebuild_start_o);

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
    .rename_busy_i,
    .rebuild_start_o,
    .flush_o,
    .fetch_stop_o,
    .fault_fatal_o
);
