// Reorder buffer and retirement

module bsm_rob
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  config_e                                                          cfg_i,
    input  logic          [ NUM_THREADS-1:0][       XLEN-1:0]                boot_addr_i,
    input  rob_dispatch_t [ GROUP_WIDTH-1:0]                                 dispatch_i,
    output logic          [ NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] alloc_idx_o,
    output logic          [ NUM_THREADS-1:0][  ROB_CNT_W-1:0]                free_count_o,
    output logic          [ NUM_THREADS-1:0][  ROB_IDX_W-1:0]                head_idx_o,
    input  complete_t     [NUM_COMPLETE-1:0]                                 complete_i,
    input  refetch_t                                                         refetch_i,
    input  logic          [ NUM_THREADS-1:0]                                 mark_pending_i,
    input  store_view_t   [ NUM_THREADS-1:0][STORE_VIEWS-1:0]                store_view_i,
    input  flush_t        [ NUM_THREADS-1:0]                                 flush_i,
    input  logic          [ NUM_THREADS-1:0]                                 flush_keep_i,
    input  br_clear_t     [             1:0]                                 br_clear_i,
    output retire_t       [ NUM_THREADS-1:0][GROUP_WIDTH-1:0]                retire_o,
    output commit_trace_t [ NUM_THREADS-1:0][GROUP_WIDTH-1:0]                commit_trace_o,
    output trap_trace_t   [ NUM_THREADS-1:0]                                 trap_trace_o,
    output trap_req_t     [ NUM_THREADS-1:0]                                 trap_req_o,
    input  logic          [ NUM_THREADS-1:0][       XLEN-1:0]                trap_vector_i,
    output logic          [ NUM_THREADS-1:0]                                 mret_o,
    input  logic          [ NUM_THREADS-1:0][       XLEN-1:0]                mepc_i,
    input  priv_e         [ NUM_THREADS-1:0]                                 priv_i,
    input  logic          [ NUM_THREADS-1:0]                                 wfi_legal_i,
    input  logic          [ NUM_THREADS-1:0]                                 irq_pending_i,
    input  logic          [ NUM_THREADS-1:0][    CAUSE_W-1:0]                irq_cause_i,
    input  logic          [ NUM_THREADS-1:0]                                 wfi_wake_i,
    input  logic          [ NUM_THREADS-1:0]                                 sq_drained_i,
    input  logic          [ NUM_THREADS-1:0]                                 performed_pending_i,
    input  logic          [ NUM_THREADS-1:0]                                 performing_i,
    input  logic          [ NUM_THREADS-1:0]                                 pair_wait_i,
    input  logic          [ NUM_THREADS-1:0]                                 retire_stop_i,
    input  logic          [ NUM_THREADS-1:0]                                 irq_block_i,
    output tflush_req_t   [ NUM_THREADS-1:0]                                 tflush_req_o,
    output logic          [ NUM_THREADS-1:0][       XLEN-1:0]                arch_pc_o,
    output logic          [ NUM_THREADS-1:0]                                 wfi_wait_o,
    output logic          [ NUM_THREADS-1:0]                                 has_work_o,
    output logic          [ NUM_THREADS-1:0]                                 kept_o,
    output logic                                                             head_words_agree_o,
    output err_t                                                             err_o
);

  // Partition pointers, with the head and the next entries kept in a window
  localparam int unsigned WINDOW = 2 * GROUP_WIDTH;
  localparam config_e RESET_CFG = CFG_SPLIT_BOTH;
  logic [NUM_THREADS-1:0][WINDOW-1:0][ROB_IDX_W-1:0] window_q;
  logic [NUM_THREADS-1:0][WINDOW-1:0][ROB_IDX_W-1:0] window_d;
  logic [NUM_THREADS-1:0][GROUP_WIDTH:0][WINDOW-1:0][ROB_IDX_W-1:0] window_step;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] tail_q;
  logic [NUM_THREADS-1:0][ROB_BANK_W-1:0] head_bank_q;
  logic [NUM_THREADS-1:0][ROB_BANK_W-1:0] head_bank_d;
  logic [NUM_THREADS-1:0][ROB_BANK_W-1:0] tail_bank_q;
  logic [NUM_THREADS-1:0][ROB_BANK_W-1:0] tail_bank_d;
  logic [ROB_ENTRIES-1:0] next_group_q;
  logic [ROB_ENTRIES-1:0] next_group_d;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] next_base;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] next_share;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] count_q;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] head_d;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] tail_d;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] count_d;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] base;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] share;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] new_base;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] new_share;
  config_e cfg_q;
  logic reinit;
  logic pair;

  // Dispatch and flushes
  rob_dispatch_t [GROUP_WIDTH-1:0] dispatch_write;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] dispatch_count;
  logic [NUM_THREADS-1:0] killed_any;
  logic [NUM_THREADS-1:0] killed_edge;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] killed_first;
  logic [NUM_THREADS-1:0][ROB_BANK_W-1:0] killed_bank;
  logic [NUM_THREADS-1:0] flush_all;
  logic [NUM_THREADS-1:0] first_dispatch;
  logic [NUM_THREADS-1:0][XLEN-1:0] first_dispatch_pc;

  // Compare stage
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_BANK_W-1:0] slot_bank;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] read_idx_cm1;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] port_idx_cm1;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0] port_valid_cm1;
  rob_view_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] port_view_cm1;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PARITY_GROUPS-1:0] port_fail_cm1;
  rob_read_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] read_cm1;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0] refetch_cm1;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0] parity_error_cm1;

  // Pair flags and shared inputs of redundant mode
  logic [GROUP_WIDTH-1:0] pair_ok_cm2_q;
  logic [GROUP_WIDTH-1:0] pair_diverge_cm2_q;
  logic [GROUP_WIDTH-1:0][PAIR_DIFF_W-1:0] pair_diff_cm2_q;
  logic pair_valid_cm2;
  logic [GROUP_WIDTH-1:0] pair_clean_cm2;
  logic [GROUP_WIDTH-1:0] pair_ok_cm2;
  logic [GROUP_WIDTH-1:0] pair_diverge_cm2;
  logic head_diverge_cm2;
  logic head_same_cm2_q;
  logic head_words_agree_q;
  store_outcome_t [STORE_VIEWS-1:0] store_outcome_cm2_q;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] slot_rob_idx_cm2;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][SQ_IDX_W-1:0] slot_sq_idx_cm2;
  logic [GROUP_WIDTH-1:0][STORE_VIEWS-1:0] store_match;
  logic [GROUP_WIDTH-1:0] store_ready;
  logic [GROUP_WIDTH-1:0] store_equal;
  logic [NUM_THREADS-1:0] mark_pending_cm2_q;
  logic [NUM_THREADS-1:0] mark_hold;
  logic [NUM_THREADS-1:0] load_hold;
  logic [NUM_THREADS-1:0] wake;
  logic [NUM_THREADS-1:0] drained;
  priv_e [NUM_THREADS-1:0] priv;
  logic [NUM_THREADS-1:0] wfi_legal;
  logic [NUM_THREADS-1:0][CAUSE_W-1:0] irq_cause;
  logic [NUM_THREADS-1:0] head_refetch;
  logic [NUM_THREADS-1:0] head_pc_error;
  logic [NUM_THREADS-1:0] head_event;
  logic [NUM_THREADS-1:0] wfi_pause;

  // Inputs and outcome of the thread choice
  typedef struct packed {
    logic [NUM_THREADS-1:0] irq_pending;
    logic [NUM_THREADS-1:0] irq_block;
    logic [NUM_THREADS-1:0] performed_pending;
    logic [NUM_THREADS-1:0] retire_stop;
    logic [NUM_THREADS-1:0] wfi_wake;
    logic [NUM_THREADS-1:0] sq_drained;
    logic [NUM_THREADS-1:0] wfi_legal;
  } choice_in_t;

  typedef struct packed {
    logic owed;
    logic idle;
    logic valid;
    logic parity_error;
    logic refetch;
    logic complete;
    logic system;
    logic wfi;
    logic fence;
    logic atomic;
  } head_t;

  typedef struct packed {
    logic [NUM_THREADS-1:0] select;
    logic [NUM_THREADS-1:0] irq_take;
    logic [NUM_THREADS-1:0] irq_owe;
    logic [NUM_THREADS-1:0] access_owe;
    logic [NUM_THREADS-1:0] owed_irq;
    logic [NUM_THREADS-1:0] idle_irq;
    logic [NUM_THREADS-1:0] wfi_sleep;
  } choice_t;

  choice_in_t choice_in;
  choice_in_t choice_in_q;
  head_t [NUM_THREADS-1:0] head;
  choice_t choice_cm2;
  // Only the thread choice of the guess is used
  // verilator lint_off UNUSEDSIGNAL
  choice_t guess_cm2;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_THREADS-1:0] ahead_cm2;

  // Retire stage
  logic [NUM_THREADS-1:0] group_valid_cm2_q;
  rob_read_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] slot_cm2_q;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0] refetch_cm2_q;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0] parity_error_cm2_q;
  rob_read_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] slot_cm2;
  logic [NUM_THREADS-1:0] irq_take_cm2;
  logic [NUM_THREADS-1:0] pc_moving;
  logic [NUM_THREADS-1:0] irq_hold;
  logic [NUM_THREADS-1:0] select_cm2;
  logic last_thread_q;
  logic [NUM_THREADS-1:0][GROUP_CNT_W-1:0] retire_count;
  logic [NUM_THREADS-1:0] stop;
  logic [NUM_THREADS-1:0] wfi_sleep;
  logic [NUM_THREADS-1:0] arch_pc_we;
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_pc_next;
  err_t [NUM_THREADS-1:0] thread_err;
  logic [ROB_ENTRIES-1:0] retire_clear;

  // Performed accesses kept through a recovery
  logic [NUM_THREADS-1:0] kept_q;
  logic [NUM_THREADS-1:0] keep_capture;
  rob_keep_t [NUM_THREADS-1:0] keep_head;
  logic [NUM_THREADS-1:0] keep_clear;
  logic [NUM_THREADS-1:0] keep_valid;
  rob_keep_t [NUM_THREADS-1:0] keep_copy;
  logic [NUM_THREADS-1:0] keep_corrected;
  logic [NUM_THREADS-1:0] keep_bad;
  logic [NUM_THREADS-1:0] keep_use;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] keep_idx;
  err_t keep_err;

  // Architectural state
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_pc_q;
  logic [NUM_THREADS-1:0] arch_pc_known_q;
  logic [NUM_THREADS-1:0] flush_wait_q;
  logic [NUM_THREADS-1:0] wfi_wait_q;
  logic [NUM_THREADS-1:0] owe;
  logic [NUM_THREADS-1:0] owed_q;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] owed_head_q;

  // Indices from a start entry onwards, wrapped inside the partition
  function automatic logic [WINDOW-1:0][ROB_IDX_W-1:0] window_from(
      logic [ROB_IDX_W-1:0] start, logic [ROB_CNT_W-1:0] skip, logic [ROB_IDX_W-1:0] first,
      logic [ROB_CNT_W-1:0] size);
    logic [WINDOW-1:0][ROB_IDX_W-1:0] window;
    for (int k = 0; k < WINDOW; k++) begin
      window[k] = rob_wrap_add(start, skip + ROB_CNT_W'(k), first, size);
    end
    return window;
  endfunction

  // Choose the retiring threads. A pair retires only together, apart from an event that one
  // copy handles alone at its head, and takes an interrupt in both copies at once.
  function automatic choice_t choose_threads(choice_in_t in, head_t [NUM_THREADS-1:0] state,
                                             logic pair_mode, logic last_thread);
    choice_t choice;
    logic [NUM_THREADS-1:0] irq_allowed;
    logic [NUM_THREADS-1:0] fence_hold;
    logic [NUM_THREADS-1:0] ready;
    logic [NUM_THREADS-1:0] event_ready;
    for (int t = 0; t < NUM_THREADS; t++) begin
      choice.wfi_sleep[t] = state[t].system && state[t].wfi &&
          (pair_mode ? in.wfi_legal[0] : in.wfi_legal[t]) &&
          !(pair_mode ? &in.wfi_wake : in.wfi_wake[t]);
      fence_hold[t] = state[t].system && state[t].fence &&
          !(pair_mode ? &in.sq_drained : in.sq_drained[t]);
      irq_allowed[t] = !in.irq_block[t] && !in.performed_pending[t] && !state[t].atomic;
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      // Owe the decision to the next cycle, when the retired access no longer counts as
      // performed and a CSR write or mret is in effect. A CSR access or mret owes any interrupt
      // that mip and mie hold, because it may enable one. A performed load or store owes only an
      // enabled one, so that a device polling loop with interrupts masked runs without refetches.
      if (pair_mode) begin
        choice.irq_take[t]   = &in.irq_pending && &irq_allowed;
        choice.irq_owe[t]    = (&in.irq_pending || &in.wfi_wake) && !(|in.irq_block);
        choice.access_owe[t] = &in.irq_pending && !(|in.irq_block) && |in.performed_pending;
        choice.owed_irq[t]   = &in.irq_pending && !(|in.irq_block) && !(|in.performed_pending);
      end else begin
        choice.irq_take[t]   = in.irq_pending[t] && irq_allowed[t];
        choice.irq_owe[t]    = (in.irq_pending[t] || in.wfi_wake[t]) && !in.irq_block[t];
        choice.access_owe[t] = in.irq_pending[t] && !in.irq_block[t] && in.performed_pending[t];
        choice.owed_irq[t]   = in.irq_pending[t] && !in.irq_block[t] && !in.performed_pending[t];
      end
      // Take an interrupt in a thread that holds nothing, such as one that waits for the fetch
      // of its refetch. A pair does so only when both copies are empty.
      choice.idle_irq[t] = (pair_mode ? state[0].idle && state[1].idle : state[t].idle) &&
          choice.irq_take[t];
      ready[t] = !in.retire_stop[t] && (state[t].owed || choice.idle_irq[t] ||
          state[t].valid && (choice.irq_take[t] ||
          state[t].parity_error || (state[t].complete && !choice.wfi_sleep[t] && !fence_hold[t])));
      // A pair acts on an owed interrupt or refetch together, so neither copy takes an event alone
      event_ready[t] = state[t].valid && !state[t].owed && !in.retire_stop[t] &&
          (state[t].parity_error || state[t].refetch);
    end

    choice.select = '0;
    if (pair_mode) begin
      choice.select = event_ready | {NUM_THREADS{&ready}};
    end else if (ready[0] && ready[1]) begin
      choice.select[!last_thread] = 1'b1;
    end else begin
      choice.select = ready;
    end
    return choice;
  endfunction

  // Look up partitions. The pointers step inside the registered configuration, which differs
  // from the new one only in the cycle that restarts them.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      base[t]      = rob_base(cfg_q, t[THREAD_W-1:0]);
      share[t]     = rob_share(cfg_q, t[THREAD_W-1:0]);
      new_base[t]  = rob_base(cfg_i, t[THREAD_W-1:0]);
      new_share[t] = rob_share(cfg_i, t[THREAD_W-1:0]);
    end
  end

  // Restart the partitions when the configuration changes, which happens only when drained
  assign reinit = cfg_i != cfg_q;

  // Take the mode and the owners from the registered configuration, which differs from the new
  // one only in the restart cycle, when the buffer is empty
  assign pair   = cfg_q == CFG_REDUNDANT;

  // Report allocation state
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        alloc_idx_o[t][k] = rob_wrap_add(tail_q[t], ROB_CNT_W'(k), base[t], share[t]);
      end
      // Keep the entry that the owed head names out of the offer, and nothing more, so that a
      // group already in flight still fits
      free_count_o[t] = new_share[t] - count_q[t] - ROB_CNT_W'(owed_q[t]);
      head_idx_o[t]   = owed_q[t] ? owed_head_q[t] : window_q[t][0];
      has_work_o[t]   = count_q[t] != '0 || owed_q[t];
      arch_pc_o[t]    = arch_pc_q[t];
    end
  end

  // Drop dispatch into a thread that is flushed in the same cycle
  always_comb begin
    dispatch_count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_all[t] = flush_i[t].kill_all;
    end
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      dispatch_write[k] = dispatch_i[k];
      dispatch_write[k].valid = dispatch_i[k].valid && !flush_i[dispatch_i[k].thread].valid &&
          !reinit;
      if (dispatch_write[k].valid) begin
        dispatch_count[dispatch_i[k].thread] = dispatch_count[dispatch_i[k].thread] + 1'b1;
      end
    end
  end

  // Take the boot PC from the first instruction a thread dispatches after reset
  always_comb begin
    first_dispatch = '0;
    first_dispatch_pc = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = GROUP_WIDTH - 1; k >= 0; k--) begin
        if (dispatch_write[k].valid && dispatch_write[k].thread == t[0]) begin
          first_dispatch[t] = 1'b1;
          first_dispatch_pc[t] = dispatch_write[k].pc;
        end
      end
    end
  end

  // Entry array
  bsm_rob_array u_array (
      .clk_i,
      .rst_ni,
      .cfg_i         (cfg_q),
      .dispatch_i    (dispatch_write),
      .tail_bank_i   (tail_bank_q),
      .next_group_i  (next_group_q),
      .complete_i,
      .refetch_i,
      .flush_i,
      .keep_i        (flush_keep_i),
      .keep_idx_i    (keep_idx),
      .br_clear_i,
      .retire_clear_i(retire_clear),
      .port_idx_i    (port_idx_cm1),
      .port_valid_o  (port_valid_cm1),
      .port_view_o   (port_view_cm1),
      .killed_any_o  (killed_any),
      .killed_edge_o (killed_edge),
      .killed_first_o(killed_first),
      .killed_bank_o (killed_bank)
  );

  // Hold loads while an ordering mark of their thread waits, now or in the read cycle. A mark
  // written in the read cycle itself is caught by refetch_cm2_q.
  assign mark_hold = mark_pending_cm2_q | mark_pending_i;

  // Share the head conditions of a pair, so that both copies decide alike
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      load_hold[t] = pair ? |mark_hold : mark_hold[t];
      wake[t]      = pair ? &wfi_wake_i : wfi_wake_i[t];
      drained[t]   = pair ? &sq_drained_i : sq_drained_i[t];
      priv[t]      = pair ? priv_i[0] : priv_i[t];
      wfi_legal[t] = pair ? wfi_legal_i[0] : wfi_legal_i[t];
      irq_cause[t] = pair ? irq_cause_i[0] : irq_cause_i[t];
    end
  end

  // Find events that a copy handles alone at its head
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_refetch[t] = slot_cm2_q[t][0].entry.result.refetch || refetch_cm2_q[t][0];
      head_pc_error[t] = arch_pc_known_q[t] && slot_cm2_q[t][0].entry.info.pc != arch_pc_q[t];
      head_event[t] = slot_cm2[t][0].valid &&
          (parity_error_cm2_q[t][0] || head_refetch[t] || head_pc_error[t]);
    end
  end

  // Qualify the pair flags with both groups and both parity checks
  assign pair_valid_cm2 = group_valid_cm2_q[0] && group_valid_cm2_q[1];
  assign pair_clean_cm2 = ~parity_error_cm2_q[0] & ~parity_error_cm2_q[1] &
      {GROUP_WIDTH{pair_valid_cm2}};
  assign pair_ok_cm2 = pair_ok_cm2_q & pair_clean_cm2;
  assign pair_diverge_cm2 = pair_diverge_cm2_q & pair_clean_cm2;

  // Select a divergent head pair even when a copy is not ready to retire, because a copy whose
  // head waits in its unit, in wfi or behind a fence would otherwise hold the report back
  assign head_diverge_cm2 = pair && pair_diverge_cm2[0] && !(|retire_stop_i) && !(|flush_wait_q);

  // Take a store comparison only for the pair of stores that it names. A slot whose store has
  // no such outcome waits for one, and never diverges.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        slot_rob_idx_cm2[t][j] = slot_cm2_q[t][j].idx;
        slot_sq_idx_cm2[t][j]  = slot_cm2_q[t][j].entry.info.sq_idx;
      end
    end
    for (int j = 0; j < GROUP_WIDTH; j++) begin
      for (int v = 0; v < STORE_VIEWS; v++) begin
        store_match[j][v] = store_outcome_cm2_q[v].valid &&
            store_outcome_cm2_q[v].rob_idx == {slot_rob_idx_cm2[1][j], slot_rob_idx_cm2[0][j]} &&
            store_outcome_cm2_q[v].sq_idx == {slot_sq_idx_cm2[1][j], slot_sq_idx_cm2[0][j]};
      end
      store_ready[j] = |store_match[j];
      store_equal[j] = 1'b0;
      for (int v = 0; v < STORE_VIEWS; v++) begin
        store_equal[j] = store_equal[j] || (store_match[j][v] && store_outcome_cm2_q[v].equal);
      end
    end
  end

  // Sum up each head from registered state
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head[t].owed = owed_q[t];
      head[t].idle = count_q[t] == '0 && !owed_q[t] && !flush_wait_q[t] && arch_pc_known_q[t];
      head[t].valid = slot_cm2[t][0].valid && !flush_wait_q[t];
      head[t].parity_error = parity_error_cm2_q[t][0];
      head[t].refetch = head_refetch[t];
      head[t].complete = slot_cm2_q[t][0].entry.result.complete;
      head[t].system = slot_cm2[t][0].valid && !parity_error_cm2_q[t][0] &&
          slot_cm2_q[t][0].entry.result.complete && !slot_cm2_q[t][0].entry.result.exc_valid &&
          slot_cm2_q[t][0].entry.info.fu == FU_SYSTEM;
      head[t].wfi = slot_cm2_q[t][0].entry.info.op == OP_W'(SYS_WFI);
      head[t].fence = slot_cm2_q[t][0].entry.info.op inside {OP_W'(SYS_FENCE), OP_W'(SYS_FENCE_I)};
      // Hold interrupts behind an incomplete atomic at the head
      head[t].atomic = slot_cm2_q[t][0].valid && slot_cm2_q[t][0].entry.info.fu == FU_AMO &&
          !slot_cm2_q[t][0].entry.result.complete;
    end
  end

  // Choose the retiring thread
  assign choice_in = '{
          irq_pending: irq_pending_i,
          irq_block: irq_block_i,
          performed_pending: performed_pending_i,
          retire_stop: retire_stop_i,
          wfi_wake: wfi_wake_i,
          sq_drained: sq_drained_i,
          wfi_legal: wfi_legal_i
      };
  assign choice_cm2 = choose_threads(choice_in, head, pair, last_thread_q);
  assign select_cm2 = choice_cm2.select;
  assign irq_take_cm2 = choice_cm2.irq_take;
  assign wfi_sleep = choice_cm2.wfi_sleep;

  // Guess the choice from the inputs of the cycle before, to steer the read. No input of this
  // cycle then reaches the read pointer, and a wrong guess costs the bubble of a reread.
  assign guess_cm2 = choose_threads(choice_in_q, head, pair, last_thread_q);
  assign ahead_cm2 = guess_cm2.select;

  // Find the bank of each window slot from the head's registered bank. The slot three entries
  // ahead stays on the same bank, so a look-ahead read uses the same port.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        slot_bank[t][j] = (ROB_BANKS == 1) ? ROB_BANK_W'(j) :
            rob_bank_step(head_bank_q[t], GROUP_CNT_W'(j));
      end
    end
  end

  // Read at the look-ahead pointer of a thread that may retire now
  always_comb begin
    port_idx_cm1 = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        read_idx_cm1[t][j] = ahead_cm2[t] ? window_q[t][GROUP_WIDTH+j] : window_q[t][j];
        for (int p = 0; p < GROUP_WIDTH; p++) begin
          if (slot_bank[t][j] == ROB_BANK_W'(p)) port_idx_cm1[t][p] = read_idx_cm1[t][j];
        end
      end
    end
  end

  // Check parity at each port
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int p = 0; p < GROUP_WIDTH; p++) begin
        port_fail_cm1[t][p] = rob_parity_fail(port_view_cm1[t][p]);
      end
    end
  end

  // Turn the ports back into window slots
  always_comb begin
    read_cm1 = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        read_cm1[t][j].idx = read_idx_cm1[t][j];
        for (int p = 0; p < GROUP_WIDTH; p++) begin
          if (slot_bank[t][j] == ROB_BANK_W'(p)) begin
            read_cm1[t][j].valid = port_valid_cm1[t][p];
            read_cm1[t][j].entry.info = port_view_cm1[t][p].info;
            read_cm1[t][j].entry.next_pc = port_view_cm1[t][p].next_pc;
            read_cm1[t][j].entry.result = port_view_cm1[t][p].result;
            read_cm1[t][j].parity_fail = port_fail_cm1[t][p];
          end
        end
        refetch_cm1[t][j] = refetch_i.valid && refetch_i.thread == t[0] &&
            refetch_i.rob_idx == read_idx_cm1[t][j] && !(j == 0 && keep_use[t]);

        // Read a kept head's retirement fields from its copy
        if (j == 0 && keep_use[t]) begin
          read_cm1[t][0].entry.info = keep_copy[t].info;
          read_cm1[t][0].entry.next_pc = keep_copy[t].next_pc;
          read_cm1[t][0].entry.result.refetch = 1'b0;
          read_cm1[t][0].parity_fail[PARITY_INFO] = 1'b0;
          read_cm1[t][0].parity_fail[PARITY_NEXT_PC] = 1'b0;
        end
        parity_error_cm1[t][j] = |read_cm1[t][j].parity_fail;
      end
    end
  end

  // Compare the pairs in parallel with the parity check
  bsm_rob_compare u_compare (
      .clk_i,
      .rst_ni,
      .read_i                 (read_cm1),
      .refetch_i              (refetch_cm1),
      .store_view_i,
      .kept_i                 (keep_use),
      .pair_wait_i,
      .performed_pending_i,
      .pair_ok_o              (pair_ok_cm2_q),
      .pair_diverge_o         (pair_diverge_cm2_q),
      .pair_diff_o            (pair_diff_cm2_q),
      .head_same_o            (head_same_cm2_q),
      .store_outcome_o        (store_outcome_cm2_q)
  );

  // Qualify the registered group
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        slot_cm2[t][j] = slot_cm2_q[t][j];
        slot_cm2[t][j].valid = slot_cm2_q[t][j].valid && group_valid_cm2_q[t];
      end
    end
  end

  // Hold the interrupt of a thread that performs an access in this cycle, or whose
  // architectural PC a broadcast moves, from the trap request alone. Both arrive late, and
  // gating only the trap keeps them off the thread choice and the path to err_o. A pair holds
  // both copies.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pc_moving[t] = flush_all[t] && flush_i[t].redirect && !flush_keep_i[t];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      irq_hold[t] = pair ? |performing_i || |pc_moving : performing_i[t] || pc_moving[t];
    end
  end

  // Retirement decision per thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_retire
    bsm_rob_retire u_retire (
        .thread_i           (1'(t)),
        .pair_i             (pair),
        .selected_i         (select_cm2[t] || head_diverge_cm2),
        .slot_i             (slot_cm2[t]),
        .slot_refetch_i     (refetch_cm2_q[t]),
        .slot_parity_error_i(parity_error_cm2_q[t]),
        .arch_pc_i          (arch_pc_q[t]),
        .arch_pc_known_i    (arch_pc_known_q[t]),
        .priv_i             (priv[t]),
        .wfi_legal_i        (wfi_legal[t]),
        .irq_take_i         (irq_take_cm2[t]),
        .irq_hold_i         (irq_hold[t]),
        .irq_owe_i          (choice_cm2.irq_owe[t]),
        .access_owe_i       (choice_cm2.access_owe[t]),
        .owed_i             (owed_q[t] || choice_cm2.idle_irq[t]),
        .kept_i             (kept_q[t]),
        .owed_irq_i         (choice_cm2.owed_irq[t]),
        .irq_cause_i        (irq_cause[t]),
        .wfi_wake_i         (wake[t]),
        .sq_drained_i       (drained[t]),
        .trap_vector_i      (trap_vector_i[t]),
        .mepc_i             (mepc_i[t]),
        .store_view_i       (store_view_i[t][0]),
        .load_hold_i        (load_hold[t]),
        .pair_ok_i          (pair_ok_cm2),
        .pair_diverge_i     (pair_diverge_cm2),
        .pair_diff_i        (pair_diff_cm2_q),
        .partner_event_i    (head_event[1-t]),
        .store_ready_i      (store_ready),
        .store_equal_i      (store_equal),
        .retire_o           (retire_o[t]),
        .commit_trace_o     (commit_trace_o[t]),
        .retire_count_o     (retire_count[t]),
        .trap_req_o         (trap_req_o[t]),
        .trap_trace_o       (trap_trace_o[t]),
        .mret_o             (mret_o[t]),
        .tflush_req_o       (tflush_req_o[t]),
        .err_o              (thread_err[t]),
        .stop_o             (stop[t]),
        .owe_o              (owe[t]),
        .arch_pc_we_o       (arch_pc_we[t]),
        .arch_pc_o          (arch_pc_next[t])
    );
  end

  // Copy each head's retirement fields for a recovery that may keep it
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      keep_capture[t] = slot_cm2[t][0].valid && !slot_cm2_q[t][0].parity_fail[PARITY_INFO] &&
          !slot_cm2_q[t][0].parity_fail[PARITY_NEXT_PC];
      keep_head[t].info = slot_cm2_q[t][0].entry.info;
      keep_head[t].next_pc = slot_cm2_q[t][0].entry.next_pc;
      keep_clear[t] = retire_count[t] != '0 || (flush_all[t] && !flush_keep_i[t]) || reinit;
      keep_use[t] = kept_q[t] && keep_valid[t] && !keep_bad[t] && !ahead_cm2[t];
      keep_idx[t] = window_q[t][0];
    end
  end

  bsm_rob_keep u_keep (
      .clk_i,
      .rst_ni,
      .capture_i      (keep_capture),
      .head_i         (keep_head),
      .clear_i        (keep_clear),
      .valid_o        (keep_valid),
      .copy_o         (keep_copy),
      .corrected_o    (keep_corrected),
      .uncorrectable_o(keep_bad)
  );

  assign kept_o = kept_q;

  // Track the heads that a recovery kept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_all[t] && flush_keep_i[t]) kept_q[t] <= 1'b1;
        else if (keep_clear[t]) kept_q[t] <= 1'b0;
      end
    end
  end

  // Report a kept head that has no good copy as a committed-state error,
  // which is fatal, because its access can't be performed again. A
  // corrected copy is reported when the head retires from it.
  always_comb begin
    keep_err = '0;
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      if (kept_q[t] && retire_count[t] != '0 && keep_valid[t] && keep_corrected[t] &&
          !keep_err.valid) begin
        keep_err.valid = 1'b1;
        keep_err.kind = ERR_MAP_CORRECTED;
        keep_err.thread = t[0];
        keep_err.syndrome = SYNDROME_W'(keep_idx[t]);
      end
    end
    for (int t = NUM_THREADS - 1; t >= 0; t--) begin
      if (kept_q[t] && (keep_valid[t] ? keep_bad[t] :
          slot_cm2[t][0].valid && !keep_capture[t])) begin
        keep_err.valid = 1'b1;
        keep_err.kind = ERR_MAP_COMMITTED;
        keep_err.thread = t[0];
        keep_err.syndrome = SYNDROME_W'(keep_idx[t]);
      end
    end
  end

  // Only the selected thread can report, so thread 0 never hides thread 1.
  // A fatal report of a kept head goes first.
  assign err_o = (keep_err.valid && keep_err.kind == ERR_MAP_COMMITTED) ? keep_err :
      thread_err[0].valid ? thread_err[0] : thread_err[1].valid ? thread_err[1] : keep_err;

  // Free the retired entries
  always_comb begin
    retire_clear = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (retire_o[t][j].valid) retire_clear[retire_o[t][j].rob_idx] = 1'b1;
      end
    end
  end

  // Step the head window for every possible retire count ahead of the decision
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c <= GROUP_WIDTH; c++) begin
        window_step[t][c] = window_from(window_q[t][0], ROB_CNT_W'(c), base[t], share[t]);
      end
      window_d[t] = reinit ? window_from(new_base[t], '0, new_base[t], new_share[t]) :
          window_step[t][retire_count[t]];
    end
  end

  // Move the pointers
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_bank_d[t] = reinit ? rob_bank(new_base[t]) :
          rob_bank_step(head_bank_q[t], retire_count[t]);
      head_d[t] = window_step[t][retire_count[t]][0];
      tail_d[t] = tail_q[t];
      count_d[t] = count_q[t] - ROB_CNT_W'(retire_count[t]);
      if (reinit) begin
        head_d[t]  = new_base[t];
        tail_d[t]  = new_base[t];
        count_d[t] = '0;
      end else if (flush_all[t] && flush_keep_i[t]) begin
        tail_d[t]  = rob_wrap_add(head_d[t], ROB_CNT_W'(1), base[t], share[t]);
        count_d[t] = ROB_CNT_W'(1);
      end else if (flush_all[t]) begin
        tail_d[t]  = head_d[t];
        count_d[t] = '0;
      end else if (flush_i[t].valid) begin
        // Cut the partition back to its oldest killed entry. Without an edge, every entry of a
        // full partition was killed and the tail stays where the head is.
        if (killed_edge[t]) begin
          tail_d[t]  = killed_first[t];
          count_d[t] = rob_wrap_distance(head_d[t], killed_first[t], share[t]);
        end else if (killed_any[t]) begin
          count_d[t] = '0;
        end
      end else begin
        tail_d[t]  = rob_wrap_add(tail_q[t], dispatch_count[t], base[t], share[t]);
        count_d[t] = count_d[t] + dispatch_count[t];
      end
    end
  end

  // Keep the tail's bank in flops of its own, stepped as the tail is
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (reinit) begin
        tail_bank_d[t] = rob_bank(new_base[t]);
      end else if (flush_all[t] && flush_keep_i[t]) begin
        tail_bank_d[t] = rob_bank_step(head_bank_d[t], GROUP_CNT_W'(1));
      end else if (flush_all[t]) begin
        tail_bank_d[t] = head_bank_d[t];
      end else if (flush_i[t].valid) begin
        tail_bank_d[t] = killed_edge[t] ? killed_bank[t] : tail_bank_q[t];
      end else begin
        tail_bank_d[t] = rob_bank_step(tail_bank_q[t], GROUP_CNT_W'(dispatch_count[t]));
      end
    end
  end

  // Mark the entries that each thread's next group will take, from the tail's next state, so
  // that the entry array writes no other entry
  always_comb begin
    next_group_d = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_base[t]  = reinit ? new_base[t] : base[t];
      next_share[t] = reinit ? new_share[t] : share[t];
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        if (ROB_CNT_W'(ROB_IDX_W'(e) - next_base[t]) < next_share[t]) begin
          for (int k = 0; k < GROUP_WIDTH; k++) begin
            if (tail_d[t] == rob_wrap_sub(
                    ROB_IDX_W'(e), ROB_CNT_W'(k), next_base[t], next_share[t]
                )) begin
              next_group_d[e] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Start with the groups at the reset partitions' bases
  function automatic logic [ROB_ENTRIES-1:0] reset_group();
    logic [ROB_ENTRIES-1:0] group;
    group = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (k < int'(rob_share(RESET_CFG, t[THREAD_W-1:0]))) begin
          group[int'(rob_base(RESET_CFG, t[THREAD_W-1:0]))+k] = 1'b1;
        end
      end
    end
    return group;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        tail_bank_q[t] <= rob_bank(rob_base(RESET_CFG, t[THREAD_W-1:0]));
      end
      next_group_q <= reset_group();
    end else begin
      tail_bank_q  <= tail_bank_d;
      next_group_q <= next_group_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        tail_q[t] <= rob_base(RESET_CFG, t[THREAD_W-1:0]);
        head_bank_q[t] <= rob_bank(rob_base(RESET_CFG, t[THREAD_W-1:0]));
        window_q[t] <= window_from(
            rob_base(
                RESET_CFG, t[THREAD_W-1:0]
            ),
            '0,
            rob_base(
                RESET_CFG, t[THREAD_W-1:0]
            ),
            rob_share(
                RESET_CFG, t[THREAD_W-1:0])
        );
      end
      count_q <= '0;
      cfg_q   <= RESET_CFG;
    end else begin
      window_q <= window_d;
      head_bank_q <= head_bank_d;
      tail_q   <= tail_d;
      count_q  <= count_d;
      cfg_q    <= cfg_i;
    end
  end

  // Register the compare stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_cm2_q  <= '0;
      refetch_cm2_q      <= '0;
      mark_pending_cm2_q <= '0;
      choice_in_q        <= '0;
      last_thread_q      <= 1'b1;
    end else begin
      mark_pending_cm2_q <= mark_pending_i;
      choice_in_q        <= choice_in;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (reinit || flush_i[t].valid) begin
          group_valid_cm2_q[t] <= 1'b0;
        end else if (ahead_cm2[t]) begin
          group_valid_cm2_q[t] <= retire_count[t] == GROUP_CNT_W'(GROUP_WIDTH) && !stop[t];
        end else begin
          group_valid_cm2_q[t] <= retire_count[t] == '0 && !stop[t];
        end
        refetch_cm2_q[t] <= refetch_cm1[t];
      end
      if (|select_cm2) last_thread_q <= select_cm2[1];
    end
  end

  // Entry copies are qualified by group_valid_cm2_q
  always_ff @(posedge clk_i) begin
    slot_cm2_q         <= read_cm1;
    parity_error_cm2_q <= parity_error_cm1;
  end

  // Track the architectural PC and the wait for a requested flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arch_pc_q       <= '0;
      arch_pc_known_q <= '0;
      flush_wait_q    <= '0;
      wfi_wait_q      <= '0;
      owed_q          <= '0;
      owed_head_q     <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pc_moving[t]) begin
          arch_pc_q[t]       <= flush_i[t].target;
          arch_pc_known_q[t] <= 1'b1;
        end else if (arch_pc_we[t]) begin
          arch_pc_q[t]       <= arch_pc_next[t];
          arch_pc_known_q[t] <= 1'b1;
        end else if (!arch_pc_known_q[t] && first_dispatch[t]) begin
          arch_pc_q[t]       <= first_dispatch_pc[t];
          arch_pc_known_q[t] <= 1'b1;
        end else if (!arch_pc_known_q[t]) begin
          arch_pc_q[t] <= boot_addr_i[t];
        end

        if (flush_all[t] || reinit) begin
          flush_wait_q[t] <= 1'b0;
        end else if (stop[t]) begin
          flush_wait_q[t] <= 1'b1;
        end

        // Owe the interrupt or refetch of a retirement to the next cycle, and hide the head
        // meanwhile, so that no younger head-only operation starts
        if (flush_all[t] || reinit || stop[t]) begin
          owed_q[t] <= 1'b0;
        end else if (owe[t]) begin
          owed_q[t] <= 1'b1;
          owed_head_q[t] <= window_q[t][0];
        end

        if (flush_all[t] || retire_count[t] != '0 || stop[t]) begin
          wfi_wait_q[t] <= 1'b0;
        end else if (wfi_pause[t]) begin
          wfi_wait_q[t] <= 1'b1;
        end
      end
    end
  end

  // Tell the load/store unit that the head pair agrees on PC and word. Clear the
  // flag for the cycle after any retirement or flush of either copy, because the
  // compare it would take then belongs to the heads that moved.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_words_agree_q <= 1'b0;
    end else begin
      head_words_agree_q <= pair && head_same_cm2_q && pair_clean_cm2[0] &&
          retire_count[0] == '0 && retire_count[1] == '0 &&
          !flush_i[0].valid && !flush_i[1].valid && !reinit;
    end
  end

  assign head_words_agree_o = head_words_agree_q;

  // Let a pair wait in WFI only when both copies do
  assign wfi_pause  = pair ? {NUM_THREADS{&wfi_sleep}} : wfi_sleep;
  assign wfi_wait_o = wfi_wait_q | wfi_pause;

endmodule
