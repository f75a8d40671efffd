// Response routing and writeback

module bsm_lsu_wb
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  flush_t        [NUM_THREADS-1:0] flush_i,
    input  br_clear_t     [            1:0] br_clear_i,
    input  logic                            dmem_rsp_valid_i,
    input  logic          [       XLEN-1:0] dmem_rsp_rdata_i,
    input  logic                            dmem_rsp_error_i,
    input  logic                            rsp_consumed_i,
    // verilator lint_off UNUSEDSIGNAL
    input  id_entry_t                       id_rsp_entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  lq_entry_t     [ LQ_ENTRIES-1:0] lq_entry_i,
    input  sq_entry_t     [ SQ_ENTRIES-1:0] sq_entry_i,
    input  wb_slot_t                        l3_slot_i,
    input  logic                            l3_spec_i,
    input  logic                            perform_valid_i,
    input  logic                            perform_thread_i,
    input  pending_preg_t                   perform_preg_i,
    input  logic                            perform_pair_i,
    input  pending_preg_t                   perform_twin_preg_i,
    input  logic          [NUM_THREADS-1:0] retire_any_i,
    input  logic                            halted_i,
    output logic                            wakeup_valid_o,
    output logic          [     PREG_W-1:0] wakeup_preg_o,
    output wb_t                             wb_o,
    output complete_t                       complete_o,
    output logic                            lq_rsp_valid_o,
    output logic          [   LQ_IDX_W-1:0] lq_rsp_idx_o,
    output lq_state_e                       lq_rsp_state_o,
    output logic          [       XLEN-1:0] lq_rsp_data_o,
    output logic                            lq_rsp_error_o,
    output logic                            lq_twin_rsp_valid_o,
    output logic          [   LQ_IDX_W-1:0] lq_twin_rsp_idx_o,
    output logic                            busy_o,
    output logic          [NUM_THREADS-1:0] performed_pending_o,
    output logic          [NUM_THREADS-1:0] performed_next_o,
    output logic          [NUM_THREADS-1:0] performing_o,
    output pending_preg_t [NUM_THREADS-1:0] pending_preg_o,
    output err_t                            err_o,
    output logic          [       XLEN-1:0] store_err_addr_o
);

  logic late_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  id_entry_t late_entry_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [XLEN-1:0] late_rdata_q;
  logic late_error_q;
  wb_slot_t rsp_slot;
  wb_slot_t drain_slot;
  wb_slot_t twin_slot;
  logic drain_valid;
  logic [LQ_IDX_W-1:0] drain_idx;
  wb_slot_t wb_slot_d, wb_slot_q;
  wb_slot_t [NUM_THREADS-1:0] head_buffer_q;
  logic wb_from_l3;
  logic wb_killed;
  logic [NUM_THREADS-1:0] performed_q;
  logic [NUM_THREADS-1:0] responded_q;
  pending_preg_t [NUM_THREADS-1:0] pending_preg_q;
  err_t err_q;
  logic [XLEN-1:0] store_err_addr_q;

  // Stage a response that the load pipeline does not take, so that the id
  // table and load-queue reads behind it get a cycle of their own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
      late_entry_q <= '0;
      late_rdata_q <= '0;
      late_error_q <= 1'b0;
    end else begin
      late_valid_q <= dmem_rsp_valid_i && !rsp_consumed_i && !id_rsp_entry_i.drop &&
          id_rsp_entry_i.kind != REQ_STORE && (id_rsp_entry_i.performed ||
          !is_killed(
          flush_i, id_rsp_entry_i.thread, id_rsp_entry_i.br_mask
      ));
      late_entry_q <= id_rsp_entry_i;
      late_entry_q.br_mask <= mask_cleared(
          br_clear_i, id_rsp_entry_i.thread, id_rsp_entry_i.br_mask
      );
      late_rdata_q <= dmem_rsp_rdata_i;
      late_error_q <= dmem_rsp_error_i;
    end
  end

  // Build the result of a staged response
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t entry;
    // verilator lint_on UNUSEDSIGNAL
    entry = lq_pick(lq_entry_i, late_entry_q.lq_idx);
    rsp_slot = '0;
    rsp_slot.valid = late_valid_q;
    rsp_slot.keep = late_entry_q.performed;
    rsp_slot.thread = late_entry_q.thread;
    rsp_slot.br_mask = late_entry_q.br_mask;
    if (late_entry_q.from_sq) begin
      rsp_slot.rob_idx = sq_entry_i[late_entry_q.sq_idx].rob_idx;
      rsp_slot.exc_valid = late_error_q;
      rsp_slot.exc_cause = EXC_STORE_ACCESS;
      rsp_slot.value = late_error_q ? late_entry_q.addr : '0;
    end else begin
      rsp_slot.rob_idx = entry.rob_idx;
      rsp_slot.rd_used = entry.rd_used;
      rsp_slot.prd = entry.prd;
      if (late_error_q) begin
        rsp_slot.exc_valid = 1'b1;
        rsp_slot.exc_cause = entry.is_amo && entry.amo_op != AMO_LR ? EXC_STORE_ACCESS :
            EXC_LOAD_ACCESS;
        rsp_slot.value = late_entry_q.addr;
      end else if (entry.is_amo && entry.amo_op == AMO_SC) begin
        rsp_slot.value = XLEN'(late_rdata_q != '0);
      end else begin
        rsp_slot.value =
            extract(late_rdata_q, entry.addr[LANE_OFS_W-1:0], entry.size, entry.is_unsigned);
      end
    end
  end

  // Give the same result to the copy in thread 1 of a pair operation
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t twin;
    // verilator lint_on UNUSEDSIGNAL
    twin = lq_pick(lq_entry_i, late_entry_q.pair_lq_idx);
    twin_slot = rsp_slot;
    twin_slot.valid = late_valid_q && late_entry_q.pair;
    twin_slot.thread = 1'b1;
    if (late_entry_q.from_sq) begin
      twin_slot.rob_idx = sq_entry_i[late_entry_q.pair_sq_idx].rob_idx;
      twin_slot.br_mask = sq_entry_i[late_entry_q.pair_sq_idx].br_mask;
    end else begin
      twin_slot.rob_idx = twin.rob_idx;
      twin_slot.br_mask = twin.br_mask;
      twin_slot.rd_used = twin.rd_used;
      twin_slot.prd = twin.prd;
    end
  end

  // Pick a stored result for writeback, the lowest entry first. The entries
  // below each one come from a prefix tree, not a priority chain.
  always_comb begin
    logic [LQ_ENTRIES-1:0] waiting;
    logic [LQ_ENTRIES-1:0] below;
    logic [LQ_ENTRIES-1:0] first;
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t entry;
    // verilator lint_on UNUSEDSIGNAL
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      waiting[e] = lq_entry_i[e].valid && lq_entry_i[e].state == LQ_DATA;
    end
    below = {waiting[LQ_ENTRIES-2:0], 1'b0};
    for (int span = 1; span < LQ_ENTRIES; span = 2 * span) begin
      for (int e = LQ_ENTRIES - 1; e >= span; e--) below[e] = below[e] | below[e-span];
    end
    first = waiting & ~below;
    drain_valid = |waiting;
    drain_idx = '0;
    entry = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (first[e]) drain_idx = drain_idx | LQ_IDX_W'(e);
      entry = entry | (lq_entry_i[e] & {$bits(lq_entry_t) {first[e]}});
    end
    drain_slot = '0;
    drain_slot.valid = drain_valid;
    drain_slot.thread = entry.thread;
    drain_slot.rob_idx = entry.rob_idx;
    drain_slot.br_mask = entry.br_mask;
    drain_slot.rd_used = entry.rd_used;
    drain_slot.prd = entry.prd;
    drain_slot.exc_valid = entry.rsp_error;
    drain_slot.exc_cause = EXC_LOAD_ACCESS;
    drain_slot.value = entry.rsp_error ? entry.addr :
        extract(entry.wdata, entry.addr[LANE_OFS_W-1:0], entry.size, entry.is_unsigned);
  end

  // Fill the writeback slot: pipeline result, then head-operation results,
  // then late load data, then stored data
  function automatic wb_slot_t slot_alive(wb_slot_t slot, flush_t [NUM_THREADS-1:0] flush,
                                          br_clear_t [1:0] br_clear);
    wb_slot_t result;
    result = slot;
    if (!slot.keep && is_killed(flush, slot.thread, slot.br_mask)) result.valid = 1'b0;
    result.br_mask = mask_cleared(br_clear, slot.thread, slot.br_mask);
    return result;
  endfunction

  wb_slot_t [NUM_THREADS-1:0] head_buffer_d;
  logic [NUM_THREADS-1:0] performed_d;
  logic [NUM_THREADS-1:0] responded_d;
  pending_preg_t [NUM_THREADS-1:0] pending_preg_d;

  always_comb begin
    wb_slot_t rsp_alive;
    wb_slot_t drain_alive;
    logic rsp_taken;
    logic head_taken;
    rsp_alive   = slot_alive(rsp_slot, flush_i, br_clear_i);
    drain_alive = slot_alive(drain_slot, flush_i, br_clear_i);
    wb_slot_d   = slot_alive(l3_slot_i, flush_i, br_clear_i);
    wb_from_l3  = wb_slot_d.valid;
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_buffer_d[t] = slot_alive(head_buffer_q[t], flush_i, br_clear_i);
    end
    performed_d = performed_q;
    pending_preg_d = pending_preg_q;
    rsp_taken = 1'b0;
    head_taken = 1'b0;
    lq_rsp_valid_o = 1'b0;
    lq_rsp_idx_o = late_entry_q.lq_idx;
    lq_rsp_state_o = LQ_DONE;
    lq_rsp_data_o = late_rdata_q;
    lq_rsp_error_o = late_error_q;

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!wb_slot_d.valid && !head_taken && head_buffer_d[t].valid) begin
        wb_slot_d = head_buffer_d[t];
        head_buffer_d[t].valid = 1'b0;
        head_taken = 1'b1;
      end
    end

    // Hold a head-operation response in its thread buffer while the slot is busy
    if (rsp_alive.valid && late_entry_q.kind == REQ_HEAD) begin
      if (!wb_slot_d.valid) begin
        wb_slot_d = rsp_alive;
      end else begin
        head_buffer_d[late_entry_q.thread] = rsp_alive;
      end
      lq_rsp_valid_o = !late_entry_q.from_sq;
      rsp_taken = 1'b1;
      if (late_entry_q.pair) head_buffer_d[1] = slot_alive(twin_slot, flush_i, br_clear_i);
    end else if (rsp_alive.valid && late_entry_q.kind == REQ_LOAD) begin
      lq_rsp_valid_o = 1'b1;
      if (!wb_slot_d.valid) begin
        wb_slot_d = rsp_alive;
      end else begin
        lq_rsp_state_o = LQ_DATA;
      end
      rsp_taken = 1'b1;
    end

    if (!wb_slot_d.valid && drain_alive.valid && !rsp_taken) begin
      wb_slot_d = drain_alive;
      lq_rsp_valid_o = 1'b1;
      lq_rsp_idx_o = drain_idx;
      lq_rsp_state_o = LQ_DONE;
    end

    // Track a performed access until it retires. Its response is not enough,
    // because the result reaches the reorder buffer later and an interrupt taken
    // at a completed head would perform the access again. A recovery flush
    // keeps the access, and only the thread flush of a trap on its response ends it.
    responded_d = responded_q;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (dmem_rsp_valid_i && id_rsp_entry_i.performed &&
          (id_rsp_entry_i.thread == t[0] || id_rsp_entry_i.pair)) begin
        responded_d[t] = 1'b1;
      end
      if ((performed_q[t] && responded_q[t] && retire_any_i[t]) ||
          (flush_i[t].kill_all &&
           !performed_kept(
              flush_i, t[0], performed_q[t], responded_q[t]
          ))) begin
        performed_d[t] = 1'b0;
        responded_d[t] = 1'b0;
        pending_preg_d[t] = '0;
      end
    end
    if (perform_valid_i) begin
      performed_d[perform_thread_i] = 1'b1;
      pending_preg_d[perform_thread_i] = perform_preg_i;
      if (perform_pair_i) begin
        performed_d[1] = 1'b1;
        pending_preg_d[1] = perform_twin_preg_i;
      end
    end
  end

  // Mark thread 1's copy of a pair answered together with thread 0's, or the
  // trap flush of the pair would keep it as a performed access still waiting.
  // A pair is always performed, so no flush can remove its response.
  assign lq_twin_rsp_valid_o = late_valid_q && late_entry_q.kind == REQ_HEAD &&
      late_entry_q.pair && !late_entry_q.from_sq;
  assign lq_twin_rsp_idx_o = late_entry_q.pair_lq_idx;

  // Broadcast the result that enters writeback
  assign wakeup_valid_o = wb_slot_d.valid && wb_slot_d.rd_used && !wb_slot_d.exc_valid &&
      !(wb_from_l3 && l3_spec_i) && !halted_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_slot_q <= '0;
      head_buffer_q <= '0;
      performed_q <= '0;
      responded_q <= '0;
      pending_preg_q <= '0;
    end else begin
      wb_slot_q <= wb_slot_d;
      head_buffer_q <= head_buffer_d;
      performed_q <= performed_d;
      responded_q <= responded_d;
      pending_preg_q <= pending_preg_d;
    end
  end

  assign wakeup_preg_o = wb_slot_d.prd;
  assign busy_o = drain_valid || head_buffer_q[0].valid || head_buffer_q[1].valid;
  assign performed_pending_o = performed_q;
  assign performed_next_o = performed_d;

  // Flag the access performed in this cycle, without the clears of
  // performed_d, so that the mode switch can read it without a loop through
  // retirement
  assign performing_o[0] = perform_valid_i && (perform_thread_i == 1'b0);
  assign performing_o[1] = perform_valid_i && ((perform_thread_i == 1'b1) || perform_pair_i);
  assign pending_preg_o = pending_preg_q;

  // Write the register and complete. The register write is not gated by the
  // broadcast, which keeps the kill off the bypass into execute: the register
  // of a killed load is free, and only micro-ops of the same broadcast read it.
  assign wb_killed = !wb_slot_q.keep && is_killed(flush_i, wb_slot_q.thread, wb_slot_q.br_mask);

  // Write and complete nothing once the core has stopped. The response of a
  // performed access still updates its queue entry, but the fatal flush has
  // freed its reorder-buffer entry, and a kept slot is not killed by a flush.
  always_comb begin
    wb_o = '0;
    wb_o.valid = wb_slot_q.valid && wb_slot_q.rd_used && !wb_slot_q.exc_valid && !halted_i;
    wb_o.prd = wb_slot_q.prd;
    wb_o.value = wb_slot_q.value;
    complete_o = '0;
    complete_o.valid = wb_slot_q.valid && !wb_killed && !halted_i;
    complete_o.thread = wb_slot_q.thread;
    complete_o.rob_idx = wb_slot_q.rob_idx;
    complete_o.value = wb_slot_q.value;
    complete_o.exc_valid = wb_slot_q.exc_valid;
    complete_o.exc_cause = wb_slot_q.exc_cause;
  end

  // Report store errors after retirement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      store_err_addr_q <= '0;
    end else begin
      err_q <= '0;
      if (dmem_rsp_valid_i && id_rsp_entry_i.kind == REQ_STORE && dmem_rsp_error_i &&
          !halted_i) begin
        err_q.valid <= 1'b1;
        err_q.kind <= ERR_STORE_RESPONSE;
        err_q.thread <= id_rsp_entry_i.thread;
        err_q.syndrome <= id_rsp_entry_i.addr[SYNDROME_W-1:0];
        store_err_addr_q <= id_rsp_entry_i.addr;
      end
    end
  end

  assign err_o = err_q;
  assign store_err_addr_o = store_err_addr_q;

endmodule
