// Boyle-SMT top-level testbench

module bsm_tb_top;
  import bsm_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 32;
  localparam int unsigned APB_TIMEOUT = 16;
  localparam int unsigned PRINTED_FAILURES = 20;
  localparam logic [APB_ADDR_W-1:0] APB_UNMAPPED = 12'hff0;
  localparam int unsigned FATAL_SETTLE_CYCLES = 200;
  localparam int unsigned STATUS_POLL_PERIOD = 8;
  localparam int unsigned MAX_MODE_WRITES = 16;
  localparam int unsigned PATCH_REPLAY_BOUND = 300;

  // Clock and reset
  logic clk;
  logic rst_n;

  // Fetch port
  logic ifetch_req_valid;
  logic ifetch_req_ready;
  logic [XLEN-1:0] ifetch_req_addr;
  logic [IFETCH_ID_W-1:0] ifetch_req_id;
  logic [IFETCH_ID_W-1:0] ifetch_rsp_id;
  logic ifetch_rsp_valid;
  logic [FETCH_DATA_W-1:0] ifetch_rsp_data;
  logic ifetch_rsp_error;

  // Data port
  logic dmem_req_valid;
  logic dmem_req_ready;
  logic [DMEM_ID_W-1:0] dmem_req_id;
  dmem_op_e dmem_req_op;
  amo_op_e dmem_req_amo;
  logic dmem_req_hart;
  logic dmem_req_device;
  logic [XLEN-1:0] dmem_req_addr;
  mem_size_e dmem_req_size;
  logic [XLEN-1:0] dmem_req_wdata;
  logic [DMEM_STRB_W-1:0] dmem_req_strb;
  logic dmem_rsp_valid;
  logic [DMEM_ID_W-1:0] dmem_rsp_id;
  logic [XLEN-1:0] dmem_rsp_rdata;
  logic dmem_rsp_error;

  // Interrupts and boot
  logic [NUM_THREADS-1:0] irq_timer;
  logic [NUM_THREADS-1:0] irq_software;
  logic [NUM_THREADS-1:0] irq_external;
  logic [3*NUM_THREADS-1:0] irq_level;
  logic [NUM_THREADS-1:0][XLEN-1:0] boot_addr;

  // Fault report and mode
  logic fault_fatal;
  logic fault_fatal_n;
  logic fault_event_valid;
  event_class_e fault_event_class;
  logic mode_redundant;

  // APB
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

  // Device side effects
  logic [NUM_THREADS-1:0] exit_valid;
  logic [NUM_THREADS-1:0][XLEN-1:0] exit_code;
  logic [NUM_THREADS-1:0] mark_valid;
  logic [3*NUM_THREADS-1:0] irq_raise;

  // Settings
  string image_path;
  int unsigned seed;
  longint unsigned max_cycles;
  logic [NUM_THREADS-1:0] running_harts;
  longint unsigned reset_at;
  logic first_access;
  logic apb_check;
  logic access_faults;
  logic trace_traps;
  logic trace_commits;
  logic expect_store_error;
  logic allow_fault_events;
  logic [3:0] expect_events;
  int unsigned mode_write_count;
  longint unsigned mode_write_cycle[MAX_MODE_WRITES];
  logic [APB_DATA_W-1:0] mode_write_value[MAX_MODE_WRITES];

  // Run state
  longint unsigned total_cycles;
  longint unsigned cycle;
  longint unsigned retired[NUM_THREADS];
  longint unsigned retire_width[NUM_THREADS][GROUP_WIDTH+1];
  longint unsigned expect_triple;
  logic [NUM_THREADS-1:0] exited;
  logic [XLEN-1:0] exit_value[NUM_THREADS];
  longint unsigned exit_cycle[NUM_THREADS];
  longint unsigned exit_retired[NUM_THREADS];
  int unsigned marks[NUM_THREADS];
  longint unsigned mark_cycle[NUM_THREADS][2];
  longint unsigned mark_retired[NUM_THREADS][2];
  longint unsigned fault_events[4];
  int unsigned prior_errors;
  int unsigned prior_mode_errors;
  int unsigned check_errors;
  logic fatal_seen;
  logic ending;
  logic finishing;
  string end_reason;
  logic apb_busy;
  logic injection_write_pending;
  longint unsigned end_cycle;
  logic mode_seen;
  longint unsigned fatal_cycle;
  logic [XLEN-1:0] t1_vector;
  longint unsigned last_retire_cycle;

  // Patched fetch answers and the replays that they cause
  logic [15:0] patch_syndrome_bits;
  longint unsigned patch_hits_seen;
  logic patch_waiting;
  longint unsigned patch_cycle;
  longint unsigned patch_accesses;
  int unsigned patch_replays;
  int unsigned patch_syndromes;

  // Syndrome bits that must be clear after every replay
  logic [15:0] replay_clear_bits;
  logic replay_clear_given;

  // Clock
  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // Design under test
  bsm_core dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ifetch_req_valid_o (ifetch_req_valid),
      .ifetch_req_ready_i (ifetch_req_ready),
      .ifetch_req_addr_o  (ifetch_req_addr),
      .ifetch_req_id_o    (ifetch_req_id),
      .ifetch_rsp_id_i    (ifetch_rsp_id),
      .ifetch_rsp_valid_i (ifetch_rsp_valid),
      .ifetch_rsp_data_i  (ifetch_rsp_data),
      .ifetch_rsp_error_i (ifetch_rsp_error),
      .dmem_req_valid_o   (dmem_req_valid),
      .dmem_req_ready_i   (dmem_req_ready),
      .dmem_req_id_o      (dmem_req_id),
      .dmem_req_op_o      (dmem_req_op),
      .dmem_req_amo_o     (dmem_req_amo),
      .dmem_req_hart_o    (dmem_req_hart),
      .dmem_req_device_o  (dmem_req_device),
      .dmem_req_addr_o    (dmem_req_addr),
      .dmem_req_size_o    (dmem_req_size),
      .dmem_req_wdata_o   (dmem_req_wdata),
      .dmem_req_strb_o    (dmem_req_strb),
      .dmem_rsp_valid_i   (dmem_rsp_valid),
      .dmem_rsp_id_i      (dmem_rsp_id),
      .dmem_rsp_rdata_i   (dmem_rsp_rdata),
      .dmem_rsp_error_i   (dmem_rsp_error),
      .irq_timer_i        (irq_timer),
      .irq_software_i     (irq_software),
      .irq_external_i     (irq_external),
      .boot_addr_i        (boot_addr),
      .fault_fatal_o      (fault_fatal),
      .fault_fatal_n_o    (fault_fatal_n),
      .fault_event_valid_o(fault_event_valid),
      .fault_event_class_o(fault_event_class),
      .mode_redundant_o   (mode_redundant),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr)
  );

  // Memory models
  bsm_imem_model u_imem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(ifetch_req_valid),
      .req_ready_o(ifetch_req_ready),
      .req_addr_i (ifetch_req_addr),
      .req_id_i   (ifetch_req_id),
      .rsp_id_o   (ifetch_rsp_id),
      .rsp_valid_o(ifetch_rsp_valid),
      .rsp_data_o (ifetch_rsp_data),
      .rsp_error_o(ifetch_rsp_error)
  );

  bsm_dmem_model u_dmem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (dmem_req_valid),
      .req_ready_o (dmem_req_ready),
      .req_id_i    (dmem_req_id),
      .req_op_i    (dmem_req_op),
      .req_amo_i   (dmem_req_amo),
      .req_hart_i  (dmem_req_hart),
      .req_device_i(dmem_req_device),
      .req_addr_i  (dmem_req_addr),
      .req_size_i  (dmem_req_size),
      .req_wdata_i (dmem_req_wdata),
      .req_strb_i  (dmem_req_strb),
      .rsp_valid_o (dmem_rsp_valid),
      .rsp_id_o    (dmem_rsp_id),
      .rsp_rdata_o (dmem_rsp_rdata),
      .rsp_error_o (dmem_rsp_error),
      .exit_valid_o(exit_valid),
      .exit_code_o (exit_code),
      .mark_valid_o(mark_valid),
      .irq_level_o (irq_level),
      .irq_raise_i (irq_raise)
  );

  bsm_irq_monitor u_irq_monitor (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .irq_level_i        (irq_level),
      .ifetch_req_valid_i (ifetch_req_valid),
      .ifetch_req_ready_i (ifetch_req_ready),
      .ifetch_req_addr_i  (ifetch_req_addr),
      .ifetch_req_id_i    (ifetch_req_id),
      .mode_redundant_i   (mode_redundant),
      .fault_fatal_i      (fault_fatal),
      .fault_event_valid_i(fault_event_valid),
      .fault_event_class_i(fault_event_class),
      .mark_valid_i       (mark_valid),
      .trap_trace_i       (dut.trap_trace),
      .irq_raise_o        (irq_raise)
  );

  bsm_flush_cover u_flush_cover (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .resolve_i   (dut.resolve),
      .tflush_req_i(dut.tflush_req)
  );

  bsm_corner_cover u_corner_cover (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .mode_redundant_i   (mode_redundant),
      .cfg_i              (dut.cfg),
      .switch_busy_i      (dut.u_redundancy.u_switch.busy_o),
      .switch_stop_i      (dut.u_redundancy.u_switch.fetch_stop_o),
      .flush_i            (dut.flush),
      .resolve_i          (dut.resolve),
      .rename_err_i       (dut.rename_err),
      .rob_err_i          (dut.rob_err),
      .lsu_err_i          (dut.lsu_err),
      .csr_err_i          (dut.csr_err),
      .fault_event_valid_i(fault_event_valid),
      .fault_event_class_i(fault_event_class),
      .trap_trace_i       (dut.trap_trace),
      .commit_trace_i     (dut.commit_trace),
      .rob_free_i         (dut.rob_free)
  );

  bsm_window_monitor u_window (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .window_open_i    (u_dmem.window_state == u_dmem.WINDOW_OPEN),
      .commit_trace_i   (dut.commit_trace),
      .fetch_requests_i ({u_imem.thread_requests[1], u_imem.thread_requests[0]}),
      .fetch_responses_i({u_imem.thread_responses[1], u_imem.thread_responses[0]}),
      .data_requests_i  ({u_dmem.hart_accesses[1], u_dmem.hart_accesses[0]}),
      .loss_counts_i    (dut.u_loss_monitor.counts)
  );

  bsm_irq_access_monitor u_irq_access (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cycle_i       (cycle),
      .req_valid_i   (dmem_req_valid),
      .req_ready_i   (dmem_req_ready),
      .req_id_i      (dmem_req_id),
      .req_op_i      (dmem_req_op),
      .req_hart_i    (dmem_req_hart),
      .req_device_i  (dmem_req_device),
      .req_addr_i    (dmem_req_addr),
      .req_wdata_i   (dmem_req_wdata),
      .rsp_valid_i   (dmem_rsp_valid),
      .rsp_id_i      (dmem_rsp_id),
      .irq_level_i   (irq_level[2:0]),
      .trap_trace_i  (dut.trap_trace[0]),
      .commit_trace_i(dut.commit_trace[0])
  );

  bsm_switch_access_monitor u_switch_access (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cycle_i            (cycle),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .prdata_i           (prdata),
      .pready_i           (pready),
      .pslverr_i          (pslverr),
      .ifetch_req_valid_i (ifetch_req_valid),
      .ifetch_req_ready_i (ifetch_req_ready),
      .req_valid_i        (dmem_req_valid),
      .req_ready_i        (dmem_req_ready),
      .req_id_i           (dmem_req_id),
      .req_op_i           (dmem_req_op),
      .req_hart_i         (dmem_req_hart),
      .req_device_i       (dmem_req_device),
      .req_addr_i         (dmem_req_addr),
      .rsp_valid_i        (dmem_rsp_valid),
      .rsp_id_i           (dmem_rsp_id),
      .rsp_rdata_i        (dmem_rsp_rdata),
      .rsp_error_i        (dmem_rsp_error),
      .fault_fatal_i      (fault_fatal),
      .fault_event_valid_i(fault_event_valid),
      .fault_event_class_i(fault_event_class),
      .mode_redundant_i   (mode_redundant)
  );

  // Drive the interrupt wires from the device control register
  for (genvar h = 0; h < NUM_THREADS; h++) begin : g_irq
    assign irq_timer[h] = irq_level[3*h];
    assign irq_software[h] = irq_level[3*h+1];
    assign irq_external[h] = irq_level[3*h+2];
  end

  // Report every interrupt level change to the scoreboard
  always @(irq_level) begin
    if (bsm_ref_pkg::sb != null) begin
      for (int h = 0; h < NUM_THREADS; h++) begin
        bsm_ref_pkg::sb.set_irq(h, irq_level[3*h], irq_level[3*h+1], irq_level[3*h+2]);
      end
    end
  end

  // Record a failed check, the run goes on to its summary
  function automatic void check_failed(string message);
    check_errors++;
    if (check_errors <= PRINTED_FAILURES) $display("CHECK FAILED at cycle %0d: %s", cycle, message);
    if (check_errors == PRINTED_FAILURES) $display("further failed checks are counted only");
  endfunction

  // APB transfers, called just after a rising edge
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [APB_DATA_W-1:0] wdata,
                              output logic [APB_DATA_W-1:0] rdata, output logic error);
    int unsigned waited;
    wait (!apb_busy);
    apb_busy = 1'b1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : '0;
    pstrb <= write ? 4'hf : 4'h0;
    pprot <= 3'b001;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < APB_TIMEOUT && rst_n === 1'b1);
    rdata = prdata;
    error = pslverr;

    // A reset in the middle of a transfer ends it without a response
    if (rst_n !== 1'b1) begin
      $display("APB access to %h cut off by reset", addr);
      error = 1'bx;
    end else if (pready !== 1'b1) begin
      check_failed($sformatf("APB access to %h got no pready in %0d cycles", addr, APB_TIMEOUT));
      error = 1'bx;
    end
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    apb_busy = 1'b0;
  endtask

  task automatic apb_expect_read(input logic [APB_ADDR_W-1:0] addr,
                                 input logic [APB_DATA_W-1:0] expected, input logic error_expected,
                                 input logic [APB_DATA_W-1:0] ignored = '0);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    apb_transfer(1'b0, addr, '0, rdata, error);
    if (error !== error_expected) begin
      check_failed($sformatf("APB read %h: pslverr %b, expected %b", addr, error, error_expected));
    end else if (!error_expected && (rdata & ~ignored) !== expected) begin
      check_failed($sformatf("APB read %h: %h, expected %h", addr, rdata, expected));
    end else begin
      $display("APB read %h = %h pslverr %b", addr, rdata, error);
    end
  endtask

  task automatic apb_expect_write(input logic [APB_ADDR_W-1:0] addr,
                                  input logic [APB_DATA_W-1:0] wdata, input logic error_expected);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    apb_transfer(1'b1, addr, wdata, rdata, error);
    if (error !== error_expected) begin
      check_failed($sformatf("APB write %h: pslverr %b, expected %b", addr, error, error_expected));
    end else begin
      $display("APB write %h = %h pslverr %b", addr, wdata, error);
    end
  endtask

  // Register checks after reset
  // The rebuild that follows reset may still run, so its status bit is not
  // compared.
  task automatic apb_register_checks();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] rebuild;
    status = '0;
    status[STATUS_T1_RUN_BIT] = 1'b1;
    rebuild = '0;
    rebuild[STATUS_REBUILD_BIT] = 1'b1;
    apb_expect_read(REG_ID, BSM_ID_VALUE, 1'b0);
    apb_expect_read(REG_STATUS, status, 1'b0, rebuild);
    apb_expect_read(REG_DEV_BASE_LO, DEV_BASE_RESET[31:0], 1'b0);
    apb_expect_read(REG_DEV_BASE_HI, DEV_BASE_RESET[63:32], 1'b0);
    apb_expect_read(REG_DEV_MASK_LO, DEV_MASK_RESET[31:0], 1'b0);
    apb_expect_read(REG_DEV_MASK_HI, DEV_MASK_RESET[63:32], 1'b0);
    apb_expect_read(REG_T1_VECTOR_LO, T1_VECTOR_RESET[31:0], 1'b0);
    apb_expect_read(REG_T1_VECTOR_HI, T1_VECTOR_RESET[63:32], 1'b0);
    apb_expect_read(APB_UNMAPPED, '0, 1'b1);

    // Refuse a write to a read-only register
    apb_expect_write(REG_STATUS, APB_DATA_W'(1 << MODE_REDUNDANT_BIT), 1'b1);
    apb_expect_read(REG_STATUS, status, 1'b0, rebuild);
  endtask

  // MODE writes of the testbench, as +MODE_WRITES=cycle:value,cycle:value
  // with the value in hex
  function automatic void read_mode_writes();
    string text;
    int position;
    mode_write_count = 0;
    if (!$value$plusargs("MODE_WRITES=%s", text)) return;
    position = 0;
    while (position < text.len() && mode_write_count < MAX_MODE_WRITES) begin
      string item;
      int colon;
      int stop;
      stop = position;
      while (stop < text.len() && text.getc(stop) != ",") stop++;
      item  = text.substr(position, stop - 1);
      colon = -1;
      for (int i = 0; i < item.len(); i++) if (item.getc(i) == ":") colon = i;
      if (colon <= 0) $fatal(1, "+MODE_WRITES item %s is not cycle:value", item);
      mode_write_cycle[mode_write_count] = item.substr(0, colon - 1).atoi();
      mode_write_value[mode_write_count] = item.substr(colon + 1, item.len() - 1).atohex();
      $display("MODE write of %h planned at cycle %0d", mode_write_value[mode_write_count],
               mode_write_cycle[mode_write_count]);
      mode_write_count++;
      position = stop + 1;
    end
  endfunction

  // Report register writes that the models must follow
  function automatic void apb_write_seen(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                                         logic error);
    if (addr == REG_MODE) bsm_mode_model_pkg::model.mode_write(cycle, wdata, error);
    if (!error && addr == REG_T1_VECTOR_LO) t1_vector[31:0] = wdata;
    if (!error && addr == REG_T1_VECTOR_HI) t1_vector[63:32] = wdata;
    if (bsm_ref_pkg::sb != null) bsm_ref_pkg::sb.t1_vector = t1_vector;
  endfunction

  // Write MODE from the testbench and tell the models
  task automatic testbench_mode_write(input logic [APB_DATA_W-1:0] value, input string when);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    apb_transfer(1'b1, REG_MODE, value, rdata, error);
    $display("testbench %0d: MODE write %h%s, pslverr %b", cycle, value, when, error);
    apb_write_seen(REG_MODE, value, error);
  endtask

  // Load the image into the memory models and a fresh scoreboard
  function automatic void load_program();
    int loaded;
    loaded = bsm_tb_mem_pkg::load_image(image_path);
    if (loaded <= 0) $fatal(1, "cannot load image %s", image_path);
    $display("loaded %0d bytes from %s", loaded, image_path);
    bsm_ref_pkg::sb = new();
    bsm_ref_pkg::sb.allow_access_faults = access_faults;
    bsm_mode_model_pkg::model = new();
    bsm_mode_model_pkg::model.any_replays = allow_fault_events;
    bsm_apb_mailbox_pkg::reset();
    t1_vector = T1_VECTOR_RESET;
    mode_seen = 1'b0;
    bsm_ref_pkg::sb.load_image(image_path);
    for (int h = 0; h < NUM_THREADS; h++) bsm_ref_pkg::sb.set_boot(h, boot_addr[h]);
  endfunction

  function automatic void clear_run_state();
    cycle  = 0;
    exited = '0;
    last_retire_cycle = 0;
    for (int h = 0; h < NUM_THREADS; h++) begin
      retired[h] = 0;
      for (int w = 0; w <= GROUP_WIDTH; w++) retire_width[h][w] = 0;
      exit_value[h] = '0;
      exit_cycle[h] = 0;
      exit_retired[h] = 0;
      marks[h] = 0;
    end
  endfunction

  // Release reset on a rising edge, with an optional APB read in the first
  // cycle out of reset
  task automatic release_reset();
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    $display("reset released at %0t", $time);
    if (first_access) begin
      apb_transfer(1'b0, REG_ID, '0, rdata, error);
      if (error !== 1'b0 || rdata !== BSM_ID_VALUE) begin
        check_failed($sformatf("first-cycle APB read of ID gave %h pslverr %b", rdata, error));
      end else begin
        $display("first-cycle APB read of ID = %h", rdata);
      end
    end
  endtask

  // Read settings, reset and run
  initial begin
    logic [XLEN-1:0] boot;
    if (!$value$plusargs("IMAGE=%s", image_path)) $fatal(1, "+IMAGE=<hex> is required");
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    max_cycles = 200000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    running_harts = '1;
    void'($value$plusargs("HARTS=%h", running_harts));
    reset_at = 0;
    void'($value$plusargs("RESET_AT=%d", reset_at));
    first_access = $test$plusargs("FIRST_ACCESS");
    apb_check = $test$plusargs("APB_CHECK");
    access_faults = $test$plusargs("ACCESS_FAULTS");
    trace_traps = $test$plusargs("TRAP_TRACE");
    trace_commits = $test$plusargs("COMMIT_TRACE");
    expect_store_error = $test$plusargs("EXPECT_STORE_ERROR");
    allow_fault_events = $test$plusargs("ALLOW_FAULT_EVENTS");
    expect_events = '0;
    void'($value$plusargs("EXPECT_EVENTS=%h", expect_events));
    expect_triple = 0;
    void'($value$plusargs("EXPECT_TRIPLE=%d", expect_triple));
    patch_syndrome_bits = '0;
    void'($value$plusargs("PATCH_SYNDROME=%h", patch_syndrome_bits));
    patch_hits_seen = 0;
    patch_waiting = 1'b0;
    patch_replays = 0;
    patch_syndromes = 0;
    replay_clear_bits = '0;
    replay_clear_given = $value$plusargs("SYNDROME_CLEAR=%h", replay_clear_bits);
    read_mode_writes();
    boot_addr[0] = 64'h8000_0000;
    boot_addr[1] = 64'h8040_0000;
    if ($value$plusargs("BOOT0=%h", boot)) boot_addr[0] = boot;
    if ($value$plusargs("BOOT1=%h", boot)) boot_addr[1] = boot;
    $display("seed %0d, image %s, boot %h %h, harts %b, limit %0d cycles", seed, image_path,
             boot_addr[0], boot_addr[1], running_harts, max_cycles);

    apb_busy = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    total_cycles = 0;
    prior_errors = 0;
    prior_mode_errors = 0;
    check_errors = 0;
    fatal_seen = 1'b0;
    ending = 1'b0;
    finishing = 1'b0;
    for (int c = 0; c < 4; c++) fault_events[c] = 0;
    clear_run_state();
    load_program();

    // Start high and fall, so that a two-state simulator sees the reset edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    release_reset();

    // Reset in mid-traffic, then run the program again from a fresh image
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      #(CLOCK_HALF / 2) rst_n = 1'b0;
      $display("reset asserted in mid-traffic at cycle %0d", cycle);
      prior_errors += bsm_ref_pkg::sb.errors();
      prior_mode_errors += bsm_mode_model_pkg::model.errors;
      clear_run_state();
      load_program();
      release_reset();
    end

    if (apb_check) begin
      @(posedge clk);
      apb_register_checks();
    end
  end

  // Count cycles and retirements
  always @(posedge clk) begin
    total_cycles++;
    if (rst_n) begin
      cycle++;
      for (int t = 0; t < NUM_THREADS; t++) begin
        int width;
        width = 0;
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (dut.commit_trace[t][k].valid === 1'b1) width++;
        end
        retired[t] += longint'(width);
        retire_width[t][width]++;
        if (width != 0) last_retire_cycle = cycle;
      end
    end
  end

  // Print traps and retirements on request
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (trace_traps && dut.trap_trace[t].valid === 1'b1) begin
          $display("trap %0d: hart %0d interrupt %0d cause %0d epc %h tval %h", cycle, t,
                   dut.trap_trace[t].is_interrupt, dut.trap_trace[t].cause, dut.trap_trace[t].epc,
                   dut.trap_trace[t].tval);
        end
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (trace_commits && dut.commit_trace[t][k].valid === 1'b1) begin
            $display("commit %0d: hart %0d pc %h instr %h rd x%0d %h", cycle, t,
                     dut.commit_trace[t][k].pc, dut.commit_trace[t][k].instr,
                     dut.commit_trace[t][k].rd, dut.commit_trace[t][k].rd_value);
          end
        end
      end
    end
  end

  // Check the ports in and out of reset
  always @(posedge clk) begin
    if (!rst_n && total_cycles > 1) begin
      if (ifetch_req_valid !== 1'b0) check_failed("fetch request valid in reset");
      if (dmem_req_valid !== 1'b0) check_failed("data request valid in reset");
      if (pready !== 1'b0) check_failed("pready in reset");
    end
    if (rst_n) begin
      if ($isunknown({ifetch_req_valid, dmem_req_valid, fault_fatal, fault_fatal_n})) begin
        check_failed("request valid or fault output unknown");
      end
      if (fault_fatal === fault_fatal_n) check_failed("fault outputs not complementary");
      if (fault_fatal === 1'b1 && !fatal_seen) begin
        fatal_seen  = 1'b1;
        fatal_cycle = cycle;
        if (bsm_mode_model_pkg::model.fatal) begin
          $display("fatal stop at cycle %0d, as predicted", cycle);
          bsm_mode_model_pkg::model.stop_observed(cycle);
        end else begin
          check_failed("fatal fault reported");
        end
      end
      if (fatal_seen && fault_fatal !== 1'b1) check_failed("fatal fault output not latched");

      // The mode output changes only to the configuration of an accepted write
      if ($isunknown(mode_redundant)) check_failed("mode_redundant_o unknown");
      else if (mode_redundant !== mode_seen) begin
        if (!bsm_mode_model_pkg::model.switching ||
            bsm_mode_model_pkg::model.requested[0] !== mode_redundant) begin
          check_failed($sformatf(
                       "mode_redundant_o changed to %b with no switch to it pending", mode_redundant
                       ));
        end else begin
          $display("mode_redundant_o %b at cycle %0d", mode_redundant, cycle);
        end
        if (mode_redundant === 1'b0) bsm_mode_model_pkg::model.left_redundant(cycle);
        mode_seen = mode_redundant;
      end

      // Tell the mode model when thread 0 retires, traps or sleeps
      if (mode_redundant === 1'b1) begin
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (dut.commit_trace[0][k].valid === 1'b1) begin
            bsm_mode_model_pkg::model.retired(cycle, dut.commit_trace[0][k].pc);
          end
        end
      end
      if (dut.trap_trace[0].valid === 1'b1) bsm_mode_model_pkg::model.left_waiting(cycle, "trapped");
      if (dut.wfi_wait[0] === 1'b1) bsm_mode_model_pkg::model.left_waiting(cycle, "waited in wfi");
      if (fault_event_valid === 1'b1) begin
        fault_events[fault_event_class]++;
        if (fault_event_class == EVENT_RECOVERY || fault_event_class == EVENT_REPLAY)
          bsm_ref_pkg::sb.recovery();
        if (fault_event_class == EVENT_REPLAY) bsm_mode_model_pkg::model.replay_seen(cycle);
        $display("fault event class %s at cycle %0d", fault_event_class.name(), cycle);
      end
    end
  end

  // Arm the fetch patch in redundant mode and follow each patched answer to
  // its replay, or to the fatal stop of a patch given every time
  always @(posedge clk) begin
    if (rst_n && u_imem.patch_given) begin
      u_imem.patch_enable(mode_redundant === 1'b1);

      // Tell the mode model of the divergence at the first patched answer
      if (u_imem.patch_hits != patch_hits_seen) begin
        if (patch_hits_seen == 0) begin
          bsm_mode_model_pkg::model.fault(u_imem.patch_once ? bsm_mode_model_pkg::FAULT_TRANSIENT :
                                              bsm_mode_model_pkg::FAULT_PERSISTENT,
                                          u_imem.patch_addr);
          bsm_mode_model_pkg::model.injections++;
        end
        patch_hits_seen = u_imem.patch_hits;
        patch_waiting = 1'b1;
        patch_cycle = cycle;
        patch_accesses = u_dmem.accesses;
      end

      if (fault_event_valid === 1'b1 && fault_event_class == EVENT_REPLAY) begin
        patch_replays++;
        if (patch_waiting) begin
          $display("patch: replay at cycle %0d, %0d cycles after the patched answer", cycle,
                   cycle - patch_cycle);
        end
        patch_waiting = 1'b0;
        u_imem.patch_replayed();
      end
      if (patch_waiting && fatal_seen) begin
        $display("patch: fatal stop at cycle %0d, %0d cycles after the patched answer",
                 fatal_cycle, fatal_cycle - patch_cycle);
        patch_waiting = 1'b0;
      end

      // Fail a patched answer that no replay followed, and show the hang
      if (patch_waiting && cycle > patch_cycle + PATCH_REPLAY_BOUND) begin
        check_failed($sformatf({"no replay within %0d cycles of the patched answer at cycle %0d ",
                                "(last retirement at cycle %0d, %0d data requests since)"},
                               PATCH_REPLAY_BOUND, patch_cycle, last_retire_cycle,
                               u_dmem.accesses - patch_accesses));
        patch_waiting = 1'b0;
      end
    end
  end

  // Check the syndrome of each replay of a patched run, or of a run that
  // names syndrome bits to be clear. The read waits for the bus, so no replay
  // goes unchecked.
  initial begin
    logic [APB_DATA_W-1:0] syndrome;
    logic error;
    forever begin
      @(posedge clk);
      if (rst_n && (u_imem.patch_given || replay_clear_given) && fault_event_valid === 1'b1 &&
          fault_event_class == EVENT_REPLAY) begin
        apb_transfer(1'b0, REG_ERR_SYNDROME, '0, syndrome, error);
        patch_syndromes++;
        $display("%s: ERR_SYNDROME %h at cycle %0d", u_imem.patch_given ? "patch" : "replay", syndrome,
                 cycle);
        if (error !== 1'b0 || syndrome[31] !== 1'b1 || syndrome[19:16] !== ERR_DIVERGENCE ||
            syndrome[20] !== 1'b0 || (syndrome[15:0] & patch_syndrome_bits) !== patch_syndrome_bits ||
            (syndrome[15:0] & replay_clear_bits) !== '0)
        begin
          check_failed($sformatf({"ERR_SYNDROME %h after a replay, expected a valid divergence of ",
                                  "thread 0 with bits %h set and bits %h clear"},
                                 syndrome, patch_syndrome_bits, replay_clear_bits));
        end
      end
    end
  end

  // Read the error registers after each error event, when the bus is free
  initial begin
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] syndrome;
    logic error;
    forever begin
      @(posedge clk);
      if (rst_n && fault_event_valid === 1'b1 && !apb_busy && !injection_write_pending) begin
        apb_transfer(1'b0, REG_ERR_STATUS, '0, status, error);
        apb_transfer(1'b0, REG_ERR_SYNDROME, '0, syndrome, error);
        $display("error registers at cycle %0d: status %h syndrome %h", cycle, status, syndrome);
        dut.u_upset_inject.copy_registers(status, syndrome);
      end
    end
  end

  // Perform the transfers that programs request through the device mailbox
  initial begin
    bsm_apb_mailbox_pkg::request_t request;
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    forever begin
      @(posedge clk);
      if (rst_n && !apb_busy && bsm_apb_mailbox_pkg::next(request)) begin
        apb_transfer(request.write, request.addr, request.wdata, rdata, error);
        $display("mailbox %0d: APB %s %h data %h pslverr %b", cycle,
                 request.write ? "write" : "read", request.addr,
                 request.write ? request.wdata : rdata, error);
        if (request.write) apb_write_seen(request.addr, request.wdata, error);
        bsm_apb_mailbox_pkg::done(rdata, error);
      end
    end
  end

  // Write T1_VECTOR and WATCHDOG after reset, then MODE at the planned cycles
  initial begin
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] watchdog;
    logic [XLEN-1:0] vector;
    logic error;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    if ($value$plusargs("T1_VECTOR=%h", vector)) begin
      @(posedge clk);
      apb_transfer(1'b1, REG_T1_VECTOR_LO, vector[31:0], rdata, error);
      apb_write_seen(REG_T1_VECTOR_LO, vector[31:0], error);
      apb_transfer(1'b1, REG_T1_VECTOR_HI, vector[63:32], rdata, error);
      apb_write_seen(REG_T1_VECTOR_HI, vector[63:32], error);
      if (error !== 1'b0) check_failed("T1_VECTOR write refused");
    end

    // Set the retirement watchdog limit, 0 to turn it off
    if ($value$plusargs("WATCHDOG=%h", watchdog)) begin
      @(posedge clk);
      apb_transfer(1'b1, REG_WATCHDOG, watchdog, rdata, error);
      $display("testbench %0d: WATCHDOG write %h, pslverr %b", cycle, watchdog, error);
      if (error !== 1'b0) check_failed("WATCHDOG write refused");
    end
    for (int i = 0; i < int'(mode_write_count); i++) begin
      while (cycle < mode_write_cycle[i]) @(posedge clk);
      testbench_mode_write(mode_write_value[i], "");
    end
  end

  // Write MODE in the cycle after the first replay event, while the replay runs
  initial begin
    logic [APB_DATA_W-1:0] value;
    if ($value$plusargs("MODE_ON_REPLAY=%h", value)) begin
      do @(posedge clk); while (!(fault_event_valid === 1'b1 && fault_event_class == EVENT_REPLAY));
      testbench_mode_write(value, " during a replay");
    end
  end

  // Write MODE a given number of cycles after the first injected divergence,
  // as +MODE_AFTER_INJECTION=cycles:value. The error registers are not read
  // until then, because that read would hold the bus and delay the write.
  initial begin
    string text;
    int colon;
    int delay;
    logic [APB_DATA_W-1:0] value;
    injection_write_pending = $test$plusargs("MODE_AFTER_INJECTION=");
    if ($value$plusargs("MODE_AFTER_INJECTION=%s", text)) begin
      colon = -1;
      for (int i = 0; i < text.len(); i++) if (text.getc(i) == ":") colon = i;
      if (colon <= 0) $fatal(1, "+MODE_AFTER_INJECTION=%s is not cycles:value", text);
      delay = text.substr(0, colon - 1).atoi();
      value = text.substr(colon + 1, text.len() - 1).atohex();
      wait (bsm_mode_model_pkg::model != null && bsm_mode_model_pkg::model.injections > 0);
      repeat (delay) @(posedge clk);
      testbench_mode_write(value, " after the injection");
      injection_write_pending = 1'b0;
    end
  end

  // Write MODE once the core has stopped on a fatal fault
  initial begin
    logic [APB_DATA_W-1:0] value;
    if ($value$plusargs("MODE_AFTER_FATAL=%h", value)) begin
      wait (fatal_seen === 1'b1);
      repeat (8) @(posedge clk);
      testbench_mode_write(value, " after the fatal stop");
    end
  end

  // Poll STATUS while a switch is pending, to see the new configuration
  initial begin
    logic [APB_DATA_W-1:0] status;
    logic error;
    forever begin
      @(posedge clk);
      if (rst_n && !apb_busy && bsm_mode_model_pkg::model != null &&
          bsm_mode_model_pkg::model.switching && cycle % STATUS_POLL_PERIOD == 0) begin
        apb_transfer(1'b0, REG_STATUS, '0, status, error);
        if (!error && !status[STATUS_SWITCHING_BIT] && bsm_mode_model_pkg::model.switching &&
            bsm_mode_model_pkg::bsm_mode_model::normalize(
                status
            ) == bsm_mode_model_pkg::model.requested) begin
          logic [1:0] previous;
          previous = bsm_mode_model_pkg::model.mode;
          bsm_mode_model_pkg::model.mode_changed(cycle, status[1:0]);

          // Tell the model of a switch between split and parked. Thread 1
          // starts again after parking, and neither thread retires before
          // the rebuild ends, long after this poll.
          if (previous == 2'b00 && bsm_mode_model_pkg::model.mode == 2'b10) begin
            bsm_ref_pkg::sb.start_hart1();
          end else if (previous == 2'b10 && bsm_mode_model_pkg::model.mode == 2'b00) begin
            bsm_ref_pkg::sb.park_hart1();
          end
        end
      end
    end
  end

  // Tell the scoreboard of every SC that the data port accepts
  always @(posedge clk) begin
    if (rst_n && dmem_req_valid === 1'b1 && dmem_req_ready === 1'b1 && dmem_req_op == DOP_SC &&
        bsm_ref_pkg::sb != null) begin
      bsm_ref_pkg::sb.sc_sent(int'(dmem_req_hart));
    end
  end

  // Send every accepted plain store to the scoreboard. A hart that had
  // exited before a switch restarts it may still be running while the final
  // checks read the APB registers, so stores sent from then on are not counted.
  always @(posedge clk) begin
    if (rst_n && dmem_req_valid === 1'b1 && dmem_req_ready === 1'b1 && dmem_req_op == DOP_STORE
        && !finishing && bsm_ref_pkg::sb != null) begin
      bsm_ref_pkg::sb.store_sent(int'(dmem_req_hart), dmem_req_addr, dmem_req_size, dmem_req_wdata);
    end
  end

  // Collect exits and region marks
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NUM_THREADS; h++) begin
        if (exit_valid[h] && !exited[h]) begin
          exited[h] = 1'b1;
          exit_value[h] = exit_code[h];
          exit_cycle[h] = cycle;
          exit_retired[h] = retired[h];
          $display("hart %0d exit %0d at cycle %0d", h, exit_code[h], cycle);
        end
        if (mark_valid[h]) begin
          if (marks[h] < 2) begin
            mark_cycle[h][marks[h]]   = cycle;
            mark_retired[h][marks[h]] = retired[h];
          end
          marks[h]++;
        end
      end
      if (!ending && (exited & running_harts) == running_harts) begin
        ending = 1'b1;
        end_cycle = cycle + 64'(DRAIN_CYCLES);
        end_reason = "every running hart exited";
      end

      // Stop early once a running hart has failed
      for (int h = 0; h < NUM_THREADS; h++) begin
        if (!ending && running_harts[h] && exited[h] && exit_value[h] != 1) begin
          ending = 1'b1;
          end_cycle = cycle + 64'(DRAIN_CYCLES);
          end_reason = $sformatf("hart %0d exited with a fail code", h);
        end
      end
      if (ending && cycle >= end_cycle) finish_test(end_reason);
      if (fatal_seen && cycle >= fatal_cycle + 64'(FATAL_SETTLE_CYCLES)) begin
        finish_test("fatal stop");
      end
    end
    if (total_cycles >= max_cycles) finish_test("watchdog expired");
  end

  // Progress
  always @(posedge clk) begin
    if (total_cycles % 20000 == 0 && total_cycles > 0) begin
      $display("cycle %0d: retired %0d / %0d", cycle, retired[0], retired[1]);
    end
  end

  // Final checks and statistics
  function automatic real ratio(longint unsigned numerator, longint unsigned denominator);
    if (denominator == 0) return 0.0;
    return real'(numerator) / real'(denominator);
  endfunction

  task automatic finish_test(string reason);
    int unsigned failures;
    int unsigned sb_errors;
    finishing = 1'b1;
    failures = check_errors;
    $display("end of test: %s", reason);
    if (reason == "watchdog expired") begin
      $display("CHECK FAILED: watchdog expired after %0d cycles", total_cycles);
      failures++;
    end

    for (int h = 0; h < NUM_THREADS; h++) begin
      if (running_harts[h] && !bsm_mode_model_pkg::model.stopped) begin
        if (!exited[h]) begin
          $display("CHECK FAILED: hart %0d did not exit", h);
          failures++;
        end else if (exit_value[h] != 1) begin
          $display("CHECK FAILED: hart %0d exited with fail code %0d", h, exit_value[h]);
          failures++;
        end
        if (bsm_ref_pkg::sb.commits(h) == 0) begin
          $display("CHECK FAILED: scoreboard checked no commit of hart %0d", h);
          failures++;
        end
      end
    end

    // Mode, replay and fatal outcome against the mode model
    begin
      logic [APB_DATA_W-1:0] cnt_replay;
      logic [APB_DATA_W-1:0] fatal_cause;
      logic [XLEN-1:0] fatal_pc;
      logic error;
      apb_transfer(1'b0, REG_CNT_REPLAY, '0, cnt_replay, error);
      apb_transfer(1'b0, REG_FATAL_CAUSE, '0, fatal_cause, error);
      apb_transfer(1'b0, REG_FATAL_PC_LO, '0, fatal_pc[31:0], error);
      apb_transfer(1'b0, REG_FATAL_PC_HI, '0, fatal_pc[63:32], error);
      bsm_mode_model_pkg::model.check_final(mode_redundant, fatal_seen, cnt_replay, fatal_cause,
                                            fatal_pc, fault_events[EVENT_REPLAY]);
      if (prior_mode_errors + bsm_mode_model_pkg::model.errors != 0) begin
        $display("CHECK FAILED: mode model reported %0d errors",
                 prior_mode_errors + bsm_mode_model_pkg::model.errors);
        failures++;
      end
    end

    // Error registers after an upset of a kept copy
    if (dut.u_upset_inject.copy_enabled) begin
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] err_status;
      logic [APB_DATA_W-1:0] syndrome;
      logic [APB_DATA_W-1:0] cnt_corrected;
      logic error;
      apb_transfer(1'b0, REG_STATUS, '0, status, error);
      apb_transfer(1'b0, REG_ERR_STATUS, '0, err_status, error);
      apb_transfer(1'b0, REG_ERR_SYNDROME, '0, syndrome, error);
      apb_transfer(1'b0, REG_CNT_CORRECTED, '0, cnt_corrected, error);
      failures += dut.u_upset_inject.copy_report(status, err_status, syndrome, cnt_corrected);
    end
    bsm_ref_pkg::sb.check_stores_final(fatal_seen);
    if ($test$plusargs("DIVERGE_IN_SWITCH") && dut.u_diverge_inject.switch_meets == 0) begin
      $display("CHECK FAILED: no divergence was reported while a switch waited for its drain");
      failures++;
    end
    if ($test$plusargs("DIVERGE=") && bsm_mode_model_pkg::model.injections == 0) begin
      $display("CHECK FAILED: the requested divergence was never injected");
      failures++;
    end

    if (replay_clear_given && patch_syndromes != fault_events[EVENT_REPLAY]) begin
      $display("CHECK FAILED: %0d of %0d replay syndromes read", patch_syndromes,
               fault_events[EVENT_REPLAY]);
      failures++;
    end
    if (u_imem.patch_given) begin
      $display("patch: %0d patched answers, %0d replays, %0d syndromes read, last retirement at cycle %0d",
               u_imem.patch_hits, patch_replays, patch_syndromes, last_retire_cycle);
      if (patch_syndromes != patch_replays) begin
        $display("CHECK FAILED: %0d of %0d replay syndromes read", patch_syndromes, patch_replays);
        failures++;
      end
    end

    sb_errors = prior_errors + bsm_ref_pkg::sb.errors();
    if (sb_errors != 0) begin
      $display("CHECK FAILED: scoreboard reported %0d errors", sb_errors);
      failures++;
    end
    if (fatal_seen && !bsm_mode_model_pkg::model.fatal) failures++;
    if (expect_store_error && fault_events[EVENT_STORE_ERROR] == 0) begin
      $display("CHECK FAILED: no store error event was reported");
      failures++;
    end
    if (!expect_store_error && fault_events[EVENT_STORE_ERROR] != 0) begin
      $display("CHECK FAILED: unexpected store error events");
      failures++;
    end

    if (retire_width[0][GROUP_WIDTH] < expect_triple) begin
      $display("CHECK FAILED: hart 0 retired three in %0d cycles, at least %0d expected",
               retire_width[0][GROUP_WIDTH], expect_triple);
      failures++;
    end

    // Nothing is injected, so any corrected error or recovery is a fault.
    // Replays are counted against the mode model.
    if (!allow_fault_events && fault_events[EVENT_CORRECTED] + fault_events[EVENT_RECOVERY] != 0)
    begin
      $display("CHECK FAILED: error events in a run without injected faults");
      failures++;
    end

    // Event classes that the injected faults must have raised
    for (int c = 0; c < 4; c++) begin
      event_class_e kind;
      kind = event_class_e'(c);
      if (expect_events[c] && fault_events[c] == 0) begin
        $display("CHECK FAILED: no %s event was reported", kind.name());
        failures++;
      end
    end

    // Statistics per hart
    for (int h = 0; h < NUM_THREADS; h++) begin
      longint unsigned cycles;
      longint unsigned count;
      cycles = exited[h] ? exit_cycle[h] : cycle;
      count  = exited[h] ? exit_retired[h] : retired[h];
      $display("hart %0d: %0d cycles, %0d retired, IPC %0.3f", h, cycles, count, ratio(
               count, cycles));
      $display("hart %0d retirement widths 1/2/3: %0d %0d %0d cycles", h, retire_width[h][1],
               retire_width[h][2], retire_width[h][3]);
      if (marks[h] >= 2) begin
        $display("hart %0d region: %0d cycles, %0d retired, IPC %0.3f", h,
                 mark_cycle[h][1] - mark_cycle[h][0], mark_retired[h][1] - mark_retired[h][0],
                 ratio(mark_retired[h][1] - mark_retired[h][0], mark_cycle[h][1] - mark_cycle[h][0]
                 ));
      end
    end
    $display("total: %0d cycles, %0d retired, IPC %0.3f", cycle, retired[0] + retired[1], ratio(
             retired[0] + retired[1], cycle));
    $display("fetch: %0d requests, %0d misses; data: %0d accesses, %0d misses, %0d merged",
             u_imem.requests, u_imem.misses, u_dmem.accesses, u_dmem.misses, u_dmem.merges);
    for (int h = 0; h < NUM_THREADS; h++) begin
      $display("hart %0d ports: fetch %0d requests, %0d responses, %0d restarts; data %0d requests",
               h, u_imem.thread_requests[h], u_imem.thread_responses[h],
               u_imem.restart_requests[h], u_dmem.hart_accesses[h]);
    end
    $display("fetch: %0d responses ahead of an older request", u_imem.overtakes);
    failures += u_imem.report();
    failures += u_dmem.report();
    $display("fault events: corrected %0d, recovery %0d, replay %0d, store error %0d",
             fault_events[EVENT_CORRECTED], fault_events[EVENT_RECOVERY],
             fault_events[EVENT_REPLAY], fault_events[EVENT_STORE_ERROR]);
    u_corner_cover.report();
    failures += u_corner_cover.require();
    failures += u_flush_cover.report();
    failures += dut.u_rob.u_rob_monitor.report();
    failures += dut.u_recover_inject.report();
    failures += dut.u_restart_monitor.report();
    failures += dut.u_fetch_stream_monitor.report();
    failures += dut.u_irq_head_monitor.report();
    failures += u_irq_monitor.report();
    failures += dut.u_upset_inject.kept_report();
    failures += dut.u_diverge_inject.report();
    failures += u_window.report(u_dmem.window_cycles != 0);
    failures += u_irq_access.report();
    failures += u_switch_access.report();
    bsm_ref_pkg::sb.final_report();

    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d failed checks", failures);
    end
  endtask

endmodule
