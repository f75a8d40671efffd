// Load pipeline

module bsm_lsu_load
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  flush_t        [    NUM_THREADS-1:0]               flush_i,
    input  br_clear_t     [                1:0]               br_clear_i,
    // verilator lint_off UNUSEDSIGNAL
    input  iq_payload_t                                       ex_payload_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                              ex_is_load_i,
    input  logic                                              ex_is_lr_i,
    input  logic                                              ex_misaligned_i,
    input  logic                                              ex_sc_fail_i,
    input  logic          [           XLEN-1:0]               ex_addr_i,
    input  logic          [    DMEM_STRB_W-1:0]               ex_strb_i,
    input  logic                                              lq_exec_valid_i,
    input  logic                                              sent_i,
    input  logic                                              spec_sent_i,
    input  logic          [       LQ_IDX_W-1:0]               sent_idx_i,
    input  lq_entry_t     [     LQ_ENTRIES-1:0]               lq_entry_i,
    input  sq_entry_t     [     SQ_ENTRIES-1:0]               sq_entry_i,
    input  logic          [    NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_head_i,
    input  logic          [      DMEM_ID_W-1:0]               id_free_i,
    input  logic                                              lwp_train_i,
    input  logic          [LOAD_WAIT_IDX_W-1:0]               lwp_train_idx_i,
    input  logic                                              dmem_rsp_valid_i,
    input  logic          [      DMEM_ID_W-1:0]               dmem_rsp_id_i,
    input  logic          [           XLEN-1:0]               dmem_rsp_rdata_i,
    input  logic                                              dmem_rsp_error_i,
    input  logic                                              nonspec_wakeup_i,
    input  logic          [         PREG_W-1:0]               nonspec_preg_i,
    output token_t                                            search_token_o,
    output logic          [       DMEM_IDS-1:0]               id_drop_o,
    output logic                                              lq_update_valid_o,
    output logic          [       LQ_IDX_W-1:0]               lq_update_idx_o,
    output lq_state_e                                         lq_update_state_o,
    output logic                                              lq_update_executed_o,
    output logic          [     SQ_ENTRIES-1:0]               lq_update_wait_free_o,
    output logic          [     SQ_ENTRIES-1:0]               lq_update_wait_addr_o,
    output wb_slot_t                                          slot_o,
    output logic                                              slot_spec_o,
    output logic                                              rsp_consumed_o,
    output load_confirm_t                                     load_confirm_o,
    output wakeup_t                                           wakeup_o
);

  // verilator lint_off UNUSEDSIGNAL
  token_t token_l0, token_l1_q, token_l1, token_l2_q, token_l2, token_l3_q, token_l3;
  // verilator lint_on UNUSEDSIGNAL
  token_t token_l0_alive;
  token_t done_d, done_q;
  logic fwd_forward;
  logic fwd_partial;
  logic [XLEN-1:0] fwd_data;
  logic [SQ_ENTRIES-1:0] fwd_partial_mask;
  logic [SQ_ENTRIES-1:0] fwd_unknown;
  logic lwp_wait;
  logic lwp_wait_q;
  logic l2_hold;
  logic l3_hold_q;
  logic l3_forward_q;
  logic [XLEN-1:0] l3_forward_data_q;
  logic [SQ_ENTRIES-1:0] l3_wait_free_q;
  logic [SQ_ENTRIES-1:0] l3_wait_addr_q;
  logic l3_rsp_hit;
  logic l3_writes;
  logic spec_candidate;
  logic spec_wakeup;
  wakeup_t wakeup_q;
  load_confirm_t load_confirm_d, load_confirm_q;

  // Build the token of a load that the port takes. A result made in the
  // address stage enters a cycle later, when the port takes no load, because
  // no load is loaded into the port register while the address stage holds
  // a load or atomic.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t sent_entry;
    // verilator lint_on UNUSEDSIGNAL
    sent_entry = lq_pick(lq_entry_i, sent_idx_i);
    done_d = '0;
    done_d.thread = ex_payload_i.thread;
    done_d.rob_idx = ex_payload_i.rob_idx;
    done_d.br_mask = ex_payload_i.br_mask;
    done_d.lq_idx = ex_payload_i.lq_idx;
    done_d.rd_used = ex_payload_i.rd_used;
    done_d.prd = ex_payload_i.prd;
    done_d.addr = ex_addr_i;
    done_d.size = ex_payload_i.mem_size;
    done_d.is_unsigned = ex_payload_i.mem_unsigned;
    done_d.strb = ex_strb_i;
    done_d.from_exec = 1'b1;
    if (lq_exec_valid_i && ex_misaligned_i) begin
      done_d.valid = 1'b1;
      done_d.done = 1'b1;
      done_d.exc_valid = 1'b1;
      done_d.exc_cause = ex_is_load_i || ex_is_lr_i ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      done_d.value = ex_addr_i;
    end else if (lq_exec_valid_i && ex_sc_fail_i) begin
      done_d.valid = 1'b1;
      done_d.done  = 1'b1;
      done_d.value = XLEN'(1);
    end

    token_l0 = '0;
    if (done_q.valid) begin
      token_l0 = done_q;
    end else if (sent_i) begin
      token_l0.valid = 1'b1;
      token_l0.from_exec = spec_sent_i;
      token_l0.thread = sent_entry.thread;
      token_l0.rob_idx = sent_entry.rob_idx;
      token_l0.br_mask = sent_entry.br_mask;
      token_l0.lq_idx = sent_idx_i;
      token_l0.rd_used = sent_entry.rd_used;
      token_l0.prd = sent_entry.prd;
      token_l0.addr = sent_entry.addr;
      token_l0.size = sent_entry.size;
      token_l0.is_unsigned = sent_entry.is_unsigned;
      token_l0.strb = sent_entry.strb;
      token_l0.id = id_free_i;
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
  assign search_token_o = token_l1_q;

  // Search the store queue and look up the load-wait predictor
  bsm_lsu_fwd u_fwd (
      .clk_i,
      .rst_ni,
      .search_i      (token_l1.valid && token_l1.search),
      .thread_i      (token_l1.thread),
      .addr_i        (token_l1.addr),
      .strb_i        (token_l1.strb),
      .older_i       (lq_pick(lq_entry_i, token_l1.lq_idx).older),
      .sq_entry_i,
      .sq_head_i,
      .forward_o     (fwd_forward),
      .partial_o     (fwd_partial),
      .forward_data_o(fwd_data),
      .partial_mask_o(fwd_partial_mask),
      .unknown_o     (fwd_unknown)
  );

  bsm_lsu_lwp u_lwp (
      .clk_i,
      .rst_ni,
      .train_i     (lwp_train_i),
      .train_idx_i (lwp_train_idx_i),
      .lookup_idx_i(lq_pick(lq_entry_i, token_l1.lq_idx).pc_idx),
      .wait_o      (lwp_wait)
  );

  // Choose the speculative wakeup of a load that the port takes in the cycle
  // after its address stage, so that the bus leaves a flop in the cycle
  // after. A result that enters writeback in the same cycle takes the bus first.
  always_comb begin
    token_l0_alive = token_alive(token_l0, flush_i, br_clear_i);
    spec_candidate = spec_sent_i && !done_q.valid && token_l0.rd_used &&
        !is_killed(flush_i, token_l0.thread, token_l0.br_mask);
    spec_wakeup = spec_candidate && !nonspec_wakeup_i;
    token_l0_alive.spec = spec_wakeup;
  end

  // Decide forwarding and holds
  assign l2_hold = token_l2.valid && token_l2.search &&
      (fwd_partial || (lwp_wait_q && fwd_unknown != '0));

  always_comb begin
    id_drop_o = '0;
    if (l2_hold) id_drop_o[token_l2.id] = 1'b1;
    if (token_l3_q.valid && token_l3_q.search && !l3_hold_q && l3_forward_q && !l3_rsp_hit) begin
      id_drop_o[token_l3_q.id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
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
      done_q <= token_alive(done_d, flush_i, br_clear_i);
      token_l1_q <= token_l0_alive;
      token_l2_q <= token_l1;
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
    slot_o = '0;
    slot_o.thread = token_l3_q.thread;
    slot_o.rob_idx = token_l3_q.rob_idx;
    slot_o.br_mask = token_l3_q.br_mask;
    slot_o.rd_used = token_l3_q.rd_used;
    slot_o.prd = token_l3_q.prd;
    l3_writes = 1'b0;
    lq_update_valid_o = 1'b0;
    lq_update_idx_o = token_l3_q.lq_idx;
    lq_update_state_o = LQ_DONE;
    lq_update_executed_o = 1'b1;
    lq_update_wait_free_o = '0;
    lq_update_wait_addr_o = '0;
    load_confirm_d = '0;
    load_confirm_d.preg = token_l3_q.prd;

    if (token_l3_q.valid && token_l3_q.search) begin
      lq_update_valid_o = 1'b1;
      if (l3_hold_q) begin
        lq_update_state_o = LQ_HOLD;
        lq_update_executed_o = 1'b0;
        lq_update_wait_free_o = l3_wait_free_q;
        lq_update_wait_addr_o = l3_wait_addr_q;
      end else if (l3_forward_q) begin
        l3_writes = 1'b1;
        slot_o.value = extract(
          l3_forward_data_q,
          token_l3_q.addr[LANE_OFS_W-1:0],
          token_l3_q.size,
          token_l3_q.is_unsigned
        );
      end else if (l3_rsp_hit) begin
        l3_writes = 1'b1;
        if (dmem_rsp_error_i) begin
          slot_o.exc_valid = 1'b1;
          slot_o.exc_cause = EXC_LOAD_ACCESS;
          slot_o.value = token_l3_q.addr;
        end else begin
          slot_o.value = extract(
            dmem_rsp_rdata_i,
            token_l3_q.addr[LANE_OFS_W-1:0],
            token_l3_q.size,
            token_l3_q.is_unsigned
          );
        end
      end else begin
        lq_update_state_o = LQ_MISS;
      end
    end else if (token_l3_q.valid && token_l3_q.done) begin
      // Exceptions and local results complete without a response
      lq_update_valid_o = 1'b1;
      l3_writes = 1'b1;
      slot_o.exc_valid = token_l3_q.exc_valid;
      slot_o.exc_cause = token_l3_q.exc_cause;
      slot_o.value = token_l3_q.value;
    end

    slot_o.valid = l3_writes;
    if (token_l3_q.spec) begin
      load_confirm_d.valid = token_l3.valid;
      load_confirm_d.hit   = l3_writes && !slot_o.exc_valid;
    end
  end

  assign slot_spec_o = token_l3_q.spec;
  assign rsp_consumed_o = l3_rsp_hit && token_l3_q.search;

  // Register the wakeup bus and the confirm. Neither is gated by the
  // broadcast of the cycle in which it leaves, because every consumer it
  // reaches is younger than the load and is killed by the same broadcast.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wakeup_q <= '0;
      load_confirm_q <= '0;
    end else begin
      wakeup_q <= '0;
      if (nonspec_wakeup_i) begin
        wakeup_q.valid <= 1'b1;
        wakeup_q.preg  <= nonspec_preg_i;
      end else if (spec_wakeup) begin
        wakeup_q.valid <= 1'b1;
        wakeup_q.preg <= token_l0.prd;
        wakeup_q.speculative <= 1'b1;
      end
      load_confirm_q <= load_confirm_d;
    end
  end

  assign wakeup_o = wakeup_q;
  assign load_confirm_o = load_confirm_q;

endmodule
