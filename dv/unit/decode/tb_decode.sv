// Decode stage testbench

module tb_decode;
  import bsm_pkg::*;

  typedef struct {
    string       name;
    logic [31:0] instr;
    fu_e         fu;
    int          op;
    bit          word;
    bit          rs1_used;
    bit          rs2_used;
    bit          rd_used;
    bit          src1_pc;
    bit          src2_imm;
    logic [31:0] imm;
    mem_size_e   size;
    bit          is_mem;
    bit          mem_unsigned;
    bit          aq;
    bit          rl;
    bit          head_only;
    bit          exc;
    exc_cause_e  cause;
    bit          fetch_error;
  } case_t;

  logic clk;
  logic rst_n;
  fq_entry_t [GROUP_WIDTH-1:0] de_entry;
  logic [GROUP_WIDTH-1:0] de_valid;
  logic de_thread;
  flush_t [NUM_THREADS-1:0] flush;
  uop_t [GROUP_WIDTH-1:0] rn1_uop;
  logic [GROUP_WIDTH-1:0] rn1_valid;
  logic rn1_thread;

  bsm_decode u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .de_entry_i  (de_entry),
      .de_valid_i  (de_valid),
      .de_thread_i (de_thread),
      .flush_i     ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .rn1_uop_o   (rn1_uop),
      .rn1_valid_o (rn1_valid),
      .rn1_thread_o(rn1_thread)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  case_t cases[$];
  int errors;
  int checks;

  // Encoders
  function automatic logic [31:0] enc_r(int f7, int rs2, int rs1, int f3, int rd, int opc);
    return {7'(f7), 5'(rs2), 5'(rs1), 3'(f3), 5'(rd), 7'(opc)};
  endfunction

  function automatic logic [31:0] enc_i(int imm, int rs1, int f3, int rd, int opc);
    return {12'(imm), 5'(rs1), 3'(f3), 5'(rd), 7'(opc)};
  endfunction

  function automatic logic [31:0] enc_s(int imm, int rs2, int rs1, int f3);
    logic [11:0] v;
    v = 12'(imm);
    return {v[11:5], 5'(rs2), 5'(rs1), 3'(f3), v[4:0], 7'h23};
  endfunction

  function automatic logic [31:0] enc_b(int imm, int rs2, int rs1, int f3);
    logic [12:0] v;
    v = 13'(imm);
    return {v[12], v[10:5], 5'(rs2), 5'(rs1), 3'(f3), v[4:1], v[11], 7'h63};
  endfunction

  function automatic logic [31:0] enc_u(int imm20, int rd, int opc);
    return {20'(imm20), 5'(rd), 7'(opc)};
  endfunction

  function automatic logic [31:0] enc_j(int imm, int rd);
    logic [20:0] v;
    v = 21'(imm);
    return {v[20], v[10:1], v[11], v[19:12], 5'(rd), 7'h6f};
  endfunction

  function automatic logic [31:0] enc_amo(int f5, bit aq, bit rl, int rs2, int rs1, int f3, int rd);
    return enc_r({f5[4:0], aq, rl}, rs2, rs1, f3, rd, 7'h2f);
  endfunction

  // Table rows
  function automatic void add(string name, logic [31:0] instr, fu_e fu, int op, bit word, bit u1,
                              bit u2, bit ud, bit pc, bit si, logic [31:0] imm);
    case_t c;
    c = '{name: "", fu: FU_NONE, size: SIZE_B, cause: EXC_ILLEGAL, default: '0};
    c.name = name;
    c.instr = instr;
    c.fu = fu;
    c.op = op;
    c.word = word;
    c.rs1_used = u1;
    c.rs2_used = u2;
    c.rd_used = ud;
    c.src1_pc = pc;
    c.src2_imm = si;
    c.imm = imm;
    c.cause = EXC_ILLEGAL;
    cases.push_back(c);
  endfunction

  function automatic void add_mem(string name, logic [31:0] instr, fu_e fu, int op, bit u1, bit u2,
                                  bit ud, bit si, logic [31:0] imm, mem_size_e size, bit uns,
                                  bit aq, bit rl, bit head);
    add(name, instr, fu, op, 0, u1, u2, ud, 0, si, imm);
    cases[$].size = size;
    cases[$].is_mem = 1;
    cases[$].mem_unsigned = uns;
    cases[$].aq = aq;
    cases[$].rl = rl;
    cases[$].head_only = head;
  endfunction

  function automatic void add_head(string name, logic [31:0] instr, fu_e fu, int op, bit u1, bit ud,
                                   logic [31:0] imm);
    add(name, instr, fu, op, 0, u1, 0, ud, 0, 0, imm);
    cases[$].head_only = 1;
  endfunction

  function automatic void add_bad(string name, logic [31:0] instr);
    add(name, instr, FU_NONE, 0, 0, 0, 0, 0, 0, 0, 0);
    cases[$].exc   = 1;
    cases[$].cause = EXC_ILLEGAL;
  endfunction

  task automatic build_table();
    // Upper immediates and jumps
    add("lui", enc_u('h12345, 5, 'h37), FU_ALU, ALU_LUI, 0, 0, 0, 1, 0, 1, 32'h1234_5000);
    add("auipc", enc_u('hfffff, 5, 'h17), FU_ALU, ALU_ADD, 0, 0, 0, 1, 1, 1, 32'hffff_f000);
    add("jal", enc_j(-2048, 1), FU_BRANCH, BR_JAL, 0, 0, 0, 1, 1, 1, -32'sd2048);
    add("jal x0", enc_j(8, 0), FU_BRANCH, BR_JAL, 0, 0, 0, 0, 1, 1, 32'd8);
    add("jalr", enc_i(12, 3, 0, 5, 'h67), FU_BRANCH, BR_JALR, 0, 1, 0, 1, 0, 1, 32'd12);
    add("beq", enc_b(-16, 4, 3, 0), FU_BRANCH, BR_BEQ, 0, 1, 1, 0, 0, 0, -32'sd16);
    add("bne", enc_b(4094, 4, 3, 1), FU_BRANCH, BR_BNE, 0, 1, 1, 0, 0, 0, 32'd4094);
    add("blt", enc_b(-4096, 4, 3, 4), FU_BRANCH, BR_BLT, 0, 1, 1, 0, 0, 0, -32'sd4096);
    add("bge", enc_b(2, 4, 3, 5), FU_BRANCH, BR_BGE, 0, 1, 1, 0, 0, 0, 32'd2);
    add("bltu", enc_b(64, 4, 3, 6), FU_BRANCH, BR_BLTU, 0, 1, 1, 0, 0, 0, 32'd64);
    add("bgeu x0", enc_b(64, 0, 3, 7), FU_BRANCH, BR_BGEU, 0, 1, 0, 0, 0, 0, 32'd64);

    // Register-immediate
    add("addi", enc_i(-7, 3, 0, 5, 'h13), FU_ALU, ALU_ADD, 0, 1, 0, 1, 0, 1, -32'sd7);
    add("slti", enc_i(2047, 3, 2, 5, 'h13), FU_ALU, ALU_SLT, 0, 1, 0, 1, 0, 1, 32'd2047);
    add("sltiu", enc_i(-1, 3, 3, 5, 'h13), FU_ALU, ALU_SLTU, 0, 1, 0, 1, 0, 1, 32'hffff_ffff);
    add("xori", enc_i(5, 3, 4, 5, 'h13), FU_ALU, ALU_XOR, 0, 1, 0, 1, 0, 1, 32'd5);
    add("ori", enc_i(6, 3, 6, 5, 'h13), FU_ALU, ALU_OR, 0, 1, 0, 1, 0, 1, 32'd6);
    add("andi", enc_i(-2048, 3, 7, 5, 'h13), FU_ALU, ALU_AND, 0, 1, 0, 1, 0, 1, -32'sd2048);
    add("slli 63", enc_i(63, 3, 1, 5, 'h13), FU_ALU, ALU_SLL, 0, 1, 0, 1, 0, 1, 32'd63);
    add("srli 33", enc_i(33, 3, 5, 5, 'h13), FU_ALU, ALU_SRL, 0, 1, 0, 1, 0, 1, 32'd33);
    add("srai 5", enc_i('h405, 3, 5, 5, 'h13), FU_ALU, ALU_SRA, 0, 1, 0, 1, 0, 1, 32'h405);
    add("addi x0", enc_i(0, 0, 0, 0, 'h13), FU_ALU, ALU_ADD, 0, 0, 0, 0, 0, 1, 32'd0);
    add("addiw", enc_i(100, 3, 0, 5, 'h1b), FU_ALU, ALU_ADD, 1, 1, 0, 1, 0, 1, 32'd100);
    add("slliw", enc_i(31, 3, 1, 5, 'h1b), FU_ALU, ALU_SLL, 1, 1, 0, 1, 0, 1, 32'd31);
    add("srliw", enc_i(7, 3, 5, 5, 'h1b), FU_ALU, ALU_SRL, 1, 1, 0, 1, 0, 1, 32'd7);
    add("sraiw", enc_i('h403, 3, 5, 5, 'h1b), FU_ALU, ALU_SRA, 1, 1, 0, 1, 0, 1, 32'h403);

    // Register-register
    add("add", enc_r(0, 4, 3, 0, 5, 'h33), FU_ALU, ALU_ADD, 0, 1, 1, 1, 0, 0, 0);
    add("sub", enc_r('h20, 4, 3, 0, 5, 'h33), FU_ALU, ALU_SUB, 0, 1, 1, 1, 0, 0, 0);
    add("sll", enc_r(0, 4, 3, 1, 5, 'h33), FU_ALU, ALU_SLL, 0, 1, 1, 1, 0, 0, 0);
    add("slt", enc_r(0, 4, 3, 2, 5, 'h33), FU_ALU, ALU_SLT, 0, 1, 1, 1, 0, 0, 0);
    add("sltu", enc_r(0, 4, 3, 3, 5, 'h33), FU_ALU, ALU_SLTU, 0, 1, 1, 1, 0, 0, 0);
    add("xor", enc_r(0, 4, 3, 4, 5, 'h33), FU_ALU, ALU_XOR, 0, 1, 1, 1, 0, 0, 0);
    add("srl", enc_r(0, 4, 3, 5, 5, 'h33), FU_ALU, ALU_SRL, 0, 1, 1, 1, 0, 0, 0);
    add("sra", enc_r('h20, 4, 3, 5, 5, 'h33), FU_ALU, ALU_SRA, 0, 1, 1, 1, 0, 0, 0);
    add("or", enc_r(0, 4, 3, 6, 5, 'h33), FU_ALU, ALU_OR, 0, 1, 1, 1, 0, 0, 0);
    add("and", enc_r(0, 4, 3, 7, 5, 'h33), FU_ALU, ALU_AND, 0, 1, 1, 1, 0, 0, 0);
    add("add x0", enc_r(0, 4, 0, 0, 0, 'h33), FU_ALU, ALU_ADD, 0, 0, 1, 0, 0, 0, 0);
    add("addw", enc_r(0, 4, 3, 0, 5, 'h3b), FU_ALU, ALU_ADD, 1, 1, 1, 1, 0, 0, 0);
    add("subw", enc_r('h20, 4, 3, 0, 5, 'h3b), FU_ALU, ALU_SUB, 1, 1, 1, 1, 0, 0, 0);
    add("sllw", enc_r(0, 4, 3, 1, 5, 'h3b), FU_ALU, ALU_SLL, 1, 1, 1, 1, 0, 0, 0);
    add("srlw", enc_r(0, 4, 3, 5, 5, 'h3b), FU_ALU, ALU_SRL, 1, 1, 1, 1, 0, 0, 0);
    add("sraw", enc_r('h20, 4, 3, 5, 5, 'h3b), FU_ALU, ALU_SRA, 1, 1, 1, 1, 0, 0, 0);

    // Multiply and divide
    add("mul", enc_r(1, 4, 3, 0, 5, 'h33), FU_MUL, MD_MUL, 0, 1, 1, 1, 0, 0, 0);
    add("mulh", enc_r(1, 4, 3, 1, 5, 'h33), FU_MUL, MD_MULH, 0, 1, 1, 1, 0, 0, 0);
    add("mulhsu", enc_r(1, 4, 3, 2, 5, 'h33), FU_MUL, MD_MULHSU, 0, 1, 1, 1, 0, 0, 0);
    add("mulhu", enc_r(1, 4, 3, 3, 5, 'h33), FU_MUL, MD_MULHU, 0, 1, 1, 1, 0, 0, 0);
    add("div", enc_r(1, 4, 3, 4, 5, 'h33), FU_DIV, MD_DIV, 0, 1, 1, 1, 0, 0, 0);
    add("divu", enc_r(1, 4, 3, 5, 5, 'h33), FU_DIV, MD_DIVU, 0, 1, 1, 1, 0, 0, 0);
    add("rem", enc_r(1, 4, 3, 6, 5, 'h33), FU_DIV, MD_REM, 0, 1, 1, 1, 0, 0, 0);
    add("remu", enc_r(1, 4, 3, 7, 5, 'h33), FU_DIV, MD_REMU, 0, 1, 1, 1, 0, 0, 0);
    add("mulw", enc_r(1, 4, 3, 0, 5, 'h3b), FU_MUL, MD_MUL, 1, 1, 1, 1, 0, 0, 0);
    add("divw", enc_r(1, 4, 3, 4, 5, 'h3b), FU_DIV, MD_DIV, 1, 1, 1, 1, 0, 0, 0);
    add("divuw", enc_r(1, 4, 3, 5, 5, 'h3b), FU_DIV, MD_DIVU, 1, 1, 1, 1, 0, 0, 0);
    add("remw", enc_r(1, 4, 3, 6, 5, 'h3b), FU_DIV, MD_REM, 1, 1, 1, 1, 0, 0, 0);
    add("remuw", enc_r(1, 4, 3, 7, 5, 'h3b), FU_DIV, MD_REMU, 1, 1, 1, 1, 0, 0, 0);

    // Loads and stores
    add_mem("lb", enc_i(-8, 3, 0, 5, 'h03), FU_LOAD, 0, 1, 0, 1, 1, -32'sd8, SIZE_B, 0, 0, 0, 0);
    add_mem("lh", enc_i(-8, 3, 1, 5, 'h03), FU_LOAD, 0, 1, 0, 1, 1, -32'sd8, SIZE_H, 0, 0, 0, 0);
    add_mem("lw", enc_i(-8, 3, 2, 5, 'h03), FU_LOAD, 0, 1, 0, 1, 1, -32'sd8, SIZE_W, 0, 0, 0, 0);
    add_mem("ld", enc_i(-8, 3, 3, 5, 'h03), FU_LOAD, 0, 1, 0, 1, 1, -32'sd8, SIZE_D, 0, 0, 0, 0);
    add_mem("lbu", enc_i(16, 3, 4, 5, 'h03), FU_LOAD, 0, 1, 0, 1, 1, 32'd16, SIZE_B, 1, 0, 0, 0);
    add_mem("lhu", enc_i(16, 3, 5, 5, 'h03), FU_LOAD, 0, 1, 0, 1, 1, 32'd16, SIZE_H, 1, 0, 0, 0);
    add_mem("lwu", enc_i(16, 3, 6, 5, 'h03), FU_LOAD, 0, 1, 0, 1, 1, 32'd16, SIZE_W, 1, 0, 0, 0);
    add_mem("sb", enc_s(20, 4, 3, 0), FU_STORE, 0, 1, 1, 0, 1, 32'd20, SIZE_B, 0, 0, 0, 0);
    add_mem("sh", enc_s(-20, 4, 3, 1), FU_STORE, 0, 1, 1, 0, 1, -32'sd20, SIZE_H, 0, 0, 0, 0);
    add_mem("sw", enc_s(2047, 4, 3, 2), FU_STORE, 0, 1, 1, 0, 1, 32'd2047, SIZE_W, 0, 0, 0, 0);
    add_mem("sd x0", enc_s(8, 0, 3, 3), FU_STORE, 0, 1, 0, 0, 1, 32'd8, SIZE_D, 0, 0, 0, 0);

    // Atomics
    add_mem("lr.w.aq", enc_amo(AMO_LR, 1, 0, 0, 3, 2, 5), FU_AMO, AMO_LR, 1, 0, 1, 0, 0, SIZE_W, 0,
            1, 0, 1);
    add_mem("sc.d.rl", enc_amo(AMO_SC, 0, 1, 4, 3, 3, 5), FU_AMO, AMO_SC, 1, 1, 1, 0, 0, SIZE_D, 0,
            0, 1, 1);
    add_mem("amoswap.w", enc_amo(AMO_SWAP, 0, 0, 4, 3, 2, 5), FU_AMO, AMO_SWAP, 1, 1, 1, 0, 0,
            SIZE_W, 0, 0, 0, 1);
    add_mem("amoadd.d.aqrl", enc_amo(AMO_ADD, 1, 1, 4, 3, 3, 5), FU_AMO, AMO_ADD, 1, 1, 1, 0, 0,
            SIZE_D, 0, 1, 1, 1);
    add_mem("amoxor.w", enc_amo(AMO_XOR, 0, 0, 4, 3, 2, 5), FU_AMO, AMO_XOR, 1, 1, 1, 0, 0, SIZE_W,
            0, 0, 0, 1);
    add_mem("amoor.d", enc_amo(AMO_OR, 0, 0, 4, 3, 3, 5), FU_AMO, AMO_OR, 1, 1, 1, 0, 0, SIZE_D, 0,
            0, 0, 1);
    add_mem("amoand.w", enc_amo(AMO_AND, 0, 0, 4, 3, 2, 5), FU_AMO, AMO_AND, 1, 1, 1, 0, 0, SIZE_W,
            0, 0, 0, 1);
    add_mem("amomin.d", enc_amo(AMO_MIN, 0, 0, 4, 3, 3, 5), FU_AMO, AMO_MIN, 1, 1, 1, 0, 0, SIZE_D,
            0, 0, 0, 1);
    add_mem("amomax.w", enc_amo(AMO_MAX, 0, 0, 4, 3, 2, 5), FU_AMO, AMO_MAX, 1, 1, 1, 0, 0, SIZE_W,
            0, 0, 0, 1);
    add_mem("amominu.d", enc_amo(AMO_MINU, 0, 0, 4, 3, 3, 5), FU_AMO, AMO_MINU, 1, 1, 1, 0, 0,
            SIZE_D, 0, 0, 0, 1);
    add_mem("amomaxu.w x0", enc_amo(AMO_MAXU, 0, 0, 4, 3, 2, 0), FU_AMO, AMO_MAXU, 1, 1, 0, 0, 0,
            SIZE_W, 0, 0, 0, 1);

    // CSR access and system operations
    add_head("csrrw", enc_i('h340, 3, 1, 5, 'h73), FU_CSR, CSR_RW, 1, 1, 32'h340);
    add_head("csrrs x0", enc_i('hc00, 0, 2, 5, 'h73), FU_CSR, CSR_RS, 0, 1, 32'hc00);
    add_head("csrrc", enc_i('h300, 3, 3, 0, 'h73), FU_CSR, CSR_RC, 1, 0, 32'h300);
    add_head("csrrwi", enc_i('h305, 17, 5, 5, 'h73), FU_CSR, CSR_RWI, 0, 1, 32'h0001_1305);
    add_head("csrrsi", enc_i('h344, 31, 6, 5, 'h73), FU_CSR, CSR_RSI, 0, 1, 32'h0001_f344);
    add_head("csrrci", enc_i('hfff, 1, 7, 5, 'h73), FU_CSR, CSR_RCI, 0, 1, 32'h0000_1fff);
    add_head("ecall", 32'h0000_0073, FU_SYSTEM, SYS_ECALL, 0, 0, 0);
    add_head("ebreak", 32'h0010_0073, FU_SYSTEM, SYS_EBREAK, 0, 0, 0);
    add_head("mret", 32'h3020_0073, FU_SYSTEM, SYS_MRET, 0, 0, 0);
    add_head("wfi", 32'h1050_0073, FU_SYSTEM, SYS_WFI, 0, 0, 0);
    add_head("fence", 32'h0ff0_000f, FU_SYSTEM, SYS_FENCE, 0, 0, 0);
    add_head("fence.i", 32'h0000_100f, FU_SYSTEM, SYS_FENCE_I, 0, 0, 0);

    // Encodings outside RV64IMA, Zicsr and Zifencei
    add_bad("zero word", 32'h0000_0000);
    add_bad("compressed", 32'h0000_4501);
    add_bad("load funct3 7", enc_i(0, 3, 7, 5, 'h03));
    add_bad("store funct3 4", enc_s(0, 4, 3, 4));
    add_bad("branch funct3 2", enc_b(8, 4, 3, 2));
    add_bad("jalr funct3 1", enc_i(0, 3, 1, 5, 'h67));
    add_bad("slli bad funct6", enc_i('h405, 3, 1, 5, 'h13));
    add_bad("srai bad funct6", enc_i('h445, 3, 5, 5, 'h13) | 32'h0400_0000);
    add_bad("slliw shamt 32", enc_i(32, 3, 1, 5, 'h1b));
    add_bad("addiw funct3 2", enc_i(0, 3, 2, 5, 'h1b));
    add_bad("sll alt", enc_r('h20, 4, 3, 1, 5, 'h33));
    add_bad("op funct7 2", enc_r(2, 4, 3, 0, 5, 'h33));
    add_bad("sltw", enc_r(0, 4, 3, 2, 5, 'h3b));
    add_bad("mulhw", enc_r(1, 4, 3, 1, 5, 'h3b));
    add_bad("amo funct5 5", enc_amo(5, 0, 0, 4, 3, 2, 5));
    add_bad("amo byte", enc_amo(AMO_ADD, 0, 0, 4, 3, 0, 5));
    add_bad("lr rs2", enc_amo(AMO_LR, 0, 0, 4, 3, 2, 5));
    add_bad("csr funct3 4", enc_i('h340, 3, 4, 5, 'h73));
    add_bad("sret", 32'h1020_0073);
    add_bad("uret", 32'h0020_0073);
    add_bad("misc-mem funct3 2", 32'h0000_200f);
    add_bad("fp load", enc_i(0, 3, 2, 5, 'h07));
    add_bad("opcode 7f", 32'hffff_ffff);

    // A fetch error wins over the decode
    add("access fault", enc_r(0, 4, 3, 0, 5, 'h33), FU_NONE, 0, 0, 0, 0, 0, 0, 0, 0);
    cases[$].exc = 1;
    cases[$].cause = EXC_INSTR_ACCESS;
    cases[$].fetch_error = 1;
  endtask

  function automatic fq_entry_t entry_of(case_t c);
    fq_entry_t e;
    e = '0;
    e.pc = {$urandom, $urandom} & ~64'h3;
    e.instr = c.instr;
    e.fetch_error = c.fetch_error;
    e.pred_taken = 1'($urandom);
    e.pred_target = {$urandom, $urandom};
    e.ftq_idx = FTQ_IDX_W'($urandom);
    e.ctrl = ctrl_kind_e'($urandom_range(0, 5));
    e.needs_ckpt = 1'($urandom);
    e.iq = iq_sel_e'($urandom_range(0, 3));
    return e;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR %s", what);
  endfunction

  // Compare one micro-op with its row and its fetch entry
  function automatic void check_uop(case_t c, fq_entry_t e, uop_t u);
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [4:0] rd;
    rs1 = c.instr[19:15];
    rs2 = c.instr[24:20];
    rd  = c.instr[11:7];
    checks++;
    if (u.exc_valid !== c.exc || (c.exc && u.exc_cause !== c.cause)) begin
      fail($sformatf("%s: exception %0b %s", c.name, u.exc_valid, u.exc_cause.name()));
    end
    if (u.fu !== c.fu) fail($sformatf("%s: fu %s", c.name, u.fu.name()));
    if (!c.exc && int'(u.op) != c.op)
      fail($sformatf("%s: op %0d, expected %0d", c.name, u.op, c.op));
    if (u.word !== c.word) fail($sformatf("%s: word %0b", c.name, u.word));
    if (u.rs1_used !== c.rs1_used || u.rs2_used !== c.rs2_used || u.rd_used !== c.rd_used) begin
      fail($sformatf("%s: used %0b%0b%0b", c.name, u.rs1_used, u.rs2_used, u.rd_used));
    end
    if ((c.rs1_used && u.rs1 !== rs1) || (c.rs2_used && u.rs2 !== rs2) || (c.rd_used && u.rd !== rd)) begin
      fail($sformatf("%s: registers %0d %0d %0d", c.name, u.rs1, u.rs2, u.rd));
    end
    if (!c.exc && (u.src1_pc !== c.src1_pc || u.src2_imm !== c.src2_imm)) begin
      fail($sformatf("%s: src1_pc %0b src2_imm %0b", c.name, u.src1_pc, u.src2_imm));
    end
    if (!c.exc && u.imm !== c.imm) fail($sformatf("%s: imm %h, expected %h", c.name, u.imm, c.imm));
    if (c.fu == FU_CSR && c.instr[14] && u.rs1 !== rs1)
      fail($sformatf("%s: zimm in rs1 %0d", c.name, u.rs1));
    if (c.is_mem && (u.mem_size !== c.size || u.mem_unsigned !== c.mem_unsigned)) begin
      fail($sformatf("%s: size %s unsigned %0b", c.name, u.mem_size.name(), u.mem_unsigned));
    end
    if (u.aq !== c.aq || u.rl !== c.rl || u.head_only !== c.head_only) begin
      fail($sformatf("%s: aq %0b rl %0b head_only %0b", c.name, u.aq, u.rl, u.head_only));
    end
    if (u.pc !== e.pc || u.instr !== e.instr || u.ctrl !== e.ctrl || u.needs_ckpt !== e.needs_ckpt
        || u.pred_taken !== e.pred_taken || u.pred_target !== e.pred_target
        || u.ftq_idx !== e.ftq_idx || u.iq !== e.iq) begin
      fail($sformatf("%s: fetch fields not carried", c.name));
    end
  endfunction

  initial begin
    int seed;
    int passed;
    int failed;
    int idx[GROUP_WIDTH];
    fq_entry_t sent[GROUP_WIDTH];
    logic [GROUP_WIDTH-1:0] sent_valid;
    logic sent_thread;
    bit flushed;
    int phase_errors;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_decode: seed %0d", seed);
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    build_table();
    $display("decode table of %0d encodings", cases.size());

    rst_n = 1'b1;
    de_entry = '0;
    de_valid = '0;
    de_thread = 1'b0;
    flush = '0;
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (rn1_valid !== '0) fail("valid out of reset");
    rst_n = 1'b1;

    // Every row once in slot order, then random groups with flushes
    phase_errors = errors;
    for (int n = 0; n < 3 * cases.size() + 600; n++) begin
      @(negedge clk);
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        idx[k] = (n < cases.size()) ? (n + k) % cases.size() : $urandom_range(0, cases.size() - 1);
        sent[k] = entry_of(cases[idx[k]]);
        de_entry[k] = sent[k];
      end
      sent_valid = (n < cases.size()) ? '1 : GROUP_WIDTH'($urandom);
      sent_thread = 1'($urandom);
      de_valid = sent_valid;
      de_thread = sent_thread;
      flush = '0;
      flushed = 0;
      if (n >= cases.size() && $urandom_range(0, 9) == 0) begin
        int t;
        t = $urandom_range(0, NUM_THREADS - 1);
        flush[t].valid = 1'b1;
        flush[t].kind = flush_kind_e'($urandom_range(0, 2));
        flushed = (t == sent_thread);
      end
      @(posedge clk);
      #1;
      if (flushed) begin
        if (rn1_valid !== '0) fail("group of a flushed thread registered");
      end else begin
        if (rn1_valid !== sent_valid)
          fail($sformatf("valid %b, expected %b", rn1_valid, sent_valid));
        if (sent_valid != '0 && rn1_thread !== sent_thread) fail("thread not carried");
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (sent_valid[k]) check_uop(cases[idx[k]], sent[k], rn1_uop[k]);
        end
      end
      if (n == cases.size() - 1) begin
        if (errors == phase_errors) passed++;
        else failed++;
        $display("encoding table: %0d checks, %0d errors", checks, errors - phase_errors);
        phase_errors = errors;
      end
    end
    if (errors == phase_errors) passed++;
    else failed++;
    $display("random groups with flushes: %0d checks, %0d errors", checks, errors - phase_errors);

    // Reset with a group in flight
    phase_errors = errors;
    @(negedge clk);
    de_valid = '1;
    de_thread = 1'b1;
    flush = '0;
    rst_n = 1'b0;
    #2;
    if (rn1_valid !== '0) fail("reset does not clear the group");
    @(negedge clk);
    rst_n = 1'b1;
    de_valid = '0;
    if (errors == phase_errors) passed++;
    else failed++;
    $display("reset: %0d errors", errors - phase_errors);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_decode failed");
    $finish;
  end

endmodule
