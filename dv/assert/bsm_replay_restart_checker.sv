// Replay restart checker

module bsm_replay_restart_checker
  import bsm_pkg::*;
#(
    parameter int unsigned FLUSH_BOUND   = 2,
    parameter int unsigned RESTART_BOUND = 6,
    parameter int unsigned TRAP_DELAY    = 3,
    parameter int unsigned STALL_LIMIT   = 2,
    parameter int unsigned LATENCY_LIMIT = 46,
    parameter int unsigned RECOVERY_GAP  = 64
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input config_e                                        cfg,
    input err_t                                           rename_err,
    input err_t                                           rob_err,
    input err_t        [    NUM_IQS-1:0]                  iq_err,
    input err_t                                           lsu_err,
    input err_t                                           csr_err,
    input logic        [NUM_THREADS-1:0]                  performed_pending,
    input logic                                           rename_busy,
    input logic                                           rebuild_start,
    input flush_t      [NUM_THREADS-1:0]                  flush,
    input trap_req_t   [NUM_THREADS-1:0]                  trap_req,
    input logic        [NUM_THREADS-1:0]                  fetch_stop,
    input br_resolve_t [            1:0]                  resolve,
    input retire_t     [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire,
    input logic        [NUM_THREADS-1:0]                  rob_kept,
    input logic                                           fault_fatal_o,
    input logic                                           ifetch_req_valid_o,
    input logic                                           ifetch_req_ready_i,
    input logic        [       XLEN-1:0]                  ifetch_req_addr_o,
    input logic        [IFETCH_ID_W-1:0]                  ifetch_req_id_o,
    input logic                                           ifetch_rsp_valid_i,
    input logic        [IFETCH_ID_W-1:0]                  ifetch_rsp_id_i
);

  localparam int unsigned FETCH_IDS = 1 << IFETCH_ID_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned BLOCK_OFS_W = $clog2(FETCH_BYTES);

  function automatic logic starts_recovery(err_t report);
    return report.valid && (report.kind inside {ERR_MAP_SPECULATIVE, ERR_FREELIST, ERR_ALLOCATION,
                                                ERR_ROB_PARITY, ERR_RETIRE_PC, ERR_IQ_PARITY,
                                                ERR_WATCHDOG, ERR_DIVERGENCE});
  endfunction

  logic reported;
  logic quiet;
  logic rebuilding_q;
  logic detect_open_q;
  logic detect_start;
  logic [NUM_THREADS-1:0] recovery_flush;
  logic [NUM_THREADS-1:0][XLEN-1:0] restart_target_q;
  logic [NUM_THREADS-1:0] restart_now;
  logic [NUM_THREADS-1:0] restart_seen;
  logic [NUM_THREADS-1:0] restart_armed_q;
  logic [NUM_THREADS-1:0] restart_hit;
  logic [FETCH_IDS-1:0] outstanding_q;
  logic [FETCH_IDS-1:0][COUNT_W-1:0] age_q;
  logic [COUNT_W-1:0] stall_q;
  logic memory_slow;
  logic memory_slow_q;
  logic [COUNT_W-1:0] since_recovery_q;
  logic [NUM_THREADS-1:0] quiet_back;
  logic [NUM_THREADS-1:0] kept_trap;
  logic [NUM_THREADS-1:0] kept_trap_q;
  logic [NUM_THREADS-1:0] trap_flush;
  logic [NUM_THREADS-1:0] trap_met_q;
  logic flush_quiet;

  // Find the reports that start a recovery
  always_comb begin
    reported = starts_recovery(rename_err) || starts_recovery(rob_err)
             || starts_recovery(lsu_err) || starts_recovery(csr_err);
    for (int q = 0; q < NUM_IQS; q++) reported |= starts_recovery(iq_err[q]);
    quiet = performed_pending == '0;
    detect_start = reported && !rebuilding_q && !detect_open_q && !fault_fatal_o;
  end

  // Track the rebuild window and the oldest open detection
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuilding_q  <= 1'b0;
      detect_open_q <= 1'b0;
    end else begin
      if (rebuild_start) rebuilding_q <= 1'b1;
      else if (!rename_busy) rebuilding_q <= 1'b0;
      if (rebuild_start || fault_fatal_o) detect_open_q <= 1'b0;
      else if (detect_start) detect_open_q <= 1'b1;
    end
  end

  // Note each thread's restart address and its request
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      recovery_flush[t] = flush[t].valid && (flush[t].kind == FLUSH_RECOVERY) && flush[t].redirect;
      restart_now[t] = ifetch_req_valid_o && (ifetch_req_id_o[IFETCH_ID_W-1] == t[0])
                     && (ifetch_req_addr_o[XLEN-1:BLOCK_OFS_W]
                         == flush[t].target[XLEN-1:BLOCK_OFS_W]);
      restart_seen[t] = ifetch_req_valid_o && (ifetch_req_id_o[IFETCH_ID_W-1] == t[0])
                      && (ifetch_req_addr_o[XLEN-1:BLOCK_OFS_W]
                          == restart_target_q[t][XLEN-1:BLOCK_OFS_W]);
    end
  end

  // Find the thread flush of a kept access that trapped on its error
  // response. It arrives from the flush register a cycle after the trap, and
  // it replaces the thread's restart.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kept_trap[t] = trap_req[t].valid && !trap_req[t].is_interrupt && rob_kept[t]
                   && (trap_req[t].cause inside {EXC_LOAD_ACCESS, EXC_STORE_ACCESS});
      trap_flush[t] = flush[t].valid && (flush[t].kind == FLUSH_THREAD) && flush[t].redirect
                    && !flush[t].clear_predictor && kept_trap_q[t];
    end
    flush_quiet = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (flush[t].valid && !trap_flush[t]) flush_quiet = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) kept_trap_q <= '0;
    else kept_trap_q <= kept_trap;
  end

  // Note a trap flush of another thread while this thread's restart waits.
  // Its trap vector request can go first, which costs up to TRAP_DELAY more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trap_met_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (recovery_flush[t]) trap_met_q[t] <= 1'b0;
        else if (restart_armed_q[t] && ((trap_flush & ~(NUM_THREADS'(1) << t)) != '0)) begin
          trap_met_q[t] <= 1'b1;
        end
      end
    end
  end

  // Arm each thread's restart at its recovery flush, so that a request
  // before the flush does not count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_target_q <= '0;
      restart_armed_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (recovery_flush[t]) restart_target_q[t] <= flush[t].target;
        if (recovery_flush[t]) restart_armed_q[t] <= !restart_now[t];
        else if (detect_start || restart_seen[t] || trap_flush[t]) restart_armed_q[t] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      restart_hit[t] = (recovery_flush[t] && restart_now[t]) || (restart_armed_q[t] && restart_seen[t]);
    end
  end

  // Flag a fetch memory slower than the proof assumes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      age_q <= '0;
      stall_q <= '0;
      memory_slow_q <= 1'b0;
    end else begin
      for (int i = 0; i < FETCH_IDS; i++) begin
        if (outstanding_q[i] && (age_q[i] != '1)) age_q[i] <= age_q[i] + 1'b1;
      end
      if (ifetch_rsp_valid_i) outstanding_q[ifetch_rsp_id_i] <= 1'b0;
      if (ifetch_req_valid_o && ifetch_req_ready_i) begin
        outstanding_q[ifetch_req_id_o] <= 1'b1;
        age_q[ifetch_req_id_o] <= '0;
      end
      if (ifetch_req_valid_o && !ifetch_req_ready_i && (stall_q != '1)) stall_q <= stall_q + 1'b1;
      else if (!ifetch_req_valid_o || ifetch_req_ready_i) stall_q <= '0;
      if (recovery_flush != '0) memory_slow_q <= 1'b0;
      else if (memory_slow) memory_slow_q <= 1'b1;
    end
  end

  always_comb begin
    memory_slow = ifetch_req_valid_o && !ifetch_req_ready_i && (stall_q >= COUNT_W'(STALL_LIMIT));
    for (int i = 0; i < FETCH_IDS; i++) begin
      memory_slow |= outstanding_q[i] && (age_q[i] >= COUNT_W'(LATENCY_LIMIT - 1))
                   && !(ifetch_rsp_valid_i && (ifetch_rsp_id_i == IFETCH_ID_W'(i)));
    end
  end

  // Find cycles in which no branch resolves and a thread retires nothing but
  // a kept access
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      quiet_back[t] = !resolve[0].valid && !resolve[1].valid;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (retire[t][k].valid && !rob_kept[t]) quiet_back[t] = 1'b0;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    // Recovery broadcast to restart request, with fetch running and no
    // flush meanwhile but that of a kept access's trap, which replaces the
    // restart of its own thread
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     recovery_flush[t] && !restart_now[t]
                     |-> ##[1:RESTART_BOUND]
                         (restart_seen[t] || fault_fatal_o || trap_flush[t] || trap_met_q[t]
                          || memory_slow || memory_slow_q));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     recovery_flush[t] && !restart_now[t]
                     |-> ##[1:RESTART_BOUND + TRAP_DELAY]
                         (restart_seen[t] || fault_fatal_o || trap_flush[t]
                          || memory_slow || memory_slow_q));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     recovery_flush[t] && !restart_now[t]
                     |=> (!fetch_stop[t] && flush_quiet) until
                         (restart_seen[t] || fault_fatal_o || trap_flush[t]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     recovery_flush[t] && !restart_now[t]
                     |=> quiet_back[t] until (restart_seen[t] || fault_fatal_o || trap_flush[t]));

    // Detection to restart request
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     detect_start && quiet && thread_runs(cfg, t[0])
                     |-> ##[1:FLUSH_BOUND + RESTART_BOUND]
                         (restart_hit[t] || fault_fatal_o || !quiet
                          || memory_slow || memory_slow_q));

    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    recovery_flush[t] ##[1:RESTART_BOUND] restart_seen[t]);

    // Count trap flushes that meet a waiting restart
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    restart_armed_q[t] && !restart_seen[t] && (trap_flush != '0));
  end

  // Space recoveries as the restart proof assumes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_recovery_q <= COUNT_W'(RECOVERY_GAP);
    else if (recovery_flush != '0) since_recovery_q <= '0;
    else if (since_recovery_q != COUNT_W'(RECOVERY_GAP)) since_recovery_q <= since_recovery_q + 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   recovery_flush != '0 |-> since_recovery_q == COUNT_W'(RECOVERY_GAP));

  // Count recoveries whose fetch memory was slower than assumed
  cover property (@(posedge clk_i) disable iff (!rst_ni) memory_slow_q && (recovery_flush == '0));
  cover property (@(posedge clk_i) disable iff (!rst_ni) detect_start && !quiet);

endmodule

bind bsm_core bsm_replay_restart_checker u_replay_restart_checker (
    .clk_i,
    .rst_ni,
    .cfg,
    .rename_err,
    .rob_err,
    .iq_err,
    .lsu_err,
    .csr_err,
    .performed_pending,
    .rename_busy,
    .rebuild_start     (u_redundancy.rebuild_start_o),
    .flush,
    .trap_req,
    .fetch_stop,
    .resolve,
    .retire,
    .rob_kept,
    .fault_fatal_o,
    .ifetch_req_valid_o,
    .ifetch_req_ready_i,
    .ifetch_req_addr_o,
    .ifetch_req_id_o,
    .ifetch_rsp_valid_i,
    .ifetch_rsp_id_i
);
