// Retirement decision of one thread

module bsm_rob_retire
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input  logic                                             thread_i,
    input  logic                                             pair_i,
    input  logic                                             selected_i,
    input  rob_read_t     [GROUP_WIDTH-1:0]                  slot_i,
    input  logic          [GROUP_WIDTH-1:0]                  slot_refetch_i,
    input  logic          [GROUP_WIDTH-1:0]                  slot_parity_error_i,
    input  logic          [       XLEN-1:0]                  arch_pc_i,
    input  logic                                             arch_pc_known_i,
    input  priv_e                                            priv_i,
    input  logic                                             wfi_legal_i,
    input  logic                                             irq_take_i,
    input  logic                                             irq_hold_i,
    input  logic                                             irq_owe_i,
    input  logic                                             access_owe_i,
    input  logic                                             owed_i,
    input  logic                                             kept_i,
    input  logic                                             owed_irq_i,
    input  logic          [    CAUSE_W-1:0]                  irq_cause_i,
    input  logic                                             wfi_wake_i,
    input  logic                                             sq_drained_i,
    input  logic          [       XLEN-1:0]                  trap_vector_i,
    input  logic          [       XLEN-1:0]                  mepc_i,
    // Only the oldest view's store fields feed the trace
    // verilator lint_off UNUSEDSIGNAL
    input  store_view_t                                      store_view_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                             load_hold_i,
    input  logic          [GROUP_WIDTH-1:0]                  pair_ok_i,
    input  logic          [GROUP_WIDTH-1:0]                  pair_diverge_i,
    input  logic          [GROUP_WIDTH-1:0][PAIR_DIFF_W-1:0] pair_diff_i,
    input  logic                                             partner_event_i,
    input  logic          [GROUP_WIDTH-1:0]                  store_ready_i,
    input  logic          [GROUP_WIDTH-1:0]                  store_equal_i,
    output retire_t       [GROUP_WIDTH-1:0]                  retire_o,
    output commit_trace_t [GROUP_WIDTH-1:0]                  commit_trace_o,
    output logic          [GROUP_CNT_W-1:0]                  retire_count_o,
    output trap_req_t                                        trap_req_o,
    output trap_trace_t                                      trap_trace_o,
    output logic                                             mret_o,
    output tflush_req_t                                      tflush_req_o,
    output err_t                                             err_o,
    output logic                                             stop_o,
    output logic                                             owe_o,
    output logic                                             arch_pc_we_o,
    output logic          [       XLEN-1:0]                  arch_pc_o
);

  // Syndrome fields of a reorder-buffer error
  localparam int unsigned SYND_INFO_BIT = 12;
  localparam int unsigned SYND_NEXT_PC_BIT = 13;
  localparam int unsigned SYND_RESULT_BIT = 14;
  localparam int unsigned SYND_SLOT_LSB = 10;

  logic      [GROUP_WIDTH-1:0]           parity_error;
  logic      [GROUP_WIDTH-1:0]           pc_error;
  logic      [GROUP_WIDTH-1:0]           refetch;
  logic      [GROUP_WIDTH-1:0]           serial;
  logic      [GROUP_WIDTH-1:0]           plain_ok;
  logic      [GROUP_WIDTH-1:0]           done;
  logic      [GROUP_WIDTH-1:0]           store_check;
  logic      [GROUP_WIDTH-1:0]           pair_slot_ok;
  logic      [GROUP_WIDTH-1:0]           slot_diverge;
  logic                                  diverge;
  logic      [ SYNDROME_W-1:0]           diverge_syndrome;
  logic      [GROUP_WIDTH-1:0][XLEN-1:0] expected_pc;
  logic      [GROUP_WIDTH-1:0]           retire_slot;
  rob_slot_t [GROUP_WIDTH-1:0]           entry;
  logic                                  head_valid;
  logic                                  head_done;
  logic                                  head_wfi;
  logic                                  store_taken;
  logic                                  check_next;
  logic      [GROUP_CNT_W-1:0]           count;

  // Check every slot
  always_comb begin
    for (int j = 0; j < GROUP_WIDTH; j++) begin
      entry[j] = slot_i[j].entry;
      expected_pc[j] = (j == 0) ? arch_pc_i : slot_i[j-1].entry.next_pc;
      parity_error[j] = slot_parity_error_i[j];
      pc_error[j] = (entry[j].info.pc != expected_pc[j]) && ((j != 0) || arch_pc_known_i);
      refetch[j] = entry[j].result.refetch | slot_refetch_i[j];
      serial[j] = entry[j].info.head_only || entry[j].info.fu inside {FU_SYSTEM, FU_CSR, FU_AMO};
      done[j] = entry[j].result.complete && !(load_hold_i && entry[j].info.is_load);
      plain_ok[j] = slot_i[j].valid && done[j] && !entry[j].result.exc_valid &&
          !refetch[j] && !serial[j] && !parity_error[j] && !pc_error[j];

      // Add the registered store outcomes to the registered pair flags
      store_check[j] = entry[j].info.is_store && !entry[j].result.exc_valid;
      pair_slot_ok[j] = !pair_i ||
          (pair_ok_i[j] && (!store_check[j] || (store_ready_i[j] && store_equal_i[j])));
      slot_diverge[j] = pair_i && (pair_diverge_i[j] ||
          (pair_ok_i[j] && store_check[j] && store_ready_i[j] && !store_equal_i[j]));
    end
  end

  assign head_valid = selected_i && slot_i[0].valid;

  // Count a pair's head as done only when both copies are complete and agree, so that both
  // copies make the same interrupt decision
  assign head_done = done[0] && pair_slot_ok[0];
  assign head_wfi = pair_slot_ok[0] && entry[0].info.fu == FU_SYSTEM &&
      entry[0].info.op == OP_W'(SYS_WFI) &&
      entry[0].result.complete && !entry[0].result.exc_valid && wfi_legal_i;

  // Build an error syndrome
  function automatic logic [SYNDROME_W-1:0] error_syndrome(
      logic [ROB_IDX_W-1:0] idx, logic [PARITY_GROUPS-1:0] fail, logic [1:0] index);
    logic [SYNDROME_W-1:0] value;
    value = SYNDROME_W'(idx);
    value[SYND_SLOT_LSB+:2] = index;
    value[SYND_INFO_BIT] = fail[PARITY_INFO];
    value[SYND_NEXT_PC_BIT] = fail[PARITY_NEXT_PC];
    value[SYND_RESULT_BIT] = fail[PARITY_RESULT];
    return value;
  endfunction

  // Build a divergence syndrome
  function automatic logic [SYNDROME_W-1:0] divergence_syndrome(
      logic [ROB_IDX_W-1:0] idx, logic [PAIR_DIFF_W-1:0] diff, logic store_differs,
      logic [1:0] index);
    logic [SYNDROME_W-1:0] value;
    value = SYNDROME_W'(idx);
    value[SYND_DIV_STORE_BIT] = store_differs;
    value[SYND_DIV_SLOT_LSB+:2] = index;
    value[SYND_DIV_GROUP_LSB+:PAIR_DIFF_W] = diff;
    return value;
  endfunction

  // Decide the head action and the group
  always_comb begin
    retire_slot = '0;
    trap_req_o = '0;
    mret_o = 1'b0;
    tflush_req_o = '0;
    err_o = '0;
    arch_pc_we_o = 1'b0;
    arch_pc_o = arch_pc_i;
    check_next = 1'b0;
    store_taken = 1'b0;
    diverge = 1'b0;
    diverge_syndrome = '0;
    owe_o = 1'b0;

    if (selected_i && owed_i) begin
      // Take the interrupt that the last retirement left to this cycle, or else its refetch
      if (owed_irq_i) begin
        trap_req_o.valid = !irq_hold_i;
        trap_req_o.is_interrupt = 1'b1;
        trap_req_o.cause = irq_cause_i;
        trap_req_o.epc = arch_pc_i;
        arch_pc_we_o = !irq_hold_i;
        arch_pc_o = trap_vector_i;
      end else begin
        tflush_req_o.valid  = 1'b1;
        tflush_req_o.reason = TFLUSH_REFETCH;
        tflush_req_o.target = arch_pc_i;
      end
    end else if (head_valid) begin
      if (parity_error[0] || pc_error[0]) begin
        err_o.valid = 1'b1;
        err_o.kind = parity_error[0] ? ERR_ROB_PARITY : ERR_RETIRE_PC;
        err_o.thread = thread_i;
        err_o.syndrome = error_syndrome(slot_i[0].idx, slot_i[0].parity_fail, 2'd0);
      end else if (pair_i && refetch[0]) begin
        // Refetch a marked copy on its own, which keeps the pairs aligned
        tflush_req_o.valid = 1'b1;
        tflush_req_o.reason = TFLUSH_REFETCH;
        tflush_req_o.target = entry[0].info.pc;
        arch_pc_we_o = 1'b1;
        arch_pc_o = entry[0].info.pc;
      end else if (pair_i && partner_event_i) begin
        retire_slot = '0;
      end else if (slot_diverge[0]) begin
        diverge = 1'b1;
        diverge_syndrome =
            divergence_syndrome(slot_i[0].idx, pair_diff_i[0], !pair_diverge_i[0], 2'd0);
      end else if (head_wfi && irq_take_i) begin
        // Retire the WFI and take the interrupt at the instruction after it
        retire_slot[0] = 1'b1;
        trap_req_o.valid = 1'b1;
        trap_req_o.is_interrupt = 1'b1;
        trap_req_o.cause = irq_cause_i;
        trap_req_o.epc = entry[0].next_pc;
        arch_pc_we_o = 1'b1;
        arch_pc_o = trap_vector_i;
      end else if (irq_take_i && (!head_done || entry[0].result.exc_valid || refetch[0])) begin
        // Apply the late hold only to an interrupt that retires nothing. A head that retires is
        // complete, so it is not the access performed now, and no broadcast moves the PC of a
        // thread that retires.
        trap_req_o.valid = !irq_hold_i;
        trap_req_o.is_interrupt = 1'b1;
        trap_req_o.cause = irq_cause_i;
        trap_req_o.epc = arch_pc_known_i ? arch_pc_i : entry[0].info.pc;
        arch_pc_we_o = !irq_hold_i;
        arch_pc_o = trap_vector_i;
      end else if (irq_take_i && !(entry[0].info.fu inside {FU_SYSTEM, FU_CSR})) begin
        // Retire a completed head before the interrupt, because it may have performed an
        // access that must not repeat
        retire_slot[0] = 1'b1;
        trap_req_o.valid = 1'b1;
        trap_req_o.is_interrupt = 1'b1;
        trap_req_o.cause = irq_cause_i;
        trap_req_o.epc = entry[0].next_pc;
        arch_pc_we_o = 1'b1;
        arch_pc_o = trap_vector_i;
      end else if (!done[0] || !pair_slot_ok[0]) begin
        retire_slot = '0;
      end else if (entry[0].result.exc_valid) begin
        trap_req_o.valid = 1'b1;
        trap_req_o.cause = entry[0].result.exc_cause;
        trap_req_o.epc = entry[0].info.pc;
        // Give an illegal instruction its own word as mtval, which execution units do not carry
        trap_req_o.tval = (entry[0].result.exc_cause == EXC_ILLEGAL) ?
            XLEN'(entry[0].info.instr) : entry[0].result.value;
        arch_pc_we_o = 1'b1;
        arch_pc_o = trap_vector_i;
      end else if (refetch[0]) begin
        tflush_req_o.valid = 1'b1;
        tflush_req_o.reason = TFLUSH_REFETCH;
        tflush_req_o.target = entry[0].info.pc;
        arch_pc_we_o = 1'b1;
        arch_pc_o = entry[0].info.pc;
      end else if (entry[0].info.fu == FU_SYSTEM) begin
        case (entry[0].info.op)
          OP_W'(SYS_ECALL): begin
            trap_req_o.valid = 1'b1;
            trap_req_o.cause = (priv_i == PRIV_M) ? EXC_ECALL_M : EXC_ECALL_U;
            trap_req_o.epc = entry[0].info.pc;
            arch_pc_we_o = 1'b1;
            arch_pc_o = trap_vector_i;
          end
          OP_W'(SYS_EBREAK): begin
            trap_req_o.valid = 1'b1;
            trap_req_o.cause = EXC_BREAKPOINT;
            trap_req_o.epc = entry[0].info.pc;
            trap_req_o.tval = entry[0].info.pc;
            arch_pc_we_o = 1'b1;
            arch_pc_o = trap_vector_i;
          end
          OP_W'(SYS_MRET): begin
            if (priv_i == PRIV_M) begin
              retire_slot[0] = 1'b1;
              mret_o = 1'b1;
              arch_pc_we_o = 1'b1;
              arch_pc_o = mepc_i;
              // Leave the flush to the next cycle, which sees the enable that mret restores
              owe_o = irq_owe_i;
              tflush_req_o.valid = !irq_owe_i;
              tflush_req_o.reason = TFLUSH_MRET;
              tflush_req_o.target = mepc_i;
            end
          end
          OP_W'(SYS_WFI): begin
            if (wfi_legal_i) begin
              if (wfi_wake_i) begin
                retire_slot[0] = 1'b1;
                arch_pc_we_o = 1'b1;
                arch_pc_o = entry[0].next_pc;
              end
            end
          end
          OP_W'(SYS_FENCE), OP_W'(SYS_FENCE_I): begin
            if (sq_drained_i) begin
              retire_slot[0] = 1'b1;
              arch_pc_we_o = 1'b1;
              arch_pc_o = entry[0].next_pc;
              if (irq_take_i) begin
                // Take the interrupt in place of the refetch
                trap_req_o.valid = 1'b1;
                trap_req_o.is_interrupt = 1'b1;
                trap_req_o.cause = irq_cause_i;
                trap_req_o.epc = entry[0].next_pc;
                arch_pc_o = trap_vector_i;
              end else begin
                tflush_req_o.valid  = 1'b1;
                tflush_req_o.reason = TFLUSH_REFETCH;
                tflush_req_o.target = entry[0].next_pc;
              end
            end
          end
          default: ;
        endcase

        // Trap MRET in U mode, WFI that mstatus.TW forbids and unknown system operations as illegal
        if (!(entry[0].info.op inside {OP_W'(SYS_ECALL), OP_W'(SYS_EBREAK), OP_W'(SYS_FENCE),
                                   OP_W'(SYS_FENCE_I)}) &&
            !(entry[0].info.op == OP_W'(SYS_MRET) && priv_i == PRIV_M) &&
            !(entry[0].info.op == OP_W'(SYS_WFI) && wfi_legal_i)) begin
          trap_req_o.valid = 1'b1;
          trap_req_o.cause = EXC_ILLEGAL;
          trap_req_o.epc = entry[0].info.pc;
          trap_req_o.tval = XLEN'(entry[0].info.instr);
          arch_pc_we_o = 1'b1;
          arch_pc_o = trap_vector_i;
        end
      end else if (entry[0].info.fu inside {FU_CSR, FU_AMO}) begin
        // Leave the refetch of a CSR access or atomic to the next cycle while an interrupt is
        // pending, so that the interrupt sees the CSR write and no longer the outstanding access.
        // A kept access retires without it, because the recovery already fetched its next PC.
        retire_slot[0] = 1'b1;
        owe_o = irq_owe_i && !kept_i;
        tflush_req_o.valid = !irq_owe_i && !kept_i;
        tflush_req_o.reason = TFLUSH_REFETCH;
        tflush_req_o.target = entry[0].next_pc;
        arch_pc_we_o = 1'b1;
        arch_pc_o = entry[0].next_pc;
      end else begin
        // Retire a performed access alone and leave a pending interrupt to the next cycle. The
        // owed head then hides the next access from the load/store unit, which would otherwise
        // perform it before a new group reaches this stage, and hold the interrupt again.
        retire_slot[0] = 1'b1;
        owe_o = access_owe_i;
        arch_pc_we_o = 1'b1;
        arch_pc_o = entry[0].next_pc;
        check_next = !entry[0].info.head_only && !access_owe_i;
      end

      // Extend a plain group while the slots allow, one store at most
      store_taken = retire_slot[0] && entry[0].info.is_store;
      for (int j = 1; j < GROUP_WIDTH; j++) begin
        if (check_next) begin
          if (plain_ok[j] && pair_slot_ok[j] && !(store_taken && entry[j].info.is_store)) begin
            retire_slot[j] = 1'b1;
            store_taken = store_taken | entry[j].info.is_store;
            arch_pc_o = entry[j].next_pc;
          end else begin
            check_next = 1'b0;
            if (slot_i[j].valid && (parity_error[j] || pc_error[j])) begin
              err_o.valid = 1'b1;
              err_o.kind = parity_error[j] ? ERR_ROB_PARITY : ERR_RETIRE_PC;
              err_o.thread = thread_i;
              err_o.syndrome = error_syndrome(slot_i[j].idx, slot_i[j].parity_fail, 2'(j));
            end else if (slot_diverge[j]) begin
              diverge = 1'b1;
              diverge_syndrome =
                  divergence_syndrome(slot_i[j].idx, pair_diff_i[j], !pair_diverge_i[j], 2'(j));
            end
          end
        end
      end
    end

    // Report a divergent pair from the first copy. The agreeing pairs ahead of it retire, so
    // that the replay restarts at the divergent instruction itself and a fault that repeats
    // there meets the replay limit without a retirement in between.
    if (diverge) begin
      if (!thread_i) begin
        err_o.valid = 1'b1;
        err_o.kind = ERR_DIVERGENCE;
        err_o.thread = 1'b0;
        err_o.syndrome = diverge_syndrome;
      end
    end

    if (tflush_req_o.valid || trap_req_o.valid) begin
      tflush_req_o.valid = 1'b1;
      if (trap_req_o.valid) begin
        tflush_req_o.reason = TFLUSH_TRAP;
        tflush_req_o.target = trap_vector_i;
      end
    end
  end

  assign stop_o = tflush_req_o.valid || err_o.valid || diverge;

  // Count the retiring slots
  always_comb begin
    count = '0;
    for (int j = 0; j < GROUP_WIDTH; j++) count = count + GROUP_CNT_W'(retire_slot[j]);
  end
  assign retire_count_o = count;

  // Drive retirement and the traces
  always_comb begin
    for (int j = 0; j < GROUP_WIDTH; j++) begin
      retire_o[j].valid = retire_slot[j];
      retire_o[j].rob_idx = slot_i[j].idx;
      retire_o[j].pc = entry[j].info.pc;
      retire_o[j].instr = entry[j].info.instr;
      retire_o[j].next_pc = entry[j].next_pc;
      retire_o[j].rd_used = entry[j].info.rd_used;
      retire_o[j].rd = entry[j].info.rd;
      retire_o[j].prd = entry[j].info.prd;
      retire_o[j].old_prd = entry[j].info.old_prd;
      retire_o[j].value = entry[j].result.value;
      retire_o[j].is_load = entry[j].info.is_load;
      retire_o[j].is_store = entry[j].info.is_store;
      retire_o[j].lq_idx = entry[j].info.lq_idx;
      retire_o[j].sq_idx = entry[j].info.sq_idx;
      retire_o[j].ftq_idx = entry[j].info.ftq_idx;
      retire_o[j].fu = entry[j].info.fu;
      retire_o[j].op = entry[j].info.op;

      commit_trace_o[j].valid = retire_slot[j];
      commit_trace_o[j].thread = thread_i;
      commit_trace_o[j].pc = entry[j].info.pc;
      commit_trace_o[j].instr = entry[j].info.instr;
      commit_trace_o[j].rd_we = entry[j].info.rd_used && entry[j].info.rd != '0;
      commit_trace_o[j].rd = entry[j].info.rd;
      commit_trace_o[j].rd_value = entry[j].result.value;
      commit_trace_o[j].store = entry[j].info.is_store;
      commit_trace_o[j].store_addr = entry[j].info.is_store ? store_view_i.addr : '0;
      commit_trace_o[j].store_size = entry[j].info.is_store ? store_view_i.size : SIZE_B;
      commit_trace_o[j].store_data = entry[j].info.is_store ? store_view_i.data : '0;
    end

    trap_trace_o.valid = trap_req_o.valid;
    trap_trace_o.thread = thread_i;
    trap_trace_o.is_interrupt = trap_req_o.is_interrupt;
    trap_trace_o.cause = trap_req_o.cause;
    trap_trace_o.epc = trap_req_o.epc;
    trap_trace_o.tval = trap_req_o.tval;
  end

endmodule
