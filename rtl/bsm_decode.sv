// Decode stage

module bsm_decode
  import bsm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  fq_entry_t [GROUP_WIDTH-1:0] de_entry_i,
    input  logic      [GROUP_WIDTH-1:0] de_valid_i,
    input  logic                        de_thread_i,
    input  flush_t    [NUM_THREADS-1:0] flush_i,
    output uop_t      [GROUP_WIDTH-1:0] rn1_uop_o,
    output logic      [GROUP_WIDTH-1:0] rn1_valid_o,
    output logic                        rn1_thread_o
);

  // ALU operation of the register and immediate forms, W forms included
  function automatic logic [OP_W-1:0] alu_op(logic [2:0] funct3, logic alt, logic register_form);
    case (funct3)
      3'd0: return (register_form && alt) ? ALU_SUB : ALU_ADD;
      3'd1: return ALU_SLL;
      3'd2: return ALU_SLT;
      3'd3: return ALU_SLTU;
      3'd4: return ALU_XOR;
      3'd5: return alt ? ALU_SRA : ALU_SRL;
      3'd6: return ALU_OR;
      default: return ALU_AND;
    endcase
  endfunction

  // Decode one instruction. The resource bits of predecode are for thread select.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uop_t decode(fq_entry_t entry);
    uop_t uop;
    logic [ILEN-1:0] instr;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic [4:0] funct5;
    logic [31:0] imm_i;
    logic [31:0] imm_s;
    logic [31:0] imm_b;
    logic [31:0] imm_u;
    logic [31:0] imm_j;
    logic legal;

    instr = entry.instr;
    opcode = instr[6:0];
    funct3 = instr[14:12];
    funct7 = instr[31:25];
    funct5 = instr[31:27];
    imm_i = {{20{instr[31]}}, instr[31:20]};
    imm_s = {{20{instr[31]}}, instr[31:25], instr[11:7]};
    imm_b = {{19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
    imm_u = {instr[31:12], 12'b0};
    imm_j = {{11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};

    // Carry the fetch fields
    uop = '0;
    uop.pc = entry.pc;
    uop.instr = instr;
    uop.iq = entry.iq;
    uop.ctrl = entry.ctrl;
    uop.needs_ckpt = entry.needs_ckpt;
    uop.pred_taken = entry.pred_taken;
    uop.pred_target = entry.pred_target;
    uop.ftq_idx = entry.ftq_idx;
    uop.rs1 = instr[19:15];
    uop.rs2 = instr[24:20];
    uop.rd = instr[11:7];
    uop.exc_cause = EXC_ILLEGAL;
    legal = instr_legal(instr);

    if (instr[1:0] == 2'b11) begin
      case (opcode)
        OPC_LUI: begin
          uop.fu = FU_ALU;
          uop.op = ALU_LUI;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_u;
        end
        OPC_AUIPC: begin
          uop.fu = FU_ALU;
          uop.op = ALU_ADD;
          uop.rd_used = 1'b1;
          uop.src1_pc = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_u;
        end
        OPC_JAL: begin
          uop.fu = FU_BRANCH;
          uop.op = BR_JAL;
          uop.rd_used = 1'b1;
          uop.src1_pc = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_j;
        end
        OPC_JALR: begin
          uop.fu = FU_BRANCH;
          uop.op = BR_JALR;
          uop.rs1_used = 1'b1;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_i;
        end
        OPC_BRANCH: begin
          uop.fu = FU_BRANCH;
          uop.op = OP_W'(funct3);
          uop.rs1_used = 1'b1;
          uop.rs2_used = 1'b1;
          uop.imm = imm_b;
        end
        OPC_LOAD: begin
          uop.fu = FU_LOAD;
          uop.rs1_used = 1'b1;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_i;
          uop.mem_size = mem_size_e'(funct3[1:0]);
          uop.mem_unsigned = funct3[2];
        end
        OPC_STORE: begin
          uop.fu = FU_STORE;
          uop.rs1_used = 1'b1;
          uop.rs2_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_s;
          uop.mem_size = mem_size_e'(funct3[1:0]);
        end
        OPC_AMO: begin
          uop.fu = FU_AMO;
          uop.op = OP_W'(funct5);
          uop.rs1_used = 1'b1;
          uop.rs2_used = (funct5 != AMO_LR);
          uop.rd_used = 1'b1;
          uop.aq = instr[26];
          uop.rl = instr[25];
          uop.head_only = 1'b1;
          uop.mem_size = funct3[0] ? SIZE_D : SIZE_W;
        end
        OPC_OP_IMM, OPC_OP_IMM_32: begin
          uop.fu = FU_ALU;
          uop.op = alu_op(funct3, instr[30], 1'b0);
          uop.word = (opcode == OPC_OP_IMM_32);
          uop.rs1_used = 1'b1;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_i;
        end
        OPC_OP, OPC_OP_32: begin
          uop.word = (opcode == OPC_OP_32);
          uop.rs1_used = 1'b1;
          uop.rs2_used = 1'b1;
          uop.rd_used = 1'b1;
          if (funct7 == FUNCT7_MULDIV) begin
            uop.fu = funct3[2] ? FU_DIV : FU_MUL;
            uop.op = OP_W'(funct3);
          end else begin
            uop.fu = FU_ALU;
            uop.op = alu_op(funct3, instr[30], 1'b1);
          end
        end
        OPC_MISC_MEM: begin
          uop.fu = FU_SYSTEM;
          uop.op = funct3[0] ? SYS_FENCE_I : SYS_FENCE;
          uop.head_only = 1'b1;
        end
        OPC_SYSTEM: begin
          if (funct3 == 3'd0) begin
            uop.fu = FU_SYSTEM;
            uop.head_only = 1'b1;
            case (instr)
              ECALL_WORD: uop.op = SYS_ECALL;
              EBREAK_WORD: uop.op = SYS_EBREAK;
              MRET_WORD: uop.op = SYS_MRET;
              WFI_WORD: uop.op = SYS_WFI;
              default: ;
            endcase
          end else begin
            // Immediate forms carry zimm in the rs1 field and in imm[16:12]
            uop.fu = FU_CSR;
            uop.op = OP_W'(funct3);
            uop.rs1_used = !funct3[2];
            uop.rd_used = 1'b1;
            uop.head_only = 1'b1;
            uop.imm = {20'b0, instr[31:20]};
            if (funct3[2]) uop.imm[16:12] = instr[19:15];
          end
        end
        default: ;
      endcase
    end

    // Drop unused and x0 operands
    if (uop.rs1 == '0) uop.rs1_used = 1'b0;
    if (uop.rs2 == '0) uop.rs2_used = 1'b0;
    if (uop.rd == '0) uop.rd_used = 1'b0;

    // Raise fetch and decode exceptions
    if (entry.fetch_error || !legal) begin
      uop.fu = FU_NONE;
      uop.op = '0;
      uop.word = 1'b0;
      uop.rs1_used = 1'b0;
      uop.rs2_used = 1'b0;
      uop.rd_used = 1'b0;
      uop.head_only = 1'b0;
      uop.aq = 1'b0;
      uop.rl = 1'b0;
      uop.exc_valid = 1'b1;
      uop.exc_cause = entry.fetch_error ? EXC_INSTR_ACCESS : EXC_ILLEGAL;
    end
    return uop;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  uop_t [GROUP_WIDTH-1:0] uop_de;
  uop_t [GROUP_WIDTH-1:0] uop_q;
  logic [GROUP_WIDTH-1:0] valid_q;
  logic                   thread_q;
  logic                   take_de;

  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_slot
    assign uop_de[k] = decode(de_entry_i[k]);
  end

  // Refuse a group whose thread is flushed in this cycle
  assign take_de = (|de_valid_i) && !flush_i[de_thread_i].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      thread_q <= 1'b0;
    end else begin
      valid_q <= take_de ? de_valid_i : '0;
      if (take_de) thread_q <= de_thread_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_q <= '0;
    end else if (take_de) begin
      uop_q <= uop_de;
    end
  end

  assign rn1_uop_o = uop_q;
  assign rn1_valid_o = valid_q;
  assign rn1_thread_o = thread_q;

endmodule
