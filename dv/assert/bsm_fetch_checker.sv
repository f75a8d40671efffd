// Fetch unit assertions

module bsm_fetch_checker
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned ROOM_W = FQ_CNT_W + 2,
    parameter int unsigned SEQ_CNT_W = $clog2(NUM_THREADS * SEQ_SLOTS + 1)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input config_e                                    cfg_i,
    input logic    [NUM_THREADS-1:0]                  fetch_stop_i,
    input logic    [NUM_THREADS-1:0][   ICOUNT_W-1:0] icount_i,
    input logic                                       ifetch_req_valid_o,
    input logic                                       ifetch_req_ready_i,
    input logic    [       XLEN-1:0]                  ifetch_req_addr_o,
    input logic    [IFETCH_ID_W-1:0]                  ifetch_req_id_o,
    input logic                                       ifetch_rsp_valid_i,
    input logic    [IFETCH_ID_W-1:0]                  ifetch_rsp_id_i,
    input logic    [NUM_THREADS-1:0][GROUP_CNT_W-1:0] fq_pop_i,
    input logic    [NUM_THREADS-1:0][   FQ_CNT_W-1:0] fq_count,
    input logic    [NUM_THREADS-1:0][    FTQ_IDX_W:0] ftq_count,
    input logic    [NUM_THREADS-1:0][     ROOM_W-1:0] inflight,
    input logic    [  SEQ_CNT_W-1:0]                  seq_count,
    input logic                                       hold_q,
    input logic                                       hold_restart_q,
    input logic    [NUM_THREADS-1:0]                  eligible_f1,
    input logic    [NUM_THREADS-1:0]                  restart_q,
    input logic                                       thread_f1,
    input logic                                       accept_f1,
    input logic                                       kill_f1,
    input logic                                       redirect_f2,
    input logic                                       redirect_f3,
    input logic                                       rsp_discard,
    input logic    [NUM_RESOLVE-1:0]                  pht_dropped,
    input logic    [            2:0]                  btb_dropped,
    input flush_t  [NUM_THREADS-1:0]                  flush_i,
    input logic    [NUM_THREADS-1:0]                  slot_found,
    input logic    [NUM_THREADS-1:0]                  idle_q,
    input logic    [NUM_THREADS-1:0][       XLEN-1:0] pc_q,
    input logic                                       valid_f2_q,
    input logic                                       thread_f2_q
);

  localparam int unsigned IDS = 1 << IFETCH_ID_W;
  localparam int unsigned ID_CNT_W = $clog2(IDS + 1);

  logic [          IDS-1:0] outstanding_q;
  logic [     ID_CNT_W-1:0] outstanding_count;
  logic                     tie_pick_q;
  logic                     tie_cycle;
  logic [IFETCH_SLOT_W-1:0] req_slot;
  logic                     req_thread;

  assign req_slot   = ifetch_req_id_o[IFETCH_SLOT_W-1:0];
  assign req_thread = ifetch_req_id_o[IFETCH_SLOT_W];

  // Track every identifier on the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (ifetch_rsp_valid_i) outstanding_q[ifetch_rsp_id_i] <= 1'b0;
      if (ifetch_req_valid_o && ifetch_req_ready_i) outstanding_q[ifetch_req_id_o] <= 1'b1;
    end
  end

  always_comb begin
    outstanding_count = '0;
    for (int i = 0; i < IDS; i++)
    outstanding_count = outstanding_count + ID_CNT_W'(outstanding_q[i]);
  end

  // Alternate the winner of equal threads
  assign tie_cycle = !hold_q && (&eligible_f1) && (restart_q[0] == restart_q[1]) && !valid_f2_q
                && (icount_i[0] == icount_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_pick_q <= 1'b0;
    end else if (tie_cycle && ifetch_req_valid_o && ifetch_req_ready_i) begin
      tie_pick_q <= !tie_pick_q;
    end
  end

  // Port handshake
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !ifetch_req_valid_o);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o && !ifetch_req_ready_i |=> ifetch_req_valid_o && $stable(
      ifetch_req_addr_o
  ) && $stable(
      ifetch_req_id_o
  ));

  a_request_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o |-> (ifetch_req_addr_o[$clog2(
      FETCH_BYTES
  )-1:0] == '0));

  a_request_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o |-> !outstanding_q[ifetch_req_id_o] && (int'(req_slot) < IFETCH_SLOTS)
                           && (req_thread == thread_f1));

  a_restart_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o && (req_slot >= IFETCH_SLOT_W'(IFETCH_RESTART_SLOT))
    |-> (hold_q ? hold_restart_q : restart_q[thread_f1]));

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_rsp_valid_i |-> outstanding_q[ifetch_rsp_id_i]);

  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_count <= ID_CNT_W'(IFETCH_MAX_OUTSTANDING));

  a_sequential_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_count <= SEQ_CNT_W'(IFETCH_MAX_OUTSTANDING - NUM_THREADS * IFETCH_RESTART_IDS));

  // Thread choice
  a_stopped_thread_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o && !hold_q |-> thread_runs(
      cfg_i, thread_f1
  ) && !fetch_stop_i[thread_f1]);

  a_restart_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q && (&eligible_f1) && (restart_q[0] != restart_q[1]) |-> restart_q[thread_f1]);

  a_avoid_fetch2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q && (&eligible_f1) && (restart_q[0] == restart_q[1]) && valid_f2_q
    |-> (thread_f1 != thread_f2_q));

  a_icount_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q && (&eligible_f1) && (restart_q[0] == restart_q[1]) && !valid_f2_q
    && (icount_i[0] != icount_i[1])
    |-> (thread_f1 == (icount_i[1] < icount_i[0])));

  a_tie_alternates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_cycle |-> (thread_f1 == tie_pick_q));

  // BTB updates are never lost
  a_btb_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btb_dropped == '0);

  // Queue invariants of each thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_fq_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fq_count[t] <= FQ_CNT_W'(FQ_DEPTH));

    a_fq_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ROOM_W'(fq_count[t]) + inflight[t]) <= ROOM_W'(FQ_DEPTH));

    a_fq_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) FQ_CNT_W'(fq_pop_i[t]) <= fq_count[t]);

    a_ftq_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_count[t] <= (FTQ_IDX_W + 1)'(FTQ_DEPTH));
  end

  // Count where fetch cycles go, for the end-of-run report
  longint unsigned cycles;
  longint unsigned fq_empty[NUM_THREADS];
  longint unsigned fq_empty_both;
  longint unsigned sent;
  longint unsigned sent_killed;
  longint unsigned responses;
  longint unsigned discarded;
  longint unsigned idle_port;
  longint unsigned redirects_f2;
  longint unsigned redirects_f3;
  longint unsigned flushes;
  longint unsigned pht_drops;
  longint unsigned btb_drops;
  longint unsigned wait_room[NUM_THREADS];
  longint unsigned wait_slot[NUM_THREADS];
  longint unsigned wait_ftq[NUM_THREADS];
  logic [NUM_THREADS-1:0] running;
  logic [NUM_THREADS-1:0] no_room;
  logic [NUM_THREADS-1:0] no_ftq;

  // Find why a running thread sends nothing
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      running[t] = thread_runs(cfg_i, t[0]) && !fetch_stop_i[t] && !idle_q[t];
      no_room[t] = (ROOM_W'(fq_count[t]) + inflight[t]
                    + ROOM_W'(FETCH_INSTRS - int'(pc_q[t][BLOCK_W-1:2]))) > ROOM_W'(FQ_DEPTH);
      no_ftq[t] = ftq_count[t] >= (FTQ_IDX_W + 1)'(FTQ_DEPTH - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles <= 0;
      fq_empty <= '{default: 0};
      fq_empty_both <= 0;
      sent <= 0;
      sent_killed <= 0;
      responses <= 0;
      discarded <= 0;
      idle_port <= 0;
      redirects_f2 <= 0;
      redirects_f3 <= 0;
      flushes <= 0;
      pht_drops <= 0;
      btb_drops <= 0;
      wait_room <= '{default: 0};
      wait_slot <= '{default: 0};
      wait_ftq <= '{default: 0};
    end else begin
      cycles <= cycles + 1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thread_runs(cfg_i, t[0]) && (fq_count[t] == '0)) fq_empty[t] <= fq_empty[t] + 1;
        if (flush_i[t].valid) flushes <= flushes + 1;
        if (!ifetch_req_valid_o && running[t]) begin
          if (no_room[t]) wait_room[t] <= wait_room[t] + 1;
          else if (!slot_found[t]) wait_slot[t] <= wait_slot[t] + 1;
          else if (no_ftq[t]) wait_ftq[t] <= wait_ftq[t] + 1;
        end
      end
      if ((fq_count[0] == '0) && (fq_count[1] == '0)) fq_empty_both <= fq_empty_both + 1;
      if (accept_f1) sent <= sent + 1;
      if (accept_f1 && kill_f1) sent_killed <= sent_killed + 1;
      if (ifetch_rsp_valid_i) responses <= responses + 1;
      if (rsp_discard) discarded <= discarded + 1;
      if (!ifetch_req_valid_o) idle_port <= idle_port + 1;
      if (redirect_f2) redirects_f2 <= redirects_f2 + 1;
      if (redirect_f3) redirects_f3 <= redirects_f3 + 1;
      pht_drops <= pht_drops + longint'($countones(pht_dropped));
      btb_drops <= btb_drops + longint'($countones(btb_dropped));
    end
  end

  final begin
    if (cycles > 0) begin
      $display("fetch: %0d cycles, fetch queue empty %0d and %0d, both %0d", cycles, fq_empty[0],
               fq_empty[1], fq_empty_both);
      $display("fetch: %0d requests, %0d killed when sent, %0d responses, %0d discarded", sent,
               sent_killed, responses, discarded);
      $display(
          "fetch: %0d cycles without a request, %0d redirects in fetch 2, %0d in fetch 3, %0d flushes",
          idle_port, redirects_f2, redirects_f3, flushes);
      $display("fetch: %0d counter updates and %0d BTB updates dropped", pht_drops, btb_drops);
      for (int t = 0; t < NUM_THREADS; t++) begin
        $display(
            "fetch: thread %0d sent nothing for want of queue room %0d, slot %0d, target queue %0d cycles",
            t, wait_room[t], wait_slot[t], wait_ftq[t]);
      end
    end
  end

endmodule

bind bsm_fetch bsm_fetch_checker u_checker (.*);
