// Fetch predecode

module bsm_predecode
  import bsm_pkg::*;
(
    input  logic       [ILEN-1:0] instr_i,
    output ctrl_kind_e            ctrl_o,
    output logic                  needs_ckpt_o,
    output logic                  writes_rd_o,
    output logic                  is_load_o,
    output logic                  is_store_o,
    output iq_sel_e               iq_o,
    output logic                  is_jal_o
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
  localparam logic [AREG_W-1:0] REG_RA = 5'd1;
  localparam logic [AREG_W-1:0] REG_T0 = 5'd5;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [AREG_W-1:0] rd;
  logic [AREG_W-1:0] rs1;
  logic [AREG_W-1:0] rs2;
  logic rd_link;
  logic rs1_link;
  logic legal;
  logic has_rd;
  logic amo_legal;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct7 = instr_i[31:25];
  assign funct5 = instr_i[31:27];
  assign rd = instr_i[11:7];
  assign rs1 = instr_i[19:15];
  assign rs2 = instr_i[24:20];
  assign rd_link = (rd == REG_RA) || (rd == REG_T0);
  assign rs1_link = (rs1 == REG_RA) || (rs1 == REG_T0);

  // Check the atomic function and width
  always_comb begin
    case (funct5)
      AMO_ADD, AMO_SWAP, AMO_SC, AMO_XOR, AMO_OR, AMO_AND, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU:
      amo_legal = 1'b1;
      AMO_LR: amo_legal = (rs2 == '0);
      default: amo_legal = 1'b0;
    endcase
    if (funct3 != 3'd2 && funct3 != 3'd3) amo_legal = 1'b0;
  end

  // Classify the instruction
  always_comb begin
    legal = 1'b0;
    has_rd = 1'b0;
    ctrl_o = CTRL_NONE;
    needs_ckpt_o = 1'b0;
    is_load_o = 1'b0;
    is_store_o = 1'b0;
    iq_o = IQ_NONE;
    is_jal_o = 1'b0;
    if (instr_i[1:0] == 2'b11) begin
      case (opcode)
        OPC_LUI, OPC_AUIPC: begin
          legal  = 1'b1;
          has_rd = 1'b1;
          iq_o   = IQ_A;
        end
        OPC_JAL: begin
          legal = 1'b1;
          has_rd = 1'b1;
          iq_o = IQ_A;
          is_jal_o = 1'b1;
          ctrl_o = rd_link ? CTRL_CALL : CTRL_JUMP;
        end
        OPC_JALR: begin
          legal = (funct3 == 3'd0);
          has_rd = 1'b1;
          iq_o = IQ_A;
          needs_ckpt_o = legal;
          if (rd_link) ctrl_o = CTRL_CALL;
          else if (rs1_link && rd == '0) ctrl_o = CTRL_RETURN;
          else ctrl_o = CTRL_INDIRECT;
        end
        OPC_BRANCH: begin
          legal = (funct3 != 3'd2) && (funct3 != 3'd3);
          iq_o = IQ_A;
          needs_ckpt_o = legal;
          ctrl_o = CTRL_BRANCH;
        end
        OPC_LOAD: begin
          legal = (funct3 != 3'd7);
          has_rd = 1'b1;
          is_load_o = 1'b1;
          iq_o = IQ_M;
        end
        OPC_STORE: begin
          legal = (funct3[2] == 1'b0);
          is_store_o = 1'b1;
          iq_o = IQ_M;
        end
        OPC_AMO: begin
          legal = amo_legal;
          has_rd = 1'b1;
          is_load_o = 1'b1;
          iq_o = IQ_M;
        end
        OPC_OP_IMM: begin
          has_rd = 1'b1;
          iq_o   = IQ_A;
          case (funct3)
            3'd1: legal = (instr_i[31:26] == 6'b000000);
            3'd5: legal = (instr_i[31:26] == 6'b000000) || (instr_i[31:26] == 6'b010000);
            default: legal = 1'b1;
          endcase
        end
        OPC_OP_IMM_32: begin
          has_rd = 1'b1;
          iq_o   = IQ_A;
          case (funct3)
            3'd0: legal = 1'b1;
            3'd1: legal = (funct7 == FUNCT7_BASE);
            3'd5: legal = (funct7 == FUNCT7_BASE) || (funct7 == FUNCT7_ALT);
            default: legal = 1'b0;
          endcase
        end
        OPC_OP: begin
          has_rd = 1'b1;
          iq_o = (funct7 == FUNCT7_MULDIV) ? IQ_B : IQ_A;
          legal = (funct7 == FUNCT7_BASE) || (funct7 == FUNCT7_MULDIV)
                || ((funct7 == FUNCT7_ALT) && (funct3 == 3'd0 || funct3 == 3'd5));
        end
        OPC_OP_32: begin
          has_rd = 1'b1;
          iq_o   = (funct7 == FUNCT7_MULDIV) ? IQ_B : IQ_A;
          case (funct7)
            FUNCT7_BASE: legal = (funct3 == 3'd0) || (funct3 == 3'd1) || (funct3 == 3'd5);
            FUNCT7_ALT: legal = (funct3 == 3'd0) || (funct3 == 3'd5);
            FUNCT7_MULDIV: legal = (funct3 == 3'd0) || funct3[2];
            default: legal = 1'b0;
          endcase
        end
        OPC_MISC_MEM: begin
          legal = (funct3 == 3'd0) || (funct3 == 3'd1);
        end
        OPC_SYSTEM: begin
          if (funct3 == 3'd0) begin
            legal = (instr_i == 32'h0000_0073) || (instr_i == 32'h0010_0073)
                  || (instr_i == 32'h3020_0073) || (instr_i == 32'h1050_0073);
          end else begin
            legal  = (funct3 != 3'd4);
            has_rd = 1'b1;
            iq_o   = IQ_B;
          end
        end
        default: legal = 1'b0;
      endcase
    end

    // Send illegal encodings to the reorder buffer alone
    if (!legal) begin
      ctrl_o = CTRL_NONE;
      needs_ckpt_o = 1'b0;
      is_load_o = 1'b0;
      is_store_o = 1'b0;
      iq_o = IQ_NONE;
      is_jal_o = 1'b0;
    end
    writes_rd_o = legal && has_rd && (rd != '0);
  end

endmodule
