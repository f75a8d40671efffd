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

  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  localparam logic [6:0] FUNCT7_BASE = 7'b0000000;
  localparam logic [6:0] FUNCT7_ALT = 7'b0100000;
  localparam logic [6:0] FUNCT7_MULDIV = 7'b0000001;

  localparam logic [ILEN-1:0] INSTR_ECALL = 32'h0000_0073;
  localparam logic [ILEN-1:0] INSTR_EBREAK = 32'h0010_0073;
  localparam logic [ILEN-1:0] INSTR_MRET = 32'h3020_0073;
  localparam logic [ILEN-1:0] INSTR_WFI = 32'h1050_0073;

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
    legal = 1'b0;

    if (instr[1:0] == 2'b11) begin
      case (opcode)
        OPC_LUI: begin
          legal = 1'b1;
          uop.fu = FU_ALU;
          uop.op = ALU_LUI;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_u;
        end
        OPC_AUIPC: begin
          legal = 1'b1;
          uop.fu = FU_ALU;
          uop.op = ALU_ADD;
          uop.rd_used = 1'b1;
          uop.src1_pc = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_u;
        end
        OPC_JAL: begin
          legal = 1'b1;
          uop.fu = FU_BRANCH;
          uop.op = BR_JAL;
          uop.rd_used = 1'b1;
          uop.src1_pc = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_j;
        end
        OPC_JALR: begin
          legal = (funct3 == 3'd0);
          uop.fu = FU_BRANCH;
          uop.op = BR_JALR;
          uop.rs1_used = 1'b1;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_i;
        end
        OPC_BRANCH: begin
          legal = (funct3 != 3'd2) && (funct3 != 3'd3);
          uop.fu = FU_BRANCH;
          uop.op = OP_W'(funct3);
          uop.rs1_used = 1'b1;
          uop.rs2_used = 1'b1;
          uop.imm = imm_b;
        end
        OPC_LOAD: begin
          legal = (funct3 != 3'd7);
          uop.fu = FU_LOAD;
          uop.rs1_used = 1'b1;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_i;
          uop.mem_size = mem_size_e'(funct3[1:0]);
          uop.mem_unsigned = funct3[2];
        end
        OPC_STORE: begin
          legal = (funct3[2] == 1'b0);
          uop.fu = FU_STORE;
          uop.rs1_used = 1'b1;
          uop.rs2_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_s;
          uop.mem_size = mem_size_e'(funct3[1:0]);
        end
        OPC_AMO: begin
          case (funct5)
            AMO_ADD, AMO_SWAP, AMO_SC, AMO_XOR, AMO_OR, AMO_AND, AMO_MIN, AMO_MAX, AMO_MINU,
                AMO_MAXU:
            legal = 1'b1;
            AMO_LR: legal = (instr[24:20] == '0);
            default: legal = 1'b0;
          endcase
          if (funct3 != 3'd2 && funct3 != 3'd3) legal = 1'b0;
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
        OPC_OP_IMM: begin
          case (funct3)
            3'd1: legal = (instr[31:26] == 6'b000000);
            3'd5: legal = (instr[31:26] == 6'b000000) || (instr[31:26] == 6'b010000);
            default: legal = 1'b1;
          endcase
          uop.fu = FU_ALU;
          uop.rs1_used = 1'b1;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_i;
          case (funct3)
            3'd0: uop.op = ALU_ADD;
            3'd1: uop.op = ALU_SLL;
            3'd2: uop.op = ALU_SLT;
            3'd3: uop.op = ALU_SLTU;
            3'd4: uop.op = ALU_XOR;
            3'd5: uop.op = instr[30] ? ALU_SRA : ALU_SRL;
            3'd6: uop.op = ALU_OR;
            default: uop.op = ALU_AND;
          endcase
        end
        OPC_OP_IMM_32: begin
          case (funct3)
            3'd0: legal = 1'b1;
            3'd1: legal = (funct7 == FUNCT7_BASE);
            3'd5: legal = (funct7 == FUNCT7_BASE) || (funct7 == FUNCT7_ALT);
            default: legal = 1'b0;
          endcase
          uop.fu = FU_ALU;
          uop.word = 1'b1;
          uop.rs1_used = 1'b1;
          uop.rd_used = 1'b1;
          uop.src2_imm = 1'b1;
          uop.imm = imm_i;
          case (funct3)
            3'd1: uop.op = ALU_SLL;
            3'd5: uop.op = instr[30] ? ALU_SRA : ALU_SRL;
            default: uop.op = ALU_ADD;
          endcase
        end
        OPC_OP, OPC_OP_32: begin
          uop.word = (opcode == OPC_OP_32);
          uop.rs1_used = 1'b1;
          uop.rs2_used = 1'b1;
          uop.rd_used = 1'b1;
          if (funct7 == FUNCT7_MULDIV) begin
            legal  = !uop.word || (funct3 == 3'd0) || funct3[2];
            uop.fu = funct3[2] ? FU_DIV : FU_MUL;
            uop.op = OP_W'(funct3);
          end else begin
            uop.fu = FU_ALU;
            if (uop.word) begin
              legal = ((funct7 == FUNCT7_BASE) && (funct3 == 3'd0 || funct3 == 3'd1 || funct3 == 3'd5))
                    || ((funct7 == FUNCT7_ALT) && (funct3 == 3'd0 || funct3 == 3'd5));
            end else begin
              legal = (funct7 == FUNCT7_BASE)
                    || ((funct7 == FUNCT7_ALT) && (funct3 == 3'd0 || funct3 == 3'd5));
            end
            case (funct3)
              3'd0: uop.op = instr[30] ? ALU_SUB : ALU_ADD;
              3'd1: uop.op = ALU_SLL;
              3'd2: uop.op = ALU_SLT;
              3'd3: uop.op = ALU_SLTU;
              3'd4: uop.op = ALU_XOR;
              3'd5: uop.op = instr[30] ? ALU_SRA : ALU_SRL;
              3'd6: uop.op = ALU_OR;
              default: uop.op = ALU_AND;
            endcase
          end
        end
        OPC_MISC_MEM: begin
          legal = (funct3 == 3'd0) || (funct3 == 3'd1);
          uop.fu = FU_SYSTEM;
          uop.op = funct3[0] ? SYS_FENCE_I : SYS_FENCE;
          uop.head_only = 1'b1;
        end
        OPC_SYSTEM: begin
          if (funct3 == 3'd0) begin
            uop.fu = FU_SYSTEM;
            uop.head_only = 1'b1;
            legal = 1'b1;
            case (instr)
              INSTR_ECALL: uop.op = SYS_ECALL;
              INSTR_EBREAK: uop.op = SYS_EBREAK;
              INSTR_MRET: uop.op = SYS_MRET;
              INSTR_WFI: uop.op = SYS_WFI;
              default: legal = 1'b0;
            endcase
          end else begin
            // Immediate forms carry zimm in the rs1 field and in imm[16:12]
            legal = (funct3 != 3'd4);
            uop.fu = FU_CSR;
            uop.op = OP_W'(funct3);
            uop.rs1_used = !funct3[2];
            uop.rd_used = 1'b1;
            uop.head_only = 1'b1;
            uop.imm = {20'b0, instr[31:20]};
            if (funct3[2]) uop.imm[16:12] = instr[19:15];
          end
        end
        default: legal = 1'b0;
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
