// Recovery at a performed access

module bsm_recover_inject
  import bsm_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             mode_redundant_i,
    input logic                                             ifetch_req_valid_i,
    input logic          [       XLEN-1:0]                  ifetch_req_addr_i,
    input logic          [IFETCH_ID_W-1:0]                  ifetch_req_id_i,
    input logic                                             ifetch_req_ready_i,
    input logic                                             ifetch_rsp_valid_i,
    input logic          [IFETCH_ID_W-1:0]                  ifetch_rsp_id_i,
    input logic                                             dmem_req_valid_i,
    input logic                                             dmem_req_ready_i,
    input logic          [  DMEM_ID_W-1:0]                  dmem_req_id_i,
    input dmem_op_e                                         dmem_req_op_i,
    input logic                                             dmem_req_hart_i,
    input logic                                             dmem_req_device_i,
    input logic          [       XLEN-1:0]                  dmem_req_addr_i,
    input logic                                             dmem_rsp_valid_i,
    input logic          [  DMEM_ID_W-1:0]                  dmem_rsp_id_i,
    input logic                                             dmem_rsp_error_i,
    input commit_trace_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] commit_trace_i,
    input trap_trace_t   [NUM_THREADS-1:0]                  trap_trace_i,
    input flush_t        [NUM_THREADS-1:0]                  flush_i,
    input logic          [NUM_THREADS-1:0]                  performed_pending_i,
    input logic                                             rebuild_start_i
);

  localparam longint unsigned RESTART_WAIT = 1000;
  localparam longint unsigned FLUSH_DELAY = 2;
  localparam longint unsigned REBUILD_WAIT = 100;
  localparam longint unsigned REFETCH_WINDOW = 16;
  localparam int unsigned THREAD_IDS = 1 << IFETCH_SLOT_W;
  localparam int unsigned SEQUENTIAL_SLOTS = IFETCH_RESTART_SLOT;
  localparam logic [6:0] OPC_AMO = 7'h2f;
  localparam logic [4:0] FUNCT5_LR = 5'h02;
  localparam logic [4:0] FUNCT5_SC = 5'h03;
  localparam logic [5:0] CAUSE_LOAD_ACCESS = 6'd5;
  localparam logic [5:0] CAUSE_STORE_ACCESS = 6'd7;

  // Settings
  logic on_amo;
  logic on_sc;
  logic on_device;
  logic on_device_load;
  logic on_device_store;
  logic from_response;
  logic check_kept;
  logic need_trap_waiting;
  logic from_rename;
  int unsigned delay;
  int unsigned chain;
  longint unsigned chain_start;
  logic [NUM_THREADS-1:0] running;
  logic [XLEN-1:0] error_addr;

  // Access that the next recovery waits to meet
  logic waiting;
  longint unsigned accept_cycle;
  logic [DMEM_ID_W-1:0] waiting_id;
  logic waiting_hart;
  logic [XLEN-1:0] waiting_pc;
  logic [XLEN-1:0] waiting_addr;
  dmem_op_e waiting_op;

  // Recovery being measured
  logic active;
  logic flushed;
  logic kept;
  logic [DMEM_ID_W-1:0] access_id;
  logic access_thread;
  logic [XLEN-1:0] access_pc;
  logic response_seen;
  logic response_error;
  logic access_done;
  logic access_trapped;
  logic left_after_flush;
  logic rebuild_seen;
  longint unsigned detect_cycle;
  longint unsigned bound_start;
  longint unsigned response_cycle;
  longint unsigned flush_cycle;
  longint unsigned done_cycle;
  logic [NUM_THREADS-1:0] restarted;
  logic [NUM_THREADS-1:0] replaced;
  logic [NUM_THREADS-1:0] request_seen;
  logic [NUM_THREADS-1:0][XLEN-1:0] flush_block;
  logic trap_flush_seen;
  logic chain_armed;
  logic chain_ready;
  logic on_restart;
  logic on_fetch_full;
  logic on_fetch_restart;
  logic [(1<<IFETCH_ID_W)-1:0] restart_ids;
  logic [(1<<IFETCH_ID_W)-1:0] fetch_ids;
  logic [(1<<IFETCH_ID_W)-1:0] thread_flush_ids;
  logic [(1<<IFETCH_ID_W)-1:0] interrupt_ids;
  logic [NUM_THREADS-1:0] after_thread_flush;
  logic [NUM_THREADS-1:0] first_sent;
  logic [NUM_THREADS-1:0][IFETCH_ID_W-1:0] first_id;
  longint unsigned trap_cycle[NUM_THREADS];
  longint unsigned flush_cycle_of[NUM_THREADS];
  logic [NUM_THREADS-1:0] interrupt_flush;
  logic [NUM_THREADS-1:0] trap_interrupt;
  err_t forced_report;
  event report_force;
  event report_release;

  // Counts
  longint unsigned cycle;
  int unsigned injected;
  int unsigned measured;
  int unsigned over_bound;
  int unsigned missing;
  int unsigned rule_failures;
  int unsigned kept_retired;
  int unsigned kept_trapped;
  int unsigned trap_waiting;
  longint unsigned worst;
  longint unsigned amo_requests;
  longint unsigned amo_retired;
  longint unsigned amo_errors;
  longint unsigned store_faults;
  longint unsigned error_requests;
  longint unsigned error_traps;
  logic [(1<<DMEM_ID_W)-1:0] amo_ids;

  // Look for a word in a comma-separated list
  function automatic logic listed(string text, string word);
    int position;
    position = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        if (text.substr(position, i - 1) == word) return 1'b1;
        position = i + 1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    string text;
    logic [NUM_THREADS-1:0] harts;
    text = "";
    void'($value$plusargs("RECOVER_AT=%s", text));
    on_amo = listed(text, "amo");
    on_sc = listed(text, "sc");
    on_device = listed(text, "device");
    on_device_load = listed(text, "device_load");
    on_device_store = listed(text, "device_store");
    from_response = $test$plusargs("RECOVER_BOUND_FROM_RESPONSE");
    check_kept = $test$plusargs("RECOVER_KEPT");
    need_trap_waiting = $test$plusargs("RECOVER_TRAP_WAITING");
    text = "rob";
    void'($value$plusargs("RECOVER_SOURCE=%s", text));
    from_rename = text == "rename";
    delay = 0;
    void'($value$plusargs("RECOVER_DELAY=%d", delay));
    chain = 0;
    void'($value$plusargs("RECOVER_CHAIN=%d", chain));
    chain_start = 0;
    void'($value$plusargs("RECOVER_START=%d", chain_start));
    on_restart = $test$plusargs("RECOVER_ON_RESTART");
    text = "";
    void'($value$plusargs("RECOVER_ON_FETCH=%s", text));
    on_fetch_full = listed(text, "full");
    on_fetch_restart = listed(text, "restart");
    chain_ready = 1'b0;
    restart_ids = '0;
    fetch_ids = '0;
    thread_flush_ids = '0;
    interrupt_ids = '0;
    after_thread_flush = '0;
    first_sent = '0;
    interrupt_flush = '0;
    trap_interrupt = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      trap_cycle[t] = 0;
      flush_cycle_of[t] = 0;
    end
    harts = '1;
    void'($value$plusargs("HARTS=%h", harts));
    running = harts;
    error_addr = bsm_ref_pkg::DEVICE_ERROR_ADDR;
    waiting = 1'b0;
    active = 1'b0;
    chain_armed = chain != 0;
    cycle = 0;
    injected = 0;
    measured = 0;
    over_bound = 0;
    missing = 0;
    rule_failures = 0;
    kept_retired = 0;
    kept_trapped = 0;
    trap_waiting = 0;
    worst = 0;
    amo_requests = 0;
    amo_retired = 0;
    amo_errors = 0;
    store_faults = 0;
    error_requests = 0;
    error_traps = 0;
    amo_ids = '0;
    if (enabled()) begin
      $display(
          "recover: %s%s%s%s%s%s, %s report %0d cycles after the acceptance, bound counted from the %s%s",
          chain != 0 ? $sformatf("%0d recoveries in a row at thread 0's retirements%s%s%s", chain,
                                 on_restart ? " while thread 1 waits for a restart" : "",
                                 on_fetch_full ? " while a thread fills its sequential slots" : "",
                                 on_fetch_restart ? " while a thread flush's restart waits" : "")
          : "recovery at each accepted", on_amo ? " AMO" : "", on_sc ? " SC" : "",
          on_device ? " error device load" : "", on_device_load ? " device load" : "",
          on_device_store ? " device store" : "", from_rename ? "rename" : "reorder-buffer", delay,
          from_response ? "response" : "detection", check_kept ? ", kept-access rule checked" : "");
    end
  end

  // Fetch state that a chained recovery waits for
  function automatic logic fetch_ready();
    logic ready;
    ready = 1'b1;
    if (on_restart) ready &= restart_ids[THREAD_IDS+:THREAD_IDS] != '0;
    if (on_fetch_full) begin
      logic full;
      full = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        full |= &fetch_ids[t*THREAD_IDS+:SEQUENTIAL_SLOTS];
      end
      ready &= full;
    end
    // Alternate between an interrupt's request and a refetch's
    if (on_fetch_restart) begin
      if (injected % 2 == 0) ready &= (thread_flush_ids & interrupt_ids) != '0;
      else ready &= (thread_flush_ids & ~interrupt_ids) != '0;
    end
    return ready;
  endfunction

  function automatic string fetch_text();
    return $sformatf("fetch ids %b, first ids after a thread flush %b, of them after an interrupt %b",
                     fetch_ids, thread_flush_ids, interrupt_ids);
  endfunction

  function automatic logic enabled();
    return on_amo || on_sc || on_device || on_device_load || on_device_store || chain != 0;
  endfunction

  function automatic logic is_amo(logic [ILEN-1:0] instr);
    return instr[6:0] == OPC_AMO && instr[31:27] != FUNCT5_LR && instr[31:27] != FUNCT5_SC;
  endfunction

  function automatic logic is_error_load();
    return dmem_req_op_i == DOP_LOAD && dmem_req_device_i &&
        {dmem_req_addr_i[XLEN-1:3], 3'b000} == error_addr;
  endfunction

  // Accesses that a recovery is aimed at
  function automatic logic watched();
    if (dmem_req_valid_i !== 1'b1 || dmem_req_ready_i !== 1'b1) return 1'b0;
    if (on_amo && dmem_req_op_i == DOP_AMO) return 1'b1;
    if (on_sc && dmem_req_op_i == DOP_SC) return 1'b1;
    if (on_device && is_error_load()) return 1'b1;
    if (on_device_load && dmem_req_op_i == DOP_LOAD && dmem_req_device_i && !is_error_load()) begin
      return 1'b1;
    end
    return on_device_store && dmem_req_op_i == DOP_STORE && dmem_req_device_i;
  endfunction

  // Hart of the reference model that a thread follows
  function automatic int unsigned model_hart(int unsigned thread);
    return bsm_ref_pkg::sb.redundant ? 0 : thread;
  endfunction

  function automatic logic [XLEN-1:0] block_of(logic [XLEN-1:0] pc);
    return {pc[XLEN-1:$clog2(FETCH_BYTES)], {$clog2(FETCH_BYTES) {1'b0}}};
  endfunction

  // Restart block of a thread. Both copies of a pair restart at hart 0's pc,
  // and an access that has not retired restarts its thread at its next pc.
  function automatic logic [XLEN-1:0] restart_block(int unsigned thread);
    logic [XLEN-1:0] pc;
    pc = bsm_ref_pkg::sb.model.pc[model_hart(thread)];
    if (check_kept && kept && (bsm_ref_pkg::sb.redundant || thread == access_thread) &&
        pc == access_pc) begin
      return block_of(access_pc + XLEN'(4));
    end
    return block_of(pc);
  endfunction

  function automatic void rule_failed(string message);
    rule_failures++;
    $display("CHECK FAILED: recover %0d: %s", cycle, message);
  endfunction

  // Raise a report for the controller. It is forced after the falling edge
  // and released after the next rising edge, so the controller takes it once.
  task automatic raise(logic thread, logic [DMEM_ID_W-1:0] id, logic [XLEN-1:0] pc, logic is_kept,
                       string what);
    forced_report = '0;
    forced_report.valid = 1'b1;
    forced_report.kind = from_rename ? ERR_MAP_SPECULATIVE : ERR_ROB_PARITY;
    forced_report.thread = mode_redundant_i === 1'b1 && !from_rename ? 1'b0 : thread;
    active = 1'b1;
    flushed = 1'b0;
    kept = is_kept;
    response_seen = 1'b0;
    response_error = 1'b0;
    access_done = 1'b0;
    access_trapped = 1'b0;
    left_after_flush = 1'b0;
    rebuild_seen = 1'b0;
    restarted = '0;
    replaced = '0;
    request_seen = '0;
    trap_flush_seen = 1'b0;
    access_id = id;
    access_thread = mode_redundant_i === 1'b1 ? 1'b0 : thread;
    access_pc = pc;
    detect_cycle = cycle + 1;
    bound_start = detect_cycle;
    injected++;
    $display("recover %0d: %s, recovery raised", detect_cycle, what);
    ->report_force;
    @(posedge clk_i);
    #1;
    ->report_release;
  endtask

  // Force the report from a copy that only this process writes, so that the
  // forced net's fan-out is evaluated at this event alone, as in the other
  // injectors
  always @(report_force) begin
    err_t report;
    report = forced_report;
    if (from_rename) force bsm_core.rename_err = report;
    else force bsm_core.rob_err = report;
  end

  always @(report_release) begin
    if (from_rename) release bsm_core.rename_err;
    else release bsm_core.rob_err;
  end

  // Note each watched access, then raise the recovery in the cycle of its
  // acceptance or after +RECOVER_DELAY cycles, while it still waits
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1 && !active) begin
      if (!waiting && watched()) begin
        waiting = 1'b1;
        accept_cycle = cycle + 1;
        waiting_id = dmem_req_id_i;
        waiting_hart = dmem_req_hart_i;
        waiting_op = dmem_req_op_i;
        waiting_addr = dmem_req_addr_i;
        waiting_pc = bsm_ref_pkg::sb.model.pc[model_hart(int'(dmem_req_hart_i))];
      end
      if (waiting && cycle + 1 >= accept_cycle + 64'(delay)) begin
        waiting = 1'b0;
        raise(waiting_hart, waiting_id, waiting_pc, 1'b1, $sformatf(
              "%s of hart %0d at %h (pc %h) accepted at cycle %0d",
              waiting_op.name(),
              waiting_hart,
              waiting_addr,
              waiting_pc,
              accept_cycle
              ));
      end else if (chain_armed && cycle + 1 >= chain_start && performed_pending_i == '0) begin
        // Thread 0 retiring shows that the last rebuild has ended
        if (commit_trace_i[0][0].valid === 1'b1) chain_ready = 1'b1;
        if (chain_ready && fetch_ready()) begin
          chain_armed = injected + 1 < chain;
          chain_ready = 1'b0;
          if (on_fetch_full || on_fetch_restart) begin
            raise(1'b0, '0, '0, 1'b0, fetch_text());
          end else begin
            raise(1'b0, '0, '0, 1'b0, on_restart ? $sformatf(
                  "thread 1 waits for a restart request, ids %b", restart_ids) : $sformatf(
                  "thread 0 retires %h", commit_trace_i[0][0].pc));
          end
        end
      end
    end
  end

  // Track fetch requests until their responses, and the restart requests
  // that follow a thread flush
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      restart_ids = '0;
      fetch_ids = '0;
      thread_flush_ids = '0;
      interrupt_ids = '0;
      after_thread_flush = '0;
      first_sent = '0;
    end else begin
      // A thread flush within a few cycles of an interrupt of its thread,
      // before or after it, belongs to the interrupt
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_i[t].valid === 1'b1 && flush_i[t].kind == FLUSH_THREAD) begin
          after_thread_flush[t] = 1'b1;
          first_sent[t] = 1'b0;
          flush_cycle_of[t] = cycle;
          interrupt_flush[t] = trap_cycle[t] != 0 && cycle - trap_cycle[t] <= 4 && trap_interrupt[t];
        end
        if (flush_i[t].valid === 1'b1 && flush_i[t].kind == FLUSH_RECOVERY) begin
          after_thread_flush[t] = 1'b0;
          first_sent[t] = 1'b0;
        end
        if (trap_trace_i[t].valid === 1'b1) begin
          trap_cycle[t] = cycle;
          trap_interrupt[t] = trap_trace_i[t].is_interrupt === 1'b1;
          if (trap_interrupt[t] && flush_cycle_of[t] != 0 &&
              cycle - flush_cycle_of[t] <= 4) begin
            interrupt_flush[t] = 1'b1;
            if (first_sent[t]) interrupt_ids[first_id[t]] = 1'b1;
          end
        end
      end
      if (ifetch_rsp_valid_i === 1'b1) begin
        restart_ids[ifetch_rsp_id_i] = 1'b0;
        fetch_ids[ifetch_rsp_id_i] = 1'b0;
        thread_flush_ids[ifetch_rsp_id_i] = 1'b0;
        interrupt_ids[ifetch_rsp_id_i] = 1'b0;
      end
      if (ifetch_req_valid_i === 1'b1 && ifetch_req_ready_i === 1'b1) begin
        int thread;
        thread = int'(ifetch_req_id_i[IFETCH_ID_W-1]);
        fetch_ids[ifetch_req_id_i] = 1'b1;
        if (ifetch_req_id_i[IFETCH_SLOT_W-1:0] == IFETCH_SLOT_W'(IFETCH_RESTART_SLOT)) begin
          restart_ids[ifetch_req_id_i] = 1'b1;
        end
        if (after_thread_flush[thread]) begin
          after_thread_flush[thread] = 1'b0;
          first_sent[thread] = 1'b1;
          first_id[thread] = ifetch_req_id_i;
          thread_flush_ids[ifetch_req_id_i] = 1'b1;
          interrupt_ids[ifetch_req_id_i] = interrupt_flush[thread];
        end
      end
    end
  end

  // Drop a watched access whose response comes before its recovery
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && waiting && !active && dmem_rsp_valid_i === 1'b1 &&
        dmem_rsp_id_i == waiting_id) begin
      waiting = 1'b0;
      $display("recover %0d: response before the recovery, none raised", cycle);
    end
  end

  // Count performed accesses against retirements and traps
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      if (dmem_rsp_valid_i === 1'b1 && amo_ids[dmem_rsp_id_i]) begin
        amo_ids[dmem_rsp_id_i] = 1'b0;
        if (dmem_rsp_error_i === 1'b1) amo_errors++;
      end
      if (dmem_req_valid_i === 1'b1 && dmem_req_ready_i === 1'b1) begin
        if (dmem_req_op_i == DOP_AMO) begin
          amo_requests++;
          amo_ids[dmem_req_id_i] = 1'b1;
        end
        if (is_error_load()) error_requests++;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (mode_redundant_i === 1'b1 && t != 0) continue;
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (commit_trace_i[t][k].valid === 1'b1 && is_amo(commit_trace_i[t][k].instr)) begin
            amo_retired++;
          end
        end
        if (trap_trace_i[t].valid === 1'b1 && !trap_trace_i[t].is_interrupt) begin
          if (trap_trace_i[t].cause == CAUSE_LOAD_ACCESS &&
              {trap_trace_i[t].tval[XLEN-1:3], 3'b000} == error_addr) begin
            error_traps++;
          end
          if (trap_trace_i[t].cause == CAUSE_STORE_ACCESS) store_faults++;
        end
      end
    end
  end

  // Check that the flush kept the access and that it left the head before
  // the rebuild started. An access that leaves before a late flush was not
  // kept, which the flush check has already reported.
  function automatic void check_kept_access();
    if (!flushed && cycle == detect_cycle + FLUSH_DELAY) begin
      rule_failed($sformatf(
                  "no recovery flush within %0d cycles of the detection at cycle %0d",
                  FLUSH_DELAY,
                  detect_cycle
                  ));
    end
    if (rebuild_start_i === 1'b1 && flushed && !access_done) begin
      rule_failed($sformatf("rebuild started while the access at %h waits at the head", access_pc));
    end
    if (rebuild_start_i === 1'b1 && access_done) rebuild_seen = 1'b1;

    // First retirement or trap of the access's thread
    if (!access_done) begin
      if (trap_trace_i[access_thread].valid === 1'b1) begin
        access_done = 1'b1;
        access_trapped = 1'b1;
        left_after_flush = flushed;
        done_cycle = cycle;
        if (flushed) kept_trapped++;
        if (trap_trace_i[access_thread].epc != access_pc) begin
          rule_failed($sformatf(
                      "thread %0d trapped at %h before the kept access at %h",
                      access_thread,
                      trap_trace_i[access_thread].epc,
                      access_pc
                      ));
        end else begin
          $display("recover %0d: access trapped at %h%s", cycle, access_pc,
                   flushed ? "" : " before the recovery flush");
        end
      end else if (commit_trace_i[access_thread][0].valid === 1'b1) begin
        access_done = 1'b1;
        left_after_flush = flushed;
        done_cycle = cycle;
        if (flushed) kept_retired++;
        if (commit_trace_i[access_thread][0].pc != access_pc) begin
          rule_failed($sformatf(
                      "thread %0d retired %h before the kept access at %h",
                      access_thread,
                      commit_trace_i[access_thread][0].pc,
                      access_pc
                      ));
        end else if (!response_seen) begin
          rule_failed($sformatf("kept access at %h retired before its response", access_pc));
        end else begin
          $display("recover %0d: access retired at %h%s", cycle, access_pc,
                   flushed ? "" : " before the recovery flush");
        end
      end
    end

    // A kept access retires without the refetch of its next pc
    if (access_done && left_after_flush && !access_trapped && cycle > done_cycle &&
        cycle <= done_cycle + REFETCH_WINDOW) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((t == int'(access_thread) || mode_redundant_i === 1'b1) &&
            flush_i[t].valid === 1'b1 && flush_i[t].kind == FLUSH_THREAD) begin
          rule_failed($sformatf(
                      "thread flush of thread %0d to %h %0d cycles after the kept access retired",
                      t,
                      flush_i[t].target,
                      cycle - done_cycle
                      ));
        end
      end
    end
    if (access_done && !rebuild_seen && cycle == done_cycle + REBUILD_WAIT) begin
      rule_failed($sformatf(
                  "no rebuild within %0d cycles of the kept access leaving the head", REBUILD_WAIT
                  ));
    end
  endfunction

  // Measure from the detection, or from the response with
  // +RECOVER_BOUND_FROM_RESPONSE, to the restart request of every running
  // thread
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      cycle++;
      if (active) begin
        if (!response_seen && kept && dmem_rsp_valid_i === 1'b1 && dmem_rsp_id_i == access_id) begin
          response_seen  = 1'b1;
          response_error = dmem_rsp_error_i;
          response_cycle = cycle;
          $display("recover %0d: response%s", cycle, dmem_rsp_error_i ? " with an error" : "");
        end
        if (from_response && !flushed && performed_pending_i != '0) bound_start = cycle + 1;
        if (!flushed && (flush_i[0].valid === 1'b1 && flush_i[0].kind == FLUSH_RECOVERY ||
                         flush_i[1].valid === 1'b1 && flush_i[1].kind == FLUSH_RECOVERY)) begin
          flushed = 1'b1;
          flush_cycle = cycle;
          for (int t = 0; t < NUM_THREADS; t++) flush_block[t] = restart_block(t);
          $display("recover %0d: recovery flush", cycle);
        end

        // Note the restart requests on the port from the recovery flush on,
        // and count a trap flush of the kept access that meets one still
        // waiting. The request and the flush may share a cycle.
        if (flushed && ifetch_req_valid_i === 1'b1) begin
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (ifetch_req_id_i[IFETCH_ID_W-1] == t[0] && ifetch_req_addr_i == flush_block[t]) begin
              request_seen[t] = 1'b1;
            end
          end
        end
        if (flushed && check_kept && kept && access_trapped && left_after_flush &&
            !trap_flush_seen && cycle > done_cycle &&
            flush_i[access_thread].valid === 1'b1 && flush_i[access_thread].kind == FLUSH_THREAD) begin
          trap_flush_seen = 1'b1;
          if ((running & ~request_seen) != '0) begin
            trap_waiting++;
            $display("recover %0d: trap flush of thread %0d, restart still waiting in threads %b",
                     cycle, access_thread, running & ~request_seen);
          end
        end
        if (check_kept && kept) check_kept_access();

        // A trap of the kept access replaces its thread's restart
        if (flushed && check_kept && kept && access_trapped && left_after_flush) begin
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (!restarted[t] && (t == int'(access_thread) || mode_redundant_i === 1'b1) &&
                cycle - bound_start <= 64'(REPLAY_BOUND)) begin
              restarted[t] = 1'b1;
              replaced[t]  = 1'b1;
              $display("recover %0d: trap of the kept access replaces the restart of thread %0d",
                       cycle, t);
            end
          end
        end
        if (flushed && ifetch_req_valid_i === 1'b1) begin
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (running[t] && !restarted[t] && ifetch_req_id_i[IFETCH_ID_W-1] == t[0] &&
                ifetch_req_addr_i == restart_block(
                    t
                )) begin
              longint unsigned latency;
              restarted[t] = 1'b1;
              // A restart ahead of the response meets a bound counted from it
              latency = cycle > bound_start ? cycle - bound_start : 0;
              if (latency > worst) worst = latency;
              if (latency > 64'(REPLAY_BOUND)) begin
                over_bound++;
                $display(
                    "CHECK FAILED: recover %0d: restart fetch of thread %0d at %h %0d cycles after the %s at cycle %0d, bound %0d",
                    cycle, t, ifetch_req_addr_i, latency, from_response ? "response" : "detection",
                    bound_start, REPLAY_BOUND);
              end else begin
                $display("recover %0d: restart fetch of thread %0d at %h after %0d cycles", cycle,
                         t, ifetch_req_addr_i, latency);
              end
            end
          end
        end

        // The measurement ends when every thread has restarted and a kept
        // access has left the head
        if ((restarted & running) == running && (!check_kept || !kept || access_done &&
            cycle >= done_cycle + REFETCH_WINDOW &&
            (rebuild_seen || cycle >= done_cycle + REBUILD_WAIT))) begin
          active = 1'b0;
          measured++;
          if (chain_armed) begin
            $display("recover %0d: next recovery at thread 0's next retirement", cycle);
          end
        end
        if (active && cycle - detect_cycle > RESTART_WAIT) begin
          active = 1'b0;
          missing++;
          $display(
              "CHECK FAILED: recover: no restart of every running thread within %0d cycles of the detection at cycle %0d (flush %0d, restarted %b, access done %0d)",
              RESTART_WAIT, detect_cycle, flushed, restarted, access_done);
        end
      end
    end
  end

  // Print the figures and return the number of failed checks
  function automatic int unsigned report();
    int unsigned failed;
    longint unsigned amo_left;
    if (!enabled()) return 0;
    failed = over_bound + missing + rule_failures;
    amo_left = 0;
    $display("recover: %0d injected, %0d measured, worst restart %0d cycles, bound %0d, %0d over",
             injected, measured, worst, REPLAY_BOUND, over_bound);
    $display("recover: %0d AMO requests, %0d with an error, %0d AMOs retired, %0d store faults",
             amo_requests, amo_errors, amo_retired, store_faults);
    $display("recover: %0d error loads sent, %0d trapped", error_requests, error_traps);
    if (check_kept) begin
      $display("recover: %0d kept accesses retired, %0d trapped, %0d rule failures", kept_retired,
               kept_trapped, rule_failures);
      $display("recover: %0d trap flushes met a waiting restart", trap_waiting);
    end
    if (injected == 0) begin
      $display("CHECK FAILED: recover: no access met a recovery");
      failed++;
    end
    if (chain != 0 && injected < chain) begin
      $display("CHECK FAILED: recover: %0d of %0d recoveries in a row raised", injected, chain);
      failed++;
    end
    if (need_trap_waiting && trap_waiting == 0) begin
      $display("CHECK FAILED: recover: no trap flush of a kept access met a waiting restart");
      failed++;
    end
    if (check_kept && kept_retired + kept_trapped == 0) begin
      $display("CHECK FAILED: recover: no kept access left the head");
      failed++;
    end
    // An AMO still kept at a fatal stop was performed and never retires
    if (bsm_mode_model_pkg::model.stopped && active && kept && !access_done &&
        waiting_op == DOP_AMO) begin
      amo_left = 1;
      $display("recover: the kept AMO at %h was left at the fatal stop", access_pc);
    end
    if (amo_requests != amo_retired + amo_errors + amo_left) begin
      $display("CHECK FAILED: recover: %0d AMO requests for %0d AMOs, %0d error responses %s",
               amo_requests, amo_retired, amo_errors, $sformatf(
               "and %0d left at a fatal stop", amo_left));
      failed++;
    end
    if (amo_errors != 0 && amo_errors != store_faults) begin
      $display("CHECK FAILED: recover: %0d AMO error responses for %0d store faults", amo_errors,
               store_faults);
      failed++;
    end
    if (error_requests != error_traps) begin
      $display("CHECK FAILED: recover: %0d error loads sent for %0d traps", error_requests,
               error_traps);
      failed++;
    end
    return failed;
  endfunction

endmodule
