// Data port arbiter

module bsm_lsu_port
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          redundant_i,
    input  flush_t        [NUM_THREADS-1:0]               flush_i,
    input  br_clear_t     [            1:0]               br_clear_i,
    input  logic                                          ex_wants_port_i,
    // verilator lint_off UNUSEDSIGNAL
    input  iq_payload_t                                   ex_payload_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                          ex_is_amo_i,
    input  logic                                          ex_is_lr_i,
    input  logic                                          ex_is_sc_i,
    input  logic                                          ex_device_i,
    input  logic          [       XLEN-1:0]               ex_addr_i,
    input  logic          [       XLEN-1:0]               ex_wdata_i,
    input  logic          [DMEM_STRB_W-1:0]               ex_strb_i,
    input  logic                                          lq_exec_valid_i,
    input  lq_entry_t     [ LQ_ENTRIES-1:0]               lq_entry_i,
    input  logic                                          lq_resend_valid_i,
    input  logic          [   LQ_IDX_W-1:0]               lq_resend_idx_i,
    input  logic          [NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_head_idx_i,
    input  lq_entry_t     [NUM_THREADS-1:0]               head_lq_entry_i,
    input  sq_entry_t     [NUM_THREADS-1:0]               head_sq_entry_i,
    input  logic          [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_head_i,
    input  logic          [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_device_idx_i,
    input  sq_entry_t     [NUM_THREADS-1:0]               release_entry_i,
    input  logic          [NUM_THREADS-1:0]               release_next_valid_i,
    input  logic          [NUM_THREADS-1:0][SQ_IDX_W-1:0] release_next_idx_i,
    input  sq_entry_t     [NUM_THREADS-1:0]               release_next_entry_i,
    input  logic          [NUM_THREADS-1:0]               release_ready_i,
    input  logic          [NUM_THREADS-1:0]               head_ready_i,
    input  logic                                          head_thread_i,
    input  logic                                          head_is_sq_i,
    input  logic                                          wb_busy_i,
    input  logic          [NUM_THREADS-1:0]               store_release_allow_i,
    input  logic                                          id_free_valid_i,
    input  logic          [  DMEM_ID_W-1:0]               id_free_i,
    output logic                                          ready_o,
    output logic                                          dmem_req_valid_o,
    input  logic                                          dmem_req_ready_i,
    output logic          [  DMEM_ID_W-1:0]               dmem_req_id_o,
    output dmem_op_e                                      dmem_req_op_o,
    output amo_op_e                                       dmem_req_amo_o,
    output logic                                          dmem_req_hart_o,
    output logic                                          dmem_req_device_o,
    output logic          [       XLEN-1:0]               dmem_req_addr_o,
    output mem_size_e                                     dmem_req_size_o,
    output logic          [       XLEN-1:0]               dmem_req_wdata_o,
    output logic          [DMEM_STRB_W-1:0]               dmem_req_strb_o,
    output logic                                          accept_o,
    output logic                                          thread_o,
    output logic                                          exec_sent_o,
    output logic                                          resend_sent_o,
    output logic                                          resend_held_o,
    output logic          [   LQ_IDX_W-1:0]               resend_held_idx_o,
    output logic          [   LQ_IDX_W-1:0]               twin_lq_idx_o,
    output logic          [   SQ_IDX_W-1:0]               twin_sq_idx_o,
    output logic                                          id_alloc_o,
    output id_entry_t                                     id_alloc_entry_o,
    output logic                                          lq_send_valid_o,
    output logic          [   LQ_IDX_W-1:0]               lq_send_idx_o,
    output lq_state_e                                     lq_send_state_o,
    output logic                                          lq_send_performed_o,
    output logic                                          lq_twin_send_o,
    output logic                                          sq_release_accept_o,
    output logic                                          sq_release_thread_o,
    output logic                                          sq_device_accept_o,
    output logic          [   SQ_IDX_W-1:0]               sq_device_accept_idx_o,
    output logic                                          sq_twin_accept_o,
    output pending_preg_t                                 perform_preg_o,
    output pending_preg_t                                 perform_twin_preg_o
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

  // Request of the unit itself, chosen a cycle ahead
  typedef struct packed {
    logic                   valid;
    port_src_e              src;
    logic                   thread;
    logic                   pair;
    dmem_op_e               op;
    amo_op_e                amo;
    logic                   device;
    logic [XLEN-1:0]        addr;
    mem_size_e              size;
    logic [XLEN-1:0]        wdata;
    logic [DMEM_STRB_W-1:0] strb;
    br_mask_t               br_mask;
    br_mask_t               twin_br_mask;
    logic                   performed;
    logic [LQ_IDX_W-1:0]    lq_idx;
    logic [SQ_IDX_W-1:0]    sq_idx;
    logic [LQ_IDX_W-1:0]    twin_lq_idx;
    logic [SQ_IDX_W-1:0]    twin_sq_idx;
    pending_preg_t          preg;
    pending_preg_t          twin_preg;
  } request_t;

  port_src_e port_src;
  request_t req_q, req_d, pick;
  logic req_live;
  logic req_killed;
  logic pick_killed;
  logic req_accept;
  logic store_thread;
  logic store_turn_q;
  logic thread_turn_q;
  logic internal_waiting;
  logic ready_q;

  // Pick the thread whose committed store goes next
  always_comb begin
    if (&release_ready_i) store_thread = thread_turn_q;
    else store_thread = !release_ready_i[0];
    internal_waiting = req_q.valid || |head_ready_i || lq_resend_valid_i || wb_busy_i ||
        release_ready_i[store_thread];
  end

  // Choose the unit's next request: head operations, then loads sent again
  // and committed stores in turn. What the held request already covers is
  // left out, because its queue entry changes only when it is accepted.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t head_entry;
    lq_entry_t resend_entry;
    sq_entry_t device_entry;
    sq_entry_t store_entry;
    // verilator lint_on UNUSEDSIGNAL
    logic [NUM_THREADS-1:0] head_free;
    logic [NUM_THREADS-1:0] store_held;
    logic store_follow;
    logic store_ready;
    logic head_go;
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_free[t] = !(req_q.valid && req_q.src inside {SRC_HEAD_LQ, SRC_HEAD_SQ} &&
                       (req_q.thread == t[0] || req_q.pair));
      store_held[t] = req_q.valid && req_q.src == SRC_STORE && req_q.thread == t[0];
    end
    // In split mode the store behind one that leaves now may follow at once
    store_follow = req_accept && req_q.src == SRC_STORE && req_q.thread == store_thread &&
        !redundant_i && release_next_valid_i[store_thread];
    head_go = head_ready_i[head_thread_i] && head_free[head_thread_i];
    store_ready = release_ready_i[store_thread] && (!store_held[store_thread] || store_follow);
    head_entry = head_lq_entry_i[head_thread_i];
    resend_entry = lq_pick(lq_entry_i, lq_resend_idx_i);
    device_entry = head_sq_entry_i[head_thread_i];
    store_entry = store_follow ? release_next_entry_i[store_thread] : release_entry_i[store_thread];

    pick = '0;
    pick.twin_lq_idx = lq_head_idx_i[1];
    pick.twin_sq_idx = sq_device_idx_i[1];
    if (head_go && !head_is_sq_i) begin
      pick.valid = 1'b1;
      pick.src = SRC_HEAD_LQ;
      pick.thread = head_thread_i;
      pick.pair = redundant_i;
      pick.op = !head_entry.is_amo ? DOP_LOAD : head_entry.amo_op == AMO_LR ? DOP_LR :
          head_entry.amo_op == AMO_SC ? DOP_SC : DOP_AMO;
      pick.amo = amo_op_e'(head_entry.amo_op);
      pick.device = head_entry.device;
      pick.addr = head_entry.addr;
      pick.size = head_entry.size;
      pick.wdata = head_entry.wdata;
      pick.strb = head_entry.strb;
      pick.br_mask = head_entry.br_mask;
      pick.twin_br_mask = head_lq_entry_i[1].br_mask;
      // A pair is performed even for LR, so that neither copy loses its response
      pick.performed = head_entry.device ||
          (head_entry.is_amo && head_entry.amo_op != AMO_LR) || redundant_i;
      pick.lq_idx = lq_head_idx_i[head_thread_i];
      pick.preg.valid = head_entry.rd_used;
      pick.preg.preg = head_entry.prd;
      pick.twin_preg.valid = head_lq_entry_i[1].rd_used;
      pick.twin_preg.preg = head_lq_entry_i[1].prd;
    end else if (head_go) begin
      pick.valid = 1'b1;
      pick.src = SRC_HEAD_SQ;
      pick.thread = head_thread_i;
      pick.pair = redundant_i;
      pick.op = DOP_STORE;
      pick.device = 1'b1;
      pick.addr = device_entry.addr;
      pick.size = device_entry.size;
      pick.wdata = device_entry.data;
      pick.strb = device_entry.strb;
      pick.br_mask = device_entry.br_mask;
      pick.twin_br_mask = head_sq_entry_i[1].br_mask;
      pick.performed = 1'b1;
      pick.sq_idx = sq_device_idx_i[head_thread_i];
    end else if (lq_resend_valid_i && (!store_ready || !store_turn_q)) begin
      pick.valid = 1'b1;
      pick.src = SRC_RESEND;
      pick.thread = resend_entry.thread;
      pick.op = DOP_LOAD;
      pick.addr = resend_entry.addr;
      pick.size = resend_entry.size;
      pick.strb = resend_entry.strb;
      pick.br_mask = resend_entry.br_mask;
      pick.lq_idx = lq_resend_idx_i;
    end else if (store_ready) begin
      pick.valid = 1'b1;
      pick.src = SRC_STORE;
      pick.thread = store_thread;
      pick.op = DOP_STORE;
      pick.addr = store_entry.addr;
      pick.size = store_entry.size;
      pick.wdata = store_entry.data;
      pick.strb = store_entry.strb;
      pick.sq_idx = store_follow ? release_next_idx_i[store_thread] : sq_head_i[store_thread];
    end
  end

  // Hold the chosen request until the port takes it. A held request whose
  // micro-op a broadcast removes is dropped in the flop.
  function automatic logic request_killed(port_src_e src, logic thread, logic pair, br_mask_t mask,
                                          br_mask_t twin_mask, flush_t [NUM_THREADS-1:0] flush);
    if (src == SRC_STORE) return 1'b0;
    return is_killed(flush, thread, mask) || (pair && is_killed(flush, 1'b1, twin_mask));
  endfunction

  assign req_killed = request_killed(
      req_q.src, req_q.thread, req_q.pair, req_q.br_mask, req_q.twin_br_mask, flush_i
  );
  assign pick_killed = request_killed(
      pick.src, pick.thread, pick.pair, pick.br_mask, pick.twin_br_mask, flush_i
  );

  always_comb begin
    req_d = req_q;
    req_d.br_mask = mask_cleared(br_clear_i, req_q.thread, req_q.br_mask);
    req_d.twin_br_mask = mask_cleared(br_clear_i, 1'b1, req_q.twin_br_mask);
    // Drop a waiting resend or store, which is chosen again later, so that a
    // held release never blocks a head operation of the other thread
    if (req_accept || req_killed || (!req_live && req_q.src inside {SRC_RESEND, SRC_STORE})) begin
      req_d.valid = 1'b0;
    end
    if (!req_d.valid) begin
      req_d = pick;
      req_d.br_mask = mask_cleared(br_clear_i, pick.thread, pick.br_mask);
      req_d.twin_br_mask = mask_cleared(br_clear_i, 1'b1, pick.twin_br_mask);
      if (pick_killed) req_d.valid = 1'b0;
    end
  end

  // Offer the held request. A load that a broadcast removes in this cycle is
  // still sent and its response dropped by id. A head operation is performed
  // once accepted, so it is withdrawn by a kill of either copy. It is the
  // oldest micro-op of its thread and no branch kill reaches it, so only a
  // thread, recovery or drain flush can, and that AND of the flush register
  // is the only logic between the flops and the port. A resend waits while
  // the address stage holds a load or atomic, because both would need the
  // search stages. A committed store waits while its release is not allowed.
  always_comb begin
    unique case (req_q.src)
      SRC_HEAD_LQ, SRC_HEAD_SQ: req_live = !req_killed;
      SRC_RESEND: req_live = !lq_exec_valid_i;
      SRC_STORE: req_live = store_release_allow_i[req_q.thread];
      default: req_live = 1'b0;
    endcase
    req_live = req_live && req_q.valid;
    if (ex_wants_port_i) port_src = SRC_EXEC;
    else if (req_live) port_src = req_q.src;
    else port_src = SRC_NONE;
  end

  // Drive the request
  always_comb begin
    dmem_req_id_o = id_free_i;
    if (port_src == SRC_EXEC) begin
      thread_o = ex_payload_i.thread;
      dmem_req_op_o = ex_is_lr_i ? DOP_LR : ex_is_sc_i ? DOP_SC : ex_is_amo_i ? DOP_AMO : DOP_LOAD;
      dmem_req_amo_o = amo_op_e'(ex_payload_i.op);
      dmem_req_device_o = ex_device_i;
      dmem_req_addr_o = ex_addr_i;
      dmem_req_size_o = ex_payload_i.mem_size;
      dmem_req_wdata_o = ex_is_amo_i ? ex_wdata_i : '0;
      dmem_req_strb_o = ex_strb_i;
    end else begin
      thread_o = req_q.thread;
      dmem_req_op_o = req_q.op;
      dmem_req_amo_o = req_q.amo;
      dmem_req_device_o = req_q.device;
      dmem_req_addr_o = req_q.addr;
      dmem_req_size_o = req_q.size;
      dmem_req_wdata_o = req_q.wdata;
      dmem_req_strb_o = req_q.strb;
    end
    dmem_req_hart_o  = thread_o;
    dmem_req_valid_o = rst_ni && port_src != SRC_NONE && id_free_valid_i;
  end

  assign accept_o = dmem_req_valid_o && dmem_req_ready_i;
  assign req_accept = accept_o && port_src != SRC_EXEC;
  assign exec_sent_o = port_src == SRC_EXEC && accept_o;
  assign resend_sent_o = port_src == SRC_RESEND && accept_o;
  assign resend_held_o = req_q.valid && req_q.src == SRC_RESEND;
  assign resend_held_idx_o = req_q.lq_idx;
  assign twin_lq_idx_o = req_q.twin_lq_idx;
  assign twin_sq_idx_o = req_q.twin_sq_idx;

  // Record the accepted request
  always_comb begin
    id_alloc_o = accept_o;
    id_alloc_entry_o = '0;
    id_alloc_entry_o.thread = thread_o;
    id_alloc_entry_o.addr = dmem_req_addr_o;
    id_alloc_entry_o.pair = req_q.pair && port_src inside {SRC_HEAD_LQ, SRC_HEAD_SQ};
    id_alloc_entry_o.pair_lq_idx = req_q.twin_lq_idx;
    id_alloc_entry_o.pair_sq_idx = req_q.twin_sq_idx;
    lq_send_valid_o = 1'b0;
    lq_send_idx_o = req_q.lq_idx;
    lq_send_state_o = LQ_PIPE;
    lq_send_performed_o = 1'b0;
    sq_release_accept_o = 1'b0;
    sq_release_thread_o = req_q.thread;
    sq_device_accept_o = 1'b0;
    sq_device_accept_idx_o = req_q.sq_idx;
    lq_twin_send_o = 1'b0;
    sq_twin_accept_o = 1'b0;
    perform_preg_o = '0;
    perform_twin_preg_o = '0;
    unique case (port_src)
      SRC_EXEC: begin
        id_alloc_entry_o.kind = ex_is_amo_i ? REQ_HEAD : REQ_LOAD;
        id_alloc_entry_o.performed = ex_is_amo_i && !ex_is_lr_i;
        id_alloc_entry_o.br_mask = ex_payload_i.br_mask;
        id_alloc_entry_o.lq_idx = ex_payload_i.lq_idx;
        perform_preg_o.valid = ex_payload_i.rd_used;
        perform_preg_o.preg = ex_payload_i.prd;
      end
      SRC_HEAD_LQ: begin
        id_alloc_entry_o.kind = REQ_HEAD;
        id_alloc_entry_o.performed = req_q.performed;
        id_alloc_entry_o.br_mask = req_q.br_mask;
        id_alloc_entry_o.lq_idx = req_q.lq_idx;
        lq_send_valid_o = accept_o;
        lq_send_state_o = LQ_MISS;
        lq_send_performed_o = req_q.performed;
        lq_twin_send_o = accept_o && req_q.pair;
        perform_preg_o = req_q.preg;
        perform_twin_preg_o = req_q.twin_preg;
      end
      SRC_RESEND: begin
        id_alloc_entry_o.kind = REQ_LOAD;
        id_alloc_entry_o.br_mask = req_q.br_mask;
        id_alloc_entry_o.lq_idx = req_q.lq_idx;
        lq_send_valid_o = accept_o;
        lq_send_state_o = LQ_PIPE;
      end
      SRC_HEAD_SQ: begin
        id_alloc_entry_o.kind = REQ_HEAD;
        id_alloc_entry_o.performed = 1'b1;
        id_alloc_entry_o.from_sq = 1'b1;
        id_alloc_entry_o.br_mask = req_q.br_mask;
        id_alloc_entry_o.sq_idx = req_q.sq_idx;
        sq_device_accept_o = accept_o;
        sq_twin_accept_o = accept_o && req_q.pair;
      end
      SRC_STORE: begin
        id_alloc_entry_o.kind = REQ_STORE;
        id_alloc_entry_o.from_sq = 1'b1;
        id_alloc_entry_o.sq_idx = req_q.sq_idx;
        sq_release_accept_o = accept_o;
      end
      default: ;
    endcase
  end

  // Keep the held request, the fairness turns and tell queue M when to leave a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      store_turn_q <= 1'b0;
      thread_turn_q <= 1'b0;
      ready_q <= 1'b1;
    end else begin
      req_q <= req_d;
      if (accept_o && port_src == SRC_RESEND) store_turn_q <= 1'b1;
      if (accept_o && port_src == SRC_STORE) begin
        store_turn_q  <= 1'b0;
        thread_turn_q <= !req_q.thread;
      end
      ready_q <= !(internal_waiting && ready_q);
    end
  end

  assign ready_o = ready_q;

endmodule
