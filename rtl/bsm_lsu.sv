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
    input  logic          [       XLEN-1:0]                                dev_base_i,
    input  logic          [       XLEN-1:0]                                dev_mask_i,
    output logic          [NUM_THREADS-1:0]                                sq_drained_o,
    output logic          [NUM_THREADS-1:0]                                idle_o,
    output logic          [NUM_THREADS-1:0]                                performed_pending_o,
    output pending_preg_t [NUM_THREADS-1:0]                                pending_preg_o,
    output store_view_t   [NUM_THREADS-1:0]                                store_view_o,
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

  // Port sources
  typedef enum logic [2:0] {
    SRC_NONE = 3'd0,
    SRC_EXEC = 3'd1,
    SRC_HEAD_LQ = 3'd2,
    SRC_HEAD_SQ = 3'd3,
    SRC_RESEND = 3'd4,
    SRC_STORE = 3'd5
  } port_src_e;

  // Store pipeline after the address stage
  typedef struct packed {
    logic                   valid;
    logic                   thread;
    logic [ROB_IDX_W-1:0]   rob_idx;
    br_mask_t               br_mask;
    logic [SQ_IDX_W-1:0]    sq_idx;
    logic [XLEN-1:0]        addr;
    logic [DMEM_STRB_W-1:0] strb;
    logic                   exc_valid;
    logic                   device;
  } store_stage_t;

  typedef struct packed {
    logic               valid;
    logic [DWORD_W-1:0] dword;
  } reservation_t;

  // Configuration tracking
  config_e cfg_q;
  logic cfg_init_q;
  logic cfg_change;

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
  logic [NUM_THREADS-1:0] sq_device_valid;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_device_idx;
  logic [NUM_THREADS-1:0] sq_committed_any;

  // Queue write ports
  logic lq_exec_valid;
  lq_entry_t lq_exec_entry;
  logic lq_send_valid;
  logic [LQ_IDX_W-1:0] lq_send_idx;
  lq_state_e lq_send_state;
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
  logic sq_exec_valid;
  logic sq_release_accept;
  logic sq_release_thread;
  logic sq_device_accept;
  logic sq_twin_accept;
  logic lq_twin_send;
  logic [SQ_IDX_W-1:0] sq_device_accept_idx;

  // Ids
  logic id_free_valid;
  logic [DMEM_ID_W-1:0] id_free;
  logic id_alloc;
  id_entry_t id_alloc_entry;
  id_entry_t id_rsp_entry;
  logic [DMEM_IDS-1:0] id_drop;
  logic [NUM_THREADS-1:0] id_busy;
  logic [NUM_THREADS-1:0] id_store_busy;

  // Address stage
  logic ex_valid;
  // verilator lint_off UNUSEDSIGNAL
  iq_payload_t ex_payload;
  // verilator lint_on UNUSEDSIGNAL
  logic [XLEN-1:0] ex_addr;
  logic [LANE_OFS_W-1:0] ex_offset;
  logic ex_is_load;
  logic ex_is_store;
  logic ex_is_amo;
  logic ex_is_lr;
  logic ex_is_sc;
  logic ex_misaligned;
  logic ex_device;
  logic [DMEM_STRB_W-1:0] ex_strb;
  logic [XLEN-1:0] ex_wdata;
  logic ex_sc_ok;
  logic ex_sc_fail;
  logic redundant;
  logic ex_wants_port;

  // Port arbitration
  port_src_e port_src;
  logic port_thread;
  logic port_killed;
  logic port_accept;
  logic [NUM_THREADS-1:0] head_ready;
  logic head_is_sq;
  logic head_thread;
  lq_entry_t [NUM_THREADS-1:0] head_lq_entry;
  sq_entry_t [NUM_THREADS-1:0] head_sq_entry;
  sq_entry_t [NUM_THREADS-1:0] release_entry;
  logic [NUM_THREADS-1:0] release_ready;
  logic pair_sc_check;
  logic pair_sc_check_q;
  logic [NUM_THREADS-1:0][LQ_IDX_W-1:0] pair_sc_idx_q;
  logic [LANE_OFS_W-1:0] pair_sc_offset_q;
  logic pair_sc_fail;
  err_t wb_err;
  logic store_thread;
  logic store_turn_q;
  logic thread_turn_q;
  logic internal_waiting;
  logic ready_q;

  // Load pipeline
  token_t token_l1_next;
  // verilator lint_off UNUSEDSIGNAL
  token_t token_l0, token_l1_q, token_l1, token_l2_q, token_l2, token_l3_q, token_l3;
  // verilator lint_on UNUSEDSIGNAL
  logic fwd_forward;
  logic fwd_partial;
  logic [XLEN-1:0] fwd_data;
  logic [SQ_ENTRIES-1:0] fwd_partial_mask;
  logic [SQ_ENTRIES-1:0] fwd_unknown;
  logic lwp_wait;
  logic lwp_wait_q;
  logic lwp_train;
  logic [LOAD_WAIT_IDX_W-1:0] lwp_train_idx;
  logic l2_hold;
  logic l3_hold_q;
  logic l3_forward_q;
  logic [XLEN-1:0] l3_forward_data_q;
  logic [SQ_ENTRIES-1:0] l3_wait_free_q;
  logic [SQ_ENTRIES-1:0] l3_wait_addr_q;
  logic l3_rsp_hit;
  logic l3_writes;
  wb_slot_t l3_slot;
  logic spec_candidate;
  logic spec_wakeup;

  // Responses and writeback
  logic nonspec_wakeup;
  logic [PREG_W-1:0] nonspec_preg;
  logic wb_busy;
  pending_preg_t perform_preg;
  pending_preg_t perform_twin_preg;

  // Store pipeline and ordering marks
  // verilator lint_off UNUSEDSIGNAL
  store_stage_t store_s1_q, store_s1, store_s2_q, store_s2;
  // verilator lint_on UNUSEDSIGNAL
  reservation_t [NUM_THREADS-1:0] resv_q, resv_d;
  logic [NUM_THREADS-1:0] atomic_retire_q;
  logic [NUM_THREADS-1:0] atomic_retire;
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
      .cfg_change_i      (cfg_change),
      .dispatch_i,
      .alloc_idx_o       (lq_alloc_idx_o),
      .free_o            (lq_free_o),
      .sq_entry_i        (sq_entry),
      .sq_freed_i        (sq_freed),
      .exec_valid_i      (lq_exec_valid),
      .exec_idx_i        (ex_payload.lq_idx),
      .exec_entry_i      (lq_exec_entry),
      .send_valid_i      (lq_send_valid),
      .send_idx_i        (lq_send_idx),
      .send_state_i      (lq_send_state),
      .send_performed_i  (lq_send_performed),
      .twin_send_valid_i (lq_twin_send),
      .twin_send_idx_i   (lq_head_idx[1]),
      .pair_fail_valid_i (pair_sc_fail),
      .pair_fail_idx_i   (pair_sc_idx_q),
      .pair_fail_data_i  (XLEN'(1) << {pair_sc_offset_q, 3'b000}),
      .update_valid_i    (lq_update_valid),
      .update_idx_i      (lq_update_idx),
      .update_state_i    (lq_update_state),
      .update_executed_i (lq_update_executed),
      .update_wait_free_i(lq_update_wait_free),
      .update_wait_addr_i(lq_update_wait_addr),
      .rsp_valid_i       (lq_rsp_valid),
      .rsp_idx_i         (lq_rsp_idx),
      .rsp_state_i       (lq_rsp_state),
      .rsp_data_i        (lq_rsp_data),
      .rsp_error_i       (lq_rsp_error),
      .retire_i,
      .flush_i,
      .br_clear_i,
      .rob_head_i,
      .entry_o           (lq_entry),
      .head_o            (lq_head),
      .resend_valid_o    (lq_resend_valid),
      .resend_idx_o      (lq_resend_idx),
      .head_valid_o      (lq_head_valid),
      .head_idx_o        (lq_head_idx)
  );

  bsm_lsu_sq u_sq (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .cfg_change_i    (cfg_change),
      .dispatch_i,
      .alloc_idx_o     (sq_alloc_idx_o),
      .free_o          (sq_free_o),
      .exec_valid_i    (sq_exec_valid),
      .exec_idx_i      (ex_payload.sq_idx),
      .exec_pc_i       (ex_payload.pc),
      .exec_addr_i     (ex_addr),
      .exec_size_i     (ex_payload.mem_size),
      .exec_data_i     (ex_wdata),
      .exec_strb_i     (ex_misaligned ? '0 : ex_strb),
      .exec_device_i   (ex_device && !ex_misaligned),
      .retire_i,
      .flush_i,
      .br_clear_i,
      .rob_head_i,
      .release_accept_i(sq_release_accept),
      .release_thread_i(sq_release_thread),
      .device_accept_i (sq_device_accept),
      .device_idx_i    (sq_device_accept_idx),
      .twin_accept_i   (sq_twin_accept),
      .twin_idx_i      (sq_device_idx[1]),
      .entry_o         (sq_entry),
      .head_o          (sq_head),
      .freed_o         (sq_freed),
      .release_valid_o (sq_release_valid),
      .device_valid_o  (sq_device_valid),
      .device_idx_o    (sq_device_idx),
      .committed_any_o (sq_committed_any),
      .store_view_o
  );

  bsm_lsu_ids u_ids (
      .clk_i,
      .rst_ni,
      .free_valid_o (id_free_valid),
      .free_id_o    (id_free),
      .alloc_i      (id_alloc),
      .alloc_entry_i(id_alloc_entry),
      .rsp_valid_i  (dmem_rsp_valid_i),
      .rsp_id_i     (dmem_rsp_id_i),
      .rsp_entry_o  (id_rsp_entry),
      .drop_i       (id_drop),
      .flush_i,
      .br_clear_i,
      .busy_o       (id_busy),
      .store_busy_o (id_store_busy)
  );

  // Drain and idle status
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      sq_drained_o[t] = !sq_committed_any[t] && !id_store_busy[t];
      idle_o[t] = sq_drained_o[t] && !id_busy[t];
    end
  end

  // Generate the address and classify the access
  assign ex_payload = exec_i.payload;
  assign ex_valid = exec_i.valid && !is_killed(flush_i, ex_payload.thread, ex_payload.br_mask);
  assign ex_addr = exec_i.src1 + {{(XLEN - 32) {ex_payload.imm[31]}}, ex_payload.imm};
  assign ex_offset = ex_addr[LANE_OFS_W-1:0];
  assign ex_is_load = ex_payload.fu == FU_LOAD;
  assign ex_is_store = ex_payload.fu == FU_STORE;
  assign ex_is_amo = ex_payload.fu == FU_AMO;
  assign ex_is_lr = ex_is_amo && ex_payload.op == AMO_LR;
  assign ex_is_sc = ex_is_amo && ex_payload.op == AMO_SC;
  assign ex_misaligned = misaligned(ex_offset, ex_payload.mem_size);
  assign ex_device = (ex_addr & dev_mask_i) == (dev_base_i & dev_mask_i);
  assign ex_strb = strb_of(ex_offset, ex_payload.mem_size);
  assign ex_wdata = exec_i.src2 << {ex_offset, 3'b000};
  assign ex_sc_ok = resv_q[ex_payload.thread].valid &&
      resv_q[ex_payload.thread].dword == ex_addr[XLEN-1:LANE_OFS_W];
  // Both copies of redundant mode keep their SC for the pair, which asks the memory
  assign ex_sc_fail = ex_is_sc && !ex_sc_ok && !redundant;
  // Send an atomic from the address stage only when its thread is drained and
  // its PC is the architectural one. Otherwise it waits at the head, where a
  // kill that is still on the way can remove it.
  assign ex_wants_port = ex_valid && !ex_misaligned &&
      ((ex_is_load && !ex_device) ||
       (ex_is_amo && !ex_sc_fail && !redundant && sq_drained_o[ex_payload.thread] &&
        ex_payload.pc == arch_pc_i[ex_payload.thread]));

  // Read the head accesses and the oldest committed stores
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_lq_entry[t] = lq_pick(lq_entry, lq_head_idx[t]);
      head_sq_entry[t] = sq_entry[sq_device_idx[t]];
      release_entry[t] = sq_entry[sq_head[t]];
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
      .lq_head_valid_i  (lq_head_valid),
      .lq_head_idx_i    (lq_head_idx),
      .lq_head_i        (head_lq_entry),
      .sq_device_valid_i(sq_device_valid),
      .sq_device_idx_i  (sq_device_idx),
      .sq_device_i      (head_sq_entry),
      .resv_valid_i     (resv_q[0].valid),
      .resv_dword_i     (resv_q[0].dword),
      .release_valid_i  (sq_release_valid),
      .release_entry_i  (release_entry),
      .store_release_allow_i,
      .wb_err_i         (wb_err),
      .head_ready_o     (head_ready),
      .head_thread_o    (head_thread),
      .head_is_sq_o     (head_is_sq),
      .sc_fail_o        (pair_sc_check),
      .release_ready_o  (release_ready),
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

  // Pick the thread whose committed store goes next
  always_comb begin
    if (&release_ready) store_thread = thread_turn_q;
    else store_thread = !release_ready[0];
    internal_waiting = |head_ready || lq_resend_valid || wb_busy || release_ready[store_thread];
  end

  // Arbitrate the port: the address stage first, then head operations,
  // then loads sent again and committed stores in turn
  always_comb begin
    logic store_ready;
    store_ready = release_ready[store_thread];
    port_src = SRC_NONE;
    if (ex_wants_port) port_src = SRC_EXEC;
    else if (|head_ready) port_src = head_is_sq ? SRC_HEAD_SQ : SRC_HEAD_LQ;
    else if (lq_resend_valid && !lq_exec_valid && (!store_ready || !store_turn_q)) begin
      // Keep a load that is sent again off the port while the address stage
      // holds a load or atomic, because both would need the search stages
      port_src = SRC_RESEND;
    end else if (store_ready) port_src = SRC_STORE;
  end

  // Drive the request
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t head_entry;
    lq_entry_t resend_entry;
    sq_entry_t store_entry;
    // verilator lint_on UNUSEDSIGNAL
    head_entry = head_lq_entry[head_thread];
    resend_entry = lq_pick(lq_entry, lq_resend_idx);
    store_entry = port_src == SRC_HEAD_SQ ? head_sq_entry[head_thread] :
        release_entry[store_thread];

    dmem_req_id_o = id_free;
    dmem_req_op_o = DOP_LOAD;
    dmem_req_amo_o = AMO_ADD;
    dmem_req_hart_o = 1'b0;
    dmem_req_device_o = 1'b0;
    dmem_req_addr_o = '0;
    dmem_req_size_o = SIZE_B;
    dmem_req_wdata_o = '0;
    dmem_req_strb_o = '0;
    port_thread = 1'b0;
    port_killed = 1'b0;

    unique case (port_src)
      SRC_EXEC: begin
        port_thread = ex_payload.thread;
        dmem_req_op_o = ex_is_lr ? DOP_LR : ex_is_sc ? DOP_SC : ex_is_amo ? DOP_AMO : DOP_LOAD;
        dmem_req_amo_o = amo_op_e'(ex_payload.op);
        dmem_req_device_o = ex_device;
        dmem_req_addr_o = ex_addr;
        dmem_req_size_o = ex_payload.mem_size;
        dmem_req_wdata_o = ex_is_amo ? ex_wdata : '0;
        dmem_req_strb_o = ex_strb;
      end
      SRC_HEAD_LQ: begin
        port_thread = head_thread;
        port_killed = is_killed(flush_i, head_entry.thread, head_entry.br_mask);
        dmem_req_op_o = !head_entry.is_amo ? DOP_LOAD : head_entry.amo_op == AMO_LR ? DOP_LR :
            head_entry.amo_op == AMO_SC ? DOP_SC : DOP_AMO;
        dmem_req_amo_o = amo_op_e'(head_entry.amo_op);
        dmem_req_device_o = head_entry.device;
        dmem_req_addr_o = head_entry.addr;
        dmem_req_size_o = head_entry.size;
        dmem_req_wdata_o = head_entry.wdata;
        dmem_req_strb_o = head_entry.strb;
      end
      SRC_RESEND: begin
        port_thread = resend_entry.thread;
        port_killed = is_killed(flush_i, resend_entry.thread, resend_entry.br_mask);
        dmem_req_addr_o = resend_entry.addr;
        dmem_req_size_o = resend_entry.size;
        dmem_req_strb_o = resend_entry.strb;
      end
      SRC_HEAD_SQ, SRC_STORE: begin
        port_thread = port_src == SRC_HEAD_SQ ? head_thread : store_thread;
        port_killed = port_src == SRC_HEAD_SQ &&
            is_killed(flush_i, store_entry.thread, store_entry.br_mask);
        dmem_req_op_o = DOP_STORE;
        dmem_req_device_o = port_src == SRC_HEAD_SQ;
        dmem_req_addr_o = store_entry.addr;
        dmem_req_size_o = store_entry.size;
        dmem_req_wdata_o = store_entry.data;
        dmem_req_strb_o = store_entry.strb;
      end
      default: ;
    endcase
    if (redundant && port_src == SRC_HEAD_LQ) begin
      port_killed = port_killed || is_killed(flush_i, 1'b1, head_lq_entry[1].br_mask);
    end
    if (redundant && port_src == SRC_HEAD_SQ) begin
      port_killed = port_killed || is_killed(flush_i, 1'b1, head_sq_entry[1].br_mask);
    end
    dmem_req_hart_o  = port_thread;
    dmem_req_valid_o = rst_ni && port_src != SRC_NONE && id_free_valid && !port_killed;
  end

  assign port_accept = dmem_req_valid_o && dmem_req_ready_i;

  // Record the accepted request
  always_comb begin
    id_alloc = port_accept;
    id_alloc_entry = '0;
    id_alloc_entry.thread = port_thread;
    id_alloc_entry.addr = dmem_req_addr_o;
    lq_send_valid = 1'b0;
    lq_send_idx = '0;
    lq_send_state = LQ_PIPE;
    lq_send_performed = 1'b0;
    sq_release_accept = 1'b0;
    sq_release_thread = store_thread;
    sq_device_accept = 1'b0;
    sq_device_accept_idx = sq_device_idx[head_thread];
    lq_twin_send = 1'b0;
    sq_twin_accept = 1'b0;
    id_alloc_entry.pair = redundant && port_src inside {SRC_HEAD_LQ, SRC_HEAD_SQ};
    id_alloc_entry.pair_lq_idx = lq_head_idx[1];
    id_alloc_entry.pair_sq_idx = sq_device_idx[1];
    unique case (port_src)
      SRC_EXEC: begin
        id_alloc_entry.kind = ex_is_amo ? REQ_HEAD : REQ_LOAD;
        id_alloc_entry.performed = ex_is_amo && !ex_is_lr;
        id_alloc_entry.br_mask = ex_payload.br_mask;
        id_alloc_entry.lq_idx = ex_payload.lq_idx;
      end
      SRC_HEAD_LQ: begin
        id_alloc_entry.kind = REQ_HEAD;
        // A pair is performed even for LR, so that neither copy loses its response
        id_alloc_entry.performed = head_lq_entry[head_thread].device ||
            (head_lq_entry[head_thread].is_amo && head_lq_entry[head_thread].amo_op != AMO_LR) ||
            redundant;
        id_alloc_entry.br_mask = head_lq_entry[head_thread].br_mask;
        id_alloc_entry.lq_idx = lq_head_idx[head_thread];
        lq_send_valid = port_accept;
        lq_send_idx = lq_head_idx[head_thread];
        lq_send_state = LQ_MISS;
        lq_send_performed = id_alloc_entry.performed;
        lq_twin_send = port_accept && redundant;
      end
      SRC_RESEND: begin
        id_alloc_entry.kind = REQ_LOAD;
        id_alloc_entry.br_mask = lq_pick(lq_entry, lq_resend_idx).br_mask;
        id_alloc_entry.lq_idx = lq_resend_idx;
        lq_send_valid = port_accept;
        lq_send_idx = lq_resend_idx;
        lq_send_state = LQ_PIPE;
      end
      SRC_HEAD_SQ: begin
        id_alloc_entry.kind = REQ_HEAD;
        id_alloc_entry.performed = 1'b1;
        id_alloc_entry.from_sq = 1'b1;
        id_alloc_entry.sq_idx = sq_device_idx[head_thread];
        sq_device_accept = port_accept;
        sq_twin_accept = port_accept && redundant;
      end
      SRC_STORE: begin
        id_alloc_entry.kind = REQ_STORE;
        id_alloc_entry.from_sq = 1'b1;
        id_alloc_entry.sq_idx = sq_head[store_thread];
        sq_release_accept = port_accept;
      end
      default: ;
    endcase
  end

  // Keep the fairness turn and tell queue M when to leave a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_turn_q <= 1'b0;
      thread_turn_q <= 1'b0;
      ready_q <= 1'b1;
    end else begin
      if (port_accept && port_src == SRC_RESEND) store_turn_q <= 1'b1;
      if (port_accept && port_src == SRC_STORE) begin
        store_turn_q  <= 1'b0;
        thread_turn_q <= !store_thread;
      end
      ready_q <= !(internal_waiting && ready_q);
    end
  end

  assign ready_o = ready_q;

  // Write the address stage result into the load queue
  always_comb begin
    lq_exec_valid = exec_i.valid && (ex_is_load || ex_is_amo);
    lq_exec_entry = '0;
    lq_exec_entry.amo_op = ex_payload.op;
    lq_exec_entry.addr = ex_addr;
    lq_exec_entry.size = ex_payload.mem_size;
    lq_exec_entry.is_unsigned = ex_payload.mem_unsigned;
    lq_exec_entry.strb = ex_strb;
    lq_exec_entry.wdata = ex_wdata;
    lq_exec_entry.device = ex_device;
    lq_exec_entry.rd_used = ex_payload.rd_used;
    lq_exec_entry.prd = ex_payload.prd;
    lq_exec_entry.pc_idx = ex_payload.pc[2+:LOAD_WAIT_IDX_W];
    lq_exec_entry.pc = ex_payload.pc;
    if (ex_misaligned || ex_sc_fail) begin
      lq_exec_entry.state = LQ_PIPE;
    end else if (ex_is_load && ex_device) begin
      lq_exec_entry.state = LQ_HEAD;
    end else if (port_src == SRC_EXEC && port_accept) begin
      lq_exec_entry.state = ex_is_amo ? LQ_MISS : LQ_PIPE;
      lq_exec_entry.executed = ex_is_load;
      lq_exec_entry.performed = ex_is_amo && !ex_is_lr;
    end else begin
      lq_exec_entry.state = ex_is_amo ? LQ_HEAD : LQ_RESEND;
    end
    sq_exec_valid = exec_i.valid && ex_is_store;
  end

  // Build the address stage token
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t resend_entry;
    // verilator lint_on UNUSEDSIGNAL
    resend_entry = lq_pick(lq_entry, lq_resend_idx);
    token_l0 = '0;
    token_l0.thread = ex_payload.thread;
    token_l0.rob_idx = ex_payload.rob_idx;
    token_l0.br_mask = ex_payload.br_mask;
    token_l0.lq_idx = ex_payload.lq_idx;
    token_l0.rd_used = ex_payload.rd_used;
    token_l0.prd = ex_payload.prd;
    token_l0.addr = ex_addr;
    token_l0.size = ex_payload.mem_size;
    token_l0.is_unsigned = ex_payload.mem_unsigned;
    token_l0.strb = ex_strb;
    token_l0.id = id_free;
    token_l0.from_exec = 1'b1;
    if (lq_exec_valid) begin
      if (ex_misaligned) begin
        token_l0.valid = 1'b1;
        token_l0.done = 1'b1;
        token_l0.exc_valid = 1'b1;
        token_l0.exc_cause = ex_is_load || ex_is_lr ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
        token_l0.value = ex_addr;
      end else if (ex_sc_fail) begin
        token_l0.valid = 1'b1;
        token_l0.done  = 1'b1;
        token_l0.value = XLEN'(1);
      end else if (ex_is_load && !ex_device && port_src == SRC_EXEC && port_accept) begin
        token_l0.valid  = 1'b1;
        token_l0.sent   = 1'b1;
        token_l0.search = 1'b1;
      end
    end else if (port_src == SRC_RESEND && port_accept) begin
      token_l0.valid = 1'b1;
      token_l0.from_exec = 1'b0;
      token_l0.thread = resend_entry.thread;
      token_l0.rob_idx = resend_entry.rob_idx;
      token_l0.br_mask = resend_entry.br_mask;
      token_l0.lq_idx = lq_resend_idx;
      token_l0.rd_used = resend_entry.rd_used;
      token_l0.prd = resend_entry.prd;
      token_l0.addr = resend_entry.addr;
      token_l0.size = resend_entry.size;
      token_l0.is_unsigned = resend_entry.is_unsigned;
      token_l0.strb = resend_entry.strb;
      token_l0.sent = 1'b1;
      token_l0.search = 1'b1;
    end
  end

  // Apply kills and resolved branches to a token
  function automatic token_t token_alive(token_t token, flush_t [NUM_THREADS-1:0] flush,
                                         br_clear_t [1:0] br_clear);
    token_t result;
    result = token;
    if (is_killed(flush, token.thread, token.br_mask)) result.valid = 1'b0;
    result.br_mask = mask_cleared(br_clear, token.thread, token.br_mask);
    return result;
  endfunction

  assign token_l1 = token_alive(token_l1_q, flush_i, br_clear_i);
  assign token_l2 = token_alive(token_l2_q, flush_i, br_clear_i);
  assign token_l3 = token_alive(token_l3_q, flush_i, br_clear_i);

  // Search the store queue and look up the load-wait predictor
  bsm_lsu_fwd u_fwd (
      .clk_i,
      .rst_ni,
      .search_i      (token_l1.valid && token_l1.search),
      .thread_i      (token_l1.thread),
      .addr_i        (token_l1.addr),
      .strb_i        (token_l1.strb),
      .older_i       (lq_pick(lq_entry, token_l1.lq_idx).older),
      .sq_entry_i    (sq_entry),
      .sq_head_i     (sq_head),
      .forward_o     (fwd_forward),
      .partial_o     (fwd_partial),
      .forward_data_o(fwd_data),
      .partial_mask_o(fwd_partial_mask),
      .unknown_o     (fwd_unknown)
  );

  bsm_lsu_lwp u_lwp (
      .clk_i,
      .rst_ni,
      .train_i     (lwp_train),
      .train_idx_i (lwp_train_idx),
      .lookup_idx_i(lq_pick(lq_entry, token_l1.lq_idx).pc_idx),
      .wait_o      (lwp_wait)
  );

  // Wake consumers speculatively for a load that may hit
  assign spec_candidate = token_l1.valid && token_l1.search && token_l1.from_exec &&
      token_l1.rd_used;
  assign spec_wakeup = spec_candidate && !nonspec_wakeup;

  always_comb begin
    token_l1_next = token_l1;
    token_l1_next.spec = spec_wakeup;
  end

  // Decide forwarding and holds
  assign l2_hold = token_l2.valid && token_l2.search &&
      (fwd_partial || (lwp_wait_q && fwd_unknown != '0));

  always_comb begin
    id_drop = '0;
    if (l2_hold) id_drop[token_l2.id] = 1'b1;
    if (token_l3_q.valid && token_l3_q.search && !l3_hold_q && l3_forward_q && !l3_rsp_hit) begin
      id_drop[token_l3_q.id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_l1_q <= '0;
      token_l2_q <= '0;
      token_l3_q <= '0;
      lwp_wait_q <= 1'b0;
      l3_hold_q <= 1'b0;
      l3_forward_q <= 1'b0;
      l3_forward_data_q <= '0;
      l3_wait_free_q <= '0;
      l3_wait_addr_q <= '0;
    end else begin
      token_l1_q <= token_alive(token_l0, flush_i, br_clear_i);
      token_l2_q <= token_l1_next;
      token_l3_q <= token_l2;
      lwp_wait_q <= lwp_wait;
      l3_hold_q <= l2_hold;
      l3_forward_q <= fwd_forward;
      l3_forward_data_q <= fwd_data;
      l3_wait_free_q <= fwd_partial_mask;
      l3_wait_addr_q <= lwp_wait_q ? fwd_unknown : '0;
    end
  end

  // Take the hit or the forwarded data
  always_comb begin
    l3_rsp_hit = token_l3_q.valid && token_l3_q.sent && dmem_rsp_valid_i &&
        dmem_rsp_id_i == token_l3_q.id;
    l3_slot = '0;
    l3_slot.thread = token_l3_q.thread;
    l3_slot.rob_idx = token_l3_q.rob_idx;
    l3_slot.br_mask = token_l3_q.br_mask;
    l3_slot.rd_used = token_l3_q.rd_used;
    l3_slot.prd = token_l3_q.prd;
    l3_writes = 1'b0;
    lq_update_valid = 1'b0;
    lq_update_idx = token_l3_q.lq_idx;
    lq_update_state = LQ_DONE;
    lq_update_executed = 1'b1;
    lq_update_wait_free = '0;
    lq_update_wait_addr = '0;
    load_confirm_o = '0;
    load_confirm_o.preg = token_l3_q.prd;

    if (token_l3_q.valid && token_l3_q.search) begin
      lq_update_valid = 1'b1;
      if (l3_hold_q) begin
        lq_update_state = LQ_HOLD;
        lq_update_executed = 1'b0;
        lq_update_wait_free = l3_wait_free_q;
        lq_update_wait_addr = l3_wait_addr_q;
      end else if (l3_forward_q) begin
        l3_writes = 1'b1;
        l3_slot.value = extract(
          l3_forward_data_q,
          token_l3_q.addr[LANE_OFS_W-1:0],
          token_l3_q.size,
          token_l3_q.is_unsigned
        );
      end else if (l3_rsp_hit) begin
        l3_writes = 1'b1;
        if (dmem_rsp_error_i) begin
          l3_slot.exc_valid = 1'b1;
          l3_slot.exc_cause = EXC_LOAD_ACCESS;
          l3_slot.value = token_l3_q.addr;
        end else begin
          l3_slot.value = extract(
            dmem_rsp_rdata_i,
            token_l3_q.addr[LANE_OFS_W-1:0],
            token_l3_q.size,
            token_l3_q.is_unsigned
          );
        end
      end else begin
        lq_update_state = LQ_MISS;
      end
    end else if (token_l3_q.valid && token_l3_q.done) begin
      // Exceptions and local results complete without a response
      lq_update_valid = 1'b1;
      l3_writes = 1'b1;
      l3_slot.exc_valid = token_l3_q.exc_valid;
      l3_slot.exc_cause = token_l3_q.exc_cause;
      l3_slot.value = token_l3_q.value;
    end

    l3_slot.valid = l3_writes;
    if (token_l3_q.spec) begin
      load_confirm_o.valid = token_l3.valid;
      load_confirm_o.hit   = l3_writes && !l3_slot.exc_valid;
    end
  end

  // Route responses and fill the writeback slot
  always_comb begin
    perform_preg = '0;
    perform_preg.valid = !id_alloc_entry.from_sq &&
        (port_src == SRC_EXEC ? ex_payload.rd_used : head_lq_entry[head_thread].rd_used);
    perform_preg.preg = port_src == SRC_EXEC ? ex_payload.prd : head_lq_entry[head_thread].prd;
    perform_twin_preg = '0;
    perform_twin_preg.valid = !id_alloc_entry.from_sq && head_lq_entry[1].rd_used;
    perform_twin_preg.preg = head_lq_entry[1].prd;
  end

  bsm_lsu_wb u_wb (
      .clk_i,
      .rst_ni,
      .flush_i,
      .br_clear_i,
      .dmem_rsp_valid_i,
      .dmem_rsp_rdata_i,
      .dmem_rsp_error_i,
      .rsp_consumed_i     (l3_rsp_hit && token_l3_q.search),
      .id_rsp_entry_i     (id_rsp_entry),
      .lq_entry_i         (lq_entry),
      .sq_entry_i         (sq_entry),
      .l3_slot_i          (l3_slot),
      .l3_spec_i          (token_l3_q.spec),
      .perform_valid_i    (port_accept && id_alloc_entry.performed),
      .perform_thread_i   (port_thread),
      .perform_preg_i     (perform_preg),
      .perform_pair_i     (id_alloc_entry.pair),
      .perform_twin_preg_i(perform_twin_preg),
      .retire_any_i       (retire_any),
      .wakeup_valid_o     (nonspec_wakeup),
      .wakeup_preg_o      (nonspec_preg),
      .wb_o,
      .complete_o         (complete_o[0]),
      .lq_rsp_valid_o     (lq_rsp_valid),
      .lq_rsp_idx_o       (lq_rsp_idx),
      .lq_rsp_state_o     (lq_rsp_state),
      .lq_rsp_data_o      (lq_rsp_data),
      .lq_rsp_error_o     (lq_rsp_error),
      .busy_o             (wb_busy),
      .performed_pending_o,
      .pending_preg_o,
      .err_o              (wb_err),
      .store_err_addr_o
  );

  // Broadcast a result, a speculative one only when the bus is free
  always_comb begin
    wakeup_o = '0;
    if (nonspec_wakeup) begin
      wakeup_o.valid = 1'b1;
      wakeup_o.preg  = nonspec_preg;
    end else if (spec_wakeup) begin
      wakeup_o.valid = 1'b1;
      wakeup_o.preg = token_l1.prd;
      wakeup_o.speculative = 1'b1;
    end
  end

  // Carry stores to completion
  always_comb begin
    store_s1 = store_s1_q;
    if (is_killed(flush_i, store_s1_q.thread, store_s1_q.br_mask)) store_s1.valid = 1'b0;
    store_s1.br_mask = mask_cleared(br_clear_i, store_s1_q.thread, store_s1_q.br_mask);
    store_s2 = store_s2_q;
    if (is_killed(flush_i, store_s2_q.thread, store_s2_q.br_mask)) store_s2.valid = 1'b0;
    store_s2.br_mask = mask_cleared(br_clear_i, store_s2_q.thread, store_s2_q.br_mask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_s1_q <= '0;
      store_s2_q <= '0;
    end else begin
      store_s1_q.valid <= ex_valid && ex_is_store;
      store_s1_q.thread <= ex_payload.thread;
      store_s1_q.rob_idx <= ex_payload.rob_idx;
      store_s1_q.br_mask <= mask_cleared(br_clear_i, ex_payload.thread, ex_payload.br_mask);
      store_s1_q.sq_idx <= ex_payload.sq_idx;
      store_s1_q.addr <= ex_addr;
      store_s1_q.strb <= ex_strb;
      store_s1_q.exc_valid <= ex_misaligned;
      store_s1_q.device <= ex_device && !ex_misaligned;
      store_s2_q <= store_s1;
      store_s2_q.valid <= store_s1.valid && !store_s1.device;
    end
  end

  always_comb begin
    complete_o[1] = '0;
    complete_o[1].valid = store_s2.valid;
    complete_o[1].thread = store_s2.thread;
    complete_o[1].rob_idx = store_s2.rob_idx;
    complete_o[1].exc_valid = store_s2.exc_valid;
    complete_o[1].exc_cause = EXC_STORE_MISALIGNED;
    complete_o[1].value = store_s2.exc_valid ? store_s2.addr : '0;
  end


  // Mark loads that ran ahead of older stores, atomics or loads
  bsm_lsu_order u_order (
      .clk_i,
      .rst_ni,
      .flush_i,
      .lq_entry_i          (lq_entry),
      .lq_head_i           (lq_head),
      .store_valid_i       (store_s1_q.valid && !store_s1_q.exc_valid && !store_s1_q.device),
      .store_thread_i      (store_s1_q.thread),
      .store_sq_idx_i      (store_s1_q.sq_idx),
      .store_addr_i        (store_s1_q.addr),
      .store_strb_i        (store_s1_q.strb),
      .load_valid_i        (token_l1_q.valid && token_l1_q.search),
      .load_thread_i       (token_l1_q.thread),
      .load_lq_idx_i       (token_l1_q.lq_idx),
      .load_addr_i         (token_l1_q.addr),
      .load_strb_i         (token_l1_q.strb),
      .atomic_valid_i      (port_accept && dmem_req_op_o inside {DOP_AMO, DOP_SC}),
      .atomic_thread_i     (port_thread),
      .atomic_lq_idx_i     (id_alloc_entry.lq_idx),
      .atomic_addr_i       (dmem_req_addr_o),
      .atomic_strb_i       (dmem_req_strb_o),
      .atomic_pair_i       (id_alloc_entry.pair),
      .atomic_twin_lq_idx_i(lq_head_idx[1]),
      .refetch_o,
      .mark_pending_o,
      .train_o             (lwp_train),
      .train_idx_o         (lwp_train_idx)
  );

  // Keep the local reservations
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      atomic_retire[t] = 1'b0;
      retire_any[t] = 1'b0;
      for (int k = 0; k < GROUP_WIDTH; k++) retire_any[t] = retire_any[t] || retire_i[t][k].valid;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (retire_i[t][k].valid && retire_i[t][k].fu == FU_AMO) atomic_retire[t] = 1'b1;
      end
    end
    resv_d = resv_q;
    if (port_accept) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!redundant && t[0] != port_thread &&
            resv_q[t].dword == dmem_req_addr_o[XLEN-1:LANE_OFS_W] &&
            dmem_req_op_o inside {DOP_STORE, DOP_AMO, DOP_SC}) begin
          resv_d[t].valid = 1'b0;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (t[0] == port_thread) begin
          if (dmem_req_op_o == DOP_SC) resv_d[t].valid = 1'b0;
          if (dmem_req_op_o == DOP_LR) begin
            resv_d[t].valid = 1'b1;
            resv_d[t].dword = dmem_req_addr_o[XLEN-1:LANE_OFS_W];
          end
        end
      end
    end
    if (ex_valid && ex_sc_fail) resv_d[ex_payload.thread].valid = 1'b0;
    if (pair_sc_fail) resv_d[0].valid = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      // Keep the reservation through a branch kill, which removes only younger
      // micro-ops, and through the refetch that an atomic or LR retires with.
      // That refetch is broadcast in the cycle after the retirement.
      if ((flush_i[t].valid && flush_i[t].kind != FLUSH_BRANCH &&
           !(flush_i[t].kind == FLUSH_THREAD && (atomic_retire[t] || atomic_retire_q[t]))) ||
          cfg_change) begin
        resv_d[t].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
      atomic_retire_q <= '0;
    end else begin
      resv_q <= resv_d;
      atomic_retire_q <= atomic_retire;
    end
  end

endmodule
