// Address stage and store completion

module bsm_lsu_agen
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     redundant_i,
    input  exec_t                                    exec_i,
    input  flush_t       [NUM_THREADS-1:0]           flush_i,
    input  br_clear_t    [            1:0]           br_clear_i,
    input  logic         [       XLEN-1:0]           dev_base_i,
    input  logic         [       XLEN-1:0]           dev_mask_i,
    input  reservation_t [NUM_THREADS-1:0]           resv_i,
    input  logic         [NUM_THREADS-1:0]           sq_drained_i,
    input  logic         [NUM_THREADS-1:0][XLEN-1:0] arch_pc_i,
    input  logic                                     exec_taken_i,
    output logic                                     valid_o,
    output logic         [       XLEN-1:0]           addr_o,
    output logic                                     is_load_o,
    output logic                                     is_amo_o,
    output logic                                     is_lr_o,
    output logic                                     is_sc_o,
    output logic                                     misaligned_o,
    output logic                                     device_o,
    output logic         [DMEM_STRB_W-1:0]           strb_o,
    output logic         [       XLEN-1:0]           wdata_o,
    output logic                                     sc_fail_o,
    output logic                                     wants_port_o,
    output logic                                     lq_exec_valid_o,
    output lq_entry_t                                lq_exec_entry_o,
    output logic                                     sq_exec_valid_o,
    output store_stage_t                             store_s1_o,
    output complete_t                                complete_o
);

  // verilator lint_off UNUSEDSIGNAL
  iq_payload_t payload;
  store_stage_t store_s1_q, store_s1, store_s2_q, store_s2;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANE_OFS_W-1:0] offset;
  logic is_store;
  logic sc_ok;

  // Generate the address and classify the access
  assign payload = exec_i.payload;
  assign valid_o = exec_i.valid && !is_killed(flush_i, payload.thread, payload.br_mask);
  assign addr_o = exec_i.src1 + {{(XLEN - 32) {payload.imm[31]}}, payload.imm};
  assign offset = addr_o[LANE_OFS_W-1:0];
  assign is_load_o = payload.fu == FU_LOAD;
  assign is_store = payload.fu == FU_STORE;
  assign is_amo_o = payload.fu == FU_AMO;
  assign is_lr_o = is_amo_o && payload.op == AMO_LR;
  assign is_sc_o = is_amo_o && payload.op == AMO_SC;
  assign misaligned_o = misaligned(offset, payload.mem_size);
  assign device_o = (addr_o & dev_mask_i) == (dev_base_i & dev_mask_i);
  assign strb_o = strb_of(offset, payload.mem_size);
  assign wdata_o = exec_i.src2 << {offset, 3'b000};
  assign sc_ok = resv_i[payload.thread].valid &&
      resv_i[payload.thread].dword == addr_o[XLEN-1:LANE_OFS_W];
  // Both copies of redundant mode keep their SC for the pair, which asks the memory
  assign sc_fail_o = is_sc_o && !sc_ok && !redundant_i;
  // Send an atomic from the address stage only when its thread is drained and
  // its PC is the architectural one. Otherwise it waits at the head, where a
  // kill that is still on the way can remove it.
  assign wants_port_o = !misaligned_o &&
      ((valid_o && is_load_o && !device_o) ||
       (valid_o && is_amo_o && !sc_fail_o && !redundant_i && sq_drained_i[payload.thread] &&
        payload.pc == arch_pc_i[payload.thread]));

  // Write the address stage result into the load queue
  always_comb begin
    lq_exec_valid_o = exec_i.valid && (is_load_o || is_amo_o);
    lq_exec_entry_o = '0;
    lq_exec_entry_o.amo_op = payload.op;
    lq_exec_entry_o.addr = addr_o;
    lq_exec_entry_o.size = payload.mem_size;
    lq_exec_entry_o.is_unsigned = payload.mem_unsigned;
    lq_exec_entry_o.strb = strb_o;
    lq_exec_entry_o.wdata = wdata_o;
    lq_exec_entry_o.device = device_o;
    lq_exec_entry_o.rd_used = payload.rd_used;
    lq_exec_entry_o.prd = payload.prd;
    lq_exec_entry_o.pc_idx = payload.pc[2+:LOAD_WAIT_IDX_W];
    lq_exec_entry_o.pc = payload.pc;
    if (misaligned_o || sc_fail_o) begin
      lq_exec_entry_o.state = LQ_PIPE;
    end else if (is_load_o && device_o) begin
      lq_exec_entry_o.state = LQ_HEAD;
    end else if (is_load_o) begin
      // The port register holds the load for one cycle, and the queue sends
      // it again when it is not taken then
      lq_exec_entry_o.state = LQ_RESEND;
    end else if (exec_taken_i) begin
      lq_exec_entry_o.state = LQ_MISS;
      lq_exec_entry_o.performed = !is_lr_o;
    end else begin
      lq_exec_entry_o.state = LQ_HEAD;
    end
    sq_exec_valid_o = exec_i.valid && is_store;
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
      store_s1_q.valid <= valid_o && is_store;
      store_s1_q.thread <= payload.thread;
      store_s1_q.rob_idx <= payload.rob_idx;
      store_s1_q.br_mask <= mask_cleared(br_clear_i, payload.thread, payload.br_mask);
      store_s1_q.sq_idx <= payload.sq_idx;
      store_s1_q.addr <= addr_o;
      store_s1_q.strb <= strb_o;
      store_s1_q.exc_valid <= misaligned_o;
      store_s1_q.device <= device_o && !misaligned_o;
      store_s2_q <= store_s1;
      store_s2_q.valid <= store_s1.valid && !store_s1.device;
    end
  end

  assign store_s1_o = store_s1_q;

  always_comb begin
    complete_o = '0;
    complete_o.valid = store_s2.valid;
    complete_o.thread = store_s2.thread;
    complete_o.rob_idx = store_s2.rob_idx;
    complete_o.exc_valid = store_s2.exc_valid;
    complete_o.exc_cause = EXC_STORE_MISALIGNED;
    complete_o.value = store_s2.exc_valid ? store_s2.addr : '0;
  end

endmodule
