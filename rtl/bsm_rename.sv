// Rename unit

module bsm_rename
  import bsm_pkg::*;
  import bsm_rename_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  config_e                                           cfg_i,
    input  uop_t          [ GROUP_WIDTH-1:0]                  rn1_uop_i,
    input  logic          [ GROUP_WIDTH-1:0]                  rn1_valid_i,
    input  logic                                              rn1_thread_i,
    output rn_uop_t       [ GROUP_WIDTH-1:0]                  ds_uop_o,
    output logic          [ GROUP_WIDTH-1:0]                  ds_valid_o,
    output logic                                              ds_thread_o,
    output logic          [ NUM_THREADS-1:0][ PREG_CNT_W-1:0] freelist_count_o,
    output logic          [ NUM_THREADS-1:0][ CKPT_CNT_W-1:0] ckpt_free_o,
    input  flush_t        [ NUM_THREADS-1:0]                  flush_i,
    input  logic          [ NUM_THREADS-1:0]                  flush_keep_i,
    input  br_clear_t     [             1:0]                  br_clear_i,
    input  retire_t       [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input  wakeup_t       [  NUM_WAKEUP-1:0]                  wakeup_i,
    input  load_confirm_t                                     load_confirm_i,
    input  pending_preg_t [ NUM_THREADS-1:0]                  pending_preg_i,
    input  logic                                              rebuild_start_i,
    input  switch_t                                           switch_i,
    output rf_copy_t      [NUM_WB_PORTS-1:0]                  rf_copy_o,
    output logic                                              busy_o,
    output err_t                                              err_o
);

  localparam int unsigned NUM_SET = 2;

  // Flushes and checkpoints
  logic          [NUM_THREADS-1:0]                              branch_flush;
  logic          [NUM_THREADS-1:0]                              thread_flush;
  logic                                                         rebuild_start;
  br_mask_t      [NUM_THREADS-1:0]                              ckpt_busy;
  br_mask_t      [NUM_THREADS-1:0]                              clear_mask;
  br_mask_t      [NUM_THREADS-1:0]                              release_mask;
  map_t          [NUM_THREADS-1:0]                              restore_a;
  map_t          [NUM_THREADS-1:0]                              restore_b;
  fl_ptr_t       [NUM_THREADS-1:0]                              restore_ptr;

  // Map tables
  map_t          [NUM_THREADS-1:0]                              spec_a;
  map_t          [NUM_THREADS-1:0]                              spec_b;
  map_t          [NUM_THREADS-1:0]                              comm_a;
  map_t          [NUM_THREADS-1:0]                              comm_b;

  // Free lists
  logic          [NUM_THREADS-1:0][GROUP_CNT_W-1:0]             fl_pop_count;
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][  PREG_W:0] fl_head;
  fl_ptr_t       [NUM_THREADS-1:0]                              fl_spec_ptr;
  logic          [NUM_THREADS-1:0]                              fl_spec_err;
  logic          [NUM_THREADS-1:0]                              fl_commit_err;
  logic          [NUM_THREADS-1:0]                              fl_tail_err;
  logic          [NUM_THREADS-1:0][GROUP_CNT_W-1:0]             fl_commit_count;
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             fl_push_valid;
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] fl_push_preg;

  // Register state
  logic          [  NUM_PREGS-1:0]                              alloc;
  logic          [  NUM_PREGS-1:0]                              ready;
  logic          [  NUM_PREGS-1:0]                              wake;
  logic          [    NUM_SET-1:0]                              set_valid;
  logic          [    NUM_SET-1:0][     PREG_W-1:0]             set_preg;
  logic          [    NUM_SET-1:0]                              set_ready;

  // Rename 1
  logic                                                         rn1_kill;
  logic          [GROUP_WIDTH-1:0]                              rn1_live;
  logic          [GROUP_WIDTH-1:0]                              rn1_writes;
  logic          [GROUP_WIDTH-1:0][     PREG_W-1:0]             rn1_prd;
  br_mask_t      [GROUP_WIDTH-1:0]                              rn1_mask;
  br_mask_t                                                     rn1_new_ckpts;
  logic          [GROUP_CNT_W-1:0]                              rn1_pop_total;
  rn2_slot_t     [GROUP_WIDTH-1:0]                              rn1_slot;

  // Rename 2
  rn2_slot_t     [GROUP_WIDTH-1:0]                              rn2_q;
  logic          [GROUP_WIDTH-1:0]                              rn2_valid_q;
  logic                                                         rn2_thread_q;
  logic                                                         rn2_kill;
  logic          [GROUP_WIDTH-1:0]                              rn2_live;
  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][PREG_W-1:0] rn2_value;
  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_fix;
  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_bad;
  lookup_flags_t [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_flags;
  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][AREG_W-1:0] rn2_areg;
  logic          [GROUP_WIDTH-1:0]                              rn2_hold;
  code_t         [GROUP_WIDTH-1:0]                              rn2_old_code;
  br_mask_t      [GROUP_WIDTH-1:0]                              rn2_mask;
  rob_early_t    [GROUP_WIDTH-1:0]                              rn2_rob;

  // Dispatch
  rn_uop_t       [GROUP_WIDTH-1:0]                              ds_q;
  logic          [GROUP_WIDTH-1:0]                              ds_valid_q;
  logic                                                         ds_thread_q;

  // Retirement
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             ret_writes;
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             ret_alloc_err;
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] ret_prd;
  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] ret_old_prd;
  logic          [NUM_THREADS-1:0]                              ret_ptr_err;

  // Rebuild engine
  logic                                                         rebuild_busy;
  logic                                                         rebuild_we;
  logic                                                         rebuild_thread;
  logic          [     AREG_W-1:0]                              rebuild_areg;
  code_t                                                        rebuild_code;
  logic          [NUM_THREADS-1:0]                              rebuild_fill;
  logic          [     PREG_W-1:0]                              rebuild_fill_preg;
  err_t                                                         rebuild_err;

  function automatic br_mask_t lowest_one(br_mask_t mask);
    br_mask_t result;
    result = '0;
    for (int c = NUM_CKPTS - 1; c >= 0; c--) begin
      if (mask[c]) result = br_mask_t'(1) << c;
    end
    return result;
  endfunction

  function automatic logic [CKPT_ID_W-1:0] onehot_to_id(br_mask_t onehot);
    logic [CKPT_ID_W-1:0] id;
    id = '0;
    for (int c = 0; c < NUM_CKPTS; c++) begin
      if (onehot[c]) id = id | CKPT_ID_W'(c);
    end
    return id;
  endfunction

  // Decode flushes
  assign rebuild_start = switch_i.valid || rebuild_start_i;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      branch_flush[t] = |flush_i[t].kill_mask;
      thread_flush[t] = flush_i[t].kill_all && !flush_keep_i[t];
    end
  end

  // Rename 1: pops, checkpoint choice and in-group dependence
  assign rn1_kill = flush_i[rn1_thread_i].valid || rebuild_start || rebuild_busy;

  always_comb begin
    logic     [GROUP_CNT_W-1:0] pops;
    br_mask_t                   free;
    br_mask_t                   group_ckpts;
    logic     [   FL_PTR_W-1:0] spec_ptr;
    logic     [       PREG_W:0] entry;

    spec_ptr      = fl_spec_ptr[rn1_thread_i][FL_PTR_W-1:0];
    free          = ~ckpt_busy[rn1_thread_i];
    group_ckpts   = '0;
    pops          = '0;
    rn1_new_ckpts = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      rn1_live[k]        = rn1_valid_i[k] && !rn1_kill;
      rn1_writes[k]      = rn1_live[k] && rn1_uop_i[k].rd_used && rn1_uop_i[k].rd != '0;
      rn1_slot[k]        = '0;
      rn1_slot[k].uop    = rn1_uop_i[k];
      rn1_slot[k].writes = rn1_writes[k];

      // Pop the next free register
      entry              = fl_head[rn1_thread_i][pops];
      rn1_prd[k]         = rn1_writes[k] ? entry[PREG_W-1:0] : '0;
      rn1_slot[k].prd    = rn1_prd[k];
      if (rn1_writes[k]) begin
        rn1_slot[k].entry_err = ^entry;
        rn1_slot[k].ptr_err   = fl_spec_err[rn1_thread_i];
        rn1_slot[k].alloc_err = 32'(rn1_prd[k]) >= NUM_PREGS || alloc[rn1_prd[k]];
        for (int j = 0; j < k; j++) begin
          if (rn1_writes[j] && rn1_prd[j] == rn1_prd[k]) rn1_slot[k].alloc_err = 1'b1;
        end
        pops = pops + 1'b1;
      end

      // Mask of older unresolved checkpoints
      rn1_mask[k] = (ckpt_busy[rn1_thread_i] & ~clear_mask[rn1_thread_i]) | group_ckpts;
      rn1_slot[k].br_mask = rn1_mask[k];

      // Take the lowest free checkpoint
      if (rn1_live[k] && rn1_uop_i[k].needs_ckpt) begin
        rn1_slot[k].ckpt_valid = 1'b1;
        rn1_slot[k].ckpt_id = onehot_to_id(lowest_one(free));
        rn1_slot[k].ckpt_ptr = {^(spec_ptr + FL_PTR_W'(pops)), spec_ptr + FL_PTR_W'(pops)};
        group_ckpts = group_ckpts | lowest_one(free);
        free = free & ~lowest_one(free);
      end

      // Resolve sources against older writers, else read both map copies
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        logic [AREG_W-1:0] areg;
        logic              used;
        logic              forward;
        logic [PREG_W-1:0] value;

        case (l)
          LOOKUP_RS1: begin
            areg = rn1_uop_i[k].rs1;
            used = rn1_uop_i[k].rs1_used;
          end
          LOOKUP_RS2: begin
            areg = rn1_uop_i[k].rs2;
            used = rn1_uop_i[k].rs2_used;
          end
          default: begin
            areg = rn1_uop_i[k].rd;
            used = rn1_uop_i[k].rd_used;
          end
        endcase
        used    = used && areg != '0;
        forward = 1'b0;
        value   = '0;

        // Previous group of the same thread writes the map at this edge
        if (rn2_thread_q == rn1_thread_i) begin
          for (int j = 0; j < GROUP_WIDTH; j++) begin
            if (rn2_valid_q[j] && rn2_q[j].writes && rn2_q[j].uop.rd == areg) begin
              forward = 1'b1;
              value   = rn2_q[j].prd;
            end
          end
        end
        for (int j = 0; j < k; j++) begin
          if (rn1_writes[j] && rn1_uop_i[j].rd == areg) begin
            forward = 1'b1;
            value   = rn1_prd[j];
          end
        end

        rn1_slot[k].map_read[l]  = used && !forward;
        rn1_slot[k].fwd_value[l] = used ? value : '0;
        rn1_slot[k].code_a[l]    = map_entry(spec_a[rn1_thread_i], areg);
        rn1_slot[k].code_b[l]    = map_entry(spec_b[rn1_thread_i], areg);
      end
    end
    rn1_new_ckpts = group_ckpts;
    rn1_pop_total = pops;
  end

  // Pop from the renaming thread only
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      fl_pop_count[t] = rn1_thread_i == t[0] ? rn1_pop_total : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn2_valid_q  <= '0;
      rn2_thread_q <= 1'b0;
    end else begin
      rn2_valid_q  <= rn1_live;
      rn2_thread_q <= rn1_thread_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rn2_q <= rn1_slot;
  end

  // Rename 2: kill and hold
  assign rn2_kill = flush_i[rn2_thread_q].valid || rebuild_start;

  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_rn2_slot
    assign rn2_areg[k][LOOKUP_RS1] = rn2_q[k].uop.rs1;
    assign rn2_areg[k][LOOKUP_RS2] = rn2_q[k].uop.rs2;
    assign rn2_areg[k][LOOKUP_RD] = rn2_q[k].uop.rd;

    assign rn2_live[k] = rn2_valid_q[k] && !rn2_kill;
    assign rn2_hold[k] = rn2_q[k].entry_err || rn2_q[k].ptr_err || rn2_q[k].alloc_err || |rn2_bad[k];
  end

  // Map tables, with the rename 2 correction and write-back
  bsm_rename_maps u_maps (
      .clk_i,
      .spec_a_o        (spec_a),
      .spec_b_o        (spec_b),
      .comm_a_o        (comm_a),
      .comm_b_o        (comm_b),
      .rn2_slot_i      (rn2_q),
      .rn2_live_i      (rn2_live),
      .rn2_thread_i    (rn2_thread_q),
      .rn2_areg_i      (rn2_areg),
      .rn2_value_o     (rn2_value),
      .rn2_fix_o       (rn2_fix),
      .rn2_bad_o       (rn2_bad),
      .rn2_flags_o     (rn2_flags),
      .rn2_old_code_o  (rn2_old_code),
      .thread_flush_i  (thread_flush),
      .branch_flush_i  (branch_flush),
      .restore_a_i     (restore_a),
      .restore_b_i     (restore_b),
      .retire_i,
      .commit_i        (ret_writes),
      .rebuild_we_i    (rebuild_we),
      .rebuild_thread_i(rebuild_thread),
      .rebuild_areg_i  (rebuild_areg),
      .rebuild_code_i  (rebuild_code)
  );

  // Checkpoints
  bsm_rename_ckpt u_ckpt (
      .clk_i,
      .rst_ni,
      .flush_i,
      .thread_flush_i(thread_flush),
      .br_clear_i,
      .clear_i       (rebuild_start || rebuild_busy),
      .rn1_thread_i,
      .rn1_slot_i    (rn1_slot),
      .rn1_new_i     (rn1_new_ckpts),
      .rn2_slot_i    (rn2_q),
      .rn2_live_i    (rn2_live),
      .rn2_thread_i  (rn2_thread_q),
      .rn2_old_code_i(rn2_old_code),
      .spec_a_i      (spec_a),
      .spec_b_i      (spec_b),
      .busy_o        (ckpt_busy),
      .clear_mask_o  (clear_mask),
      .release_mask_o(release_mask),
      .restore_a_o   (restore_a),
      .restore_b_o   (restore_b),
      .restore_ptr_o (restore_ptr),
      .free_o        (ckpt_free_o)
  );

  // Form the reorder-buffer fields, so that its write holds only the steering
  always_comb begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      rn2_mask[k] = rn2_q[k].br_mask & ~clear_mask[rn2_thread_q];
      rn2_rob[k]  = rob_early(rn2_q[k].uop, rn2_q[k].prd, rn2_value[k][LOOKUP_RD], rn2_mask[k]);
    end
  end

  // Dispatch register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_valid_q  <= '0;
      ds_thread_q <= 1'b0;
    end else begin
      ds_valid_q  <= rn2_live;
      ds_thread_q <= rn2_thread_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      ds_q[k].rob        <= rn2_rob[k];
      ds_q[k].uop        <= rn2_q[k].uop;
      ds_q[k].thread     <= rn2_thread_q;
      ds_q[k].prs1       <= rn2_value[k][LOOKUP_RS1];
      ds_q[k].prs2       <= rn2_value[k][LOOKUP_RS2];
      ds_q[k].prd        <= rn2_q[k].prd;
      ds_q[k].old_prd    <= rn2_value[k][LOOKUP_RD];
      ds_q[k].prs1_ready <= 1'b0;
      ds_q[k].prs2_ready <= 1'b0;
      ds_q[k].ckpt_valid <= rn2_q[k].ckpt_valid;
      ds_q[k].ckpt_id    <= rn2_q[k].ckpt_id;
      ds_q[k].br_mask    <= rn2_mask[k];
      ds_q[k].hold       <= rn2_hold[k];
    end
  end

  // Read the ready table in dispatch, with this cycle's wakeups
  always_comb begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      ds_uop_o[k] = ds_q[k];
      ds_uop_o[k].prs1_ready = !ds_q[k].uop.rs1_used || ready[ds_q[k].prs1] || wake[ds_q[k].prs1];
      ds_uop_o[k].prs2_ready = !ds_q[k].uop.rs2_used || ready[ds_q[k].prs2] || wake[ds_q[k].prs2];
    end
  end

  assign ds_valid_o  = ds_valid_q;
  assign ds_thread_o = ds_thread_q;

  // Retirement: committed writes and frees
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [GROUP_CNT_W-1:0] commits;

      commits = '0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        ret_writes[t][k] = retire_i[t][k].valid && retire_i[t][k].rd_used
            && retire_i[t][k].rd != '0;
        ret_prd[t][k] = retire_i[t][k].prd;
        ret_old_prd[t][k] = retire_i[t][k].old_prd;
        if (ret_writes[t][k]) commits = commits + 1'b1;
        ret_alloc_err[t][k] = ret_writes[t][k] && (32'(retire_i[t][k].old_prd) >= NUM_PREGS
            || !alloc[retire_i[t][k].old_prd]);
        for (int j = 0; j < k; j++) begin
          if (ret_writes[t][j] && ret_writes[t][k]
              && retire_i[t][j].old_prd == retire_i[t][k].old_prd) begin
            ret_alloc_err[t][k] = 1'b1;
          end
        end
      end
      fl_commit_count[t] = commits;
      ret_ptr_err[t] = fl_commit_err[t] || fl_tail_err[t];
    end
  end

  // Rebuild engine
  bsm_rename_rebuild u_rebuild (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .start_i     (rebuild_start),
      .comm_a_i    (comm_a),
      .comm_b_i    (comm_b),
      .alloc_i     (alloc),
      .pending_preg_i,
      .switch_i,
      .busy_o      (rebuild_busy),
      .map_we_o    (rebuild_we),
      .map_thread_o(rebuild_thread),
      .map_areg_o  (rebuild_areg),
      .map_code_o  (rebuild_code),
      .set_valid_o (set_valid),
      .set_preg_o  (set_preg),
      .set_ready_o (set_ready),
      .fill_o      (rebuild_fill),
      .fill_preg_o (rebuild_fill_preg),
      .copy_o      (rf_copy_o),
      .err_o       (rebuild_err)
  );

  assign busy_o = rebuild_busy;

  // Free lists
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        fl_push_valid[t][k] = ret_writes[t][k];
        fl_push_preg[t][k]  = retire_i[t][k].old_prd;
      end
      if (rebuild_busy) begin
        fl_push_valid[t]    = '0;
        fl_push_valid[t][0] = rebuild_fill[t];
        fl_push_preg[t][0]  = rebuild_fill_preg;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_freelist
    bsm_rename_freelist u_freelist (
        .clk_i,
        .rst_ni,
        .clear_i         (rebuild_start),
        .pop_count_i     (fl_pop_count[t]),
        .head_o          (fl_head[t]),
        .spec_ptr_o      (fl_spec_ptr[t]),
        .spec_ptr_err_o  (fl_spec_err[t]),
        .commit_ptr_err_o(fl_commit_err[t]),
        .tail_ptr_err_o  (fl_tail_err[t]),
        .restore_i       (branch_flush[t]),
        .restore_ptr_i   (restore_ptr[t]),
        .thread_flush_i  (thread_flush[t]),
        .commit_count_i  (fl_commit_count[t]),
        .push_valid_i    (fl_push_valid[t]),
        .push_preg_i     (fl_push_preg[t]),
        .count_o         (freelist_count_o[t])
    );
  end

  // Allocated and ready bits
  bsm_rename_regstate #(
      .NUM_SET(NUM_SET)
  ) u_regstate (
      .clk_i,
      .rst_ni,
      .clear_i       (rebuild_start),
      .pop_valid_i   (rn1_writes),
      .pop_preg_i    (rn1_prd),
      .pop_mask_i    (rn1_mask),
      .pop_thread_i  (rn1_thread_i),
      .free_valid_i  (ret_writes),
      .free_preg_i   (ret_old_prd),
      .retire_valid_i(ret_writes),
      .retire_preg_i (ret_prd),
      .restore_i     (branch_flush),
      .restore_ckpt_i({flush_i[1].ckpt_id, flush_i[0].ckpt_id}),
      .thread_flush_i(thread_flush),
      .release_i     (release_mask),
      .set_valid_i   (set_valid),
      .set_preg_i    (set_preg),
      .set_ready_i   (set_ready),
      .wakeup_i,
      .load_confirm_i,
      .alloc_o       (alloc),
      .ready_o       (ready),
      .wake_o        (wake)
  );

  // Error report
  bsm_rename_errors u_errors (
      .clk_i,
      .rst_ni,
      .rn2_slot_i      (rn2_q),
      .rn2_live_i      (rn2_live),
      .rn2_thread_i    (rn2_thread_q),
      .rn2_areg_i      (rn2_areg),
      .rn2_fix_i       (rn2_fix),
      .rn2_bad_i       (rn2_bad),
      .rn2_flags_i     (rn2_flags),
      .retire_i,
      .free_i          (ret_writes),
      .free_alloc_err_i(ret_alloc_err),
      .free_ptr_err_i  (ret_ptr_err),
      .rebuild_err_i   (rebuild_err),
      .err_o
  );

endmodule
