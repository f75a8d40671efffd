// Fetch unit

module bsm_fetch
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  config_e                                         cfg_i,
    input  logic        [ NUM_THREADS-1:0][       XLEN-1:0] boot_addr_i,
    input  logic        [ NUM_THREADS-1:0]                  fetch_stop_i,
    input  logic        [ NUM_THREADS-1:0][   ICOUNT_W-1:0] icount_i,
    input  flush_t      [ NUM_THREADS-1:0]                  flush_i,
    input  br_resolve_t [             1:0]                  resolve_i,
    input  retire_t     [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input  logic        [ NUM_THREADS-1:0]                  retire_kept_i,
    output logic                                            ifetch_req_valid_o,
    input  logic                                            ifetch_req_ready_i,
    output logic        [        XLEN-1:0]                  ifetch_req_addr_o,
    output logic        [ IFETCH_ID_W-1:0]                  ifetch_req_id_o,
    input  logic                                            ifetch_rsp_valid_i,
    input  logic        [FETCH_DATA_W-1:0]                  ifetch_rsp_data_i,
    input  logic        [ IFETCH_ID_W-1:0]                  ifetch_rsp_id_i,
    input  logic                                            ifetch_rsp_error_i,
    output fq_entry_t   [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] fq_head_o,
    output logic        [ NUM_THREADS-1:0][   FQ_CNT_W-1:0] fq_count_o,
    input  logic        [ NUM_THREADS-1:0][GROUP_CNT_W-1:0] fq_pop_i
);

  // Sizes
  localparam int unsigned ROOM_W = FQ_CNT_W + 2;
  localparam int unsigned FTQ_READS = NUM_RESOLVE + 1;
  localparam int unsigned FTQ_READ_FLUSH = NUM_RESOLVE;
  localparam int unsigned BTB_PUSH = 3;

  // Branch kill restore, applied in the cycle after the kill
  typedef struct packed {
    logic            valid;
    logic            branch;
    logic            clear;
    logic            taken;
    logic            shift;
    logic            push;
    logic            pop;
    logic [XLEN-1:0] pc;
  } restore_t;

  // Predecode redirect, applied to the return stack and the BTB a cycle late
  typedef struct packed {
    logic                 valid;
    logic                 thread;
    logic [RAS_PTR_W-1:0] ras_ptr;
    logic [XLEN-1:0]      ras_top;
    logic                 call;
    logic [XLEN-1:0]      return_addr;
    btb_update_t          btb_update;
  } fix_t;

  // Per-thread state
  logic        [ NUM_THREADS-1:0][        XLEN-1:0]                         pc_q;
  logic        [ NUM_THREADS-1:0][     GHIST_W-1:0]                         ghist_q;
  logic                                                                     boot_q;
  fix_t                                                                     fix_q;
  logic                                                                     tie_q;
  logic                                                                     victim_q;
  logic                                                                     redundant;

  // Port slots and the request stage
  logic        [ NUM_THREADS-1:0][IFETCH_SLOTS-1:0]                         slot_taken;
  logic        [ NUM_THREADS-1:0][IFETCH_SLOTS-1:0]                         slot_busy;
  logic        [ NUM_THREADS-1:0][      ROOM_W-1:0]                         inflight;
  logic                                                                     load_rq;
  logic                                                                     load_thread_rq;
  logic        [      SLOT_W-1:0]                                           load_slot_rq;
  request_t                                                                 load_req_rq;
  logic                                                                     load_predicted_rq;
  logic        [        XLEN-1:0]                                           load_next_rq;
  logic                                                                     load_dropped_rq;
  logic                                                                     drop_rq;
  logic                                                                     drop_thread_rq;
  logic        [      SLOT_W-1:0]                                           drop_slot_rq;
  logic        [ NUM_THREADS-1:0]                                           ftq_request;
  logic        [ NUM_THREADS-1:0]                                           ftq_pending;
  logic        [ NUM_THREADS-1:0][   FTQ_IDX_W-1:0]                         ftq_request_idx;
  ftq_entry_t  [ NUM_THREADS-1:0]                                           ftq_request_entry;
  logic        [ NUM_THREADS-1:0]                                           alloc_f2;
  logic        [ NUM_THREADS-1:0]                                           alloc_requested;
  logic        [ NUM_THREADS-1:0][      SLOT_W-1:0]                         predict_slot;
  logic        [ NUM_THREADS-1:0]                                           urgent;
  logic        [ NUM_THREADS-1:0]                                           waiting;
  logic        [ NUM_THREADS-1:0]                                           idle;
  logic                                                                     predict_merge;

  // Stage _f1
  logic        [ NUM_THREADS-1:0]                                           eligible_f1;
  logic        [ NUM_THREADS-1:0]                                           pool_f1;
  logic                                                                     active_f1;
  logic                                                                     valid_f1;
  logic                                                                     thread_f1;
  logic        [        XLEN-1:0]                                           pc_f1;
  logic                                                                     tie_f1;
  logic                                                                     kill_f1;
  logic        [   PHT_ROW_W-1:0]                                           row_f1;

  // Stage _f2
  logic                                                                     valid_f2_q;
  logic                                                                     thread_f2_q;
  logic        [        XLEN-1:0]                                           pc_f2_q;
  logic        [   PHT_ROW_W-1:0]                                           row_f2_q;
  logic                                                                     live_f2;
  btb_entry_t  [    BTB_WAYS-1:0]                                           btb_f2;
  logic        [PHT_ROW_BITS-1:0]                                           pht_f2;
  logic        [    BTB_WAYS-1:0]                                           match_f2;
  logic        [    BTB_WAYS-1:0]                                           usable_f2;
  logic        [    BTB_WAYS-1:0]                                           way_valid_f2;
  logic        [    BTB_WAYS-1:0][FETCH_SLOT_W-1:0]                         way_slot_f2;
  logic        [   BTB_WAY_W-1:0]                                           way_f2;
  logic        [    BTB_WAYS-1:0]                                           branch_f2;
  logic        [    BTB_WAYS-1:0]                                           fire_f2;
  btb_entry_t                                                               entry_f2;
  logic        [        XLEN-1:0]                                           slot_pc_f2;
  logic                                                                     taken_f2;
  logic                                                                     ghist_bit_f2;
  logic        [        XLEN-1:0]                                           target_f2;
  logic                                                                     redirect_f2;
  logic                                                                     ghist_shift_f2;
  logic                                                                     ghist_pair_f2;
  logic                                                                     push_f2;
  logic                                                                     pop_f2;
  request_t                                                                 predict_f2;

  // Stage _f3
  logic                                                                     valid_f3;
  logic        [FETCH_DATA_W-1:0]                                           data_f3;
  lane_t       [FETCH_INSTRS-1:0]                                           lane_f3;
  logic        [        XLEN-1:0]                                           next_block_f3;
  logic                                                                     error_f3;
  request_t                                                                 req_f3;
  logic                                                                     thread_f3;
  logic                                                                     live_f3;
  logic                                                                     fix_f3;
  logic                                                                     redirect_f3;
  logic        [        XLEN-1:0]                                           target_f3;
  logic                                                                     call_f3;
  logic        [        XLEN-1:0]                                           return_addr_f3;
  logic        [ BLOCK_CNT_W-1:0]                                           write_count_f3;
  fq_entry_t   [FETCH_INSTRS-1:0]                                           write_entry_f3;
  btb_update_t                                                              btb_update_f3;

  // Fetch queues, target queues and return stacks
  logic        [ NUM_THREADS-1:0][    FQ_CNT_W-1:0]                         fq_count;
  logic        [ NUM_THREADS-1:0][             1:0]                         ftq_room_next;
  logic        [ NUM_THREADS-1:0][             1:0]                         ftq_room_q;
  logic        [ NUM_THREADS-1:0][   FTQ_IDX_W-1:0]                         ftq_tail;
  logic        [ NUM_THREADS-1:0][   FTQ_READS-1:0]                         ftq_read_load;
  logic        [ NUM_THREADS-1:0][   FTQ_READS-1:0][         FTQ_IDX_W-1:0] ftq_read_idx;
  logic        [ NUM_THREADS-1:0][   FTQ_READS-1:0][$bits(ftq_entry_t)-1:0] ftq_read_data;
  logic        [ NUM_THREADS-1:0][   RAS_PTR_W-1:0]                         ras_ptr;
  logic        [ NUM_THREADS-1:0][        XLEN-1:0]                         ras_top;

  // Flush restore
  br_resolve_t [             1:0]                                           resolve_q;
  ftq_entry_t  [ NUM_THREADS-1:0]                                           flush_entry;
  logic        [ NUM_THREADS-1:0]                                           flush_match;
  br_resolve_t [ NUM_THREADS-1:0]                                           flush_resolve;
  logic        [ NUM_THREADS-1:0]                                           flush_branch;
  restore_t    [ NUM_THREADS-1:0]                                           restore_q;

  // Training
  br_resolve_t [ NUM_RESOLVE-1:0]                                           resolve_train;
  logic        [ NUM_RESOLVE-1:0]                                           train_thread;
  ftq_entry_t  [ NUM_RESOLVE-1:0]                                           train_entry;
  logic        [ NUM_RESOLVE-1:0]                                           pht_push;
  logic        [ NUM_RESOLVE-1:0][   PHT_ROW_W-1:0]                         pht_push_row;
  logic        [ NUM_RESOLVE-1:0][   PHT_COL_W-1:0]                         pht_push_col;
  logic        [ NUM_RESOLVE-1:0][             1:0]                         pht_push_counter;
  logic        [ NUM_RESOLVE-1:0]                                           btb_train;
  btb_update_t [ NUM_RESOLVE-1:0]                                           btb_train_update;
  logic        [    BTB_PUSH-1:0]                                           btb_push;
  btb_update_t [    BTB_PUSH-1:0]                                           btb_push_update;
  logic        [    BTB_PUSH-1:0][   BTB_SET_W-1:0]                         btb_push_set;
  logic        [    BTB_PUSH-1:0][   BTB_WAY_W-1:0]                         btb_push_way;
  logic        [    BTB_PUSH-1:0][ BTB_ENTRY_W-1:0]                         btb_push_entry;
  logic                                                                     btb_alloc;

  // Events and counts that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                     rsp_discard;
  logic        [ NUM_THREADS-1:0][  SLOT_COUNT-1:0]                         slot_dropped;
  logic        [ NUM_THREADS-1:0][     FTQ_IDX_W:0]                         ftq_count;
  logic        [      SLOT_W-1:0]                                           slot_f3;
  logic        [ NUM_RESOLVE-1:0]                                           pht_dropped;
  logic        [    BTB_PUSH-1:0]                                           btb_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  // Predictor RAMs
  logic                                                                     btb_busy;
  logic                                                                     btb_drain;
  logic                                                                     pht_busy;
  logic        [    BTB_WAYS-1:0][ BTB_ENTRY_W-1:0]                         btb_rdata;

  // ---------------------------------------------------------------------------
  // Fetch 1

  assign redundant = (cfg_i == CFG_REDUNDANT);

  // Leave the BTB a cycle without a read while it holds an update, so its
  // single-port RAMs are written even when the predictor never idles
  assign active_f1 = !boot_q && !btb_busy && !btb_drain && !pht_busy;

  // Find the threads that the predictor can serve. A thread whose redirect
  // request has not been loaded waits, so its redirect block is always
  // predicted after that request.
  always_comb begin
    logic room;
    for (int t = 0; t < NUM_THREADS; t++) begin
      // Leave room for the thread's block in fetch 2
      room = (valid_f2_q && (thread_f2_q == t[0])) ? ftq_room_q[t][1] : ftq_room_q[t][0];
      eligible_f1[t] = active_f1 && thread_runs(cfg_i, t[0]) && !fetch_stop_i[t] && !idle[t] &&
          !waiting[t] && room;
    end
  end

  // Pick a thread: one whose request waits for its prediction first, then the
  // thread not in fetch 2, then the smaller icount, alternating on a tie. A
  // read of the thread in fetch 2 is dropped when fetch 2 predicts taken.
  assign pool_f1 = (|(eligible_f1 & urgent)) ? (eligible_f1 & urgent) : eligible_f1;

  always_comb begin
    tie_f1 = 1'b0;
    if (&pool_f1) begin
      if (valid_f2_q) begin
        thread_f1 = !thread_f2_q;
      end else if (icount_i[0] != icount_i[1]) begin
        thread_f1 = (icount_i[1] < icount_i[0]);
      end else begin
        thread_f1 = tie_q;
        tie_f1 = 1'b1;
      end
    end else begin
      thread_f1 = pool_f1[1];
    end
    valid_f1 = |pool_f1;
    pc_f1 = pc_q[thread_f1];
  end

  assign kill_f1 = flush_i[thread_f1].valid
                 || (redirect_f3 && (thread_f3 == thread_f1))
                 || (redirect_f2 && (thread_f2_q == thread_f1));
  assign row_f1 = pht_row(ghist_q[thread_f1], pc_f1);

  // Predictor RAMs
  bsm_fetch_btb #(
      .ENTRY_W (BTB_ENTRY_W),
      .NUM_PUSH(BTB_PUSH)
  ) u_btb (
      .clk_i,
      .rst_ni,
      .busy_o          (btb_busy),
      .drain_o         (btb_drain),
      .read_i          (valid_f1),
      .read_set_i      (btb_set(pc_f1)),
      .read_data_o     (btb_rdata),
      .update_i        (btb_push),
      .update_set_i    (btb_push_set),
      .update_way_i    (btb_push_way),
      .update_data_i   (btb_push_entry),
      .update_dropped_o(btb_dropped)
  );

  bsm_fetch_gshare #(
      .NUM_PUSH(NUM_RESOLVE)
  ) u_gshare (
      .clk_i,
      .rst_ni,
      .busy_o          (pht_busy),
      .read_i          (valid_f1),
      .read_row_i      (row_f1),
      .read_data_o     (pht_f2),
      .update_i        (pht_push),
      .update_row_i    (pht_push_row),
      .update_col_i    (pht_push_col),
      .update_counter_i(pht_push_counter),
      .update_dropped_o(pht_dropped)
  );

  // ---------------------------------------------------------------------------
  // Fetch 2

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_f2_q <= 1'b0;
      thread_f2_q <= 1'b0;
      pc_f2_q <= '0;
      row_f2_q <= '0;
    end else begin
      valid_f2_q <= valid_f1 && !kill_f1;
      if (valid_f1) begin
        thread_f2_q <= thread_f1;
        pc_f2_q <= pc_f1;
        row_f2_q <= row_f1;
      end
    end
  end

  assign live_f2 = valid_f2_q && !flush_i[thread_f2_q].valid
                 && !(redirect_f3 && (thread_f3 == thread_f2_q));

  // Match both ways, take the first entry at or after the fetch slot that is
  // predicted taken, so a not-taken branch does not hide a later transfer
  always_comb begin
    logic [XLEN-1:0] way_pc;
    logic way_taken;
    for (int w = 0; w < BTB_WAYS; w++) begin
      btb_f2[w] = btb_entry_t'(btb_rdata[w]);
      way_valid_f2[w] = btb_f2[w].valid;
      match_f2[w] = btb_f2[w].valid && (btb_f2[w].tag == btb_tag(pc_f2_q));
      way_slot_f2[w] = btb_f2[w].slot;
      usable_f2[w] = match_f2[w] && (btb_f2[w].slot >= pc_f2_q[BLOCK_W-1:2]);
      way_pc = {pc_f2_q[XLEN-1:BLOCK_W], btb_f2[w].slot, 2'b00};
      way_taken = pht_f2[2*pht_col(ghist_q[thread_f2_q], way_pc)+1];
      branch_f2[w] = usable_f2[w] && (btb_f2[w].kind == CTRL_BRANCH);
      fire_f2[w] = usable_f2[w] && ((btb_f2[w].kind != CTRL_BRANCH) || way_taken);
    end
    taken_f2 = |fire_f2;
    way_f2   = !fire_f2[0] || (fire_f2[1] && (btb_f2[1].slot < btb_f2[0].slot));
    entry_f2 = btb_f2[way_f2];
  end

  // Predict the block
  always_comb begin
    slot_pc_f2 = {pc_f2_q[XLEN-1:BLOCK_W], entry_f2.slot, 2'b00};
    target_f2  = btb_target(pc_f2_q, entry_f2);
    if (entry_f2.kind == CTRL_RETURN) target_f2 = ras_top[thread_f2_q];
    redirect_f2 = live_f2 && taken_f2;

    // Shift one history bit per predicted branch up to the taken transfer.
    // Every branch ahead of the last one was predicted not taken. A block
    // with a loop branch and the loop's exit branch would otherwise shift the
    // same bit on every pass, and the exit could never be predicted.
    ghist_shift_f2 = 1'b0;
    ghist_pair_f2 = live_f2;
    for (int w = 0; w < BTB_WAYS; w++) begin
      if (branch_f2[w] && (!taken_f2 || (btb_f2[w].slot <= entry_f2.slot))) begin
        ghist_shift_f2 = live_f2;
      end else begin
        ghist_pair_f2 = 1'b0;
      end
    end
    ghist_bit_f2 = taken_f2 && (entry_f2.kind == CTRL_BRANCH);
    push_f2 = redirect_f2 && (entry_f2.kind == CTRL_CALL);
    pop_f2 = redirect_f2 && (entry_f2.kind == CTRL_RETURN);
  end

  // ---------------------------------------------------------------------------
  // Fetch 3

  assign live_f3 = valid_f3 && !flush_i[thread_f3].valid;

  // Predecode the block and correct its prediction
  bsm_fetch_block u_block (
      .data_i       (data_f3),
      .error_i      (error_f3),
      .lane_i       (lane_f3),
      .next_block_i (next_block_f3),
      .request_i    (req_f3),
      .victim_i     (victim_q),
      .fix_o        (fix_f3),
      .target_o     (target_f3),
      .call_o       (call_f3),
      .return_addr_o(return_addr_f3),
      .count_o      (write_count_f3),
      .entry_o      (write_entry_f3),
      .btb_update_o (btb_update_f3)
  );

  assign redirect_f3 = live_f3 && fix_f3;

  // Keep the redirect for the return stack and the BTB. Its thread has no
  // live block in fetch 2 in the next cycle, and the restarted block reads
  // the return stack two cycles later, so the wide writes can wait a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_q <= '0;
    end else begin
      fix_q.valid <= redirect_f3;
      if (redirect_f3) begin
        fix_q.thread <= thread_f3;
        fix_q.ras_ptr <= req_f3.ras_ptr;
        fix_q.ras_top <= req_f3.ras_top;
        fix_q.call <= call_f3;
        fix_q.return_addr <= return_addr_f3;
        fix_q.btb_update <= btb_update_f3;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests and port slots

  always_comb begin
    predict_f2 = '0;
    predict_f2.pred_taken = taken_f2;
    predict_f2.pred_slot = entry_f2.slot;
    predict_f2.pred_kind = entry_f2.kind;
    predict_f2.pred_target = target_f2;
    predict_f2.ftq_idx = ftq_tail[thread_f2_q];
    predict_f2.ghist = ghist_q[thread_f2_q];
    predict_f2.ras_ptr = ras_ptr[thread_f2_q];
    predict_f2.ras_top = ras_top[thread_f2_q];
    predict_f2.btb_match = match_f2;
    predict_f2.btb_valid = way_valid_f2;
    predict_f2.btb_slot = way_slot_f2;
    predict_f2.pred_way = way_f2;
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) alloc_f2[t] = live_f2 && (thread_f2_q == t[0]);
  end

  assign predict_merge = live_f2 && alloc_requested[thread_f2_q];

  bsm_fetch_request #(
      .ROOM_W(ROOM_W)
  ) u_request (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .boot_i           (boot_q),
      .boot_addr_i,
      .fetch_stop_i,
      .icount_i,
      .flush_i,
      .redirect_i       (redirect_f3),
      .redirect_thread_i(thread_f3),
      .redirect_target_i(target_f3),
      .alloc_i          (alloc_f2),
      .alloc_taken_i    (taken_f2),
      .ftq_valid_i      (ftq_pending),
      .ftq_idx_i        (ftq_request_idx),
      .ftq_entry_i      (ftq_request_entry),
      .ftq_request_o    (ftq_request),
      .alloc_requested_o(alloc_requested),
      .predict_slot_o   (predict_slot),
      .urgent_o         (urgent),
      .waiting_o        (waiting),
      .idle_o           (idle),
      .slot_taken_i     (slot_taken),
      .slot_busy_i      (slot_busy),
      .inflight_i       (inflight),
      .fq_count_i       (fq_count),
      .load_o           (load_rq),
      .load_thread_o    (load_thread_rq),
      .load_slot_o      (load_slot_rq),
      .load_req_o       (load_req_rq),
      .load_predicted_o (load_predicted_rq),
      .load_next_o      (load_next_rq),
      .load_dropped_o   (load_dropped_rq),
      .drop_o           (drop_rq),
      .drop_thread_o    (drop_thread_rq),
      .drop_slot_o      (drop_slot_rq),
      .ifetch_req_valid_o,
      .ifetch_req_ready_i,
      .ifetch_req_addr_o,
      .ifetch_req_id_o
  );

  bsm_fetch_slots #(
      .ROOM_W(ROOM_W)
  ) u_slots (
      .clk_i,
      .rst_ni,
      .load_i          (load_rq),
      .load_thread_i   (load_thread_rq),
      .load_slot_i     (load_slot_rq),
      .load_req_i      (load_req_rq),
      .load_predicted_i(load_predicted_rq),
      .load_next_i     (load_next_rq),
      .load_dropped_i  (load_dropped_rq),
      .predict_i       (predict_merge),
      .predict_thread_i(thread_f2_q),
      .predict_slot_i  (predict_slot[thread_f2_q]),
      .predict_data_i  (predict_f2),
      .drop_i          (drop_rq),
      .drop_thread_i   (drop_thread_rq),
      .drop_slot_i     (drop_slot_rq),
      .rsp_valid_i     (ifetch_rsp_valid_i),
      .rsp_id_i        (ifetch_rsp_id_i),
      .rsp_data_i      (ifetch_rsp_data_i),
      .rsp_error_i     (ifetch_rsp_error_i),
      .flush_i         ({flush_i[1].valid, flush_i[0].valid}),
      .redirect_f3_i   (redirect_f3),
      .taken_o         (slot_taken),
      .busy_o          (slot_busy),
      .dropped_o       (slot_dropped),
      .inflight_o      (inflight),
      .valid_f3_o      (valid_f3),
      .thread_f3_o     (thread_f3),
      .slot_f3_o       (slot_f3),
      .req_f3_o        (req_f3),
      .data_f3_o       (data_f3),
      .error_f3_o      (error_f3),
      .lane_f3_o       (lane_f3),
      .next_block_f3_o (next_block_f3),
      .rsp_discard_o   (rsp_discard)
  );

  // ---------------------------------------------------------------------------
  // Flush restore

  // Keep the resolutions of the last cycle, because a registered flush
  // broadcast arrives a cycle after its mispredict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_q <= '0;
    end else begin
      resolve_q <= resolve_i;
    end
  end

  // Find the mispredicted transfer behind each branch kill among the last
  // cycle's resolutions, and read its block in the next cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_entry[t]   = ftq_entry_t'(ftq_read_data[t][FTQ_READ_FLUSH]);
      flush_branch[t]  = flush_i[t].valid && !flush_i[t].kill_all;
      flush_match[t]   = 1'b0;
      flush_resolve[t] = '0;
      for (int k = NUM_RESOLVE - 1; k >= 0; k--) begin
        if (resolve_q[k].valid && resolve_q[k].mispredict && (resolve_q[k].thread == t[0])
            && resolve_q[k].ckpt_valid && (resolve_q[k].ckpt_id == flush_i[t].ckpt_id)) begin
          flush_match[t]   = 1'b1;
          flush_resolve[t] = resolve_q[k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-thread state

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic                                own_f2;
    logic                                own_f3;
    logic                                own_fix;
    logic                                retire_valid;
    logic                                retire_free;
    logic       [         FTQ_IDX_W-1:0] retire_idx;
    logic                                ras_restore;
    logic       [         RAS_PTR_W-1:0] ras_restore_ptr;
    logic       [              XLEN-1:0] ras_restore_top;
    logic                                ras_push;
    logic       [              XLEN-1:0] ras_push_addr;
    logic                                ras_pop;
    logic                                ftq_cut;
    logic       [         FTQ_IDX_W-1:0] ftq_cut_idx;
    logic       [           GHIST_W-1:0] restore_ghist;
    ftq_entry_t                          alloc_entry;
    logic       [$bits(ftq_entry_t)-1:0] ftq_request_data;

    assign own_f2  = (thread_f2_q == t[0]);
    assign own_f3  = redirect_f3 && (thread_f3 == t[0]);
    assign own_fix = fix_q.valid && (fix_q.thread == t[0]);

    // Free blocks behind the youngest retiring instruction, a cycle after the
    // retirement, which comes late in its cycle. A retirement in the cycle of
    // a queue clear is dropped, because the clear has already freed its block,
    // and so is that of an access that a recovery kept, whose block went with
    // the recovery's clear.
    always_comb begin
      retire_valid = 1'b0;
      retire_idx   = '0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (retire_i[t][k].valid) begin
          retire_valid = 1'b1;
          retire_idx   = retire_i[t][k].ftq_idx;
        end
      end
    end

    assign retire_free = retire_valid && !(flush_i[t].valid && !flush_branch[t]) &&
        !retire_kept_i[t];

    // Restore the return stack after a kill, else follow the prediction
    always_comb begin
      ras_restore = 1'b0;
      ras_restore_ptr = flush_entry[t].ras_ptr;
      ras_restore_top = flush_entry[t].ras_top;
      ras_push = 1'b0;
      ras_push_addr = prefix_add(restore_q[t].pc, XLEN'(4));
      ras_pop = 1'b0;
      if (restore_q[t].valid && restore_q[t].branch) begin
        ras_restore = 1'b1;
        ras_push = restore_q[t].push;
        ras_pop = restore_q[t].pop;
      end else if (own_fix) begin
        ras_restore = 1'b1;
        ras_restore_ptr = fix_q.ras_ptr;
        ras_restore_top = fix_q.ras_top;
        ras_push = fix_q.call;
        ras_push_addr = fix_q.return_addr;
      end else if (own_f2) begin
        ras_push = push_f2;
        ras_push_addr = prefix_add(slot_pc_f2, XLEN'(4));
        ras_pop = pop_f2;
      end
    end

    bsm_fetch_ras u_ras (
        .clk_i,
        .rst_ni,
        .clear_i      (restore_q[t].valid && restore_q[t].clear),
        .restore_i    (ras_restore),
        .restore_ptr_i(ras_restore_ptr),
        .restore_top_i(ras_restore_top),
        .push_i       (ras_push),
        .push_addr_i  (ras_push_addr),
        .pop_i        (ras_pop),
        .ptr_o        (ras_ptr[t]),
        .top_o        (ras_top[t])
    );

    // Cut the target queue behind a kill or a predecode redirect
    assign ftq_cut = flush_branch[t] || own_f3;
    assign ftq_cut_idx = flush_branch[t] ? flush_i[t].ftq_idx : req_f3.ftq_idx;

    always_comb begin
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        ftq_read_load[t][k] = resolve_train[k].valid;
        ftq_read_idx[t][k]  = resolve_train[k].ftq_idx;
      end
      ftq_read_load[t][FTQ_READ_FLUSH] = flush_i[t].valid;
      ftq_read_idx[t][FTQ_READ_FLUSH]  = flush_i[t].ftq_idx;
    end

    // Fill the block's entry
    always_comb begin
      alloc_entry = '0;
      alloc_entry.pc = pc_f2_q;
      alloc_entry.pred_taken = taken_f2;
      alloc_entry.pred_slot = entry_f2.slot;
      alloc_entry.pred_kind = entry_f2.kind;
      alloc_entry.pred_target = target_f2;
      alloc_entry.btb_match = match_f2;
      alloc_entry.pred_way = way_f2;
      alloc_entry.ghist = ghist_q[t];
      alloc_entry.row_addr = row_f2_q;
      alloc_entry.row = pht_f2;
      alloc_entry.ras_ptr = ras_ptr[t];
      alloc_entry.ras_top = ras_top[t];
      alloc_entry.btb_usable = usable_f2;
      alloc_entry.btb_valid = way_valid_f2;
      alloc_entry.btb_slot = way_slot_f2;
    end

    assign ftq_request_entry[t] = ftq_entry_t'(ftq_request_data);

    bsm_fetch_ftq #(
        .WIDTH   ($bits(ftq_entry_t)),
        .NUM_READ(FTQ_READS)
    ) u_ftq (
        .clk_i,
        .rst_ni,
        .clear_i(flush_i[t].valid && !flush_branch[t]),
        .cut_valid_i(ftq_cut),
        .cut_idx_i(ftq_cut_idx),
        .alloc_valid_i(live_f2 && own_f2),
        .alloc_requested_i(alloc_requested[t]),
        .alloc_data_i(alloc_entry),
        .alloc_idx_o(ftq_tail[t]),
        .request_i(ftq_request[t]),
        .request_valid_o(ftq_pending[t]),
        .request_idx_o(ftq_request_idx[t]),
        .request_data_o(ftq_request_data),
        .retire_valid_i(retire_free),
        .retire_idx_i(retire_idx),
        .count_o(ftq_count[t]),
        .room_next_o(ftq_room_next[t]),
        .read_load_i(ftq_read_load[t]),
        .read_idx_i(ftq_read_idx[t]),
        .read_data_o(ftq_read_data[t])
    );

    // Register the target queue's room for fetch 1
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ftq_room_q[t] <= '1;
      end else begin
        ftq_room_q[t] <= ftq_room_next[t];
      end
    end

    // Fetch queue
    bsm_fetch_queue u_queue (
        .clk_i,
        .rst_ni,
        .clear_i      (flush_i[t].valid),
        .write_valid_i(live_f3 && (thread_f3 == t[0])),
        .write_count_i(write_count_f3),
        .write_entry_i(write_entry_f3),
        .pop_i        (fq_pop_i[t]),
        .head_o       (fq_head_o[t]),
        .count_o      (fq_count[t])
    );

    // Register the history and return-stack restore of a flush. The kill arrives
    // late in the cycle, and the restarted block needs neither before its _f2.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        restore_q[t] <= '0;
      end else begin
        restore_q[t].valid <= flush_i[t].valid;
        if (flush_i[t].valid) begin
          restore_q[t].branch <= flush_branch[t];
          restore_q[t].clear <= !flush_branch[t] && flush_i[t].clear_predictor;
          restore_q[t].taken <= flush_i[t].taken;
          restore_q[t].shift <= !flush_match[t] || (flush_resolve[t].ctrl == CTRL_BRANCH);
          restore_q[t].push <= flush_match[t] && (flush_resolve[t].ctrl == CTRL_CALL);
          restore_q[t].pop <= flush_match[t] && (flush_resolve[t].ctrl == CTRL_RETURN);
          restore_q[t].pc <= flush_resolve[t].pc;
        end
      end
    end

    // Add a not-taken bit for each predicted branch of the killed block ahead
    // of the mispredicted transfer, as fetch 2 shifted them
    always_comb begin
      restore_ghist = flush_entry[t].ghist;
      for (int w = 0; w < BTB_WAYS; w++) begin
        if (flush_entry[t].btb_usable[w]
            && (flush_entry[t].btb_slot[w] < restore_q[t].pc[BLOCK_W-1:2])) begin
          restore_ghist = {restore_ghist[GHIST_W-2:0], 1'b0};
        end
      end
    end

    // Global history
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ghist_q[t] <= '0;
      end else if (restore_q[t].valid && (restore_q[t].branch || restore_q[t].clear)) begin
        if (restore_q[t].clear) begin
          ghist_q[t] <= '0;
        end else if (restore_q[t].shift) begin
          ghist_q[t] <= {restore_ghist[GHIST_W-2:0], restore_q[t].taken};
        end else begin
          ghist_q[t] <= restore_ghist;
        end
      end else if (own_f3) begin
        ghist_q[t] <= req_f3.ghist;
      end else if (ghist_shift_f2 && ghist_pair_f2 && own_f2) begin
        ghist_q[t] <= {ghist_q[t][GHIST_W-3:0], 1'b0, ghist_bit_f2};
      end else if (ghist_shift_f2 && own_f2) begin
        ghist_q[t] <= {ghist_q[t][GHIST_W-2:0], ghist_bit_f2};
      end
    end

    // Predicted PC
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pc_q[t] <= '0;
      end else if (boot_q) begin
        pc_q[t] <= boot_addr_i[t];
      end else if (flush_i[t].valid) begin
        if (flush_i[t].redirect) pc_q[t] <= flush_i[t].target;
      end else if (own_f3) begin
        pc_q[t] <= target_f3;
      end else if (redirect_f2 && own_f2) begin
        pc_q[t] <= target_f2;
      end else if (valid_f1 && !kill_f1 && (thread_f1 == t[0])) begin
        pc_q[t] <= prefix_add({pc_q[t][XLEN-1:BLOCK_W], BLOCK_W'(0)}, XLEN'(FETCH_BYTES));
      end
    end
  end

  assign fq_count_o = fq_count;

  // Load the boot addresses once after reset, alternate ties
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= 1'b1;
      tie_q  <= 1'b0;
    end else begin
      boot_q <= 1'b0;
      if (valid_f1 && tie_f1) tie_q <= !tie_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Training

  // Train from thread 0 alone in redundant mode, because both copies resolve
  // every branch with the same history and would move each counter twice
  always_comb begin
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      resolve_train[k] = resolve_i[k];
      resolve_train[k].valid = resolve_i[k].valid && !(redundant && resolve_i[k].thread);
    end
  end

  bsm_fetch_train u_train (
      .clk_i,
      .rst_ni,
      .resolve_i    (resolve_train),
      .flush_i,
      .read_thread_o(train_thread),
      .read_entry_i (train_entry),
      .victim_i     (victim_q),
      .pht_push_o   (pht_push),
      .pht_row_o    (pht_push_row),
      .pht_col_o    (pht_push_col),
      .pht_counter_o(pht_push_counter),
      .btb_push_o   (btb_train),
      .btb_update_o (btb_train_update)
  );

  for (genvar k = 0; k < NUM_RESOLVE; k++) begin : g_train_read
    assign train_entry[k] = ftq_entry_t'(ftq_read_data[train_thread[k]][k]);
  end

  // Send the predecode correction and both trainings to the BTB queue
  always_comb begin
    btb_push[0] = fix_q.valid && !(redundant && fix_q.thread);
    btb_push_update[0] = fix_q.btb_update;
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      btb_push[k+1] = btb_train[k];
      btb_push_update[k+1] = btb_train_update[k];
    end
    for (int p = 0; p < BTB_PUSH; p++) begin
      btb_push_set[p]   = btb_push_update[p].set;
      btb_push_way[p]   = btb_push_update[p].way;
      btb_push_entry[p] = btb_push_update[p].entry;
    end
  end

  // Turn the victim way after every BTB update
  assign btb_alloc = |btb_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= 1'b0;
    end else if (btb_alloc) begin
      victim_q <= !victim_q;
    end
  end

endmodule
