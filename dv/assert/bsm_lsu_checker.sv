// Load/store unit checker

module bsm_lsu_checker
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input config_e                                       cfg_i,
    input flush_t        [NUM_THREADS-1:0]               flush_i,
    input wakeup_t                                       wakeup_o,
    input load_confirm_t                                 load_confirm_o,
    input wb_t                                           wb_o,
    input err_t                                          err_o,
    input logic                                          dmem_req_valid_o,
    input logic                                          dmem_req_ready_i,
    input logic          [  DMEM_ID_W-1:0]               dmem_req_id_o,
    input dmem_op_e                                      dmem_req_op_o,
    input logic                                          dmem_req_hart_o,
    input logic                                          dmem_req_device_o,
    input logic                                          dmem_rsp_valid_i,
    input logic          [  DMEM_ID_W-1:0]               dmem_rsp_id_i,
    input logic                                          access_stop_i,
    input logic          [NUM_THREADS-1:0]               performing_o,
    input logic                                          sq_release_accept,
    input logic                                          sq_release_thread,
    input logic          [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_head,
    input sq_entry_t     [ SQ_ENTRIES-1:0]               sq_entry,
    input logic          [NUM_THREADS-1:0][SQ_CNT_W-1:0] sq_committed,
    input lq_entry_t     [ LQ_ENTRIES-1:0]               lq_entry,
    input logic                                          fwd_forward,
    input logic                                          fwd_partial,
    // verilator lint_off UNUSEDSIGNAL
    input refetch_t                                      refetch_o,
    input lq_entry_t     [NUM_THREADS-1:0]               head_lq_entry,
    input sq_entry_t     [NUM_THREADS-1:0]               head_sq_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [NUM_THREADS-1:0]               mark_pending_o,
    input logic                                          pair_accept,
    input logic                                          pair_sc_fail,
    input logic                                          head_words_agree_i,
    input logic                                          pair_from_sq,
    input logic                                          done_waiting,
    input logic                                          load_sent,
    input logic          [NUM_THREADS-1:0][  LQ_IDX_W:0] order_mark,
    input logic          [NUM_THREADS-1:0][SQ_CNT_W-1:0] sq_free_count,
    input logic          [NUM_THREADS-1:0][SQ_CNT_W-1:0] sq_count,
    input id_entry_t     [   DMEM_IDS-1:0]               id_entry,
    input store_view_t   [NUM_THREADS-1:0][STORE_VIEWS-1:0] store_view_o,
    input logic          [NUM_THREADS-1:0]               sq_drained_o,
    input logic          [NUM_THREADS-1:0]               idle_o,
    input logic          [NUM_THREADS-1:0]               order_pending,
    input logic          [NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_ring_head,
    input logic          [NUM_THREADS-1:0][LQ_CNT_W-1:0] lq_ring_count,
    input logic          [NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_ring_tail,
    input logic          [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_ring_tail,
    input logic          [NUM_THREADS-1:0]               order_searching,
    input logic                                          port_held,
    input id_entry_t                                     port_entry,
    input logic                                          late_valid,
    input id_entry_t                                     late_entry,
    input logic          [NUM_THREADS-1:0]               pair_wait_o,
    input logic          [NUM_THREADS-1:0]               head_present,
    input logic                                          cfg_change,
    input logic                                          pair_fault,
    input err_t                                          pair_report
);

  localparam int MarkValid = LQ_IDX_W;
  localparam int AGE_W = $clog2(DMEM_HIT_LATENCY + 1);

  logic [DMEM_IDS-1:0] outstanding_q;
  logic [DMEM_IDS-1:0][AGE_W-1:0] age_q;
  logic any_flush;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] committed_seen;
  logic [NUM_THREADS-1:0] mark_held;
  logic release_twin_agrees;
  store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0] view_now;
  logic [NUM_THREADS-1:0] drained_now;
  logic [NUM_THREADS-1:0] idle_now;
  logic [LQ_ENTRIES-1:0] lq_answered;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] lq_valid_count;
  logic pair_flush;
  logic pair_diverged;

  assign any_flush = flush_i[0].valid || flush_i[1].valid;

  // Track ids and their age between request and response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      age_q <= '0;
    end else begin
      for (int i = 0; i < DMEM_IDS; i++) begin
        if (age_q[i] != AGE_W'(DMEM_HIT_LATENCY)) age_q[i] <= age_q[i] + 1'b1;
      end
      if (dmem_rsp_valid_i) outstanding_q[dmem_rsp_id_i] <= 1'b0;
      if (dmem_req_valid_o && dmem_req_ready_i) begin
        outstanding_q[dmem_req_id_o] <= 1'b1;
        age_q[dmem_req_id_o] <= AGE_W'(1);
      end
    end
  end

  // Count committed stores per thread
  always_comb begin
    committed_seen = '0;
    for (int s = 0; s < SQ_ENTRIES; s++) begin
      if (sq_entry[s].valid && sq_entry[s].committed) begin
        committed_seen[sq_entry[s].thread] = committed_seen[sq_entry[s].thread] + 1'b1;
      end
    end
  end

  // Data port handshake
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !dmem_req_valid_o);

  a_id_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dmem_req_valid_o && dmem_req_ready_i |-> !outstanding_q[dmem_req_id_o]);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dmem_rsp_valid_i |-> outstanding_q[dmem_rsp_id_i]);

  // The load pipeline takes a response only from its hit stage on, and an
  // earlier one would bypass the forwarding and hold decision of its load.
  a_response_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dmem_rsp_valid_i |-> age_q[dmem_rsp_id_i] == AGE_W'(DMEM_HIT_LATENCY));

  // Perform no access while the mode switch holds them
  a_no_access_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_stop_i |-> performing_o == '0)
  else $error("access performed by thread mask %b while the access stop is set",
                $sampled(performing_o));

  // In redundant mode only thread 0 writes memory or reaches a device
  a_redundant_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dmem_req_valid_o && cfg_i == CFG_REDUNDANT &&
                   (dmem_req_op_o != DOP_LOAD || dmem_req_device_o) |-> !dmem_req_hart_o);

  // Committed stores leave from the head of their partition, in order
  a_release_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sq_release_accept |->
                   sq_entry[sq_head[sq_release_thread]].valid &&
                   sq_entry[sq_head[sq_release_thread]].committed &&
                   dmem_req_op_o == DOP_STORE && !dmem_req_device_o &&
                   dmem_req_hart_o == sq_release_thread);

  a_committed_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_seen == sq_committed);

  // Wakeup, confirm and writeback timing
  a_confirm_follows_spec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wakeup_o.valid && wakeup_o.speculative && !any_flush ##1 !any_flush ##1
                   !any_flush ##1 1'b1 |->
                   load_confirm_o.valid && load_confirm_o.preg == $past(
      wakeup_o.preg, 3
  ));

  a_no_wakeup_before_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wakeup_o.valid && wakeup_o.speculative |=>
                   !(wakeup_o.valid && wakeup_o.preg == $past(
      wakeup_o.preg
  )) ##1 !(wakeup_o.valid && wakeup_o.preg == $past(
      wakeup_o.preg, 2
  )));

  a_write_with_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_confirm_o.valid && load_confirm_o.hit && !any_flush |->
                   wb_o.valid && wb_o.prd == load_confirm_o.preg);

  a_write_with_wakeup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wakeup_o.valid && !wakeup_o.speculative && !any_flush |->
                   wb_o.valid && wb_o.prd == wakeup_o.preg);

  a_error_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   err_o.valid |->
                   err_o.kind inside {ERR_STORE_RESPONSE, ERR_DIVERGENCE, ERR_STORE_RELEASE});

  // Only thread 0 sends stores in redundant mode, each after both copies retired it
  always_comb begin
    sq_entry_t first;
    sq_entry_t second;
    logic [XLEN-1:0] mask;
    first = sq_entry[sq_head[0]];
    second = sq_entry[sq_head[1]];
    mask = strb_bits(first.strb);
    release_twin_agrees = second.valid && second.committed && second.thread &&
        first.addr == second.addr && first.strb == second.strb &&
        (first.data & mask) == (second.data & mask);
  end

  a_redundant_store_thread0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dmem_req_valid_o && cfg_i == CFG_REDUNDANT && dmem_req_op_o == DOP_STORE
                   |-> !dmem_req_hart_o);

  a_redundant_release_agreed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sq_release_accept && cfg_i == CFG_REDUNDANT |-> release_twin_agrees);

  // A pair operation goes to memory once
  a_pair_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pair_accept |->
                   (pair_from_sq ? !head_sq_entry[0].performed && !head_sq_entry[1].performed :
                    !head_lq_entry[0].performed && !head_lq_entry[1].performed));

  // A result of the address stage enters the load pipeline in a cycle in
  // which the port takes no load
  a_done_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_waiting && load_sent));

  // Forward or hold a searched load, never both
  a_forward_or_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fwd_forward && fwd_partial));

  // Find the load-queue entries that a head request still answers, from the
  // port register, the id table or the staged response
  function automatic logic answers(id_entry_t request, int entry);
    return request.kind == REQ_HEAD && !request.from_sq &&
        (int'(request.lq_idx) == entry || (request.pair && int'(request.pair_lq_idx) == entry));
  endfunction

  always_comb begin
    lq_valid_count = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      lq_answered[e] = (port_held && answers(port_entry, e)) ||
          (late_valid && answers(late_entry, e));
      for (int i = 0; i < DMEM_IDS; i++) begin
        if (id_entry[i].valid && answers(id_entry[i], e)) lq_answered[e] = 1'b1;
      end
      if (lq_entry[e].valid) begin
        lq_valid_count[lq_entry[e].thread] = lq_valid_count[lq_entry[e].thread] + 1'b1;
      end
    end
  end

  // A flush keeps a performed entry only while its response is owed, so an
  // entry that waits with no request to answer it would never leave its queue
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_answered
    a_performed_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lq_entry[e].valid && lq_entry[e].performed && lq_entry[e].state == LQ_MISS
                     |-> lq_answered[e])
    else $error("load-queue entry %0d waits for a response that no request owes", e);
  end

  // Both copies of redundant mode leave a flush of the pair with the same
  // load-queue entries, at most the two copies of a kept access
  a_pair_flush_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_i == CFG_REDUNDANT && flush_i[0].kill_all && flush_i[1].kill_all
                   |=> lq_valid_count[0] == lq_valid_count[1])
  else
    $error("pair flush left %0d and %0d load-queue entries", lq_valid_count[0], lq_valid_count[1]);

  // Keep an ordering mark visible until it is delivered or its load is gone
  // or killed
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      mark_held[t] = order_mark[t][MarkValid] &&
          lq_entry[order_mark[t][LQ_IDX_W-1:0]].valid &&
          !is_killed(flush_i, t[0], lq_entry[order_mark[t][LQ_IDX_W-1:0]].br_mask) &&
          !(refetch_o.valid && refetch_o.thread == t[0]);
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_mark
    a_mark_pending_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mark_held[t] |=> mark_pending_o[t]);

    a_mark_pending_delivery :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     refetch_o.valid && refetch_o.thread == t[0] |-> mark_pending_o[t]);
  end

  // Loads wait only for stores that are older than themselves
  //
  // This is sampled on the clock rather than checked immediately, because the
  // entries hold any value before the first reset when the flops start random.
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_hold
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lq_entry[e].valid && lq_entry[e].state == LQ_HOLD
                     |-> ((lq_entry[e].wait_free | lq_entry[e].wait_addr) & ~lq_entry[e].older) == '0);
  end

  // Free at most one store-queue entry per thread and cycle, because the
  // partition head steps by one
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_sq_free
    assert property (@(posedge clk_i) disable iff (!rst_ni) sq_free_count[t] <= SQ_CNT_W'(1))
    else $error("store queue of thread %0d frees %0d entries in one cycle", t, sq_free_count[t]);
  end

  // The registered store views and drain flags equal what the current state gives
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      sq_entry_t view;
      logic [SQ_IDX_W-1:0] view_idx;
      // Count the views from the oldest uncommitted store, one entry apart
      for (int v = 0; v < STORE_VIEWS; v++) begin
        view_idx = SQ_IDX_W'(int'(sq_base(cfg_i, t[0])) +
                             (int'(sq_head[t]) - int'(sq_base(cfg_i, t[0])) +
                              int'(sq_committed[t]) + v) % int'(sq_share(cfg_i, t[0]) == 0 ? 1 :
                                                                 sq_share(cfg_i, t[0])));
        view = sq_entry[view_idx];
        view_now[t][v] = '0;
        view_now[t][v].valid = view.valid && !view.committed &&
            int'(sq_count[t]) - int'(sq_committed[t]) > v;
        view_now[t][v].rob_idx = view.rob_idx;
        view_now[t][v].sq_idx = view_idx;
        view_now[t][v].addr_valid = view.addr_valid;
        view_now[t][v].addr = view.addr;
        view_now[t][v].size = view.size;
        view_now[t][v].data = extract(view.data, view.addr[LANE_OFS_W-1:0], view.size, 1'b1);
      end
      drained_now[t] = sq_committed[t] == '0;
      idle_now[t] = sq_committed[t] == '0;
    end
    for (int i = 0; i < DMEM_IDS; i++) begin
      if (id_entry[i].valid) begin
        idle_now[id_entry[i].thread] = 1'b0;
        if (id_entry[i].kind == REQ_STORE || id_entry[i].from_sq) begin
          drained_now[id_entry[i].thread] = 1'b0;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_flop_views
    for (genvar v = 0; v < STORE_VIEWS; v++) begin : g_view
      a_store_view :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       store_view_o[t][v].valid == view_now[t][v].valid &&
                       (!view_now[t][v].valid || store_view_o[t][v] == view_now[t][v]))
      else $error("store view %0d of thread %0d differs from the store queue", v, t);
    end

    a_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sq_drained_o[t] == drained_now[t] && idle_o[t] == idle_now[t]);

    // The registered tails equal the head plus the count, except in the
    // cycle of a configuration change, which restarts the partitions
    a_lq_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_i == $past(
        cfg_i
    ) |-> lq_ring_tail[t] == LQ_IDX_W'(ring_wrap(
        int'(lq_ring_head[t]) + int'(lq_ring_count[t]),
        int'(lq_base(
            cfg_i, t[0]
        )),
        int'(lq_share(
            cfg_i, t[0]))
    )));

    a_sq_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_i == $past(
        cfg_i
    ) |-> sq_ring_tail[t] == SQ_IDX_W'(ring_wrap(
        int'(sq_head[t]) + int'(sq_count[t]),
        int'(sq_base(
            cfg_i, t[0]
        )),
        int'(sq_share(
            cfg_i, t[0]))
    )));

    // Hold the ordering gate from the cycle in which a hit vector is registered
    a_pending_with_search :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     order_searching[t] |=> mark_pending_o[t] && order_pending[t]);

    // Report a waiting pair operation from a flop, in redundant mode only
    a_pair_wait_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ##1 pair_wait_o[t] == $past(cfg_i == CFG_REDUNDANT && head_present[t]))
    else $error("thread %0d pair wait %b does not follow the head of the cycle before", t,
                pair_wait_o[t]);
  end

  // Check no pair is sent while only one copy waits
  a_pair_sent_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_accept |-> &head_present)
  else $error("pair operation sent while only one copy waited");

  // Check no pair is sent or failed before the reorder buffer found its words equal
  a_pair_words_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_accept || pair_sc_fail |-> head_words_agree_i)
  else $error("pair operation performed before its head words were found equal");

  // Clear the pair fault with every flush that removes a copy, and raise no
  // divergence report from a pair check of that cycle
  assign pair_flush = cfg_change || flush_i[0].kill_all || flush_i[1].kill_all;
  assign pair_diverged = pair_report.valid && pair_report.kind == ERR_DIVERGENCE;

  a_pair_fault_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_flush |=> !pair_fault)
  else $error("pair fault held across a flush that removed a copy");

  a_pair_report_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_flush && !pair_diverged |=> !pair_diverged)
  else $error("divergence reported from a pair check that a flush removed");

  c_pair_wait_one_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $onehot(pair_wait_o));

endmodule

bind bsm_lsu bsm_lsu_checker u_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .flush_i,
    .wakeup_o,
    .load_confirm_o,
    .wb_o,
    .err_o,
    .dmem_req_valid_o,
    .dmem_req_ready_i,
    .dmem_req_id_o,
    .dmem_req_op_o,
    .dmem_req_hart_o,
    .dmem_req_device_o,
    .dmem_rsp_valid_i,
    .dmem_rsp_id_i,
    .access_stop_i,
    .performing_o,
    .sq_release_accept,
    .sq_release_thread,
    .sq_head,
    .sq_entry,
    .sq_committed(u_sq.committed_q),
    .lq_entry,
    .fwd_forward(u_load.fwd_forward),
    .fwd_partial(u_load.fwd_partial),
    .refetch_o,
    .head_lq_entry,
    .head_sq_entry,
    .mark_pending_o,
    .pair_accept(perform_valid && perform_pair),
    .pair_sc_fail(u_pair.sc_fail_o),
    .head_words_agree_i,
    .pair_from_sq(sq_device_accept),
    .done_waiting(u_load.done_q.valid),
    .load_sent(load_sent),
    .order_mark(u_order.mark_q),
    .sq_free_count(u_sq.free_count),
    .sq_count(u_sq.count_q),
    .id_entry(u_ids.entry_q),
    .store_view_o,
    .sq_drained_o,
    .idle_o,
    .order_pending(u_order.pending_q),
    .order_searching(u_order.searching),
    .lq_ring_head(u_lq.u_ring.head_q),
    .lq_ring_count(u_lq.u_ring.count_q),
    .lq_ring_tail({u_lq.u_ring.alloc_idx_q[1][0], u_lq.u_ring.alloc_idx_q[0][0]}),
    .sq_ring_tail({u_sq.u_ring.alloc_idx_q[1][0], u_sq.u_ring.alloc_idx_q[0][0]}),
    .port_held(u_port.req_q.valid),
    .port_entry(id_alloc_entry),
    .late_valid(u_wb.late_valid_q),
    .late_entry(u_wb.late_entry_q),
    .pair_wait_o,
    .head_present(u_pair.present),
    .cfg_change,
    .pair_fault(u_pair.pair_fault_q),
    .pair_report(u_pair.own_err_q)
);
