// Recovery and replay sequencer

module bsm_redundancy_replay
  import bsm_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  recover_valid_i,
    input  err_kind_e                             recover_kind_i,
    input  logic                                  recover_thread_i,
    input  logic                                  fatal_valid_i,
    input  err_kind_e                             fatal_kind_i,
    input  logic                                  fatal_thread_i,
    input  logic      [NUM_THREADS-1:0]           performed_pending_i,
    input  logic      [NUM_THREADS-1:0]           performed_next_i,
    input  logic      [NUM_THREADS-1:0][XLEN-1:0] arch_pc_i,
    input  logic      [NUM_THREADS-1:0]           retired_i,
    input  logic      [NUM_THREADS-1:0]           thread_flush_i,
    input  logic                                  rename_busy_i,
    output logic                                  recovery_o,
    output logic                                  replay_o,
    output logic                                  fatal_flush_o,
    output logic                                  fatal_o,
    output logic                                  retire_hold_o,
    output logic                                  rebuild_wait_o,
    output logic                                  rebuild_go_o,
    output logic                                  busy_o,
    output logic                                  open_o,
    output logic                                  open_thread_o,
    output err_kind_e                             fatal_kind_o,
    output logic                                  fatal_thread_o,
    output logic                                  fatal_replay_o,
    output logic      [       XLEN-1:0]           fatal_pc_o
);

  localparam int unsigned FAIL_W = $clog2(REPLAY_FAIL_LIMIT + 1);

  logic pending_q;
  err_kind_e pending_kind_q;
  logic pending_thread_q;
  logic last_valid_q;
  logic last_thread_q;
  logic [XLEN-1:0] last_pc_q;
  logic [FAIL_W-1:0] fail_count_q;
  logic fatal_request_q;
  err_kind_e fatal_request_kind_q;
  logic fatal_request_thread_q;
  logic fatal_q;
  err_kind_e fatal_kind_q;
  logic fatal_thread_q;
  logic fatal_replay_q;
  logic [XLEN-1:0] fatal_pc_q;
  logic rebuild_wait_q;
  logic [NUM_THREADS-1:0] pc_match_q;
  logic recovery_q;
  logic defer_q;
  logic rebuild_go_q;

  logic issue_ready;
  logic [XLEN-1:0] restart_pc;
  logic same_place;
  logic give_up;
  logic accept;

  // Decide the recovery or the fatal stop
  always_comb begin
    restart_pc = arch_pc_i[pending_thread_q];
    if (performed_next_i[pending_thread_q]) restart_pc = prefix_add(restart_pc, XLEN'(4));
    issue_ready = pending_q && !fatal_q && !fatal_request_q;
    same_place = last_valid_q && (last_thread_q == pending_thread_q) && pc_match_q[pending_thread_q];
    give_up = issue_ready && same_place && (fail_count_q == FAIL_W'(REPLAY_FAIL_LIMIT - 1));
    recovery_o = issue_ready && !give_up;
    replay_o = recovery_o && (pending_kind_q == ERR_DIVERGENCE);
    fatal_flush_o = (fatal_request_q || give_up) && !fatal_q;
    // Hold retirement while the flush waits and until its broadcast, so that
    // the restart PC read in the flush cycle already includes every
    // retirement and nothing retires under the broadcast.
    retire_hold_o = pending_q || recovery_q;
    // Stop dispatch from the cycle after the decision. A group dispatched in
    // the decision cycle is removed by the recovery broadcast of the next.
    rebuild_wait_o = rebuild_wait_q;
    busy_o = pending_q || rebuild_wait_q;
  end

  // Reports that arrive while the rebuild runs come from state that the flush
  // has already removed, so they are dropped to avoid counting a false replay.
  assign accept = recover_valid_i && !pending_q && !rebuild_wait_q && !fatal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_kind_q <= ERR_NONE;
      pending_thread_q <= 1'b0;
    end else if (recovery_o || give_up) begin
      pending_q <= 1'b0;
    end else if (accept) begin
      pending_q <= 1'b1;
      pending_kind_q <= recover_kind_i;
      pending_thread_q <= recover_thread_i;
    end
  end

  // Compare each thread's PC with the last recovery a cycle early
  //
  // The registered result is used in the flush cycle, so that the flush
  // broadcast does not wait for a 64-bit compare. It is stale only after the
  // thread retired or flushed, and either also clears the last recovery.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_match_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) pc_match_q[t] <= last_pc_q == arch_pc_i[t];
    end
  end

  // Track the place of the last recovery
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_thread_q <= 1'b0;
      last_pc_q <= '0;
      fail_count_q <= '0;
    end else if (recovery_o) begin
      last_valid_q <= 1'b1;
      last_thread_q <= pending_thread_q;
      last_pc_q <= restart_pc;
      fail_count_q <= same_place ? fail_count_q + FAIL_W'(1) : '0;
    end else if ((retired_i[last_thread_q] && !rebuild_wait_q) || thread_flush_i[last_thread_q]) begin
      last_valid_q <= 1'b0;
      fail_count_q <= '0;
    end
  end

  // Defer the rebuild while a kept access stands at a head
  //
  // The rebuild reads the committed maps, so it starts only once every kept
  // access has retired or trapped. The start is registered, which lets the
  // committed map write of that retirement land first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_q <= 1'b0;
      rebuild_go_q <= 1'b0;
    end else begin
      rebuild_go_q <= defer_q && !(|performed_pending_i) && !fatal_flush_o && !fatal_q;
      if (recovery_o) defer_q <= |performed_next_i;
      else if (!(|performed_pending_i) || fatal_flush_o || fatal_q) defer_q <= 1'b0;
    end
  end

  assign rebuild_go_o = rebuild_go_q;

  // Wait for the rebuild to finish
  //
  // Rename raises its busy flag a cycle after the start at the earliest, so
  // the flag is not trusted in the cycle of the broadcast or of a deferred
  // start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_q <= 1'b0;
      rebuild_wait_q <= 1'b0;
    end else begin
      recovery_q <= recovery_o;
      if (recovery_o) rebuild_wait_q <= 1'b1;
      else if (!rename_busy_i && !recovery_q && !defer_q && !rebuild_go_q) rebuild_wait_q <= 1'b0;
    end
  end

  // Latch the fatal stop and its cause
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_request_q <= 1'b0;
      fatal_request_kind_q <= ERR_NONE;
      fatal_request_thread_q <= 1'b0;
    end else if (fatal_valid_i && !fatal_request_q && !fatal_q) begin
      fatal_request_q <= 1'b1;
      fatal_request_kind_q <= fatal_kind_i;
      fatal_request_thread_q <= fatal_thread_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      fatal_kind_q <= ERR_NONE;
      fatal_thread_q <= 1'b0;
      fatal_replay_q <= 1'b0;
      fatal_pc_q <= '0;
    end else if (fatal_flush_o) begin
      fatal_q <= 1'b1;
      if (fatal_request_q) begin
        fatal_kind_q <= fatal_request_kind_q;
        fatal_thread_q <= fatal_request_thread_q;
        fatal_replay_q <= 1'b0;
        fatal_pc_q <= arch_pc_i[fatal_request_thread_q];
      end else begin
        fatal_kind_q <= pending_kind_q;
        fatal_thread_q <= pending_thread_q;
        fatal_replay_q <= 1'b1;
        fatal_pc_q <= restart_pc;
      end
    end
  end

  assign open_o = last_valid_q;
  assign open_thread_o = last_thread_q;
  assign fatal_o = fatal_q;
  assign fatal_kind_o = fatal_kind_q;
  assign fatal_thread_o = fatal_thread_q;
  assign fatal_replay_o = fatal_replay_q;
  assign fatal_pc_o = fatal_pc_q;

endmodule
