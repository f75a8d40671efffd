// Redundancy controller unit test

module tb_redundancy;
  import bsm_pkg::*;

  localparam time PERIOD = 10ns;

  logic clk;
  logic rst_n;
  config_e cfg;
  logic mode_redundant;
  br_resolve_t [1:0] resolve;
  tflush_req_t [NUM_THREADS-1:0] tflush_req;
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_pc;
  logic [NUM_THREADS-1:0] performed_pending;
  flush_t [NUM_THREADS-1:0] flush;
  br_clear_t [1:0] br_clear;
  err_t rename_err;
  err_t rob_err;
  err_t [NUM_IQS-1:0] iq_err;
  err_t lsu_err;
  logic [XLEN-1:0] store_err_addr;
  retire_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire;
  logic [NUM_THREADS-1:0] wfi_wait;
  logic [NUM_THREADS-1:0] has_work;
  logic [NUM_THREADS-1:0] lsu_idle;
  logic rename_busy;
  logic rebuild_start;
  logic [NUM_THREADS-1:0] flush_keep;
  logic [NUM_THREADS-1:0] fetch_stop;
  logic [NUM_THREADS-1:0] dispatch_stop;
  logic [NUM_THREADS-1:0] retire_stop;
  logic access_stop;
  logic [NUM_THREADS-1:0] irq_block;
  logic [NUM_THREADS-1:0] store_release_allow;
  logic [XLEN-1:0] dev_base;
  logic [XLEN-1:0] dev_mask;
  logic fault_fatal;
  logic fault_fatal_n;
  logic fault_event_valid;
  event_class_e fault_event_class;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [NUM_THREADS-1:0] sq_drained;
  err_t csr_err;
  switch_t mode_switch;
  logic [2:0] apb_prot;
  logic model_rename;
  int rebuild_cycles;

  int passed;
  int failed;

  import "DPI-C" function int bsm_header_register_count();
  import "DPI-C" function int bsm_header_offset(input int index);
  import "DPI-C" function int bsm_header_field(input int index);

  bsm_redundancy u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_o                (cfg),
      .mode_redundant_o     (mode_redundant),
      .resolve_i            (resolve),
      .tflush_req_i         (tflush_req),
      .arch_pc_i            (arch_pc),
      .performed_pending_i  (performed_pending),
      .performed_next_i     (performed_pending),
      .flush_o              (flush),
      .flush_keep_o         (flush_keep),
      .br_clear_o           (br_clear),
      .rename_err_i         (rename_err),
      .rob_err_i            (rob_err),
      .iq_err_i             (iq_err),
      .lsu_err_i            (lsu_err),
      .store_err_addr_i     (store_err_addr),
      .retire_i             (retire),
      .wfi_wait_i           (wfi_wait),
      .has_work_i           (has_work),
      .lsu_idle_i           (lsu_idle),
      .sq_drained_i         (sq_drained),
      .csr_err_i            (csr_err),
      .switch_o             (mode_switch),
      .rename_busy_i        (rename_busy),
      .rebuild_start_o      (rebuild_start),
      .fetch_stop_o         (fetch_stop),
      .dispatch_stop_o      (dispatch_stop),
      .retire_stop_o        (retire_stop),
      .access_stop_o        (access_stop),
      .irq_block_o          (irq_block),
      .store_release_allow_o(store_release_allow),
      .dev_base_o           (dev_base),
      .dev_mask_o           (dev_mask),
      .fault_fatal_o        (fault_fatal),
      .fault_fatal_n_o      (fault_fatal_n),
      .fault_event_valid_o  (fault_event_valid),
      .fault_event_class_o  (fault_event_class),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .paddr_i              (paddr),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (pprot),
      .prdata_o             (prdata),
      .pready_o             (pready),
      .pslverr_o            (pslverr)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Count a check
  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  task automatic idle_inputs();
    resolve = '0;
    tflush_req = '0;
    rename_err = '0;
    rob_err = '0;
    iq_err = '0;
    lsu_err = '0;
    retire = '0;
    wfi_wait = '0;
    has_work = '0;
    performed_pending = '0;
    rename_busy = 1'b0;
    csr_err = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    apb_prot = 3'b001;
    model_rename = 1'b0;
    lsu_idle = '1;
    sq_drained = '1;
    arch_pc[0] = 64'h8000_0100;
    arch_pc[1] = 64'h8000_2200;
    store_err_addr = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Drive one APB transfer and check its response
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                     input logic expect_error, output logic [APB_DATA_W-1:0] read_data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = apb_prot;
    #1;
    check(!pready && !pslverr, $sformatf("no answer in the setup phase at %h", addr));
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready, $sformatf("pready in the access phase at %h", addr));
    check(pslverr == expect_error, $sformatf("pslverr %b at %h", pslverr, addr));
    read_data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Hold one transfer in its access phase across reset and check its answer
  task automatic apb_held(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read_data);
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b1;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hf : 4'h0;
    pprot   = apb_prot;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(!pready && !pslverr && prdata == '0,
          $sformatf("held access at %h not answered in the first cycle after reset", addr));
    check(!u_dut.mode_request, $sformatf("held access at %h requests no switch", addr));
    @(negedge clk);
    #1;
    check(pready && pslverr,
          $sformatf("held access at %h fails in the second cycle after reset", addr));
    check(!u_dut.mode_request, $sformatf("held access at %h requests no switch", addr));
    read_data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic [3:0] strobe = 4'hf, input logic expect_error = 1'b0);
    logic [APB_DATA_W-1:0] unused;
    apb(1'b1, addr, data, strobe, expect_error, unused);
  endtask

  task automatic apb_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                            input string what);
    logic [APB_DATA_W-1:0] data;
    apb(1'b0, addr, '0, '0, 1'b0, data);
    check(data == value, $sformatf("%s reads %h, expected %h", what, data, value));
  endtask

  function automatic br_resolve_t branch(input logic thread, input logic mispredict,
                                         input logic [CKPT_ID_W-1:0] ckpt, input br_mask_t mask,
                                         input logic taken, input logic [XLEN-1:0] pc);
    br_resolve_t resolution;
    resolution = '0;
    resolution.valid = 1'b1;
    resolution.thread = thread;
    resolution.pc = pc;
    resolution.ctrl = CTRL_BRANCH;
    resolution.taken = taken;
    resolution.target = pc + 64'h40;
    resolution.mispredict = mispredict;
    resolution.ftq_idx = FTQ_IDX_W'(ckpt + 1);
    resolution.ckpt_valid = 1'b1;
    resolution.ckpt_id = ckpt;
    resolution.br_mask = mask;
    return resolution;
  endfunction

  function automatic err_t error(input err_kind_e kind, input logic thread,
                                 input logic [SYNDROME_W-1:0] syndrome);
    err_t report;
    report.valid = 1'b1;
    report.kind = kind;
    report.thread = thread;
    report.syndrome = syndrome;
    return report;
  endfunction

  // Raise one error report for a cycle
  task automatic report_error(input err_kind_e kind, input logic thread);
    @(negedge clk);
    rob_err = error(kind, thread, 16'h00a5);
    @(negedge clk);
    rob_err = '0;
  endtask

  // Wait for a recovery flush and check it
  task automatic expect_recovery(input int limit, input string what);
    int waited;
    waited = 0;
    #1;
    while (!(flush[0].valid && flush[0].kind == FLUSH_RECOVERY) && waited < limit) begin
      check(!rebuild_start, {what, ": no rebuild before the flush"});
      @(negedge clk);
      #1;
      waited++;
    end
    check(
        flush[0].valid && flush[0].kind == FLUSH_RECOVERY && flush[1].valid
          && flush[1].kind == FLUSH_RECOVERY,
        {what, ": recovery flush of both threads"});
    check(
        flush[0].redirect && flush[0].target == arch_pc[0] && flush[1].redirect
          && flush[1].target == arch_pc[1],
        {what, ": restart at the architectural PCs"});
    check(rebuild_start && retire_stop == '1 && dispatch_stop == '1, {
          what, ": rebuild started, retirement and dispatch held"});
    check(fetch_stop == '0, {what, ": fetch runs for the restart"});
  endtask

  task automatic retire_one(input logic thread);
    @(negedge clk);
    retire[thread][0].valid = 1'b1;
    @(negedge clk);
    retire = '0;
  endtask

  // Recovery that keeps a performed access
  task automatic test_performed_pending();
    int waited;
    $display("test: recovery keeps a performed access");
    @(negedge clk);
    idle_inputs();
    performed_pending[1] = 1'b1;
    recovery_events = 0;
    event_cycles = 0;
    report_error(ERR_IQ_PARITY, 1'b1);
    waited = 0;
    #1;
    while (!(flush[0].valid && flush[0].kind == FLUSH_RECOVERY) && waited < 2) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(
        flush[0].valid && flush[0].kind == FLUSH_RECOVERY && flush[1].valid &&
              flush[1].kind == FLUSH_RECOVERY,
        "recovery flush at once");
    check(flush[0].target == arch_pc[0] && flush[1].target == arch_pc[1] + 64'd4,
          "thread 1 restarts after its access");
    check(flush_keep == 2'b10, "the access of thread 1 is kept");
    check(!rebuild_start, "no rebuild while the access is kept");
    repeat (6) begin
      @(negedge clk);
      #1;
      check(!rebuild_start && dispatch_stop == '1, "dispatch waits for the kept access");
      check(retire_stop == '0, "the kept access may retire");
    end
    performed_pending[1] = 1'b0;
    waited = 0;
    @(negedge clk);
    #1;
    while (!rebuild_start && waited < 3) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(rebuild_start && !flush[0].valid, "rebuild once the access has retired");
    check(dispatch_stop == '1, "dispatch waits for the rebuild");
    repeat (3) @(negedge clk);
    check(recovery_events == 1 && event_cycles == 1, "one recovery event of one cycle");
  endtask

  // Reports from the flushed state while the rebuild runs
  task automatic test_rebuild_window();
    $display("test: reports during the rebuild");
    do_reset();
    report_error(ERR_FREELIST, 1'b0);
    expect_recovery(2, "free-list error");
    @(negedge clk);
    rename_busy = 1'b1;
    report_error(ERR_IQ_PARITY, 1'b1);
    repeat (4) begin
      #1;
      check(!rebuild_start, "no second recovery while the rebuild runs");
      @(negedge clk);
    end
    rename_busy = 1'b0;
    repeat (2) @(negedge clk);
    #1;
    check(dispatch_stop == '0, "dispatch resumes");
    report_error(ERR_IQ_PARITY, 1'b1);
    expect_recovery(2, "a report after the rebuild");
    apb_expect(REG_ERR_STATUS, (32'd1 << ERR_FREELIST) | (32'd1 << ERR_IQ_PARITY),
               "dropped report still sets its status bit");
    apb_expect(REG_CNT_RECOVERY, 32'd2, "two recoveries");
  endtask

  // Replay counting to the fatal stop
  task automatic test_replay_counting();
    logic [APB_DATA_W-1:0] count_before;
    logic [APB_DATA_W-1:0] count_after;
    $display("test: replay counting");
    do_reset();
    apb(1'b0, REG_CNT_RECOVERY, '0, '0, 1'b0, count_before);

    // Two detections, a retirement, then two more, no fatal
    report_error(ERR_MAP_SPECULATIVE, 1'b0);
    expect_recovery(2, "first detection");
    repeat (3) @(negedge clk);
    report_error(ERR_MAP_SPECULATIVE, 1'b0);
    expect_recovery(2, "second detection");
    repeat (3) @(negedge clk);
    retire_one(1'b0);
    report_error(ERR_MAP_SPECULATIVE, 1'b0);
    expect_recovery(2, "after retirement");
    repeat (3) @(negedge clk);
    report_error(ERR_MAP_SPECULATIVE, 1'b0);
    expect_recovery(2, "second after retirement");
    repeat (3) @(negedge clk);
    check(!fault_fatal && fault_fatal_n, "retirement cleared the count");

    // A retirement of the other thread does not clear it
    retire_one(1'b1);
    report_error(ERR_MAP_SPECULATIVE, 1'b0);
    repeat (2) @(negedge clk);
    #1;
    check(!rebuild_start, "third detection gives no recovery");
    check(fault_fatal && !fault_fatal_n, "third detection at one place is fatal");
    check(fetch_stop == '1 && dispatch_stop == '1 && retire_stop == '1 && irq_block == '1,
          "fatal stops both threads");
    check(store_release_allow == '0, "no store is released after the stop");
    apb(1'b0, REG_CNT_RECOVERY, '0, '0, 1'b0, count_after);
    check(count_after == count_before + 4, "four recoveries counted");
    apb_expect(REG_FATAL_PC_LO, arch_pc[0][31:0], "FATAL_PC_LO");
    apb_expect(REG_FATAL_PC_HI, arch_pc[0][63:32], "FATAL_PC_HI");
    apb_expect(REG_FATAL_CAUSE, 32'h0000_0020 | 32'(ERR_MAP_SPECULATIVE), "FATAL_CAUSE");
    apb_expect(REG_STATUS, 32'h0000_000a, "STATUS after fatal");

    // Nothing moves count_after the stop
    report_error(ERR_ROB_PARITY, 1'b1);
    resolve[0] = branch(1'b0, 1'b1, 1, '0, 1'b1, 64'h1000);
    tflush_req[1].valid = 1'b1;
    #1;
    check(!flush[0].valid && !flush[1].valid, "no flush after the stop");
    resolve = '0;
    tflush_req = '0;
    repeat (5) @(negedge clk);
    check(fault_fatal && !fault_fatal_n, "fatal is latched");

    // Reset clears it
    do_reset();
    #1;
    check(!fault_fatal && fault_fatal_n && fetch_stop == '0, "reset clears the fatal stop");

    // Committed map error is fatal at once
    @(negedge clk);
    rename_err = error(ERR_MAP_COMMITTED, 1'b1, 16'h0042);
    @(negedge clk);
    rename_err = '0;
    #1;
    if (!flush[0].valid) begin
      @(negedge clk);
      #1;
    end
    check(flush[0].valid && flush[1].valid && !flush[0].redirect && !rebuild_start,
          "fatal flush without a restart");
    @(negedge clk);
    #1;
    check(fault_fatal && !fault_fatal_n, "committed map error is fatal");
    apb_expect(REG_FATAL_CAUSE, 32'h0000_0010 | 32'(ERR_MAP_COMMITTED), "FATAL_CAUSE direct");
    apb_expect(REG_FATAL_PC_LO, arch_pc[1][31:0], "FATAL_PC_LO direct");
    do_reset();
  endtask

  // Watchdog with and without WFI
  task automatic test_watchdog();
    int cycles;
    $display("test: watchdog");
    do_reset();
    apb_write(REG_WATCHDOG, 32'd20);
    @(negedge clk);
    has_work = 2'b10;
    cycles   = 0;
    #1;
    while (!u_dut.recovery && cycles < 40) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    // Expiry in the twentieth stalled cycle, then the recovery one cycle later
    check(cycles == 20, $sformatf("watchdog recovery after %0d cycles", cycles));
    apb_expect(REG_ERR_SYNDROME, 32'h8000_0000 | (32'(ERR_WATCHDOG) << 16) | (32'd1 << 20),
               "watchdog syndrome");
    has_work = '0;

    // Cycles in WFI are not counted
    repeat (3) @(negedge clk);
    has_work = 2'b01;
    repeat (15) @(negedge clk);
    wfi_wait[0] = 1'b1;
    repeat (100) begin
      @(negedge clk);
      #1;
      check(!rebuild_start, "no recovery while waiting in WFI");
    end
    wfi_wait[0] = 1'b0;
    cycles = 0;
    #1;
    while (!u_dut.recovery && cycles < 40) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    check(cycles == 5, $sformatf("count resumes after WFI, fired after %0d", cycles));

    // Retirement restarts the count
    repeat (3) @(negedge clk);
    repeat (15) @(negedge clk);
    retire_one(1'b0);
    repeat (15) begin
      @(negedge clk);
      #1;
      check(!rebuild_start, "retirement restarted the count");
    end

    // Zero disables
    apb_write(REG_WATCHDOG, 32'd0);
    repeat (60) begin
      @(negedge clk);
      #1;
      check(!rebuild_start, "zero limit disables the watchdog");
    end
    has_work = '0;
  endtask

  // Count events across the borders of the counters' parts and up to all ones
  task automatic test_event_count_carries();
    $display("test: event counts across part borders");
    do_reset();
    @(negedge clk);
    rename_err = error(ERR_MAP_CORRECTED, 1'b0, 16'h0001);
    repeat (300) @(negedge clk);
    rename_err = '0;
    repeat (3) @(negedge clk);
    apb_expect(REG_CNT_CORRECTED, 32'd300, "CNT_CORRECTED across a part border");

    // Start just below all ones, with the part flags that such a count has
    force u_dut.u_apb_regs.g_event[0].part_q = 32'hffff_fff0;
    force u_dut.u_apb_regs.g_event[0].ones_below_q = '1;
    @(negedge clk);
    release u_dut.u_apb_regs.g_event[0].part_q;
    release u_dut.u_apb_regs.g_event[0].ones_below_q;
    rename_err = error(ERR_MAP_CORRECTED, 1'b0, 16'h0001);
    repeat (15) @(negedge clk);
    rename_err = '0;
    repeat (3) @(negedge clk);
    apb_expect(REG_CNT_CORRECTED, 32'hffff_ffff, "CNT_CORRECTED reaches all ones");
    rename_err = error(ERR_MAP_CORRECTED, 1'b0, 16'h0001);
    repeat (5) @(negedge clk);
    rename_err = '0;
    repeat (3) @(negedge clk);
    apb_expect(REG_CNT_CORRECTED, 32'hffff_ffff, "CNT_CORRECTED stops at all ones");
  endtask

  // Events and error registers
  task automatic test_events();
    $display("test: events and syndromes");
    do_reset();
    @(negedge clk);
    rename_err = error(ERR_MAP_CORRECTED, 1'b0, 16'h0011);
    lsu_err = error(ERR_STORE_RESPONSE, 1'b1, 16'h0022);
    store_err_addr = 64'h1234_5678_9abc_def0;
    @(negedge clk);
    rename_err = '0;
    lsu_err = '0;
    #1;
    check(fault_event_valid && fault_event_class == EVENT_STORE_ERROR,
          "store error outranks a corrected error");
    @(negedge clk);
    rename_err = error(ERR_MAP_CORRECTED, 1'b1, 16'h0033);
    @(negedge clk);
    rename_err = '0;
    #1;
    check(fault_event_valid && fault_event_class == EVENT_CORRECTED, "corrected event");
    apb_expect(REG_CNT_CORRECTED, 32'd2, "CNT_CORRECTED");
    apb_expect(REG_STORE_ERR_LO, 32'h9abc_def0, "STORE_ERR_LO");
    apb_expect(REG_STORE_ERR_HI, 32'h1234_5678, "STORE_ERR_HI");
    apb_expect(REG_ERR_SYNDROME,
               32'h8000_0000 | (32'(ERR_MAP_CORRECTED) << 16) | (32'd1 << 20) | 32'h33,
               "ERR_SYNDROME");
    apb_expect(REG_ERR_STATUS, (32'd1 << ERR_MAP_CORRECTED) | (32'd1 << ERR_STORE_RESPONSE),
               "ERR_STATUS sticky bits");
    apb_write(REG_ERR_STATUS, 32'd1 << ERR_MAP_CORRECTED, 4'h1);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_STORE_RESPONSE, "ERR_STATUS after clear");
    apb_write(REG_ERR_STATUS, 32'hffff_ffff, 4'hd);
    apb_expect(REG_ERR_STATUS, 32'd1 << ERR_STORE_RESPONSE, "clear obeys pstrb");
    apb_write(REG_ERR_STATUS, 32'hffff_ffff, 4'h2);
    apb_expect(REG_ERR_STATUS, 32'd0, "ERR_STATUS cleared");

    // A recovery and a corrected error in one cycle
    @(negedge clk);
    rename_err   = error(ERR_MAP_CORRECTED, 1'b0, 16'h0044);
    iq_err[IQ_M] = error(ERR_IQ_PARITY, 1'b0, 16'h0055);
    @(negedge clk);
    idle_inputs();
    apb_expect(REG_CNT_CORRECTED, 32'd3, "corrected counted beside a recovery");
    apb_expect(REG_CNT_RECOVERY, 32'd1, "recovery counted");
    apb_expect(REG_ERR_SYNDROME, 32'h8000_0000 | (32'(ERR_IQ_PARITY) << 16) | 32'h55,
               "syndrome keeps the more severe error");
    apb_expect(REG_CNT_REPLAY, 32'd0, "no replay without a divergence");

    // A divergence recovery is a replay
    repeat (8) @(negedge clk);
    report_error(ERR_DIVERGENCE, 1'b1);
    #1;
    check(u_dut.recovery, "divergence recovers");
    @(negedge clk);
    #1;
    check(fault_event_valid && fault_event_class == EVENT_REPLAY, "replay event");
    apb_expect(REG_CNT_REPLAY, 32'd1, "CNT_REPLAY");
    apb_expect(REG_CNT_RECOVERY, 32'd1, "a replay is not counted as a recovery");

    // A store released against the gate stops the core
    @(negedge clk);
    lsu_err = error(ERR_STORE_RELEASE, 1'b0, 16'h0066);
    @(negedge clk);
    lsu_err = '0;
    @(negedge clk);
    #1;
    check(fault_fatal && !fault_fatal_n, "store release error is fatal");
    apb_expect(REG_FATAL_CAUSE, 32'(ERR_STORE_RELEASE), "FATAL_CAUSE of a release error");
  endtask

  // W1C writes of ERR_STATUS against error reports
  //
  // A report that reaches the controller in cycle R is taken to be recorded
  // at the end of R, at the edge that starts its event pulse. The interface
  // gives no cycle for it, so the first two cases of each kind check this
  // with reads whose access phase is R and R + 1. The interface does not say
  // either whether a write takes effect at the end of its setup or of its
  // access phase. A write whose setup phase is R - 1 therefore takes effect
  // before the report or in its cycle, and the bit must stay set. One whose
  // setup phase is R + 1 comes after the report and clears it. One whose
  // setup phase is R may do either, so only its outcome is printed. The
  // watchdog reports in the cycle in which its count reaches the limit, the
  // last of MEET_WATCHDOG_LIMIT cycles with work.
  localparam int unsigned MEET_WATCHDOG_LIMIT = 20;
  localparam int unsigned MEET_REPORT_STEP = 2;

  function automatic int unsigned meet_report_step(input err_kind_e kind);
    return kind == ERR_WATCHDOG ? MEET_WATCHDOG_LIMIT - 1 : MEET_REPORT_STEP;
  endfunction

  // Drive the report of one kind for one cycle
  task automatic meet_drive_report(input err_kind_e kind);
    err_t report;
    report = error(kind, 1'b0, 16'h005a);
    case (kind)
      ERR_MAP_CORRECTED, ERR_MAP_SPECULATIVE, ERR_MAP_COMMITTED, ERR_FREELIST, ERR_ALLOCATION:
      rename_err = report;
      ERR_IQ_PARITY: iq_err[IQ_M] = report;
      ERR_STORE_RESPONSE, ERR_STORE_RELEASE: begin
        lsu_err = report;
        store_err_addr = 64'h2000_005a;
      end
      default: rob_err = report;
    endcase
  endtask

  // One report and one transfer of ERR_STATUS whose setup phase is offset
  // cycles from the report's cycle, with the transfer's read data
  task automatic meet_run(input err_kind_e kind, input logic write, input int offset,
                          output logic [APB_DATA_W-1:0] read_data);
    int unsigned report_step;
    int unsigned setup_step;
    report_step = meet_report_step(kind);
    setup_step  = int'(report_step) + offset;
    do_reset();
    if (kind == ERR_WATCHDOG) apb_write(REG_WATCHDOG, MEET_WATCHDOG_LIMIT);
    apb_expect(REG_ERR_STATUS, 32'd0, $sformatf("%s: ERR_STATUS before the report", kind.name()));
    read_data = '0;
    for (int unsigned step = 0; step <= report_step + 4; step++) begin
      @(negedge clk);
      idle_inputs();
      if (kind == ERR_WATCHDOG && step <= report_step) has_work = 2'b01;
      if (kind != ERR_WATCHDOG && step == report_step) meet_drive_report(kind);

      // Setup phase, then access phase
      psel = step == setup_step || step == setup_step + 1;
      penable = step == setup_step + 1;
      pwrite = write;
      paddr = REG_ERR_STATUS;
      pwdata = write ? 32'd1 << kind : '0;
      pstrb = write ? 4'hf : 4'h0;
      pprot = apb_prot;
      if (step == setup_step + 1) begin
        #1;
        check(pready && !pslverr, $sformatf("%s: ERR_STATUS %s answered", kind.name(),
                                            write ? "write" : "read"));
        read_data = prdata;
      end
    end
    @(negedge clk);
    idle_inputs();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic test_status_clear_meets();
    $display("test: ERR_STATUS clear against reports");
    for (int k = int'(ERR_MAP_CORRECTED); k <= int'(ERR_STORE_RELEASE); k++) begin
      err_kind_e kind;
      logic [APB_DATA_W-1:0] data;
      logic [APB_DATA_W-1:0] mask;
      kind = err_kind_e'(k);
      mask = 32'd1 << k;

      // The assumed recording cycle
      meet_run(kind, 1'b0, -1, data);
      check((data & mask) == '0, $sformatf("%s: a read in the report's cycle shows no report",
                                           kind.name()));
      meet_run(kind, 1'b0, 0, data);
      check((data & mask) == mask, $sformatf(
            "%s: a read in the cycle after the report shows it (assumed recording cycle)",
            kind.name()));

      // Writes around the report
      meet_run(kind, 1'b1, -1, data);
      apb(1'b0, REG_ERR_STATUS, '0, '0, 1'b0, data);
      check((data & mask) == mask, $sformatf(
            "%s: write set up one cycle before the report leaves the bit set, ERR_STATUS %h",
            kind.name(), data));
      apb_expect(REG_ERR_SYNDROME, 32'h8000_0000 | (32'(k) << 16) |
                 (kind == ERR_WATCHDOG ? 32'd0 : 32'h005a),
                 $sformatf("%s: ERR_SYNDROME after the write", kind.name()));
      meet_run(kind, 1'b1, 0, data);
      apb(1'b0, REG_ERR_STATUS, '0, '0, 1'b0, data);
      $display("%s: write set up in the report's cycle leaves bit %0d at %0d", kind.name(), k,
               data[k]);
      meet_run(kind, 1'b1, 1, data);
      apb(1'b0, REG_ERR_STATUS, '0, '0, 1'b0, data);
      check((data & mask) == '0, $sformatf(
            "%s: write set up one cycle after the report clears the bit, ERR_STATUS %h",
            kind.name(), data));
    end
    do_reset();
  endtask

  // Every register from reset
  task automatic test_registers();
    logic [APB_DATA_W-1:0] data;
    $display("test: registers");
    do_reset();
    @(negedge clk);
    #1;
    check(cfg == CFG_SPLIT_BOTH && !mode_redundant, "split mode after reset");
    check(dev_base == DEV_BASE_RESET && dev_mask == DEV_MASK_RESET, "device region reset");
    apb_expect(REG_ID, BSM_ID_VALUE, "ID");
    apb_expect(REG_MODE, 32'h0000_0002, "MODE");
    apb_expect(REG_STATUS, 32'h0000_0002, "STATUS");
    apb_expect(REG_ERR_STATUS, 32'd0, "ERR_STATUS");
    apb_expect(REG_ERR_SYNDROME, 32'd0, "ERR_SYNDROME");
    apb_expect(REG_FATAL_CAUSE, 32'd0, "FATAL_CAUSE");
    apb_expect(REG_FATAL_PC_LO, 32'd0, "FATAL_PC_LO");
    apb_expect(REG_FATAL_PC_HI, 32'd0, "FATAL_PC_HI");
    apb_expect(REG_CNT_CORRECTED, 32'd0, "CNT_CORRECTED");
    apb_expect(REG_CNT_RECOVERY, 32'd0, "CNT_RECOVERY");
    apb_expect(REG_CNT_REPLAY, 32'd0, "CNT_REPLAY");
    apb_expect(REG_WATCHDOG, 32'(WATCHDOG_RESET_LIMIT), "WATCHDOG");
    apb_expect(REG_DEV_BASE_LO, DEV_BASE_RESET[31:0], "DEV_BASE_LO");
    apb_expect(REG_DEV_BASE_HI, DEV_BASE_RESET[63:32], "DEV_BASE_HI");
    apb_expect(REG_DEV_MASK_LO, DEV_MASK_RESET[31:0], "DEV_MASK_LO");
    apb_expect(REG_DEV_MASK_HI, DEV_MASK_RESET[63:32], "DEV_MASK_HI");
    apb_expect(REG_T1_VECTOR_LO, T1_VECTOR_RESET[31:0], "T1_VECTOR_LO");
    apb_expect(REG_T1_VECTOR_HI, T1_VECTOR_RESET[63:32], "T1_VECTOR_HI");
    apb_expect(REG_STORE_ERR_LO, 32'd0, "STORE_ERR_LO");
    apb_expect(REG_STORE_ERR_HI, 32'd0, "STORE_ERR_HI");

    // Read-write registers with byte strobes
    apb_write(REG_DEV_BASE_LO, 32'h1122_3344, 4'b0101);
    apb_expect(REG_DEV_BASE_LO, {DEV_BASE_RESET[31:24], 8'h22, DEV_BASE_RESET[15:8], 8'h44},
               "DEV_BASE_LO strobed");
    apb_write(REG_DEV_BASE_HI, 32'h5566_7788, 4'b1111);
    apb_expect(REG_DEV_BASE_HI, 32'h5566_7788, "DEV_BASE_HI");
    #1;
    check(dev_base[63:32] == 32'h5566_7788, "dev_base_o follows the register");
    apb_write(REG_DEV_MASK_LO, 32'hfff0_0000, 4'b1100);
    apb_expect(REG_DEV_MASK_LO, {16'hfff0, DEV_MASK_RESET[15:0]}, "DEV_MASK_LO strobed");
    apb_write(REG_DEV_MASK_HI, 32'h0000_ffff, 4'b0011);
    apb_expect(REG_DEV_MASK_HI, {DEV_MASK_RESET[63:48], 16'hffff}, "DEV_MASK_HI strobed");
    #1;
    check(dev_mask == {DEV_MASK_RESET[63:48], 16'hffff, 16'hfff0, DEV_MASK_RESET[15:0]},
          "dev_mask_o follows the register");
    apb_write(REG_T1_VECTOR_LO, 32'hdead_beef, 4'b1000);
    apb_expect(REG_T1_VECTOR_LO, {8'hde, T1_VECTOR_RESET[23:0]}, "T1_VECTOR_LO strobed");
    apb_write(REG_T1_VECTOR_HI, 32'h0000_0001, 4'b0000);
    apb_expect(REG_T1_VECTOR_HI, T1_VECTOR_RESET[63:32], "T1_VECTOR_HI with no strobe");
    apb_write(REG_T1_VECTOR_HI, 32'h0000_0001);
    apb_expect(REG_T1_VECTOR_HI, 32'h0000_0001, "T1_VECTOR_HI");
    apb_write(REG_WATCHDOG, 32'hffff_ffff, 4'b0100);
    apb_expect(REG_WATCHDOG, 32'h000f_0000 | 32'(WATCHDOG_RESET_LIMIT), "WATCHDOG strobed");

    // Read-only and refused writes
    apb_write(REG_ID, 32'h0, 4'hf, 1'b1);
    apb_expect(REG_ID, BSM_ID_VALUE, "ID after a write");
    apb_write(REG_MODE, 32'h2, 4'hf, 1'b1);
    apb_expect(REG_MODE, 32'h0000_0002, "MODE write of the configuration in effect refused");
    apb_write(REG_MODE, 32'h1, 4'he, 1'b1);
    apb_expect(REG_MODE, 32'h0000_0002, "MODE write without its strobe refused");
    #1;
    check(!mode_redundant, "no mode change");
    apb_write(REG_STATUS, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_ERR_SYNDROME, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_FATAL_CAUSE, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_FATAL_PC_LO, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_FATAL_PC_HI, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_CNT_CORRECTED, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_CNT_RECOVERY, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_CNT_REPLAY, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_STORE_ERR_LO, 32'hffff_ffff, 4'hf, 1'b1);
    apb_write(REG_STORE_ERR_HI, 32'hffff_ffff, 4'hf, 1'b1);
    apb_expect(REG_CNT_RECOVERY, 32'd0, "CNT_RECOVERY after a write");
    apb_expect(REG_FATAL_PC_LO, 32'd0, "FATAL_PC_LO after a write");

    // Unmapped and unaligned addresses
    apb(1'b0, 12'h050, '0, '0, 1'b1, data);
    check(data == '0, "unmapped read returns zero");
    apb(1'b0, 12'hffc, '0, '0, 1'b1, data);
    apb(1'b0, REG_ID + 12'h1, '0, '0, 1'b1, data);
    apb_write(12'h800, 32'h1, 4'hf, 1'b1);
    apb_write(REG_WATCHDOG + 12'h2, 32'h1, 4'hf, 1'b1);
    apb_expect(REG_WATCHDOG, 32'h000f_0000 | 32'(WATCHDOG_RESET_LIMIT), "unaligned write ignored");
  endtask

  // Reset in the middle of an access, and an access right count_after
  task automatic test_apb_reset();
    logic [APB_DATA_W-1:0] data;
    $display("test: APB across reset");
    apb_write(REG_DEV_BASE_LO, 32'hcafe_0000);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = REG_DEV_BASE_HI;
    pwdata = 32'h7777_7777;
    pstrb  = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    #2;
    rst_n = 1'b0;
    #1;
    check(!pready && !pslverr && prdata == '0, "no answer while in reset");
    @(negedge clk);
    @(negedge clk);
    #1;
    check(!pready && !pslverr && prdata == '0, "still no answer in reset");
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    @(posedge clk);
    rst_n = 1'b1;
    // Setup phase in the first cycle count_after reset
    @(negedge clk);
    psel  = 1'b1;
    paddr = REG_DEV_BASE_LO;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready && !pslverr && prdata == DEV_BASE_RESET[31:0],
          "first access after reset reads the reset value");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_expect(REG_DEV_BASE_HI, DEV_BASE_RESET[63:32], "aborted write had no effect");

    // Access phase in the first cycle count_after reset
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_ID;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(!pready, "held master gets no answer in reset");
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    #1;
    check(!pready, "held access answered in the cycle in which reset ends");
    @(posedge clk);
    #1;
    check(pready && pslverr && prdata == '0, "held read fails one cycle after reset");
    // End the transfer at the edge that takes the answer
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    apb(1'b0, REG_ID, '0, '0, 1'b0, data);
    check(data == BSM_ID_VALUE, "back-to-back access after reset");
  endtask

  // Count event pulses
  int recovery_events;
  int event_cycles;
  always @(posedge clk) begin
    if (rst_n && fault_event_valid) begin
      event_cycles++;
      if (fault_event_class == EVENT_RECOVERY) recovery_events++;
    end
  end

  // Rename model: busy for a while after a switch or a rebuild start
  int rebuild_left;
  always @(posedge clk) begin
    if (model_rename && (mode_switch.valid || rebuild_start)) rebuild_left = rebuild_cycles;
  end
  always @(negedge clk) begin
    if (model_rename) begin
      rename_busy = rebuild_left > 0;
      if (rebuild_left > 0) rebuild_left--;
    end
  end

  // Switch monitor, sampled just before each rising edge
  int cycle_number;
  int accept_cycle;
  int drain_log[$];
  int apply_log[$];
  int stop_log[$];
  int resume_log[$];
  int fetch_gaps;
  int irq_gaps;
  int status_gaps;
  int status_extra;
  int dispatch_gaps;
  logic window;
  config_e cfg_previous;
  t1_init_e init_seen;
  logic [NUM_THREADS-1:0][XLEN-1:0] resume_pc_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_previous = CFG_SPLIT_BOTH;
      window = 1'b0;
    end else begin
      cycle_number++;
      if (mode_redundant != (cfg == CFG_REDUNDANT)) begin
        check(1'b0, "mode_redundant_o follows cfg in the same cycle");
      end
      if (mode_switch.valid != (cfg != cfg_previous)) begin
        check(1'b0, "switch pulse exactly in the cycle cfg changes");
      end
      if (cfg != cfg_previous) begin
        apply_log.push_back(cycle_number);
        init_seen = mode_switch.t1_init;
      end
      if (access_stop) begin
        stop_log.push_back(cycle_number);
        if (!window) check(1'b0, "access stop only while a switch runs");
      end
      if (u_dut.u_flush.drain_flush_i) begin
        drain_log.push_back(cycle_number);
        if (retire_stop != '1 || fetch_stop != '1 || irq_block != '1) begin
          check(1'b0, "drain flush with retirement, fetch and interrupts stopped");
        end
      end
      if (window) begin
        if (fetch_stop != '1) fetch_gaps++;
        if (irq_block != '1) irq_gaps++;
        if (!u_dut.u_apb_regs.switching_i) status_gaps++;
        if (dispatch_stop != '1) dispatch_gaps++;
      end else if (u_dut.u_apb_regs.switching_i) begin
        status_extra++;
      end
      if (u_dut.u_flush.resume_i) begin
        resume_log.push_back(cycle_number);
        resume_pc_seen = u_dut.u_flush.resume_pc_i;
        window = 1'b0;
      end
      if (u_dut.mode_request) begin
        accept_cycle = cycle_number;
        window = 1'b1;
      end
      cfg_previous = cfg;
    end
  end

  task automatic clear_switch_log();
    drain_log.delete();
    apply_log.delete();
    stop_log.delete();
    resume_log.delete();
    fetch_gaps = 0;
    irq_gaps = 0;
    status_gaps = 0;
    status_extra = 0;
    dispatch_gaps = 0;
  endtask

  function automatic logic [APB_DATA_W-1:0] mode_value(input config_e mode);
    case (mode)
      CFG_REDUNDANT: return 32'h3;
      CFG_SPLIT_PARKED: return 32'h0;
      default: return 32'h2;
    endcase
  endfunction

  // Wait for the sequencer to finish and the rebuild to end
  task automatic wait_switch_done(input int limit, input string what);
    int waited;
    waited = 0;
    while ((u_dut.switching || dispatch_stop != '0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(!u_dut.switching && dispatch_stop == '0, {what, ": switch finished"});
  endtask

  // Check the access stop of one switch: every cycle from the first stop
  // cycle to the last drain cycle, and neither the apply nor the resume cycle
  task automatic check_stop_span(input int first_stop, input string what);
    logic span;
    span = apply_log.size() == 1 && stop_log.size() == apply_log[0] - first_stop;
    if (span) span = stop_log[0] == first_stop && stop_log[$] == apply_log[0] - 1;
    check(span, $sformatf("%s: access stop in %0d cycles from %0d, apply at %0d", what,
                          stop_log.size(), stop_log.size() > 0 ? stop_log[0] : -1,
                          apply_log.size() > 0 ? apply_log[0] : -1));
  endtask

  // One complete switch with its order and timing checked
  task automatic run_switch(input logic [APB_DATA_W-1:0] written, input config_e expected,
                            input t1_init_e expected_init, input string what);
    config_e previous_cfg;
    logic [APB_DATA_W-1:0] status;
    $display("test: switch, %s", what);
    previous_cfg = cfg;
    clear_switch_log();
    apb_write(REG_MODE, written);
    wait_switch_done(200, what);
    check(cfg == expected && mode_redundant == (expected == CFG_REDUNDANT), {what, ": new cfg"});
    check(drain_log.size() == 1 && apply_log.size() == 1 && resume_log.size() == 1, {
          what, ": one drain, one change, one resume"});
    if (drain_log.size() == 1 && apply_log.size() == 1 && resume_log.size() == 1) begin
      check(drain_log[0] == accept_cycle + 1, {what, ": drain flush right after the write"});
      check(apply_log[0] == drain_log[0] + 3, {what, ": cfg changes once the drain is seen"});
      check(resume_log[0] == apply_log[0] + 1, {what, ": resume in the cycle after the change"});
    end
    check_stop_span(accept_cycle + 1, what);
    check(!access_stop, {what, ": access stop released"});
    check(init_seen == expected_init, $sformatf("%s: t1_init %s", what, init_seen.name()));
    check(resume_pc_seen[0] == arch_pc[0], {what, ": thread 0 resumes at its PC"});
    check(resume_pc_seen[1] == ((expected == CFG_REDUNDANT) ? arch_pc[0] : u_dut.t1_vector), {
          what, ": thread 1 resume PC"});
    check(fetch_gaps == 0 && irq_gaps == 0 && dispatch_gaps == 0, {
          what, ": fetch, dispatch and interrupts stopped from the write to the resume"});
    check(status_gaps == 0 && status_extra == 0, {
          what, ": STATUS switch bit exactly from the write to the resume"});
    check(fetch_stop == '0 && irq_block == '0, {what, ": fetch and interrupts released"});
    check(previous_cfg != expected, {what, ": a real change"});
    apb_expect(REG_MODE, mode_value(expected), {what, ": MODE"});
    status = '0;
    status[STATUS_REDUNDANT_BIT] = expected == CFG_REDUNDANT;
    status[STATUS_T1_RUN_BIT] = expected != CFG_SPLIT_PARKED;
    apb_expect(REG_STATUS, status, {what, ": STATUS"});
  endtask

  // Every switch, back to back
  task automatic test_switches();
    do_reset();
    model_rename   = 1'b1;
    rebuild_cycles = 6;
    run_switch(32'h1, CFG_REDUNDANT, T1_COPY, "split to redundant");
    run_switch(32'h2, CFG_SPLIT_BOTH, T1_RESET, "redundant to split");
    run_switch(32'h0, CFG_SPLIT_PARKED, T1_PARK, "park thread 1");
    run_switch(32'h2, CFG_SPLIT_BOTH, T1_RESET, "start thread 1");
    run_switch(32'h3, CFG_REDUNDANT, T1_COPY, "redundant wins over the thread 1 bit");
    run_switch(32'h0, CFG_SPLIT_PARKED, T1_PARK, "redundant to parked");
    run_switch(32'h1, CFG_REDUNDANT, T1_COPY, "parked to redundant");
    apb_write(REG_T1_VECTOR_LO, 32'h0000_4000);
    run_switch(32'h2, CFG_SPLIT_BOTH, T1_RESET, "redundant to split at a new vector");
    check(resume_pc_seen[1] == {T1_VECTOR_RESET[63:32], 32'h0000_4000},
          "thread 1 starts at T1_VECTOR");
  endtask

  // Each waiting state holds on its input
  task automatic test_switch_waits();
    logic [APB_DATA_W-1:0] status;
    $display("test: switch waiting states");
    do_reset();
    model_rename   = 1'b1;
    rebuild_cycles = 4;
    clear_switch_log();
    performed_pending[1] = 1'b1;
    apb_write(REG_MODE, 32'h1);
    repeat (10) begin
      @(negedge clk);
      #1;
      check(fetch_stop == '1 && irq_block == '1 && retire_stop == '0,
            "fetch and interrupts stop while a performed access waits");
      check(access_stop, "head accesses held while a performed access waits");
    end
    check(drain_log.size() == 0, "no drain while an access is performed");
    sq_drained[0] = 1'b0;
    performed_pending[1] = 1'b0;
    @(negedge clk);
    #1;
    check(drain_log.size() == 1, "drain flush once the access is done");
    repeat (10) @(negedge clk);
    check(apply_log.size() == 0 && cfg == CFG_SPLIT_BOTH,
          "no change before the store queue drains");
    check(access_stop, "head accesses held while the store queue drains");
    status = 32'h0000_0006;
    apb_expect(REG_STATUS, status, "STATUS while draining");
    apb_expect(REG_MODE, 32'h3, "MODE shows the requested configuration");
    apb_write(REG_MODE, 32'h0, 4'hf, 1'b1);
    apb_expect(REG_MODE, 32'h3, "MODE write refused during a switch");

    sq_drained[0] = 1'b1;
    lsu_idle[1]   = 1'b0;
    repeat (8) @(negedge clk);
    check(apply_log.size() == 0, "no change while the load/store unit is busy");
    lsu_idle[1] = 1'b1;
    performed_pending[0] = 1'b1;
    repeat (8) @(negedge clk);
    check(apply_log.size() == 0, "no change while an access is performed");
    check(fetch_gaps == 0 && irq_gaps == 0 && status_gaps == 0,
          "everything stays stopped while draining");
    performed_pending[0] = 1'b0;
    @(negedge clk);
    #1;
    check(cfg == CFG_REDUNDANT && mode_redundant, "change in the cycle after the last wait");
    check(mode_switch.valid && mode_switch.t1_init == T1_COPY, "switch pulse with the copy");
    check(!access_stop, "head accesses released in the cycle of the change");
    @(negedge clk);
    #1;
    check(u_dut.u_flush.resume_i && fetch_stop == '1,
          "resume in the next cycle, fetch still stopped");
    check(!access_stop, "head accesses released at the resume");
    @(negedge clk);
    #1;
    check(fetch_stop == '0 && irq_block == '0 && dispatch_stop == '1,
          "dispatch waits for the rebuild");
    wait_switch_done(40, "waits");
    check_stop_span(accept_cycle + 1, "waits");
  endtask

  // A recovery during the drain goes first, then the drain starts again
  task automatic test_switch_recovery();
    int drains;
    $display("test: recovery during the drain");
    do_reset();
    model_rename   = 1'b1;
    rebuild_cycles = 5;
    clear_switch_log();
    has_work = '1;
    sq_drained[1] = 1'b0;
    apb_write(REG_MODE, 32'h0);
    repeat (3) @(negedge clk);
    check(drain_log.size() == 1, "first drain flush");
    report_error(ERR_IQ_PARITY, 1'b1);
    expect_recovery(4, "recovery during the drain");
    sq_drained[1] = 1'b1;
    repeat (2) @(negedge clk);
    #1;
    check(fetch_stop == '0 && irq_block == '0, "the replay runs with fetch and interrupts");
    check(u_dut.switching && cfg == CFG_SPLIT_BOTH, "switch pending in the old configuration");
    check(!access_stop, "head accesses run for the replay");
    repeat (20) @(negedge clk);
    #1;
    check(!access_stop, "head accesses run while the replayed instruction waits");
    check(drain_log.size() == 1 && apply_log.size() == 0,
          "no drain before the replayed retirement");
    retire_one(1'b0);
    repeat (4) @(negedge clk);
    check(drain_log.size() == 1, "a retirement of the other thread does not restart the drain");
    retire_one(1'b1);
    wait_switch_done(60, "recovery");
    check(drain_log.size() == 2 && apply_log.size() == 1 && cfg == CFG_SPLIT_PARKED,
          "drain again, then the switch completes");

    // A write right after a divergence waits for the replayed retirement
    clear_switch_log();
    report_error(ERR_DIVERGENCE, 1'b0);
    apb_write(REG_MODE, 32'h2);
    repeat (20) begin
      @(negedge clk);
      #1;
      check(fetch_stop == '0, "fetch runs for the replay");
      check(!access_stop, "head accesses run while the switch waits for the replay");
    end
    check(drain_log.size() == 0, "no drain while the replayed instruction waits");
    retire_one(1'b0);
    wait_switch_done(60, "write after divergence");
    check(drain_log.size() == 1 && cfg == CFG_SPLIT_BOTH, "switch after the replayed retirement");

    // A thread asleep in wfi does not hold the switch
    clear_switch_log();
    report_error(ERR_DIVERGENCE, 1'b1);
    apb_write(REG_MODE, 32'h1);
    repeat (12) @(negedge clk);
    check(drain_log.size() == 0, "replayed thread with work holds the switch");
    wfi_wait[1] = 1'b1;
    wait_switch_done(60, "replayed thread in wfi");
    check(drain_log.size() == 1 && cfg == CFG_REDUNDANT, "switch once the thread sleeps in wfi");
    wfi_wait = '0;
    has_work = '0;
    model_rename = 1'b0;
  endtask

  // A divergence that repeats during the drain ends fatal in the old mode
  task automatic test_switch_divergence_fatal();
    $display("test: persistent divergence during a drain");
    do_reset();
    model_rename   = 1'b1;
    rebuild_cycles = 3;
    run_switch(32'h1, CFG_REDUNDANT, T1_COPY, "into redundant for the fault");
    clear_switch_log();
    has_work = '1;
    sq_drained[0] = 1'b0;
    apb_write(REG_MODE, 32'h2);
    repeat (3) @(negedge clk);
    check(drain_log.size() == 1, "drain started");
    report_error(ERR_DIVERGENCE, 1'b0);
    expect_recovery(4, "first replay");
    repeat (8) @(negedge clk);
    @(negedge clk);
    csr_err = error(ERR_DIVERGENCE, 1'b1, 16'h0007);
    @(negedge clk);
    csr_err = '0;
    expect_recovery(4, "second replay from the CSR unit of copy 1");
    repeat (8) @(negedge clk);
    @(negedge clk);
    lsu_err = error(ERR_DIVERGENCE, 1'b0, 16'h0009);
    @(negedge clk);
    lsu_err = '0;
    repeat (3) @(negedge clk);
    #1;
    check(fault_fatal && !fault_fatal_n, "third divergence of the pair is fatal");
    check(cfg == CFG_REDUNDANT && mode_redundant && apply_log.size() == 0,
          "the switch never took effect");
    check(!u_dut.switching, "switch abandoned at the fatal stop");
    check(!access_stop, "head accesses released when the switch is abandoned");
    check(store_release_allow == '0, "stores held after the fatal stop");
    apb_expect(REG_FATAL_CAUSE, 32'h0000_0020 | 32'(ERR_DIVERGENCE), "FATAL_CAUSE replay limit");
    apb_expect(REG_CNT_REPLAY, 32'd2, "two replays counted");
    apb_write(REG_MODE, 32'h2, 4'hf, 1'b1);
    apb_expect(REG_STATUS, 32'h0000_000b, "STATUS after the fatal stop");
    apb_expect(REG_MODE, 32'h3, "MODE after the fatal stop");
    sq_drained = '1;
    has_work = '0;
    model_rename = 1'b0;
  endtask

  // Access rules of MODE and the protection bits
  task automatic test_mode_access();
    logic [APB_DATA_W-1:0] data;
    $display("test: MODE access rules");
    do_reset();
    apb_prot = 3'b000;
    apb_write(REG_MODE, 32'h1, 4'hf, 1'b1);
    apb_write(REG_WATCHDOG, 32'h5, 4'hf, 1'b1);
    apb_write(REG_ERR_STATUS, 32'hffff_ffff, 4'hf, 1'b1);
    apb_expect(REG_WATCHDOG, 32'(WATCHDOG_RESET_LIMIT), "unprivileged read, write refused");
    apb_prot = 3'b110;
    apb_write(REG_DEV_BASE_LO, 32'h5, 4'hf, 1'b1);
    apb_prot = 3'b111;
    apb_write(REG_WATCHDOG, 32'h5);
    apb_expect(REG_WATCHDOG, 32'h5, "secure and instruction bits are ignored");
    apb_prot = 3'b001;
    @(negedge clk);
    #1;
    check(cfg == CFG_SPLIT_BOTH && !u_dut.switching, "no switch from refused writes");

    // A MODE write held across reset starts nothing
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b1;
    pprot  = 3'b001;
    paddr  = REG_MODE;
    pwdata = 32'h1;
    pstrb  = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      #1;
      check(!pready && !pslverr, "no MODE write in reset");
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    check(cfg == CFG_SPLIT_BOTH && !u_dut.switching, "no switch after a write in reset");
    apb(1'b0, REG_MODE, '0, '0, 1'b0, data);
    check(data == 32'h2, "MODE after reset");

    // Transfers held in their access phase across reset fail
    apb_held(1'b1, REG_MODE, 32'h1, data);
    repeat (4) begin
      #1;
      check(!u_dut.mode_request && !u_dut.switching, "no switch after a held MODE write");
      @(negedge clk);
    end
    check(cfg == CFG_SPLIT_BOTH && !mode_redundant, "configuration kept after a held MODE write");
    apb_expect(REG_MODE, 32'h2, "MODE after a held write");
    apb_held(1'b1, REG_WATCHDOG, 32'h5, data);
    apb_expect(REG_WATCHDOG, 32'(WATCHDOG_RESET_LIMIT), "WATCHDOG after a held write");
    apb_held(1'b0, REG_MODE, '0, data);
    check(data == '0, "held read returns zero");
    apb_expect(REG_MODE, 32'h2, "read after a held read");
  endtask

  // The watchdog counts a redundant pair as one thread
  task automatic test_watchdog_pair();
    int cycles;
    $display("test: watchdog in redundant mode");
    do_reset();
    model_rename   = 1'b1;
    rebuild_cycles = 3;
    run_switch(32'h1, CFG_REDUNDANT, T1_COPY, "into redundant for the watchdog");
    model_rename = 1'b0;
    apb_write(REG_WATCHDOG, 32'd20);
    @(negedge clk);
    has_work = 2'b10;
    wfi_wait = 2'b01;
    cycles   = 0;
    #1;
    while (!u_dut.recovery && cycles < 60) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    check(cycles == 20, $sformatf("pair watchdog with one copy in wfi after %0d cycles", cycles));
    apb_expect(REG_ERR_SYNDROME, 32'h8000_0000 | (32'(ERR_WATCHDOG) << 16),
               "pair watchdog reports thread 0");
    repeat (4) @(negedge clk);
    wfi_wait = 2'b11;
    repeat (80) begin
      @(negedge clk);
      #1;
      check(!rebuild_start, "no expiry while both copies wait in wfi");
    end
    wfi_wait = '0;
    has_work = '0;
  endtask

  // The watchdog pauses while a switch holds the head accesses
  task automatic test_watchdog_switch();
    int cycles;
    $display("test: watchdog during a switch");
    do_reset();
    model_rename   = 1'b1;
    rebuild_cycles = 3;
    clear_switch_log();
    apb_write(REG_WATCHDOG, 32'd20);
    @(negedge clk);
    has_work = 2'b10;
    repeat (10) @(negedge clk);
    performed_pending[0] = 1'b1;
    apb_write(REG_MODE, 32'h1);
    repeat (60) begin
      @(negedge clk);
      #1;
      check(!u_dut.recovery, "no watchdog recovery while the switch holds accesses");
    end
    check(access_stop && drain_log.size() == 0, "switch still held by the performed access");
    performed_pending[0] = 1'b0;
    cycles = 0;
    while (access_stop && cycles < 100) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    cycles = 0;
    while (!u_dut.recovery && cycles < 40) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    // The pair counts on counter 0 from the new configuration on
    check(apply_log.size() == 1, "switch applied after the performed access");
    check(cycles == 20, $sformatf("pair watchdog after the switch fired after %0d", cycles));
    model_rename = 1'b0;
    has_work = '0;
  endtask

  // Software header against the package
  task automatic test_header();
    logic [APB_ADDR_W-1:0] offsets[20];
    logic [31:0] fields[17];
    $display("test: register header");
    offsets = '{
        REG_ID,
        REG_MODE,
        REG_STATUS,
        REG_ERR_STATUS,
        REG_ERR_SYNDROME,
        REG_FATAL_CAUSE,
        REG_FATAL_PC_LO,
        REG_FATAL_PC_HI,
        REG_CNT_CORRECTED,
        REG_CNT_RECOVERY,
        REG_CNT_REPLAY,
        REG_WATCHDOG,
        REG_DEV_BASE_LO,
        REG_DEV_BASE_HI,
        REG_DEV_MASK_LO,
        REG_DEV_MASK_HI,
        REG_T1_VECTOR_LO,
        REG_T1_VECTOR_HI,
        REG_STORE_ERR_LO,
        REG_STORE_ERR_HI
    };
    fields = '{
        BSM_ID_VALUE,
        32'd1 << MODE_REDUNDANT_BIT,
        32'd1 << MODE_T1_RUN_BIT,
        32'd1 << STATUS_SWITCHING_BIT,
        32'd1 << STATUS_FATAL_BIT,
        32'd1 << STATUS_REBUILD_BIT,
        32'd1 << ERR_STORE_RELEASE,
        32'h000f_0000,
        32'd1 << 20,
        32'd1 << 5,
        32'(WATCHDOG_RESET_LIMIT),
        DEV_MASK_RESET[63:32],
        T1_VECTOR_RESET[31:0],
        DEV_BASE_RESET[31:0],
        mode_value(CFG_SPLIT_BOTH),
        mode_value(CFG_SPLIT_PARKED),
        mode_value(CFG_REDUNDANT)
    };
    check(bsm_header_register_count() == 20, "header lists every register");
    for (int i = 0; i < 20; i++) begin
      check(bsm_header_offset(i) == int'(offsets[i]), $sformatf("header offset %0d", i));
    end
    for (int i = 0; i < 17; i++) begin
      check(bsm_header_field(i) == int'(fields[i]), $sformatf("header field %0d", i));
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    do_reset();
    test_header();
    test_registers();
    test_apb_reset();
    do_reset();
    test_performed_pending();
    test_rebuild_window();
    test_replay_counting();
    test_watchdog();
    test_events();
    test_mode_access();
    test_switches();
    test_switch_waits();
    test_switch_recovery();
    test_switch_divergence_fatal();
    test_watchdog_pair();
    test_watchdog_switch();
    test_event_count_carries();
    test_status_clear_meets();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("redundancy unit test failed");
    $finish;
  end

endmodule
