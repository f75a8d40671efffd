// Load queue

module bsm_lsu_lq
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  config_e                                                        cfg_i,
    input  logic                                                           cfg_change_i,
    input  lsu_dispatch_t [GROUP_WIDTH-1:0]                                dispatch_i,
    output logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][LQ_IDX_W-1:0] alloc_idx_o,
    output logic          [NUM_THREADS-1:0][   LQ_CNT_W-1:0]               free_o,
    input  sq_entry_t     [ SQ_ENTRIES-1:0]                                sq_entry_i,
    input  logic          [ SQ_ENTRIES-1:0]                                sq_freed_i,
    input  logic                                                           exec_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                exec_idx_i,
    input  logic                                                           resend_skip_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                resend_skip_idx_i,
    input  lq_entry_t                                                      exec_entry_i,
    input  logic                                                           send_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                send_idx_i,
    input  logic                                                           send_performed_i,
    input  logic                                                           sent_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                sent_idx_i,
    input  logic                                                           twin_send_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                twin_send_idx_i,
    input  logic                                                           pair_fail_valid_i,
    input  logic          [NUM_THREADS-1:0][   LQ_IDX_W-1:0]               pair_fail_idx_i,
    input  logic          [       XLEN-1:0]                                pair_fail_data_i,
    input  logic                                                           update_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                update_idx_i,
    input  lq_state_e                                                      update_state_i,
    input  logic                                                           update_executed_i,
    input  logic          [ SQ_ENTRIES-1:0]                                update_wait_free_i,
    input  logic          [ SQ_ENTRIES-1:0]                                update_wait_addr_i,
    input  logic                                                           rsp_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                rsp_idx_i,
    input  lq_state_e                                                      rsp_state_i,
    input  logic          [       XLEN-1:0]                                rsp_data_i,
    input  logic                                                           rsp_error_i,
    input  logic                                                           twin_rsp_valid_i,
    input  logic          [   LQ_IDX_W-1:0]                                twin_rsp_idx_i,
    input  retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0]               retire_i,
    input  flush_t        [NUM_THREADS-1:0]                                flush_i,
    input  br_clear_t     [            1:0]                                br_clear_i,
    input  logic          [NUM_THREADS-1:0][  ROB_IDX_W-1:0]               rob_head_i,
    output lq_entry_t     [ LQ_ENTRIES-1:0]                                entry_o,
    output logic          [NUM_THREADS-1:0][   LQ_IDX_W-1:0]               head_o,
    output logic                                                           resend_valid_o,
    output logic          [   LQ_IDX_W-1:0]                                resend_idx_o,
    output logic          [NUM_THREADS-1:0]                                head_valid_o,
    output logic          [NUM_THREADS-1:0][   LQ_IDX_W-1:0]               head_idx_o
);

  localparam logic [NUM_THREADS-1:0][LQ_IDX_W-1:0] ResetBase = {
    lq_base(CFG_SPLIT_BOTH, 1'b1), lq_base(CFG_SPLIT_BOTH, 1'b0)
  };
  localparam logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] ResetShare = {
    lq_share(CFG_SPLIT_BOTH, 1'b1), lq_share(CFG_SPLIT_BOTH, 1'b0)
  };

  lq_entry_t [LQ_ENTRIES-1:0] entry_q, entry_d;
  logic [NUM_THREADS-1:0][LQ_IDX_W-1:0] base;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] share;
  logic [NUM_THREADS-1:0] dispatch_kill;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] alloc_count;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] retire_count;
  logic [NUM_THREADS-1:0][LQ_ENTRIES-1:0] killed;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] retire_count_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] count;
  // verilator lint_on UNUSEDSIGNAL
  logic [LQ_ENTRIES-1:0] retiring;
  logic [SQ_ENTRIES-1:0] sq_addr_known;
  logic [LQ_ENTRIES-1:0] head_waiting;
  logic [LQ_ENTRIES-1:0] entry_thread;
  logic [LQ_ENTRIES-1:0][ROB_IDX_W-1:0] entry_rob_idx;
  logic [NUM_THREADS-1:0] head_found;

  // Keep the partitions and allocation indices
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      base[t]  = lq_base(cfg_i, t[0]);
      share[t] = lq_share(cfg_i, t[0]);
    end
  end

  bsm_lsu_ring #(
      .ENTRIES    (LQ_ENTRIES),
      .IDX_W      (LQ_IDX_W),
      .CNT_W      (LQ_CNT_W),
      .RESET_BASE (ResetBase),
      .RESET_SHARE(ResetShare)
  ) u_ring (
      .clk_i,
      .rst_ni,
      .cfg_change_i,
      .base_i       (base),
      .share_i      (share),
      .alloc_count_i(alloc_count),
      .killed_i     (killed),
      .step_i       (retire_count_q),
      .removed_i    (retire_count_q),
      .alloc_idx_o,
      .head_o,
      .count_o      (count),
      .free_o
  );

  // Pick a load to send again, other than the one the port already holds
  always_comb begin
    resend_valid_o = 1'b0;
    resend_idx_o   = '0;
    for (int e = LQ_ENTRIES - 1; e >= 0; e--) begin
      if (entry_q[e].valid && entry_q[e].state == LQ_RESEND &&
          !(resend_skip_valid_i && resend_skip_idx_i == LQ_IDX_W'(e))) begin
        resend_valid_o = 1'b1;
        resend_idx_o   = LQ_IDX_W'(e);
      end
    end
  end

  // Find the access at each head a cycle ahead. An access stays at the head
  // until it is done.
  always_comb begin
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      head_waiting[e]  = entry_q[e].valid && entry_q[e].state == LQ_HEAD;
      entry_thread[e]  = entry_q[e].thread;
      entry_rob_idx[e] = entry_q[e].rob_idx;
    end
  end

  bsm_lsu_find #(
      .ENTRIES(LQ_ENTRIES),
      .IDX_W  (LQ_IDX_W)
  ) u_find (
      .clk_i,
      .rst_ni,
      .waiting_i(head_waiting),
      .thread_i (entry_thread),
      .rob_idx_i(entry_rob_idx),
      .rob_head_i,
      .found_o  (head_found),
      .idx_o    (head_idx_o)
  );

  always_comb begin
    for (int s = 0; s < SQ_ENTRIES; s++) sq_addr_known[s] = sq_entry_i[s].addr_valid;
  end

  // Update entries
  always_comb begin
    lq_entry_t written;
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t exec_old;
    // verilator lint_on UNUSEDSIGNAL
    lq_entry_t fresh;
    logic [SQ_ENTRIES-1:0] older_now;
    written = '0;
    exec_old = '0;
    fresh = '0;
    older_now = '0;
    entry_d = entry_q;
    alloc_count = '0;
    killed = '0;
    retire_count = '0;
    retiring = '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      dispatch_kill[t] = flush_i[t].valid;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (retire_i[t][k].valid && (retire_i[t][k].is_load || retire_i[t][k].fu == FU_AMO)) begin
          retiring[retire_i[t][k].lq_idx] = 1'b1;
          retire_count[t] = retire_count[t] + 1'b1;
        end
      end
    end

    // Take the response of a pair in thread 1's copy. This write comes first,
    // which keeps it off the paths from the address stage.
    if (twin_rsp_valid_i) entry_d[twin_rsp_idx_i].state = LQ_DONE;

    // Write the address stage result
    exec_old = lq_pick(entry_q, exec_idx_i);
    if (exec_valid_i && exec_old.valid) begin
      written = exec_entry_i;
      written.valid = 1'b1;
      written.thread = exec_old.thread;
      written.rob_idx = exec_old.rob_idx;
      written.br_mask = exec_old.br_mask;
      written.is_amo = exec_old.is_amo;
      written.older = exec_old.older;
      entry_d[exec_idx_i] = written;
    end

    // Record a request sent by the unit itself
    if (twin_send_valid_i) begin
      entry_d[twin_send_idx_i].state = LQ_MISS;
      entry_d[twin_send_idx_i].performed = 1'b1;
    end
    if (send_valid_i) begin
      entry_d[send_idx_i].state = LQ_MISS;
      entry_d[send_idx_i].executed = 1'b1;
      entry_d[send_idx_i].performed = send_performed_i;
    end
    if (sent_valid_i) begin
      entry_d[sent_idx_i].state = LQ_PIPE;
      entry_d[sent_idx_i].executed = 1'b1;
    end

    // Fail both copies of a paired SC without a request
    if (pair_fail_valid_i) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        entry_d[pair_fail_idx_i[t]].state = LQ_DATA;
        entry_d[pair_fail_idx_i[t]].wdata = pair_fail_data_i;
        entry_d[pair_fail_idx_i[t]].rsp_error = 1'b0;
      end
    end

    // Take the search result of the load pipeline
    if (update_valid_i) begin
      entry_d[update_idx_i].state = update_state_i;
      entry_d[update_idx_i].executed = update_executed_i;
      entry_d[update_idx_i].wait_free = update_wait_free_i;
      entry_d[update_idx_i].wait_addr = update_wait_addr_i;
    end

    // Finish a load, or keep late data until the writeback slot is free
    if (rsp_valid_i) begin
      entry_d[rsp_idx_i].state = rsp_state_i;
      if (rsp_state_i == LQ_DATA) begin
        entry_d[rsp_idx_i].wdata = rsp_data_i;
        entry_d[rsp_idx_i].rsp_error = rsp_error_i;
      end
    end

    // Release held loads and drop freed stores from the age masks
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      older_now = entry_d[e].older & ~sq_freed_i;
      entry_d[e].older = older_now;
      entry_d[e].wait_free = entry_d[e].wait_free & older_now;
      entry_d[e].wait_addr = entry_d[e].wait_addr & older_now & ~sq_addr_known;
      if (entry_q[e].valid && entry_q[e].state == LQ_HOLD && entry_d[e].state == LQ_HOLD &&
          entry_d[e].wait_free == '0 && entry_d[e].wait_addr == '0) begin
        entry_d[e].state = LQ_RESEND;
      end
    end

    // Retire, kill and clear resolved branch bits
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (entry_q[e].valid && retiring[e]) begin
        entry_d[e].valid = 1'b0;
      end else if (entry_q[e].valid && !performed_kept(
              flush_i, entry_q[e].thread, entry_q[e].performed, entry_q[e].state != LQ_MISS
          ) && is_killed(
              flush_i, entry_q[e].thread, entry_q[e].br_mask
          )) begin
        entry_d[e].valid = 1'b0;
        killed[entry_q[e].thread][e] = 1'b1;
      end
      entry_d[e].br_mask = mask_cleared(br_clear_i, entry_q[e].thread, entry_d[e].br_mask);
    end

    // Allocate, with every valid store of the thread older than the load
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (dispatch_i[k].valid && (dispatch_i[k].is_load || dispatch_i[k].is_amo) &&
          !dispatch_kill[dispatch_i[k].thread]) begin
        fresh = '0;
        fresh.valid = 1'b1;
        fresh.thread = dispatch_i[k].thread;
        fresh.rob_idx = dispatch_i[k].rob_idx;
        fresh.br_mask = mask_cleared(br_clear_i, dispatch_i[k].thread, dispatch_i[k].br_mask);
        fresh.state = LQ_WAIT_EXEC;
        fresh.is_amo = dispatch_i[k].is_amo;
        fresh.size = dispatch_i[k].mem_size;
        for (int s = 0; s < SQ_ENTRIES; s++) begin
          fresh.older[s] = sq_entry_i[s].valid && sq_entry_i[s].thread == dispatch_i[k].thread &&
              !sq_freed_i[s];
        end
        for (int j = 0; j < k; j++) begin
          if (dispatch_i[j].valid && dispatch_i[j].is_store && !dispatch_i[j].is_amo) begin
            fresh.older[dispatch_i[j].sq_idx] = 1'b1;
          end
        end
        entry_d[dispatch_i[k].lq_idx] = fresh;
        alloc_count[dispatch_i[k].thread] = alloc_count[dispatch_i[k].thread] + 1'b1;
      end
    end

    // Empty the queue on a configuration change
    if (cfg_change_i) begin
      for (int e = 0; e < LQ_ENTRIES; e++) entry_d[e].valid = 1'b0;
    end
  end

  // Count retired entries a cycle late, as the ring counts kills
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      retire_count_q <= '0;
    end else begin
      entry_q <= entry_d;
      retire_count_q <= cfg_change_i ? '0 : retire_count;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      // verilator lint_off UNUSEDSIGNAL
      lq_entry_t head_entry;
      // verilator lint_on UNUSEDSIGNAL
      head_entry = lq_pick(entry_q, head_idx_o[t]);
      head_valid_o[t] = head_found[t] && head_entry.valid && head_entry.state == LQ_HEAD;
    end
  end

  assign entry_o = entry_q;

endmodule
