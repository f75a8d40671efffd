// Data port arbiter

module bsm_lsu_port
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          redundant_i,
    input  flush_t        [NUM_THREADS-1:0]               flush_i,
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
    input  logic          [NUM_THREADS-1:0]               release_ready_i,
    input  logic          [NUM_THREADS-1:0]               head_ready_i,
    input  logic                                          head_thread_i,
    input  logic                                          head_is_sq_i,
    input  logic                                          wb_busy_i,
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

  port_src_e port_src;
  logic port_killed;
  logic store_thread;
  logic store_turn_q;
  logic thread_turn_q;
  logic internal_waiting;
  logic ready_q;

  // Pick the thread whose committed store goes next
  always_comb begin
    if (&release_ready_i) store_thread = thread_turn_q;
    else store_thread = !release_ready_i[0];
    internal_waiting = |head_ready_i || lq_resend_valid_i || wb_busy_i ||
        release_ready_i[store_thread];
  end

  // Arbitrate the port: the address stage first, then head operations,
  // then loads sent again and committed stores in turn
  always_comb begin
    logic store_ready;
    store_ready = release_ready_i[store_thread];
    port_src = SRC_NONE;
    if (ex_wants_port_i) port_src = SRC_EXEC;
    else if (|head_ready_i) port_src = head_is_sq_i ? SRC_HEAD_SQ : SRC_HEAD_LQ;
    else if (lq_resend_valid_i && !lq_exec_valid_i && (!store_ready || !store_turn_q)) begin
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
    head_entry = head_lq_entry_i[head_thread_i];
    resend_entry = lq_pick(lq_entry_i, lq_resend_idx_i);
    store_entry = port_src == SRC_HEAD_SQ ? head_sq_entry_i[head_thread_i] :
        release_entry_i[store_thread];

    dmem_req_id_o = id_free_i;
    dmem_req_op_o = DOP_LOAD;
    dmem_req_amo_o = AMO_ADD;
    dmem_req_hart_o = 1'b0;
    dmem_req_device_o = 1'b0;
    dmem_req_addr_o = '0;
    dmem_req_size_o = SIZE_B;
    dmem_req_wdata_o = '0;
    dmem_req_strb_o = '0;
    thread_o = 1'b0;
    port_killed = 1'b0;

    unique case (port_src)
      SRC_EXEC: begin
        thread_o = ex_payload_i.thread;
        dmem_req_op_o = ex_is_lr_i ? DOP_LR : ex_is_sc_i ? DOP_SC : ex_is_amo_i ? DOP_AMO : DOP_LOAD;
        dmem_req_amo_o = amo_op_e'(ex_payload_i.op);
        dmem_req_device_o = ex_device_i;
        dmem_req_addr_o = ex_addr_i;
        dmem_req_size_o = ex_payload_i.mem_size;
        dmem_req_wdata_o = ex_is_amo_i ? ex_wdata_i : '0;
        dmem_req_strb_o = ex_strb_i;
      end
      SRC_HEAD_LQ: begin
        thread_o = head_thread_i;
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
        thread_o = resend_entry.thread;
        port_killed = is_killed(flush_i, resend_entry.thread, resend_entry.br_mask);
        dmem_req_addr_o = resend_entry.addr;
        dmem_req_size_o = resend_entry.size;
        dmem_req_strb_o = resend_entry.strb;
      end
      SRC_HEAD_SQ, SRC_STORE: begin
        thread_o = port_src == SRC_HEAD_SQ ? head_thread_i : store_thread;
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
    if (redundant_i && port_src == SRC_HEAD_LQ) begin
      port_killed = port_killed || is_killed(flush_i, 1'b1, head_lq_entry_i[1].br_mask);
    end
    if (redundant_i && port_src == SRC_HEAD_SQ) begin
      port_killed = port_killed || is_killed(flush_i, 1'b1, head_sq_entry_i[1].br_mask);
    end
    dmem_req_hart_o  = thread_o;
    dmem_req_valid_o = rst_ni && port_src != SRC_NONE && id_free_valid_i && !port_killed;
  end

  assign accept_o = dmem_req_valid_o && dmem_req_ready_i;
  assign exec_sent_o = port_src == SRC_EXEC && accept_o;
  assign resend_sent_o = port_src == SRC_RESEND && accept_o;

  // Record the accepted request
  always_comb begin
    id_alloc_o = accept_o;
    id_alloc_entry_o = '0;
    id_alloc_entry_o.thread = thread_o;
    id_alloc_entry_o.addr = dmem_req_addr_o;
    lq_send_valid_o = 1'b0;
    lq_send_idx_o = '0;
    lq_send_state_o = LQ_PIPE;
    lq_send_performed_o = 1'b0;
    sq_release_accept_o = 1'b0;
    sq_release_thread_o = store_thread;
    sq_device_accept_o = 1'b0;
    sq_device_accept_idx_o = sq_device_idx_i[head_thread_i];
    lq_twin_send_o = 1'b0;
    sq_twin_accept_o = 1'b0;
    id_alloc_entry_o.pair = redundant_i && port_src inside {SRC_HEAD_LQ, SRC_HEAD_SQ};
    id_alloc_entry_o.pair_lq_idx = lq_head_idx_i[1];
    id_alloc_entry_o.pair_sq_idx = sq_device_idx_i[1];
    unique case (port_src)
      SRC_EXEC: begin
        id_alloc_entry_o.kind = ex_is_amo_i ? REQ_HEAD : REQ_LOAD;
        id_alloc_entry_o.performed = ex_is_amo_i && !ex_is_lr_i;
        id_alloc_entry_o.br_mask = ex_payload_i.br_mask;
        id_alloc_entry_o.lq_idx = ex_payload_i.lq_idx;
      end
      SRC_HEAD_LQ: begin
        id_alloc_entry_o.kind = REQ_HEAD;
        // A pair is performed even for LR, so that neither copy loses its response
        id_alloc_entry_o.performed = head_lq_entry_i[head_thread_i].device ||
            (head_lq_entry_i[head_thread_i].is_amo &&
             head_lq_entry_i[head_thread_i].amo_op != AMO_LR) || redundant_i;
        id_alloc_entry_o.br_mask = head_lq_entry_i[head_thread_i].br_mask;
        id_alloc_entry_o.lq_idx = lq_head_idx_i[head_thread_i];
        lq_send_valid_o = accept_o;
        lq_send_idx_o = lq_head_idx_i[head_thread_i];
        lq_send_state_o = LQ_MISS;
        lq_send_performed_o = id_alloc_entry_o.performed;
        lq_twin_send_o = accept_o && redundant_i;
      end
      SRC_RESEND: begin
        id_alloc_entry_o.kind = REQ_LOAD;
        id_alloc_entry_o.br_mask = lq_pick(lq_entry_i, lq_resend_idx_i).br_mask;
        id_alloc_entry_o.lq_idx = lq_resend_idx_i;
        lq_send_valid_o = accept_o;
        lq_send_idx_o = lq_resend_idx_i;
        lq_send_state_o = LQ_PIPE;
      end
      SRC_HEAD_SQ: begin
        id_alloc_entry_o.kind = REQ_HEAD;
        id_alloc_entry_o.performed = 1'b1;
        id_alloc_entry_o.from_sq = 1'b1;
        id_alloc_entry_o.sq_idx = sq_device_idx_i[head_thread_i];
        sq_device_accept_o = accept_o;
        sq_twin_accept_o = accept_o && redundant_i;
      end
      SRC_STORE: begin
        id_alloc_entry_o.kind = REQ_STORE;
        id_alloc_entry_o.from_sq = 1'b1;
        id_alloc_entry_o.sq_idx = sq_head_i[store_thread];
        sq_release_accept_o = accept_o;
      end
      default: ;
    endcase
  end

  // Name the destinations that a performed access will write
  always_comb begin
    perform_preg_o = '0;
    perform_preg_o.valid = !id_alloc_entry_o.from_sq &&
        (port_src == SRC_EXEC ? ex_payload_i.rd_used : head_lq_entry_i[head_thread_i].rd_used);
    perform_preg_o.preg = port_src == SRC_EXEC ? ex_payload_i.prd :
        head_lq_entry_i[head_thread_i].prd;
    perform_twin_preg_o = '0;
    perform_twin_preg_o.valid = !id_alloc_entry_o.from_sq && head_lq_entry_i[1].rd_used;
    perform_twin_preg_o.preg = head_lq_entry_i[1].prd;
  end

  // Keep the fairness turn and tell queue M when to leave a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_turn_q <= 1'b0;
      thread_turn_q <= 1'b0;
      ready_q <= 1'b1;
    end else begin
      if (accept_o && port_src == SRC_RESEND) store_turn_q <= 1'b1;
      if (accept_o && port_src == SRC_STORE) begin
        store_turn_q  <= 1'b0;
        thread_turn_q <= !store_thread;
      end
      ready_q <= !(internal_waiting && ready_q);
    end
  end

  assign ready_o = ready_q;

endmodule
