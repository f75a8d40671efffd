// Execute unit testbench

module tb_execute;
  import bsm_pkg::*;

  localparam int unsigned ALU_OPS = 3000;
  localparam int unsigned BRANCH_OPS = 3000;
  localparam int unsigned CSR_OPS = 400;
  localparam int unsigned MULDIV_OPS = 1500;
  localparam int unsigned MD_READ_CYCLES = 2;
  localparam int unsigned DIV_LATENCY = 66;
  localparam int unsigned DIV_WORD_LATENCY = 34;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  logic                          clk;
  logic                          rst_n;
  exec_t                         alu_exec;
  exec_t                         md_exec;
  flush_t      [NUM_THREADS-1:0] flush;
  br_clear_t   [            1:0] br_clear;
  wb_t                           alu_wb;
  complete_t                     alu_complete;
  br_resolve_t                   alu_resolve;
  csr_access_t                   csr_access;
  csr_result_t                   csr_result;
  logic                          mul_ready;
  logic                          div_ready;
  wakeup_t                       md_wakeup;
  wb_t                           md_wb;
  complete_t                     md_complete;

  int unsigned                   passed;
  int unsigned                   failed;
  int unsigned                   errors;
  int unsigned                   cycle;
  int unsigned                   seed;

  bsm_alu #(
      .CSR_PORT(1'b1)
  ) u_alu (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .exec_i      (alu_exec),
      .flush_i     ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .br_clear_i  ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .wb_o        (alu_wb),
      .complete_o  (alu_complete),
      .resolve_o   (alu_resolve),
      .csr_access_o(csr_access),
      .csr_result_i(csr_result)
  );

  bsm_muldiv u_muldiv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .exec_i     (md_exec),
      .flush_i    ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .br_clear_i ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .mul_ready_o(mul_ready),
      .div_ready_o(div_ready),
      .wakeup_o   (md_wakeup),
      .wb_o       (md_wb),
      .complete_o (md_complete)
  );

  // Register read and bypass
  issue_t [NUM_ISSUE_PORTS-1:0]             bp_issue;
  logic   [    NUM_RF_READ-1:0][PREG_W-1:0] bp_raddr;
  logic   [    NUM_RF_READ-1:0][  XLEN-1:0] bp_rdata;
  wb_t    [   NUM_WB_PORTS-1:0]             bp_wb;
  exec_t  [NUM_ISSUE_PORTS-1:0]             bp_exec;

  bsm_regfile u_regfile (
      .clk_i  (clk),
      .raddr_i(bp_raddr),
      .rdata_o(bp_rdata),
      .write_i(bp_wb)
  );

  bsm_bypass u_bypass (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .issue_rf_i (bp_issue),
      .rf_raddr_o (bp_raddr),
      .rf_rdata_i (bp_rdata),
      .wb_i       (bp_wb),
      .flush_i    ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .br_clear_i ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .cancel_ex_i('0),
      .exec_o     (bp_exec)
  );

  // Queue A, register file, bypass and ALU 0 wired as in the core
  localparam int unsigned CHAIN_OPS = 40;

  iq_write_t   [    GROUP_WIDTH-1:0]               chain_write;
  logic        [    NUM_THREADS-1:0][IQ_CNT_W-1:0] chain_count;
  wakeup_t     [     NUM_WAKEUP-1:0]               chain_wakeup_in;
  wakeup_t     [  NUM_IQ_WAKEUP-1:0]               chain_wakeup;
  issue_t      [                1:0]               chain_issue;
  logic        [                1:0]               chain_cancel;
  issue_t      [NUM_ISSUE_PORTS-1:0]               chain_issue_rf;
  logic        [    NUM_RF_READ-1:0][  PREG_W-1:0] chain_raddr;
  logic        [    NUM_RF_READ-1:0][    XLEN-1:0] chain_rdata;
  wb_t         [   NUM_WB_PORTS-1:0]               chain_wb;
  exec_t       [NUM_ISSUE_PORTS-1:0]               chain_exec;
  wb_t                                             chain_alu_wb;
  complete_t                                       chain_complete;
  br_resolve_t                                     chain_resolve;
  csr_access_t                                     chain_csr;
  err_t                                            chain_err;

  always_comb begin
    chain_wakeup_in = '0;
    chain_wakeup_in[0] = chain_wakeup[0];
    chain_wakeup_in[1] = chain_wakeup[1];
    chain_issue_rf = '0;
    chain_issue_rf[0] = chain_issue[0];
    chain_wb = '0;
    chain_wb[0] = chain_alu_wb;
  end

  bsm_issue_queue #(
      .QUEUE(IQ_A)
  ) u_chain_iq (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (CFG_SPLIT_BOTH),
      .write_i       (chain_write),
      .count_o       (chain_count),
      .wakeup_i      (chain_wakeup_in),
      .load_confirm_i('0),
      .wakeup_o      (chain_wakeup),
      .issue_o       (chain_issue),
      .cancel_o      (chain_cancel),
      .port0_ready_i (1'b1),
      .mul_ready_i   (1'b0),
      .div_ready_i   (1'b0),
      .flush_i       ('0),
      .br_clear_i    ('0),
      .rob_head_i    ('0),
      .sq_drained_i  ('1),
      .err_o         (chain_err)
  );

  bsm_regfile u_chain_regfile (
      .clk_i  (clk),
      .raddr_i(chain_raddr),
      .rdata_o(chain_rdata),
      .write_i(chain_wb)
  );

  bsm_bypass u_chain_bypass (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .issue_rf_i (chain_issue_rf),
      .rf_raddr_o (chain_raddr),
      .rf_rdata_i (chain_rdata),
      .wb_i       (chain_wb),
      .flush_i    ('0),
      .br_clear_i ('0),
      .cancel_ex_i({2'b00, chain_cancel}),
      .exec_o     (chain_exec)
  );

  bsm_alu #(
      .CSR_PORT(1'b0)
  ) u_chain_alu (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .exec_i      (chain_exec[0]),
      .flush_i     ('0),
      .br_clear_i  ('0),
      .wb_o        (chain_alu_wb),
      .complete_o  (chain_complete),
      .resolve_o   (chain_resolve),
      .csr_access_o(chain_csr),
      .csr_result_i('0)
  );

  // Queues A and B, register file, bypass and both ALUs wired as in the
  // core, with the load/store unit's wakeup, confirm and writeback driven here
  localparam int unsigned LOAD_PREG = 60;
  localparam int unsigned LOAD_OPS = 5;
  localparam int unsigned LOAD_KILLED_OP = 5;

  iq_write_t     [    GROUP_WIDTH-1:0]               pair_write_a;
  iq_write_t     [    GROUP_WIDTH-1:0]               pair_write_b;
  logic          [    NUM_THREADS-1:0][IQ_CNT_W-1:0] pair_count_a;
  logic          [    NUM_THREADS-1:0][IQ_CNT_W-1:0] pair_count_b;
  wakeup_t                                           pair_load_wakeup;
  load_confirm_t                                     pair_confirm;
  wb_t                                               pair_load_wb;
  flush_t        [    NUM_THREADS-1:0]               pair_flush;
  wakeup_t       [     NUM_WAKEUP-1:0]               pair_wakeup;
  wakeup_t       [  NUM_IQ_WAKEUP-1:0]               pair_wakeup_a;
  wakeup_t       [  NUM_IQ_WAKEUP-1:0]               pair_wakeup_b;
  issue_t        [                1:0]               pair_issue_a;
  issue_t        [                1:0]               pair_issue_b;
  logic          [                1:0]               pair_cancel_a;
  logic          [                1:0]               pair_cancel_b;
  issue_t        [NUM_ISSUE_PORTS-1:0]               pair_issue_rf;
  logic          [NUM_ISSUE_PORTS-1:0]               pair_cancel_ex;
  logic          [    NUM_RF_READ-1:0][  PREG_W-1:0] pair_raddr;
  logic          [    NUM_RF_READ-1:0][    XLEN-1:0] pair_rdata;
  wb_t           [   NUM_WB_PORTS-1:0]               pair_wb;
  exec_t         [NUM_ISSUE_PORTS-1:0]               pair_exec;
  complete_t     [                1:0]               pair_complete;
  br_resolve_t   [                1:0]               pair_resolve;
  csr_access_t   [                1:0]               pair_csr;
  err_t          [                1:0]               pair_err;

  always_comb begin
    pair_wakeup = '0;
    pair_wakeup[1:0] = pair_wakeup_a;
    pair_wakeup[3:2] = pair_wakeup_b;
    pair_wakeup[5] = pair_load_wakeup;
    pair_issue_rf = '0;
    pair_issue_rf[0] = pair_issue_a[0];
    pair_issue_rf[1] = pair_issue_b[0];
    pair_cancel_ex = {2'b00, pair_cancel_b[0], pair_cancel_a[0]};
    pair_wb[2] = '0;
    pair_wb[3] = pair_load_wb;
  end

  bsm_issue_queue #(
      .QUEUE(IQ_A)
  ) u_pair_iq_a (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (CFG_SPLIT_BOTH),
      .write_i       (pair_write_a),
      .count_o       (pair_count_a),
      .wakeup_i      (pair_wakeup),
      .load_confirm_i(pair_confirm),
      .wakeup_o      (pair_wakeup_a),
      .issue_o       (pair_issue_a),
      .cancel_o      (pair_cancel_a),
      .port0_ready_i (1'b1),
      .mul_ready_i   (1'b0),
      .div_ready_i   (1'b0),
      .flush_i       (pair_flush),
      .br_clear_i    ('0),
      .rob_head_i    ('0),
      .sq_drained_i  ('1),
      .err_o         (pair_err[0])
  );

  bsm_issue_queue #(
      .QUEUE(IQ_B)
  ) u_pair_iq_b (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (CFG_SPLIT_BOTH),
      .write_i       (pair_write_b),
      .count_o       (pair_count_b),
      .wakeup_i      (pair_wakeup),
      .load_confirm_i(pair_confirm),
      .wakeup_o      (pair_wakeup_b),
      .issue_o       (pair_issue_b),
      .cancel_o      (pair_cancel_b),
      .port0_ready_i (1'b1),
      .mul_ready_i   (1'b0),
      .div_ready_i   (1'b0),
      .flush_i       (pair_flush),
      .br_clear_i    ('0),
      .rob_head_i    ('0),
      .sq_drained_i  ('1),
      .err_o         (pair_err[1])
  );

  bsm_regfile u_pair_regfile (
      .clk_i  (clk),
      .raddr_i(pair_raddr),
      .rdata_o(pair_rdata),
      .write_i(pair_wb)
  );

  bsm_bypass u_pair_bypass (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .issue_rf_i (pair_issue_rf),
      .rf_raddr_o (pair_raddr),
      .rf_rdata_i (pair_rdata),
      .wb_i       (pair_wb),
      .flush_i    (pair_flush),
      .br_clear_i ('0),
      .cancel_ex_i(pair_cancel_ex),
      .exec_o     (pair_exec)
  );

  for (genvar alu = 0; alu < 2; alu++) begin : g_pair_alu
    bsm_alu #(
        .CSR_PORT(1'b0)
    ) u_pair_alu (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .exec_i      (pair_exec[alu]),
        .flush_i     (pair_flush),
        .br_clear_i  ('0),
        .wb_o        (pair_wb[alu]),
        .complete_o  (pair_complete[alu]),
        .resolve_o   (pair_resolve[alu]),
        .csr_access_o(pair_csr[alu]),
        .csr_result_i('0)
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // CSR file stand-in: old value from the address, illegal above 0xf00
  always_comb begin
    csr_result.rdata   = {4'hc, 48'h5a5a_0000_1234, csr_access.addr};
    csr_result.illegal = csr_access.addr[11:8] == 4'hf;
  end

  // Reference models
  function automatic logic [63:0] sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic logic [63:0] alu_model(alu_op_e op, logic word, logic [63:0] a, logic [63:0] b,
                                            logic [31:0] imm);
    logic [31:0] a32;
    logic [31:0] b32;
    a32 = a[31:0];
    b32 = b[31:0];
    if (word) begin
      case (op)
        ALU_ADD: return sext32(a32 + b32);
        ALU_SUB: return sext32(a32 - b32);
        ALU_SLL: return sext32(a32 << b32[4:0]);
        ALU_SRL: return sext32(a32 >> b32[4:0]);
        ALU_SRA: return sext32(32'($signed(a32) >>> b32[4:0]));
        default: ;
      endcase
    end
    case (op)
      ALU_ADD:  return a + b;
      ALU_SUB:  return a - b;
      ALU_SLL:  return a << b[5:0];
      ALU_SLT:  return {63'd0, $signed(a) < $signed(b)};
      ALU_SLTU: return {63'd0, a < b};
      ALU_XOR:  return a ^ b;
      ALU_SRL:  return a >> b[5:0];
      ALU_SRA:  return 64'($signed(a) >>> b[5:0]);
      ALU_OR:   return a | b;
      ALU_AND:  return a & b;
      ALU_LUI:  return sext32(imm);
      default:  return 64'hx;
    endcase
  endfunction

  function automatic logic [63:0] muldiv_model(md_op_e op, logic word, logic [63:0] a,
                                               logic [63:0] b);
    logic [127:0] product;
    logic signed [63:0] sa;
    logic signed [63:0] sb;
    logic signed [31:0] sa32;
    logic signed [31:0] sb32;
    logic [63:0] result;
    sa   = a;
    sb   = b;
    sa32 = a[31:0];
    sb32 = b[31:0];
    case (op)
      MD_MUL: begin
        product = {64'd0, a} * {64'd0, b};
        return word ? sext32(product[31:0]) : product[63:0];
      end
      MD_MULH: begin
        product = {{64{a[63]}}, a} * {{64{b[63]}}, b};
        return product[127:64];
      end
      MD_MULHSU: begin
        product = {{64{a[63]}}, a} * {64'd0, b};
        return product[127:64];
      end
      MD_MULHU: begin
        product = {64'd0, a} * {64'd0, b};
        return product[127:64];
      end
      default: ;
    endcase
    if (word) begin
      case (op)
        MD_DIV: begin
          if (b[31:0] == 0) result = '1;
          else if (a[31:0] == 32'h8000_0000 && b[31:0] == 32'hffff_ffff) result = sext32(a[31:0]);
          else result = sext32(32'(sa32 / sb32));
        end
        MD_DIVU: result = (b[31:0] == 0) ? '1 : sext32(a[31:0] / b[31:0]);
        MD_REM: begin
          if (b[31:0] == 0) result = sext32(a[31:0]);
          else if (a[31:0] == 32'h8000_0000 && b[31:0] == 32'hffff_ffff) result = '0;
          else result = sext32(32'(sa32 % sb32));
        end
        default: result = (b[31:0] == 0) ? sext32(a[31:0]) : sext32(a[31:0] % b[31:0]);
      endcase
    end else begin
      case (op)
        MD_DIV: begin
          if (b == 0) result = '1;
          else if (a == 64'h8000_0000_0000_0000 && b == '1) result = a;
          else result = 64'(sa / sb);
        end
        MD_DIVU: result = (b == 0) ? '1 : a / b;
        MD_REM: begin
          if (b == 0) result = a;
          else if (a == 64'h8000_0000_0000_0000 && b == '1) result = '0;
          else result = 64'(sa % sb);
        end
        default: result = (b == 0) ? a : a % b;
      endcase
    end
    return result;
  endfunction

  function automatic logic killed_by(flush_t [NUM_THREADS-1:0] f, logic thread, br_mask_t mask);
    if (!f[thread].valid) return 1'b0;
    if (f[thread].kind == FLUSH_BRANCH) return mask[f[thread].ckpt_id];
    return 1'b1;
  endfunction

  // Operand with corner values mixed in
  function automatic logic [63:0] random_operand();
    case ($urandom_range(
        0, 9
    ))
      0: return 64'd0;
      1: return 64'd1;
      2: return '1;
      3: return 64'h8000_0000_0000_0000;
      4: return 64'h7fff_ffff_ffff_ffff;
      5: return 64'h0000_0000_8000_0000;
      6: return 64'hffff_ffff_8000_0000;
      7: return 64'(int'($urandom_range(0, 200)) - 100);
      default: return {$urandom, $urandom};
    endcase
  endfunction

  task automatic check(string what, logic ok);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("  FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic idle_inputs();
    chain_write = '0;
    pair_write_a = '0;
    pair_write_b = '0;
    pair_load_wakeup = '0;
    pair_confirm = '0;
    pair_load_wb = '0;
    pair_flush = '0;
    bp_issue = '0;
    bp_wb = '0;
    alu_exec = '0;
    md_exec = '0;
    flush = '0;
    br_clear = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) begin
      @(negedge clk);
      check("quiet in reset",
            !alu_wb.valid && !alu_complete.valid && !alu_resolve.valid &&
            !md_wb.valid && !md_complete.valid && !md_wakeup.valid);
    end
    rst_n = 1'b1;
    repeat (2) begin
      @(negedge clk);
      check("quiet after reset",
            !alu_wb.valid && !alu_complete.valid && !alu_resolve.valid &&
            !md_wb.valid && !md_complete.valid && !md_wakeup.valid && !bp_exec[0].valid && !bp_exec[1].valid &&
            !chain_complete.valid);
    end
  endtask

  function automatic iq_payload_t base_payload(fu_e fu, logic [OP_W-1:0] op);
    iq_payload_t payload;
    payload = '0;
    payload.thread = 1'($urandom);
    payload.rob_idx = ROB_IDX_W'($urandom);
    payload.fu = fu;
    payload.op = op;
    payload.prd = PREG_W'($urandom);
    payload.rd_used = 1'b1;
    payload.rs1_used = 1'b1;
    payload.rs2_used = 1'b1;
    payload.br_mask = br_mask_t'($urandom);
    payload.ckpt_id = CKPT_ID_W'($urandom_range(0, NUM_CKPTS - 1));
    payload.ckpt_valid = 1'b1;
    payload.ftq_idx = FTQ_IDX_W'($urandom);
    payload.ctrl = CTRL_BRANCH;
    payload.pc = {$urandom, $urandom_range(0, 32'h3fff_ffff), 2'b00};
    return payload;
  endfunction

  // Random flush and release for the current cycle, rare enough to keep most ops
  task automatic random_control();
    flush = '0;
    br_clear = '0;
    if ($urandom_range(0, 9) == 0) begin
      int unsigned thread;
      thread = $urandom_range(0, NUM_THREADS - 1);
      flush[thread].valid = 1'b1;
      flush[thread].kind = ($urandom_range(0, 3) == 0) ? FLUSH_THREAD : FLUSH_BRANCH;
      flush[thread].ckpt_id = CKPT_ID_W'($urandom_range(0, NUM_CKPTS - 1));
    end
    if ($urandom_range(0, 4) == 0) begin
      br_clear[0].valid   = 1'b1;
      br_clear[0].thread  = 1'($urandom);
      br_clear[0].ckpt_id = CKPT_ID_W'($urandom_range(0, NUM_CKPTS - 1));
    end
  endtask

  function automatic br_mask_t mask_after(br_mask_t mask, logic thread, br_clear_t [1:0] clear);
    br_mask_t result;
    result = mask;
    for (int port = 0; port < 2; port++) begin
      if (clear[port].valid && clear[port].thread == thread) result[clear[port].ckpt_id] = 1'b0;
    end
    return result;
  endfunction

  // Expected ALU outputs one cycle after an op is driven, two for a CSR op
  typedef struct {
    logic               present;
    logic               killed_ex;
    iq_payload_t        payload;
    br_mask_t           mask;
    logic               wb_valid;
    logic [63:0]        value;
    logic               next_pc_valid;
    logic [63:0]        next_pc;
    logic               exc_valid;
    logic [CAUSE_W-1:0] exc_cause;
    logic               resolve_valid;
    logic               taken;
    logic               mispredict;
  } alu_expect_t;

  function automatic alu_expect_t no_alu_op();
    alu_expect_t op;
    op.present = 1'b0;
    op.killed_ex = 1'b0;
    op.payload = '0;
    op.mask = '0;
    op.wb_valid = 1'b0;
    op.value = '0;
    op.next_pc_valid = 1'b0;
    op.next_pc = '0;
    op.exc_valid = 1'b0;
    op.exc_cause = '0;
    op.resolve_valid = 1'b0;
    op.taken = 1'b0;
    op.mispredict = 1'b0;
    return op;
  endfunction

  task automatic check_alu(alu_expect_t expect_op);
    logic live;
    if (!expect_op.present) begin
      check("ALU idle wb", !alu_wb.valid && !alu_complete.valid && !alu_resolve.valid);
      return;
    end
    live = !expect_op.killed_ex && !killed_by(flush, expect_op.payload.thread, expect_op.mask);
    check("ALU complete valid", alu_complete.valid == live);
    // A kill in writeback drops the completion but keeps the register write
    check("ALU wb valid", alu_wb.valid == (!expect_op.killed_ex && expect_op.wb_valid));
    check("ALU resolve valid", alu_resolve.valid == (live && expect_op.resolve_valid));
    if (!expect_op.killed_ex && expect_op.wb_valid) begin
      check($sformatf(
            "ALU value op %0d word %0d got %h want %h",
            expect_op.payload.op,
            expect_op.payload.word,
            alu_wb.value,
            expect_op.value
            ), alu_wb.value == expect_op.value && alu_wb.prd == expect_op.payload.prd);
    end
    if (live) begin
      check("ALU completion fields",
            alu_complete.rob_idx == expect_op.payload.rob_idx &&
            alu_complete.thread == expect_op.payload.thread &&
            alu_complete.exc_valid == expect_op.exc_valid &&
            alu_complete.next_pc_valid == expect_op.next_pc_valid &&
            alu_complete.value == expect_op.value);
      if (expect_op.exc_valid) check("ALU cause", alu_complete.exc_cause == expect_op.exc_cause);
      if (expect_op.next_pc_valid) check("ALU next pc", alu_complete.next_pc == expect_op.next_pc);
    end
    if (live && expect_op.resolve_valid) begin
      check($sformatf(
            "resolve op %0d taken %0d/%0d mispredict %0d/%0d",
            expect_op.payload.op,
            alu_resolve.taken,
            expect_op.taken,
            alu_resolve.mispredict,
            expect_op.mispredict
            ),
            alu_resolve.taken == expect_op.taken && alu_resolve.mispredict == expect_op.mispredict &&
            alu_resolve.target == expect_op.next_pc && alu_resolve.br_mask == expect_op.mask &&
            alu_resolve.ckpt_id == expect_op.payload.ckpt_id &&
            alu_resolve.ftq_idx == expect_op.payload.ftq_idx &&
            alu_resolve.pc == expect_op.payload.pc &&
            alu_resolve.rob_idx == expect_op.payload.rob_idx);
    end
  endtask

  // Random ALU, branch or CSR micro-op and its expected outcome
  task automatic make_alu_op(fu_e fu, output exec_t exec, output alu_expect_t expect_op);
    iq_payload_t payload;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] operand1;
    logic [63:0] operand2;
    logic [63:0] imm64;
    exec = '0;
    expect_op = no_alu_op();
    a = random_operand();
    b = random_operand();
    if (fu == FU_ALU) begin
      alu_op_e op;
      op = alu_op_e'($urandom_range(0, 10));
      payload = base_payload(FU_ALU, op);
      payload.word = (op inside {ALU_ADD, ALU_SUB, ALU_SLL, ALU_SRL, ALU_SRA}) &&
          $urandom_range(0, 1);
      payload.src1_pc = $urandom_range(0, 7) == 0;
      payload.src2_imm = $urandom_range(0, 2) == 0;
      payload.imm = $urandom;
      payload.rs1_used = !payload.src1_pc;
      payload.rs2_used = !payload.src2_imm;
      payload.rd_used = $urandom_range(0, 7) != 0;
      if (!payload.rs1_used) a = '0;
      if (!payload.rs2_used) b = '0;
      imm64 = sext32(payload.imm);
      operand1 = payload.src1_pc ? payload.pc : a;
      operand2 = payload.src2_imm ? imm64 : b;
      expect_op.value = alu_model(op, payload.word, operand1, operand2, payload.imm);
      expect_op.wb_valid = payload.rd_used;
    end else if (fu == FU_BRANCH) begin
      br_op_e op;
      logic [63:0] target;
      logic [63:0] next_pc;
      logic [63:0] pred_next;
      logic taken;
      logic misaligned;
      case ($urandom_range(
          0, 7
      ))
        0: op = BR_BEQ;
        1: op = BR_BNE;
        2: op = BR_BLT;
        3: op = BR_BGE;
        4: op = BR_BLTU;
        5: op = BR_BGEU;
        6: op = BR_JAL;
        default: op = BR_JALR;
      endcase
      payload = base_payload(FU_BRANCH, op);
      if ($urandom_range(0, 1)) b = a;
      payload.imm = 32'(int'($urandom_range(0, 8191)) - 4096) & ~32'd1;
      if ($urandom_range(0, 5) != 0) payload.imm[1:0] = 2'b00;
      payload.rs1_used = op != BR_JAL;
      payload.rs2_used = !(op inside {BR_JAL, BR_JALR});
      payload.rd_used  = (op inside {BR_JAL, BR_JALR}) && $urandom_range(0, 3) != 0;
      if (!payload.rs1_used) a = '0;
      if (!payload.rs2_used) b = '0;
      if (op == BR_JALR && $urandom_range(0, 5) != 0) a[1:0] = 2'b00;
      imm64 = sext32(payload.imm);
      case (op)
        BR_BEQ:  taken = a == b;
        BR_BNE:  taken = a != b;
        BR_BLT:  taken = $signed(a) < $signed(b);
        BR_BGE:  taken = $signed(a) >= $signed(b);
        BR_BLTU: taken = a < b;
        BR_BGEU: taken = a >= b;
        default: taken = 1'b1;
      endcase
      target = (op == BR_JALR) ? ((a + imm64) & ~64'd1) : payload.pc + imm64;
      next_pc = taken ? target : payload.pc + 4;
      misaligned = taken && target[1:0] != 0;
      payload.pred_taken = $urandom_range(0, 1) ? taken : 1'($urandom);
      payload.pred_target = $urandom_range(0, 2) != 0 ? target : {$urandom, $urandom};
      pred_next = payload.pred_taken ? payload.pred_target : payload.pc + 4;
      payload.ckpt_valid = op != BR_JAL;
      expect_op.resolve_valid = 1'b1;
      expect_op.taken = taken;
      expect_op.next_pc_valid = 1'b1;
      expect_op.next_pc = next_pc;
      expect_op.exc_valid = misaligned;
      expect_op.exc_cause = EXC_INSTR_MISALIGNED;
      expect_op.mispredict = op != BR_JAL && !misaligned && next_pc != pred_next;
      expect_op.value = misaligned ? target : payload.pc + 4;
      expect_op.wb_valid = payload.rd_used && !misaligned;
    end else begin
      csr_op_e op;
      logic [11:0] addr;
      case ($urandom_range(
          0, 5
      ))
        0: op = CSR_RW;
        1: op = CSR_RS;
        2: op = CSR_RC;
        3: op = CSR_RWI;
        4: op = CSR_RSI;
        default: op = CSR_RCI;
      endcase
      payload = base_payload(FU_CSR, op);
      addr = ($urandom_range(0, 5) == 0) ? {4'hf, 8'($urandom)} : 12'($urandom_range(0, 12'hbff));
      payload.imm = {15'd0, 5'($urandom_range(0, 3) == 0 ? 0 : $urandom), addr};
      payload.rs1_used = (op inside {CSR_RW, CSR_RS, CSR_RC}) && $urandom_range(0, 3) != 0;
      payload.rs2_used = 1'b0;
      if (!payload.rs1_used) a = '0;
      b = '0;
      expect_op.exc_valid = addr[11:8] == 4'hf;
      expect_op.exc_cause = EXC_ILLEGAL;
      expect_op.value = expect_op.exc_valid ? '0 : {4'hc, 48'h5a5a_0000_1234, addr};
      expect_op.wb_valid = payload.rd_used && !expect_op.exc_valid;
    end
    exec.valid = 1'b1;
    exec.payload = payload;
    exec.src1 = a;
    exec.src2 = b;
    expect_op.present = 1'b1;
    expect_op.payload = payload;
  endtask

  // Expected CSR request in the execute cycle
  task automatic check_csr_request(exec_t exec, logic killed);
    iq_payload_t payload;
    logic immediate;
    logic [63:0] operand;
    logic writes;
    payload = exec.payload;
    if (!exec.valid || payload.fu != FU_CSR || killed) begin
      check("CSR request idle", !csr_access.valid);
      return;
    end
    immediate = csr_op_e'(payload.op) inside {CSR_RWI, CSR_RSI, CSR_RCI};
    operand   = immediate ? 64'(payload.imm[16:12]) : exec.src1;
    case (csr_op_e'(payload.op))
      CSR_RW, CSR_RWI: writes = 1'b1;
      CSR_RS, CSR_RC: writes = payload.rs1_used;
      default: writes = payload.imm[16:12] != 0;
    endcase
    check("CSR request",
          csr_access.valid && csr_access.addr == payload.imm[11:0] &&
          csr_access.op == csr_op_e'(payload.op) && csr_access.operand == operand &&
          csr_access.writes == writes && csr_access.thread == payload.thread);
  endtask

  task automatic run_alu_stream(string name, fu_e fu, int unsigned count, logic with_control);
    int unsigned errors_before;
    alu_expect_t pending;
    alu_expect_t held_csr;
    alu_expect_t next_expect;
    exec_t exec;
    errors_before = errors;
    pending = no_alu_op();
    held_csr = no_alu_op();
    for (int unsigned index = 0; index <= count + 1; index++) begin
      @(negedge clk);
      if (with_control) random_control();
      else begin
        flush = '0;
        br_clear = '0;
      end
      #1;
      check_alu(pending);

      // Hold a CSR op one more cycle and leave the port empty meanwhile
      if (held_csr.present) begin
        if (killed_by(flush, held_csr.payload.thread, held_csr.mask)) held_csr.killed_ex = 1'b1;
        held_csr.mask = mask_after(held_csr.mask, held_csr.payload.thread, br_clear);
        exec = '0;
        next_expect = held_csr;
        held_csr = no_alu_op();
      end else if (index < count && $urandom_range(0, 7) != 0) begin
        fu_e kind;
        kind = (fu == FU_NONE) ? fu_e'($urandom_range(0, 2) == 0 ? FU_BRANCH :
                                       ($urandom_range(0, 5) == 0 ? FU_CSR : FU_ALU)) : fu;
        make_alu_op(kind, exec, next_expect);
        next_expect.killed_ex = killed_by(flush, exec.payload.thread, exec.payload.br_mask);
        next_expect.mask = mask_after(exec.payload.br_mask, exec.payload.thread, br_clear);
      end else begin
        exec = '0;
        next_expect = no_alu_op();
      end
      alu_exec = exec;
      #1;
      check_csr_request(exec, next_expect.killed_ex);
      if (exec.valid && exec.payload.fu == FU_CSR) begin
        held_csr = next_expect;
        pending  = no_alu_op();
      end else begin
        pending = next_expect;
      end
    end
    @(negedge clk);
    idle_inputs();
    finish_test(name, errors_before);
  endtask

  // Multiply and divide, issued as the issue queue would issue them
  typedef struct {
    logic              valid;
    logic [63:0]       value;
    logic              thread;
    br_mask_t          mask;
    logic [PREG_W-1:0] prd;
    logic              rd_used;
    logic              is_div;
    logic              word;
    int unsigned       select_cycle;
    int                wakeup_cycle;
    logic              killed;
  } md_entry_t;

  md_entry_t   md_table     [1<<ROB_IDX_W];
  exec_t       md_pipe      [           2];
  int unsigned md_issued;
  int unsigned md_completed;
  int unsigned md_killed;

  task automatic md_apply_control();
    for (int index = 0; index < (1 << ROB_IDX_W); index++) begin
      if (md_table[index].valid && !md_table[index].killed) begin
        if (killed_by(flush, md_table[index].thread, md_table[index].mask)) begin
          md_table[index].killed = 1'b1;
        end
        md_table[index].mask = mask_after(md_table[index].mask, md_table[index].thread, br_clear);
      end
    end
  endtask

  // Check outputs of the current cycle against the table
  task automatic md_check_outputs();
    if (md_wakeup.valid) begin
      logic found;
      found = 1'b0;
      for (int index = 0; index < (1 << ROB_IDX_W); index++) begin
        if (md_table[index].valid && !md_table[index].killed && md_table[index].prd == md_wakeup.preg &&
            md_table[index].wakeup_cycle < 0) begin
          md_table[index].wakeup_cycle = int'(cycle);
          found = 1'b1;
          if (!md_table[index].is_div) begin
            check($sformatf(
                  "multiply wakeup %0d cycles after select", cycle - md_table[index].select_cycle),
                  cycle == md_table[index].select_cycle + 3);
          end
          break;
        end
      end
      check("wakeup of a live micro-op", found);
    end
    if (md_complete.valid) begin
      int unsigned index;
      index = md_complete.rob_idx;
      if (!md_table[index].valid || md_table[index].killed) begin
        check($sformatf("completion of unknown or killed rob %0d", index), 1'b0);
      end else begin
        check(
            $sformatf(
            "muldiv result rob %0d got %h want %h", index, md_complete.value, md_table[index].value
            ), md_complete.value == md_table[index].value);
        check("muldiv wb",
              md_wb.valid == md_table[index].rd_used &&
              (!md_wb.valid || (md_wb.prd == md_table[index].prd && md_wb.value == md_table[index].value)));
        if (!md_table[index].is_div) begin
          check("multiply latency", cycle == md_table[index].select_cycle + 6);
        end else begin
          check($sformatf("divide latency %0d cycles after execute",
                          cycle - md_table[index].select_cycle - MD_READ_CYCLES),
                cycle == md_table[index].select_cycle + MD_READ_CYCLES +
                (md_table[index].word ? DIV_WORD_LATENCY : DIV_LATENCY));
        end
        if (md_table[index].rd_used) begin
          check($sformatf(
                "wakeup three cycles before writeback (%0d)",
                int'(cycle) - md_table[index].wakeup_cycle
                ), md_table[index].wakeup_cycle == int'(cycle) - 3);
        end
        md_table[index].valid = 1'b0;
        md_completed++;
      end
    end else if (md_wb.valid) begin
      // Only a micro-op killed in writeback writes without completing
      bit killed_here;
      killed_here = 1'b0;
      for (int index = 0; index < (1 << ROB_IDX_W); index++) begin
        if (md_table[index].valid && md_table[index].prd == md_wb.prd &&
            (md_table[index].killed ||
             killed_by(
                flush, md_table[index].thread, md_table[index].mask
            ))) begin
          killed_here = 1'b1;
        end
      end
      check("muldiv wb without completion", killed_here);
    end
  endtask

  task automatic run_muldiv(string name, int unsigned count, logic with_control,
                            int unsigned div_percent, int unsigned reset_at);
    int unsigned errors_before;
    int unsigned issued;
    int unsigned guard;
    logic div_in_rf;
    errors_before = errors;
    issued = 0;
    guard = 0;
    md_completed = 0;
    md_killed = 0;
    foreach (md_table[index]) md_table[index] = '{default: '0};
    md_pipe[0] = '0;
    md_pipe[1] = '0;
    while ((issued < count || md_busy()) && guard < TIMEOUT_CYCLES) begin
      exec_t selected;
      guard++;
      @(negedge clk);
      if (with_control) random_control();
      else begin
        flush = '0;
        br_clear = '0;
      end
      md_apply_control();

      // Move register read into execute, applying this cycle's kills and releases
      if (md_pipe[0].valid && killed_by(
              flush, md_pipe[0].payload.thread, md_pipe[0].payload.br_mask
          )) begin
        md_pipe[0].valid = 1'b0;
      end
      md_pipe[0].payload.br_mask =
          mask_after(md_pipe[0].payload.br_mask, md_pipe[0].payload.thread, br_clear);
      md_exec = md_pipe[1];
      md_pipe[1] = md_pipe[0];
      md_pipe[0] = '0;
      #1;
      md_check_outputs();

      // Mid-traffic reset
      if (reset_at != 0 && issued == reset_at) begin
        $display("  reset with %0d micro-ops in flight", md_inflight());
        do_reset();
        foreach (md_table[index]) md_table[index] = '{default: '0};
        md_pipe[0] = '0;
        md_pipe[1] = '0;
        issued++;
        continue;
      end

      // Select as the queue would, then hold two cycles for register read
      div_in_rf = md_pipe[1].valid && md_pipe[1].payload.fu == FU_DIV;
      selected  = '0;
      if (issued < count && $urandom_range(0, 2) != 0) begin
        logic want_div;
        int unsigned rob;
        want_div = $urandom_range(0, 99) < div_percent;
        rob = md_free_rob();
        if (rob < (1 << ROB_IDX_W) && ((want_div && div_ready && !div_in_rf) || (!want_div && mul_ready))) begin
          iq_payload_t payload;
          md_op_e op;
          logic [63:0] a;
          logic [63:0] b;
          op = want_div ? md_op_e'($urandom_range(4, 7)) : md_op_e'($urandom_range(0, 3));
          payload = base_payload(want_div ? FU_DIV : FU_MUL, op);
          payload.rob_idx = ROB_IDX_W'(rob);
          payload.prd = PREG_W'(rob);
          payload.word = (want_div || op == MD_MUL) && $urandom_range(0, 2) == 0;
          payload.rd_used = $urandom_range(0, 7) != 0;
          payload.br_mask = with_control ? br_mask_t'($urandom) : '0;
          a = random_operand();
          b = random_operand();
          if (want_div && $urandom_range(0, 9) == 0) b = '0;
          if (killed_by(flush, payload.thread, payload.br_mask)) payload.br_mask = '0;
          selected.valid = 1'b1;
          selected.payload = payload;
          selected.src1 = a;
          selected.src2 = b;
          md_table[rob] = '{
              valid: 1'b1,
              value: muldiv_model(op, payload.word, a, b),
              thread: payload.thread,
              mask: payload.br_mask,
              prd: payload.prd,
              rd_used: payload.rd_used,
              is_div: want_div,
              word: payload.word,
              select_cycle: cycle,
              wakeup_cycle: -1,
              killed: 1'b0
          };
          issued++;
        end
      end

      if (selected.valid) begin
        selected.payload.br_mask =
            mask_after(selected.payload.br_mask, selected.payload.thread, br_clear);
        md_table[selected.payload.rob_idx].mask = selected.payload.br_mask;
      end
      md_pipe[0] = selected;
    end
    @(negedge clk);
    idle_inputs();
    check("muldiv stream drained", guard < TIMEOUT_CYCLES);
    $display("  %0d issued, %0d completed", issued, md_completed);
    finish_test(name, errors_before);
  endtask

  function automatic int unsigned md_free_rob();
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned rob;
      rob = $urandom_range(0, (1 << ROB_IDX_W) - 1);
      // A killed micro-op's index is reused once the divider can no longer hold it
      if (!md_table[rob].valid ||
          (md_table[rob].killed && cycle > md_table[rob].select_cycle + 100)) begin
        return rob;
      end
    end
    return 1 << ROB_IDX_W;
  endfunction

  function automatic int unsigned md_inflight();
    int unsigned total;
    total = 0;
    foreach (md_table[index]) if (md_table[index].valid && !md_table[index].killed) total++;
    return total;
  endfunction

  function automatic logic md_busy();
    return md_inflight() != 0 || md_pipe[0].valid || md_pipe[1].valid;
  endfunction

  // Divide operands of the back-to-back test. The type sits at module scope
  // because Verilator cannot build a typedef declared inside a task.
  typedef struct {
    md_op_e      op;
    logic        word;
    logic [63:0] a;
    logic [63:0] b;
  } divide_case_t;

  // Issue one divide and then a multiply in every cycle that the unit takes one
  task automatic run_divide_beside_multiplies(string name);
    divide_case_t cases[$];
    int unsigned errors_before;
    errors_before = errors;
    flush = '0;
    br_clear = '0;
    cases = '{
        '{MD_DIV, 1'b0, 64'h8000_0000_0000_0000, '1},
        '{MD_REM, 1'b0, 64'h8000_0000_0000_0000, '1},
        '{MD_DIV, 1'b0, -64'sd7, 64'd2},
        '{MD_REM, 1'b0, -64'sd7, 64'd2},
        '{MD_REM, 1'b0, -64'sd8, 64'd2},
        '{MD_DIV, 1'b0, 64'd7, -64'sd7},
        '{MD_DIVU, 1'b0, '1, 64'd0},
        '{MD_REMU, 1'b0, 64'h1234_5678_9abc_def0, 64'd0},
        '{MD_REM, 1'b0, -64'sd5, 64'd0},
        '{MD_DIVU, 1'b0, '1, 64'd1},
        '{MD_DIV, 1'b0, -64'sd1, -64'sd1},
        '{MD_DIVU, 1'b0, '1, '1},
        '{MD_DIV, 1'b1, 64'h0000_0000_8000_0000, 64'h0000_0000_ffff_ffff},
        '{MD_REM, 1'b1, 64'h0000_0000_8000_0000, 64'h0000_0000_ffff_ffff},
        '{MD_DIVU, 1'b1, 64'hffff_ffff_ffff_fffe, 64'd1},
        '{MD_REMU, 1'b1, 64'h0000_0000_ffff_fffb, 64'd0},
        '{MD_DIV, 1'b1, 64'h0000_0000_ffff_fff9, 64'd2},
        '{MD_DIV, 1'b0, random_operand(), random_operand()},
        '{MD_REMU, 1'b1, random_operand(), random_operand()}
    };
    foreach (cases[k]) begin
      int unsigned held;
      int unsigned divide_rob;
      int unsigned next_rob;
      int unsigned guard;
      $display("  %s%s %h, %h", cases[k].op.name(), cases[k].word ? "W" : "", cases[k].a,
               cases[k].b);
      foreach (md_table[index]) md_table[index] = '{default: '0};
      md_pipe[0] = '0;
      md_pipe[1] = '0;
      held = 0;
      divide_rob = 0;
      next_rob = 1;
      guard = 0;
      do begin
        exec_t selected;
        iq_payload_t payload;
        md_op_e op;
        logic [63:0] a;
        logic [63:0] b;
        logic is_div;
        guard++;
        @(negedge clk);
        md_exec = md_pipe[1];
        md_pipe[1] = md_pipe[0];
        md_pipe[0] = '0;
        #1;
        md_check_outputs();
        if (md_table[divide_rob].valid && !mul_ready) held++;

        // Select the divide first and then every multiply the unit takes
        selected = '0;
        is_div = guard == 1;
        if (is_div || (md_table[divide_rob].valid && mul_ready)) begin
          op = is_div ? cases[k].op : md_op_e'($urandom_range(0, 3));
          payload = base_payload(is_div ? FU_DIV : FU_MUL, op);
          payload.rob_idx = ROB_IDX_W'(is_div ? divide_rob : next_rob);
          payload.prd = PREG_W'(payload.rob_idx);
          payload.word = is_div ? cases[k].word : op == MD_MUL && $urandom_range(0, 1) == 0;
          payload.rd_used = 1'b1;
          payload.br_mask = '0;
          a = is_div ? cases[k].a : random_operand();
          b = is_div ? cases[k].b : random_operand();
          selected.valid = 1'b1;
          selected.payload = payload;
          selected.src1 = a;
          selected.src2 = b;
          md_table[payload.rob_idx] = '{
              valid: 1'b1,
              value: muldiv_model(op, payload.word, a, b),
              thread: payload.thread,
              mask: '0,
              prd: payload.prd,
              rd_used: 1'b1,
              is_div: is_div,
              word: payload.word,
              select_cycle: cycle,
              wakeup_cycle: -1,
              killed: 1'b0
          };
          if (!is_div) next_rob = next_rob % ((1 << ROB_IDX_W) - 1) + 1;
        end
        md_pipe[0] = selected;
      end while (md_busy() && guard < 200);
      check("divide and multiplies drained", guard < 200);
      check($sformatf("multiplies held in %0d cycles of the divide", held), held == 1);
    end
    @(negedge clk);
    idle_inputs();
    finish_test(name, errors_before);
  endtask

  // Flush a divide in flight, then run another one
  task automatic run_divider_flush(string name);
    int unsigned errors_before;
    iq_payload_t payload;
    errors_before = errors;
    payload = base_payload(FU_DIV, MD_DIV);
    payload.thread = 1'b0;
    payload.br_mask = br_mask_t'(1);
    payload.rob_idx = 5;
    @(negedge clk);
    md_exec = '{valid: 1'b1, payload: payload, src1: 64'd1000, src2: 64'd7};
    @(negedge clk);
    md_exec = '0;
    repeat (10) @(negedge clk);
    check("divider busy", !div_ready);
    flush[0] = '{valid: 1'b1, kind: FLUSH_BRANCH, ckpt_id: '0, default: '0};
    @(negedge clk);
    flush = '0;
    check("divider free after flush", div_ready);
    repeat (80) begin
      @(negedge clk);
      check("no completion after flush", !md_complete.valid && !md_wb.valid && !md_wakeup.valid);
    end
    payload.br_mask = '0;
    payload.rob_idx = 6;
    md_exec = '{valid: 1'b1, payload: payload, src1: 64'd1000, src2: 64'd7};
    @(negedge clk);
    md_exec = '0;
    repeat (80) begin
      @(negedge clk);
      if (md_complete.valid) begin
        check("divide after flush", md_complete.rob_idx == 6 && md_complete.value == 64'd142);
        break;
      end
    end
    finish_test(name, errors_before);
  endtask

  // Random writebacks and reads, with the register state kept in the testbench
  task automatic run_bypass(string name, int unsigned cycles);
    int unsigned errors_before;
    logic [XLEN-1:0] regs[NUM_PREGS];
    issue_t [NUM_ISSUE_PORTS-1:0] pending;
    logic [NUM_ISSUE_PORTS-1:0] pending_live;
    errors_before = errors;

    // Give every register a known value
    for (int preg = 0; preg < NUM_PREGS; preg += NUM_WB_PORTS) begin
      @(negedge clk);
      for (int port = 0; port < NUM_WB_PORTS; port++) begin
        regs[preg+port] = {$urandom, $urandom};
        bp_wb[port] = '{valid: 1'b1, prd: PREG_W'(preg + port), value: regs[preg+port]};
      end
    end
    pending = '0;
    pending_live = '0;
    for (int unsigned step = 0; step < cycles; step++) begin
      logic [NUM_PREGS-1:0] taken;
      @(negedge clk);
      random_control();

      // Writebacks to distinct registers
      taken = '0;
      for (int port = 0; port < NUM_WB_PORTS; port++) begin
        int preg;
        preg = $urandom_range(0, 15);
        bp_wb[port] = '0;
        if ($urandom_range(0, 2) != 0 && !taken[preg]) begin
          taken[preg] = 1'b1;
          bp_wb[port] = '{valid: 1'b1, prd: PREG_W'(preg), value: {$urandom, $urandom}};
        end
      end
      #1;

      // Execute sees last cycle's reads with this cycle's writebacks forwarded
      for (int port = 0; port < NUM_ISSUE_PORTS; port++) begin
        check("bypass valid", bp_exec[port].valid == pending_live[port]);
        if (pending_live[port]) begin
          logic [XLEN-1:0] want1;
          logic [XLEN-1:0] want2;
          want1 = regs[pending[port].payload.prs1];
          want2 = regs[pending[port].payload.prs2];
          for (int bus = 0; bus < NUM_WB_PORTS; bus++) begin
            if (bp_wb[bus].valid && bp_wb[bus].prd == pending[port].payload.prs1)
              want1 = bp_wb[bus].value;
            if (bp_wb[bus].valid && bp_wb[bus].prd == pending[port].payload.prs2)
              want2 = bp_wb[bus].value;
          end
          if (!pending[port].payload.rs1_used) want1 = '0;
          if (!pending[port].payload.rs2_used) want2 = '0;
          check($sformatf("bypass port %0d sources", port),
                bp_exec[port].src1 == want1 && bp_exec[port].src2 == want2 &&
                bp_exec[port].payload.rob_idx == pending[port].payload.rob_idx &&
                bp_exec[port].payload.br_mask == pending[port].payload.br_mask);
        end
      end

      // New reads in register read
      for (int port = 0; port < NUM_ISSUE_PORTS; port++) begin
        iq_payload_t payload;
        payload = base_payload(FU_ALU, '0);
        payload.prs1 = PREG_W'($urandom_range(0, 15));
        payload.prs2 = PREG_W'($urandom_range(0, 15));
        payload.rs1_used = $urandom_range(0, 4) != 0;
        payload.rs2_used = $urandom_range(0, 4) != 0;
        bp_issue[port] = '{valid: $urandom_range(0, 3) != 0, payload: payload};
        pending[port] = bp_issue[port];
        pending[port].payload.br_mask = mask_after(payload.br_mask, payload.thread, br_clear);
        pending_live[port] = bp_issue[port].valid &&
            !killed_by(flush, payload.thread, payload.br_mask);
      end

      // Registers after this cycle's writes
      for (int bus = 0; bus < NUM_WB_PORTS; bus++) begin
        if (bp_wb[bus].valid) regs[bp_wb[bus].prd] = bp_wb[bus].value;
      end
    end
    @(negedge clk);
    idle_inputs();
    finish_test(name, errors_before);
  endtask

  // Dependent chain written in groups as room allows: each op adds its
  // immediate to the previous result and, every third op, the one before that
  task automatic run_chain(string name);
    int unsigned errors_before;
    logic [XLEN-1:0] expected[CHAIN_OPS+1];
    iq_write_t ops[CHAIN_OPS+1];
    int done_cycle[CHAIN_OPS+1];
    int next_op;
    int completed;
    int guard;
    errors_before = errors;
    for (int index = 1; index <= CHAIN_OPS; index++) begin
      logic [31:0] imm;
      imm = $urandom;
      if (index == 1) expected[index] = sext32(imm);
      else if (index % 3 == 0) expected[index] = expected[index-1] + expected[index-2];
      else expected[index] = expected[index-1] + sext32(imm);
      done_cycle[index] = -1;
      ops[index] = '0;
      ops[index].valid = 1'b1;
      ops[index].payload.rob_idx = ROB_IDX_W'(index);
      ops[index].payload.fu = FU_ALU;
      ops[index].payload.op = OP_W'(ALU_ADD);
      ops[index].payload.prd = PREG_W'(index);
      ops[index].payload.rd_used = 1'b1;
      ops[index].payload.imm = imm;
      ops[index].payload.prs1 = PREG_W'(index - 1);
      ops[index].payload.rs1_used = index != 1;
      if (index % 3 == 0) begin
        ops[index].payload.prs2 = PREG_W'(index - 2);
        ops[index].payload.rs2_used = 1'b1;
      end else begin
        ops[index].payload.src2_imm = 1'b1;
      end
    end
    next_op = 1;
    completed = 0;
    guard = 0;
    while (completed < CHAIN_OPS && guard < 300) begin
      @(negedge clk);
      guard++;
      chain_write = '0;
      if (next_op <= CHAIN_OPS && int'(chain_count[0]) <= int'(IQ_ENTRIES - GROUP_WIDTH)) begin
        for (int slot = 0; slot < GROUP_WIDTH && next_op <= CHAIN_OPS; slot++) begin
          chain_write[slot] = ops[next_op];
          next_op++;
        end
      end
      if (chain_complete.valid) begin
        int index;
        index = chain_complete.rob_idx;
        check($sformatf("chain op %0d value %h want %h", index, chain_alu_wb.value, expected[index]
              ), chain_alu_wb.valid && chain_alu_wb.value == expected[index]);
        done_cycle[index] = int'(cycle);
        completed++;
      end
    end
    chain_write = '0;
    check("chain completes", completed == CHAIN_OPS);
    for (int index = 2; index <= CHAIN_OPS; index++) begin
      check($sformatf("chain op %0d back to back", index),
            done_cycle[index] == done_cycle[index-1] + 1);
    end
    finish_test(name, errors_before);
  endtask

  // Load consumers woken speculatively: three dependent ALU operations in
  // queue A, a dependant of the first one and a second consumer of the load in
  // queue B. The second consumer is younger than checkpoint 0, which a branch
  // kill may remove in the cycle of the confirm.
  task automatic run_load_consumers(string name, logic hit, logic with_kill);
    int unsigned errors_before;
    iq_payload_t payload[LOAD_OPS+1];
    logic [XLEN-1:0] expected[LOAD_OPS+1];
    int completions[LOAD_OPS+1];
    int done_at[LOAD_OPS+1];
    int want_at[LOAD_OPS+1];
    logic [XLEN-1:0] load_value;
    int data_at;
    errors_before = errors;
    do_reset();
    load_value = random_operand();

    // Build the operations, each adding its immediate to one source
    for (int index = 1; index <= LOAD_OPS; index++) begin
      logic [31:0] imm;
      imm = $urandom;
      payload[index] = '0;
      payload[index].rob_idx = ROB_IDX_W'(index);
      payload[index].fu = FU_ALU;
      payload[index].op = OP_W'(ALU_ADD);
      payload[index].prd = PREG_W'(index);
      payload[index].rd_used = 1'b1;
      payload[index].rs1_used = 1'b1;
      payload[index].src2_imm = 1'b1;
      payload[index].imm = imm;
      completions[index] = 0;
      done_at[index] = -1;
    end
    payload[1].prs1 = PREG_W'(LOAD_PREG);
    payload[2].prs1 = PREG_W'(1);
    payload[3].prs1 = PREG_W'(2);
    payload[4].prs1 = PREG_W'(1);
    payload[5].prs1 = PREG_W'(LOAD_PREG);
    payload[5].br_mask = br_mask_t'(1);
    expected[1] = load_value + sext32(payload[1].imm);
    expected[2] = expected[1] + sext32(payload[2].imm);
    expected[3] = expected[2] + sext32(payload[3].imm);
    expected[4] = expected[1] + sext32(payload[4].imm);
    expected[5] = load_value + sext32(payload[5].imm);

    // Completion cycles after the speculative wakeup. A hit gives the data
    // with the confirm, and the consumer wakes its dependants from execute. A
    // miss returns the data three cycles after a firm wakeup, and the
    // consumer then wakes its dependants at select.
    data_at = hit ? 3 : 9;
    want_at[1] = data_at + 1;
    want_at[5] = data_at + 1;
    want_at[2] = data_at + (hit ? 4 : 2);
    want_at[4] = want_at[2];
    want_at[3] = want_at[2] + 1;

    // Dispatch
    @(negedge clk);
    for (int slot = 0; slot < 3; slot++) begin
      pair_write_a[slot] = '{
          valid: 1'b1,
          payload: payload[slot+1],
          prs1_ready: 1'b0,
          prs2_ready: 1'b1
      };
    end
    for (int slot = 0; slot < 2; slot++) begin
      pair_write_b[slot] = '{
          valid: 1'b1,
          payload: payload[slot+4],
          prs1_ready: 1'b0,
          prs2_ready: 1'b1
      };
    end
    @(negedge clk);
    pair_write_a = '0;
    pair_write_b = '0;
    @(negedge clk);

    // Run from the speculative wakeup
    for (int step = 0; step < 24; step++) begin
      pair_load_wakeup = '0;
      pair_confirm = '0;
      pair_load_wb = '0;
      pair_flush = '0;
      if (step == 0) begin
        pair_load_wakeup = '{valid: 1'b1, preg: PREG_W'(LOAD_PREG), speculative: 1'b1};
      end
      if (step == 3) begin
        pair_confirm = '{valid: 1'b1, preg: PREG_W'(LOAD_PREG), hit: hit};
        if (with_kill) begin
          pair_flush[0] =
              decode_flush('{valid: 1'b1, kind: FLUSH_BRANCH, ckpt_id: '0, default: '0});
        end
      end
      if (!hit && step == 6) begin
        pair_load_wakeup = '{valid: 1'b1, preg: PREG_W'(LOAD_PREG), speculative: 1'b0};
      end
      if (step == data_at)
        pair_load_wb = '{valid: 1'b1, prd: PREG_W'(LOAD_PREG), value: load_value};
      #1;
      if (step == 3) begin
        check("both consumers in execute",
              u_pair_bypass.ex_valid_q[0] && u_pair_bypass.ex_valid_q[1]);
        check("cancel drops both consumers", pair_cancel_a[0] == !hit && pair_cancel_b[0] == !hit);
        check("first consumer wakes its dependants only on a hit", pair_wakeup_a[1].valid == hit);
        check("second consumer wakes nothing when killed or cancelled",
              pair_wakeup_b[1].valid == (hit && !with_kill));
      end
      for (int alu = 0; alu < 2; alu++) begin
        if (pair_complete[alu].valid) begin
          int index;
          index = int'(pair_complete[alu].rob_idx);
          completions[index]++;
          done_at[index] = step;
          check($sformatf("op %0d value %h want %h", index, pair_wb[alu].value, expected[index]),
                pair_wb[alu].valid && pair_wb[alu].prd == PREG_W'(index) &&
                pair_wb[alu].value == expected[index]);
        end
      end
      @(negedge clk);
    end
    idle_inputs();

    // Every operation completes once, at the cycle the wakeup rules give
    for (int index = 1; index <= LOAD_OPS; index++) begin
      if (with_kill && index == LOAD_KILLED_OP) begin
        check("killed consumer never completes", completions[index] == 0);
      end else begin
        check($sformatf("op %0d completed %0d times", index, completions[index]),
              completions[index] == 1);
        check($sformatf("op %0d completed at %0d, want %0d", index, done_at[index], want_at[index]),
              done_at[index] == want_at[index]);
      end
    end
    check("queues empty", pair_count_a == '0 && pair_count_b == '0);
    finish_test(name, errors_before);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("execute testbench, seed %0d", seed);
    do_reset();

    run_bypass("register read and bypass", 3000);
    run_alu_stream("alu results", FU_ALU, ALU_OPS, 1'b0);
    run_alu_stream("branch resolution", FU_BRANCH, BRANCH_OPS, 1'b0);
    run_alu_stream("csr access", FU_CSR, CSR_OPS, 1'b0);
    run_alu_stream("alu mix with flushes and releases", FU_NONE, ALU_OPS, 1'b1);
    run_muldiv("multiply stream", MULDIV_OPS, 1'b0, 0, 0);
    run_muldiv("multiply and divide mix", MULDIV_OPS / 3, 1'b0, 30, 0);
    run_muldiv("muldiv with flushes and releases", MULDIV_OPS / 3, 1'b1, 30, 0);
    run_muldiv("muldiv reset in traffic", MULDIV_OPS / 5, 1'b0, 30, MULDIV_OPS / 10);
    run_divider_flush("divider flush while busy");
    run_divide_beside_multiplies("divide beside multiplies on the shared writeback");
    run_chain("dependent chain through queue, bypass and ALU");
    run_load_consumers("load hit wakes a chain on both ALUs", 1'b1, 1'b0);
    run_load_consumers("load miss cancels one level on both ALUs", 1'b0, 1'b0);
    run_load_consumers("load miss with a consumer killed at the cancel", 1'b0, 1'b1);
    run_load_consumers("load hit with a consumer killed at the confirm", 1'b1, 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("execute testbench failed");
    $finish;
  end

endmodule
