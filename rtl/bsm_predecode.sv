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

  localparam logic [AREG_W-1:0] REG_RA = 5'd1;
  localparam logic [AREG_W-1:0] REG_T0 = 5'd5;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [AREG_W-1:0] rd;
  logic [AREG_W-1:0] rs1;
  logic rd_link;
  logic rs1_link;
  logic has_rd;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct7 = instr_i[31:25];
  assign rd = instr_i[11:7];
  assign rs1 = instr_i[19:15];
  assign rd_link = (rd == REG_RA) || (rd == REG_T0);
  assign rs1_link = (rs1 == REG_RA) || (rs1 == REG_T0);

  // Classify a legal instruction, and send any other to the reorder buffer alone
  always_comb begin
    has_rd = 1'b0;
    ctrl_o = CTRL_NONE;
    needs_ckpt_o = 1'b0;
    is_load_o = 1'b0;
    is_store_o = 1'b0;
    iq_o = IQ_NONE;
    is_jal_o = 1'b0;
    if (instr_legal(instr_i)) begin
      case (opcode)
        OPC_LUI, OPC_AUIPC, OPC_OP_IMM, OPC_OP_IMM_32: begin
          has_rd = 1'b1;
          iq_o   = IQ_A;
        end
        OPC_JAL: begin
          has_rd = 1'b1;
          iq_o = IQ_A;
          is_jal_o = 1'b1;
          ctrl_o = rd_link ? CTRL_CALL : CTRL_JUMP;
        end
        OPC_JALR: begin
          has_rd = 1'b1;
          iq_o = IQ_A;
          needs_ckpt_o = 1'b1;
          if (rd_link) ctrl_o = CTRL_CALL;
          else if (rs1_link && rd == '0) ctrl_o = CTRL_RETURN;
          else ctrl_o = CTRL_INDIRECT;
        end
        OPC_BRANCH: begin
          iq_o = IQ_A;
          needs_ckpt_o = 1'b1;
          ctrl_o = CTRL_BRANCH;
        end
        OPC_LOAD, OPC_AMO: begin
          has_rd = 1'b1;
          is_load_o = 1'b1;
          iq_o = IQ_M;
        end
        OPC_STORE: begin
          is_store_o = 1'b1;
          iq_o = IQ_M;
        end
        OPC_OP, OPC_OP_32: begin
          has_rd = 1'b1;
          iq_o   = (funct7 == FUNCT7_MULDIV) ? IQ_B : IQ_A;
        end
        OPC_SYSTEM: begin
          if (funct3 != 3'd0) begin
            has_rd = 1'b1;
            iq_o   = IQ_B;
          end
        end
        default: ;
      endcase
    end
    writes_rd_o = has_rd && (rd != '0);
  end

endmodule
