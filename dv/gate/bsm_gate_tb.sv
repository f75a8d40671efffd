// Netlist testbench

module bsm_gate_tb;
  import bsm_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned PRINTED_FAILURES = 20;
  localparam longint unsigned REFERENCE_STEPS = 2000000;
  localparam logic [XLEN-1:0] BOOT0 = 64'h8000_0000;
  localparam logic [XLEN-1:0] BOOT1 = 64'h8040_0000;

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
  logic [$bits(dmem_op_e)-1:0] dmem_req_op;
  logic [$bits(amo_op_e)-1:0] dmem_req_amo;
  logic dmem_req_hart;
  logic dmem_req_device;
  logic [XLEN-1:0] dmem_req_addr;
  logic [$bits(mem_size_e)-1:0] dmem_req_size;
  logic [XLEN-1:0] dmem_req_wdata;
  logic [DMEM_STRB_W-1:0] dmem_req_strb;
  logic dmem_rsp_valid;
  logic [DMEM_ID_W-1:0] dmem_rsp_id;
  logic [XLEN-1:0] dmem_rsp_rdata;
  logic dmem_rsp_error;

  // Interrupts, boot, faults and mode
  logic [NUM_THREADS-1:0] irq_timer;
  logic [NUM_THREADS-1:0] irq_software;
  logic [NUM_THREADS-1:0] irq_external;
  logic [3*NUM_THREADS-1:0] irq_level;
  logic [NUM_THREADS-1:0][XLEN-1:0] boot_addr;
  logic fault_fatal;
  logic fault_fatal_n;
  logic fault_event_valid;
  logic [$bits(event_class_e)-1:0] fault_event_class;
  logic mode_redundant;

  // APB, idle in this run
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

  string image_path;
  longint unsigned max_cycles;
  longint unsigned cycle;
  logic reset_checked;
  logic [NUM_THREADS-1:0] exited;
  logic [XLEN-1:0] exit_value[NUM_THREADS];
  int unsigned unknown_cycles;
  int unsigned failures;

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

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
      .req_op_i    (dmem_op_e'(dmem_req_op)),
      .req_amo_i   (amo_op_e'(dmem_req_amo)),
      .req_hart_i  (dmem_req_hart),
      .req_device_i(dmem_req_device),
      .req_addr_i  (dmem_req_addr),
      .req_size_i  (mem_size_e'(dmem_req_size)),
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
      .irq_raise_i ('0)
  );

  for (genvar h = 0; h < NUM_THREADS; h++) begin : g_irq
    assign irq_timer[h] = irq_level[3*h];
    assign irq_software[h] = irq_level[3*h+1];
    assign irq_external[h] = irq_level[3*h+2];
  end

  assign boot_addr[0] = BOOT0;
  assign boot_addr[1] = BOOT1;
  assign psel = 1'b0;
  assign penable = 1'b0;
  assign pwrite = 1'b0;
  assign paddr = '0;
  assign pwdata = '0;
  assign pstrb = '0;
  assign pprot = '0;

  function automatic void check_failed(string message);
    failures++;
    if (failures <= PRINTED_FAILURES) $display("CHECK FAILED: %s", message);
  endfunction

  // Check the control outputs from the second reset cycle on. The flops of
  // the netlist start unknown, so every one of these must come from a reset.
  always @(posedge clk) begin
    logic [7:0] controls;
    controls = {ifetch_req_valid, dmem_req_valid, pready, pslverr, fault_fatal, fault_fatal_n,
                fault_event_valid, mode_redundant};
    if (reset_checked && $isunknown(controls)) begin
      unknown_cycles++;
      check_failed($sformatf(
                   "cycle %0d: unknown control output: ifetch_req_valid %b dmem_req_valid %b pready %b pslverr %b fault_fatal %b fault_fatal_n %b fault_event_valid %b mode_redundant %b",
                   cycle, ifetch_req_valid, dmem_req_valid, pready, pslverr, fault_fatal,
                   fault_fatal_n, fault_event_valid, mode_redundant));
    end
  end

  // Count cycles and collect the exits
  always @(posedge clk) begin
    if (rst_n === 1'b1) cycle++;
    for (int h = 0; h < NUM_THREADS; h++) begin
      if (exit_valid[h] === 1'b1 && !exited[h]) begin
        exited[h] = 1'b1;
        exit_value[h] = exit_code[h];
        $display("cycle %0d: hart %0d exits with %0h", cycle, h, exit_code[h]);
      end
    end
  end

  // Run each hart of the reference model to its exit store
  function automatic void run_reference(bsm_ref_pkg::bsm_ref_model model,
                                        output logic [XLEN-1:0] reference_exit[NUM_THREADS]);
    bsm_ref_pkg::ref_step_t step;
    for (int h = 0; h < NUM_THREADS; h++) begin
      logic [XLEN-1:0] exit_addr;
      longint unsigned retired;
      exit_addr = bsm_tb_mem_pkg::DEVICE_BASE + XLEN'(h == 0 ? bsm_tb_mem_pkg::DEV_EXIT0 :
                                                       bsm_tb_mem_pkg::DEV_EXIT1);
      reference_exit[h] = 'x;
      retired = 0;
      for (longint unsigned n = 0; n < REFERENCE_STEPS; n++) begin
        step = model.step(h);
        if (step.exc) begin
          model.take_trap(h, 1'b0, step.cause, step.tval);
          continue;
        end
        retired++;
        if (step.store && step.store_addr == exit_addr) begin
          reference_exit[h] = step.store_data;
          break;
        end
      end
      $display("reference: hart %0d retired %0d, exit %0h", h, retired, reference_exit[h]);
    end
  endfunction

  // Compare the data memory with the model, doubleword by doubleword
  function automatic void compare_memory(bsm_ref_pkg::bsm_ref_model model);
    logic [63:0] keys[$];
    logic [63:0] key;
    int unsigned compared;
    if (bsm_tb_mem_pkg::dwords.first(key)) begin
      do keys.push_back(key); while (bsm_tb_mem_pkg::dwords.next(key));
    end
    begin
      logic [63:0] byte_addr;
      if (model.mem.first(byte_addr)) begin
        do keys.push_back(byte_addr >> 3); while (model.mem.next(byte_addr));
      end
    end
    keys = keys.unique();
    compared = 0;
    foreach (keys[i]) begin
      logic [63:0] addr;
      logic [63:0] netlist_value;
      logic [63:0] model_value;
      addr = keys[i] << 3;
      if (!bsm_tb_mem_pkg::is_ram(addr)) continue;
      netlist_value = bsm_tb_mem_pkg::read_dword(addr);
      model_value = model.read_memory(addr, 8);
      compared++;
      if (netlist_value !== model_value) begin
        check_failed($sformatf("memory %h: netlist %h, reference %h", addr, netlist_value,
                               model_value));
      end
    end
    $display("memory: %0d doublewords compared", compared);
  endfunction

  initial begin
    bsm_ref_pkg::bsm_ref_model model;
    logic [XLEN-1:0] reference_exit[NUM_THREADS];
    int loaded;

    if (!$value$plusargs("IMAGE=%s", image_path)) $fatal(1, "+IMAGE=<hex> is required");
    max_cycles = 200000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    cycle = 0;
    exited = '0;
    failures = 0;
    unknown_cycles = 0;
    reset_checked = 1'b0;

    // Load the image into the memory models and the device scoreboard
    loaded = bsm_tb_mem_pkg::load_image(image_path);
    if (loaded <= 0) $fatal(1, "cannot load image %s", image_path);
    $display("loaded %0d bytes from %s", loaded, image_path);
    bsm_ref_pkg::sb = new();
    bsm_ref_pkg::sb.load_image(image_path);
    bsm_ref_pkg::sb.set_boot(0, BOOT0);
    bsm_ref_pkg::sb.set_boot(1, BOOT1);

    // Reset from unknown flops
    rst_n = 1'bx;
    #1 rst_n = 1'b0;
    @(posedge clk);
    reset_checked = 1'b1;
    repeat (RESET_CYCLES - 1) @(posedge clk);
    rst_n <= 1'b1;
    $display("reset released at %0t", $time);

    // Run until both harts exit
    while (exited != '1 && cycle < max_cycles) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (exited != '1) check_failed($sformatf("harts %b did not exit in %0d cycles", ~exited, cycle));

    // Check against the reference model
    model = new();
    model.strict_device = 1'b0;
    model.load_image(image_path);
    model.set_boot(0, BOOT0);
    model.set_boot(1, BOOT1);
    run_reference(model, reference_exit);
    for (int h = 0; h < NUM_THREADS; h++) begin
      if (exited[h] && exit_value[h] !== reference_exit[h]) begin
        check_failed($sformatf("hart %0d exit %0h, reference %0h", h, exit_value[h],
                               reference_exit[h]));
      end
    end
    if (exit_value[0] !== XLEN'(1)) begin
      check_failed($sformatf("hart 0 program failed with %0h", exit_value[0]));
    end
    compare_memory(model);

    $display("control outputs unknown in %0d cycles", unknown_cycles);
    $display("total: %0d cycles", cycle);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks", failures);
    $finish;
  end

endmodule
