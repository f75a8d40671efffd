// Replay restart proof harness

module bsm_replay_restart_formal
  import bsm_pkg::*;
#(
    parameter int unsigned RESTART_BOUND = 6,
    parameter int unsigned TRAP_DELAY    = 3,
    parameter int unsigned STALL_LIMIT   = 2,
    parameter int unsigned LATENCY_LIMIT = 46,
    parameter int unsigned RECOVERY_GAP  = 64
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input config_e                                         cfg_i,
    input logic        [ NUM_THREADS-1:0][       XLEN-1:0] boot_addr_i,
    input logic        [ NUM_THREADS-1:0]                  fetch_stop_i,
    input logic        [ NUM_THREADS-1:0][   ICOUNT_W-1:0] icount_i,
    input flush_t      [ NUM_THREADS-1:0]                  flush_i,
    input br_resolve_t [             1:0]                  resolve_i,
    input retire_t     [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input logic                                            ifetch_req_ready_i,
    input logic                                            ifetch_rsp_valid_i,
    input logic        [FETCH_DATA_W-1:0]                  ifetch_rsp_data_i,
    input logic        [ IFETCH_ID_W-1:0]                  ifetch_rsp_id_i,
    input logic                                            ifetch_rsp_error_i,
    input logic        [ NUM_THREADS-1:0][GROUP_CNT_W-1:0] fq_pop_i
);

  localparam int unsigned FETCH_IDS = 1 << IFETCH_ID_W;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned SLOT_IDS = 1 << IFETCH_SLOT_W;
  localparam int unsigned BLOCK_OFS_W = $clog2(FETCH_BYTES);

  logic ifetch_req_valid;
  logic [XLEN-1:0] ifetch_req_addr;
  logic [IFETCH_ID_W-1:0] ifetch_req_id;
  logic [NUM_THREADS-1:0][FQ_CNT_W-1:0] fq_count;
  logic [NUM_THREADS-1:0] recovery_flush;
  logic [NUM_THREADS-1:0] restart_seen;
  logic held_q;
  logic [NUM_THREADS-1:0] restart_open_q;
  logic [NUM_THREADS-1:0][COUNT_W-1:0] restart_count_q;
  logic [NUM_THREADS-1:0][XLEN-1:0] restart_target_q;
  logic [COUNT_W-1:0] restart_limit;

  bsm_fetch u_fetch (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .boot_addr_i,
      .fetch_stop_i,
      .icount_i,
      .flush_i,
      .resolve_i,
      .retire_i,
      .retire_kept_i     ('0),
      .ifetch_req_valid_o(ifetch_req_valid),
      .ifetch_req_ready_i,
      .ifetch_req_addr_o (ifetch_req_addr),
      .ifetch_req_id_o   (ifetch_req_id),
      .ifetch_rsp_valid_i,
      .ifetch_rsp_data_i,
      .ifetch_rsp_id_i,
      .ifetch_rsp_error_i,
      .fq_head_o         (),
      .fq_count_o        (fq_count),
      .fq_pop_i
  );

  // Start from reset and stay out of it, in one configuration
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
    assume (cfg_i inside {CFG_SPLIT_BOTH, CFG_SPLIT_PARKED, CFG_REDUNDANT});
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) assume (cfg_i == $past(cfg_i));
  end

  // Flush nothing before the first request, because no unit holds an
  // instruction before then
  logic fetched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fetched_q <= 1'b0;
    else if (ifetch_req_valid) fetched_q <= 1'b1;
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!fetched_q) assume (!flush_i[t].valid);
    end
  end

  // Send a recovery flush on the channel of every thread, with a redirect for
  // each running one. Until the restarts have left, only the trap of an access
  // that the recovery kept can flush a thread, once per thread, because the
  // recovery removed every other instruction of both threads. The trap's
  // flush replaces that thread's restart.
  logic [NUM_THREADS-1:0] trapped_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (flush_i[t].valid && (flush_i[t].kind == FLUSH_RECOVERY)) begin
        for (int u = 0; u < NUM_THREADS; u++) begin
          assume (flush_i[u].valid && (flush_i[u].kind == FLUSH_RECOVERY));
          assume (flush_i[u].redirect == thread_runs(cfg_i, u[0]));
        end
      end
      if ((restart_open_q != '0) && flush_i[t].valid) begin
        assume ((flush_i[t].kind == FLUSH_THREAD) && flush_i[t].redirect
                && !flush_i[t].clear_predictor);
        assume (thread_runs(cfg_i, t[0]) && !trapped_q[t]);
      end
      assume (flush_i[t].kind inside {FLUSH_BRANCH, FLUSH_THREAD, FLUSH_RECOVERY});
      assume (flush_i[t] == decode_flush(flush_i[t]));
    end
  end

  // Allow TRAP_DELAY more cycles once another thread has trapped. Its first
  // request from the trap vector is a restart too, can win the tie with a
  // waiting restart, and the port can stall it for two cycles.
  assign restart_limit = COUNT_W'(RESTART_BOUND) + ((trapped_q != '0) ? COUNT_W'(TRAP_DELAY) : '0);

  // Note the threads that a kept access's trap flushed since the recovery
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trapped_q <= '0;
    else if (recovery_flush != '0) trapped_q <= '0;
    else if (restart_open_q != '0) begin
      for (int t = 0; t < NUM_THREADS; t++) if (flush_i[t].valid) trapped_q[t] <= 1'b1;
    end
  end

  // Space recovery flushes RECOVERY_GAP cycles apart at least. The controller
  // drops every report until the rebuild that a recovery starts has ended,
  // which takes far longer (checked by bsm_replay_restart_checker).
  logic [COUNT_W-1:0] since_recovery_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_recovery_q <= COUNT_W'(RECOVERY_GAP);
    else if (recovery_flush != '0) since_recovery_q <= '0;
    else if (since_recovery_q != COUNT_W'(RECOVERY_GAP))
      since_recovery_q <= since_recovery_q + 1'b1;
  end

  always_comb begin
    if (recovery_flush != '0) assume (since_recovery_q == COUNT_W'(RECOVERY_GAP));
  end

  // Pop only what the fetch queue holds, at most a group
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (fq_pop_i[t] <= GROUP_CNT_W'(GROUP_WIDTH));
      assume (FQ_CNT_W'(fq_pop_i[t]) <= fq_count[t]);
    end
  end

  // Model the fetch memory: one answer per accepted request, for an
  // outstanding identifier only, within LATENCY_LIMIT cycles, and a stalled
  // request taken within STALL_LIMIT cycles
  logic [FETCH_IDS-1:0] outstanding_q;
  logic [FETCH_IDS-1:0][COUNT_W-1:0] age_q;
  logic [COUNT_W-1:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      age_q <= '0;
      stall_q <= '0;
    end else begin
      for (int i = 0; i < FETCH_IDS; i++) begin
        if (outstanding_q[i]) age_q[i] <= age_q[i] + 1'b1;
      end
      if (ifetch_rsp_valid_i) outstanding_q[ifetch_rsp_id_i] <= 1'b0;
      if (ifetch_req_valid && ifetch_req_ready_i) begin
        outstanding_q[ifetch_req_id] <= 1'b1;
        age_q[ifetch_req_id] <= '0;
      end
      if (ifetch_req_valid && !ifetch_req_ready_i) stall_q <= stall_q + 1'b1;
      else stall_q <= '0;
    end
  end

  always_comb begin
    if (ifetch_rsp_valid_i) assume (outstanding_q[ifetch_rsp_id_i]);
    for (int i = 0; i < FETCH_IDS; i++) begin
      if (outstanding_q[i] && (age_q[i] >= COUNT_W'(LATENCY_LIMIT - 1))) begin
        assume (ifetch_rsp_valid_i && (ifetch_rsp_id_i == IFETCH_ID_W'(i)));
      end
    end
    if (stall_q >= COUNT_W'(STALL_LIMIT)) assume (ifetch_req_ready_i);
  end

  // Follow each thread from its recovery flush to its restart request, which
  // takes a restart identifier. A request that the port still held at the
  // flush can match the target block, so it does not count (held_q). Any
  // later flush of the thread replaces the obligation with its own.

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      recovery_flush[t] = flush_i[t].valid && (flush_i[t].kind == FLUSH_RECOVERY)
                        && flush_i[t].redirect;
      restart_seen[t] = ifetch_req_valid && !held_q && (ifetch_req_id[IFETCH_ID_W-1] == t[0])
                      && (ifetch_req_id[IFETCH_SLOT_W-1:0]
                          inside {IFETCH_RESTART_SLOT, IFETCH_RECOVERY_SLOT})
                      && (ifetch_req_addr[XLEN-1:BLOCK_OFS_W]
                          == restart_target_q[t][XLEN-1:BLOCK_OFS_W]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else if (recovery_flush != '0) held_q <= ifetch_req_valid && !ifetch_req_ready_i;
    else if (ifetch_req_valid && ifetch_req_ready_i) held_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_open_q   <= '0;
      restart_count_q  <= '0;
      restart_target_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (recovery_flush[t]) begin
          restart_open_q[t]   <= 1'b1;
          restart_count_q[t]  <= COUNT_W'(1);
          restart_target_q[t] <= flush_i[t].target;
        end else if (flush_i[t].valid || restart_seen[t]) begin
          restart_open_q[t] <= 1'b0;
        end else begin
          restart_count_q[t] <= restart_count_q[t] + 1'b1;
        end
      end
    end
  end

  // Keep fetch running while a restart waits, as the controller does. Only an
  // access that the recovery kept can retire then, and fetch ignores that
  // retirement (retire_kept_i), so the harness retires nothing.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (restart_open_q[t]) begin
        assume (!fetch_stop_i[t]);
        for (int k = 0; k < GROUP_WIDTH; k++) assume (!retire_i[t][k].valid);
      end
    end
  end

  // Resolve no branch while a restart waits. The recovery flush removed every
  // micro-op of both threads and dispatch waits for the rebuild, and without
  // this rule trainings keep the BTB update queue above its drain level.
  always_comb begin
    if (restart_open_q != '0) begin
      for (int k = 0; k < $size(resolve_i); k++) assume (!resolve_i[k].valid);
    end
  end

  // Tie the harness to the fetch unit's state, so that induction starts
  // only from states that reset can reach
  always_comb begin
    if (rst_ni) begin
      // Match the port and the memory model. A slot is taken from the load of
      // the request register until its response.
      if (stall_q != '0) assert (u_fetch.u_request.req_valid_q);
      assert ((stall_q <= COUNT_W'(STALL_LIMIT)) && (since_recovery_q <= COUNT_W'(RECOVERY_GAP)));
      if (fetched_q) assert (!u_fetch.boot_q);
      if (held_q) assert (ifetch_req_valid);
      if (held_q) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (restart_open_q[t]) assert (u_fetch.u_request.recovery_q[t]);
        end
      end
      if (ifetch_req_valid) assert (!outstanding_q[ifetch_req_id]);
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int s = 0; s < IFETCH_SLOTS; s++) begin
          assert (u_fetch.u_slots.busy_q[t][s] == (outstanding_q[t*SLOT_IDS+s]
                  || (ifetch_req_valid && (ifetch_req_id == IFETCH_ID_W'(t * SLOT_IDS + s)))));
        end
        for (int s = 0; s < SLOT_IDS; s++) begin
          if (outstanding_q[t*SLOT_IDS+s]) assert (age_q[t*SLOT_IDS+s] < COUNT_W'(LATENCY_LIMIT));
        end
        if (outstanding_q[t*SLOT_IDS+IFETCH_RECOVERY_SLOT]) begin
          assert (age_q[t*SLOT_IDS+IFETCH_RECOVERY_SLOT] < since_recovery_q);
          assert (since_recovery_q
                  <= age_q[t*SLOT_IDS+IFETCH_RECOVERY_SLOT] + restart_limit + COUNT_W'(STALL_LIMIT));
        end
        if (ifetch_req_valid && (ifetch_req_id == IFETCH_ID_W'(t * SLOT_IDS + IFETCH_RECOVERY_SLOT)))
        begin
          assert (since_recovery_q <= restart_limit + COUNT_W'(STALL_LIMIT));
        end
      end

      // Keep a thread empty until its recovery restart is loaded, which then
      // stays in the request register until the port takes it
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (u_fetch.u_request.recovery_q[t]) begin
          assert (u_fetch.u_request.direct_q[t] && u_fetch.u_request.restart_q[t]);
          assert (!outstanding_q[t*SLOT_IDS+IFETCH_RECOVERY_SLOT]);
          assert (!(ifetch_req_valid
                    && (ifetch_req_id == IFETCH_ID_W'(t * SLOT_IDS + IFETCH_RECOVERY_SLOT))));
          assert (since_recovery_q <= restart_limit + COUNT_W'(STALL_LIMIT));
          assert (u_fetch.u_request.direct_pc_q[t] == restart_target_q[t]);
          assert (!u_fetch.u_request.idle_q[t] && !u_fetch.u_request.guess_q[t]);
          assert (u_fetch.u_request.ahead_q[t] == '0);
          assert ((u_fetch.ftq_count[t] == '0) && !u_fetch.ftq_pending[t]);
          assert ((u_fetch.fq_count[t] == '0) && (u_fetch.inflight[t] == '0));
          assert (u_fetch.u_slots.order_count_q[t] == '0);
          assert (u_fetch.u_slots.done_q[t][IFETCH_SLOTS-1:0] == '0);
          assert (!u_fetch.valid_f2_q || (u_fetch.thread_f2_q != t[0]));
          assert (!u_fetch.valid_f3 || (u_fetch.thread_f3 != t[0]));
          for (int s = 0; s < IFETCH_SLOTS; s++) begin
            if (u_fetch.u_slots.busy_q[t][s]) assert (u_fetch.u_slots.dropped_q[t][s]);
          end
          assert (restart_open_q[t]);
        end
      end

      // Follow each waiting restart. Until the port shows it, the thread waits
      // for its load, or the register holds it since the last cycle.
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((since_recovery_q == '0) && thread_runs(cfg_i, t[0])) assert (restart_open_q[t]);
        if (restart_open_q[t]) begin
          assert (fetched_q && thread_runs(cfg_i, t[0]) && !trapped_q[t]);
          assert (restart_count_q[t] == since_recovery_q + 1'b1);
          assert (u_fetch.u_request.recovery_q[t] || restart_seen[t]);
          if (!u_fetch.u_request.recovery_q[t]) begin
            assert (ifetch_req_valid && !held_q && (ifetch_req_id[IFETCH_ID_W-1] == t[0]));
          end
        end
        if (trapped_q[t]) assert (!restart_open_q[t] && !u_fetch.u_request.recovery_q[t]);
      end

      // Keep the other thread at its own restart while a restart waits, unless
      // it trapped. A trapped thread's first request is a restart of its own,
      // and the rest of its requests yield to a waiting restart.
      if (restart_open_q != '0) begin
        for (int u = 0; u < NUM_THREADS; u++) begin
          if (thread_runs(cfg_i, u[0]) && !restart_open_q[u] && !trapped_q[u]) begin
            assert (!u_fetch.u_request.direct_q[u] && !u_fetch.u_request.restart_q[u]);
          end
          if (!thread_runs(cfg_i, u[0])) assert (!u_fetch.u_request.direct_q[u]);
          if (u_fetch.u_request.restart_q[u] && !u_fetch.u_request.recovery_q[u]) begin
            assert (trapped_q[u] && !restart_open_q[u]);
          end
        end
      end
    end
  end

  // Recovery flush to the restart request of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (rst_ni && restart_open_q[t] && !restart_seen[t]) begin
        assert (restart_count_q[t] < restart_limit);
      end
    end
  end

endmodule
