// Load/store unit

module bsm_lsu
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  config_e                                                        cfg_i,
    input  lsu_dispatch_t [GROUP_WIDTH-1:0]                                dispatch_i,
    output logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][LQ_IDX_W-1:0] lq_alloc_idx_o,
    output logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][SQ_IDX_W-1:0] sq_alloc_idx_o,
    output logic          [NUM_THREADS-1:0][   LQ_CNT_W-1:0]               lq_free_o,
    output logic          [NUM_THREADS-1:0][   SQ_CNT_W-1:0]               sq_free_o,
    input  exec_t                                                          exec_i,
    output logic                                                           ready_o,
    output wakeup_t                                                        wakeup_o,
    output load_confirm_t                                                  load_confirm_o,
    output wb_t                                                            wb_o,
    output complete_t     [            1:0]                                complete_o,
    output refetch_t                                                       refetch_o,
    input  retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0]               retire_i,
    input  logic          [NUM_THREADS-1:0][  ROB_IDX_W-1:0]               rob_head_i,
    input  logic          [NUM_THREADS-1:0][       XLEN-1:0]               arch_pc_i,
    output logic          [NUM_THREADS-1:0]                                mark_pending_o,
    input  flush_t        [NUM_THREADS-1:0]                                flush_i,
    input  br_clear_t     [            1:0]                                br_clear_i,
    input  logic          [NUM_THREADS-1:0]                                store_release_allow_i,
    input  logic                                                           head_words_agree_i,
    input  logic                                                           halted_i,
    input  logic                                                           access_stop_i,
    input  logic          [       XLEN-1:0]                                dev_base_i,
    input  logic          [       XLEN-1:0]                                dev_mask_i,
    output logic          [NUM_THREADS-1:0]                                sq_drained_o,
    output logic          [NUM_THREADS-1:0]                                idle_o,
    output logic          [NUM_THREADS-1:0]                                performed_pending_o,
    output logic          [NUM_THREADS-1:0]                                performed_next_o,
    output logic          [NUM_THREADS-1:0]                                performing_o,
    output logic          [NUM_THREADS-1:0]                                pair_wait_o,
    output pending_preg_t [NUM_THREADS-1:0]                                pending_preg_o,
    output store_view_t   [NUM_THREADS-1:0][STORE_VIEWS-1:0]               store_view_o,
    output logic          [       XLEN-1:0]                                store_err_addr_o,
    output err_t                                                           err_o,
    output logic                                                           dmem_req_valid_o,
    input  logic                                                           dmem_req_ready_i,
    output logic          [  DMEM_ID_W-1:0]                                dmem_req_id_o,
    output dmem_op_e                                                       dmem_req_op_o,
    output amo_op_e                                                        dmem_req_amo_o,
    output logic                                                           dmem_req_hart_o,
    output logic                                                           dmem_req_device_o,
    output logic          [       XLEN-1:0]                                dmem_req_addr_o,
    output mem_size_e                                                      dmem_req_size_o,
    output logic          [       XLEN-1:0]                                dmem_req_wdata_o,
    output logic          [DMEM_STRB_W-1:0]                                dmem_req_strb_o,
    input  logic                                                           dmem_rsp_valid_i,
    input  logic          [  DMEM_ID_W-1:0]                                dmem_rsp_id_i,
    input  logic          [       XLEN-1:0]                                dmem_rsp_rdata_i,
    input  logic                                                           dmem_rsp_error_i
);

  // Configuration tracking
  config_e cfg_q;
  logic cfg_init_q;
  logic cfg_change;
  logic redundant;

  // Queues
  lq_entry_t [LQ_ENTRIES-1:0] lq_entry;
  logic [NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_head;
  logic lq_resend_valid;
  logic [LQ_IDX_W-1:0] lq_resend_idx;
  logic [NUM_THREADS-1:0] lq_head_valid;
  logic [NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_head_idx;
  sq_entry_t [SQ_ENTRIES-1:0] sq_entry;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_head;
  logic [SQ_ENTRIES-1:0] sq_freed;
  logic [NUM_THREADS-1:0] sq_release_valid;
  logic [NUM_THREADS-1:0] sq_release_next_valid;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_release_next_idx;
  logic [NUM_THREADS-1:0] sq_device_valid;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_device_idx;
  logic [NUM_THREADS-1:0] sq_committed_next;

  // Queue write ports
  logic lq_exec_valid;
  lq_entry_t lq_exec_entry;
  logic lq_send_valid;
  logic [LQ_IDX_W-1:0] lq_send_idx;
  logic lq_send_performed;
  logic lq_update_valid;
  logic [LQ_IDX_W-1:0] lq_update_idx;
  lq_state_e lq_update_state;
  logic lq_update_executed;
  logic [SQ_ENTRIES-1:0] lq_update_wait_free;
  logic [SQ_ENTRIES-1:0] lq_update_wait_addr;
  logic lq_rsp_valid;
  logic [LQ_IDX_W-1:0] lq_rsp_idx;
  lq_state_e lq_rsp_state;
  logic [XLEN-1:0] lq_rsp_data;
  logic lq_rsp_error;
  logic lq_twin_rsp_valid;
  logic [LQ_IDX_W-1:0] lq_twin_rsp_idx;
  logic sq_exec_valid;
  logic sq_release_accept;
  logic sq_release_thread;
  logic sq_device_accept;
  logic sq_twin_accept;
  logic lq_twin_send;
  logic resend_held;
  logic [LQ_IDX_W-1:0] resend_held_idx;
  logic [LQ_IDX_W-1:0] twin_lq_idx;
  logic [SQ_IDX_W-1:0] twin_sq_idx;
  logic [SQ_IDX_W-1:0] sq_device_accept_idx;

  // Ids
  logic id_free_valid_next;
  logic [DMEM_ID_W-1:0] id_free;
  logic id_alloc;
  id_entry_t id_alloc_entry;
  id_entry_t id_rsp_entry;
  logic [DMEM_IDS-1:0] id_drop;
  logic [NUM_THREADS-1:0] id_busy_next;
  logic [NUM_THREADS-1:0] id_store_busy_next;
  logic [NUM_THREADS-1:0] drained_q;
  logic [NUM_THREADS-1:0] idle_q;

  // Address stage
  logic ex_valid;
  // verilator lint_off UNUSEDSIGNAL
  iq_payload_t ex_payload;
  // verilator lint_on UNUSEDSIGNAL
  logic [XLEN-1:0] ex_addr;
  logic ex_is_load;
  logic ex_is_amo;
  logic ex_is_lr;
  logic ex_is_sc;
  logic ex_misaligned;
  logic ex_device;
  logic [DMEM_STRB_W-1:0] ex_strb;
  logic [XLEN-1:0] ex_wdata;
  logic ex_sc_fail;
  logic ex_wants_port;

  // Port arbitration
  logic port_thread;
  logic port_accept;
  logic exec_taken;
  logic load_sent;
  logic [NUM_THREADS-1:0] head_ready;
  logic head_is_sq;
  logic head_thread;
  lq_entry_t [NUM_THREADS-1:0] head_lq_entry;
  sq_entry_t [NUM_THREADS-1:0] head_sq_entry;
  sq_entry_t [NUM_THREADS-1:0] release_entry;
  sq_entry_t [NUM_THREADS-1:0] release_next_entry;
  logic [NUM_THREADS-1:0] release_ready;
  logic pair_sc_check;
  logic pair_sc_check_q;
  logic [NUM_THREADS-1:0][LQ_IDX_W-1:0] pair_sc_idx_q;
  logic [LANE_OFS_W-1:0] pair_sc_offset_q;
  logic pair_sc_fail;
  err_t wb_err;

  // Load pipeline
  // verilator lint_off UNUSEDSIGNAL
  token_t search_token;
  // verilator lint_on UNUSEDSIGNAL
  logic lwp_train;
  logic [LOAD_WAIT_IDX_W-1:0] lwp_train_idx;
  wb_slot_t l3_slot;
  logic l3_spec;
  logic l3_rsp_consumed;

  // Responses and writeback
  logic nonspec_wakeup;
  logic [PREG_W-1:0] nonspec_preg;
  logic wb_busy;
  pending_preg_t perform_preg;
  pending_preg_t perform_twin_preg;

  // Store pipeline and reservations
  // verilator lint_off UNUSEDSIGNAL
  store_stage_t store_s1;
  // verilator lint_on UNUSEDSIGNAL
  reservation_t [NUM_THREADS-1:0] resv;
  logic [NUM_THREADS-1:0] retire_any;

  // Track the configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_SPLIT_BOTH;
      cfg_init_q <= 1'b0;
    end else begin
      cfg_q <= cfg_i;
      cfg_init_q <= 1'b1;
    end
  end

  assign cfg_change = !cfg_init_q || cfg_i != cfg_q;
  assign redundant  = cfg_i == CFG_REDUNDANT;

  // Queues
  bsm_lsu_lq u_lq (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .cfg_change_i       (cfg_change),
      .dispatch_i,
      .alloc_idx_o        (lq_alloc_idx_o),
      .free_o             (lq_free_o),
      .sq_entry_i         (sq_entry),
      .sq_freed_i         (sq_freed),
      .exec_valid_i       (lq_exec_valid),
      .exec_idx_i         (ex_payload.lq_idx),
      .resend_skip_valid_i(resend_held),
      .resend_skip_idx_i  (resend_held_idx),
      .exec_entry_i       (lq_exec_entry),
      .send_valid_i       (lq_send_valid),
      .send_idx_i         (lq_send_idx),
      .send_performed_i   (lq_send_performed),
      .sent_valid_i       (load_sent),
      .sent_idx_i         (resend_held_idx),
      .twin_send_valid_i  (lq_twin_send),
      .twin_send_idx_i    (twin_lq_idx),
      .pair_fail_valid_i  (pair_sc_fail),
      .pair_fail_idx_i    (pair_sc_idx_q),
      .pair_fail_data_i   (XLEN'(1) << {pair_sc_offset_q, 3'b000}),
      .update_valid_i     (lq_update_valid),
      .update_idx_i       (lq_update_idx),
      .update_state_i     (lq_update_state),
      .update_executed_i  (lq_update_executed),
      .update_wait_free_i (lq_update_wait_free),
      .update_wait_addr_i (lq_update_wait_addr),
      .rsp_valid_i        (lq_rsp_valid),
      .rsp_idx_i          (lq_rsp_idx),
      .rsp_state_i        (lq_rsp_state),
      .rsp_data_i         (lq_rsp_data),
      .rsp_error_i        (lq_rsp_error),
      .twin_rsp_valid_i   (lq_twin_rsp_valid),
      .twin_rsp_idx_i     (lq_twin_rsp_idx),
      .retire_i,
      .flush_i,
      .br_clear_i,
      .rob_head_i,
      .entry_o            (lq_entry),
      .head_o             (lq_head),
      .resend_valid_o     (lq_resend_valid),
      .resend_idx_o       (lq_resend_idx),
      .head_valid_o       (lq_head_valid),
      .head_idx_o         (lq_head_idx)
  );

  bsm_lsu_sq u_sq (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .cfg_change_i        (cfg_change),
      .dispatch_i,
      .alloc_idx_o         (sq_alloc_idx_o),
      .free_o              (sq_free_o),
      .exec_valid_i        (sq_exec_valid),
      .exec_idx_i          (ex_payload.sq_idx),
      .exec_pc_i           (ex_payload.pc),
      .exec_addr_i         (ex_addr),
      .exec_size_i         (ex_payload.mem_size),
      .exec_data_i         (ex_wdata),
      .exec_strb_i         (ex_misaligned ? '0 : ex_strb),
      .exec_device_i       (ex_device && !ex_misaligned),
      .retire_i,
      .flush_i,
      .br_clear_i,
      .rob_head_i,
      .release_accept_i    (sq_release_accept),
      .release_thread_i    (sq_release_thread),
      .device_accept_i     (sq_device_accept),
      .device_idx_i        (sq_device_accept_idx),
      .twin_accept_i       (sq_twin_accept),
      .twin_idx_i          (twin_sq_idx),
      .entry_o             (sq_entry),
      .head_o              (sq_head),
      .freed_o             (sq_freed),
      .release_valid_o     (sq_release_valid),
      .release_next_valid_o(sq_release_next_valid),
      .release_next_idx_o  (sq_release_next_idx),
      .device_valid_o      (sq_device_valid),
      .device_idx_o        (sq_device_idx),
      .committed_next_o    (sq_committed_next),
      .store_view_o
  );

  bsm_lsu_ids u_ids (
      .clk_i,
      .rst_ni,
      .free_valid_next_o(id_free_valid_next),
      .free_id_o        (id_free),
      .alloc_i          (id_alloc),
      .alloc_entry_i    (id_alloc_entry),
      .rsp_valid_i      (dmem_rsp_valid_i),
      .rsp_id_i         (dmem_rsp_id_i),
      .rsp_entry_o      (id_rsp_entry),
      .drop_i           (id_drop),
      .flush_i,
      .br_clear_i,
      .busy_next_o      (id_busy_next),
      .store_busy_next_o(id_store_busy_next)
  );

  // Register the drain and idle status from the next state of the store
  // queue and the ids, so that retirement sees a flop that is not a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '1;
      idle_q <= '1;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        drained_q[t] <= !sq_committed_next[t] && !id_store_busy_next[t];
        idle_q[t] <= !sq_committed_next[t] && !id_busy_next[t];
      end
    end
  end

  assign sq_drained_o = drained_q;
  assign idle_o = idle_q;

  // Generate the address and complete stores
  assign ex_payload = exec_i.payload;

  bsm_lsu_agen u_agen (
      .clk_i,
      .rst_ni,
      .redundant_i    (redundant),
      .exec_i,
      .flush_i,
      .br_clear_i,
      .dev_base_i,
      .dev_mask_i,
      .resv_i         (resv),
      .sq_drained_i   (sq_drained_o),
      .arch_pc_i,
      .exec_taken_i   (exec_taken),
      .valid_o        (ex_valid),
      .addr_o         (ex_addr),
      .is_load_o      (ex_is_load),
      .is_amo_o       (ex_is_amo),
      .is_lr_o        (ex_is_lr),
      .is_sc_o        (ex_is_sc),
      .misaligned_o   (ex_misaligned),
      .device_o       (ex_device),
      .strb_o         (ex_strb),
      .wdata_o        (ex_wdata),
      .sc_fail_o      (ex_sc_fail),
      .wants_port_o   (ex_wants_port),
      .lq_exec_valid_o(lq_exec_valid),
      .lq_exec_entry_o(lq_exec_entry),
      .sq_exec_valid_o(sq_exec_valid),
      .store_s1_o     (store_s1),
      .complete_o     (complete_o[1])
  );

  // Read the head accesses and the oldest committed stores
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_lq_entry[t] = lq_pick(lq_entry, lq_head_idx[t]);
      head_sq_entry[t] = sq_entry[sq_device_idx[t]];
      release_entry[t] = sq_entry[sq_head[t]];
      release_next_entry[t] = sq_entry[sq_release_next_idx[t]];
    end
  end

  // Check head accesses, pairs and store release
  bsm_lsu_pair u_pair (
      .clk_i,
      .rst_ni,
      .redundant_i      (redundant),
      .cfg_change_i     (cfg_change),
      .flush_i,
      .arch_pc_i,
      .sq_drained_i     (sq_drained_o),
      .head_words_agree_i,
      .lq_head_valid_i  (lq_head_valid),
      .lq_head_idx_i    (lq_head_idx),
      .lq_head_i        (head_lq_entry),
      .sq_device_valid_i(sq_device_valid),
      .sq_device_idx_i  (sq_device_idx),
      .sq_device_i      (head_sq_entry),
      .resv_valid_i     (resv[0].valid),
      .resv_dword_i     (resv[0].dword),
      .release_valid_i  (sq_release_valid),
      .release_entry_i  (release_entry),
      .store_release_allow_i,
      .wb_err_i         (wb_err),
      .head_ready_o     (head_ready),
      .head_thread_o    (head_thread),
      .head_is_sq_o     (head_is_sq),
      .sc_fail_o        (pair_sc_check),
      .release_ready_o  (release_ready),
      .pair_wait_o,
      .err_o
  );

  // Fail a paired SC in the cycle after the check, which keeps the queue write
  // off the pair logic. The check is ignored in that cycle, because both
  // copies still wait at the head until the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_sc_check_q <= 1'b0;
      pair_sc_idx_q <= '0;
      pair_sc_offset_q <= '0;
    end else begin
      pair_sc_check_q <= pair_sc_check && !pair_sc_check_q;
      pair_sc_idx_q <= lq_head_idx;
      pair_sc_offset_q <= head_lq_entry[0].addr[LANE_OFS_W-1:0];
    end
  end

  // Write the failure only while neither copy is being killed
  assign pair_sc_fail = pair_sc_check_q && !is_killed(
      flush_i, 1'b0, lq_pick(lq_entry, pair_sc_idx_q[0]).br_mask
  ) && !is_killed(
      flush_i, 1'b1, lq_pick(lq_entry, pair_sc_idx_q[1]).br_mask
  );

  // Choose what takes the data port
  logic spec_sent;
  logic perform_valid;
  logic perform_thread;
  logic perform_pair;
  logic [LQ_IDX_W-1:0] held_twin_lq_idx;

  bsm_lsu_port u_port (
      .clk_i,
      .rst_ni,
      .redundant_i           (redundant),
      .access_stop_i,
      .flush_i,
      .br_clear_i,
      .ex_wants_port_i       (ex_wants_port),
      .ex_payload_i          (ex_payload),
      .ex_is_amo_i           (ex_is_amo),
      .ex_is_lr_i            (ex_is_lr),
      .ex_is_sc_i            (ex_is_sc),
      .ex_device_i           (ex_device),
      .ex_addr_i             (ex_addr),
      .ex_wdata_i            (ex_wdata),
      .ex_strb_i             (ex_strb),
      .lq_exec_valid_i       (lq_exec_valid),
      .lq_entry_i            (lq_entry),
      .lq_resend_valid_i     (lq_resend_valid),
      .lq_resend_idx_i       (lq_resend_idx),
      .lq_head_idx_i         (lq_head_idx),
      .head_lq_entry_i       (head_lq_entry),
      .head_sq_entry_i       (head_sq_entry),
      .sq_head_i             (sq_head),
      .sq_device_idx_i       (sq_device_idx),
      .release_entry_i       (release_entry),
      .release_next_valid_i  (sq_release_next_valid),
      .release_next_idx_i    (sq_release_next_idx),
      .release_next_entry_i  (release_next_entry),
      .release_ready_i       (release_ready),
      .head_ready_i          (head_ready),
      .head_thread_i         (head_thread),
      .head_is_sq_i          (head_is_sq),
      .wb_busy_i             (wb_busy),
      .store_release_allow_i,
      .id_free_valid_next_i  (id_free_valid_next),
      .id_free_i             (id_free),
      .ready_o,
      .dmem_req_valid_o,
      .dmem_req_ready_i,
      .dmem_req_id_o,
      .dmem_req_op_o,
      .dmem_req_amo_o,
      .dmem_req_hart_o,
      .dmem_req_device_o,
      .dmem_req_addr_o,
      .dmem_req_size_o,
      .dmem_req_wdata_o,
      .dmem_req_strb_o,
      .accept_o              (port_accept),
      .thread_o              (port_thread),
      .exec_taken_o          (exec_taken),
      .load_sent_o           (load_sent),
      .spec_sent_o           (spec_sent),
      .resend_held_o         (resend_held),
      .resend_held_idx_o     (resend_held_idx),
      .held_twin_lq_idx_o    (held_twin_lq_idx),
      .id_alloc_o            (id_alloc),
      .id_alloc_entry_o      (id_alloc_entry),
      .lq_send_valid_o       (lq_send_valid),
      .lq_send_idx_o         (lq_send_idx),
      .lq_send_performed_o   (lq_send_performed),
      .lq_twin_send_o        (lq_twin_send),
      .lq_twin_idx_o         (twin_lq_idx),
      .sq_release_accept_o   (sq_release_accept),
      .sq_release_thread_o   (sq_release_thread),
      .sq_device_accept_o    (sq_device_accept),
      .sq_device_accept_idx_o(sq_device_accept_idx),
      .sq_twin_accept_o      (sq_twin_accept),
      .sq_twin_idx_o         (twin_sq_idx),
      .perform_valid_o       (perform_valid),
      .perform_thread_o      (perform_thread),
      .perform_pair_o        (perform_pair),
      .perform_preg_o        (perform_preg),
      .perform_twin_preg_o   (perform_twin_preg)
  );

  // Search, forward and write back loads
  bsm_lsu_load u_load (
      .clk_i,
      .rst_ni,
      .flush_i,
      .br_clear_i,
      .ex_payload_i         (ex_payload),
      .ex_is_load_i         (ex_is_load),
      .ex_is_lr_i           (ex_is_lr),
      .ex_misaligned_i      (ex_misaligned),
      .ex_sc_fail_i         (ex_sc_fail),
      .ex_addr_i            (ex_addr),
      .ex_strb_i            (ex_strb),
      .lq_exec_valid_i      (lq_exec_valid),
      .sent_i               (load_sent),
      .spec_sent_i          (spec_sent),
      .sent_idx_i           (resend_held_idx),
      .lq_entry_i           (lq_entry),
      .sq_entry_i           (sq_entry),
      .sq_head_i            (sq_head),
      .id_free_i            (id_free),
      .lwp_train_i          (lwp_train),
      .lwp_train_idx_i      (lwp_train_idx),
      .dmem_rsp_valid_i,
      .dmem_rsp_id_i,
      .dmem_rsp_rdata_i,
      .dmem_rsp_error_i,
      .nonspec_wakeup_i     (nonspec_wakeup),
      .nonspec_preg_i       (nonspec_preg),
      .search_token_o       (search_token),
      .id_drop_o            (id_drop),
      .lq_update_valid_o    (lq_update_valid),
      .lq_update_idx_o      (lq_update_idx),
      .lq_update_state_o    (lq_update_state),
      .lq_update_executed_o (lq_update_executed),
      .lq_update_wait_free_o(lq_update_wait_free),
      .lq_update_wait_addr_o(lq_update_wait_addr),
      .slot_o               (l3_slot),
      .slot_spec_o          (l3_spec),
      .rsp_consumed_o       (l3_rsp_consumed),
      .load_confirm_o,
      .wakeup_o
  );

  bsm_lsu_wb u_wb (
      .clk_i,
      .rst_ni,
      .flush_i,
      .br_clear_i,
      .dmem_rsp_valid_i,
      .dmem_rsp_rdata_i,
      .dmem_rsp_error_i,
      .rsp_consumed_i     (l3_rsp_consumed),
      .id_rsp_entry_i     (id_rsp_entry),
      .lq_entry_i         (lq_entry),
      .sq_entry_i         (sq_entry),
      .l3_slot_i          (l3_slot),
      .l3_spec_i          (l3_spec),
      .perform_valid_i    (perform_valid),
      .perform_thread_i   (perform_thread),
      .perform_preg_i     (perform_preg),
      .perform_pair_i     (perform_pair),
      .perform_twin_preg_i(perform_twin_preg),
      .retire_any_i       (retire_any),
      .halted_i,
      .wakeup_valid_o     (nonspec_wakeup),
      .wakeup_preg_o      (nonspec_preg),
      .wb_o,
      .complete_o         (complete_o[0]),
      .lq_rsp_valid_o     (lq_rsp_valid),
      .lq_rsp_idx_o       (lq_rsp_idx),
      .lq_rsp_state_o     (lq_rsp_state),
      .lq_rsp_data_o      (lq_rsp_data),
      .lq_rsp_error_o     (lq_rsp_error),
      .lq_twin_rsp_valid_o(lq_twin_rsp_valid),
      .lq_twin_rsp_idx_o  (lq_twin_rsp_idx),
      .busy_o             (wb_busy),
      .performed_pending_o,
      .performed_next_o,
      .performing_o,
      .pending_preg_o,
      .err_o              (wb_err),
      .store_err_addr_o
  );

  // Mark loads that ran ahead of older stores, atomics or loads
  bsm_lsu_order u_order (
      .clk_i,
      .rst_ni,
      .flush_i,
      .lq_entry_i          (lq_entry),
      .lq_head_i           (lq_head),
      .store_valid_i       (store_s1.valid && !store_s1.exc_valid && !store_s1.device),
      .store_thread_i      (store_s1.thread),
      .store_sq_idx_i      (store_s1.sq_idx),
      .store_addr_i        (store_s1.addr),
      .store_strb_i        (store_s1.strb),
      .load_valid_i        (search_token.valid && search_token.search),
      .load_thread_i       (search_token.thread),
      .load_lq_idx_i       (search_token.lq_idx),
      .load_addr_i         (search_token.addr),
      .load_strb_i         (search_token.strb),
      .atomic_valid_i      (port_accept && dmem_req_op_o inside {DOP_AMO, DOP_SC}),
      .atomic_thread_i     (port_thread),
      .atomic_lq_idx_i     (id_alloc_entry.lq_idx),
      .atomic_addr_i       (dmem_req_addr_o),
      .atomic_strb_i       (dmem_req_strb_o),
      .atomic_pair_i       (id_alloc_entry.pair),
      .atomic_twin_lq_idx_i(held_twin_lq_idx),
      .refetch_o,
      .mark_pending_o,
      .train_o             (lwp_train),
      .train_idx_o         (lwp_train_idx)
  );

  // Keep the LR reservations
  bsm_lsu_resv u_resv (
      .clk_i,
      .rst_ni,
      .redundant_i     (redundant),
      .cfg_change_i    (cfg_change),
      .flush_i,
      .retire_i,
      .req_accept_i    (port_accept),
      .req_thread_i    (port_thread),
      .req_op_i        (dmem_req_op_o),
      .req_addr_i      (dmem_req_addr_o),
      .sc_fail_valid_i (ex_valid && ex_sc_fail),
      .sc_fail_thread_i(ex_payload.thread),
      .pair_sc_fail_i  (pair_sc_fail),
      .resv_o          (resv)
  );

  // Note the threads that retire in this cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retire_any[t] = 1'b0;
      for (int k = 0; k < GROUP_WIDTH; k++) retire_any[t] = retire_any[t] || retire_i[t][k].valid;
    end
  end

endmodule
