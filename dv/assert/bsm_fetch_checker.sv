// Fetch unit assertions

module bsm_fetch_checker
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned ROOM_W = FQ_CNT_W + 2
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input config_e                                       cfg_i,
    input logic      [ NUM_THREADS-1:0]                  fetch_stop_i,
    input logic      [ NUM_THREADS-1:0][   ICOUNT_W-1:0] icount_i,
    input logic                                          ifetch_req_valid_o,
    input logic                                          ifetch_req_ready_i,
    input logic      [        XLEN-1:0]                  ifetch_req_addr_o,
    input logic      [ IFETCH_ID_W-1:0]                  ifetch_req_id_o,
    input logic                                          ifetch_rsp_valid_i,
    input logic      [ IFETCH_ID_W-1:0]                  ifetch_rsp_id_i,
    input logic      [ NUM_THREADS-1:0][GROUP_CNT_W-1:0] fq_pop_i,
    input logic      [ NUM_THREADS-1:0][   FQ_CNT_W-1:0] fq_count,
    input fq_entry_t [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] fq_head_o,
    input logic                                          live_f3,
    input logic      [ BLOCK_CNT_W-1:0]                  write_count_f3,
    input fq_entry_t [FETCH_INSTRS-1:0]                  write_entry_f3,
    input logic      [ NUM_THREADS-1:0][    FTQ_IDX_W:0] ftq_count,
    input logic      [ NUM_THREADS-1:0][             1:0] ftq_room_q,
    input logic      [ NUM_THREADS-1:0]                  alloc_f2,
    input logic      [ NUM_THREADS-1:0][     ROOM_W-1:0] inflight,
    input flush_t    [ NUM_THREADS-1:0]                  flush_i,
    input logic                                          load_rq,
    input logic                                          load_thread_rq,
    input logic      [      SLOT_W-1:0]                  load_slot_rq,
    input request_t                                      load_req_rq,
    input logic                                          load_dropped_rq,
    input logic                                          drop_rq,
    input logic                                          drop_thread_rq,
    input logic      [      SLOT_W-1:0]                  drop_slot_rq,
    input logic      [ NUM_THREADS-1:0]                  idle,
    input logic                                          valid_f1,
    input logic                                          thread_f1,
    input logic                                          kill_f1,
    input logic                                          redirect_f2,
    input logic                                          redirect_f3,
    input logic                                          valid_f3,
    input logic                                          thread_f3,
    input logic      [      SLOT_W-1:0]                  slot_f3,
    input request_t                                      req_f3,
    input logic                                          rsp_discard,
    input logic      [ NUM_RESOLVE-1:0]                  pht_push,
    input logic      [ NUM_RESOLVE-1:0]                  btb_train,
    input logic      [ NUM_RESOLVE-1:0]                  train_thread,
    input logic      [ NUM_RESOLVE-1:0]                  pht_dropped,
    input logic      [             2:0]                  btb_dropped,
    input logic                                          fix_push,
    input logic                                          fix_thread
);

  localparam int unsigned IDS = 1 << IFETCH_ID_W;
  localparam int unsigned ID_CNT_W = $clog2(IDS + 1);
  localparam int unsigned SLOT_IDS = 1 << IFETCH_SLOT_W;

  // Request in flight of the order model
  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [XLEN-1:0]   pc;
  } order_t;

  logic   [          IDS-1:0]               outstanding_q;
  logic   [     ID_CNT_W-1:0]               outstanding_count;
  logic   [  NUM_THREADS-1:0][ID_CNT_W-1:0] thread_count;
  logic   [  NUM_THREADS-1:0][ID_CNT_W-1:0] sequential_count;
  logic   [IFETCH_SLOT_W-1:0]               req_slot;
  logic                                     req_thread;
  logic                                     redundant;
  order_t                                   order_q           [NUM_THREADS][$];
  logic                                     order_error;

  assign req_slot   = ifetch_req_id_o[IFETCH_SLOT_W-1:0];
  assign req_thread = ifetch_req_id_o[IFETCH_SLOT_W];
  assign redundant  = (cfg_i == CFG_REDUNDANT);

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
    thread_count = '0;
    sequential_count = '0;
    for (int i = 0; i < IDS; i++) begin
      outstanding_count = outstanding_count + ID_CNT_W'(outstanding_q[i]);
      thread_count[i/SLOT_IDS] = thread_count[i/SLOT_IDS] + ID_CNT_W'(outstanding_q[i]);
      if ((i % SLOT_IDS) < SEQ_SLOTS) begin
        sequential_count[i/SLOT_IDS] = sequential_count[i/SLOT_IDS] + ID_CNT_W'(outstanding_q[i]);
      end
    end
  end

  // Follow the live requests of each thread in load order, and check that
  // fetch 3 takes them in that order. A kill empties the thread, and a
  // dropped guess is the youngest request.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) order_q[t].delete();
      order_error <= 1'b0;
    end else begin
      order_error <= 1'b0;
      if (valid_f3) begin
        if (order_q[thread_f3].size() == 0) begin
          order_error <= 1'b1;
        end else begin
          if ((order_q[thread_f3][0].slot != slot_f3) || (order_q[thread_f3][0].pc != req_f3.pc)) begin
            order_error <= 1'b1;
          end
          void'(order_q[thread_f3].pop_front());
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_i[t].valid || (redirect_f3 && (thread_f3 == t[0]))) begin
          order_q[t].delete();
        end
      end
      if (drop_rq) begin
        if ((order_q[drop_thread_rq].size() == 0)
            || (order_q[drop_thread_rq][$].slot != drop_slot_rq)) begin
          order_error <= 1'b1;
        end else begin
          void'(order_q[drop_thread_rq].pop_back());
        end
      end
      if (load_rq && !load_dropped_rq) begin
        order_q[load_thread_rq].push_back('{slot: load_slot_rq, pc: load_req_rq.pc});
      end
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
    ifetch_req_valid_o && ifetch_req_ready_i
    |-> !outstanding_q[ifetch_req_id_o] && (int'(req_slot) < IFETCH_SLOTS));

  a_restart_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_rq && (load_slot_rq >= SLOT_W'(IFETCH_RESTART_SLOT)) |-> load_req_rq.restart);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_rsp_valid_i |-> outstanding_q[ifetch_rsp_id_i]);

  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_count <= ID_CNT_W'(IFETCH_MAX_OUTSTANDING));

  // Request stage
  a_stopped_thread_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_rq |-> thread_runs(
      cfg_i, load_thread_rq
  ) && !fetch_stop_i[load_thread_rq]);

  a_load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_rq |-> !ifetch_req_valid_o || ifetch_req_ready_i);

  a_room_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_rq && !flush_i[load_thread_rq].valid
    |-> (ROOM_W'(fq_count[load_thread_rq]) + inflight[load_thread_rq] + ROOM_W'(FETCH_INSTRS))
        <= ROOM_W'(FQ_DEPTH));

  a_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_error);

  // Predictor
  a_predict_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_f1 |-> thread_runs(
      cfg_i, thread_f1
  ) && !fetch_stop_i[thread_f1] && !idle[thread_f1]);

  // Training in redundant mode comes from thread 0 alone
  for (genvar k = 0; k < NUM_RESOLVE; k++) begin : g_train
    a_redundant_train_t0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      redundant && (pht_push[k] || btb_train[k]) |-> !train_thread[k]);
  end

  a_redundant_fix_t0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redundant && fix_push |-> !fix_thread);

  // BTB updates are never lost
  a_btb_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btb_dropped == '0);

  // Queue invariants and outstanding limits of each thread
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

    a_ftq_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_room_q[t] == {ftq_count[t] < (FTQ_IDX_W + 1)'(FTQ_DEPTH - 1),
                        ftq_count[t] < (FTQ_IDX_W + 1)'(FTQ_DEPTH)});

    // The target queue enables its writes by the allocation alone
    a_ftq_alloc_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_f2[t] |-> !flush_i[t].valid && !(redirect_f3 && (thread_f3 == t[0])));

    a_thread_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      thread_count[t] <= ID_CNT_W'(IFETCH_SLOTS));

    a_sequential_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sequential_count[t] <= ID_CNT_W'(IFETCH_MAX_SEQUENTIAL));
  end

  // Mirror each fetch queue in order. The head entries and the count must
  // match it in every cycle, whatever the split between head and body.
  fq_entry_t fq_model    [NUM_THREADS][$];
  logic      fq_mismatch;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) fq_model[t].delete();
      fq_mismatch <= 1'b0;
    end else begin
      fq_mismatch <= 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        // Compare the outputs with the model of the last edge
        if (int'(fq_count[t]) != fq_model[t].size()) fq_mismatch <= 1'b1;
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if ((k < fq_model[t].size()) && (fq_head_o[t][k] != fq_model[t][k])) fq_mismatch <= 1'b1;
        end

        // Apply this cycle's write and pop
        if (flush_i[t].valid) begin
          fq_model[t].delete();
        end else begin
          if (live_f3 && (thread_f3 == t[0])) begin
            for (int k = 0; k < int'(write_count_f3); k++) fq_model[t].push_back(write_entry_f3[k]);
          end
          for (int p = 0; p < int'(fq_pop_i[t]); p++) begin
            if (fq_model[t].size() > 0) void'(fq_model[t].pop_front());
          end
        end
      end
    end
  end

  a_fq_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fq_mismatch);

  // Count where fetch cycles go, for the end-of-run report
  longint unsigned cycles;
  longint unsigned fq_empty[NUM_THREADS];
  longint unsigned fq_empty_both;
  longint unsigned sent;
  longint unsigned loaded_killed;
  longint unsigned responses;
  longint unsigned discarded;
  longint unsigned idle_port;
  longint unsigned predictions;
  longint unsigned redirects_f2;
  longint unsigned redirects_f3;
  longint unsigned guesses_dropped;
  longint unsigned flushes;
  longint unsigned pht_drops;
  longint unsigned btb_drops;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles <= 0;
      fq_empty <= '{default: 0};
      fq_empty_both <= 0;
      sent <= 0;
      loaded_killed <= 0;
      responses <= 0;
      discarded <= 0;
      idle_port <= 0;
      predictions <= 0;
      redirects_f2 <= 0;
      redirects_f3 <= 0;
      guesses_dropped <= 0;
      flushes <= 0;
      pht_drops <= 0;
      btb_drops <= 0;
    end else begin
      cycles <= cycles + 1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thread_runs(cfg_i, t[0]) && (fq_count[t] == '0)) fq_empty[t] <= fq_empty[t] + 1;
        if (flush_i[t].valid) flushes <= flushes + 1;
      end
      if ((fq_count[0] == '0) && (fq_count[1] == '0)) fq_empty_both <= fq_empty_both + 1;
      if (ifetch_req_valid_o && ifetch_req_ready_i) sent <= sent + 1;
      if (load_rq && load_dropped_rq) loaded_killed <= loaded_killed + 1;
      if (ifetch_rsp_valid_i) responses <= responses + 1;
      if (rsp_discard) discarded <= discarded + 1;
      if (!ifetch_req_valid_o) idle_port <= idle_port + 1;
      if (valid_f1 && !kill_f1) predictions <= predictions + 1;
      if (redirect_f2) redirects_f2 <= redirects_f2 + 1;
      if (redirect_f3) redirects_f3 <= redirects_f3 + 1;
      if (drop_rq) guesses_dropped <= guesses_dropped + 1;
      pht_drops <= pht_drops + longint'($countones(pht_dropped));
      btb_drops <= btb_drops + longint'($countones(btb_dropped));
    end
  end

  final begin
    if (cycles > 0) begin
      $display("fetch: %0d cycles, fetch queue empty %0d and %0d, both %0d", cycles, fq_empty[0],
               fq_empty[1], fq_empty_both);
      $display(
          "fetch: %0d requests, %0d killed when loaded, %0d guesses killed, %0d responses, %0d discarded",
          sent, loaded_killed, guesses_dropped, responses, discarded);
      $display("fetch: %0d predictions, %0d redirects in fetch 2, %0d in fetch 3, %0d flushes",
               predictions, redirects_f2, redirects_f3, flushes);
      $display("fetch: %0d cycles without a request", idle_port);
      $display("fetch: %0d counter updates and %0d BTB updates dropped", pht_drops, btb_drops);
    end
  end

endmodule

bind bsm_fetch bsm_fetch_checker u_checker (
    .fix_push  (btb_push[0]),
    .fix_thread(fix_q.thread),
    .*
);
