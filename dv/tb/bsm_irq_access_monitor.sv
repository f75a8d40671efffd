// Interrupts against a performed access

module bsm_irq_access_monitor
  import bsm_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input longint unsigned                       cycle_i,
    input logic                                  req_valid_i,
    input logic                                  req_ready_i,
    input logic          [    DMEM_ID_W-1:0]     req_id_i,
    input dmem_op_e                              req_op_i,
    input logic                                  req_hart_i,
    input logic                                  req_device_i,
    input logic          [         XLEN-1:0]     req_addr_i,
    input logic          [         XLEN-1:0]     req_wdata_i,
    input logic                                  rsp_valid_i,
    input logic          [    DMEM_ID_W-1:0]     rsp_id_i,
    input logic          [              2:0]     irq_level_i,
    input trap_trace_t                           trap_trace_i,
    input commit_trace_t [  GROUP_WIDTH-1:0]     commit_trace_i
);

  localparam logic [11:0] DEV_IRQ = bsm_tb_mem_pkg::DEV_IRQ;
  localparam int unsigned MIP_DELAY = 3;
  localparam int unsigned ROUND_BYTES = 24;
  localparam int unsigned PRINTED_FAILURES = 10;

  typedef enum int {
    IDLE,
    ON_PORT,
    ACCEPTED,
    ANSWERED
  } state_e;

  logic enabled;
  logic without_irq;
  logic data_given;
  logic [XLEN-1:0] access_data;
  logic [XLEN-1:0] access_pc;
  logic [XLEN-1:0] access_dword;
  logic [XLEN-1:0] count_addr;

  state_e state;
  logic [DMEM_ID_W-1:0] access_id;
  longint unsigned port_cycle;
  longint unsigned accept_cycle;
  longint unsigned response_cycle;
  longint unsigned rise_cycle;
  longint unsigned high_cycles;
  logic expect_next;

  int unsigned rounds;
  int unsigned requests;
  int unsigned arming_stores;
  int unsigned met;
  int unsigned raced;
  int unsigned early;
  int unsigned failures;

  // Read +IRQ_ACCESS=pc:addr, +IRQ_ACCESS_COUNT=addr and +IRQ_ACCESS_DATA=data,
  // in hex
  initial begin
    string text;
    int colon;
    enabled = $value$plusargs("IRQ_ACCESS=%s", text);
    colon = -1;
    if (enabled) begin
      for (int i = 0; i < text.len(); i++) if (text.getc(i) == ":") colon = i;
      if (colon <= 0) $fatal(1, "+IRQ_ACCESS=%s is not pc:addr", text);
      void'($sscanf(text.substr(0, colon - 1), "%h", access_pc));
      void'($sscanf(text.substr(colon + 1, text.len() - 1), "%h", access_dword));
      access_dword = access_dword >> 3;
      if (!$value$plusargs("IRQ_ACCESS_COUNT=%h", count_addr)) begin
        $fatal(1, "+IRQ_ACCESS needs +IRQ_ACCESS_COUNT");
      end
      $display("irq access: watching the access at %h to %h, counts at %h", access_pc,
               access_dword << 3, count_addr);
    end
    without_irq = $test$plusargs("IRQ_ACCESS_NO_IRQ");
    data_given  = $value$plusargs("IRQ_ACCESS_DATA=%h", access_data);
    if (enabled && without_irq) $display("irq access: no interrupts, requests counted only");
    if (enabled && data_given) $display("irq access: every store must write %h", access_data);
    state = IDLE;
    rise_cycle = 0;
    high_cycles = 0;
    expect_next = 1'b0;
    rounds = 0;
    requests = 0;
    arming_stores = 0;
    met = 0;
    raced = 0;
    early = 0;
    failures = 0;
  end

  function automatic void fail(string message);
    failures++;
    if (failures <= PRINTED_FAILURES) begin
      $display("CHECK FAILED at cycle %0d: irq access: %s", cycle_i, message);
    end
  endfunction

  // A device access, AMO or SC of hart 0 to the doubleword, not a plain
  // load or store that the program uses to check it
  function automatic logic watched(logic [XLEN-1:0] addr, dmem_op_e op, logic hart, logic device);
    return hart == 1'b0 && (addr >> 3) == access_dword &&
        (device || op == DOP_AMO || op == DOP_SC);
  endfunction

  // Pending and enabled on hart 0 by the reference model, with the level
  // held long enough to have passed the synchronizers into mip
  function automatic logic pending();
    if (bsm_ref_pkg::sb == null || high_cycles <= MIP_DELAY) return 1'b0;
    return (bsm_ref_pkg::sb.model.irq_now[0] & bsm_ref_pkg::sb.model.mie[0]) != '0 &&
        bsm_ref_pkg::sb.model.mstatus[0][3];
  endfunction

  // Follow each watched access from the port to its retirement, sampled
  // after the scoreboard has stepped
  always @(negedge clk_i) begin
    if (enabled && rst_ni === 1'b1) begin
      logic trap;
      logic retired;
      logic other_retired;
      longint unsigned cycle;
      cycle = cycle_i;

      // Count the cycles for which some level of hart 0 has been high
      if (irq_level_i != '0) begin
        if (high_cycles == 0) rise_cycle = cycle;
        high_cycles++;
      end else begin
        high_cycles = 0;
      end

      // Arming writes of the interrupt register by hart 0
      if (req_valid_i && req_ready_i && req_op_i == DOP_STORE && !req_hart_i && req_device_i &&
          (req_addr_i[11:0] & 12'hff8) == DEV_IRQ && req_wdata_i[2:0] != '0) begin
        arming_stores++;
      end

      trap = trap_trace_i.valid === 1'b1 && trap_trace_i.is_interrupt;
      retired = 1'b0;
      other_retired = 1'b0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (commit_trace_i[k].valid === 1'b1) begin
          if (commit_trace_i[k].pc == access_pc && state != IDLE) retired = 1'b1;
          else other_retired = 1'b1;
        end
      end

      // An interrupt met at retirement must be taken at the next instruction
      if (expect_next) begin
        if (trap) begin
          if (trap_trace_i.epc != access_pc + 4) begin
            fail($sformatf("interrupt after the access taken with mepc %h, expected %h",
                          trap_trace_i.epc, access_pc + 4));
          end
          expect_next = 1'b0;
        end else if (other_retired || retired) begin
          fail("an instruction after the access retired before the pending interrupt");
          expect_next = 1'b0;
        end
      end

      // The request enters the port, only for the oldest instruction of the
      // thread, which no trap has replaced, and is accepted and answered
      if (state == IDLE && req_valid_i &&
          watched(req_addr_i, req_op_i, req_hart_i, req_device_i)) begin
        state = ON_PORT;
        port_cycle = cycle;
        rounds++;
        if (bsm_ref_pkg::sb != null && bsm_ref_pkg::sb.model.pc[0] != access_pc) begin
          fail($sformatf("request on the port while the oldest instruction is at %h",
                         bsm_ref_pkg::sb.model.pc[0]));
        end
        if (pending() && high_cycles > MIP_DELAY + 1) raced++;
      end
      if (state == ON_PORT && req_valid_i && req_ready_i && watched(
              req_addr_i, req_op_i, req_hart_i, req_device_i
          )) begin
        state = ACCEPTED;
        access_id = req_id_i;
        accept_cycle = cycle;
      end

      // Count every accepted request, so that one sent again before its
      // retirement is counted as well
      if (req_valid_i && req_ready_i &&
          watched(req_addr_i, req_op_i, req_hart_i, req_device_i)) begin
        requests++;
        if (data_given && req_op_i == DOP_STORE && req_wdata_i != access_data) begin
          fail($sformatf("store to %h writes %h, expected %h", req_addr_i, req_wdata_i,
                         access_data));
        end
      end
      if (state == ACCEPTED && rsp_valid_i && rsp_id_i == access_id) begin
        state = ANSWERED;
        response_cycle = cycle;
      end

      // An interrupt before the access was sent, at it or at an instruction
      // of the same round
      if (trap && state == IDLE && trap_trace_i.epc <= access_pc &&
          trap_trace_i.epc + ROUND_BYTES > access_pc) begin
        early++;
        $display("irq access: interrupt at %0d with mepc %h, before the access was sent", cycle,
                 trap_trace_i.epc);
      end

      // No interrupt from the port to the retirement
      if (trap && state != IDLE) begin
        fail($sformatf("interrupt taken with mepc %h while the access sent in cycle %0d waits",
                       trap_trace_i.epc, port_cycle));
        state = IDLE;
      end

      if (retired) begin
        logic was_pending;
        if (state != ANSWERED) fail("the access retired before its response");
        was_pending = pending();
        if (was_pending) begin
          met++;
          expect_next = 1'b1;
          if (other_retired) fail("an instruction after the access retired in its group");
        end
        $display("irq access %0d: on the port %0d, accepted %0d, answered %0d, retired %0d, %s",
                 rounds, port_cycle, accept_cycle, response_cycle, cycle,
                 irq_level_i != '0 ? $sformatf("level high from %0d%s", rise_cycle,
                                               was_pending ? ", pending" : "") : "level low");
        state = IDLE;
      end
    end
  end

  // Compare the requests with the program's own counts
  function automatic int unsigned report();
    logic [XLEN-1:0] expected_requests;
    logic [XLEN-1:0] expected_rounds;
    if (!enabled) return 0;
    expected_requests = bsm_tb_mem_pkg::read_dword(count_addr);
    expected_rounds = bsm_tb_mem_pkg::read_dword(count_addr + 8);
    $display("irq access: %0d requests of %0d expected, %0d arming stores of %0d rounds", requests,
             expected_requests, arming_stores, expected_rounds);
    $display("irq access: %0d interrupts before the access was sent, %0d requests sent and %0d %s",
             early, raced, met, "accesses retired with one pending");
    if (requests != expected_requests) fail("requests differ from the program's count");
    if (arming_stores != expected_rounds) fail("arming stores differ from the program's rounds");

    // Check the interrupt races only in runs that raise interrupts
    if (without_irq) begin
      if (expected_requests == 0) fail("the program recorded no access");
      return failures;
    end
    if (expected_rounds == 0) fail("the program recorded no round");
    if (expect_next) fail("no interrupt followed the last access met");
    if (met == 0) fail("no access retired with an interrupt pending");
    if (early == 0) fail("no interrupt was taken before an access was sent");
    return failures;
  endfunction

endmodule
