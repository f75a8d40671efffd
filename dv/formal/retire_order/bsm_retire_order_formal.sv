// Retirement order proof harness

module bsm_retire_order_formal
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input config_e                                           cfg_i,
    input logic          [ NUM_THREADS-1:0][       XLEN-1:0] boot_addr_i,
    input rob_dispatch_t [ GROUP_WIDTH-1:0]                  dispatch_i,
    input complete_t     [NUM_COMPLETE-1:0]                  complete_i,
    input refetch_t                                          refetch_i,
    input logic          [ NUM_THREADS-1:0]                  mark_pending_i,
    input store_view_t   [ NUM_THREADS-1:0][STORE_VIEWS-1:0]  store_view_i,
    input flush_t        [ NUM_THREADS-1:0]                  flush_i,
    input br_clear_t     [             1:0]                  br_clear_i,
    input logic          [ NUM_THREADS-1:0][       XLEN-1:0] trap_vector_i,
    input logic          [ NUM_THREADS-1:0][       XLEN-1:0] mepc_i,
    input priv_e         [ NUM_THREADS-1:0]                  priv_i,
    input logic          [ NUM_THREADS-1:0]                  wfi_legal_i,
    input logic          [ NUM_THREADS-1:0]                  irq_pending_i,
    input logic          [ NUM_THREADS-1:0][    CAUSE_W-1:0] irq_cause_i,
    input logic          [ NUM_THREADS-1:0]                  wfi_wake_i,
    input logic          [ NUM_THREADS-1:0]                  sq_drained_i,
    input logic          [ NUM_THREADS-1:0]                  performed_pending_i,
    input logic          [ NUM_THREADS-1:0]                  performing_i,
    input logic          [ NUM_THREADS-1:0]                  pair_wait_i,
    input logic          [ NUM_THREADS-1:0]                  retire_stop_i,
    input logic          [ NUM_THREADS-1:0]                  irq_block_i
);

  localparam int unsigned WINDOW = 2 * GROUP_WIDTH;

  // Start in reset, then run in one configuration
  logic started_q = 1'b0;
  config_e cfg_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Unit under proof
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] alloc_idx;
  logic          [NUM_THREADS-1:0][  ROB_CNT_W-1:0]                free_count;
  retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0]                retire;

  bsm_rob u_rob (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .boot_addr_i,
      .dispatch_i,
      .alloc_idx_o        (alloc_idx),
      .free_count_o       (free_count),
      .head_idx_o         (),
      .complete_i,
      .refetch_i,
      .mark_pending_i,
      .store_view_i,
      .flush_i,
      .flush_keep_i       ('0),
      .br_clear_i,
      .retire_o           (retire),
      .commit_trace_o     (),
      .trap_trace_o       (),
      .trap_req_o         (),
      .trap_vector_i,
      .mret_o             (),
      .mepc_i,
      .priv_i,
      .wfi_legal_i,
      .irq_pending_i,
      .irq_cause_i,
      .wfi_wake_i,
      .sq_drained_i,
      .performed_pending_i,
      .performing_i,
      .pair_wait_i,
      .retire_stop_i,
      .irq_block_i,
      .tflush_req_o       (),
      .arch_pc_o          (),
      .wfi_wait_o         (),
      .has_work_o         (),
      .kept_o             (),
      .head_words_agree_o (),
      .err_o              ()
  );

  // Dispatch order model: live entries, their branch masks and each head
  logic     [ ROB_ENTRIES-1:0] live_q;
  br_mask_t [ ROB_ENTRIES-1:0] mask_q;
  logic     [NUM_THREADS-1:0][ROB_IDX_W-1:0] head_q;
  logic     [ ROB_ENTRIES-1:0] live_d;
  br_mask_t [ ROB_ENTRIES-1:0] mask_d;
  logic     [NUM_THREADS-1:0][ROB_IDX_W-1:0] head_d;
  br_mask_t [NUM_THREADS-1:0] clear_bits;
  br_mask_t [NUM_THREADS-1:0] live_mask;
  logic     [NUM_THREADS-1:0][GROUP_CNT_W-1:0] retired;
  logic     [ ROB_ENTRIES-1:0] owner;
  config_e                     built_cfg_q;
  logic                        reinit;
  logic     [GROUP_WIDTH-1:0]  written;

  assign reinit = cfg_i != built_cfg_q;

  always_comb begin
    for (int e = 0; e < ROB_ENTRIES; e++) owner[e] = cfg_i != CFG_SPLIT_PARKED && e >= ROB_ENTRIES / 2;

    clear_bits = '0;
    for (int b = 0; b < 2; b++) begin
      if (br_clear_i[b].valid) clear_bits[br_clear_i[b].thread][br_clear_i[b].ckpt_id] = 1'b1;
    end

    live_mask = '0;
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (live_q[e]) live_mask[owner[e]] = live_mask[owner[e]] | (mask_q[e] & ~clear_bits[owner[e]]);
    end

    live_d = live_q;
    mask_d = mask_q;
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      mask_d[e] = mask_q[e] & ~clear_bits[owner[e]];
      if (flush_i[owner[e]].valid) begin
        if (flush_i[owner[e]].kind != FLUSH_BRANCH || ckpt_held(mask_q[e], flush_i[owner[e]].ckpt_id)) begin
          live_d[e] = 1'b0;
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      retired[t] = '0;
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (retire[t][j].valid) begin
          live_d[retire[t][j].rob_idx] = 1'b0;
          retired[t] = retired[t] + 1'b1;
        end
      end
      head_d[t] = rob_wrap_add(head_q[t], ROB_CNT_W'(retired[t]), rob_base(cfg_i, t[0]),
                               rob_share(cfg_i, t[0]));
      if (reinit) head_d[t] = rob_base(cfg_i, t[0]);
    end

    // Drop a group that meets a flush of its thread or a new configuration
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      written[k] = dispatch_i[k].valid && !flush_i[dispatch_i[k].thread].valid && !reinit;
      if (written[k]) begin
        live_d[dispatch_i[k].rob_idx] = 1'b1;
        mask_d[dispatch_i[k].rob_idx] = dispatch_i[k].br_mask & ~clear_bits[dispatch_i[k].thread];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      mask_q <= '0;
      built_cfg_q <= CFG_SPLIT_BOTH;
      for (int t = 0; t < NUM_THREADS; t++) head_q[t] <= rob_base(CFG_SPLIT_BOTH, t[0]);
    end else begin
      built_cfg_q <= cfg_i;
      live_q <= live_d;
      mask_q <= mask_d;
      head_q <= head_d;
    end
  end

  // Environment rules of the reorder buffer's interface
  always_comb begin
    if (started_q) assume (cfg_i == cfg_q);
    assume (cfg_i inside {CFG_SPLIT_BOTH, CFG_SPLIT_PARKED, CFG_REDUNDANT});
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (flush_i[t].kind inside {FLUSH_BRANCH, FLUSH_THREAD, FLUSH_RECOVERY});
      if (flush_i[t].valid) assume (clear_bits[t] == '0);
    end

    // Decode the kill and release fields as the broadcast register does
    for (int t = 0; t < NUM_THREADS; t++) assume (flush_i[t] == decode_flush(flush_i[t]));
    for (int b = 0; b < 2; b++) assume (br_clear_i[b] == decode_clear(br_clear_i[b]));

    // A branch resolves before it retires, so nothing behind it retires under its checkpoint
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (retire[t][j].valid) assume ((mask_q[retire[t][j].rob_idx] & ~clear_bits[t]) == '0);
      end
    end

    // One thread per group, oldest first, at the indices the buffer offers
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (dispatch_i[k].valid) begin
        logic thread;
        thread = dispatch_i[k].thread;
        assume (thread_runs(cfg_i, thread));
        assume (dispatch_i[k].rob_idx == alloc_idx[thread][k]);
        assume (ROB_CNT_W'(k) < free_count[thread]);
        assume ((live_mask[thread] & ~dispatch_i[k].br_mask) == '0);
        // Dispersal takes this cycle's releases off the dispatch data, which
        // the reorder-buffer checker asserts in every top-level run
        assume ((dispatch_i[k].br_mask & clear_bits[thread]) == '0);
        if (k > 0) begin
          assume (dispatch_i[k-1].valid && dispatch_i[k-1].thread == thread);
          assume ((dispatch_i[k-1].br_mask & ~clear_bits[thread] & ~dispatch_i[k].br_mask) == '0);
        end
      end
    end
  end

  // Retirement order properties
  logic [NUM_THREADS-1:0] in_order;
  logic [NUM_THREADS-1:0] retires_live;
  logic [NUM_THREADS-1:0] no_gap;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      in_order[t] = 1'b1;
      retires_live[t] = 1'b1;
      no_gap[t] = 1'b1;
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (retire[t][j].valid) begin
          if (retire[t][j].rob_idx != rob_wrap_add(head_q[t], ROB_CNT_W'(j), rob_base(cfg_i, t[0]),
                                                  rob_share(cfg_i, t[0]))) begin
            in_order[t] = 1'b0;
          end
          if (!live_q[retire[t][j].rob_idx] || owner[retire[t][j].rob_idx] != t[0]) begin
            retires_live[t] = 1'b0;
          end
          if (j > 0 && !retire[t][j-1].valid) no_gap[t] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (&in_order);
      assert (&retires_live);
      assert (&no_gap);
    end
  end

  // Induction strengthening: pointers, valid bits, masks and the compare stage
  logic pointers_match;
  logic entries_match;
  logic masks_ordered;
  logic stage_match;

  always_comb begin
    pointers_match = u_rob.cfg_q == built_cfg_q;
    entries_match = 1'b1;
    masks_ordered = 1'b1;
    stage_match = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [ROB_IDX_W-1:0] base;
      logic [ROB_CNT_W-1:0] share;
      logic [ROB_CNT_W-1:0] count;
      base = rob_base(cfg_i, t[0]);
      share = rob_share(cfg_i, t[0]);
      count = u_rob.count_q[t];

      if (count > share) pointers_match = 1'b0;
      // An owed interrupt keeps its retired entry out of the free count
      if (32'(count) + 32'(u_rob.owed_q[t]) > 32'(share)) pointers_match = 1'b0;
      if (share != '0) begin
        if (32'(head_q[t] - base) >= 32'(share)) pointers_match = 1'b0;
        if (u_rob.tail_q[t] != rob_wrap_add(head_q[t], count, base, share)) pointers_match = 1'b0;
        if (u_rob.head_bank_q[t] != rob_bank(u_rob.window_q[t][0])) pointers_match = 1'b0;
        for (int k = 0; k < WINDOW; k++) begin
          if (u_rob.window_q[t][k] != rob_wrap_add(head_q[t], ROB_CNT_W'(k), base, share)) begin
            pointers_match = 1'b0;
          end
        end
      end

      // Live entries fill the partition from the head, with branch masks growing
      for (int i = 0; i < ROB_ENTRIES; i++) begin
        if (i < int'(share)) begin
          logic [ROB_IDX_W-1:0] idx;
          logic [ROB_IDX_W-1:0] next;
          idx = rob_wrap_add(head_q[t], ROB_CNT_W'(i), base, share);
          next = rob_wrap_add(head_q[t], ROB_CNT_W'(i + 1), base, share);
          if (live_q[idx] != (i < int'(count))) entries_match = 1'b0;
          if (i + 1 < int'(count) && (mask_q[idx] & ~mask_q[next]) != '0) masks_ordered = 1'b0;
        end
      end

      // A valid compare group was read at the head
      if (u_rob.group_valid_cm2_q[t] && share != '0) begin
        for (int j = 0; j < GROUP_WIDTH; j++) begin
          if (u_rob.slot_cm2_q[t][j].idx != u_rob.window_q[t][j]) stage_match = 1'b0;
          if (u_rob.slot_cm2_q[t][j].valid && !(live_q[u_rob.slot_cm2_q[t][j].idx] &&
              owner[u_rob.slot_cm2_q[t][j].idx] == t[0])) begin
            stage_match = 1'b0;
          end
        end
      end
    end

    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (u_rob.u_array.valid[e] != live_q[e]) entries_match = 1'b0;
      if (live_q[e] && u_rob.u_array.entries[e].info.br_mask != mask_q[e]) entries_match = 1'b0;
      if (live_q[e] && !thread_runs(cfg_i, owner[e])) entries_match = 1'b0;
    end
  end

  // The buffer restarts its partitions once if the configuration differs from the reset one
  logic restart_clean;

  assign restart_clean = u_rob.cfg_q == built_cfg_q && (built_cfg_q == cfg_i ||
      (live_q == '0 && u_rob.u_array.valid == '0 && u_rob.count_q == '0 &&
      u_rob.group_valid_cm2_q == '0));

  always_comb begin
    if (rst_ni && started_q) assert (restart_clean);
    // No head is kept, because this harness never asks for it
    if (rst_ni && started_q) assert (u_rob.kept_q == '0);
    if (rst_ni && started_q && built_cfg_q == cfg_i) begin
      assert (pointers_match);
      assert (entries_match);
      assert (masks_ordered);
      assert (stage_match);
    end
  end

endmodule
