// Reference model self-test

module tb_ref_model;
  import bsm_pkg::*;
  import bsm_ref_pkg::*;

  localparam bit [63:0] CODE = 64'h8000_0000;
  localparam bit [63:0] DATA = 64'h8000_1000;
  localparam bit [63:0] VECTOR = 64'h8000_0100;
  localparam bit [63:0] DEVICE = 64'h1000_0000;

  int unsigned   passed;
  int unsigned   failed;
  bsm_ref_model  model;
  bsm_scoreboard board;

  // Instruction encoders
  function automatic bit [31:0] r_type(bit [6:0] funct7, bit [4:0] rs2, bit [4:0] rs1,
                                       bit [2:0] funct3, bit [4:0] rd, bit [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic bit [31:0] i_type(bit [11:0] imm, bit [4:0] rs1, bit [2:0] funct3,
                                       bit [4:0] rd, bit [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic bit [31:0] s_type(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1,
                                       bit [2:0] funct3);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], 7'h23};
  endfunction

  function automatic bit [31:0] b_type(bit [12:0] imm, bit [4:0] rs2, bit [4:0] rs1,
                                       bit [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], 7'h63};
  endfunction

  function automatic bit [31:0] j_type(bit [20:0] imm, bit [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'h6f};
  endfunction

  function automatic bit [31:0] amo(bit [4:0] funct5, bit [4:0] rs2, bit [4:0] rs1,
                                    bit [2:0] funct3, bit [4:0] rd);
    return {funct5, 2'b00, rs2, rs1, funct3, rd, 7'h2f};
  endfunction

  function automatic bit [31:0] csr(bit [11:0] addr, bit [4:0] rs1, bit [2:0] funct3, bit [4:0] rd);
    return {addr, rs1, funct3, rd, 7'h73};
  endfunction

  // Results
  function automatic void check(string name, bit [63:0] seen, bit [63:0] expected);
    if (seen === expected) begin
      passed++;
      $display("  ok   %s", name);
    end else begin
      failed++;
      $display("  FAIL %s: expected %h, seen %h", name, expected, seen);
    end
  endfunction

  function automatic void check_trap(string name, ref_step_t r, bit [5:0] cause, bit [63:0] tval);
    check({name, " traps"}, 64'(r.exc), 64'd1);
    check({name, " cause"}, 64'(r.cause), 64'(cause));
    check({name, " tval"}, r.tval, tval);
  endfunction

  // Place one instruction at the hart's pc and execute it
  function automatic ref_step_t run(int h, bit [31:0] word);
    model.write_memory(model.pc[h], 4, 64'(word));
    return model.step(h);
  endfunction

  function automatic void fresh();
    model = new();
    model.set_boot(0, CODE);
    model.set_boot(1, CODE + 64'h800);
    model.mtvec[0] = VECTOR;
  endfunction

  // Integer operations
  task automatic test_alu();
    ref_step_t r;
    $display("integer operations");
    fresh();
    model.xreg[0][1] = 64'd5;
    model.xreg[0][2] = 64'd7;
    model.xreg[0][3] = 64'hffff_ffff_ffff_ffff;
    model.xreg[0][4] = 64'h8000_0000_0000_0000;
    model.xreg[0][5] = 64'd65;
    model.xreg[0][6] = 64'h0000_0000_7fff_ffff;
    model.xreg[0][7] = 64'h0000_0000_8000_0000;
    r = run(0, r_type(7'h00, 5'd2, 5'd1, 3'd0, 5'd10, 7'h33));
    check("add", r.rd_value, 64'd12);
    r = run(0, r_type(7'h20, 5'd2, 5'd1, 3'd0, 5'd10, 7'h33));
    check("sub", r.rd_value, 64'hffff_ffff_ffff_fffe);
    r = run(0, r_type(7'h00, 5'd5, 5'd1, 3'd1, 5'd10, 7'h33));
    check("sll uses six shift bits", r.rd_value, 64'd10);
    r = run(0, r_type(7'h00, 5'd1, 5'd3, 3'd2, 5'd10, 7'h33));
    check("slt", r.rd_value, 64'd1);
    r = run(0, r_type(7'h00, 5'd1, 5'd3, 3'd3, 5'd10, 7'h33));
    check("sltu", r.rd_value, 64'd0);
    r = run(0, i_type(12'h404, 5'd4, 3'd5, 5'd10, 7'h13));
    check("srai", r.rd_value, 64'hf800_0000_0000_0000);
    r = run(0, i_type(12'h004, 5'd4, 3'd5, 5'd10, 7'h13));
    check("srli", r.rd_value, 64'h0800_0000_0000_0000);
    r = run(0, i_type(12'h03f, 5'd2, 3'd1, 5'd10, 7'h13));
    check("slli 63", r.rd_value, 64'h8000_0000_0000_0000);
    r = run(0, i_type(12'h800, 5'd1, 3'd0, 5'd10, 7'h13));
    check("addi negative", r.rd_value, 64'hffff_ffff_ffff_f805);
    r = run(0, i_type(12'hfff, 5'd1, 3'd3, 5'd10, 7'h13));
    check("sltiu against all ones", r.rd_value, 64'd1);
    r = run(0, i_type(12'h001, 5'd6, 3'd0, 5'd10, 7'h1b));
    check("addiw overflow", r.rd_value, 64'hffff_ffff_8000_0000);
    r = run(0, i_type(12'h404, 5'd7, 3'd5, 5'd10, 7'h1b));
    check("sraiw", r.rd_value, 64'hffff_ffff_f800_0000);
    r = run(0, i_type(12'h004, 5'd3, 3'd5, 5'd10, 7'h1b));
    check("srliw", r.rd_value, 64'h0000_0000_0fff_ffff);
    r = run(0, r_type(7'h00, 5'd5, 5'd1, 3'd1, 5'd10, 7'h3b));
    check("sllw uses five shift bits", r.rd_value, 64'd10);
    r = run(0, r_type(7'h20, 5'd2, 5'd1, 3'd0, 5'd10, 7'h3b));
    check("subw", r.rd_value, 64'hffff_ffff_ffff_fffe);
    r = run(0, r_type(7'h20, 5'd2, 5'd7, 3'd5, 5'd10, 7'h3b));
    check("sraw", r.rd_value, 64'hffff_ffff_ff00_0000);
    r = run(0, {20'h80000, 5'd10, 7'h37});
    check("lui", r.rd_value, 64'hffff_ffff_8000_0000);
    r = run(0, {20'h00001, 5'd10, 7'h17});
    check("auipc", r.rd_value, model.pc[0] - 64'd4 + 64'h1000);
    r = run(0, r_type(7'h00, 5'd2, 5'd1, 3'd0, 5'd0, 7'h33));
    check("x0 is not written", 64'(r.rd_we), 64'd0);
    check("x0 reads zero", model.xreg[0][0], 64'd0);
  endtask

  // Multiply and divide
  task automatic test_muldiv();
    ref_step_t r;
    $display("multiply and divide");
    fresh();
    model.xreg[0][1] = 64'hffff_ffff_ffff_ffff;
    model.xreg[0][2] = 64'd2;
    model.xreg[0][3] = 64'h8000_0000_0000_0000;
    model.xreg[0][4] = 64'd7;
    model.xreg[0][5] = 64'hffff_ffff_ffff_fff9;
    model.xreg[0][6] = 64'h0000_0000_7fff_ffff;
    model.xreg[0][7] = 64'h1234_5678_8000_0000;
    model.xreg[0][8] = 64'h1234_5678_ffff_fff9;
    r = run(0, r_type(7'h01, 5'd2, 5'd1, 3'd0, 5'd10, 7'h33));
    check("mul", r.rd_value, 64'hffff_ffff_ffff_fffe);
    r = run(0, r_type(7'h01, 5'd1, 5'd1, 3'd1, 5'd10, 7'h33));
    check("mulh -1 * -1", r.rd_value, 64'd0);
    r = run(0, r_type(7'h01, 5'd3, 5'd3, 3'd1, 5'd10, 7'h33));
    check("mulh min * min", r.rd_value, 64'h4000_0000_0000_0000);
    r = run(0, r_type(7'h01, 5'd1, 5'd1, 3'd3, 5'd10, 7'h33));
    check("mulhu max * max", r.rd_value, 64'hffff_ffff_ffff_fffe);
    r = run(0, r_type(7'h01, 5'd1, 5'd1, 3'd2, 5'd10, 7'h33));
    check("mulhsu -1 * max", r.rd_value, 64'hffff_ffff_ffff_ffff);
    r = run(0, r_type(7'h01, 5'd1, 5'd2, 3'd2, 5'd10, 7'h33));
    check("mulhsu 2 * max", r.rd_value, 64'd1);
    r = run(0, r_type(7'h01, 5'd2, 5'd6, 3'd0, 5'd10, 7'h3b));
    check("mulw", r.rd_value, 64'hffff_ffff_ffff_fffe);
    r = run(0, r_type(7'h01, 5'd0, 5'd4, 3'd4, 5'd10, 7'h33));
    check("div by zero", r.rd_value, 64'hffff_ffff_ffff_ffff);
    r = run(0, r_type(7'h01, 5'd0, 5'd4, 3'd5, 5'd10, 7'h33));
    check("divu by zero", r.rd_value, 64'hffff_ffff_ffff_ffff);
    r = run(0, r_type(7'h01, 5'd0, 5'd4, 3'd6, 5'd10, 7'h33));
    check("rem by zero", r.rd_value, 64'd7);
    r = run(0, r_type(7'h01, 5'd0, 5'd5, 3'd7, 5'd10, 7'h33));
    check("remu by zero", r.rd_value, 64'hffff_ffff_ffff_fff9);
    r = run(0, r_type(7'h01, 5'd1, 5'd3, 3'd4, 5'd10, 7'h33));
    check("div overflow", r.rd_value, 64'h8000_0000_0000_0000);
    r = run(0, r_type(7'h01, 5'd1, 5'd3, 3'd6, 5'd10, 7'h33));
    check("rem overflow", r.rd_value, 64'd0);
    r = run(0, r_type(7'h01, 5'd2, 5'd5, 3'd4, 5'd10, 7'h33));
    check("div rounds toward zero", r.rd_value, 64'hffff_ffff_ffff_fffd);
    r = run(0, r_type(7'h01, 5'd2, 5'd5, 3'd6, 5'd10, 7'h33));
    check("rem takes the dividend sign", r.rd_value, 64'hffff_ffff_ffff_ffff);
    r = run(0, r_type(7'h01, 5'd2, 5'd5, 3'd5, 5'd10, 7'h33));
    check("divu", r.rd_value, 64'h7fff_ffff_ffff_fffc);
    r = run(0, r_type(7'h01, 5'd1, 5'd7, 3'd4, 5'd10, 7'h3b));
    check("divw overflow", r.rd_value, 64'hffff_ffff_8000_0000);
    r = run(0, r_type(7'h01, 5'd1, 5'd7, 3'd6, 5'd10, 7'h3b));
    check("remw overflow", r.rd_value, 64'd0);
    r = run(0, r_type(7'h01, 5'd0, 5'd8, 3'd5, 5'd10, 7'h3b));
    check("divuw by zero", r.rd_value, 64'hffff_ffff_ffff_ffff);
    r = run(0, r_type(7'h01, 5'd0, 5'd7, 3'd7, 5'd10, 7'h3b));
    check("remuw by zero", r.rd_value, 64'hffff_ffff_8000_0000);
    r = run(0, r_type(7'h01, 5'd2, 5'd8, 3'd5, 5'd10, 7'h3b));
    check("divuw ignores the upper word", r.rd_value, 64'h0000_0000_7fff_fffc);
    r = run(0, r_type(7'h01, 5'd2, 5'd8, 3'd6, 5'd10, 7'h3b));
    check("remw", r.rd_value, 64'hffff_ffff_ffff_ffff);
    r = run(0, r_type(7'h01, 5'd0, 5'd8, 3'd4, 5'd10, 7'h3b));
    check("divw by zero", r.rd_value, 64'hffff_ffff_ffff_ffff);
  endtask

  // Loads and stores
  task automatic test_memory();
    ref_step_t r;
    $display("loads and stores");
    fresh();
    model.xreg[0][1] = DATA;
    model.xreg[0][2] = 64'h8877_6655_4433_2211;
    model.xreg[0][3] = 64'h0000_0000_0000_cdef;
    model.xreg[0][4] = 64'h0123_4567_89ab_cdef;
    model.xreg[0][5] = DEVICE;
    r = run(0, s_type(12'd0, 5'd2, 5'd1, 3'd3));
    check("sd address", r.store_addr, DATA);
    check("sd size", 64'(r.store_size), 64'(SIZE_D));
    check("sd data", r.store_data, 64'h8877_6655_4433_2211);
    r = run(0, i_type(12'd7, 5'd1, 3'd0, 5'd10, 7'h03));
    check("lb", r.rd_value, 64'hffff_ffff_ffff_ff88);
    r = run(0, i_type(12'd7, 5'd1, 3'd4, 5'd10, 7'h03));
    check("lbu", r.rd_value, 64'h88);
    r = run(0, i_type(12'd6, 5'd1, 3'd1, 5'd10, 7'h03));
    check("lh", r.rd_value, 64'hffff_ffff_ffff_8877);
    r = run(0, i_type(12'd6, 5'd1, 3'd5, 5'd10, 7'h03));
    check("lhu", r.rd_value, 64'h8877);
    r = run(0, i_type(12'd4, 5'd1, 3'd2, 5'd10, 7'h03));
    check("lw", r.rd_value, 64'hffff_ffff_8877_6655);
    r = run(0, i_type(12'd4, 5'd1, 3'd6, 5'd10, 7'h03));
    check("lwu", r.rd_value, 64'h8877_6655);
    check("lwu load address", r.load_addr, DATA + 64'd4);
    r = run(0, i_type(12'd0, 5'd1, 3'd3, 5'd10, 7'h03));
    check("ld", r.rd_value, 64'h8877_6655_4433_2211);
    r = run(0, s_type(12'd8, 5'd4, 5'd1, 3'd0));
    check("sb data", r.store_data, 64'hef);
    r = run(0, s_type(12'd10, 5'd3, 5'd1, 3'd1));
    check("sh size", 64'(r.store_size), 64'(SIZE_H));
    check("sh data", r.store_data, 64'hcdef);
    r = run(0, s_type(12'd12, 5'd4, 5'd1, 3'd2));
    check("sw data", r.store_data, 64'h89ab_cdef);
    r = run(0, i_type(12'd8, 5'd1, 3'd3, 5'd10, 7'h03));
    check("narrow stores merge", r.rd_value, 64'h89ab_cdef_cdef_00ef);
    r = run(0, i_type(12'd2, 5'd1, 3'd2, 5'd10, 7'h03));
    check_trap("misaligned lw", r, EXC_LOAD_MISALIGNED, DATA + 64'd2);
    r = run(0, i_type(12'd1, 5'd1, 3'd5, 5'd10, 7'h03));
    check_trap("misaligned lhu", r, EXC_LOAD_MISALIGNED, DATA + 64'd1);
    r = run(0, s_type(12'd4, 5'd2, 5'd1, 3'd3));
    check_trap("misaligned sd", r, EXC_STORE_MISALIGNED, DATA + 64'd4);
    check("misaligned sd leaves memory", model.read_memory(DATA + 64'd4, 4), 64'h8877_6655);
    check("trapping load leaves rd", model.xreg[0][10], 64'h89ab_cdef_cdef_00ef);
    r = run(0, i_type(12'd0, 5'd1, 3'd7, 5'd10, 7'h03));
    check_trap("load funct3 7", r, EXC_ILLEGAL, 64'(i_type(12'd0, 5'd1, 3'd7, 5'd10, 7'h03)));

    // Device region
    model.device_read(0, DEVICE + 64'd8, 64'h1122_3344_5566_7788);
    r = run(0, i_type(12'd12, 5'd5, 3'd2, 5'd10, 7'h03));
    check("device lw takes its lanes", r.rd_value, 64'h0000_0000_1122_3344);
    check("device load is marked", 64'(r.device), 64'd1);
    r = run(0, s_type(12'd0, 5'd4, 5'd5, 3'd3));
    check("device store is on the trace", 64'(r.store), 64'd1);
    check("device store is not memory", 64'(model.mem.exists(DEVICE)), 64'd0);
    model.errors_to_simulator = 1'b0;
    r = run(0, i_type(12'd0, 5'd5, 3'd3, 5'd10, 7'h03));
    check("device load without a reported read is an error", 64'(model.error_count), 64'd1);
  endtask

  // Atomics and reservations
  task automatic test_atomics();
    ref_step_t r;
    $display("atomics and reservations");
    fresh();
    model.xreg[0][1] = DATA;
    model.write_memory(DATA, 8, 64'h5555_5555_0000_0064);
    model.xreg[0][2] = 64'hffff_ffff_ffff_fff9;
    model.xreg[0][3] = 64'h0000_0000_8000_0000;
    model.xreg[0][4] = 64'd5;
    model.xreg[0][5] = 64'hffff_ffff_ffff_ffff;
    model.xreg[0][6] = 64'h0f0f_0f0f;
    model.xreg[0][7] = 64'hff00_ff00;
    model.xreg[0][8] = 64'hf;
    r = run(0, amo(AMO_ADD, 5'd2, 5'd1, 3'd2, 5'd10));
    check("amoadd.w old", r.rd_value, 64'd100);
    check("amoadd.w new", model.read_memory(DATA, 4), 64'd93);
    check("amoadd.w keeps the upper word", model.read_memory(DATA + 64'd4, 4), 64'h5555_5555);
    r = run(0, amo(AMO_SWAP, 5'd3, 5'd1, 3'd2, 5'd10));
    check("amoswap.w old", r.rd_value, 64'd93);
    r = run(0, amo(AMO_MIN, 5'd4, 5'd1, 3'd2, 5'd10));
    check("amomin.w old is sign extended", r.rd_value, 64'hffff_ffff_8000_0000);
    check("amomin.w keeps the negative", model.read_memory(DATA, 4), 64'h8000_0000);
    r = run(0, amo(AMO_MINU, 5'd4, 5'd1, 3'd2, 5'd10));
    check("amominu.w", model.read_memory(DATA, 4), 64'd5);
    r = run(0, amo(AMO_MAX, 5'd5, 5'd1, 3'd2, 5'd10));
    check("amomax.w", model.read_memory(DATA, 4), 64'd5);
    r = run(0, amo(AMO_MAXU, 5'd5, 5'd1, 3'd2, 5'd10));
    check("amomaxu.w", model.read_memory(DATA, 4), 64'hffff_ffff);
    r = run(0, amo(AMO_XOR, 5'd6, 5'd1, 3'd2, 5'd10));
    check("amoxor.w old", r.rd_value, 64'hffff_ffff_ffff_ffff);
    check("amoxor.w new", model.read_memory(DATA, 4), 64'hf0f0_f0f0);
    r = run(0, amo(AMO_AND, 5'd7, 5'd1, 3'd2, 5'd10));
    check("amoand.w new", model.read_memory(DATA, 4), 64'hf000_f000);
    r = run(0, amo(AMO_OR, 5'd8, 5'd1, 3'd2, 5'd10));
    check("amoor.w old", r.rd_value, 64'hffff_ffff_f000_f000);
    check("amoor.w new", model.read_memory(DATA, 4), 64'hf000_f00f);
    model.write_memory(DATA + 64'd8, 8, 64'h8000_0000_0000_0000);
    model.xreg[0][9] = DATA + 64'd8;
    model.xreg[0][11] = 64'd1;
    r = run(0, amo(AMO_MAX, 5'd11, 5'd9, 3'd3, 5'd10));
    check("amomax.d old", r.rd_value, 64'h8000_0000_0000_0000);
    check("amomax.d new", model.read_memory(DATA + 64'd8, 8), 64'd1);
    r = run(0, amo(AMO_ADD, 5'd5, 5'd9, 3'd3, 5'd10));
    check("amoadd.d wraps", model.read_memory(DATA + 64'd8, 8), 64'd0);
    model.xreg[0][16] = DATA + 64'd4;
    r = run(0, amo(AMO_ADD, 5'd5, 5'd16, 3'd3, 5'd10));
    check_trap("amoadd.d at a word", r, EXC_STORE_MISALIGNED, DATA + 64'd4);

    // LR and SC on hart 0
    model.write_memory(DATA + 64'd16, 8, 64'h1111_2222_3333_4444);
    model.xreg[0][12] = DATA + 64'd16;
    model.xreg[0][13] = 64'h0123_4567_89ab_cdef;
    r = run(0, amo(AMO_LR, 5'd0, 5'd12, 3'd3, 5'd10));
    check("lr.d", r.rd_value, 64'h1111_2222_3333_4444);
    r = run(0, amo(AMO_SC, 5'd13, 5'd12, 3'd3, 5'd10));
    check("sc.d succeeds", r.rd_value, 64'd0);
    check("sc.d writes", model.read_memory(DATA + 64'd16, 8), 64'h0123_4567_89ab_cdef);
    r = run(0, amo(AMO_SC, 5'd5, 5'd12, 3'd3, 5'd10));
    check("second sc.d fails", r.rd_value, 64'd1);
    check("failed sc.d does not write", model.read_memory(DATA + 64'd16, 8),
          64'h0123_4567_89ab_cdef);
    check("failed sc.d is no store", 64'(r.store), 64'd0);
    r = run(0, amo(AMO_LR, 5'd0, 5'd12, 3'd2, 5'd10));
    check("lr.w sign extends", r.rd_value, 64'hffff_ffff_89ab_cdef);
    model.xreg[0][14] = DATA + 64'd20;
    r = run(0, amo(AMO_SC, 5'd4, 5'd14, 3'd2, 5'd10));
    check("sc.w in the reserved doubleword succeeds", r.rd_value, 64'd0);
    r = run(0, amo(AMO_LR, 5'd0, 5'd12, 3'd3, 5'd10));
    model.take_trap(0, 1'b0, EXC_ECALL_M, 64'd0);
    model.pc[0] = CODE + 64'h200;
    r = run(0, amo(AMO_SC, 5'd4, 5'd12, 3'd3, 5'd10));
    check("a trap clears the reservation", r.rd_value, 64'd1);
    r = run(0, amo(AMO_LR, 5'd0, 5'd12, 3'd3, 5'd10));
    model.xreg[1][1] = DATA + 64'd20;
    r = run(1, s_type(12'd0, 5'd0, 5'd1, 3'd2));
    r = run(0, amo(AMO_SC, 5'd4, 5'd12, 3'd3, 5'd10));
    check("a store of the other hart clears the reservation", r.rd_value, 64'd1);
    r = run(0, amo(AMO_LR, 5'd0, 5'd12, 3'd3, 5'd10));
    r = run(0, s_type(12'd0, 5'd0, 5'd12, 3'd3));
    r = run(0, amo(AMO_SC, 5'd4, 5'd12, 3'd3, 5'd10));
    check("a store of the same hart keeps the reservation", r.rd_value, 64'd0);
    r = run(0, amo(AMO_LR, 5'd0, 5'd14, 3'd3, 5'd10));
    check_trap("misaligned lr.d", r, EXC_LOAD_MISALIGNED, DATA + 64'd20);
    model.xreg[0][15] = DATA + 64'd2;
    r = run(0, amo(AMO_SC, 5'd4, 5'd15, 3'd2, 5'd10));
    check_trap("misaligned sc.w", r, EXC_STORE_MISALIGNED, DATA + 64'd2);
    r = run(0, amo(AMO_LR, 5'd4, 5'd12, 3'd3, 5'd10));
    check_trap("lr with rs2", r, EXC_ILLEGAL, 64'(amo(AMO_LR, 5'd4, 5'd12, 3'd3, 5'd10)));
    r = run(0, amo(5'b00101, 5'd4, 5'd12, 3'd3, 5'd10));
    check("unknown amo function is illegal", 64'(r.cause), 64'(EXC_ILLEGAL));
  endtask

  // Control transfers
  task automatic test_jumps();
    ref_step_t r;
    $display("jumps and branches");
    fresh();
    r = run(0, j_type(21'd2, 5'd1));
    check_trap("jal to a halfword", r, EXC_INSTR_MISALIGNED, CODE + 64'd2);
    check("misaligned jal leaves the link", model.xreg[0][1], 64'd0);
    r = run(0, j_type(21'd16, 5'd1));
    check("jal link", r.rd_value, CODE + 64'd4);
    check("jal target", model.pc[0], CODE + 64'd16);
    model.xreg[0][2] = CODE + 64'h41;
    r = run(0, i_type(12'd0, 5'd2, 3'd0, 5'd2, 7'h67));
    check("jalr clears bit 0", model.pc[0], CODE + 64'h40);
    check("jalr link with rd equal to rs1", model.xreg[0][2], CODE + 64'd20);
    model.xreg[0][3] = CODE + 64'h102;
    r = run(0, i_type(12'd0, 5'd3, 3'd0, 5'd1, 7'h67));
    check_trap("jalr to a halfword", r, EXC_INSTR_MISALIGNED, CODE + 64'h102);
    r = run(0, i_type(12'd0, 5'd3, 3'd1, 5'd1, 7'h67));
    check("jalr funct3 1 is illegal", 64'(r.cause), 64'(EXC_ILLEGAL));
    r = run(0, b_type(13'd6, 5'd0, 5'd0, 3'd0));
    check_trap("taken beq to a halfword", r, EXC_INSTR_MISALIGNED, CODE + 64'h46);
    r = run(0, b_type(13'd6, 5'd0, 5'd0, 3'd1));
    check("untaken bne to a halfword retires", model.pc[0], CODE + 64'h44);
    model.xreg[0][4] = 64'hffff_ffff_ffff_ffff;
    model.xreg[0][5] = 64'd1;
    r = run(0, b_type(13'h1ff8, 5'd5, 5'd4, 3'd4));
    check("blt backwards", model.pc[0], CODE + 64'h3c);
    r = run(0, b_type(13'd8, 5'd5, 5'd4, 3'd6));
    check("bltu not taken", model.pc[0], CODE + 64'h40);
    r = run(0, b_type(13'd8, 5'd5, 5'd4, 3'd7));
    check("bgeu taken", model.pc[0], CODE + 64'h48);
    r = run(0, b_type(13'd8, 5'd5, 5'd4, 3'd2));
    check("branch funct3 2 is illegal", 64'(r.cause), 64'(EXC_ILLEGAL));
  endtask

  // CSRs, traps and privilege
  task automatic test_system();
    ref_step_t r;
    bit [31:0] word;
    bit unpredictable;
    bit [11:0] zero_csrs[4];
    bit [11:0] hpm_csrs[4];
    zero_csrs = '{ADDR_MVENDORID, ADDR_MARCHID, ADDR_MIMPID, ADDR_MCONFIGPTR};
    hpm_csrs = '{ADDR_MHPMCOUNTER3, ADDR_MHPMCOUNTER31, ADDR_MHPMEVENT3, ADDR_MHPMEVENT31};
    $display("csrs, traps and privilege");
    fresh();
    model.xreg[0][1] = 64'hffff_ffff_ffff_ffff;
    r = run(0, csr(ADDR_MISA, 5'd0, 3'd2, 5'd10));
    check("misa", r.rd_value, 64'h8000_0000_0010_1101);
    r = run(0, csr(ADDR_MISA, 5'd1, 3'd1, 5'd10));
    check("misa write is legal", 64'(r.exc), 64'd0);
    check("misa ignores writes", model.csr_read(0, ADDR_MISA, unpredictable),
          64'h8000_0000_0010_1101);
    r = run(0, csr(ADDR_MSTATUS, 5'd1, 3'd1, 5'd10));
    check("mstatus reset value", r.rd_value, 64'h0000_0002_0000_0000);
    r = run(0, csr(ADDR_MSTATUS, 5'd0, 3'd2, 5'd10));
    check("mstatus keeps MIE MPIE MPP MPRV TW", r.rd_value, 64'h0000_0002_0022_1888);
    model.xreg[0][2] = 64'h800;
    r = run(0, csr(ADDR_MSTATUS, 5'd2, 3'd1, 5'd0));
    check("mstatus MPP 2 becomes U", model.mstatus[0], 64'h0000_0002_0000_0000);
    r = run(0, csr(ADDR_MIE, 5'd1, 3'd1, 5'd0));
    check("mie writable bits", model.mie[0], 64'h888);
    model.xreg[0][3] = VECTOR | 64'd3;
    r = run(0, csr(ADDR_MTVEC, 5'd3, 3'd1, 5'd0));
    check("mtvec clears bit 1", model.mtvec[0], VECTOR | 64'd1);
    model.xreg[0][4] = CODE + 64'd3;
    r = run(0, csr(ADDR_MEPC, 5'd4, 3'd1, 5'd0));
    check("mepc is word aligned", model.mepc[0], CODE);
    r = run(0, csr(ADDR_MCOUNTEREN, 5'd1, 3'd1, 5'd0));
    check("mcounteren has CY and IR", model.mcounteren[0], 64'd5);
    r = run(0, csr(ADDR_MENVCFG, 5'd1, 3'd1, 5'd10));
    check("menvcfg reset value", r.rd_value, 64'd0);
    r = run(0, csr(ADDR_MENVCFG, 5'd0, 3'd2, 5'd10));
    check("menvcfg keeps FIOM only", r.rd_value, 64'd1);
    r = run(0, csr(ADDR_MENVCFG, 5'd1, 3'd3, 5'd10));
    check("menvcfg FIOM clears", model.menvcfg[0], 64'd0);

    // Performance counters
    foreach (hpm_csrs[i]) begin
      r = run(0, csr(hpm_csrs[i], 5'd1, 3'd1, 5'd10));
      check($sformatf("csr %h write is legal", hpm_csrs[i]), 64'(r.exc), 64'd0);
      r = run(0, csr(hpm_csrs[i], 5'd0, 3'd2, 5'd10));
      check($sformatf("csr %h reads zero after a write", hpm_csrs[i]), r.rd_value, 64'd0);
      check($sformatf("csr %h read is exact", hpm_csrs[i]), 64'(r.unpredictable), 64'd0);
    end
    r = run(0, csr(ADDR_HPMCOUNTER3, 5'd0, 3'd2, 5'd10));
    check("hpmcounter3 reads zero in M", r.rd_value, 64'd0);
    r = run(0, csr(ADDR_HPMCOUNTER31, 5'd0, 3'd2, 5'd10));
    check("hpmcounter31 reads zero in M", r.rd_value, 64'd0);
    word = csr(ADDR_HPMCOUNTER3, 5'd1, 3'd1, 5'd0);
    r = run(0, word);
    check_trap("write to hpmcounter3", r, EXC_ILLEGAL, 64'(word));
    word = csr(12'h322, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("csr 322 below mhpmevent3", r, EXC_ILLEGAL, 64'(word));
    word = csr(12'hb20, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("csr b20 above mhpmcounter31", r, EXC_ILLEGAL, 64'(word));
    word = csr(12'hc20, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("csr c20 above hpmcounter31", r, EXC_ILLEGAL, 64'(word));
    r = run(0, csr(ADDR_MSCRATCH, 5'd31, 3'd5, 5'd10));
    r = run(0, csr(ADDR_MSCRATCH, 5'd2, 3'd7, 5'd10));
    check("csrrwi then csrrci", model.mscratch[0], 64'd29);
    r = run(0, csr(ADDR_MHARTID, 5'd0, 3'd2, 5'd10));
    check("mhartid of hart 0", r.rd_value, 64'd0);
    r = run(1, csr(ADDR_MHARTID, 5'd0, 3'd2, 5'd10));
    check("mhartid of hart 1", r.rd_value, 64'd1);
    foreach (zero_csrs[i]) begin
      r = run(0, csr(zero_csrs[i], 5'd0, 3'd2, 5'd10));
      check($sformatf("csr %h reads zero", zero_csrs[i]), r.rd_value, 64'd0);
    end
    word = csr(ADDR_MHARTID, 5'd1, 3'd1, 5'd0);
    r = run(0, word);
    check_trap("write to mhartid", r, EXC_ILLEGAL, 64'(word));
    word = csr(ADDR_MVENDORID, 5'd1, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("csrrs to mvendorid with rs1", r, EXC_ILLEGAL, 64'(word));
    r = run(0, csr(ADDR_MVENDORID, 5'd0, 3'd6, 5'd10));
    check("csrrsi to mvendorid with zimm 0 is legal", 64'(r.exc), 64'd0);
    word = csr(12'hc01, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("time is not implemented", r, EXC_ILLEGAL, 64'(word));
    word = csr(12'h302, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("medeleg is not implemented", r, EXC_ILLEGAL, 64'(word));
    r = run(0, csr(ADDR_MCYCLE, 5'd0, 3'd2, 5'd10));
    check("mcycle read is marked unpredictable", 64'(r.unpredictable), 64'd1);

    // Counters
    model.xreg[0][5] = 64'd100;
    r = run(0, csr(ADDR_MINSTRET, 5'd5, 3'd1, 5'd10));
    r = run(0, csr(ADDR_MINSTRET, 5'd0, 3'd2, 5'd10));
    check("minstret write replaces the increment", r.rd_value, 64'd100);
    r = run(0, csr(ADDR_INSTRET, 5'd0, 3'd2, 5'd10));
    check("instret counts", r.rd_value, 64'd101);
    r = run(0, csr(ADDR_MCOUNTINHIBIT, 5'd4, 3'd5, 5'd0));
    r = run(0, 32'h0000_0013);
    r = run(0, csr(ADDR_MCOUNTINHIBIT, 5'd0, 3'd5, 5'd0));
    r = run(0, csr(ADDR_MINSTRET, 5'd0, 3'd2, 5'd10));
    check("mcountinhibit stops minstret", r.rd_value, 64'd103);
    model.minstret[0] = 64'd0;

    // Exceptions and trap entry
    model.mtvec[0] = VECTOR;
    model.mstatus[0][MSTATUS_MIE] = 1'b1;
    r = run(0, INSTR_ECALL);
    check_trap("ecall in M", r, EXC_ECALL_M, 64'd0);
    check("trapping instruction does not count", model.minstret[0], 64'd0);
    model.take_trap(0, 1'b0, r.cause, r.tval);
    check("trap vector", model.pc[0], VECTOR);
    check("mepc", model.mepc[0], r.pc);
    check("mcause", model.mcause[0], 64'd11);
    check("mstatus after trap", model.mstatus[0], 64'h0000_0002_0000_1880);
    r = run(0, INSTR_EBREAK);
    check_trap("ebreak", r, EXC_BREAKPOINT, VECTOR);
    r = run(0, 32'h0000_0000);
    check_trap("all-zero word", r, EXC_ILLEGAL, 64'd0);
    r = run(0, 32'hffff_ffff);
    check_trap("all-ones word", r, EXC_ILLEGAL, 64'hffff_ffff);
    r = run(0, 32'h1020_0073);
    check_trap("sret", r, EXC_ILLEGAL, 64'h1020_0073);
    r = run(0, i_type(12'd0, 5'd0, 3'd2, 5'd0, 7'h0f));
    check("misc-mem funct3 2 is illegal", 64'(r.cause), 64'(EXC_ILLEGAL));
    r = run(0, i_type(12'd0, 5'd0, 3'd1, 5'd0, 7'h0f));
    check("fence.i retires", 64'(r.exc), 64'd0);
    r = run(0, INSTR_WFI);
    check("wfi in M retires", 64'(r.wfi), 64'd1);
    model.mstatus[0][MSTATUS_TW] = 1'b1;
    r = run(0, INSTR_WFI);
    check("wfi in M with TW retires", 64'(r.wfi), 64'd1);

    // mret to M keeps MPRV
    model.mepc[0] = CODE + 64'h200;
    model.mstatus[0][MSTATUS_MPP_LO+:2] = 2'b11;
    model.mstatus[0][MSTATUS_MPRV] = 1'b1;
    r = run(0, INSTR_MRET);
    check("mret to M", 64'(model.priv_m[0]), 64'd1);
    check("mret to M keeps MPRV", 64'(model.mstatus[0][MSTATUS_MPRV]), 64'd1);

    // Return to U mode, which clears MPRV
    model.mepc[0] = CODE + 64'h300;
    model.mstatus[0][MSTATUS_MPP_LO+:2] = 2'b00;
    model.mstatus[0][MSTATUS_MPIE] = 1'b1;
    model.mstatus[0][MSTATUS_MPRV] = 1'b1;
    model.mstatus[0][MSTATUS_TW] = 1'b0;
    r = run(0, INSTR_MRET);
    check("mret target", model.pc[0], CODE + 64'h300);
    check("mret to U", 64'(model.priv_m[0]), 64'd0);
    check("mstatus after mret", model.mstatus[0], 64'h0000_0002_0000_0088);
    r = run(0, INSTR_ECALL);
    check_trap("ecall in U", r, EXC_ECALL_U, 64'd0);
    r = run(0, INSTR_MRET);
    check_trap("mret in U", r, EXC_ILLEGAL, 64'(INSTR_MRET));
    r = run(0, INSTR_WFI);
    check("wfi in U with TW 0 retires", 64'(r.exc), 64'd0);
    check("wfi in U with TW 0 waits", 64'(r.wfi), 64'd1);
    model.mstatus[0][MSTATUS_TW] = 1'b1;
    r = run(0, INSTR_WFI);
    check_trap("wfi in U with TW 1", r, EXC_ILLEGAL, 64'(INSTR_WFI));
    model.mstatus[0][MSTATUS_TW] = 1'b0;
    word = csr(ADDR_MSCRATCH, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("mscratch in U", r, EXC_ILLEGAL, 64'(word));
    word = csr(ADDR_MENVCFG, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("menvcfg in U", r, EXC_ILLEGAL, 64'(word));
    word = csr(ADDR_MHPMCOUNTER3, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("mhpmcounter3 in U", r, EXC_ILLEGAL, 64'(word));
    word = csr(ADDR_MHPMEVENT31, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("mhpmevent31 in U", r, EXC_ILLEGAL, 64'(word));
    model.mcounteren[0] = 64'd5;
    word = csr(ADDR_HPMCOUNTER3, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("hpmcounter3 in U", r, EXC_ILLEGAL, 64'(word));
    word = csr(ADDR_HPMCOUNTER31, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("hpmcounter31 in U", r, EXC_ILLEGAL, 64'(word));
    model.mcounteren[0] = 64'd4;
    word = csr(ADDR_CYCLE, 5'd0, 3'd2, 5'd10);
    r = run(0, word);
    check_trap("cycle in U without CY", r, EXC_ILLEGAL, 64'(word));
    r = run(0, csr(ADDR_INSTRET, 5'd0, 3'd2, 5'd10));
    check("instret in U with IR", r.rd_value, 64'd6);
    word = csr(ADDR_INSTRET, 5'd1, 3'd1, 5'd0);
    r = run(0, word);
    check_trap("instret is read-only", r, EXC_ILLEGAL, 64'(word));
    model.take_trap(0, 1'b0, r.cause, r.tval);
    check("trap from U sets MPP to U", 64'(model.mstatus[0][MSTATUS_MPP_LO+:2]), 64'd0);
    check("trap from U enters M", 64'(model.priv_m[0]), 64'd1);

    // Vectored interrupts
    model.mtvec[0] = VECTOR | 64'd1;
    model.take_trap(0, 1'b1, IRQ_M_TIMER, 64'd0);
    check("vectored timer interrupt", model.pc[0], VECTOR + 64'd28);
    check("interrupt mcause", model.mcause[0], 64'h8000_0000_0000_0007);
    model.take_trap(0, 1'b0, EXC_ILLEGAL, 64'd0);
    check("vectored mtvec sends exceptions to base", model.pc[0], VECTOR);

    // Redundant mode copies hart 0 into hart 1, a restart resets hart 1
    model.menvcfg[0] = 64'd1;
    model.mstatus[0][MSTATUS_TW] = 1'b1;
    model.mstatus[0][MSTATUS_MPRV] = 1'b1;
    model.copy_hart(0, 1);
    check("copy takes menvcfg", model.menvcfg[1], 64'd1);
    check("copy takes mstatus", model.mstatus[1], model.mstatus[0]);
    model.set_boot(1, CODE + 64'h800);
    check("restart clears menvcfg", model.menvcfg[1], 64'd0);
    check("restart clears mstatus", model.mstatus[1], 64'h0000_0002_0000_0000);
  endtask

  // Scoreboard checks against hand-written traces
  function automatic commit_trace_t commit(int h, bit [63:0] pc, bit [31:0] instr, bit rd_we,
                                           bit [4:0] rd, bit [63:0] value);
    commit_trace_t c;
    c = '0;
    c.valid = 1'b1;
    c.thread = 1'(h);
    c.pc = pc;
    c.instr = instr;
    c.rd_we = rd_we;
    c.rd = rd;
    c.rd_value = value;
    return c;
  endfunction

  function automatic trap_trace_t trap(int h, bit is_interrupt, bit [5:0] cause, bit [63:0] epc,
                                       bit [63:0] tval);
    trap_trace_t t;
    t = '0;
    t.valid = 1'b1;
    t.thread = 1'(h);
    t.is_interrupt = is_interrupt;
    t.cause = cause;
    t.epc = epc;
    t.tval = tval;
    return t;
  endfunction

  task automatic expect_errors(string name, int unsigned errors_before, int unsigned added);
    check(name, 64'(board.errors() - errors_before), 64'(added));
  endtask

  task automatic test_scoreboard();
    commit_trace_t c;
    int unsigned errors_before;
    bit [31:0] addi;
    bit [31:0] store_half;
    $display("scoreboard");
    board = new();
    board.model.errors_to_simulator = 1'b0;
    board.set_boot(0, CODE);
    board.set_boot(1, CODE);
    addi = i_type(12'd5, 5'd0, 3'd0, 5'd1, 7'h13);
    store_half = s_type(12'd2, 5'd1, 5'd2, 3'd1);
    board.model.write_memory(CODE, 4, 64'(addi));
    board.model.write_memory(CODE + 64'd4, 4, 64'(addi));
    board.model.write_memory(CODE + 64'd8, 4, 64'(store_half));
    board.model.write_memory(CODE + 64'd12, 4, 64'(store_half));
    board.model.write_memory(CODE + 64'd16, 4, 64'(INSTR_ECALL));
    board.model.write_memory(CODE + 64'd20, 4, 64'(csr(ADDR_MIP, 5'd0, 3'd2, 5'd3)));
    board.model.write_memory(CODE + 64'd24, 4, 64'(csr(ADDR_MIP, 5'd0, 3'd2, 5'd3)));
    board.model.write_memory(CODE + 64'd28, 4, 64'(csr(ADDR_MCYCLE, 5'd0, 3'd2, 5'd3)));
    board.model.xreg[0][2] = DATA;
    board.model.xreg[1][2] = DATA;
    board.model.mtvec[0] = VECTOR;

    errors_before = board.errors();
    board.check_commit(commit(0, CODE, addi, 1'b1, 5'd1, 64'd5));
    expect_errors("matching commit", errors_before, 0);

    errors_before = board.errors();
    board.check_commit(commit(1, CODE, addi, 1'b1, 5'd1, 64'd6));
    expect_errors("wrong rd value", errors_before, 1);

    errors_before = board.errors();
    board.check_commit(commit(0, CODE + 64'd8, store_half, 1'b0, 5'd0, 64'd0));
    expect_errors("commit out of order and store missing", errors_before, 2);

    errors_before = board.errors();
    c = commit(0, CODE + 64'd12, store_half, 1'b0, 5'd0, 64'd0);
    c.store = 1'b1;
    c.store_addr = DATA + 64'd2;
    c.store_size = SIZE_H;
    c.store_data = 64'h0000_0000_0005_0000;
    board.check_commit(c);
    expect_errors("store data in byte lanes", errors_before, 0);

    errors_before = board.errors();
    board.model.pc[1] = CODE + 64'd8;
    c = commit(1, CODE + 64'd8, store_half, 1'b0, 5'd0, 64'd0);
    c.store = 1'b1;
    c.store_addr = DATA + 64'd2;
    c.store_size = SIZE_H;
    c.store_data = 64'h0000_0000_0000_0007;
    board.check_commit(c);
    expect_errors("wrong store data", errors_before, 1);

    errors_before = board.errors();
    board.check_trap(trap(0, 1'b0, EXC_ECALL_M, CODE + 64'd16, 64'd0));
    expect_errors("matching exception", errors_before, 0);
    check("exception moves to the vector", board.model.pc[0], VECTOR);

    errors_before = board.errors();
    board.model.pc[1] = CODE + 64'd16;
    board.check_trap(trap(1, 1'b0, EXC_ECALL_M, CODE + 64'd16, 64'd4));
    expect_errors("wrong exception tval", errors_before, 1);

    errors_before = board.errors();
    board.model.pc[1] = CODE + 64'd16;
    board.check_trap(trap(1, 1'b0, EXC_LOAD_ACCESS, CODE + 64'd16, DATA));
    expect_errors("unexpected access fault", errors_before, 1);

    // Interrupt lines and mip
    board.model.pc[0] = CODE + 64'd20;
    board.set_irq(0, 1'b1, 1'b0, 1'b0);
    errors_before = board.errors();
    board.check_commit(commit(0, CODE + 64'd20, csr(ADDR_MIP, 5'd0, 3'd2, 5'd3), 1'b1, 5'd3, 64'd0
                       ));
    expect_errors("mip read while a line changes is taken from the design", errors_before, 0);
    for (int i = 0; i < 10; i++) board.clock_tick();
    errors_before = board.errors();
    board.check_commit(commit(0, CODE + 64'd24, csr(ADDR_MIP, 5'd0, 3'd2, 5'd3), 1'b1, 5'd3, 64'd0
                       ));
    expect_errors("stable mip read is predicted", errors_before, 1);
    errors_before = board.errors();
    board.check_commit(commit(
                       0, CODE + 64'd28, csr(ADDR_MCYCLE, 5'd0, 3'd2, 5'd3), 1'b1, 5'd3, 64'd1234));
    expect_errors("mcycle read is taken from the design", errors_before, 0);
    check("mcycle value is adopted", board.model.xreg[0][3], 64'd1234);

    errors_before = board.errors();
    board.check_trap(trap(0, 1'b1, IRQ_M_TIMER, CODE + 64'd32, 64'd0));
    expect_errors("interrupt while disabled", errors_before, 1);

    board.model.pc[0] = CODE + 64'd32;
    board.model.mie[0] = 64'h888;
    board.model.mstatus[0][MSTATUS_MIE] = 1'b1;
    errors_before = board.errors();
    board.check_trap(trap(0, 1'b1, IRQ_M_TIMER, CODE + 64'd32, 64'd0));
    expect_errors("enabled pending interrupt", errors_before, 0);
    check("interrupt mepc", board.model.mepc[0], CODE + 64'd32);

    board.model.pc[0] = CODE + 64'd32;
    board.model.mstatus[0][MSTATUS_MIE] = 1'b1;
    board.set_irq(0, 1'b1, 1'b1, 1'b0);
    for (int i = 0; i < 10; i++) board.clock_tick();
    errors_before = board.errors();
    board.check_trap(trap(0, 1'b1, IRQ_M_TIMER, CODE + 64'd32, 64'd0));
    expect_errors("timer taken ahead of software", errors_before, 1);

    board.model.pc[0] = CODE + 64'd32;
    board.model.mstatus[0][MSTATUS_MIE] = 1'b1;
    board.set_irq(0, 1'b0, 1'b0, 1'b0);
    for (int i = 0; i < 10; i++) board.clock_tick();
    errors_before = board.errors();
    board.check_trap(trap(0, 1'b1, IRQ_M_EXTERNAL, CODE + 64'd32, 64'd0));
    expect_errors("interrupt with its line low", errors_before, 1);

    check("commit count of hart 0", 64'(board.commits(0)), 64'd6);
    board.final_report();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    test_alu();
    test_muldiv();
    test_memory();
    test_atomics();
    test_jumps();
    test_system();
    test_scoreboard();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("reference model self-test failed");
    $finish;
  end

endmodule
