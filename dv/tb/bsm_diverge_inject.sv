// Divergence injector

module bsm_diverge_inject
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               mode_redundant_i,
    input logic                               fault_fatal_i,
    input logic                               fault_event_valid_i,
    input event_class_e                       fault_event_class_i,
    input exec_t        [NUM_ISSUE_PORTS-1:0] exec_i,
    input complete_t    [   NUM_COMPLETE-1:0] complete_i,
    input wb_t          [   NUM_WB_PORTS-1:0] wb_i,
    input sq_entry_t    [     SQ_ENTRIES-1:0] sq_entry_i,
    input br_resolve_t  [                1:0] resolve_i,
    input err_t                               rob_err_i,
    input err_t                               lsu_err_i,
    input err_t                               csr_err_i,
    input flush_t       [    NUM_THREADS-1:0] flush_i
);

  typedef enum int {
    UNIT_NONE,
    UNIT_ALU,
    UNIT_ALU0,
    UNIT_ALU1,
    UNIT_MUL,
    UNIT_DIV,
    UNIT_LSU,
    UNIT_BRANCH,
    UNIT_STORE,
    UNIT_STORE_DATA,
    UNIT_ADDRESS,
    UNIT_MISPREDICT
  } unit_e;

  unit_e unit;
  logic target_thread;
  logic persistent;
  logic pc_given;
  logic [XLEN-1:0] target_pc;
  logic range_given;
  logic [XLEN-1:0] range_low;
  logic [XLEN-1:0] range_high;
  logic [XLEN-1:0] flip_mask;
  longint unsigned after_cycle;
  longint unsigned cycle;
  int unsigned hits;
  logic confirmed;

  // PC and unit of every micro-op in execute, by thread and entry
  logic [XLEN-1:0] exec_pc[NUM_THREADS][ROB_ENTRIES];
  fu_e exec_fu[NUM_THREADS][ROB_ENTRIES];

  // Mispredicts resolved in the cycle in which a divergence is reported, so
  // that the branch kill and the recovery flush meet in one broadcast
  int unsigned mispredict_meets;
  int unsigned thread_meets[NUM_THREADS];
  longint unsigned last_divergence;
  longint unsigned last_mispredict[NUM_THREADS];
  localparam int NEAR_CYCLES = 8;

  // Divergences reported after a MODE write and before its drain flush
  int unsigned switch_meets;
  logic drain_seen;
  logic switching_last;

  // Store-data faults and the divergence reports they gave
  localparam int STORE_PORT = 3;
  int unsigned store_divergences;
  int unsigned other_divergences;

  // Address faults, the divergence reports they gave and the longest wait
  // from a hit to its replay or to the fatal stop
  localparam int unsigned ADDRESS_WAIT_BOUND = 300;
  int unsigned wait_divergences;
  int unsigned field_divergences;
  logic address_waiting;
  longint unsigned address_cycle;
  longint unsigned longest_wait;

  // Store under corruption
  logic store_active;
  int unsigned store_index;
  logic [XLEN-1:0] store_addr;

  // Read the request
  initial begin
    string text;
    string fields[$];
    int position;
    unit = UNIT_NONE;
    target_thread = 1'b1;
    persistent = 1'b0;
    pc_given = 1'b0;
    target_pc = '0;
    range_given = 1'b0;
    range_low = '0;
    range_high = '0;
    flip_mask = 64'h1;
    after_cycle = 0;
    hits = 0;
    confirmed = 1'b0;
    mispredict_meets = 0;
    last_divergence = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_meets[t] = 0;
      last_mispredict[t] = 0;
    end
    switch_meets = 0;
    drain_seen = 1'b0;
    switching_last = 1'b0;
    cycle = 0;
    store_active = 1'b0;
    store_divergences = 0;
    other_divergences = 0;
    wait_divergences = 0;
    field_divergences = 0;
    address_waiting = 1'b0;
    address_cycle = 0;
    longest_wait = 0;
    if ($value$plusargs("DIVERGE=%s", text)) begin
      position = 0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text.getc(i) == ":") begin
          fields.push_back(text.substr(position, i - 1));
          position = i + 1;
        end
      end
      case (fields[0])
        "alu": unit = UNIT_ALU;
        "alu0": unit = UNIT_ALU0;
        "alu1": unit = UNIT_ALU1;
        "mul": unit = UNIT_MUL;
        "div": unit = UNIT_DIV;
        "lsu": unit = UNIT_LSU;
        "branch": unit = UNIT_BRANCH;
        "store": unit = UNIT_STORE;
        "storedata": unit = UNIT_STORE_DATA;
        "address": unit = UNIT_ADDRESS;
        "mispredict": unit = UNIT_MISPREDICT;
        default: $fatal(1, "+DIVERGE unit %s is not known", fields[0]);
      endcase
      if (fields.size() > 1) target_thread = fields[1].atoi() != 0;
      if (fields.size() > 2) persistent = fields[2] == "persistent";
      if ($value$plusargs("DIVERGE_PC=%h", target_pc)) pc_given = 1'b1;
      // Take the first target inside a range of code that retires, so that
      // a wrong-path instruction past the range never becomes the target
      if ($value$plusargs("DIVERGE_FROM=%h", range_low) &&
          $value$plusargs("DIVERGE_TO=%h", range_high)) begin
        range_given = 1'b1;
      end
      void'($value$plusargs("DIVERGE_AFTER=%d", after_cycle));
      void'($value$plusargs("DIVERGE_MASK=%h", flip_mask));
      if (unit == UNIT_STORE) target_thread = 1'b0;
      $display("diverge: %s of thread %0d%s from cycle %0d%s", fields[0], target_thread,
               persistent ? ", persistent" : "", after_cycle, pc_given ? $sformatf
               (" at pc %h", target_pc) : "");
    end
  end

  // A transient fault stays armed at its PC until a replay confirms it,
  // because the first copy that it hit may have been on a wrong path
  function automatic logic armed();
    return unit != UNIT_NONE && rst_ni && mode_redundant_i === 1'b1 && fault_fatal_i !== 1'b1 &&
        cycle >= after_cycle && (hits == 0 || persistent || !confirmed);
  endfunction

  // Record the micro-ops in execute
  always @(posedge clk_i) begin
    if (rst_ni) cycle++;
    if (rst_ni && hits > 0 && !confirmed && fault_event_valid_i === 1'b1 &&
        fault_event_class_i == EVENT_REPLAY) begin
      confirmed = 1'b1;
      $display("diverge %0d: replay after %0d hits", cycle, hits);
    end
    for (int k = 0; k < NUM_ISSUE_PORTS; k++) begin
      if (exec_i[k].valid === 1'b1) begin
        exec_pc[exec_i[k].payload.thread][exec_i[k].payload.rob_idx] = exec_i[k].payload.pc;
        exec_fu[exec_i[k].payload.thread][exec_i[k].payload.rob_idx] = exec_i[k].payload.fu;
      end
    end
  end

  // Count mispredicts that meet a divergence report, by thread
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      logic divergence;
      logic [NUM_THREADS-1:0] mispredict;
      divergence = (rob_err_i.valid === 1'b1 && rob_err_i.kind == ERR_DIVERGENCE) ||
          (lsu_err_i.valid === 1'b1 && lsu_err_i.kind == ERR_DIVERGENCE) ||
          (csr_err_i.valid === 1'b1 && csr_err_i.kind == ERR_DIVERGENCE);
      mispredict = '0;
      for (int k = 0; k < 2; k++) begin
        if (resolve_i[k].valid === 1'b1 && resolve_i[k].mispredict === 1'b1) begin
          mispredict[resolve_i[k].thread] = 1'b1;
        end
      end
      if (divergence) last_divergence = cycle;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (mispredict[t]) last_mispredict[t] = cycle;
        if (divergence && mispredict[t]) begin
          mispredict_meets++;
          thread_meets[t]++;
          $display("diverge %0d: a mispredict of thread %0d resolves in the cycle of a divergence report",
                   cycle, t);
        end

        // Show near misses, to time a meeting
        if (unit != UNIT_NONE && (divergence || mispredict[t]) && !(divergence && mispredict[t]) &&
            last_divergence != 0 && last_mispredict[t] != 0) begin
          longint offset;
          offset = longint'(last_mispredict[t]) - longint'(last_divergence);
          if (offset >= -NEAR_CYCLES && offset <= NEAR_CYCLES) begin
            $display("diverge %0d: a mispredict of thread %0d resolves %0d cycles from a divergence report",
                     cycle, t, offset);
          end
        end
      end
    end
  end

  // Fail a run whose +EXPECT_MEET thread never met a divergence report, a
  // store-data run whose fault the comparator did not report as a store, or
  // an address run whose fault was not reported as a waiting pair operation
  // in time
  function automatic int unsigned report();
    int thread;
    if (unit == UNIT_STORE_DATA) begin
      if (hits == 0 || store_divergences == 0 || other_divergences != 0) begin
        $display("CHECK FAILED: %0d store-data hits gave %0d store and %0d other divergence reports",
                 hits, store_divergences, other_divergences);
        return 1;
      end
      $display("diverge: %0d store-data hits gave %0d store divergence reports", hits,
               store_divergences);
    end
    if (unit == UNIT_ADDRESS) begin
      if (hits == 0 || wait_divergences == 0 || field_divergences != 0) begin
        $display("CHECK FAILED: %0d address hits gave %0d pair-wait and %0d other divergence reports",
                 hits, wait_divergences, field_divergences);
        return 1;
      end
      if (address_waiting || longest_wait > ADDRESS_WAIT_BOUND) begin
        $display("CHECK FAILED: an address fault waited %0d cycles for its replay, bound %0d%s",
                 address_waiting ? cycle - address_cycle : longest_wait, ADDRESS_WAIT_BOUND,
                 address_waiting ? ", and never ended" : "");
        return 1;
      end
      $display("diverge: %0d address hits gave %0d pair-wait divergence reports, longest wait %0d cycles",
               hits, wait_divergences, longest_wait);
    end
    if (!$value$plusargs("EXPECT_MEET=%d", thread)) return 0;
    if (thread < 0 || thread >= NUM_THREADS || thread_meets[thread] == 0) begin
      $display("CHECK FAILED: no mispredict of thread %0d resolved in the cycle of a divergence report",
               thread);
      return 1;
    end
    $display("diverge: %0d mispredicts of thread %0d met a divergence report", thread_meets[thread],
             thread);
    return 0;
  endfunction

  // Count divergences reported while a switch waits for its drain flush. The
  // drain flush is a thread flush of both threads without a redirect.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && bsm_mode_model_pkg::model != null) begin
      logic switching;
      logic divergence;
      switching = bsm_mode_model_pkg::model.switching;
      if (switching && !switching_last) drain_seen = 1'b0;
      switching_last = switching;
      divergence = (rob_err_i.valid === 1'b1 && rob_err_i.kind == ERR_DIVERGENCE) ||
          (lsu_err_i.valid === 1'b1 && lsu_err_i.kind == ERR_DIVERGENCE) ||
          (csr_err_i.valid === 1'b1 && csr_err_i.kind == ERR_DIVERGENCE);
      if (switching && !drain_seen && divergence) begin
        switch_meets++;
        $display("diverge %0d: a divergence is reported while a switch waits for its drain",
                 cycle);
      end
      if (flush_i[0].valid === 1'b1 && flush_i[0].kind == FLUSH_THREAD && !flush_i[0].redirect &&
          flush_i[1].valid === 1'b1 && flush_i[1].kind == FLUSH_THREAD && !flush_i[1].redirect) begin
        if (switching && !drain_seen) $display("diverge %0d: drain flush", cycle);
        drain_seen = 1'b1;
      end
    end
  end

  final begin
    if (unit != UNIT_NONE) begin
      $display("diverge: %0d hits, %0d mispredicts met a divergence report", hits,
               mispredict_meets);
      $display("diverge: %0d divergences reported during a switch", switch_meets);
    end
  end

  // Forced values. The decisions below fill these and raise the events, and
  // only processes that wake on the events force the design, each from a copy
  // that it alone writes. Verilator evaluates the fan-out of a forced net at
  // every trigger of the process that forces it and of the one that writes
  // its value, so a force behind a clock edge or a delay would slow down
  // every run, including one that injects nothing.
  complete_t [NUM_COMPLETE-1:0] complete_value;
  wb_t [NUM_WB_PORTS-1:0] wb_value;
  err_t report_value;
  exec_t [NUM_ISSUE_PORTS-1:0] exec_value;
  sq_entry_t [SQ_ENTRIES-1:0] sq_value;
  event result_force;
  event result_release;
  event report_force;
  event report_release;
  event exec_force;
  event exec_release;
  event sq_force;
  event sq_release;

  // Force the completion and write-back ports
  always @(result_force) begin
    complete_t [NUM_COMPLETE-1:0] done;
    wb_t [NUM_WB_PORTS-1:0] written;
    done = complete_value;
    written = wb_value;
    force bsm_core.complete = done;
    force bsm_core.wb = written;
  end

  always @(result_release) begin
    release bsm_core.complete;
    release bsm_core.wb;
  end

  // Force the reorder buffer's error report
  always @(report_force) begin
    err_t report;
    report = report_value;
    force bsm_core.rob_err = report;
  end

  always @(report_release) release bsm_core.rob_err;

  // Force the issue ports
  always @(exec_force) begin
    exec_t [NUM_ISSUE_PORTS-1:0] issued;
    issued = exec_value;
    force bsm_core.exec = issued;
  end

  always @(exec_release) release bsm_core.exec;

  // Force the store queue
  always @(sq_force) begin
    sq_entry_t [SQ_ENTRIES-1:0] entries;
    entries = sq_value;
    force bsm_core.u_lsu.sq_entry = entries;
  end

  always @(sq_release) release bsm_core.u_lsu.sq_entry;

  // Completion port of a unit, and whether a completion belongs to it
  function automatic logic selects(int port, complete_t done);
    fu_e fu;
    logic [XLEN-1:0] pc;
    if (done.valid !== 1'b1 || done.thread !== target_thread) return 1'b0;
    fu = exec_fu[done.thread][done.rob_idx];
    pc = exec_pc[done.thread][done.rob_idx];
    if (pc_given && pc != target_pc) return 1'b0;
    if (range_given && (pc < range_low || pc >= range_high)) return 1'b0;
    if (hits > 0 && pc != target_pc) return 1'b0;
    case (unit)
      UNIT_ALU: return port <= 1 && fu != FU_BRANCH && fu != FU_CSR;
      UNIT_ALU0: return port == 0 && fu != FU_BRANCH;
      UNIT_ALU1: return port == 1 && fu != FU_BRANCH && fu != FU_CSR;
      UNIT_MUL: return port == 2 && fu == FU_MUL;
      UNIT_DIV: return port == 2 && fu == FU_DIV;
      UNIT_LSU: return (port == 3 || port == 4) && fu == FU_LOAD;
      UNIT_BRANCH: return (port == 0 || port == 1) && fu == FU_BRANCH && done.next_pc_valid;
      default: return 1'b0;
    endcase
  endfunction

  // Wrong result or branch outcome of one copy for one cycle. The forced
  // value is set after the falling edge and released after the next rising
  // edge, so that every unit samples it exactly once.
  always @(negedge clk_i) begin
    if (armed() && !(unit inside {UNIT_STORE, UNIT_STORE_DATA, UNIT_MISPREDICT})) begin
      complete_t [NUM_COMPLETE-1:0] done;
      wb_t [NUM_WB_PORTS-1:0] written;
      int port;
      done = complete_i;
      written = wb_i;
      port = -1;
      for (int k = 0; k < NUM_COMPLETE; k++) if (port < 0 && selects(k, done[k])) port = k;
      if (port >= 0) begin
        logic [XLEN-1:0] pc;
        pc = exec_pc[done[port].thread][done[port].rob_idx];
        if (unit == UNIT_BRANCH) begin
          done[port].next_pc = done[port].next_pc ^ 64'h10;
        end else begin
          done[port].value = done[port].value ^ flip_mask;
          if (port < NUM_WB_PORTS && written[port].valid) written[port].value ^= flip_mask;
        end
        if (hits == 0) begin
          target_pc = pc;
          bsm_mode_model_pkg::model.fault(
              persistent ? bsm_mode_model_pkg::FAULT_PERSISTENT :
                                          bsm_mode_model_pkg::FAULT_TRANSIENT,
              pc);
        end
        hits++;
        bsm_mode_model_pkg::model.injections++;
        $display("diverge %0d: thread %0d pc %h port %0d entry %0d, hit %0d", cycle,
                 done[port].thread, pc, port, done[port].rob_idx, hits);
        complete_value = done;
        wb_value = written;
        ->result_force;
        @(posedge clk_i);
        #1;
        ->result_release;
      end
    end
  end

  // Report a divergence in the cycle in which a mispredict of the chosen
  // copy resolves, so that the recovery flush and the branch kill meet
  // whatever the pipeline timing. The report is forced on the reorder
  // buffer's error output as the comparator raises it, and the replay then
  // finds both copies agreeing.
  always @(negedge clk_i) begin
    if (armed() && unit == UNIT_MISPREDICT && hits == 0) begin
      logic resolves;
      resolves = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (resolve_i[k].valid === 1'b1 && resolve_i[k].mispredict === 1'b1 &&
            resolve_i[k].thread === target_thread) begin
          resolves = 1'b1;
        end
      end
      if (resolves) begin
        report_value = '0;
        report_value.valid = 1'b1;
        report_value.kind = ERR_DIVERGENCE;
        bsm_mode_model_pkg::model.injections++;
        hits++;
        $display("diverge %0d: divergence reported with a mispredict of thread %0d", cycle + 1,
                 target_thread);
        ->report_force;
        @(posedge clk_i);
        #1;
        ->report_release;

        // Name the replayed pair once the retirements of the report's own
        // cycle are in the model, ahead of the replay event
        @(negedge clk_i);
        target_pc = bsm_ref_pkg::sb.model.pc[0];
        bsm_mode_model_pkg::model.fault(bsm_mode_model_pkg::FAULT_TRANSIENT, target_pc);
      end
    end
  end

  // Wrong store data of one copy, flipped on the load/store port's operand as
  // the store enters address generation. Only the store queue keeps the data,
  // so the comparator can see the fault on the store views alone.
  always @(negedge clk_i) begin
    if (armed() && unit == UNIT_STORE_DATA) begin
      exec_t [NUM_ISSUE_PORTS-1:0] issued;
      logic [XLEN-1:0] pc;
      issued = exec_i;
      pc = issued[STORE_PORT].payload.pc;
      if (issued[STORE_PORT].valid === 1'b1 && issued[STORE_PORT].payload.thread === target_thread &&
          issued[STORE_PORT].payload.fu == FU_STORE && (!pc_given || pc == target_pc) &&
          (!range_given || (pc >= range_low && pc < range_high)) &&
          (hits == 0 || pc == target_pc)) begin
        issued[STORE_PORT].src2 = issued[STORE_PORT].src2 ^ flip_mask;
        if (hits == 0) begin
          target_pc = pc;
          bsm_mode_model_pkg::model.fault(
              persistent ? bsm_mode_model_pkg::FAULT_PERSISTENT :
                                          bsm_mode_model_pkg::FAULT_TRANSIENT,
              pc);
        end
        hits++;
        bsm_mode_model_pkg::model.injections++;
        $display("diverge %0d: thread %0d store pc %h entry %0d data %h flipped, hit %0d", cycle,
                 target_thread, pc, issued[STORE_PORT].payload.rob_idx,
                 issued[STORE_PORT].src2, hits);
        exec_value = issued;
        ->exec_force;
        @(posedge clk_i);
        #1;
        ->exec_release;
      end
    end
  end

  // Wrong base address of one copy's load or store, flipped on the load/store
  // port's operand as the access enters address generation
  always @(negedge clk_i) begin
    if (armed() && unit == UNIT_ADDRESS) begin
      exec_t [NUM_ISSUE_PORTS-1:0] issued;
      logic [XLEN-1:0] pc;
      issued = exec_i;
      pc = issued[STORE_PORT].payload.pc;
      if (issued[STORE_PORT].valid === 1'b1 && issued[STORE_PORT].payload.thread === target_thread &&
          issued[STORE_PORT].payload.fu inside {FU_LOAD, FU_STORE} && (!pc_given || pc == target_pc) &&
          (!range_given || (pc >= range_low && pc < range_high)) &&
          (hits == 0 || pc == target_pc)) begin
        issued[STORE_PORT].src1 = issued[STORE_PORT].src1 ^ flip_mask;
        if (hits == 0) begin
          target_pc = pc;
          bsm_mode_model_pkg::model.fault(
              persistent ? bsm_mode_model_pkg::FAULT_PERSISTENT :
                                          bsm_mode_model_pkg::FAULT_TRANSIENT,
              pc);
        end
        hits++;
        bsm_mode_model_pkg::model.injections++;
        address_waiting = 1'b1;
        address_cycle = cycle;
        $display("diverge %0d: thread %0d %s pc %h entry %0d base %h flipped, hit %0d", cycle,
                 target_thread, issued[STORE_PORT].payload.fu == FU_STORE ? "store" : "load", pc,
                 issued[STORE_PORT].payload.rob_idx, issued[STORE_PORT].src1, hits);
        exec_value = issued;
        ->exec_force;
        @(posedge clk_i);
        #1;
        ->exec_release;
      end
    end
  end

  // Time each address fault to its replay or to the fatal stop
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && unit == UNIT_ADDRESS && address_waiting &&
        ((fault_event_valid_i === 1'b1 && fault_event_class_i == EVENT_REPLAY) ||
         fault_fatal_i === 1'b1)) begin
      address_waiting = 1'b0;
      if (cycle - address_cycle > longest_wait) longest_wait = cycle - address_cycle;
      $display("diverge %0d: %s %0d cycles after the address fault", cycle,
               fault_fatal_i === 1'b1 ? "fatal stop" : "replay", cycle - address_cycle);
    end
  end

  // Sort the divergence reports of an address fault. A copy that waits as a
  // pair operation against a complete copy is reported by the reorder buffer
  // with syndrome bits 15:12 and 9 clear. Any other report counts against it.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && unit == UNIT_ADDRESS) begin
      if (rob_err_i.valid === 1'b1 && rob_err_i.kind == ERR_DIVERGENCE) begin
        if (rob_err_i.syndrome[15:12] == '0 && !rob_err_i.syndrome[9]) begin
          wait_divergences++;
          $display("diverge %0d: pair-wait divergence reported, syndrome %h", cycle,
                   rob_err_i.syndrome);
        end else begin
          field_divergences++;
          $display("diverge %0d: divergence reported with a field group, syndrome %h", cycle,
                   rob_err_i.syndrome);
        end
      end
      if ((lsu_err_i.valid === 1'b1 && lsu_err_i.kind == ERR_DIVERGENCE) ||
          (csr_err_i.valid === 1'b1 && csr_err_i.kind == ERR_DIVERGENCE)) begin
        field_divergences++;
        $display("diverge %0d: divergence reported outside the reorder buffer", cycle);
      end
    end
  end

  // Count the reorder buffer's divergence reports by the store bit of their syndrome
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && unit == UNIT_STORE_DATA && rob_err_i.valid === 1'b1 &&
        rob_err_i.kind == ERR_DIVERGENCE) begin
      if (rob_err_i.syndrome[bsm_rob_pkg::SYND_DIV_STORE_BIT]) begin
        store_divergences++;
        $display("diverge %0d: store divergence reported, syndrome %h", cycle, rob_err_i.syndrome);
      end else begin
        other_divergences++;
        $display("diverge %0d: divergence reported without the store bit, syndrome %h", cycle,
                 rob_err_i.syndrome);
      end
    end
  end

  // A committed store of thread 0 changed in its store-queue entry after the
  // pair agreed on it. The entry is forced again every cycle, because the
  // forced copy of the array would otherwise hold the other entries still.
  always @(negedge clk_i) begin
    if (store_active) begin
      sq_entry_t [SQ_ENTRIES-1:0] entries;
      ->sq_release;
      #1;
      entries = sq_entry_i;
      if (!entries[store_index].valid || entries[store_index].addr != store_addr ||
          fault_fatal_i === 1'b1 || !rst_ni) begin
        store_active = 1'b0;
        $display("diverge %0d: store entry %0d left the queue", cycle, store_index);
      end else begin
        entries[store_index].data = ~entries[store_index].data;
        sq_value = entries;
        ->sq_force;
      end
    end else if (armed() && unit == UNIT_STORE) begin
      for (int s = 0; s < SQ_ENTRIES; s++) begin
        if (!store_active && sq_entry_i[s].valid && sq_entry_i[s].thread == 1'b0 &&
            sq_entry_i[s].committed && !sq_entry_i[s].performed && !sq_entry_i[s].dev_wait) begin
          sq_entry_t [SQ_ENTRIES-1:0] entries;
          store_active = 1'b1;
          store_index  = s;
          store_addr   = sq_entry_i[s].addr;
          hits++;
          bsm_mode_model_pkg::model.injections++;
          bsm_mode_model_pkg::model.fault(bsm_mode_model_pkg::FAULT_STORE_RELEASE, '0);
          $display("diverge %0d: thread 0 store entry %0d address %h data %h inverted", cycle, s,
                   sq_entry_i[s].addr, sq_entry_i[s].data);
          entries = sq_entry_i;
          entries[s].data = ~entries[s].data;
          sq_value = entries;
          ->sq_force;
        end
      end
    end
  end

endmodule
