// CSR unit testbench

module tb_csr;
  import bsm_pkg::*;

  localparam time CLK_PERIOD = 10ns;

  // Register numbers as software sees them
  localparam logic [11:0] MSTATUS = 12'h300;
  localparam logic [11:0] MISA = 12'h301;
  localparam logic [11:0] MIE = 12'h304;
  localparam logic [11:0] MTVEC = 12'h305;
  localparam logic [11:0] MCOUNTEREN = 12'h306;
  localparam logic [11:0] MENVCFG = 12'h30A;
  localparam logic [11:0] MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] MHPMEVENT3 = 12'h323;
  localparam logic [11:0] MHPMEVENT31 = 12'h33F;
  localparam logic [11:0] MSCRATCH = 12'h340;
  localparam logic [11:0] MEPC = 12'h341;
  localparam logic [11:0] MCAUSE = 12'h342;
  localparam logic [11:0] MTVAL = 12'h343;
  localparam logic [11:0] MIP = 12'h344;
  localparam logic [11:0] MCYCLE = 12'hB00;
  localparam logic [11:0] MINSTRET = 12'hB02;
  localparam logic [11:0] MHPMCOUNTER3 = 12'hB03;
  localparam logic [11:0] MHPMCOUNTER31 = 12'hB1F;
  localparam logic [11:0] CYCLE = 12'hC00;
  localparam logic [11:0] TIME = 12'hC01;
  localparam logic [11:0] INSTRET = 12'hC02;
  localparam logic [11:0] HPMCOUNTER3 = 12'hC03;
  localparam logic [11:0] HPMCOUNTER31 = 12'hC1F;
  localparam logic [11:0] MVENDORID = 12'hF11;
  localparam logic [11:0] MHARTID = 12'hF14;

  // Fields of mstatus and the values a read gives
  localparam logic [XLEN-1:0] MPRV = 64'h0000_0000_0002_0000;
  localparam logic [XLEN-1:0] TW = 64'h0000_0000_0020_0000;
  localparam logic [XLEN-1:0] MPP_M = 64'h0000_0000_0000_1800;
  localparam logic [XLEN-1:0] MPIE = 64'h0000_0000_0000_0080;
  localparam logic [XLEN-1:0] MIE_BIT = 64'h0000_0000_0000_0008;
  localparam logic [XLEN-1:0] UXL_64 = 64'h0000_0002_0000_0000;

  // Context copy slots of mstatus and menvcfg
  localparam int unsigned STATE_MSTATUS = 0;
  localparam int unsigned STATE_MENVCFG = 11;
  localparam int unsigned STATE_COUNT = 12;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  config_e cfg;
  logic [NUM_THREADS-1:0] irq_timer;
  logic [NUM_THREADS-1:0] irq_software;
  logic [NUM_THREADS-1:0] irq_external;
  csr_access_t access;
  csr_result_t result;
  retire_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire;
  flush_t [NUM_THREADS-1:0] flush;
  trap_req_t [NUM_THREADS-1:0] trap_req;
  logic [NUM_THREADS-1:0][XLEN-1:0] trap_vector;
  logic [NUM_THREADS-1:0] mret;
  logic [NUM_THREADS-1:0][XLEN-1:0] mepc;
  priv_e [NUM_THREADS-1:0] priv;
  logic [NUM_THREADS-1:0] irq_pending;
  logic [NUM_THREADS-1:0][CAUSE_W-1:0] irq_cause;
  logic [NUM_THREADS-1:0] wfi_wake;
  logic [NUM_THREADS-1:0] wfi_legal;
  switch_t mode_switch;
  err_t err;

  int unsigned passed = 0;
  int unsigned failed = 0;

  bsm_csr dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .irq_timer_i   (irq_timer),
      .irq_software_i(irq_software),
      .irq_external_i(irq_external),
      .access_i      (access),
      .result_o      (result),
      .retire_i      (retire),
      .flush_i       ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .trap_req_i    (trap_req),
      .trap_vector_o (trap_vector),
      .mret_i        (mret),
      .mepc_o        (mepc),
      .priv_o        (priv),
      .irq_pending_o (irq_pending),
      .irq_cause_o   (irq_cause),
      .wfi_wake_o    (wfi_wake),
      .wfi_legal_o   (wfi_legal),
      .switch_i      (mode_switch),
      .err_o         (err)
  );

  always #(CLK_PERIOD / 2) clk = ~clk;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(config_e new_cfg);
    @(negedge clk);
    rst_ni = 1'b0;
    cfg = new_cfg;
    access = '0;
    retire = '0;
    flush = '0;
    trap_req = '0;
    mret = '0;
    irq_timer = '0;
    irq_software = '0;
    irq_external = '0;
    mode_switch = '0;
    step(2);
    rst_ni = 1'b1;
    step();
  endtask

  // Send an access from execute and sample the answer in the same cycle
  task automatic csr_access(int t, csr_op_e op, logic [11:0] addr, logic [XLEN-1:0] operand,
                            bit writes, output logic [XLEN-1:0] rdata, output bit illegal);
    access.valid = 1'b1;
    access.thread = t[0];
    access.op = op;
    access.addr = addr;
    access.operand = operand;
    access.writes = writes;
    #1;
    rdata   = result.rdata;
    illegal = result.illegal;
    step();
    access = '0;
  endtask

  task automatic retire_csr(int t);
    retire[t][0].valid = 1'b1;
    retire[t][0].fu = FU_CSR;
    step();
    retire = '0;
  endtask

  task automatic csr_read(int t, logic [11:0] addr, output logic [XLEN-1:0] value,
                          output bit illegal);
    csr_access(t, CSR_RS, addr, '0, 1'b0, value, illegal);
  endtask

  task automatic csr_write(int t, logic [11:0] addr, logic [XLEN-1:0] value);
    logic [XLEN-1:0] old;
    bit illegal;
    csr_access(t, CSR_RW, addr, value, 1'b1, old, illegal);
    check(!illegal, $sformatf("write to %h legal", addr));
    retire_csr(t);
  endtask

  task automatic expect_read(int t, logic [11:0] addr, logic [XLEN-1:0] value, string what);
    logic [XLEN-1:0] got;
    bit illegal;
    csr_read(t, addr, got, illegal);
    check(!illegal && got === value, $sformatf("%s: read %h, expected %h", what, got, value));
  endtask

  task automatic expect_illegal(int t, csr_op_e op, logic [11:0] addr, bit writes, string what);
    logic [XLEN-1:0] got;
    bit illegal;
    csr_access(t, op, addr, 64'h1, writes, got, illegal);
    check(illegal, what);
  endtask

  task automatic take_trap(int t, bit interrupt, logic [CAUSE_W-1:0] cause, logic [XLEN-1:0] epc,
                           logic [XLEN-1:0] tval, output logic [XLEN-1:0] vector);
    trap_req[t].valid = 1'b1;
    trap_req[t].is_interrupt = interrupt;
    trap_req[t].cause = cause;
    trap_req[t].epc = epc;
    trap_req[t].tval = tval;
    #1;
    vector = trap_vector[t];
    step();
    trap_req = '0;
  endtask

  task automatic test_reset_values();
    $display("test: reset values");
    do_reset(CFG_SPLIT_BOTH);
    expect_read(0, MSTATUS, 64'h0000_0002_0000_0000, "mstatus after reset");
    expect_read(0, MISA, 64'h8000_0000_0010_1101, "misa");
    expect_read(0, MHARTID, 64'd0, "mhartid of thread 0");
    expect_read(1, MHARTID, 64'd1, "mhartid of thread 1");
    expect_read(0, MTVEC, 64'd0, "mtvec after reset");
    expect_read(1, MVENDORID, 64'd0, "mvendorid");
    check(priv[0] == PRIV_M && priv[1] == PRIV_M, "both threads start in M mode");
    check(wfi_legal == '1, "wfi legal in both threads after reset");
    expect_read(0, MENVCFG, 64'd0, "menvcfg after reset");
    do_reset(CFG_REDUNDANT);
    expect_read(1, MHARTID, 64'd0, "mhartid of thread 1 in a redundant pair");
  endtask

  task automatic test_write_commit();
    logic [XLEN-1:0] old;
    bit illegal;
    $display("test: writes commit at retirement and drop on a flush");
    do_reset(CFG_SPLIT_BOTH);
    csr_access(0, CSR_RW, MSCRATCH, 64'h1234_5678_9abc_def0, 1'b1, old, illegal);
    check(old == 0 && !illegal, "csrrw returns the old value");
    expect_read(0, MSCRATCH, 64'd0, "value held until retirement");
    retire_csr(0);
    expect_read(0, MSCRATCH, 64'h1234_5678_9abc_def0, "value written at retirement");
    expect_read(1, MSCRATCH, 64'd0, "other thread untouched");

    csr_access(0, CSR_RW, MSCRATCH, 64'h55, 1'b1, old, illegal);
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_THREAD;
    step();
    flush = '0;
    retire_csr(0);
    expect_read(0, MSCRATCH, 64'h1234_5678_9abc_def0, "flushed write dropped");
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_RECOVERY;
    csr_access(0, CSR_RW, MSCRATCH, 64'h66, 1'b1, old, illegal);
    flush = '0;
    retire_csr(0);
    expect_read(0, MSCRATCH, 64'h1234_5678_9abc_def0, "write flushed in its own cycle dropped");
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_BRANCH;
    csr_access(0, CSR_RW, MSCRATCH, 64'h77, 1'b1, old, illegal);
    flush = '0;
    retire_csr(0);
    expect_read(0, MSCRATCH, 64'h77, "a branch kill leaves the write at the head");
    csr_write(0, MSCRATCH, 64'h1234_5678_9abc_def0);

    csr_access(0, CSR_RS, MSCRATCH, 64'h0f, 1'b1, old, illegal);
    retire_csr(0);
    expect_read(0, MSCRATCH, 64'h1234_5678_9abc_deff, "csrrs sets bits");
    csr_access(0, CSR_RCI, MSCRATCH, 64'h1f, 1'b1, old, illegal);
    retire_csr(0);
    expect_read(0, MSCRATCH, 64'h1234_5678_9abc_dee0, "csrrci clears bits");

    csr_write(0, MEPC, 64'h8000_0007);
    expect_read(0, MEPC, 64'h8000_0004, "mepc low bits read zero");
    csr_write(0, MTVEC, 64'h8000_0103);
    expect_read(0, MTVEC, 64'h8000_0101, "mtvec reserved mode bit reads zero");
    csr_write(0, MIE, '1);
    expect_read(0, MIE, 64'h888, "mie keeps the M interrupt bits");
    csr_write(0, MSTATUS, '1);
    expect_read(0, MSTATUS, 64'h0000_0002_0022_1888, "mstatus writable fields");
  endtask

  task automatic test_illegal();
    $display("test: illegal accesses");
    do_reset(CFG_SPLIT_BOTH);
    expect_illegal(0, CSR_RS, TIME, 1'b0, "time is not implemented");
    expect_illegal(0, CSR_RS, 12'h7c0, 1'b0, "custom register not implemented");
    expect_illegal(0, CSR_RW, MHARTID, 1'b1, "write to mhartid refused");
    expect_illegal(0, CSR_RW, CYCLE, 1'b1, "write to cycle refused");
  endtask

  task automatic test_traps();
    logic [XLEN-1:0] vector;
    $display("test: trap entry and mret");
    do_reset(CFG_SPLIT_BOTH);
    csr_write(1, MTVEC, 64'h4000);
    csr_write(1, MSTATUS, 64'h8);
    take_trap(1, 1'b0, CAUSE_W'(EXC_ILLEGAL), 64'h1234, 64'hbad, vector);
    check(vector == 64'h4000, "exception goes to the base");
    expect_read(1, MEPC, 64'h1234, "mepc from the trap");
    expect_read(1, MCAUSE, 64'd2, "mcause from the trap");
    expect_read(1, MTVAL, 64'hbad, "mtval from the trap");
    expect_read(1, MSTATUS, 64'h0000_0002_0000_1880, "MPIE set, MIE cleared, MPP is M");

    // Drop to U mode through mret
    csr_write(1, MSTATUS, 64'h0000_0000_0000_0080);
    mret[1] = 1'b1;
    #1;
    check(mepc[1] == 64'h1234, "mepc output for mret");
    step();
    mret = '0;
    check(priv[1] == PRIV_U, "mret returns to U mode");
    expect_illegal(1, CSR_RS, MSTATUS, 1'b0, "U mode cannot read mstatus");
    expect_illegal(1, CSR_RS, CYCLE, 1'b0, "cycle hidden by mcounteren");

    // Interrupt from U mode, vectored
    csr_write(0, MIE, 64'h80);
    take_trap(1, 1'b1, IRQ_M_TIMER, 64'h2000, '0, vector);
    check(priv[1] == PRIV_M, "trap from U enters M mode");
    expect_read(1, MCAUSE, 64'h8000_0000_0000_0007, "interrupt bit in mcause");
    expect_read(1, MSTATUS, 64'h0000_0002_0000_0080, "MPP is U, MPIE from MIE");
    csr_write(1, MTVEC, 64'h4001);
    take_trap(1, 1'b1, IRQ_M_TIMER, 64'h2004, '0, vector);
    check(vector == 64'h4000 + 4 * 7, "vectored interrupt goes to base plus four times cause");
    take_trap(1, 1'b0, CAUSE_W'(EXC_ECALL_M), 64'h2008, '0, vector);
    check(vector == 64'h4000, "vectored exceptions go to the base");
  endtask

  task automatic test_interrupts();
    logic [XLEN-1:0] old;
    bit illegal;
    $display("test: interrupt pending, priority and wake");
    do_reset(CFG_SPLIT_BOTH);
    irq_timer[0] = 1'b1;
    step();
    check(!wfi_wake[0] && !irq_pending[0], "disabled interrupt neither wakes nor traps");
    expect_read(0, MIP, 64'h80, "mip shows the timer line");
    csr_write(0, MIE, 64'h888);
    check(wfi_wake[0] && !irq_pending[0], "enabled interrupt wakes WFI with MIE clear");
    csr_write(0, MSTATUS, 64'h8);
    check(irq_pending[0] && irq_cause[0] == IRQ_M_TIMER, "timer interrupt pending");
    irq_software[0] = 1'b1;
    step();
    check(irq_cause[0] == IRQ_M_SOFTWARE, "software ranks above timer");
    irq_external[0] = 1'b1;
    step();
    check(irq_cause[0] == IRQ_M_EXTERNAL, "external ranks above software");
    check(!irq_pending[1], "thread 1 has its own lines");

    // Close the window with the write that disables interrupts
    csr_access(0, CSR_RC, MSTATUS, 64'h8, 1'b1, old, illegal);
    check(irq_pending[0], "clearing MIE waits for its retirement");
    retire[0][0].valid = 1'b1;
    retire[0][0].fu = FU_CSR;
    #1;
    check(irq_pending[0], "pending up to the retiring edge");
    step();
    retire = '0;
    check(!irq_pending[0] && wfi_wake[0], "retired MIE clear masks at once, wake stays");
    csr_write(0, MSTATUS, 64'h8);
    check(irq_pending[0], "MIE set again");
    csr_write(0, MIE, 64'h0);
    check(!irq_pending[0] && !wfi_wake[0], "retired mie clear masks at once");
    csr_write(0, MIE, 64'h888);
    irq_timer = '0;
    irq_software = '0;
    irq_external = '0;
    step();
    check(!irq_pending[0] && !wfi_wake[0], "level interrupt gone");

    // A redundant pair follows the lines of thread 0
    do_reset(CFG_REDUNDANT);
    csr_write(1, MIE, 64'h800);
    csr_write(1, MSTATUS, 64'h8);
    irq_external[1] = 1'b1;
    step();
    check(!irq_pending[1], "thread 1 lines ignored in a redundant pair");
    irq_external[0] = 1'b1;
    step();
    check(irq_pending[1], "thread 0 lines reach both copies");
  endtask

  task automatic test_counters();
    logic [XLEN-1:0] first;
    logic [XLEN-1:0] second;
    bit illegal;
    $display("test: counters");
    do_reset(CFG_SPLIT_BOTH);
    csr_read(0, MCYCLE, first, illegal);
    step(9);
    csr_read(0, MCYCLE, second, illegal);
    check(second - first == 10, $sformatf("mcycle counts cycles (%0d)", second - first));
    csr_write(0, MINSTRET, 64'd100);
    expect_read(0, MINSTRET, 64'd100, "minstret written, the writing instruction not counted");
    for (int n = 0; n < 4; n++) begin
      retire[0][0].valid = 1'b1;
      retire[0][1].valid = 1'b1;
      retire[0][2].valid = n < 2;
      step();
    end
    retire = '0;
    expect_read(0, MINSTRET, 64'd110, "minstret counts every retiring slot");
    csr_write(0, MCOUNTINHIBIT, 64'h5);
    csr_read(0, MCYCLE, first, illegal);
    retire[0][0].valid = 1'b1;
    step(3);
    retire = '0;
    csr_read(0, MCYCLE, second, illegal);
    check(first == second, "mcountinhibit stops mcycle");
    expect_read(0, MINSTRET, 64'd111, "mcountinhibit stops minstret after its own write");
    csr_write(0, MCOUNTEREN, 64'h5);
    expect_read(0, MCOUNTEREN, 64'h5, "mcounteren keeps CY and IR");
    expect_read(0, INSTRET, 64'd111, "instret mirrors minstret");
  endtask


  // Both copies of a redundant pair send one access, the second many cycles after the first
  task automatic pair_access(int first, int gap, csr_op_e op, logic [11:0] addr,
                             logic [XLEN-1:0] operand, bit writes,
                             output logic [XLEN-1:0] first_value,
                             output logic [XLEN-1:0] second_value, output bit second_illegal);
    bit illegal;
    csr_access(first, op, addr, operand, writes, first_value, illegal);
    step(gap);
    csr_access(1 - first, op, addr, operand, writes, second_value, second_illegal);
  endtask

  task automatic retire_pair_csr();
    retire[0][0].valid = 1'b1;
    retire[0][0].fu = FU_CSR;
    retire[1][0].valid = 1'b1;
    retire[1][0].fu = FU_CSR;
    step();
    retire = '0;
  endtask

  // Read a register of one context without a CSR access
  function automatic logic [XLEN-1:0] context_reg(int t, int index);
    return dut.context_state[t][index];
  endfunction

  task automatic test_pair_access();
    logic [XLEN-1:0] first_value;
    logic [XLEN-1:0] second_value;
    logic [XLEN-1:0] own_cycle;
    bit illegal;
    bit errors;
    $display("test: paired CSR accesses in redundant mode");
    do_reset(CFG_SPLIT_BOTH);
    csr_write(0, MSCRATCH, 64'h1111);
    csr_write(1, MSCRATCH, 64'h2222);
    cfg = CFG_REDUNDANT;
    step();
    errors = 1'b0;

    // Copy 0 first, then copy 1 forty cycles later
    pair_access(0, 40, CSR_RS, MSCRATCH, '0, 1'b0, first_value, second_value, illegal);
    errors |= err.valid;
    check(first_value == 64'h1111 && second_value == 64'h1111 && !illegal, $sformatf(
          "copy 1 gets copy 0's sample (%h, %h)", first_value, second_value));

    // Copy 1 first
    pair_access(1, 25, CSR_RS, MSCRATCH, '0, 1'b0, first_value, second_value, illegal);
    errors |= err.valid;
    check(first_value == 64'h2222 && second_value == 64'h2222, $sformatf(
          "copy 0 gets copy 1's sample in the other order (%h, %h)", first_value, second_value));

    // A counter read by a pair is sampled once
    pair_access(0, 37, CSR_RS, MCYCLE, '0, 1'b0, first_value, second_value, illegal);
    errors |= err.valid;
    own_cycle = context_reg(1, 9);
    check(second_value == first_value && own_cycle > first_value + 30, $sformatf(
          "mcycle sampled once: %0d for both copies, thread 1 counts %0d", first_value, own_cycle));
    pair_access(1, 12, CSR_RS, MINSTRET, '0, 1'b0, first_value, second_value, illegal);
    errors |= err.valid;
    check(second_value == first_value, "minstret sampled once in the other order");

    // A paired write lands in each context at retirement, built on the sampled value
    pair_access(0, 9, CSR_RS, MSCRATCH, 64'hf000, 1'b1, first_value, second_value, illegal);
    errors |= err.valid;
    check(context_reg(0, 3) == 64'h1111 && context_reg(1, 3) == 64'h2222,
          "paired write waits for retirement");
    retire_pair_csr();
    check(context_reg(0, 3) == 64'hf111 && context_reg(1, 3) == 64'hf111,
          "both contexts take the write built on the first copy's value");
    step();
    check(!errors && !err.valid, "no divergence reported for matching pairs");
  endtask

  task automatic test_pair_mismatch();
    logic [XLEN-1:0] first_value;
    logic [XLEN-1:0] second_value;
    bit illegal;
    $display("test: paired CSR accesses that differ");
    do_reset(CFG_REDUNDANT);

    // Operand differs
    csr_access(0, CSR_RW, MSCRATCH, 64'h5, 1'b1, first_value, illegal);
    step(6);
    csr_access(1, CSR_RW, MSCRATCH, 64'h7, 1'b1, second_value, illegal);
    check(
        err.valid && err.kind == ERR_DIVERGENCE && err.syndrome[14] && !err.syndrome[12]
          && !err.syndrome[13] && !err.syndrome[15] && err.syndrome[11:0] == MSCRATCH,
        $sformatf("operand mismatch raises a divergence (syndrome %h)", err.syndrome));
    step();
    check(!err.valid, "divergence reported for one cycle");
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_RECOVERY;
    flush[1].valid = 1'b1;
    flush[1].kind  = FLUSH_RECOVERY;
    step();
    flush = '0;

    // Address, operation and write flag differ
    csr_access(1, CSR_RS, MEPC, '0, 1'b0, first_value, illegal);
    csr_access(0, CSR_RC, MTVAL, '0, 1'b1, second_value, illegal);
    check(
        err.valid && err.syndrome[12] && err.syndrome[13] && err.syndrome[15]
          && err.syndrome[11:0] == MEPC,
        $sformatf("address, operation and write mismatch named in the syndrome (%h)", err.syndrome
        ));
    step();
  endtask

  task automatic test_pair_drop();
    logic [XLEN-1:0] first_value;
    logic [XLEN-1:0] second_value;
    bit illegal;
    $display("test: flushes drop a recorded pair access");
    do_reset(CFG_REDUNDANT);
    csr_write(0, MSCRATCH, 64'haaaa);
    csr_write(1, MSCRATCH, 64'hbbbb);
    retire = '0;

    // A thread flush of the other copy drops the record
    csr_access(0, CSR_RS, MSCRATCH, '0, 1'b0, first_value, illegal);
    step(3);
    flush[1].valid = 1'b1;
    flush[1].kind  = FLUSH_THREAD;
    step();
    flush = '0;
    csr_access(1, CSR_RS, MSCRATCH, '0, 1'b0, second_value, illegal);
    check(second_value == 64'hbbbb && !err.valid,
          "after a thread flush the next copy reads as a first copy");
    csr_access(0, CSR_RS, MSCRATCH, '0, 1'b0, first_value, illegal);
    check(first_value == 64'hbbbb, "which the other copy then pairs with");

    // A recovery flush drops it too
    csr_access(0, CSR_RS, MCYCLE, '0, 1'b0, first_value, illegal);
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_RECOVERY;
    flush[1].valid = 1'b1;
    flush[1].kind  = FLUSH_RECOVERY;
    step();
    flush = '0;
    step(5);
    csr_access(1, CSR_RS, MCYCLE, '0, 1'b0, second_value, illegal);
    check(second_value > first_value + 4, "after a recovery flush the counter is read again");
    csr_access(0, CSR_RS, MCYCLE, '0, 1'b0, first_value, illegal);
    check(first_value == second_value && !err.valid, "and the new pair shares that sample");

    // Split mode never pairs
    cfg = CFG_SPLIT_BOTH;
    step();
    csr_access(0, CSR_RS, MSCRATCH, '0, 1'b0, first_value, illegal);
    csr_access(1, CSR_RS, MSCRATCH, '0, 1'b0, second_value, illegal);
    check(first_value == 64'haaaa && second_value == 64'hbbbb, "split mode reads each context");
  endtask

  task automatic test_context_switch();
    logic [XLEN-1:0] vector;
    bit same;
    $display("test: context copy, reset and parking at mode switches");
    do_reset(CFG_SPLIT_BOTH);

    // Make the contexts differ in every register
    csr_write(0, MTVEC, 64'h8000_1000);
    csr_write(0, MSCRATCH, 64'h1234);
    csr_write(0, MIE, 64'h888);
    csr_write(0, MCOUNTEREN, 64'h5);
    csr_write(0, MCOUNTINHIBIT, 64'h4);
    csr_write(0, MINSTRET, 64'd500);
    take_trap(0, 1'b0, CAUSE_W'(EXC_ILLEGAL), 64'h8000_0040, 64'hdead, vector);
    csr_write(0, MSTATUS, 64'h80);
    mret[0] = 1'b1;
    step();
    mret = '0;
    csr_write(1, MSCRATCH, 64'h9999);
    csr_write(1, MTVEC, 64'h4000);
    step(20);
    check(priv[0] == PRIV_U && priv[1] == PRIV_M, "contexts differ before the switch");

    // Split to redundant: context 1 becomes a copy of context 0
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_COPY;
    cfg = CFG_REDUNDANT;
    step();
    mode_switch = '0;
    same = 1'b1;
    for (int i = 0; i < STATE_COUNT; i++) same = same && context_reg(0, i) == context_reg(1, i);
    check(same && priv[1] == PRIV_U, "T1_COPY copies every register, counters and privilege");
    step(15);
    check(context_reg(0, 9) == context_reg(1, 9) && context_reg(0, 10) == context_reg(1, 10),
          "counters stay equal after the copy");
    check(dut.hartid[1] == '0, "the copy reports hart 0");

    // Redundant to split: context 1 takes its reset values in M mode
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_RESET;
    cfg = CFG_SPLIT_BOTH;
    step();
    mode_switch = '0;
    same = 1'b1;
    for (int i = 1; i < STATE_COUNT; i++) if (i != 9) same = same && context_reg(1, i) == '0;
    check(same && context_reg(1, 0) == 64'h0000_0002_0000_0000 && context_reg(1, 9
          ) < 3 && priv[1] == PRIV_M, "T1_RESET gives context 1 its reset values");
    check(context_reg(0, 3) == 64'h1234 && priv[0] == PRIV_U, "context 0 untouched by the reset");
    expect_read(1, MHARTID, 64'd1, "split mode reports hart 1 again");

    // Parking keeps context 1 and stops its cycle counter
    csr_write(1, MSCRATCH, 64'h7777);
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_PARK;
    cfg = CFG_SPLIT_PARKED;
    irq_timer[1] = 1'b1;
    step();
    mode_switch = '0;
    vector = context_reg(1, 9);
    step(10);
    check(context_reg(1, 9) == vector && context_reg(1, 3) == 64'h7777,
          "parked context kept, its mcycle stopped");
    check(!wfi_wake[1] && !irq_pending[1], "parked thread sees no interrupt lines");
    irq_timer = '0;
  endtask

  // Copy context 0 in the cycle right after a retirement, whose count must come along
  task automatic test_counter_copy();
    $display("test: context copy right after a retirement");
    do_reset(CFG_SPLIT_BOTH);
    csr_write(0, MINSTRET, 64'd40);
    retire[0][0].valid = 1'b1;
    retire[0][1].valid = 1'b1;
    retire[0][2].valid = 1'b1;
    step();
    retire = '0;
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_COPY;
    cfg = CFG_REDUNDANT;
    step();
    mode_switch = '0;
    check(context_reg(0, 10) == 64'd43 && context_reg(1, 10) == 64'd43, $sformatf(
          "minstret copied with the last group counted (%0d, %0d)",
          context_reg(
              0, 10
          ),
          context_reg(
              1, 10
          )
          ));
    expect_read(1, MINSTRET, 64'd43, "the copy reads the same count");
  endtask

  // Count across the borders of the counters' parts, reading every cycle
  task automatic test_counter_carries();
    logic [XLEN-1:0] starts[4];
    logic [XLEN-1:0] first;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] other;
    bit illegal;
    bit exact;
    $display("test: counter carries between parts");
    do_reset(CFG_SPLIT_BOTH);
    starts = '{
        64'h0000_0000_0000_fff0,
        64'h0000_ffff_ffff_fff4,
        64'hffff_ffff_ffff_fff6,
        64'h1234_ffff_0000_fffa
    };
    foreach (starts[i]) begin
      csr_write(0, MCYCLE, starts[i]);
      csr_read(0, MCYCLE, first, illegal);
      check(first - starts[i] < 3, $sformatf("mcycle %h read %h after its write", starts[i], first
            ));
      exact = 1'b1;
      for (int n = 1; n <= 24; n++) begin
        csr_read(0, MCYCLE, value, illegal);
        if (value != first + XLEN'(n)) begin
          exact = 1'b0;
          $display("  mcycle read %h, expected %h", value, first + XLEN'(n));
        end
      end
      check(exact, $sformatf("mcycle from %h counts exactly", starts[i]));

      // Retire three a cycle, and read each cycle
      csr_write(0, MINSTRET, starts[i]);
      expect_read(0, MINSTRET, starts[i], "minstret written near a part border");
      exact = 1'b1;
      retire[0][0].valid = 1'b1;
      retire[0][1].valid = 1'b1;
      retire[0][2].valid = 1'b1;
      for (int n = 0; n < 12; n++) begin
        csr_read(0, MINSTRET, value, illegal);
        if (value != starts[i] + XLEN'(3 * n)) begin
          exact = 1'b0;
          $display("  minstret read %h, expected %h", value, starts[i] + XLEN'(3 * n));
        end
      end
      retire = '0;
      check(exact, $sformatf("minstret from %h counts exactly", starts[i]));
      expect_read(0, MINSTRET, starts[i] + XLEN'(36), "minstret after the last group");
    end

    // Copy a count that is about to carry into context 1
    csr_write(0, MCYCLE, 64'h0000_0000_ffff_fffd);
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_COPY;
    cfg = CFG_REDUNDANT;
    step();
    mode_switch = '0;
    exact = 1'b1;
    first = dut.g_context[1].u_context.mcycle;
    for (int n = 1; n <= 8; n++) begin
      step();
      value = dut.g_context[0].u_context.mcycle;
      other = dut.g_context[1].u_context.mcycle;
      if (other != value || other != first + XLEN'(n)) exact = 1'b0;
    end
    check(exact && value > 64'h0000_0001_0000_0000, $sformatf(
          "copied mcycle carries with its source (%h, %h)", value, other));
  endtask

  // Enter U mode from M mode through mret with MPP at U
  task automatic return_to_user(int t);
    mret[t] = 1'b1;
    step();
    mret = '0;
  endtask

  task automatic test_status_fields();
    logic [XLEN-1:0] vector;
    logic [XLEN-1:0] old;
    bit illegal;
    $display("test: mstatus MPRV and TW, and wfi legality");
    do_reset(CFG_SPLIT_BOTH);

    // Write, set and clear MPRV and TW
    csr_write(0, MSTATUS, MPRV);
    expect_read(0, MSTATUS, UXL_64 | MPRV, "MPRV writable");
    csr_write(0, MSTATUS, TW);
    expect_read(0, MSTATUS, UXL_64 | TW, "TW writable, MPRV cleared by the write");
    csr_access(0, CSR_RS, MSTATUS, MPRV, 1'b1, old, illegal);
    retire_csr(0);
    expect_read(0, MSTATUS, UXL_64 | MPRV | TW, "csrrs sets MPRV beside TW");
    csr_access(0, CSR_RC, MSTATUS, TW, 1'b1, old, illegal);
    check(old == (UXL_64 | MPRV | TW) && !illegal, "csrrc returns both fields");
    retire_csr(0);
    expect_read(0, MSTATUS, UXL_64 | MPRV, "csrrc clears TW alone");
    expect_read(1, MSTATUS, UXL_64, "thread 1 keeps its own fields");

    // Every other field reads as before
    csr_write(0, MSTATUS, 64'hffff_fffd_ffdd_e777);
    expect_read(0, MSTATUS, UXL_64, "fields other than MIE, MPIE, MPP, MPRV and TW ignore writes");
    csr_write(0, MSTATUS, 64'h0000_0000_0000_0800);
    expect_read(0, MSTATUS, UXL_64, "an MPP write of 01 gives 00");
    csr_write(0, MSTATUS, 64'h0000_0000_0000_1000);
    expect_read(0, MSTATUS, UXL_64, "an MPP write of 10 gives 00");

    // A flushed write of TW is dropped
    csr_access(0, CSR_RW, MSTATUS, TW, 1'b1, old, illegal);
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_THREAD;
    step();
    flush = '0;
    retire_csr(0);
    expect_read(0, MSTATUS, UXL_64, "flushed TW write dropped");
    check(wfi_legal[0], "wfi legal with the flushed TW write");

    // Keep M-mode wfi legal whatever TW holds
    csr_write(0, MSTATUS, TW | MPRV);
    check(wfi_legal[0] && priv[0] == PRIV_M, "wfi legal in M mode with TW set");

    // mret back to M keeps MPRV
    csr_write(0, MSTATUS, TW | MPRV | MPP_M);
    return_to_user(0);
    check(priv[0] == PRIV_M && wfi_legal[0], "mret with MPP at M stays in M mode");
    expect_read(0, MSTATUS, UXL_64 | MPRV | TW | MPIE, "mret to M keeps MPRV");

    // mret to U clears MPRV and makes wfi illegal under TW
    return_to_user(0);
    check(priv[0] == PRIV_U, "mret with MPP at U enters U mode");
    check(!wfi_legal[0], "wfi illegal in U mode with TW set");
    check(dut.context_state[0][STATE_MSTATUS] == (UXL_64 | TW | MPIE | MIE_BIT), $sformatf(
          "mret to U clears MPRV and keeps TW (mstatus %h)", dut.context_state[0][STATE_MSTATUS]));
    expect_illegal(0, CSR_RS, MSTATUS, 1'b0, "U mode cannot read mstatus");

    // A trap leaves MPRV and TW as they are
    take_trap(0, 1'b0, CAUSE_W'(EXC_ILLEGAL), 64'h100, 64'h1050_0073, vector);
    check(priv[0] == PRIV_M && wfi_legal[0], "trap from U enters M mode, wfi legal again");
    expect_read(0, MSTATUS, UXL_64 | TW | MPIE, "trap keeps TW, MPP is U");
    csr_write(0, MSTATUS, MPRV | TW);
    take_trap(0, 1'b0, CAUSE_W'(EXC_ECALL_M), 64'h104, 64'h0, vector);
    expect_read(0, MSTATUS, UXL_64 | MPRV | TW | MPP_M, "trap keeps MPRV");

    // U-mode wfi is legal when TW is clear
    csr_write(0, MSTATUS, 64'h0);
    return_to_user(0);
    check(priv[0] == PRIV_U && wfi_legal[0], "wfi legal in U mode with TW clear");
    check(wfi_legal[1], "thread 1 unaffected");
  endtask

  task automatic test_menvcfg();
    logic [XLEN-1:0] old;
    bit illegal;
    $display("test: menvcfg");
    do_reset(CFG_SPLIT_BOTH);
    csr_write(0, MENVCFG, '1);
    expect_read(0, MENVCFG, 64'h1, "menvcfg keeps FIOM alone");
    expect_read(1, MENVCFG, 64'h0, "thread 1 menvcfg untouched");
    csr_access(0, CSR_RCI, MENVCFG, 64'h1, 1'b1, old, illegal);
    check(old == 64'h1 && !illegal, "csrrci returns FIOM");
    retire_csr(0);
    expect_read(0, MENVCFG, 64'h0, "csrrci clears FIOM");
    csr_access(0, CSR_RSI, MENVCFG, 64'h1, 1'b1, old, illegal);
    retire_csr(0);
    expect_read(0, MENVCFG, 64'h1, "csrrsi sets FIOM");
    csr_write(0, MENVCFG, 64'hffff_ffff_ffff_fffe);
    expect_read(0, MENVCFG, 64'h0, "other bits ignore writes and FIOM is written 0");
    csr_write(0, MENVCFG, 64'h1);
    csr_access(0, CSR_RW, MENVCFG, 64'h0, 1'b1, old, illegal);
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_THREAD;
    step();
    flush = '0;
    retire_csr(0);
    expect_read(0, MENVCFG, 64'h1, "flushed menvcfg write dropped");

    // U mode has no access
    csr_write(0, MSTATUS, 64'h0);
    return_to_user(0);
    expect_illegal(0, CSR_RS, MENVCFG, 1'b0, "U mode cannot read menvcfg");
    expect_illegal(0, CSR_RW, MENVCFG, 1'b1, "U mode cannot write menvcfg");
    expect_illegal(0, CSR_RS, 12'h31A, 1'b0, "menvcfgh is not implemented on RV64");
  endtask

  task automatic test_hpm();
    logic [XLEN-1:0] old;
    bit illegal;
    bit zero;
    bit legal;
    $display("test: performance counters and events");
    do_reset(CFG_SPLIT_BOTH);

    // Read 0 and ignore writes in M mode
    for (int n = 3; n <= 31; n++) begin
      zero  = 1'b1;
      legal = 1'b1;
      csr_access(0, CSR_RW, MHPMCOUNTER3 + 12'(n - 3), '1, 1'b1, old, illegal);
      zero &= old == '0;
      legal &= !illegal;
      retire_csr(0);
      csr_access(0, CSR_RS, MHPMEVENT3 + 12'(n - 3), '1, 1'b1, old, illegal);
      zero &= old == '0;
      legal &= !illegal;
      retire_csr(0);
      csr_read(0, MHPMCOUNTER3 + 12'(n - 3), old, illegal);
      zero &= old == '0;
      legal &= !illegal;
      csr_read(0, MHPMEVENT3 + 12'(n - 3), old, illegal);
      zero &= old == '0;
      legal &= !illegal;
      csr_read(0, HPMCOUNTER3 + 12'(n - 3), old, illegal);
      zero &= old == '0;
      legal &= !illegal;
      check(zero && legal, $sformatf(
            "mhpmcounter%0d, mhpmevent%0d and hpmcounter%0d read 0", n, n, n));
    end
    expect_illegal(0, CSR_RW, HPMCOUNTER3, 1'b1, "write to hpmcounter3 refused");
    expect_illegal(0, CSR_RS, HPMCOUNTER31, 1'b1, "csrrs write to hpmcounter31 refused");
    csr_access(0, CSR_RS, HPMCOUNTER31, '0, 1'b0, old, illegal);
    check(!illegal && old == '0, "hpmcounter31 read without a write is legal in M mode");

    // Keep the neighbours of the ranges illegal
    expect_illegal(0, CSR_RS, 12'hB01, 1'b0, "0xB01 not implemented");
    expect_illegal(0, CSR_RS, 12'hB20, 1'b0, "0xB20 not implemented");
    expect_illegal(0, CSR_RS, 12'hB83, 1'b0, "mhpmcounter3h not implemented on RV64");
    expect_illegal(0, CSR_RS, 12'h321, 1'b0, "0x321 not implemented");
    expect_illegal(0, CSR_RS, 12'h322, 1'b0, "0x322 not implemented");
    expect_illegal(0, CSR_RS, 12'hC20, 1'b0, "0xC20 not implemented");
    expect_illegal(0, CSR_RS, 12'hC83, 1'b0, "hpmcounter3h not implemented on RV64");
    expect_illegal(0, CSR_RS, 12'h7A0, 1'b0, "tselect not implemented");

    // mcounteren keeps its HPM bits at 0, so U mode never reads them
    csr_write(0, MCOUNTEREN, '1);
    expect_read(0, MCOUNTEREN, 64'h5, "mcounteren HPM bits read 0");
    csr_write(0, MSTATUS, 64'h0);
    return_to_user(0);
    legal = 1'b0;
    for (int n = 3; n <= 31; n++) begin
      csr_read(0, HPMCOUNTER3 + 12'(n - 3), old, illegal);
      legal |= !illegal;
      csr_read(0, MHPMCOUNTER3 + 12'(n - 3), old, illegal);
      legal |= !illegal;
      csr_read(0, MHPMEVENT3 + 12'(n - 3), old, illegal);
      legal |= !illegal;
    end
    check(!legal, "hpmcounter, mhpmcounter and mhpmevent 3 to 31 illegal in U mode");
    csr_read(0, CYCLE, old, illegal);
    check(!illegal, "cycle still readable in U mode when mcounteren allows");
    csr_read(0, INSTRET, old, illegal);
    check(!illegal, "instret still readable in U mode when mcounteren allows");
    expect_illegal(0, CSR_RS, TIME, 1'b0, "time still illegal in U mode");
  endtask

  task automatic return_pair();
    mret = '1;
    step();
    mret = '0;
  endtask

  // Pair the new registers of a redundant pair as every other
  task automatic test_pair_new_csrs();
    logic [XLEN-1:0] first_value;
    logic [XLEN-1:0] second_value;
    bit illegal;
    bit errors;
    $display("test: paired accesses to mstatus fields, menvcfg and counters");
    do_reset(CFG_REDUNDANT);
    errors = 1'b0;

    pair_access(0, 11, CSR_RSI, MENVCFG, 64'h1, 1'b1, first_value, second_value, illegal);
    errors |= err.valid;
    check(first_value == '0 && second_value == '0 && !illegal, "menvcfg pair reads 0");
    check(context_reg(0, STATE_MENVCFG) == '0 && context_reg(1, STATE_MENVCFG) == '0,
          "paired menvcfg write waits for retirement");
    retire_pair_csr();
    check(context_reg(0, STATE_MENVCFG) == 64'h1 && context_reg(1, STATE_MENVCFG) == 64'h1,
          "both contexts take FIOM");

    pair_access(1, 5, CSR_RS, MSTATUS, TW | MPRV, 1'b1, first_value, second_value, illegal);
    errors |= err.valid;
    check(first_value == UXL_64 && second_value == UXL_64, "mstatus pair reads the same value");
    retire_pair_csr();
    check(context_reg(0, STATE_MSTATUS) == (UXL_64 | TW | MPRV) && context_reg(1, STATE_MSTATUS
          ) == (UXL_64 | TW | MPRV), "both contexts take MPRV and TW");

    pair_access(0, 20, CSR_RW, MHPMCOUNTER3 + 12'd4, '1, 1'b1, first_value, second_value, illegal);
    errors |= err.valid;
    check(first_value == '0 && second_value == '0 && !illegal, "mhpmcounter7 pair write legal");
    retire_pair_csr();
    pair_access(1, 3, CSR_RS, HPMCOUNTER31, '0, 1'b0, first_value, second_value, illegal);
    errors |= err.valid;
    check(second_value == '0 && !illegal, "hpmcounter31 pair reads 0");
    step();
    check(!errors && !err.valid, "no divergence for matching pairs");

    // A differing operand of a menvcfg pair is a divergence
    csr_access(0, CSR_RW, MENVCFG, 64'h0, 1'b1, first_value, illegal);
    step(4);
    csr_access(1, CSR_RW, MENVCFG, 64'h1, 1'b1, second_value, illegal);
    check(
        err.valid && err.kind == ERR_DIVERGENCE && err.syndrome[14] &&
          err.syndrome[11:0] == MENVCFG,
        $sformatf("menvcfg operand mismatch raises a divergence (syndrome %h)", err.syndrome));
    step();

    // A paired U-mode wfi follows both contexts' TW
    flush[0].valid = 1'b1;
    flush[0].kind  = FLUSH_RECOVERY;
    flush[1].valid = 1'b1;
    flush[1].kind  = FLUSH_RECOVERY;
    step();
    flush = '0;
    return_pair();
    check(priv[0] == PRIV_U && priv[1] == PRIV_U && wfi_legal == '0,
          "a pair in U mode with TW set has wfi illegal");
    check(context_reg(0, STATE_MSTATUS) == (UXL_64 | TW | MPIE) && context_reg(1, STATE_MSTATUS
          ) == (UXL_64 | TW | MPIE), "mret of the pair clears MPRV in both contexts");
  endtask

  // Copy and reset MPRV, TW and FIOM at mode switches
  task automatic test_status_switch();
    $display("test: MPRV, TW and FIOM at mode switches");
    do_reset(CFG_SPLIT_BOTH);
    csr_write(0, MSTATUS, MPRV | TW | MPP_M);
    csr_write(0, MENVCFG, 64'h1);
    csr_write(1, MSTATUS, 64'h0);
    return_to_user(1);
    check(wfi_legal[1], "thread 1 in U mode with TW clear");

    // Copy context 0 in M mode
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_COPY;
    cfg = CFG_REDUNDANT;
    step();
    mode_switch = '0;
    check(context_reg(1, STATE_MSTATUS) == (UXL_64 | MPRV | TW | MPP_M) && context_reg(
          1, STATE_MENVCFG) == 64'h1 && priv[1] == PRIV_M && wfi_legal[1],
          "T1_COPY takes MPRV, TW and FIOM");

    // Reset context 1
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_RESET;
    cfg = CFG_SPLIT_BOTH;
    step();
    mode_switch = '0;
    check(context_reg(1, STATE_MSTATUS) == UXL_64 && context_reg(1, STATE_MENVCFG
          ) == '0 && wfi_legal[1], "T1_RESET clears MPRV, TW and FIOM");
    expect_read(1, MENVCFG, 64'h0, "menvcfg of the reset context");

    // Copy context 0 in U mode with TW set
    csr_write(0, MSTATUS, TW);
    return_to_user(0);
    check(!wfi_legal[0], "thread 0 in U mode with TW set");
    mode_switch.valid = 1'b1;
    mode_switch.t1_init = T1_COPY;
    cfg = CFG_REDUNDANT;
    step();
    mode_switch = '0;
    check(priv[1] == PRIV_U && !wfi_legal[1], "the copy has U-mode wfi illegal as its source");
  endtask

  initial begin
    access = '0;
    mode_switch = '0;
    test_reset_values();
    test_write_commit();
    test_illegal();
    test_traps();
    test_interrupts();
    test_counters();
    test_pair_access();
    test_pair_mismatch();
    test_pair_drop();
    test_context_switch();
    test_counter_copy();
    test_counter_carries();
    test_status_fields();
    test_menvcfg();
    test_hpm();
    test_pair_new_csrs();
    test_status_switch();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("csr unit test failed");
    $finish;
  end

endmodule
