// Store queue

module bsm_lsu_sq
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  config_e                                                        cfg_i,
    input  logic                                                           cfg_change_i,
    input  lsu_dispatch_t [GROUP_WIDTH-1:0]                                dispatch_i,
    output logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][SQ_IDX_W-1:0] alloc_idx_o,
    output logic          [NUM_THREADS-1:0][   SQ_CNT_W-1:0]               free_o,
    input  logic                                                           exec_valid_i,
    input  logic          [   SQ_IDX_W-1:0]                                exec_idx_i,
    input  logic          [       XLEN-1:0]                                exec_pc_i,
    input  logic          [       XLEN-1:0]                                exec_addr_i,
    input  mem_size_e                                                      exec_size_i,
    input  logic          [       XLEN-1:0]                                exec_data_i,
    input  logic          [DMEM_STRB_W-1:0]                                exec_strb_i,
    input  logic                                                           exec_device_i,
    input  retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0]               retire_i,
    input  flush_t        [NUM_THREADS-1:0]                                flush_i,
    input  br_clear_t     [            1:0]                                br_clear_i,
    input  logic          [NUM_THREADS-1:0][  ROB_IDX_W-1:0]               rob_head_i,
    input  logic                                                           release_accept_i,
    input  logic                                                           release_thread_i,
    input  logic                                                           device_accept_i,
    input  logic          [   SQ_IDX_W-1:0]                                device_idx_i,
    input  logic                                                           twin_accept_i,
    input  logic          [   SQ_IDX_W-1:0]                                twin_idx_i,
    output sq_entry_t     [ SQ_ENTRIES-1:0]                                entry_o,
    output logic          [NUM_THREADS-1:0][   SQ_IDX_W-1:0]               head_o,
    output logic          [ SQ_ENTRIES-1:0]                                freed_o,
    output logic          [NUM_THREADS-1:0]                                release_valid_o,
    output logic          [NUM_THREADS-1:0]                                release_next_valid_o,
    output logic          [NUM_THREADS-1:0][   SQ_IDX_W-1:0]               release_next_idx_o,
    output logic          [NUM_THREADS-1:0]                                device_valid_o,
    output logic          [NUM_THREADS-1:0][   SQ_IDX_W-1:0]               device_idx_o,
    output logic          [NUM_THREADS-1:0]                                committed_next_o,
    output store_view_t   [NUM_THREADS-1:0][STORE_VIEWS-1:0]               store_view_o
);

  localparam logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] ResetBase = {
    sq_base(CFG_SPLIT_BOTH, 1'b1), sq_base(CFG_SPLIT_BOTH, 1'b0)
  };
  localparam logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] ResetShare = {
    sq_share(CFG_SPLIT_BOTH, 1'b1), sq_share(CFG_SPLIT_BOTH, 1'b0)
  };

  sq_entry_t [SQ_ENTRIES-1:0] entry_q, entry_d;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] base;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] share;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] head_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] count_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] committed_q, committed_d;
  logic [NUM_THREADS-1:0][  STORE_VIEWS:0][SQ_IDX_W-1:0] view_idx;
  logic [NUM_THREADS-1:0][STORE_VIEWS-1:0][SQ_IDX_W-1:0] view_next_idx;
  store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0] view_d, view_q;
  logic [SQ_ENTRIES-1:0] device_waiting;
  logic [SQ_ENTRIES-1:0] entry_thread;
  logic [SQ_ENTRIES-1:0][ROB_IDX_W-1:0] entry_rob_idx;
  logic [NUM_THREADS-1:0] device_found;
  logic [NUM_THREADS-1:0] dispatch_kill;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] alloc_count;
  logic [NUM_THREADS-1:0][SQ_ENTRIES-1:0] killed;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] free_count;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] head_step;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] commit_count;
  logic [NUM_THREADS-1:0] retire_commit;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] retire_idx;

  // Keep the partitions and allocation indices
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      base[t] = sq_base(cfg_i, t[0]);
      share[t] = sq_share(cfg_i, t[0]);
      view_idx[t][0] = SQ_IDX_W
          '(ring_wrap(int'(head_q[t]) + int'(committed_q[t]), int'(base[t]), int'(share[t])));
      for (int v = 1; v <= STORE_VIEWS; v++) begin
        view_idx[t][v] =
            SQ_IDX_W'(ring_wrap(int'(view_idx[t][v-1]) + 1, int'(base[t]), int'(share[t])));
      end
    end
  end

  bsm_lsu_ring #(
      .ENTRIES    (SQ_ENTRIES),
      .IDX_W      (SQ_IDX_W),
      .CNT_W      (SQ_CNT_W),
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
      .step_i       (head_step),
      .removed_i    (free_count),
      .alloc_idx_o,
      .head_o       (head_q),
      .count_o      (count_q),
      .free_o
  );

  // Find the device store at each head a cycle ahead
  always_comb begin
    for (int s = 0; s < SQ_ENTRIES; s++) begin
      device_waiting[s] = entry_q[s].valid && entry_q[s].dev_wait;
      entry_thread[s]   = entry_q[s].thread;
      entry_rob_idx[s]  = entry_q[s].rob_idx;
    end
  end

  bsm_lsu_find #(
      .ENTRIES(SQ_ENTRIES),
      .IDX_W  (SQ_IDX_W)
  ) u_find (
      .clk_i,
      .rst_ni,
      .waiting_i(device_waiting),
      .thread_i (entry_thread),
      .rob_idx_i(entry_rob_idx),
      .rob_head_i,
      .found_o  (device_found),
      .idx_o    (device_idx_o)
  );

  // Find committed stores and device stores ready to leave
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      release_valid_o[t] = entry_q[head_q[t]].valid && entry_q[head_q[t]].committed &&
          !entry_q[head_q[t]].performed && committed_q[t] != '0;
      release_next_idx_o[t] =
          SQ_IDX_W'(ring_wrap(int'(head_q[t]) + 1, int'(base[t]), int'(share[t])));
      release_next_valid_o[t] = entry_q[release_next_idx_o[t]].valid &&
          entry_q[release_next_idx_o[t]].committed && committed_q[t] > SQ_CNT_W'(1);
      device_valid_o[t] = device_found[t] && entry_q[device_idx_o[t]].valid &&
          entry_q[device_idx_o[t]].dev_wait;
    end
  end

  // Describe next cycle's oldest uncommitted stores. The views move by one
  // entry when a store retires, because a release steps the head and takes
  // one committed store away at the same time. The candidate indices are
  // formed ahead of the retirement, which only selects among them.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int v = 0; v < STORE_VIEWS; v++) begin
        // verilator lint_off UNUSEDSIGNAL
        sq_entry_t view;
        // verilator lint_on UNUSEDSIGNAL
        if (cfg_change_i) view_next_idx[t][v] = base[t];
        else if (retire_commit[t]) view_next_idx[t][v] = view_idx[t][v+1];
        else view_next_idx[t][v] = view_idx[t][v];
        view = entry_d[view_next_idx[t][v]];
        // The thread test stands for the count, which an empty partition needs
        view_d[t][v].valid = view.valid && !view.committed && view.thread == t[0];
        view_d[t][v].rob_idx = view.rob_idx;
        view_d[t][v].sq_idx = view_next_idx[t][v];
        view_d[t][v].addr_valid = view.addr_valid;
        view_d[t][v].addr = view.addr;
        view_d[t][v].size = view.size;
        view_d[t][v].data = extract(view.data, view.addr[LANE_OFS_W-1:0], view.size, 1'b1);
      end
      committed_next_o[t] = committed_d[t] != '0;
    end
  end

  // Update entries
  always_comb begin
    sq_entry_t fresh;
    fresh = '0;
    entry_d = entry_q;
    committed_d = committed_q;
    freed_o = '0;
    alloc_count = '0;
    killed = '0;
    free_count = '0;
    commit_count = '0;
    retire_commit = '0;
    retire_idx = '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      dispatch_kill[t] = flush_i[t].valid;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (retire_i[t][k].valid && retire_i[t][k].is_store && retire_i[t][k].fu != FU_AMO) begin
          retire_commit[t] = 1'b1;
          retire_idx[t] = retire_i[t][k].sq_idx;
        end
      end
    end

    // Commit retired stores, free performed device stores at once
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (retire_commit[t]) begin
        if (entry_q[retire_idx[t]].performed) begin
          entry_d[retire_idx[t]].valid = 1'b0;
          freed_o[retire_idx[t]] = 1'b1;
          free_count[t] = free_count[t] + 1'b1;
        end else begin
          entry_d[retire_idx[t]].committed = 1'b1;
          commit_count[t] = commit_count[t] + 1'b1;
        end
      end
    end

    // Free the released store and, in redundant mode, its twin
    if (release_accept_i) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (release_thread_i == t[0] || (cfg_i == CFG_REDUNDANT && t == 1 &&
                                          entry_q[head_q[t]].valid &&
                                          entry_q[head_q[t]].committed)) begin
          entry_d[head_q[t]].valid = 1'b0;
          freed_o[head_q[t]] = 1'b1;
          free_count[t] = free_count[t] + 1'b1;
        end
      end
    end

    // Step the head by one entry when a store leaves it
    for (int t = 0; t < NUM_THREADS; t++) head_step[t] = SQ_CNT_W'(free_count[t] != '0);

    // Mark a device store as performed
    if (twin_accept_i) begin
      entry_d[twin_idx_i].dev_wait  = 1'b0;
      entry_d[twin_idx_i].performed = 1'b1;
    end
    if (device_accept_i) begin
      entry_d[device_idx_i].dev_wait  = 1'b0;
      entry_d[device_idx_i].performed = 1'b1;
    end

    // Write address and data
    if (exec_valid_i && entry_q[exec_idx_i].valid) begin
      entry_d[exec_idx_i].addr_valid = 1'b1;
      entry_d[exec_idx_i].pc = exec_pc_i;
      entry_d[exec_idx_i].addr = exec_addr_i;
      entry_d[exec_idx_i].size = exec_size_i;
      entry_d[exec_idx_i].data = exec_data_i;
      entry_d[exec_idx_i].strb = exec_strb_i;
      entry_d[exec_idx_i].dev_wait = exec_device_i;
    end

    // Kill uncommitted stores and clear resolved branch bits
    for (int s = 0; s < SQ_ENTRIES; s++) begin
      logic retiring;
      retiring = retire_commit[entry_q[s].thread] && retire_idx[entry_q[s].thread] == SQ_IDX_W'(s);
      // A performed device store stays through a recovery flush and retires on
      // its response. Only the thread flush of a trap on its error response
      // removes it, since no other thread flush meets it at the head.
      if (entry_q[s].valid && !entry_q[s].committed && !retiring && !performed_kept(
              flush_i, entry_q[s].thread, entry_q[s].performed, 1'b1
          ) && is_killed(
              flush_i, entry_q[s].thread, entry_q[s].br_mask
          )) begin
        entry_d[s].valid = 1'b0;
        freed_o[s] = 1'b1;
        killed[entry_q[s].thread][s] = 1'b1;
      end
      entry_d[s].br_mask = mask_cleared(br_clear_i, entry_q[s].thread, entry_d[s].br_mask);
    end

    // Allocate
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (dispatch_i[k].valid && dispatch_i[k].is_store && !dispatch_i[k].is_amo &&
          !dispatch_kill[dispatch_i[k].thread]) begin
        fresh = '0;
        fresh.valid = 1'b1;
        fresh.thread = dispatch_i[k].thread;
        fresh.rob_idx = dispatch_i[k].rob_idx;
        fresh.br_mask = mask_cleared(br_clear_i, dispatch_i[k].thread, dispatch_i[k].br_mask);
        fresh.size = dispatch_i[k].mem_size;
        entry_d[dispatch_i[k].sq_idx] = fresh;
        alloc_count[dispatch_i[k].thread] = alloc_count[dispatch_i[k].thread] + 1'b1;
      end
    end

    // Count committed stores
    for (int t = 0; t < NUM_THREADS; t++) begin
      committed_d[t] = committed_q[t] + commit_count[t] -
          ((release_accept_i && (release_thread_i == t[0] ||
                                 (cfg_i == CFG_REDUNDANT && t == 1 && committed_q[t] != '0)))
           ? SQ_CNT_W'(1) : SQ_CNT_W'(0));
    end

    // Empty the queue on a configuration change
    if (cfg_change_i) begin
      committed_d = '0;
      for (int s = 0; s < SQ_ENTRIES; s++) entry_d[s].valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      committed_q <= '0;
      view_q <= '0;
    end else begin
      entry_q <= entry_d;
      committed_q <= committed_d;
      view_q <= view_d;
    end
  end

  assign entry_o = entry_q;
  assign head_o = head_q;
  assign store_view_o = view_q;

endmodule
