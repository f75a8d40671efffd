// Data port arbiter

module bsm_lsu_port
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          redundant_i,
    input  logic                                          access_stop_i,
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
    input  logic                                          id_free_valid_next_i,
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
    output logic                                          exec_taken_o,
    output logic                                          load_sent_o,
    output logic                                          spec_sent_o,
    output logic                                          resend_held_o,
    output logic          [   LQ_IDX_W-1:0]               resend_held_idx_o,
    output logic          [   LQ_IDX_W-1:0]               held_twin_lq_idx_o,
    output logic                                          id_alloc_o,
    output id_entry_t                                     id_alloc_entry_o,
    output logic                                          lq_send_valid_o,
    output logic          [   LQ_IDX_W-1:0]               lq_send_idx_o,
    output logic                                          lq_send_performed_o,
    output logic                                          lq_twin_send_o,
    output logic          [   LQ_IDX_W-1:0]               lq_twin_idx_o,
    output logic                                          sq_release_accept_o,
    output logic                                          sq_release_thread_o,
    output logic                                          sq_device_accept_o,
    output logic          [   SQ_IDX_W-1:0]               sq_device_accept_idx_o,
    output logic                                          sq_twin_accept_o,
    output logic          [   SQ_IDX_W-1:0]               sq_twin_idx_o,
    output logic                                          perform_valid_o,
    output logic                                          perform_thread_o,
    output logic                                          perform_pair_o,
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

  // Request on the port, loaded a cycle ahead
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

  request_t req_q, req_d, pick, exec_req;
  logic valid_q;
  logic req_drop;
  logic req_killed;
  logic pick_killed;
  logic pick_go;
  logic exec_go;
  logic load_new;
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
    internal_waiting = (req_q.valid && req_q.src != SRC_EXEC) || |head_ready_i || lq_resend_valid_i || wb_busy_i ||
        release_ready_i[store_thread];
  end

  // Choose the unit's next request: head operations, then loads sent again
  // and committed stores in turn. What the port register already holds is
  // left out, because a resend or store changes its queue entry only when it
  // is accepted.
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
    head_go = head_ready_i[head_thread_i] && head_free[head_thread_i] && !access_stop_i;
    store_ready = release_ready_i[store_thread] && store_release_allow_i[store_thread] &&
        (!store_held[store_thread] || store_follow);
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
    end else if (lq_resend_valid_i && !lq_exec_valid_i && (!store_ready || !store_turn_q)) begin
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

  // Build the request of the address stage
  always_comb begin
    exec_req = '0;
    exec_req.valid = 1'b1;
    exec_req.src = SRC_EXEC;
    exec_req.thread = ex_payload_i.thread;
    exec_req.op = ex_is_lr_i ? DOP_LR : ex_is_sc_i ? DOP_SC : ex_is_amo_i ? DOP_AMO : DOP_LOAD;
    exec_req.amo = amo_op_e'(ex_payload_i.op);
    exec_req.device = ex_device_i;
    exec_req.addr = ex_addr_i;
    exec_req.size = ex_payload_i.mem_size;
    exec_req.wdata = ex_is_amo_i ? ex_wdata_i : '0;
    exec_req.strb = ex_strb_i;
    exec_req.br_mask = mask_cleared(br_clear_i, ex_payload_i.thread, ex_payload_i.br_mask);
    exec_req.performed = ex_is_amo_i && !ex_is_lr_i;
    exec_req.lq_idx = ex_payload_i.lq_idx;
    exec_req.preg.valid = ex_payload_i.rd_used;
    exec_req.preg.preg = ex_payload_i.prd;
  end

  // A performed access and a committed store are never killed. Any other
  // request is killed with its micro-op or, for a pair, with either copy.
  function automatic logic request_killed(port_src_e src, logic thread, logic pair, logic performed,
                                          br_mask_t mask, br_mask_t twin_mask,
                                          flush_t [NUM_THREADS-1:0] flush);
    if (src == SRC_STORE || performed) return 1'b0;
    return is_killed(flush, thread, mask) || (pair && is_killed(flush, 1'b1, twin_mask));
  endfunction

  assign req_killed = request_killed(
      req_q.src,
      req_q.thread,
      req_q.pair,
      req_q.performed,
      req_q.br_mask,
      req_q.twin_br_mask,
      flush_i
  );
  assign pick_killed = request_killed(
      pick.src, pick.thread, pick.pair, 1'b0, pick.br_mask, pick.twin_br_mask, flush_i
  );

  // Drop a request that was offered and not taken when it is a load, which
  // is sent again from the load queue, when it is killed, or when it is a
  // store whose release is no longer allowed. A head operation and an atomic
  // stay until they are taken, because they were recorded as sent when they
  // were loaded.
  always_comb begin
    req_accept = valid_q && dmem_req_ready_i;
    unique case (req_q.src)
      SRC_RESEND: req_drop = 1'b1;
      SRC_EXEC: req_drop = req_q.op == DOP_LOAD || req_killed;
      SRC_STORE: req_drop = !store_release_allow_i[req_q.thread];
      default: req_drop = req_killed;
    endcase
  end

  // Load the port register. The address stage goes first, then the choice of
  // the unit itself. A flush of this cycle keeps a request out of the register.
  // The access stop turns away an atomic or device access of the address
  // stage, which then waits at the head like one that finds the register busy.
  always_comb begin
    exec_go = ex_wants_port_i && !(access_stop_i && (exec_req.performed || exec_req.device));
    pick_go = pick.valid && !pick_killed;
    req_d = req_q;
    req_d.br_mask = mask_cleared(br_clear_i, req_q.thread, req_q.br_mask);
    req_d.twin_br_mask = mask_cleared(br_clear_i, 1'b1, req_q.twin_br_mask);
    if (req_accept || req_drop) req_d.valid = 1'b0;
    load_new = !req_d.valid && (exec_go || pick_go);
    if (!req_d.valid) begin
      if (exec_go) begin
        req_d = exec_req;
      end else begin
        req_d = pick;
        req_d.br_mask = mask_cleared(br_clear_i, pick.thread, pick.br_mask);
        req_d.twin_br_mask = mask_cleared(br_clear_i, 1'b1, pick.twin_br_mask);
        req_d.valid = pick_go;
      end
    end
  end

  assign exec_taken_o = load_new && exec_go;

  // Record what a loaded request performs. A head operation marks its queue
  // entries when it enters the register, so the flush of the next cycle,
  // decided before the request shows in performed_pending, finds it kept.
  always_comb begin
    logic head_new;
    head_new = load_new && !exec_go && pick.src inside {SRC_HEAD_LQ, SRC_HEAD_SQ};
    lq_send_valid_o = head_new && pick.src == SRC_HEAD_LQ;
    lq_send_idx_o = pick.lq_idx;
    lq_send_performed_o = pick.performed;
    lq_twin_send_o = lq_send_valid_o && pick.pair;
    lq_twin_idx_o = pick.twin_lq_idx;
    sq_device_accept_o = head_new && pick.src == SRC_HEAD_SQ;
    sq_device_accept_idx_o = pick.sq_idx;
    sq_twin_accept_o = sq_device_accept_o && pick.pair;
    sq_twin_idx_o = pick.twin_sq_idx;
    perform_valid_o = (head_new && pick.performed) || (exec_taken_o && exec_req.performed);
    perform_thread_o = exec_go ? exec_req.thread : pick.thread;
    perform_pair_o = head_new && pick.pair;
    perform_preg_o = exec_go ? exec_req.preg : pick.preg;
    perform_twin_preg_o = pick.twin_preg;
  end

  // Drive the port from the register. The id register of the id table
  // already holds the lowest id that is free in this cycle.
  always_comb begin
    dmem_req_valid_o = valid_q;
    dmem_req_id_o = id_free_i;
    dmem_req_op_o = req_q.op;
    dmem_req_amo_o = req_q.amo;
    dmem_req_hart_o = req_q.thread;
    dmem_req_device_o = req_q.device;
    dmem_req_addr_o = req_q.addr;
    dmem_req_size_o = req_q.size;
    dmem_req_wdata_o = req_q.wdata;
    dmem_req_strb_o = req_q.strb;
  end

  assign accept_o = req_accept;
  assign thread_o = req_q.thread;
  assign load_sent_o = req_accept && (req_q.src == SRC_RESEND ||
                                      (req_q.src == SRC_EXEC && req_q.op == DOP_LOAD));
  assign spec_sent_o = req_accept && req_q.src == SRC_EXEC && req_q.op == DOP_LOAD;
  assign resend_held_o = req_q.valid && (req_q.src == SRC_RESEND ||
                                         (req_q.src == SRC_EXEC && req_q.op == DOP_LOAD));
  assign resend_held_idx_o = req_q.lq_idx;
  assign held_twin_lq_idx_o = req_q.twin_lq_idx;

  // Record the accepted request
  always_comb begin
    id_alloc_o = req_accept;
    id_alloc_entry_o = '0;
    id_alloc_entry_o.thread = req_q.thread;
    id_alloc_entry_o.addr = req_q.addr;
    id_alloc_entry_o.pair = req_q.pair && req_q.src inside {SRC_HEAD_LQ, SRC_HEAD_SQ};
    id_alloc_entry_o.pair_lq_idx = req_q.twin_lq_idx;
    id_alloc_entry_o.pair_sq_idx = req_q.twin_sq_idx;
    id_alloc_entry_o.br_mask = req_q.br_mask;
    id_alloc_entry_o.lq_idx = req_q.lq_idx;
    id_alloc_entry_o.sq_idx = req_q.sq_idx;
    id_alloc_entry_o.performed = req_q.performed;
    sq_release_accept_o = 1'b0;
    sq_release_thread_o = req_q.thread;
    unique case (req_q.src)
      SRC_EXEC: id_alloc_entry_o.kind = req_q.op == DOP_LOAD ? REQ_LOAD : REQ_HEAD;
      SRC_HEAD_LQ: id_alloc_entry_o.kind = REQ_HEAD;
      SRC_RESEND: id_alloc_entry_o.kind = REQ_LOAD;
      SRC_HEAD_SQ: begin
        id_alloc_entry_o.kind = REQ_HEAD;
        id_alloc_entry_o.from_sq = 1'b1;
      end
      SRC_STORE: begin
        id_alloc_entry_o.kind = REQ_STORE;
        id_alloc_entry_o.from_sq = 1'b1;
        id_alloc_entry_o.br_mask = '0;
        id_alloc_entry_o.lq_idx = '0;
        sq_release_accept_o = req_accept;
      end
      default: ;
    endcase
  end

  // Keep the port register, the fairness turns and tell queue M when to leave a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      valid_q <= 1'b0;
      store_turn_q <= 1'b0;
      thread_turn_q <= 1'b0;
      ready_q <= 1'b1;
    end else begin
      req_q   <= req_d;
      valid_q <= req_d.valid && id_free_valid_next_i;
      if (req_accept && req_q.src == SRC_RESEND) store_turn_q <= 1'b1;
      if (req_accept && req_q.src == SRC_STORE) begin
        store_turn_q  <= 1'b0;
        thread_turn_q <= !req_q.thread;
      end
      ready_q <= !(internal_waiting && ready_q);
    end
  end

  assign ready_o = ready_q;

endmodule
