// Integer ALU with branch resolution

module bsm_alu
  import bsm_pkg::*;
#(
    parameter bit CSR_PORT = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  exec_t                         exec_i,
    input  flush_t      [NUM_THREADS-1:0] flush_i,
    input  br_clear_t   [            1:0] br_clear_i,
    output wb_t                           wb_o,
    output complete_t                     complete_o,
    output br_resolve_t                   resolve_o,
    output csr_access_t                   csr_access_o,
    input  csr_result_t                   csr_result_i
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned SHAMT_W = 6;
  localparam int unsigned ZIMM_LSB = 12;
  localparam int unsigned ZIMM_W = 5;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam logic [XLEN-1:0] INSTR_BYTES = 64'd4;

  // Memory and prediction fields of the payload are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  iq_payload_t                 payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        ex_request;
  logic                        ex_valid;
  logic        [     XLEN-1:0] imm_ext;
  logic        [     XLEN-1:0] operand1;
  logic        [     XLEN-1:0] operand2;
  logic        [     XLEN-1:0] sum;
  logic        [     XLEN-1:0] alu_result;
  logic        [     XLEN-1:0] link_pc;
  logic        [     XLEN-1:0] branch_target;
  logic        [     XLEN-1:0] next_pc;
  logic                        taken;
  logic                        misaligned;
  logic                        mispredict;
  logic                        is_branch;
  logic                        is_csr;
  logic        [     XLEN-1:0] result;
  br_mask_t                    mask_ex;

  // Registered writeback stage
  logic                        wb_valid_q;
  logic                        wb_thread_q;
  br_mask_t                    wb_mask_q;
  wb_t                         wb_q;
  complete_t                   complete_q;
  br_resolve_t                 resolve_q;

  // CSR completion stage
  logic                        csr_valid_q;
  logic                        csr_thread_q;
  br_mask_t                    csr_mask_q;
  logic                        csr_rd_used_q;
  logic        [   PREG_W-1:0] csr_prd_q;
  logic        [ROB_IDX_W-1:0] csr_rob_idx_q;
  csr_result_t                 csr_result_q;
  logic                        csr_live;

  function automatic logic [XLEN-1:0] sext_word(logic [WORD_W-1:0] value);
    return {{(XLEN - WORD_W) {value[WORD_W-1]}}, value};
  endfunction

  // Subtract as the complement of (~a + b), which keeps the prefix adder
  // free of a carry input
  function automatic logic [XLEN-1:0] prefix_sub(logic [XLEN-1:0] a, logic [XLEN-1:0] b);
    return ~prefix_add(~a, b);
  endfunction

  // Compare from the sign of the difference, exact when the top bits agree
  function automatic logic less_from(logic [XLEN-1:0] a, logic [XLEN-1:0] b,
                                     logic [XLEN-1:0] difference, logic is_signed);
    if (a[XLEN-1] != b[XLEN-1]) return is_signed ? a[XLEN-1] : b[XLEN-1];
    return difference[XLEN-1];
  endfunction

  // Select operands
  assign payload = exec_i.payload;
  assign imm_ext = {{(XLEN - 32) {payload.imm[31]}}, payload.imm};

  // Form the link PC of a branch in the main adder. Synthesis folds an add of
  // a constant into a ripple chain, which would be the longest path of execute.
  assign operand1 = (payload.src1_pc || is_branch) ? payload.pc : exec_i.src1;
  assign operand2 = is_branch ? INSTR_BYTES : (payload.src2_imm ? imm_ext : exec_i.src2);
  assign sum = prefix_add(operand1, operand2);
  assign is_branch = payload.fu == FU_BRANCH;
  assign is_csr = CSR_PORT && payload.fu == FU_CSR;
  assign ex_request = exec_i.valid && (payload.fu inside {FU_ALU, FU_BRANCH} || is_csr);
  assign ex_valid = ex_request && !is_killed(flush_i, payload.thread, payload.br_mask);

  // Compute the arithmetic result
  always_comb begin
    logic [XLEN-1:0] difference;
    logic [SHAMT_W-1:0] shamt;
    logic [WORD_W-1:0] low;

    difference = prefix_sub(operand1, operand2);
    shamt = payload.word ? {1'b0, operand2[SHAMT_W-2:0]} : operand2[SHAMT_W-1:0];
    low = operand1[WORD_W-1:0];
    unique case (alu_op_e'(payload.op))
      ALU_ADD:  alu_result = payload.word ? sext_word(sum[WORD_W-1:0]) : sum;
      ALU_SUB:  alu_result = payload.word ? sext_word(difference[WORD_W-1:0]) : difference;
      ALU_SLL: begin
        alu_result = operand1 << shamt;
        if (payload.word) alu_result = sext_word(alu_result[WORD_W-1:0]);
      end
      ALU_SLT:  alu_result = XLEN'(less_from(operand1, operand2, difference, 1'b1));
      ALU_SLTU: alu_result = XLEN'(less_from(operand1, operand2, difference, 1'b0));
      ALU_XOR:  alu_result = operand1 ^ operand2;
      ALU_SRL:  alu_result = payload.word ? sext_word(low >> shamt) : operand1 >> shamt;
      ALU_SRA: begin
        alu_result = payload.word ? sext_word($unsigned($signed(low) >>> shamt)) :
            $unsigned($signed(operand1) >>> shamt);
      end
      ALU_OR:   alu_result = operand1 | operand2;
      ALU_AND:  alu_result = operand1 & operand2;
      ALU_LUI:  alu_result = imm_ext;
      default:  alu_result = '0;
    endcase
  end

  // Resolve branches and jumps. Both possible next PCs are compared with the
  // prediction while the condition settles, and the condition only picks one
  // match, so the mispredict leaves a flop and the flush arbiter sees it at the
  // start of writeback.
  always_comb begin
    logic [XLEN-1:0] compare_difference;
    logic [XLEN-1:0] pred_next_pc;
    logic equal;
    logic less;
    logic less_unsigned;
    logic target_match;
    logic link_match;

    compare_difference = prefix_sub(exec_i.src1, exec_i.src2);
    equal = exec_i.src1 == exec_i.src2;
    less = less_from(exec_i.src1, exec_i.src2, compare_difference, 1'b1);
    less_unsigned = less_from(exec_i.src1, exec_i.src2, compare_difference, 1'b0);
    unique case (br_op_e'(payload.op))
      BR_BEQ: taken = equal;
      BR_BNE: taken = !equal;
      BR_BLT: taken = less;
      BR_BGE: taken = !less;
      BR_BLTU: taken = less_unsigned;
      BR_BGEU: taken = !less_unsigned;
      BR_JAL, BR_JALR: taken = 1'b1;
      default: taken = 1'b0;
    endcase
    link_pc = sum;
    if (br_op_e'(payload.op) == BR_JALR) begin
      branch_target = prefix_add(exec_i.src1, imm_ext) & ~XLEN'(1);
    end else begin
      branch_target = prefix_add(payload.pc, imm_ext);
    end
    next_pc = taken ? branch_target : link_pc;
    misaligned = taken && branch_target[1:0] != 2'b00;

    pred_next_pc = payload.pred_taken ? payload.pred_target : link_pc;
    target_match = branch_target == pred_next_pc;
    link_match = !payload.pred_taken || payload.pred_target == link_pc;
    mispredict = br_op_e'(payload.op) != BR_JAL && !misaligned &&
        (taken ? !target_match : !link_match);
  end

  // Send CSR instructions to the CSR unit
  always_comb begin
    csr_access_o = '0;
    if (CSR_PORT) begin
      logic immediate;
      logic [XLEN-1:0] zimm;
      immediate = csr_op_e'(payload.op) inside {CSR_RWI, CSR_RSI, CSR_RCI};
      zimm = XLEN'(payload.imm[ZIMM_LSB+:ZIMM_W]);
      csr_access_o.valid = ex_valid && is_csr;
      csr_access_o.thread = payload.thread;
      csr_access_o.op = csr_op_e'(payload.op);
      csr_access_o.addr = payload.imm[CSR_ADDR_W-1:0];
      csr_access_o.operand = immediate ? zimm : exec_i.src1;
      unique case (csr_op_e'(payload.op))
        CSR_RS, CSR_RC: csr_access_o.writes = payload.rs1_used;
        CSR_RSI, CSR_RCI: csr_access_o.writes = zimm != '0;
        default: csr_access_o.writes = 1'b1;
      endcase
    end
  end

  assign result   = is_branch ? link_pc : alu_result;

  // Release checkpoints in what moves to writeback
  assign mask_ex  = mask_cleared(br_clear_i, payload.thread, payload.br_mask);

  // Complete CSR instructions one cycle late. The old value from the CSR unit
  // is registered here to keep its read off the writeback flops. The issue
  // queue leaves the following cycle of this port empty, so writeback is free.
  assign csr_live = csr_valid_q && !is_killed(flush_i, csr_thread_q, csr_mask_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_valid_q <= 1'b0;
    end else begin
      csr_valid_q <= ex_valid && is_csr;
    end
  end

  // Reset the held fields too, so the ALU without a CSR port keeps defined
  // flops whose enable is constant low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_thread_q <= 1'b0;
      csr_mask_q <= '0;
      csr_rd_used_q <= 1'b0;
      csr_prd_q <= '0;
      csr_rob_idx_q <= '0;
      csr_result_q <= '0;
    end else if (ex_request && is_csr) begin
      csr_thread_q <= payload.thread;
      csr_mask_q <= mask_ex;
      csr_rd_used_q <= payload.rd_used;
      csr_prd_q <= payload.prd;
      csr_rob_idx_q <= payload.rob_idx;
      csr_result_q <= csr_result_i;
    end
  end

  // Writeback control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= (ex_valid && !is_csr) || csr_live;
    end
  end

  // Writeback data. The enable leaves out the kill, which only the valid
  // flop needs, to keep the flush broadcast off the data enables.
  always_ff @(posedge clk_i) begin
    if (csr_valid_q) begin
      wb_thread_q <= csr_thread_q;
      wb_mask_q <= mask_cleared(br_clear_i, csr_thread_q, csr_mask_q);

      wb_q.valid <= csr_rd_used_q && !csr_result_q.illegal;
      wb_q.prd <= csr_prd_q;
      wb_q.value <= csr_result_q.rdata;

      complete_q.valid <= 1'b1;
      complete_q.thread <= csr_thread_q;
      complete_q.rob_idx <= csr_rob_idx_q;
      complete_q.value <= csr_result_q.illegal ? '0 : csr_result_q.rdata;
      complete_q.next_pc_valid <= 1'b0;
      complete_q.next_pc <= '0;
      complete_q.exc_valid <= csr_result_q.illegal;
      complete_q.exc_cause <= EXC_ILLEGAL;

      resolve_q.valid <= 1'b0;
    end else if (ex_request && !is_csr) begin
      wb_thread_q <= payload.thread;
      wb_mask_q <= mask_ex;

      wb_q.valid <= payload.rd_used && !(is_branch && misaligned);
      wb_q.prd <= payload.prd;
      wb_q.value <= result;

      complete_q.valid <= 1'b1;
      complete_q.thread <= payload.thread;
      complete_q.rob_idx <= payload.rob_idx;
      complete_q.value <= (is_branch && misaligned) ? branch_target : result;
      complete_q.next_pc_valid <= is_branch;
      complete_q.next_pc <= next_pc;
      complete_q.exc_valid <= is_branch && misaligned;
      complete_q.exc_cause <= EXC_INSTR_MISALIGNED;

      resolve_q.valid <= is_branch;
      resolve_q.thread <= payload.thread;
      resolve_q.rob_idx <= payload.rob_idx;
      resolve_q.pc <= payload.pc;
      resolve_q.ctrl <= payload.ctrl;
      resolve_q.taken <= taken;
      resolve_q.target <= next_pc;
      resolve_q.mispredict <= is_branch && mispredict;
      resolve_q.ftq_idx <= payload.ftq_idx;
      resolve_q.ckpt_valid <= payload.ckpt_valid;
      resolve_q.ckpt_id <= payload.ckpt_id;
      resolve_q.br_mask <= mask_ex;
    end
  end

  // Drop completions and resolutions of micro-ops killed while in writeback.
  // The register write is kept, so that the kill stays off the bypass path.
  // Its register is free and read only by micro-ops that the same broadcast
  // kills.
  always_comb begin
    logic live;
    live = wb_valid_q && !is_killed(flush_i, wb_thread_q, wb_mask_q);
    wb_o = wb_q;
    wb_o.valid = wb_valid_q && wb_q.valid;
    complete_o = complete_q;
    complete_o.valid = live && complete_q.valid;
    resolve_o = resolve_q;
    resolve_o.valid = live && resolve_q.valid;
  end

endmodule
