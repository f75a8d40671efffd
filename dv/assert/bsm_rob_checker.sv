// Reorder buffer assertions

module bsm_rob_checker
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input logic                                                             clk_i,
    input logic                                                             rst_ni,
    input config_e                                                          cfg_i,
    input rob_dispatch_t [ GROUP_WIDTH-1:0]                                 dispatch_i,
    input logic          [ NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] alloc_idx_o,
    input logic          [ NUM_THREADS-1:0][  ROB_CNT_W-1:0]                free_count_o,
    input logic          [ NUM_THREADS-1:0][  ROB_IDX_W-1:0]                head_idx_o,
    input complete_t     [NUM_COMPLETE-1:0]                                 complete_i,
    input store_view_t   [ NUM_THREADS-1:0][STORE_VIEWS-1:0]                store_view_i,
    input flush_t        [ NUM_THREADS-1:0]                                 flush_i,
    input logic          [ NUM_THREADS-1:0]                                 flush_keep_i,
    input logic          [ NUM_THREADS-1:0]                                 performing_i,
    input logic          [ NUM_THREADS-1:0]                                 performed_pending_i,
    input logic          [ NUM_THREADS-1:0]                                 irq_pending_i,
    input logic          [ NUM_THREADS-1:0]                                 irq_block_i,
    input logic          [ NUM_THREADS-1:0]                                 pair_wait_i,
    input retire_t       [ NUM_THREADS-1:0][GROUP_WIDTH-1:0]                retire_o,
    input trap_req_t     [ NUM_THREADS-1:0]                                 trap_req_o,
    input tflush_req_t   [ NUM_THREADS-1:0]                                 tflush_req_o,
    input err_t                                                             err_o,
    input logic          [ NUM_THREADS-1:0][       XLEN-1:0]                arch_pc_o,
    input logic          [ NUM_THREADS-1:0]                                 arch_pc_known,
    input logic          [ NUM_THREADS-1:0][ ROB_BANK_W-1:0]                head_bank,
    input logic          [ NUM_THREADS-1:0][  ROB_IDX_W-1:0]                window_head,
    input logic          [ NUM_THREADS-1:0]                                 head_valid,
    input logic          [ NUM_THREADS-1:0]                                 head_complete,
    input logic          [ ROB_ENTRIES-1:0]                                 entry_valid,
    input refetch_t                                                         refetch_i,
    input br_clear_t     [             1:0]                                 br_clear_i,
    input config_e                                                          cfg_q,
    input logic          [ NUM_THREADS-1:0][  ROB_IDX_W-1:0]                tail_q,
    input logic          [ NUM_THREADS-1:0][ ROB_BANK_W-1:0]                tail_bank_q,
    input rob_entry_t    [ ROB_ENTRIES-1:0]                                 entries,
    input logic          [ ROB_ENTRIES-1:0]                                 dispatch_write,
    input logic          [ ROB_ENTRIES-1:0]                                 info_write,
    input logic          [ ROB_ENTRIES-1:0]                                 next_pc_write,
    input logic          [ ROB_ENTRIES-1:0]                                 result_write,
    input store_outcome_t [STORE_VIEWS-1:0]                                 store_outcome,
    input logic          [ GROUP_WIDTH-1:0][STORE_VIEWS-1:0]                store_match,
    input logic          [ NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] slot_rob_idx,
    input logic          [ NUM_THREADS-1:0][GROUP_WIDTH-1:0][ SQ_IDX_W-1:0] slot_sq_idx,
    input logic          [ NUM_THREADS-1:0]                                 kept,
    input logic          [ NUM_THREADS-1:0]                                 retire_stop
);

  logic [ROB_ENTRIES-1:0] retired_q;
  logic [ROB_ENTRIES-1:0] retiring;
  logic [ROB_ENTRIES-1:0] dispatching;
  logic                   diverged_q;
  logic                   any_flush;

  // Mark entries between retirement and the next dispatch
  always_comb begin
    retiring = '0;
    dispatching = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (retire_o[t][j].valid) retiring[retire_o[t][j].rob_idx] = 1'b1;
      end
    end
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (dispatch_i[k].valid) dispatching[dispatch_i[k].rob_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) retired_q <= '0;
    else retired_q <= (retired_q | retiring) & ~dispatching;
  end

  // Check no entry retires twice
  for (genvar e = 0; e < ROB_ENTRIES; e++) begin : g_entry
    a_retire_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retiring[e] |-> !retired_q[e])
    else $error("entry %0d retired twice", e);

    a_retire_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retiring[e] |-> entry_valid[e])
    else $error("entry %0d retired while not valid", e);
  end

  // Check per-thread program order
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_head_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_o[t][0].valid |-> retire_o[t][0].rob_idx == head_idx_o[t])
    else $error("thread %0d retired away from its head", t);

    a_head_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ROB_BANKS == 1 || head_bank[t] == rob_bank(
        window_head[t]
    ))
    else $error("thread %0d head bank %0d, head index %0d", t, head_bank[t], window_head[t]);

    a_arch_pc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_o[t][0].valid && arch_pc_known[t] |-> retire_o[t][0].pc == arch_pc_o[t])
    else
      $error("thread %0d retired pc %h, architectural pc %h", t, retire_o[t][0].pc, arch_pc_o[t]);

    a_free_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_o[t] <= rob_share(
        cfg_i, t[0]
    ))
    else $error("thread %0d free count above its share", t);

    a_trap_no_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trap_req_o[t].valid && !trap_req_o[t].is_interrupt |-> !retire_o[t][0].valid)
    else $error("thread %0d retired a trapping instruction", t);

    a_trap_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trap_req_o[t].valid |-> tflush_req_o[t].valid && tflush_req_o[t].reason == TFLUSH_TRAP)
    else $error("thread %0d trap without its flush request", t);

    for (genvar j = 1; j < GROUP_WIDTH; j++) begin : g_slot
      a_contiguous :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_o[t][j].valid |-> retire_o[t][j-1].valid)
      else $error("thread %0d slot %0d retired after an empty slot", t, j);

      a_next_index :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_o[t][j].valid |-> retire_o[t][j].rob_idx == rob_wrap_add(
          retire_o[t][j-1].rob_idx, ROB_CNT_W'(1), rob_base(cfg_i, t[0]), rob_share(cfg_i, t[0])
      ))
      else $error("thread %0d slot %0d out of order", t, j);

      a_pc_chain :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_o[t][j].valid |-> retire_o[t][j].pc == retire_o[t][j-1].next_pc)
      else $error("thread %0d slot %0d pc breaks the chain", t, j);
    end

    // Check the store that retires is the one the store queue shows
    for (genvar j = 0; j < GROUP_WIDTH; j++) begin : g_store
      a_store_view :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_o[t][j].valid && retire_o[t][j].is_store |->
          store_view_i[t][0].valid && store_view_i[t][0].rob_idx == retire_o[t][j].rob_idx &&
          store_view_i[t][0].sq_idx == retire_o[t][j].sq_idx)
      else $error("thread %0d retired a store the oldest store view does not show", t);
    end

    a_one_store :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        {retire_o[t][0].valid && retire_o[t][0].is_store,
                    retire_o[t][1].valid && retire_o[t][1].is_store,
                    retire_o[t][2].valid && retire_o[t][2].is_store}
    ) <= 1)
    else $error("thread %0d retired two stores in a cycle", t);
  end

  // Keep the store views of the cycle before, which the registered store outcomes compared
  store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0] store_view_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) store_view_q <= '0;
    else store_view_q <= store_view_i;
  end

  // Find whether one view pair names both copies' stores, and how its fields compare
  function automatic logic [1:0] views_named(store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0] views,
                                             logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_idx,
                                             logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_idx);
    logic [1:0] found;
    found = '0;
    for (int v = 0; v < STORE_VIEWS; v++) begin
      if (views[0][v].valid && views[0][v].addr_valid && views[1][v].valid &&
          views[1][v].addr_valid && views[0][v].rob_idx == rob_idx[0] &&
          views[1][v].rob_idx == rob_idx[1] && views[0][v].sq_idx == sq_idx[0] &&
          views[1][v].sq_idx == sq_idx[1]) begin
        if (views[0][v].addr == views[1][v].addr && views[0][v].size == views[1][v].size &&
            views[0][v].data == views[1][v].data) begin
          found[0] = 1'b1;
        end else begin
          found[1] = 1'b1;
        end
      end
    end
    return found;
  endfunction

  logic [GROUP_WIDTH-1:0] pair_store_retire;
  logic [GROUP_WIDTH-1:0] pair_store_agreed;
  logic [GROUP_WIDTH-1:0] pair_store_second;
  logic [GROUP_WIDTH-1:0] slot_store_differed;
  logic [STORE_VIEWS-1:0] outcome_differs;
  logic store_divergence;
  logic [1:0] divergence_slot;

  always_comb begin
    for (int j = 0; j < GROUP_WIDTH; j++) begin
      logic [1:0] found;
      pair_store_retire[j] = cfg_i == CFG_REDUNDANT && retire_o[0][j].valid &&
          retire_o[0][j].is_store;
      found = views_named(store_view_q, {retire_o[1][j].rob_idx, retire_o[0][j].rob_idx},
                          {retire_o[1][j].sq_idx, retire_o[0][j].sq_idx});
      pair_store_agreed[j] = found[0] && !found[1];
      pair_store_second[j] = store_view_q[0][1].valid &&
          store_view_q[0][1].rob_idx == retire_o[0][j].rob_idx;
      found = views_named(store_view_q, {slot_rob_idx[1][j], slot_rob_idx[0][j]},
                          {slot_sq_idx[1][j], slot_sq_idx[0][j]});
      slot_store_differed[j] = found[1];
    end
    for (int v = 0; v < STORE_VIEWS; v++) outcome_differs[v] = !store_outcome[v].equal;
    store_divergence = err_o.valid && err_o.kind == ERR_DIVERGENCE &&
        err_o.syndrome[SYND_DIV_STORE_BIT];
    divergence_slot = err_o.syndrome[SYND_DIV_SLOT_LSB+:2];
  end

  // Check a store pair retires only on the comparison of its own two stores, made from the
  // views of the cycle before
  for (genvar j = 0; j < GROUP_WIDTH; j++) begin : g_store_outcome
    a_store_outcome_named :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair_store_retire[j] |-> pair_store_agreed[j])
    else
      $error("store pair in slot %0d retired without an agreeing outcome for entries %0d and %0d",
             j, retire_o[0][j].rob_idx, retire_o[1][j].rob_idx);

    a_store_outcome_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(store_match[j]))
    else $error("slot %0d matched more than one store outcome", j);

    c_store_second_view :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        pair_store_retire[j] && pair_store_second[j]);
  end

  // Check a store divergence comes only from an outcome that names the slot's stores and
  // found them different. A store without such an outcome waits.
  a_store_divergence_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_divergence |-> divergence_slot < 2'(GROUP_WIDTH) &&
      slot_store_differed[divergence_slot] &&
      (store_match[divergence_slot] & outcome_differs) != '0)
  else $error("store divergence in slot %0d without a differing outcome for its stores",
              divergence_slot);

  c_store_pairs_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      |pair_store_retire ##1 |pair_store_retire);

  // Check one thread retires per cycle in split mode
  a_split_one_thread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i != CFG_REDUNDANT |-> !(retire_o[0][0].valid && retire_o[1][0].valid))
  else $error("both threads retired in one cycle in split mode");

  // Check both copies of a pair retire and trap together
  for (genvar j = 0; j < GROUP_WIDTH; j++) begin : g_pair
    a_pair_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cfg_i == CFG_REDUNDANT |-> retire_o[0][j].valid == retire_o[1][j].valid)
    else $error("pair slot %0d retired in one copy only", j);

    a_pair_pc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cfg_i == CFG_REDUNDANT && retire_o[0][j].valid |-> retire_o[0][j].pc == retire_o[1][j].pc)
    else $error("pair slot %0d retired pc %h and %h", j, retire_o[0][j].pc, retire_o[1][j].pc);
  end

  a_pair_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i == CFG_REDUNDANT && (trap_req_o[0].valid || trap_req_o[1].valid) |->
      trap_req_o[0].valid && trap_req_o[1].valid && trap_req_o[0].cause == trap_req_o[1].cause &&
      trap_req_o[0].is_interrupt == trap_req_o[1].is_interrupt)
  else $error("pair trap raised in one copy or with two causes");

  a_pair_trap_epc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i == CFG_REDUNDANT && trap_req_o[0].valid && trap_req_o[1].valid |->
      trap_req_o[0].epc == trap_req_o[1].epc)
  else $error("pair trap with epc %h and %h", trap_req_o[0].epc, trap_req_o[1].epc);

  // Cover a pair interrupt taken while one copy of the head is still incomplete
  c_pair_irq_complete_differs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i == CFG_REDUNDANT && trap_req_o[0].valid && trap_req_o[0].is_interrupt &&
      &head_valid && head_complete[0] != head_complete[1]);

  // Find the threads that perform an access now, and those whose architectural PC a broadcast
  // moves. A pair counts both copies for either.
  logic [NUM_THREADS-1:0] pc_moving;
  logic [NUM_THREADS-1:0] performing_now;
  logic [NUM_THREADS-1:0] moving_now;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pc_moving[t] = flush_i[t].valid && flush_i[t].kill_all && flush_i[t].redirect &&
          !flush_keep_i[t];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      performing_now[t] = cfg_i == CFG_REDUNDANT ? |performing_i : performing_i[t];
      moving_now[t] = cfg_i == CFG_REDUNDANT ? |pc_moving : pc_moving[t];
    end
  end

  // Check no interrupt meets a performed access or a moving architectural PC
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_irq_hold
    a_irq_performing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        performing_now[t] |-> !(trap_req_o[t].valid && trap_req_o[t].is_interrupt))
    else $error("thread %0d took an interrupt in the cycle its access was performed", t);

    a_irq_pc_moving :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        moving_now[t] |-> !(trap_req_o[t].valid && trap_req_o[t].is_interrupt))
    else $error("thread %0d took an interrupt while a broadcast moved its architectural pc", t);

    a_pc_moving_no_retire :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pc_moving[t] |-> !retire_o[t][0].valid)
    else $error("thread %0d retired while a broadcast moved its architectural pc", t);
  end

  // Find the retirements of a performed access that meet an interrupt pending and enabled. A
  // kept AMO is left out, because it retires without a refetch to leave to the next cycle.
  logic [NUM_THREADS-1:0] kill_now;
  logic [NUM_THREADS-1:0] access_irq;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_now[t] = flush_i[t].valid && flush_i[t].kill_all;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      access_irq[t] = retire_o[t][0].valid && !(kept[t] && retire_o[t][0].fu == FU_AMO) &&
          (cfg_q == CFG_REDUNDANT ?
           |performed_pending_i && &irq_pending_i && !(|irq_block_i) && !(|kill_now) :
           performed_pending_i[t] && irq_pending_i[t] && !irq_block_i[t] && !kill_now[t]);
    end
  end

  // Check the head stays on a performed access that retired with an interrupt pending, so that
  // the load/store unit starts no younger access before the interrupt is decided
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_irq_access
    a_irq_after_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        access_irq[t] && cfg_i == cfg_q |=> head_idx_o[t] == $past(retire_o[t][0].rob_idx))
    else $error("thread %0d moved its head past a performed access with an interrupt pending", t);
  end

  // Check nothing retires from a divergence report until the next flush
  assign any_flush = (flush_i[0].valid && flush_i[0].kind != FLUSH_BRANCH) ||
      (flush_i[1].valid && flush_i[1].kind != FLUSH_BRANCH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) diverged_q <= 1'b0;
    else if (any_flush) diverged_q <= 1'b0;
    else if (err_o.valid && err_o.kind == ERR_DIVERGENCE) diverged_q <= 1'b1;
  end

  // The pairs ahead of a divergent pair may retire in the cycle of its report
  a_divergence_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      diverged_q |-> !retire_o[0][0].valid && !retire_o[1][0].valid)
  else $error("retirement after a divergence report");

  a_divergent_pair_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_o.valid && err_o.kind == ERR_DIVERGENCE |->
      !retire_o[0][err_o.syndrome[SYND_DIV_SLOT_LSB+:2]].valid &&
      !retire_o[1][err_o.syndrome[SYND_DIV_SLOT_LSB+:2]].valid)
  else $error("a divergent pair retired");

  // Find a pair whose valid, unmarked and parity-clean heads differ in PC or instruction word.
  // A kept head retires from its copy and is left out.
  localparam int unsigned HEAD_DIFF_CYCLES = 8;
  logic [NUM_THREADS-1:0] head_clean;
  logic heads_differ;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_entry_t head;
      head = entries[window_head[t]];
      head_clean[t] = entry_valid[window_head[t]] && !kept[t] && !head.result.refetch &&
          !(refetch_i.valid && refetch_i.thread == t[0] && refetch_i.rob_idx == window_head[t]) &&
          !(^{head.info.retire, head.info_parity}) && !(^{head.info.br_mask, head.br_mask_parity}) &&
          !(^{head.next_pc, head.next_pc_parity}) && !(^{head.result, head.result_parity});
    end
    heads_differ = cfg_q == CFG_REDUNDANT && &head_clean &&
        (entries[window_head[0]].info.retire.pc != entries[window_head[1]].info.retire.pc ||
         entries[window_head[0]].info.retire.instr != entries[window_head[1]].info.retire.instr);
  end

  // Check such a pair is flushed within a few cycles, complete or not, unless retirement is
  // stopped. The bound covers the compare and retire stages, a reread bubble, the recovery
  // request and its broadcast.
  a_head_pair_differs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      heads_differ |-> ##[1:HEAD_DIFF_CYCLES] !heads_differ || |retire_stop)
  else
    $error("pair heads %0d and %0d differ in pc or word and were not flushed", window_head[0],
           window_head[1]);

  c_head_pair_differs_incomplete :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      heads_differ && entries[window_head[0]].result.complete !=
      entries[window_head[1]].result.complete);

  // Find a pair whose heads agree on PC and word while one copy is complete and the other waits
  // in the load/store unit as a pair operation that is not performed
  logic head_waits_alone;

  always_comb begin
    logic [NUM_THREADS-1:0] complete;
    for (int t = 0; t < NUM_THREADS; t++) complete[t] = entries[window_head[t]].result.complete;
    head_waits_alone = cfg_q == CFG_REDUNDANT && &head_clean && !heads_differ &&
        !(|performed_pending_i) &&
        ((complete[0] && !complete[1] && pair_wait_i[1]) ||
         (complete[1] && !complete[0] && pair_wait_i[0]));
  end

  // Check such a pair is flushed within the same bound as a pair that differs
  a_head_pair_waits_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_waits_alone |-> ##[1:HEAD_DIFF_CYCLES] !head_waits_alone || |retire_stop)
  else
    $error("pair heads %0d and %0d: one copy complete, the other waits as a pair operation",
           window_head[0], window_head[1]);

  c_head_pair_waits_alone :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_waits_alone);

  // Check a kept pair is never reported as divergent, because it retires from its copies
  a_kept_pair_not_compared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_q == CFG_REDUNDANT && &kept |-> !(err_o.valid && err_o.kind == ERR_DIVERGENCE))
  else $error("kept pair reported as divergent");

  // Check dispatch takes the reported indices
  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_dispatch
    a_dispatch_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_i[k].valid |-> dispatch_i[k].rob_idx == alloc_idx_o[dispatch_i[k].thread][k])
    else $error("dispatch slot %0d wrote an index that was not offered", k);

    // Dispersal has already taken this cycle's releases off the dispatched mask
    a_dispatch_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_i[k].valid |->
        mask_cleared(br_clear_i, dispatch_i[k].thread, dispatch_i[k].br_mask) == dispatch_i[k].br_mask)
    else $error("dispatch slot %0d carries a checkpoint bit released in its cycle", k);
  end

  // Find the writers of each entry from the ports alone
  logic [ROB_ENTRIES-1:0] dispatch_hit;
  logic [ROB_ENTRIES-1:0] complete_hit;
  logic [ROB_ENTRIES-1:0] refetch_hit;
  logic [ROB_ENTRIES-1:0] release_hit;

  always_comb begin
    logic owner;
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      owner = cfg_q != CFG_SPLIT_PARKED && e >= ROB_ENTRIES / 2;
      dispatch_hit[e] = 1'b0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (dispatch_i[k].valid && !flush_i[dispatch_i[k].thread].valid && cfg_i == cfg_q &&
            dispatch_i[k].rob_idx == ROB_IDX_W'(e)) begin
          dispatch_hit[e] = 1'b1;
        end
      end
      complete_hit[e] = 1'b0;
      for (int p = 0; p < NUM_COMPLETE; p++) begin
        if (complete_i[p].valid && complete_i[p].rob_idx == ROB_IDX_W'(e)) complete_hit[e] = 1'b1;
      end
      refetch_hit[e] = refetch_i.valid && refetch_i.rob_idx == ROB_IDX_W'(e);
      release_hit[e] = 1'b0;
      for (int c = 0; c < 2; c++) begin
        if (br_clear_i[c].thread == owner && |(br_clear_i[c].mask & entries[e].info.br_mask)) begin
          release_hit[e] = 1'b1;
        end
      end
    end
  end

  // Check each entry's payload flops load only when a writer addresses the entry
  for (genvar e = 0; e < ROB_ENTRIES; e++) begin : g_payload
    a_dispatch_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_write[e] == dispatch_hit[e])
    else $error("entry %0d dispatch write %b, dispatch addressed it %b", e, dispatch_write[e],
                dispatch_hit[e]);

    a_info_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        info_write[e] |-> dispatch_hit[e] || release_hit[e])
    else $error("entry %0d info written with no dispatch or release", e);

    a_next_pc_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        next_pc_write[e] |-> dispatch_hit[e] || complete_hit[e])
    else $error("entry %0d next pc written with no dispatch or completion", e);

    a_result_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_write[e] |-> dispatch_hit[e] || complete_hit[e] || refetch_hit[e])
    else $error("entry %0d result written with no dispatch, completion or refetch mark", e);

    // Check the stored payload too, so that a load outside the enables is seen. The upset
    // runs, which flip these bits, leave the checkers out.
    a_payload_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entries[e] != $past(entries[e]) |->
        $past(dispatch_hit[e] || complete_hit[e] || refetch_hit[e] || release_hit[e]))
    else $error("entry %0d payload changed with no dispatch, completion, refetch mark or release", e);
  end

  // Check the tail's bank flops follow the tail
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_tail
    a_tail_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ROB_BANKS == 1 || rob_share(cfg_q, t[0]) == '0 || tail_bank_q[t] == rob_bank(tail_q[t]))
    else $error("thread %0d tail bank %0d, tail index %0d", t, tail_bank_q[t], tail_q[t]);
  end

  // Check completions address live entries
  for (genvar p = 0; p < NUM_COMPLETE; p++) begin : g_complete
    a_complete_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        complete_i[p].valid |-> entry_valid[complete_i[p].rob_idx])
    else $error("completion port %0d hit a free entry %0d", p, complete_i[p].rob_idx);
  end

endmodule

// Take the report from the reorder buffer's own sources, not from its port. Verilator merges
// the port with the core's error net, so a testbench force on that net would show here as a
// report that the comparator never raised, beside pairs that agreed and retire.
bind bsm_rob bsm_rob_checker u_rob_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .dispatch_i,
    .alloc_idx_o,
    .free_count_o,
    .head_idx_o,
    .complete_i,
    .store_view_i,
    .flush_i,
    .flush_keep_i,
    .performing_i,
    .performed_pending_i,
    .irq_pending_i,
    .irq_block_i,
    .pair_wait_i,
    .retire_o,
    .trap_req_o,
    .tflush_req_o,
    .err_o(
        (keep_err.valid && keep_err.kind == ERR_MAP_COMMITTED) ? keep_err :
            thread_err[0].valid ? thread_err[0] : thread_err[1].valid ? thread_err[1] : keep_err
    ),
    .arch_pc_o,
    .arch_pc_known(arch_pc_known_q),
    .head_bank    (head_bank_q),
    .window_head  ({window_q[1][0], window_q[0][0]}),
    .head_valid   ({slot_cm2[1][0].valid, slot_cm2[0][0].valid}),
    .head_complete({slot_cm2_q[1][0].entry.result.complete, slot_cm2_q[0][0].entry.result.complete}),
    .entry_valid  (u_array.valid),
    .refetch_i,
    .br_clear_i,
    .cfg_q,
    .tail_q,
    .tail_bank_q,
    .entries       (u_array.entries),
    .dispatch_write(u_array.dispatch_write),
    .info_write    (u_array.info_write),
    .next_pc_write (u_array.next_pc_write),
    .result_write  (u_array.result_write),
    .store_outcome (store_outcome_cm2_q),
    .store_match,
    .slot_rob_idx  (slot_rob_idx_cm2),
    .slot_sq_idx   (slot_sq_idx_cm2),
    .kept          (kept_q),
    .retire_stop   (retire_stop_i)
);
