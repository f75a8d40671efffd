// Reorder buffer unit testbench

module tb_rob;
  import bsm_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam logic [XLEN-1:0] VECTOR = 64'h0000_0000_0000_4000;
  localparam logic [XLEN-1:0] MEPC = 64'h0000_0000_0000_9000;
  localparam int unsigned TIMEOUT_CYCLES = 4000;
  // Cycles from a completion to its entry's retire stage: write, compare read, retire
  localparam int unsigned COMPLETE_TO_RETIRE = 3;

  // Held bursts that fit the partitions of either build
  localparam int BURST = ((ROB_ENTRIES < 36 ? ROB_ENTRIES : 36) / GROUP_WIDTH) * GROUP_WIDTH;
  localparam int HELD = ((ROB_ENTRIES / 2 < 24 ? ROB_ENTRIES / 2 : 24) / GROUP_WIDTH) * GROUP_WIDTH;
  localparam int PARTIAL = ROB_ENTRIES / 2 < 10 ? ROB_ENTRIES / 2 : 10;
  localparam int OLDER = ROB_ENTRIES / 2 < 12 ? 2 : 4;
  localparam int KILLED = ROB_ENTRIES / 2 - OLDER - 1 < 7 ? ROB_ENTRIES / 2 - OLDER - 1 : 7;

  // Model of one dispatched instruction
  typedef struct {
    int unsigned idx;
    logic [XLEN-1:0] pc;
    logic [XLEN-1:0] next_pc;
    logic [XLEN-1:0] value;
    fu_e fu;
    logic [OP_W-1:0] op;
    bit exc;
    bit traps;
    bit marked;
    int ckpt;
    exc_cause_e cause;
    bit is_store;
    logic [XLEN-1:0] store_addr;
    logic [XLEN-1:0] store_data;
    bit redirect;
    int unsigned born;
    int unsigned done_at;
    bit completed;
    bit auto_complete;
    br_mask_t mask;
    logic [AREG_W-1:0] rd;
  } model_instr_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  config_e cfg;
  logic [NUM_THREADS-1:0][XLEN-1:0] boot_addr;
  rob_dispatch_t [GROUP_WIDTH-1:0] dispatch;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] alloc_idx;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] free_count;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] head_idx;
  complete_t [NUM_COMPLETE-1:0] complete;
  complete_t [NUM_COMPLETE-1:0] complete_auto;
  complete_t [NUM_COMPLETE-1:0] complete_manual;
  refetch_t refetch;
  store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0] store_view;
  flush_t [NUM_THREADS-1:0] flush;
  br_clear_t [1:0] br_clear;
  retire_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire;
  commit_trace_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] commit_trace;
  trap_trace_t [NUM_THREADS-1:0] trap_trace;
  trap_req_t [NUM_THREADS-1:0] trap_req;
  logic [NUM_THREADS-1:0][XLEN-1:0] trap_vector;
  logic [NUM_THREADS-1:0] mret;
  logic [NUM_THREADS-1:0][XLEN-1:0] mepc;
  priv_e [NUM_THREADS-1:0] priv;
  logic [NUM_THREADS-1:0] wfi_legal;
  logic [NUM_THREADS-1:0] irq_pending;
  logic [NUM_THREADS-1:0][CAUSE_W-1:0] irq_cause;
  logic [NUM_THREADS-1:0] wfi_wake;
  logic [NUM_THREADS-1:0] sq_drained;
  logic [NUM_THREADS-1:0] performed_pending;
  logic [NUM_THREADS-1:0] performing;
  logic [NUM_THREADS-1:0] pair_wait;
  logic [NUM_THREADS-1:0] flush_keep;
  logic [NUM_THREADS-1:0] retire_stop;
  logic [NUM_THREADS-1:0] irq_block;
  tflush_req_t [NUM_THREADS-1:0] tflush_req;
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_pc;
  logic [NUM_THREADS-1:0] wfi_wait;
  logic [NUM_THREADS-1:0] has_work;
  logic [NUM_THREADS-1:0] mark_pending;
  logic head_words_agree;
  err_t err;

  bsm_rob dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .boot_addr_i        (boot_addr),
      .dispatch_i         (dispatch),
      .alloc_idx_o        (alloc_idx),
      .free_count_o       (free_count),
      .head_idx_o         (head_idx),
      .complete_i         (complete),
      .refetch_i          (refetch),
      .mark_pending_i     (mark_pending),
      .store_view_i       (store_view),
      .flush_i            ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .flush_keep_i       (flush_keep),
      .br_clear_i         ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .retire_o           (retire),
      .commit_trace_o     (commit_trace),
      .trap_trace_o       (trap_trace),
      .trap_req_o         (trap_req),
      .trap_vector_i      (trap_vector),
      .mret_o             (mret),
      .mepc_i             (mepc),
      .priv_i             (priv),
      .wfi_legal_i        (wfi_legal),
      .irq_pending_i      (irq_pending),
      .irq_cause_i        (irq_cause),
      .wfi_wake_i         (wfi_wake),
      .sq_drained_i       (sq_drained),
      .performed_pending_i(performed_pending),
      .performing_i       (performing),
      .pair_wait_i        (pair_wait),
      .retire_stop_i      (retire_stop),
      .irq_block_i        (irq_block),
      .tflush_req_o       (tflush_req),
      .arch_pc_o          (arch_pc),
      .wfi_wait_o         (wfi_wait),
      .has_work_o         (has_work),
      .kept_o             (),
      .head_words_agree_o (head_words_agree),
      .err_o              (err)
  );

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Model state
  model_instr_t model_q[NUM_THREADS][$];
  int unsigned model_tail[NUM_THREADS];
  int unsigned model_count[NUM_THREADS];
  logic [XLEN-1:0] next_pc_model[NUM_THREADS];
  int unsigned seed;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  bit auto_on = 1'b1;
  bsm_rob_pkg::rob_entry_t upset_entry;

  // Events seen by the monitor
  int unsigned retired_total[NUM_THREADS];
  int unsigned retire_cycles_full[NUM_THREADS];
  int unsigned first_retire_cycle;
  int unsigned last_retire_cycle;
  int unsigned thread_last_retire[NUM_THREADS];
  int unsigned trap_count[NUM_THREADS];
  trap_req_t last_trap[NUM_THREADS];
  tflush_req_t last_tflush[NUM_THREADS];
  int unsigned tflush_count[NUM_THREADS];
  int unsigned mret_count[NUM_THREADS];
  int unsigned err_count;
  err_t last_err;
  int unsigned both_retire_cycles;
  int unsigned store_pairs;
  int unsigned monitor_errors;
  bit expect_irq[NUM_THREADS];
  logic [XLEN-1:0] expect_irq_epc[NUM_THREADS];
  bit expect_divergence;
  logic [NUM_THREADS-1:0] mark_pending_q;
  int unsigned gate_violations;
  int unsigned pair_violations;

  function automatic int unsigned part_base(int t);
    return int'(rob_base(cfg, t[0]));
  endfunction

  function automatic int unsigned part_share(int t);
    return int'(rob_share(cfg, t[0]));
  endfunction

  function automatic int unsigned wrap(int t, int unsigned idx, int step);
    int offset;
    offset = int'(idx) - int'(part_base(t)) + step;
    while (offset < 0) offset += int'(part_share(t));
    while (offset >= int'(part_share(t))) offset -= int'(part_share(t));
    return part_base(t) + offset;
  endfunction

  // Record a check result
  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endtask

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Drive idle inputs
  task automatic idle_inputs();
    dispatch = '0;
    flush = '0;
    br_clear = '0;
    refetch = '0;
  endtask

  task automatic clear_model();
    for (int t = 0; t < NUM_THREADS; t++) begin
      model_q[t].delete();
      model_tail[t] = part_base(t);
      model_count[t] = 0;
      retired_total[t] = 0;
      retire_cycles_full[t] = 0;
      trap_count[t] = 0;
      tflush_count[t] = 0;
      mret_count[t] = 0;
      expect_irq[t] = 1'b0;
    end
    err_count = 0;
    both_retire_cycles = 0;
    store_pairs = 0;
    first_retire_cycle = 0;
    last_retire_cycle = 0;
  endtask

  task automatic do_reset(config_e new_cfg);
    @(negedge clk);
    boot_addr = {64'h2_1000, 64'h1000};
    rst_ni = 1'b0;
    idle_inputs();
    cfg = new_cfg;
    step(2);
    clear_model();
    rst_ni = 1'b1;
    step(2);
    next_pc_model[0] = 64'h1000;
    next_pc_model[1] = 64'h2_1000;
    check(arch_pc[0] == boot_addr[0] && arch_pc[1] == boot_addr[1],
          "architectural PC at the boot address before the first dispatch");
  endtask

  // Build one instruction for dispatch
  function automatic model_instr_t make_instr(int t, fu_e fu, logic [OP_W-1:0] op, bit auto_c);
    model_instr_t m;
    m = '{fu: FU_NONE, cause: EXC_ILLEGAL, default: '0};
    m.pc = next_pc_model[t];
    m.next_pc = m.pc + 4;
    m.value = {$urandom(), $urandom()};
    m.fu = fu;
    m.op = op;
    m.auto_complete = auto_c;
    m.rd = AREG_W'($urandom_range(1, 31));
    next_pc_model[t] = m.next_pc;
    return m;
  endfunction

  // Fill the fields that rename and dispersal form ahead of the write
  function automatic rob_dispatch_t seal(rob_dispatch_t d);
    d.next_pc = d.pc + 64'd4;
    d.next_pc_parity = ^d.next_pc;
    d.info_parity = ^{d.pc, d.instr, d.fu, d.op, d.rd_used, d.rd, d.prd, d.old_prd, d.is_load,
                      d.is_store, d.lq_idx, d.sq_idx, d.ftq_idx, d.head_only};
    d.br_mask_parity = ^d.br_mask;
    d.value = '0;
    if (d.exc_valid && d.exc_cause == EXC_ILLEGAL) d.value = XLEN'(d.instr);
    if (d.exc_valid && d.exc_cause inside {EXC_INSTR_ACCESS, EXC_INSTR_MISALIGNED, EXC_BREAKPOINT})
      d.value = d.pc;
    d.result_parity = ^{d.complete, d.exc_valid, d.exc_cause, d.value};
    return d;
  endfunction

  // Dispatch a group into one thread, checking the allocation indices
  task automatic dispatch_group(int t, ref model_instr_t group[$]);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (int'(free_count[t]) < group.size()) begin
      step();
      wait_cycles++;
      if (wait_cycles > TIMEOUT_CYCLES) begin
        check(0, "dispatch waited too long for free entries");
        return;
      end
    end
    check(int'(free_count[t]) == int'(part_share(t)) - int'(model_count[t]), $sformatf(
          "free count of thread %0d is %0d, model %0d",
          t,
          free_count[t],
          part_share(
              t
          ) - model_count[t]
          ));
    dispatch = '0;
    foreach (group[k]) begin
      group[k].idx = wrap(t, model_tail[t], k);
      check(alloc_idx[t][k] == ROB_IDX_W'(group[k].idx), $sformatf(
            "alloc index %0d of thread %0d is %0d, model %0d", k, t, alloc_idx[t][k], group[k].idx
            ));
      dispatch[k].valid = 1'b1;
      dispatch[k].thread = t[0];
      dispatch[k].rob_idx = alloc_idx[t][k];
      dispatch[k].pc = group[k].pc;
      dispatch[k].instr = 32'h0000_0013 | (32'(group[k].rd) << 7);
      dispatch[k].fu = group[k].fu;
      dispatch[k].op = group[k].op;
      dispatch[k].rd_used = 1'b1;
      dispatch[k].rd = group[k].rd;
      dispatch[k].prd = PREG_W'(k + 40);
      dispatch[k].old_prd = PREG_W'(k + 3);
      dispatch[k].is_store = group[k].is_store;
      dispatch[k].is_load = group[k].fu == FU_LOAD;
      dispatch[k].head_only = group[k].fu inside {FU_SYSTEM, FU_CSR, FU_AMO};
      dispatch[k].complete = group[k].fu == FU_SYSTEM || (group[k].exc && !group[k].auto_complete);
      dispatch[k].exc_valid = group[k].exc && !group[k].auto_complete;
      dispatch[k].exc_cause = group[k].cause;
      // Take off this cycle's releases, as dispersal does
      dispatch[k].br_mask = mask_cleared(
          {decode_clear(br_clear[1]), decode_clear(br_clear[0])}, t[0], group[k].mask
      );
      dispatch[k] = seal(dispatch[k]);
      if (dispatch[k].complete) begin
        group[k].completed = 1'b1;
        if (group[k].fu == FU_SYSTEM) group[k].value = '0;
      end
      group[k].born = cycle;
      model_q[t].push_back(group[k]);
    end
    model_tail[t] = wrap(t, model_tail[t], group.size());
    model_count[t] += group.size();
    step();
    dispatch = '0;
  endtask

  // Dispatch n plain ALU instructions in groups of three
  task automatic dispatch_plain(int t, int n, bit auto_c);
    model_instr_t group[$];
    while (n > 0) begin
      group.delete();
      for (int k = 0; k < GROUP_WIDTH && n > 0; k++) begin
        group.push_back(make_instr(t, FU_ALU, OP_W'(ALU_ADD), auto_c));
        n--;
      end
      dispatch_group(t, group);
    end
  endtask

  task automatic dispatch_one(int t, model_instr_t m);
    model_instr_t group[$];
    group.push_back(m);
    dispatch_group(t, group);
  endtask

  // Complete waiting entries at random, out of order, leaving the last port to the tests
  always @(negedge clk) begin
    if (rst_ni && auto_on) begin
      int port;
      complete_auto = '0;
      port = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int i = 0; i < model_q[t].size(); i++) begin
          // Complete no earlier than two cycles after dispatch, as execution would
          if (port < NUM_COMPLETE - 1 && !model_q[t][i].completed && model_q[t][i].auto_complete &&
              cycle > model_q[t][i].born + 1 && $urandom_range(
                  0, 2
              ) == 0) begin
            complete_auto[port].valid = 1'b1;
            complete_auto[port].thread = t[0];
            complete_auto[port].rob_idx = ROB_IDX_W'(model_q[t][i].idx);
            complete_auto[port].value = model_q[t][i].value;
            complete_auto[port].exc_valid = model_q[t][i].exc;
            complete_auto[port].exc_cause = model_q[t][i].cause;
            complete_auto[port].next_pc_valid = model_q[t][i].redirect;
            complete_auto[port].next_pc = model_q[t][i].next_pc;
            model_q[t][i].completed = 1'b1;
            model_q[t][i].done_at = cycle;
            port++;
          end
        end
      end
    end
  end

  // Merge directed completions over the random ones
  always_comb begin
    for (int p = 0; p < NUM_COMPLETE; p++) begin
      complete[p] = complete_manual[p].valid ? complete_manual[p] : complete_auto[p];
    end
  end

  // Show the oldest stores of each thread. Dispatch leaves every store queue index at zero.
  always_comb begin
    store_view = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int v;
      v = 0;
      for (int i = 0; i < model_q[t].size(); i++) begin
        if (model_q[t][i].is_store && v < STORE_VIEWS) begin
          store_view[t][v].valid = 1'b1;
          store_view[t][v].rob_idx = ROB_IDX_W'(model_q[t][i].idx);
          store_view[t][v].addr_valid = 1'b1;
          store_view[t][v].addr = model_q[t][i].store_addr;
          store_view[t][v].size = SIZE_D;
          store_view[t][v].data = model_q[t][i].store_data;
          v++;
        end
      end
    end
  end

  // Compare retirement against the model
  always @(posedge clk) begin
    if (rst_ni) begin
      int retiring_threads;
      cycle++;
      retiring_threads = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        int count;
        int stores;
        count  = 0;
        stores = 0;
        for (int j = 0; j < GROUP_WIDTH; j++) begin
          if (retire[t][j].valid) begin
            model_instr_t m;
            count++;
            if (model_q[t].size() == 0) begin
              monitor_errors++;
              $display("FAIL [cycle %0d] thread %0d retired index %0d with nothing expected",
                       cycle, t, retire[t][j].rob_idx);
              continue;
            end
            m = model_q[t].pop_front();
            model_count[t]--;
            if (retire[t][j].rob_idx != ROB_IDX_W'(m.idx) || retire[t][j].pc != m.pc ||
                retire[t][j].value != m.value || m.traps || !m.completed ||
                commit_trace[t][j].rd_value != m.value || !commit_trace[t][j].valid ||
                commit_trace[t][j].pc != m.pc) begin
              monitor_errors++;
              $display("FAIL [cycle %0d] thread %0d slot %0d retired idx %0d pc %h value %h",
                       cycle, t, j, retire[t][j].rob_idx, retire[t][j].pc, retire[t][j].value);
              $display("  model idx %0d pc %h value %h traps %0d marked %0d done %0d", m.idx, m.pc,
                       m.value, m.traps, m.marked, m.completed);
            end
            if (m.is_store) begin
              stores++;
              if (commit_trace[t][j].store_addr != m.store_addr ||
                  commit_trace[t][j].store_data != m.store_data || !commit_trace[t][j].store) begin
                monitor_errors++;
                $display("FAIL [cycle %0d] store trace of thread %0d differs", cycle, t);
              end
            end
            retired_total[t]++;
            if (first_retire_cycle == 0) first_retire_cycle = cycle;
            last_retire_cycle = cycle;
            thread_last_retire[t] = cycle;
          end else if (commit_trace[t][j].valid) begin
            monitor_errors++;
            $display("FAIL [cycle %0d] trace without retirement", cycle);
          end
        end
        if (count > 0 && retire_stop[t]) begin
          monitor_errors++;
          $display("FAIL [cycle %0d] thread %0d retired while stopped", cycle, t);
        end
        if (stores > 1) store_pairs++;
        if (count == GROUP_WIDTH) retire_cycles_full[t]++;
        if (count > 0) retiring_threads++;

        if (trap_req[t].valid) begin
          trap_count[t]++;
          last_trap[t] = trap_req[t];
          if (trap_req[t].is_interrupt) begin
            if (!expect_irq[t] || trap_req[t].epc != expect_irq_epc[t]) begin
              monitor_errors++;
              $display("FAIL [cycle %0d] unexpected interrupt on thread %0d epc %h", cycle, t,
                       trap_req[t].epc);
            end
          end else if (model_q[t].size() == 0 || !model_q[t][0].traps ||
                       model_q[t][0].pc != trap_req[t].epc) begin
            monitor_errors++;
            $display("FAIL [cycle %0d] unexpected trap on thread %0d epc %h", cycle, t,
                     trap_req[t].epc);
          end
          if (!trap_trace[t].valid || trap_trace[t].cause != trap_req[t].cause ||
              !tflush_req[t].valid || tflush_req[t].reason != TFLUSH_TRAP ||
              tflush_req[t].target != trap_vector[t]) begin
            monitor_errors++;
            $display("FAIL [cycle %0d] trap of thread %0d without its trace or flush", cycle, t);
          end
        end
        if (tflush_req[t].valid) begin
          tflush_count[t]++;
          last_tflush[t] = tflush_req[t];
        end
        if (mret[t]) mret_count[t]++;
      end
      if (retiring_threads > 1) both_retire_cycles++;
      if (err.valid) begin
        err_count++;
        last_err = err;
      end
    end
  end

  // Check the pair and ordering-mark rules
  always @(posedge clk) begin
    if (rst_ni) begin
      int count[NUM_THREADS];
      for (int t = 0; t < NUM_THREADS; t++) begin
        count[t] = 0;
        for (int j = 0; j < GROUP_WIDTH; j++) begin
          bit held;
          if (!retire[t][j].valid) continue;
          count[t]++;
          held = (cfg == CFG_REDUNDANT) ? (|mark_pending || |mark_pending_q) :
              (mark_pending[t] || mark_pending_q[t]);
          if (retire[t][j].is_load && held) begin
            gate_violations++;
            $display("FAIL [cycle %0d] thread %0d retired a load under a pending mark", cycle, t);
          end
        end
      end

      if (cfg == CFG_REDUNDANT) begin
        if (count[0] != count[1]) begin
          pair_violations++;
          $display("FAIL [cycle %0d] copies retired %0d and %0d", cycle, count[0], count[1]);
        end
        for (int j = 0; j < GROUP_WIDTH; j++) begin
          if (retire[0][j].valid && retire[1][j].valid &&
              (retire[0][j].pc != retire[1][j].pc || retire[0][j].next_pc != retire[1][j].next_pc ||
               retire[0][j].value != retire[1][j].value ||
               commit_trace[0][j].store_addr != commit_trace[1][j].store_addr ||
               commit_trace[0][j].store_data != commit_trace[1][j].store_data)) begin
            pair_violations++;
            $display("FAIL [cycle %0d] pair in slot %0d retired with differing copies", cycle, j);
          end
        end
        if (trap_req[0].valid != trap_req[1].valid || mret[0] != mret[1] ||
            (trap_req[0].valid && trap_req[0].cause != trap_req[1].cause)) begin
          pair_violations++;
          $display("FAIL [cycle %0d] pair trap or mret in one copy", cycle);
        end
        if (tflush_req[0].valid != tflush_req[1].valid &&
            !(tflush_req[0].valid && tflush_req[0].reason == TFLUSH_REFETCH) &&
            !(tflush_req[1].valid && tflush_req[1].reason == TFLUSH_REFETCH)) begin
          pair_violations++;
          $display("FAIL [cycle %0d] flush request of one copy that is not a refetch", cycle);
        end
      end

      if (err.valid && err.kind == ERR_DIVERGENCE && !expect_divergence) begin
        pair_violations++;
        $display("FAIL [cycle %0d] unexpected divergence, syndrome %h", cycle, err.syndrome);
      end
      mark_pending_q = mark_pending;
    end
  end

  // Apply a flush to the model and the unit for one cycle
  task automatic do_flush(int t, flush_kind_e kind, int ckpt, logic [XLEN-1:0] target);
    flush = '0;
    flush[t].valid = 1'b1;
    flush[t].kind = kind;
    flush[t].ckpt_id = CKPT_ID_W'(ckpt);
    flush[t].redirect = kind != FLUSH_BRANCH || target != '0;
    flush[t].target = target;
    @(posedge clk);
    #1;
    if (kind == FLUSH_BRANCH) begin
      model_instr_t kept[$];
      for (int i = 0; i < model_q[t].size(); i++) begin
        if (!model_q[t][i].mask[ckpt]) kept.push_back(model_q[t][i]);
      end
      model_tail[t] = wrap(t, model_tail[t], -(model_q[t].size() - kept.size()));
      model_count[t] = kept.size();
      model_q[t] = kept;
    end else begin
      model_tail[t] = wrap(t, model_tail[t], -model_q[t].size());
      model_q[t].delete();
      model_count[t] = 0;
    end
    if (target != '0) next_pc_model[t] = target;
    @(negedge clk);
    flush = '0;
  endtask

  // Act as the flush controller for a requested thread flush
  task automatic answer_tflush(int t);
    do_flush(t, FLUSH_THREAD, 0, last_tflush[t].target);
  endtask

  task automatic wait_drained(int t);
    int unsigned n;
    n = 0;
    while ((model_q[t].size() != 0 || has_work[t]) && n < TIMEOUT_CYCLES) begin
      step();
      n++;
    end
    check(model_q[t].size() == 0 && !has_work[t], $sformatf(
          "thread %0d drained (model %0d left)", t, model_q[t].size()));
  endtask

  task automatic wait_tflush(int t, int unsigned seen);
    int unsigned n;
    n = 0;
    while (tflush_count[t] == seen && n < 200) begin
      step();
      n++;
    end
  endtask

  // Wait until the head's random completion can be seen by the retire stage
  task automatic wait_head_done(int t);
    int unsigned n;
    n = 0;
    while ((model_q[t].size() == 0 || !model_q[t][0].completed ||
            cycle < model_q[t][0].done_at + COMPLETE_TO_RETIRE) && n < TIMEOUT_CYCLES) begin
      step();
      n++;
    end
    check(model_q[t].size() != 0 && model_q[t][0].completed, $sformatf(
          "head of thread %0d completed before its release", t));
  endtask

  // Tests
  // Complete every held entry, youngest first and both threads interleaved, five per cycle
  task automatic complete_held();
    int port;
    int depth;
    port  = 0;
    depth = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (model_q[t].size() > depth) depth = model_q[t].size();
    end
    complete_manual = '0;
    for (int i = depth - 1; i >= 0; i--) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i < model_q[t].size() && !model_q[t][i].completed) begin
          complete_manual[port].valid = 1'b1;
          complete_manual[port].thread = t[0];
          complete_manual[port].rob_idx = ROB_IDX_W'(model_q[t][i].idx);
          complete_manual[port].value = model_q[t][i].value;
          model_q[t][i].completed = 1'b1;
          port++;
          if (port == NUM_COMPLETE) begin
            step();
            complete_manual = '0;
            port = 0;
          end
        end
      end
    end
    step();
    complete_manual = '0;
  endtask

  task automatic test_in_order();
    $display("test: in-order retirement with out-of-order completion");
    do_reset(CFG_SPLIT_PARKED);
    dispatch_plain(0, 200, 1'b1);
    wait_drained(0);
    check(retired_total[0] == 200, $sformatf("retired %0d of 200", retired_total[0]));
    check(arch_pc[0] == next_pc_model[0], "architectural PC follows retirement");
  endtask

  task automatic test_back_to_back();
    int unsigned span;
    $display("test: three-wide back-to-back retirement");
    do_reset(CFG_SPLIT_PARKED);
    auto_on = 1'b0;
    dispatch_plain(0, BURST, 1'b0);
    complete_held();
    complete_manual = '0;
    auto_on = 1'b1;
    wait_drained(0);
    span = last_retire_cycle - first_retire_cycle + 1;
    check(retired_total[0] == BURST, "the burst retired once");
    check(span == BURST / GROUP_WIDTH, $sformatf(
          "%0d instructions retired in %0d cycles", BURST, span));
    check(retire_cycles_full[0] == BURST / GROUP_WIDTH, "every retiring cycle was three wide");
  endtask

  task automatic test_two_threads();
    $display("test: both threads alternating");
    do_reset(CFG_SPLIT_BOTH);
    auto_on = 1'b0;
    dispatch_plain(0, HELD, 1'b0);
    dispatch_plain(1, HELD, 1'b0);
    complete_held();
    auto_on = 1'b1;
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == HELD && retired_total[1] == HELD, "both threads retired all");
    check(int'(thread_last_retire[0]) - int'(thread_last_retire[1]) inside {[-1 : 1]},
          "round robin finishes both threads together");
    check(both_retire_cycles == 0, "one thread retires per cycle in split mode");
    check(last_retire_cycle - first_retire_cycle + 1 == 2 * HELD / GROUP_WIDTH, $sformatf(
          "%0d retired in %0d cycles", 2 * HELD, last_retire_cycle - first_retire_cycle + 1));
    // Mixed traffic with random completion
    dispatch_plain(0, 60, 1'b1);
    dispatch_plain(1, 60, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == HELD + 60 && retired_total[1] == HELD + 60, "mixed traffic retired");
  endtask

  task automatic test_exception();
    model_instr_t m;
    int unsigned  seen;
    $display("test: exception at the head");
    do_reset(CFG_SPLIT_BOTH);
    dispatch_plain(1, 4, 1'b1);
    m = make_instr(1, FU_LOAD, '0, 1'b1);
    m.exc = 1'b1;
    m.traps = 1'b1;
    m.cause = EXC_LOAD_ACCESS;
    m.value = 64'hdead_beef_0000_0010;
    dispatch_one(1, m);
    dispatch_plain(1, 5, 1'b1);
    seen = tflush_count[1];
    wait_tflush(1, seen);
    check(trap_count[1] == 1, "one trap raised");
    check(
        last_trap[1].cause == CAUSE_W'(EXC_LOAD_ACCESS) && last_trap[1].tval == m.value &&
          last_trap[1].epc == m.pc && !last_trap[1].is_interrupt,
        "trap cause, epc and tval");
    check(retired_total[1] == 4, "only the older instructions retired");
    step(3);
    check(trap_count[1] == 1, "no second trap while the flush is pending");
    answer_tflush(1);
    check(!has_work[1], "partition empty after the thread flush");
    check(arch_pc[1] == VECTOR, "architectural PC at the trap vector");
    dispatch_plain(1, 9, 1'b1);
    wait_drained(1);
    check(retired_total[1] == 13, "handler code retired");
  endtask

  task automatic test_system();
    model_instr_t m;
    int unsigned  seen;
    $display("test: system operations at the head");
    do_reset(CFG_SPLIT_PARKED);
    dispatch_plain(0, 2, 1'b1);

    // ECALL in M mode
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_ECALL), 1'b0);
    m.traps = 1'b1;
    dispatch_one(0, m);
    seen = tflush_count[0];
    wait_tflush(0, seen);
    check(last_trap[0].cause == CAUSE_W'(EXC_ECALL_M) && last_trap[0].epc == m.pc,
          "ecall traps with cause 11");
    answer_tflush(0);

    // ECALL in U mode
    priv[0] = PRIV_U;
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_ECALL), 1'b0);
    m.traps = 1'b1;
    dispatch_one(0, m);
    seen = tflush_count[0];
    wait_tflush(0, seen);
    check(last_trap[0].cause == CAUSE_W'(EXC_ECALL_U), "ecall from U traps with cause 8");
    answer_tflush(0);

    // MRET in U mode is illegal
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_MRET), 1'b0);
    m.traps = 1'b1;
    dispatch_one(0, m);
    seen = tflush_count[0];
    wait_tflush(0, seen);
    check(last_trap[0].cause == CAUSE_W'(EXC_ILLEGAL), "mret in U mode is illegal");
    answer_tflush(0);
    priv[0] = PRIV_M;

    // MRET
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_MRET), 1'b0);
    dispatch_one(0, m);
    seen = tflush_count[0];
    wait_tflush(0, seen);
    check(
        mret_count[0] == 1 && last_tflush[0].reason == TFLUSH_MRET && last_tflush[0].target == MEPC,
        "mret retires and flushes to mepc");
    answer_tflush(0);
    check(arch_pc[0] == MEPC, "architectural PC at mepc");

    // FENCE waits for the store queue
    sq_drained[0] = 1'b0;
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_FENCE), 1'b0);
    dispatch_one(0, m);
    seen = tflush_count[0];
    step(10);
    check(tflush_count[0] == seen && has_work[0], "fence waits for drained stores");
    sq_drained[0] = 1'b1;
    wait_tflush(0, seen);
    check(last_tflush[0].reason == TFLUSH_REFETCH && last_tflush[0].target == m.pc + 4,
          "fence retires with a refetch");
    answer_tflush(0);

    // CSR instruction retires with a refetch
    m = make_instr(0, FU_CSR, OP_W'(CSR_RW), 1'b1);
    dispatch_one(0, m);
    seen = tflush_count[0];
    wait_tflush(0, seen);
    check(
        last_tflush[0].reason == TFLUSH_REFETCH && last_tflush[0].target == m.pc + 4 &&
          model_q[0].size() == 0,
        "csr instruction retires with a refetch");
    answer_tflush(0);

    // Illegal CSR access completes without mtval, which comes from the entry
    m = make_instr(0, FU_CSR, OP_W'(CSR_RW), 1'b1);
    m.exc = 1'b1;
    m.traps = 1'b1;
    m.cause = EXC_ILLEGAL;
    m.value = '0;
    dispatch_one(0, m);
    seen = tflush_count[0];
    wait_tflush(0, seen);
    check(
        last_trap[0].cause == CAUSE_W'(EXC_ILLEGAL) &&
          last_trap[0].tval == XLEN'(32'h0000_0013 | (32'(m.rd) << 7)),
        "illegal CSR access traps with the instruction word as mtval");
    answer_tflush(0);

    // WFI waits until woken, then retires
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_WFI), 1'b0);
    dispatch_one(0, m);
    dispatch_plain(0, 2, 1'b1);
    step(20);
    check(wfi_wait[0] && model_q[0].size() == 3, "wfi waits at the head");
    wfi_wake[0] = 1'b1;
    step(3);
    wfi_wake[0] = 1'b0;
    wait_drained(0);
    check(!wfi_wait[0], "wfi retired after wake");

    // Interrupt seen the head instruction
    auto_on = 1'b0;
    dispatch_plain(0, 3, 1'b0);
    expect_irq[0] = 1'b1;
    expect_irq_epc[0] = arch_pc[0];
    irq_cause[0] = IRQ_M_TIMER;
    irq_pending[0] = 1'b1;
    seen = tflush_count[0];
    wait_tflush(0, seen);
    irq_pending[0] = 1'b0;
    check(
        last_trap[0].is_interrupt && last_trap[0].cause == IRQ_M_TIMER &&
          last_trap[0].epc == expect_irq_epc[0],
        "interrupt taken at the architectural PC");
    answer_tflush(0);
    auto_on = 1'b1;

    // Interrupt behind a completed head retires the head first
    auto_on = 1'b0;
    dispatch_plain(0, 3, 1'b0);
    retire_stop[0] = 1'b1;
    complete_held();
    step(3);
    expect_irq[0] = 1'b1;
    expect_irq_epc[0] = model_q[0][0].pc + 4;
    seen = retired_total[0];
    irq_pending[0] = 1'b1;
    retire_stop[0] = 1'b0;
    wait_tflush(0, tflush_count[0]);
    irq_pending[0] = 1'b0;
    check(
        last_trap[0].is_interrupt && last_trap[0].epc == expect_irq_epc[0] &&
          retired_total[0] == seen + 1,
        "completed head retires, then the interrupt is taken");
    answer_tflush(0);
    auto_on = 1'b1;

    // Interrupt waking a WFI is taken after it
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_WFI), 1'b0);
    dispatch_one(0, m);
    step(5);
    expect_irq_epc[0] = m.pc + 4;
    irq_pending[0] = 1'b1;
    wfi_wake[0] = 1'b1;
    seen = tflush_count[0];
    wait_tflush(0, seen);
    irq_pending[0] = 1'b0;
    wfi_wake[0] = 1'b0;
    check(last_trap[0].is_interrupt && last_trap[0].epc == m.pc + 4 && model_q[0].size() == 0,
          "wfi retired and the interrupt taken after it");
    answer_tflush(0);
    expect_irq[0] = 1'b0;
  endtask

  task automatic test_branch_kill();
    model_instr_t m;
    model_instr_t branch;
    int unsigned  free_before;
    int unsigned  branch_idx;
    $display("test: branch kill moves the tail");
    do_reset(CFG_SPLIT_BOTH);
    auto_on = 1'b0;
    dispatch_plain(0, OLDER, 1'b1);
    branch = make_instr(0, FU_BRANCH, OP_W'(BR_BEQ), 1'b0);
    dispatch_one(0, branch);
    branch_idx = model_q[0][$].idx;
    for (int i = 0; i < KILLED; i++) begin
      m = make_instr(0, FU_ALU, OP_W'(ALU_ADD), 1'b1);
      m.mask = br_mask_t'(1 << 1);
      dispatch_one(0, m);
    end
    free_before = free_count[0];
    // Resolve the branch as a mispredict and kill in the same cycle
    complete_manual = '0;
    complete_manual[0].valid = 1'b1;
    complete_manual[0].rob_idx = ROB_IDX_W'(branch_idx);
    complete_manual[0].value = model_q[0][OLDER].value;
    complete_manual[0].next_pc_valid = 1'b1;
    complete_manual[0].next_pc = 64'h7000;
    model_q[0][OLDER].completed = 1'b1;
    model_q[0][OLDER].next_pc = 64'h7000;
    flush = '0;
    do_flush(0, FLUSH_BRANCH, 1, 64'h7000);
    complete_manual = '0;
    check(free_count[0] == free_before + KILLED, "killed entries freed");
    check(alloc_idx[0][0] == ROB_IDX_W'(wrap(0, branch_idx, 1)), "tail back behind the branch");
    auto_on = 1'b1;
    dispatch_plain(0, 6, 1'b1);
    wait_drained(0);
    check(retired_total[0] == OLDER + 7, "older and redirected instructions retired");
    check(err_count == 0, "no error after the kill");

    // A released checkpoint is not killed later
    auto_on = 1'b0;
    branch  = make_instr(0, FU_BRANCH, OP_W'(BR_BNE), 1'b1);
    dispatch_one(0, branch);
    for (int i = 0; i < 4; i++) begin
      m = make_instr(0, FU_ALU, OP_W'(ALU_ADD), 1'b1);
      m.mask = br_mask_t'(1 << 0);
      dispatch_one(0, m);
    end
    br_clear[0].valid = 1'b1;
    br_clear[0].ckpt_id = CKPT_ID_W'(0);
    m = make_instr(0, FU_ALU, OP_W'(ALU_ADD), 1'b1);
    m.mask = br_mask_t'(1 << 0);
    dispatch_one(0, m);
    br_clear = '0;
    for (int i = 0; i < model_q[0].size(); i++) model_q[0][i].mask = '0;
    do_flush(0, FLUSH_BRANCH, 0, '0);
    check(model_q[0].size() == 6 && free_count[0] == part_share(0) - 6,
          "released entries survive a later kill");
    auto_on = 1'b1;
    wait_drained(0);
    check(err_count == 0, "mask release kept parity");

    // Kill a partition that is full and wholly under the checkpoint
    auto_on = 1'b0;
    for (int i = 0; i < int'(part_share(0)); i++) begin
      m = make_instr(0, FU_ALU, OP_W'(ALU_ADD), 1'b0);
      m.mask = br_mask_t'(1 << 2);
      dispatch_one(0, m);
    end
    check(free_count[0] == '0, "partition full under one checkpoint");
    m = model_q[0][0];
    do_flush(0, FLUSH_BRANCH, 2, '0);
    next_pc_model[0] = m.pc;
    check(free_count[0] == ROB_CNT_W'(part_share(0
          )) && !has_work[0] && alloc_idx[0][0] == ROB_IDX_W'(m.idx),
          "whole partition killed, tail at the head");
    auto_on = 1'b1;
    dispatch_plain(0, 4, 1'b1);
    wait_drained(0);

    // Kill a run of entries that crosses the end of each partition
    for (int t = 0; t < NUM_THREADS; t++) begin
      auto_on = 1'b0;
      while (model_tail[t] != part_base(
          t
      ) + part_share(
          t
      ) - 3) begin
        dispatch_plain(t, 1, 1'b1);
        auto_on = 1'b1;
        wait_drained(t);
        auto_on = 1'b0;
      end
      branch = make_instr(t, FU_BRANCH, OP_W'(BR_BEQ), 1'b0);
      dispatch_one(t, branch);
      branch_idx = model_q[t][$].idx;
      for (int i = 0; i < 5; i++) begin
        m = make_instr(t, FU_ALU, OP_W'(ALU_ADD), 1'b0);
        m.mask = br_mask_t'(1 << 3);
        dispatch_one(t, m);
      end
      check(int'(model_tail[t]) < int'(branch_idx), "killed run crosses the partition end");
      do_flush(t, FLUSH_BRANCH, 3, 64'h7800);
      check(free_count[t] == ROB_CNT_W'(part_share(t) - 1) && alloc_idx[t][0] == ROB_IDX_W'(wrap(
            t, branch_idx, 1)), $sformatf(
            "thread %0d tail back behind the branch across the partition end", t));
      complete_manual = '0;
      complete_manual[0].valid = 1'b1;
      complete_manual[0].thread = t[0];
      complete_manual[0].rob_idx = ROB_IDX_W'(branch_idx);
      complete_manual[0].value = model_q[t][0].value;
      complete_manual[0].next_pc_valid = 1'b1;
      complete_manual[0].next_pc = 64'h7800;
      model_q[t][0].completed = 1'b1;
      model_q[t][0].next_pc = 64'h7800;
      step();
      complete_manual = '0;
      auto_on = 1'b1;
      dispatch_plain(t, 3, 1'b1);
      wait_drained(t);
    end
    check(err_count == 0, "no error after the kills");
  endtask

  task automatic test_thread_flush();
    $display("test: thread flush empties the partition");
    do_reset(CFG_SPLIT_BOTH);
    auto_on = 1'b0;
    dispatch_plain(0, PARTIAL, 1'b0);
    dispatch_plain(1, PARTIAL, 1'b0);
    do_flush(0, FLUSH_THREAD, 0, 64'h8000);
    check(!has_work[0] && free_count[0] == part_share(0), "thread 0 empty");
    check(has_work[1] && free_count[1] == part_share(1) - PARTIAL, "thread 1 untouched");
    check(arch_pc[0] == 64'h8000, "architectural PC from the flush target");
    for (int i = 0; i < model_q[1].size(); i++) model_q[1][i].auto_complete = 1'b1;
    auto_on = 1'b1;
    dispatch_plain(0, 8, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 8 && retired_total[1] == PARTIAL, "both threads continue");
  endtask

  task automatic test_parity();
    localparam int unsigned VICTIM = 4;
    localparam int unsigned SYND_GROUP_LSB = 12;
    $display("test: parity error injection in every field group");
    for (int group = 0; group < 3; group++) begin
      do_reset(CFG_SPLIT_PARKED);
      auto_on = 1'b0;
      dispatch_plain(0, 6, 1'b0);
      check(model_q[0][VICTIM].idx == VICTIM, "victim entry placed after reset");

      // Complete the victim first, so that its result is stored before the upset
      complete_manual = '0;
      complete_manual[0].valid = 1'b1;
      complete_manual[0].rob_idx = ROB_IDX_W'(VICTIM);
      complete_manual[0].value = model_q[0][VICTIM].value;
      model_q[0][VICTIM].completed = 1'b1;
      step();
      complete_manual = '0;

      // Flip one stored bit by forcing the whole entry for a cycle
      upset_entry = dut.u_array.g_entry[VICTIM].entry_q;
      case (group)
        0: upset_entry.info.retire.instr[9] = ~upset_entry.info.retire.instr[9];
        1: upset_entry.next_pc[17] = ~upset_entry.next_pc[17];
        default: upset_entry.result.value[40] = ~upset_entry.result.value[40];
      endcase
      $assertoff(0, dut.u_rob_checker.g_payload[VICTIM].a_payload_stable);
      force dut.u_array.g_entry[VICTIM].entry_q = upset_entry;
      step();
      release dut.u_array.g_entry[VICTIM].entry_q;
      for (int i = 0; i < model_q[0].size(); i++) model_q[0][i].auto_complete = 1'b1;
      auto_on = 1'b1;
      step(40);
      $asserton(0, dut.u_rob_checker.g_payload[VICTIM].a_payload_stable);
      check(
          err_count == 1 && last_err.kind == ERR_ROB_PARITY &&
                last_err.syndrome[ROB_IDX_W-1:0] == ROB_IDX_W'(VICTIM) &&
                last_err.syndrome[SYND_GROUP_LSB+group],
          $sformatf("parity error of group %0d reported once with its syndrome", group));
      check(retired_total[0] == 4, "entries older than the bad one retired, it did not");
      do_flush(0, FLUSH_RECOVERY, 0, arch_pc[0]);
      check(!has_work[0], "recovery flush emptied the partition");
      dispatch_plain(0, 6, 1'b1);
      wait_drained(0);
      check(retired_total[0] == 10, "retirement resumes after recovery");
    end
  endtask

  task automatic test_wrong_pc();
    model_instr_t m;
    $display("test: wrong PC at retirement");
    do_reset(CFG_SPLIT_PARKED);
    dispatch_plain(0, 5, 1'b1);
    next_pc_model[0] = next_pc_model[0] + 64'h40;
    m = make_instr(0, FU_ALU, OP_W'(ALU_ADD), 1'b1);
    dispatch_one(0, m);
    dispatch_plain(0, 2, 1'b1);
    step(40);
    check(err_count == 1 && last_err.kind == ERR_RETIRE_PC, "wrong PC reported");
    check(retired_total[0] == 5, "the wrong instruction did not retire");
    do_flush(0, FLUSH_RECOVERY, 0, arch_pc[0]);
    next_pc_model[0] = arch_pc[0];
    dispatch_plain(0, 3, 1'b1);
    wait_drained(0);
    check(retired_total[0] == 8, "retirement resumes");
  endtask

  // Errors in slot 0 of the retire group, where the head itself is checked
  task automatic test_head_errors();
    localparam int unsigned SYND_GROUP_LSB = 12;
    localparam int unsigned SYND_SLOT_LSB = 10;
    localparam int unsigned HEAD = 0;
    model_instr_t m;
    int unsigned victim;
    logic [XLEN-1:0] victim_pc;
    $display("test: parity error alone at the head");
    for (int group = 0; group < 3; group++) begin
      do_reset(CFG_SPLIT_PARKED);
      auto_on = 1'b0;
      retire_stop[0] = 1'b1;
      dispatch_plain(0, GROUP_WIDTH, 1'b0);
      victim = model_q[0][0].idx;
      victim_pc = model_q[0][0].pc;
      check(victim == HEAD, "head entry placed after reset");

      // Complete the head while retirement is stopped, so that it is still there for the upset
      complete_manual = '0;
      complete_manual[0].valid = 1'b1;
      complete_manual[0].rob_idx = ROB_IDX_W'(victim);
      complete_manual[0].value = model_q[0][0].value;
      model_q[0][0].completed = 1'b1;
      step();
      complete_manual = '0;

      // Flip one bit of the head entry
      upset_entry = dut.u_array.g_entry[HEAD].entry_q;
      case (group)
        0: upset_entry.info.retire.rd[0] = ~upset_entry.info.retire.rd[0];
        1: upset_entry.next_pc[5] = ~upset_entry.next_pc[5];
        default: upset_entry.result.value[3] = ~upset_entry.result.value[3];
      endcase
      $assertoff(0, dut.u_rob_checker.g_payload[HEAD].a_payload_stable);
      force dut.u_array.g_entry[HEAD].entry_q = upset_entry;
      step();
      release dut.u_array.g_entry[HEAD].entry_q;

      // Let the group complete and retire
      for (int i = 0; i < model_q[0].size(); i++) model_q[0][i].auto_complete = 1'b1;
      auto_on = 1'b1;
      retire_stop[0] = 1'b0;
      step(40);
      $asserton(0, dut.u_rob_checker.g_payload[HEAD].a_payload_stable);
      check(
          err_count == 1 && last_err.kind == ERR_ROB_PARITY &&
                last_err.syndrome[ROB_IDX_W-1:0] == ROB_IDX_W'(victim) &&
                last_err.syndrome[SYND_SLOT_LSB+:2] == 2'd0 &&
                last_err.syndrome[SYND_GROUP_LSB+group],
          $sformatf("parity error of group %0d at the head reported with its syndrome", group));
      check(
          retired_total[0] == 0 && trap_count[0] == 0 && tflush_count[0] == 0 &&
                arch_pc[0] == victim_pc && model_q[0].size() == GROUP_WIDTH,
          "head with a parity error had no effect");

      do_flush(0, FLUSH_RECOVERY, 0, arch_pc[0]);
      dispatch_plain(0, GROUP_WIDTH, 1'b1);
      wait_drained(0);
      check(retired_total[0] == GROUP_WIDTH, "retirement resumes after the head parity error");
    end

    $display("test: wrong PC alone at the head");
    for (int kind = 0; kind < 2; kind++) begin
      do_reset(CFG_SPLIT_PARKED);
      dispatch_plain(0, GROUP_WIDTH, 1'b1);
      wait_drained(0);

      // Start from a known PC after a redirect, then dispatch away from it
      do_flush(0, FLUSH_THREAD, 0, 64'h8000);
      next_pc_model[0] = 64'h8040;
      m = make_instr(0, FU_ALU, OP_W'(ALU_ADD), 1'b1);
      if (kind == 1) begin
        // An exception on the entry must not turn into a trap
        m.fu = FU_LOAD;
        m.exc = 1'b1;
        m.cause = EXC_LOAD_ACCESS;
      end
      dispatch_one(0, m);
      victim = model_q[0][0].idx;
      dispatch_plain(0, 2, 1'b1);
      step(40);
      check(
          err_count == 1 && last_err.kind == ERR_RETIRE_PC &&
                last_err.syndrome[ROB_IDX_W-1:0] == ROB_IDX_W'(victim) &&
                last_err.syndrome[SYND_SLOT_LSB+:2] == 2'd0,
          $sformatf("wrong PC of kind %0d at the head reported", kind));
      check(
          retired_total[0] == GROUP_WIDTH && trap_count[0] == 0 && tflush_count[0] == 0 &&
                arch_pc[0] == 64'h8000 && model_q[0].size() == 3,
          "head with a wrong PC had no effect");

      do_flush(0, FLUSH_RECOVERY, 0, arch_pc[0]);
      dispatch_plain(0, 3, 1'b1);
      wait_drained(0);
      check(retired_total[0] == GROUP_WIDTH + 3, "retirement resumes after the wrong PC");
    end
  endtask

  // Interrupt pending while an incomplete AMO waits at the head
  task automatic test_amo_interrupt();
    model_instr_t amo;
    int unsigned  n;
    int unsigned  seen;
    $display("test: interrupt held behind an incomplete AMO");
    do_reset(CFG_SPLIT_PARKED);
    dispatch_plain(0, 2, 1'b1);
    amo = make_instr(0, FU_AMO, OP_W'(AMO_ADD), 1'b0);
    dispatch_one(0, amo);
    dispatch_plain(0, 2, 1'b1);

    // Wait for the AMO to reach the head
    n = 0;
    while (retired_total[0] < 2 && n < 200) begin
      step();
      n++;
    end
    step(2);
    check(retired_total[0] == 2 && model_q[0][0].fu == FU_AMO, "AMO at the head");

    // Raise the interrupt before the request is accepted and in its acceptance cycle
    expect_irq[0] = 1'b1;
    expect_irq_epc[0] = amo.pc + 4;
    irq_cause[0] = IRQ_M_EXTERNAL;
    irq_pending[0] = 1'b1;
    performed_pending[0] = 1'b0;
    step($urandom_range(1, 6));
    check(trap_count[0] == 0 && tflush_count[0] == 0, "no interrupt before the AMO is performed");

    // Wait for the response with the access performed
    performed_pending[0] = 1'b1;
    step($urandom_range(1, 8));
    check(trap_count[0] == 0 && tflush_count[0] == 0, "no interrupt while the AMO waits");
    seen = tflush_count[0];
    complete_manual = '0;
    complete_manual[NUM_COMPLETE-1].valid = 1'b1;
    complete_manual[NUM_COMPLETE-1].rob_idx = ROB_IDX_W'(model_q[0][0].idx);
    complete_manual[NUM_COMPLETE-1].value = model_q[0][0].value;
    model_q[0][0].completed = 1'b1;
    step();
    complete_manual = '0;
    wait_tflush(0, seen);
    performed_pending[0] = 1'b0;
    check(
        retired_total[0] == 3 && trap_count[0] == 0 && last_tflush[0].reason == TFLUSH_REFETCH &&
          last_tflush[0].target == amo.pc + 4,
        "AMO retires with a refetch ahead of the interrupt");
    answer_tflush(0);

    // Take the interrupt at the instruction after the AMO
    seen = tflush_count[0];
    dispatch_plain(0, 1, 1'b0);
    wait_tflush(0, seen);
    irq_pending[0] = 1'b0;
    check(
        trap_count[0] == 1 && last_trap[0].is_interrupt && last_trap[0].cause == IRQ_M_EXTERNAL &&
          last_trap[0].epc == amo.pc + 4,
        "interrupt taken after the AMO");
    answer_tflush(0);
    expect_irq[0] = 1'b0;
    dispatch_plain(0, 3, 1'b1);
    wait_drained(0);
    check(retired_total[0] == 6, "traffic after the interrupt retired");
  endtask

  // A recovery keeps a performed AMO at the head, which retires from its copy
  task automatic test_kept_access();
    model_instr_t amo;
    int unsigned  n;
    int unsigned  seen;
    localparam int unsigned VICTIM = 2;
    bsm_rob_pkg::rob_entry_t upset_entry;
    logic [PREG_W-1:0] prd;
    logic [PREG_W-1:0] old_prd;
    logic [AREG_W-1:0] rd;
    bit retired_right;
    $display("test: recovery keeps a performed access");
    do_reset(CFG_SPLIT_PARKED);
    dispatch_plain(0, 2, 1'b1);
    amo = make_instr(0, FU_AMO, OP_W'(AMO_ADD), 1'b0);
    dispatch_one(0, amo);
    dispatch_plain(0, 3, 1'b0);
    n = 0;
    while (retired_total[0] < 2 && n < 200) begin
      step();
      n++;
    end
    step(3);
    check(retired_total[0] == 2 && model_q[0][0].fu == FU_AMO && model_q[0][0].idx == VICTIM,
          "AMO at the head");
    prd = dut.u_array.g_entry[VICTIM].entry_q.info.retire.prd;
    old_prd = dut.u_array.g_entry[VICTIM].entry_q.info.retire.old_prd;
    rd = dut.u_array.g_entry[VICTIM].entry_q.info.retire.rd;
    performed_pending[0] = 1'b1;
    step(2);

    // Recovery broadcast that keeps the head
    flush = '0;
    flush[0].valid = 1'b1;
    flush[0].kind = FLUSH_RECOVERY;
    flush[0].redirect = 1'b1;
    flush[0].target = amo.pc + 4;
    flush_keep[0] = 1'b1;
    @(posedge clk);
    #1;
    while (model_q[0].size() > 1) void'(model_q[0].pop_back());
    model_tail[0] = wrap(0, model_q[0][0].idx, 1);
    model_count[0] = 1;
    next_pc_model[0] = amo.pc + 4;
    @(negedge clk);
    flush = '0;
    flush_keep = '0;
    check(has_work[0] && free_count[0] == ROB_CNT_W'(part_share(0) - 1),
          "only the kept access is left");
    check(arch_pc[0] == amo.pc, "the architectural PC stays at the access");

    // Upset the kept entry's destination fields, which retirement must not use
    upset_entry = dut.u_array.g_entry[VICTIM].entry_q;
    upset_entry.info.retire.prd[0] = ~upset_entry.info.retire.prd[0];
    upset_entry.info.retire.rd[1] = ~upset_entry.info.retire.rd[1];
    $assertoff(0, dut.u_rob_checker.g_payload[VICTIM].a_payload_stable);
    force dut.u_array.g_entry[VICTIM].entry_q = upset_entry;
    step();
    release dut.u_array.g_entry[VICTIM].entry_q;
    step(3);
    $asserton(0, dut.u_rob_checker.g_payload[VICTIM].a_payload_stable);

    // Complete the access and see it retire without a refetch
    seen = tflush_count[0];
    complete_manual = '0;
    complete_manual[NUM_COMPLETE-1].valid = 1'b1;
    complete_manual[NUM_COMPLETE-1].rob_idx = ROB_IDX_W'(VICTIM);
    complete_manual[NUM_COMPLETE-1].value = amo.value;
    model_q[0][0].completed = 1'b1;
    step();
    complete_manual = '0;
    retired_right = 1'b0;
    n = 0;
    while (retired_total[0] < 3 && n < 20) begin
      @(posedge clk);
      #1;
      if (retire[0][0].valid) begin
        retired_right = retire[0][0].prd == prd && retire[0][0].old_prd == old_prd &&
            retire[0][0].rd == rd;
      end
      step();
      n++;
    end
    performed_pending[0] = 1'b0;
    check(retired_total[0] == 3 && tflush_count[0] == seen, "kept AMO retires without a refetch");
    check(retired_right, "kept AMO retires from its copy despite the upset");
    check(arch_pc[0] == amo.pc + 4 && err_count == 0, "next PC taken, no error reported");
    dispatch_plain(0, 3, 1'b1);
    wait_drained(0);
    check(retired_total[0] == 6, "retirement goes on after the kept access");
  endtask

  task automatic test_stores_and_refetch();
    model_instr_t m;
    int unsigned  seen;
    $display("test: one store per cycle and load refetch");
    do_reset(CFG_SPLIT_PARKED);
    auto_on = 1'b0;
    for (int i = 0; i < 6; i++) begin
      m = make_instr(0, FU_STORE, '0, 1'b1);
      m.is_store = 1'b1;
      m.store_addr = 64'h100 + 8 * i;
      m.store_data = {$urandom(), $urandom()};
      dispatch_one(0, m);
    end
    auto_on = 1'b1;
    wait_drained(0);
    check(store_pairs == 0 && retired_total[0] == 6, "stores retired one per cycle");

    auto_on = 1'b0;
    dispatch_plain(0, 2, 1'b1);
    m = make_instr(0, FU_LOAD, '0, 1'b1);
    dispatch_one(0, m);
    dispatch_plain(0, 3, 1'b1);
    refetch.valid   = 1'b1;
    refetch.rob_idx = ROB_IDX_W'(model_q[0][2].idx);
    step();
    refetch = '0;
    seen = tflush_count[0];
    auto_on = 1'b1;
    wait_tflush(0, seen);
    check(
        last_tflush[0].reason == TFLUSH_REFETCH && last_tflush[0].target == m.pc &&
          retired_total[0] == 8,
        "marked load refetches at its own PC");
    answer_tflush(0);
    check(arch_pc[0] == m.pc, "architectural PC at the load");
  endtask


  // Union of the checkpoints held by unresolved branches of a thread
  function automatic br_mask_t live_mask(int t);
    br_mask_t mask;
    mask = '0;
    for (int i = 0; i < model_q[t].size(); i++) begin
      if (model_q[t][i].fu == FU_BRANCH && !model_q[t][i].completed) begin
        mask[model_q[t][i].ckpt] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Resolve one unresolved branch of a thread, correct or mispredicted
  task automatic resolve_branch(int t, bit mispredict);
    int pick[$];
    int i;
    br_mask_t clear;
    for (int n = 0; n < model_q[t].size(); n++) begin
      if (model_q[t][n].fu == FU_BRANCH && !model_q[t][n].completed) pick.push_back(n);
    end
    if (pick.size() == 0) return;
    i = pick[$urandom_range(0, pick.size()-1)];
    complete_manual = '0;
    complete_manual[NUM_COMPLETE-1].valid = 1'b1;
    complete_manual[NUM_COMPLETE-1].thread = t[0];
    complete_manual[NUM_COMPLETE-1].rob_idx = ROB_IDX_W'(model_q[t][i].idx);
    complete_manual[NUM_COMPLETE-1].value = model_q[t][i].value;
    model_q[t][i].completed = 1'b1;
    if (mispredict) begin
      logic [XLEN-1:0] target;
      target = model_q[t][i].pc + 64'h100 * $urandom_range(1, 8);
      complete_manual[NUM_COMPLETE-1].next_pc_valid = 1'b1;
      complete_manual[NUM_COMPLETE-1].next_pc = target;
      model_q[t][i].next_pc = target;
      do_flush(t, FLUSH_BRANCH, model_q[t][i].ckpt, target);
      complete_manual = '0;
    end else begin
      br_clear[0].valid = 1'b1;
      br_clear[0].thread = t[0];
      br_clear[0].ckpt_id = CKPT_ID_W'(model_q[t][i].ckpt);
      clear = '0;
      clear[model_q[t][i].ckpt] = 1'b1;
      for (int n = 0; n < model_q[t].size(); n++) model_q[t][n].mask &= ~clear;
      step();
      br_clear = '0;
      complete_manual = '0;
    end
  endtask

  // Dispatch a random group with branches, stores, loads and exceptions
  task automatic dispatch_random(int t);
    model_instr_t group[$];
    br_mask_t mask;
    int size;
    size = $urandom_range(1, GROUP_WIDTH);
    if (int'(free_count[t]) < size) return;
    mask = live_mask(t);
    for (int k = 0; k < size; k++) begin
      model_instr_t m;
      int kind;
      kind = $urandom_range(0, 99);
      m = make_instr(t, FU_ALU, OP_W'(ALU_ADD), 1'b1);
      m.mask = mask;
      if (kind < 10 && !(&mask)) begin
        m.fu = FU_BRANCH;
        m.auto_complete = 1'b0;
        for (int c = 0; c < NUM_CKPTS; c++) begin
          if (!mask[c]) begin
            m.ckpt = c;
            break;
          end
        end
        mask[m.ckpt] = 1'b1;
      end else if (kind < 20) begin
        m.fu = FU_STORE;
        m.is_store = 1'b1;
        m.store_addr = {$urandom(), $urandom()};
        m.store_data = {$urandom(), $urandom()};
      end else if (kind < 30) begin
        m.fu = FU_LOAD;
      end else if (kind < 32) begin
        m.exc   = 1'b1;
        m.traps = 1'b1;
        m.cause = EXC_LOAD_MISALIGNED;
      end
      group.push_back(m);
    end
    dispatch_group(t, group);
  endtask

  // Act as the flush controller for requests not yet answered
  task automatic answer_requests(ref int unsigned answered[NUM_THREADS]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (tflush_count[t] != answered[t]) begin
        if (last_tflush[t].reason == TFLUSH_REFETCH) begin
          check(
              model_q[t].size() != 0 && model_q[t][0].marked &&
                last_tflush[t].target == model_q[t][0].pc,
              "refetch requested by a marked load");
        end else begin
          check(last_tflush[t].reason == TFLUSH_TRAP, "random traffic only traps or refetches");
        end
        answer_tflush(t);
        answered[t] = tflush_count[t];
      end
    end
  endtask

  task automatic test_random();
    int unsigned answered[NUM_THREADS];
    int unsigned total;
    $display("test: random traffic with kills, traps, refetches and retire stops");
    do_reset(CFG_SPLIT_BOTH);
    answered = '{default: 0};
    for (int n = 0; n < 3000; n++) begin
      int t;
      int action;
      t = $urandom_range(0, NUM_THREADS - 1);
      answer_requests(answered);
      action = $urandom_range(0, 99);
      if (action < 55) begin
        dispatch_random(t);
      end else if (action < 70) begin
        resolve_branch(t, 1'b0);
      end else if (action < 78) begin
        resolve_branch(t, 1'b1);
      end else if (action < 81) begin
        int loads[$];
        bit older_open;
        // Mark only loads behind an incomplete instruction, as an ordering violation would be
        older_open = 1'b0;
        for (int i = 0; i < model_q[t].size(); i++) begin
          if (model_q[t][i].fu == FU_LOAD && older_open) loads.push_back(i);
          if (!model_q[t][i].completed) older_open = 1'b1;
        end
        if (loads.size() != 0) begin
          int i;
          i = loads[$urandom_range(0, loads.size()-1)];
          refetch.valid = 1'b1;
          refetch.thread = t[0];
          refetch.rob_idx = ROB_IDX_W'(model_q[t][i].idx);
          model_q[t][i].marked = 1'b1;
          model_q[t][i].traps = 1'b1;
          step();
          refetch = '0;
        end
      end else if (action < 84) begin
        retire_stop[t] = 1'b1;
        step($urandom_range(1, 4));
        retire_stop[t] = 1'b0;
      end else begin
        step();
      end
    end

    // Resolve what is left and drain
    for (int n = 0; n < 400; n++) begin
      answer_requests(answered);
      for (int t = 0; t < NUM_THREADS; t++) resolve_branch(t, 1'b0);
      step();
    end
    answer_requests(answered);
    wait_drained(0);
    wait_drained(1);
    total = retired_total[0] + retired_total[1];
    $display("random traffic: %0d retired, %0d traps, %0d flush requests", total,
             trap_count[0] + trap_count[1], tflush_count[0] + tflush_count[1]);
    check(total > 1000 && retired_total[0] > 0 && retired_total[1] > 0,
          "random traffic retired in both threads");
    check(err_count == 0, "no error in random traffic");
  endtask

  task automatic test_config_change();
    $display("test: configuration change on a drained buffer");
    do_reset(CFG_SPLIT_BOTH);
    dispatch_plain(0, 20, 1'b1);
    dispatch_plain(1, 20, 1'b1);
    wait_drained(0);
    wait_drained(1);
    cfg = CFG_SPLIT_PARKED;
    for (int t = 0; t < NUM_THREADS; t++) model_tail[t] = part_base(t);
    step();
    check(free_count[0] == ROB_ENTRIES && free_count[1] == 0, "thread 0 owns every entry");
    check(alloc_idx[0][0] == '0, "allocation restarts at the partition base");
    auto_on = 1'b0;
    dispatch_plain(0, ROB_ENTRIES - 3, 1'b0);
    check(free_count[0] == 3, "thread 0 fills past the old split");
    complete_held();
    auto_on = 1'b1;
    wait_drained(0);
    cfg = CFG_SPLIT_BOTH;
    for (int t = 0; t < NUM_THREADS; t++) model_tail[t] = part_base(t);
    step();
    check(free_count[0] == ROB_ENTRIES / 2 && free_count[1] == ROB_ENTRIES / 2,
          "split shares restored");
    dispatch_plain(0, 12, 1'b1);
    dispatch_plain(1, 12, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 32 + ROB_ENTRIES - 3 && retired_total[1] == 32,
          "both threads retire after the changes");
  endtask

  task automatic test_reset_traffic();
    $display("test: reset in mid-traffic");
    do_reset(CFG_SPLIT_BOTH);
    dispatch_plain(0, 30, 1'b1);
    dispatch_plain(1, 30, 1'b1);
    @(negedge clk);
    rst_ni = 1'b0;
    step();
    check(!has_work[0] && !has_work[1] && !retire[0][0].valid, "reset empties both partitions");
    check(free_count[0] == part_share(0) && free_count[1] == part_share(1), "free counts full");
    clear_model();
    rst_ni = 1'b1;
    // Dispatch in the first cycle after reset
    dispatch_plain(1, 3, 1'b1);
    check(arch_pc[1] == model_q[1][0].pc, "boot PC taken from the first dispatch");
    dispatch_plain(0, 12, 1'b1);
    dispatch_plain(1, 9, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 12 && retired_total[1] == 12, "traffic after reset");
  endtask

  // Redundant mode
  localparam int unsigned SYND_DIV_STORE = 9;
  localparam int unsigned SYND_DIV_SLOT = 10;
  localparam int unsigned SYND_DIV_GROUP = 12;
  localparam int unsigned DIFF_NEXT_PC = 1;
  localparam int unsigned DIFF_DEST = 2;
  localparam int unsigned DIFF_EXCEPTION = 3;

  typedef enum int {
    DIVERGE_VALUE,
    DIVERGE_NEXT_PC,
    DIVERGE_EXCEPTION,
    DIVERGE_STORE
  } diverge_kind_e;

  task automatic reset_pair();
    do_reset(CFG_REDUNDANT);
    next_pc_model[1] = next_pc_model[0];
  endtask

  // Build one instruction for both copies
  function automatic model_instr_t make_pair(fu_e fu, logic [OP_W-1:0] op, bit auto_c);
    model_instr_t m;
    m = make_instr(0, fu, op, auto_c);
    next_pc_model[1] = next_pc_model[0];
    return m;
  endfunction

  // Dispatch one group into each copy, thread 0 first
  task automatic dispatch_pairs(model_instr_t first[$], model_instr_t second[$]);
    dispatch_group(0, first);
    dispatch_group(1, second);
  endtask

  task automatic dispatch_plain_pairs(int n, bit auto_c);
    model_instr_t group[$];
    while (n > 0) begin
      group.delete();
      for (int k = 0; k < GROUP_WIDTH && n > 0; k++) begin
        group.push_back(make_pair(FU_ALU, OP_W'(ALU_ADD), auto_c));
        n--;
      end
      dispatch_pairs(group, group);
    end
  endtask

  // Complete entries of one copy with every model field, oldest first
  task automatic complete_copy(int t, int first, int last);
    int port;
    int first_port;
    // Keep to the last port while random completion runs. A directed completion on any other
    // port would displace a random one that the model already counts as complete.
    first_port = auto_on ? NUM_COMPLETE - 1 : 0;
    port = first_port;
    complete_manual = '0;
    for (int i = first; i <= last && i < model_q[t].size(); i++) begin
      if (model_q[t][i].completed) continue;
      if (port == NUM_COMPLETE) begin
        step();
        complete_manual = '0;
        port = first_port;
      end
      complete_manual[port].valid = 1'b1;
      complete_manual[port].thread = t[0];
      complete_manual[port].rob_idx = ROB_IDX_W'(model_q[t][i].idx);
      complete_manual[port].value = model_q[t][i].value;
      complete_manual[port].exc_valid = model_q[t][i].exc;
      complete_manual[port].exc_cause = model_q[t][i].cause;
      complete_manual[port].next_pc_valid = model_q[t][i].redirect;
      complete_manual[port].next_pc = model_q[t][i].next_pc;
      model_q[t][i].completed = 1'b1;
      port++;
    end
    step();
    complete_manual = '0;
  endtask

  // Recovery or trap flush of both copies in one cycle
  task automatic flush_pair(flush_kind_e kind, logic [XLEN-1:0] target);
    flush = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush[t].valid = 1'b1;
      flush[t].kind = kind;
      flush[t].redirect = 1'b1;
      flush[t].target = target;
    end
    @(posedge clk);
    #1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      model_tail[t] = wrap(t, model_tail[t], -model_q[t].size());
      model_q[t].delete();
      model_count[t]   = 0;
      next_pc_model[t] = target;
    end
    @(negedge clk);
    flush = '0;
  endtask

  task automatic test_pair_back_to_back();
    int unsigned span;
    $display("test: redundant pairs retiring three wide back to back");
    reset_pair();
    auto_on = 1'b0;
    dispatch_plain_pairs(HELD, 1'b0);
    complete_held();
    auto_on = 1'b1;
    wait_drained(0);
    wait_drained(1);
    span = last_retire_cycle - first_retire_cycle + 1;
    check(retired_total[0] == HELD && retired_total[1] == HELD, "every pair retired once");
    check(span == HELD / GROUP_WIDTH, $sformatf("%0d pairs retired in %0d cycles", HELD, span));
    check(
        retire_cycles_full[0] == HELD / GROUP_WIDTH && retire_cycles_full[1] == HELD / GROUP_WIDTH,
        "every retiring cycle was three pairs wide");
    check(both_retire_cycles == HELD / GROUP_WIDTH, "both copies retired in the same cycles");

    // Random completion order of the copies
    dispatch_plain_pairs(45, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == HELD + 45 && retired_total[1] == HELD + 45,
          "pairs with random completion retired");
  endtask

  task automatic test_pair_wait();
    $display("test: a pair complete in one copy waits for the other");
    reset_pair();
    auto_on = 1'b0;
    dispatch_plain_pairs(6, 1'b0);
    complete_copy(0, 0, 5);
    step(10);
    check(retired_total[0] == 0 && retired_total[1] == 0,
          "nothing retires while only one copy is complete");
    complete_copy(1, 0, 4);
    step(10);
    check(retired_total[0] == 5 && retired_total[1] == 5, "pairs complete in both copies retired");
    complete_copy(1, 0, 0);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 6 && retired_total[1] == 6, "the last pair retired");
    auto_on = 1'b1;
  endtask

  // The head word flag rises once the head pair is compared equal, falls in the cycle after a
  // retirement, and never rises for a pair whose words differ
  task automatic test_head_words_agree();
    model_instr_t first[$];
    model_instr_t second[$];
    int unsigned seen;
    int unsigned raised;
    bit retired_before;
    $display("test: head word flag of the pair");
    reset_pair();
    auto_on = 1'b0;
    check(!head_words_agree, "head word flag set with no head");
    dispatch_plain_pairs(2, 1'b0);
    raised = cycle;
    while (!head_words_agree && cycle - raised < 10) step();
    check(head_words_agree && cycle - raised <= 4, $sformatf(
          "head word flag of an incomplete pair rose after %0d cycles", cycle - raised));

    // Drop the flag after each retirement
    complete_copy(0, 0, 0);
    complete_copy(1, 0, 1);
    retired_before = 1'b0;
    for (int c = 0; c < 10; c++) begin
      if (retired_before) check(!head_words_agree, "head word flag held across a retirement");
      retired_before = retire[0][0].valid || retire[1][0].valid;
      step();
    end
    check(retired_total[0] == 1 && retired_total[1] == 1, "the first pair retired alone");
    check(head_words_agree, "head word flag of the second pair did not rise");
    complete_copy(0, 0, 0);
    wait_drained(0);
    wait_drained(1);
    step(2);
    check(!head_words_agree, "head word flag set with no head");

    // Keep the flag low for words that differ only in the destination
    first.push_back(make_pair(FU_LOAD, '0, 1'b0));
    second = first;
    second[0].rd = first[0].rd == AREG_W'(19) ? AREG_W'(20) : AREG_W'(19);
    expect_divergence = 1'b1;
    seen = err_count;
    dispatch_pairs(first, second);
    for (int c = 0; c < 5; c++) begin
      check(!head_words_agree, "head word flag set for differing words");
      step();
    end
    check(err_count == seen + 1 && last_err.kind == ERR_DIVERGENCE,
          "differing head words were not reported");
    flush_pair(FLUSH_RECOVERY, first[0].pc);
    expect_divergence = 1'b0;
    step(2);
    check(!head_words_agree, "head word flag set after the recovery");
    auto_on = 1'b1;
  endtask

  // Disagree in one slot of an aligned group and expect a report with only the pairs ahead of
  // it retired
  task automatic divergence_case(diverge_kind_e kind, int slot);
    model_instr_t first[$];
    model_instr_t second[$];
    logic [SYNDROME_W-1:0] expected;
    logic [XLEN-1:0] restart;
    int unsigned seen;
    $display("test: divergence of kind %s in slot %0d", kind.name(), slot);
    reset_pair();
    auto_on = 1'b0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (kind == DIVERGE_STORE && k == slot) begin
        first.push_back(make_pair(FU_STORE, '0, 1'b0));
        first[k].is_store   = 1'b1;
        first[k].store_addr = 64'h2000 + 8 * k;
        first[k].store_data = {$urandom(), $urandom()};
      end else begin
        first.push_back(make_pair(FU_ALU, OP_W'(ALU_ADD), 1'b0));
      end
    end
    second = first;
    case (kind)
      DIVERGE_VALUE: second[slot].value = second[slot].value ^ 64'h1;
      DIVERGE_NEXT_PC: begin
        second[slot].redirect = 1'b1;
        second[slot].next_pc  = second[slot].pc + 64'h40;
      end
      DIVERGE_EXCEPTION: begin
        // Complete it as a unit would, with the same value
        second[slot].exc = 1'b1;
        second[slot].auto_complete = 1'b1;
        second[slot].cause = EXC_LOAD_ACCESS;
      end
      default: second[slot].store_data = second[slot].store_data ^ 64'h100;
    endcase
    restart = first[slot].pc;
    dispatch_pairs(first, second);

    // Complete both copies while retirement is held, so that the group is read whole
    retire_stop = '1;
    complete_copy(0, 0, GROUP_WIDTH - 1);
    complete_copy(1, 0, GROUP_WIDTH - 1);
    step(2);
    expected = SYNDROME_W'(model_q[0][slot].idx);
    expected[SYND_DIV_SLOT+:2] = 2'(slot);
    case (kind)
      DIVERGE_VALUE: expected[SYND_DIV_GROUP+DIFF_DEST] = 1'b1;
      DIVERGE_NEXT_PC: expected[SYND_DIV_GROUP+DIFF_NEXT_PC] = 1'b1;
      DIVERGE_EXCEPTION: expected[SYND_DIV_GROUP+DIFF_EXCEPTION] = 1'b1;
      default: expected[SYND_DIV_STORE] = 1'b1;
    endcase
    expect_divergence = 1'b1;
    seen = err_count;
    retire_stop = '0;
    step(12);
    check(err_count == seen + 1 && last_err.kind == ERR_DIVERGENCE && !last_err.thread, $sformatf(
          "%s divergence reported once by thread 0", kind.name()));
    check(last_err.syndrome == expected, $sformatf(
          "divergence syndrome %h, expected %h", last_err.syndrome, expected));
    check(
        retired_total[0] == slot && retired_total[1] == slot && tflush_count[0] == 0 &&
          tflush_count[1] == 0 && trap_count[0] == 0,
        "only the pairs ahead of the divergent one retired, nothing trapped");

    // Replay after the recovery flush
    flush_pair(FLUSH_RECOVERY, restart);
    expect_divergence = 1'b0;
    check(arch_pc[0] == restart && arch_pc[1] == restart,
          "both copies restart at the divergent instruction");
    auto_on = 1'b1;
    dispatch_plain_pairs(GROUP_WIDTH, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == slot + GROUP_WIDTH && retired_total[1] == slot + GROUP_WIDTH,
          "the replayed group retired");
  endtask

  task automatic test_pair_divergence();
    divergence_case(DIVERGE_VALUE, 1);
    divergence_case(DIVERGE_NEXT_PC, 2);
    divergence_case(DIVERGE_EXCEPTION, 0);
    divergence_case(DIVERGE_STORE, 1);
  endtask

  task automatic test_pair_interrupt();
    int unsigned seen;
    $display("test: pair interrupt only when both contexts have it pending");
    reset_pair();
    auto_on = 1'b0;
    dispatch_plain_pairs(3, 1'b0);
    irq_cause[0]   = IRQ_M_EXTERNAL;
    irq_cause[1]   = IRQ_M_TIMER;
    irq_pending[0] = 1'b1;
    step(10);
    check(trap_count[0] == 0 && trap_count[1] == 0, "one pending context takes no interrupt");
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_irq[t] = 1'b1;
      expect_irq_epc[t] = model_q[0][0].pc;
    end
    seen = tflush_count[0];
    irq_pending[1] = 1'b1;
    wait_tflush(0, seen);
    irq_pending = '0;
    check(trap_count[0] == 1 && trap_count[1] == 1, "both copies trapped together");
    check(last_trap[0].cause == IRQ_M_EXTERNAL && last_trap[1].cause == IRQ_M_EXTERNAL,
          "both copies take the cause of thread 0");
    flush_pair(FLUSH_THREAD, VECTOR);
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_irq[t] = 1'b0;
      irq_cause[t]  = '0;
    end
    auto_on = 1'b1;

    // An ecall pair traps in both copies
    dispatch_plain_pairs(2, 1'b1);
    begin
      model_instr_t group[$];
      group.push_back(make_pair(FU_SYSTEM, OP_W'(SYS_ECALL), 1'b0));
      group[0].traps = 1'b1;
      dispatch_pairs(group, group);
    end
    seen = tflush_count[1];
    wait_tflush(1, seen);
    check(trap_count[0] == 2 && trap_count[1] == 2 && last_trap[1].cause == CAUSE_W'(EXC_ECALL_M),
          "ecall pair trapped in both copies");
    check(retired_total[0] == 2 && retired_total[1] == 2, "pairs before the ecall retired");
    flush_pair(FLUSH_THREAD, VECTOR);
  endtask

  // Release a held serializing instruction with an interrupt pending, and step until the first
  // flush request. Record whether the head stayed hidden and dispatch closed in every cycle
  // between its retirement and the request.
  task automatic release_with_irq(int t, int unsigned head, bit drop_irq, output bit hidden);
    int unsigned seen;
    int unsigned retired;
    int unsigned n;
    seen = tflush_count[t];
    retired = retired_total[t];
    hidden = 1'b1;
    irq_pending[t] = 1'b1;
    retire_stop[t] = 1'b0;
    n = 0;
    while (tflush_count[t] == seen && n < 200) begin
      step();
      n++;
      if (retired_total[t] != retired && tflush_count[t] == seen) begin
        if (drop_irq) irq_pending[t] = 1'b0;
        // Only the owed entry stays out of the offer, so a group in flight still fits
        if (head_idx[t] != ROB_IDX_W'(head) ||
            int'(free_count[t]) != int'(part_share(t)) - int'(model_count[t]) - 1) begin
          hidden = 1'b0;
        end
      end
    end
    irq_pending[t] = 1'b0;
  endtask

  task automatic test_refetch_interrupt();
    model_instr_t m;
    int unsigned  seen;
    int unsigned  retired;
    bit           hidden;
    $display("test: interrupt in place of the refetch of a serializing instruction");
    do_reset(CFG_SPLIT_PARKED);
    irq_cause[0] = IRQ_M_TIMER;
    dispatch_plain(0, 2, 1'b1);
    wait_drained(0);

    // Hold a CSR access complete at the head with younger instructions behind it
    retire_stop[0] = 1'b1;
    m = make_instr(0, FU_CSR, OP_W'(CSR_RW), 1'b1);
    dispatch_one(0, m);
    dispatch_plain(0, 2, 1'b1);
    step(8);
    wait_head_done(0);
    expect_irq[0] = 1'b1;
    expect_irq_epc[0] = m.pc + 4;
    seen = tflush_count[0];
    retired = retired_total[0];
    release_with_irq(0, model_q[0][0].idx, 1'b0, hidden);
    check(
        tflush_count[0] == seen + 1 && last_tflush[0].reason == TFLUSH_TRAP &&
          last_trap[0].is_interrupt && last_trap[0].epc == m.pc + 4 &&
          retired_total[0] == retired + 1,
        "csr access retires and the interrupt replaces its refetch");
    check(hidden, "head hidden and the owed entry kept from dispatch until the interrupt");
    answer_tflush(0);
    expect_irq[0] = 1'b0;

    // Fall back to the refetch when the interrupt is gone in the next cycle
    retire_stop[0] = 1'b1;
    m = make_instr(0, FU_CSR, OP_W'(CSR_RW), 1'b1);
    dispatch_one(0, m);
    dispatch_plain(0, 1, 1'b1);
    step(8);
    wait_head_done(0);
    seen = tflush_count[0];
    retired = retired_total[0];
    release_with_irq(0, model_q[0][0].idx, 1'b1, hidden);
    check(
        tflush_count[0] == seen + 1 && last_tflush[0].reason == TFLUSH_REFETCH &&
          last_tflush[0].target == m.pc + 4 && trap_count[0] == 1 &&
          retired_total[0] == retired + 1,
        "csr access refetches when the interrupt is no longer pending");
    check(hidden, "head hidden and the owed entry kept from dispatch until the refetch");
    answer_tflush(0);

    // Take it at a fence in the cycle of its retirement
    retire_stop[0] = 1'b1;
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_FENCE), 1'b0);
    dispatch_one(0, m);
    dispatch_plain(0, 2, 1'b1);
    step(8);
    expect_irq[0] = 1'b1;
    expect_irq_epc[0] = m.pc + 4;
    seen = tflush_count[0];
    retired = retired_total[0];
    release_with_irq(0, model_q[0][0].idx, 1'b0, hidden);
    check(
        tflush_count[0] == seen + 1 && last_tflush[0].reason == TFLUSH_TRAP &&
          last_trap[0].is_interrupt && last_trap[0].epc == m.pc + 4 &&
          retired_total[0] == retired + 1,
        "fence retires and the interrupt replaces its refetch");
    answer_tflush(0);

    // Take it at an mret, at the address mret returns to
    retire_stop[0] = 1'b1;
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_MRET), 1'b0);
    dispatch_one(0, m);
    dispatch_plain(0, 2, 1'b1);
    step(8);
    expect_irq_epc[0] = MEPC;
    seen = tflush_count[0];
    retired = retired_total[0];
    release_with_irq(0, model_q[0][0].idx, 1'b0, hidden);
    check(
        tflush_count[0] == seen + 1 && last_tflush[0].reason == TFLUSH_TRAP &&
          last_trap[0].is_interrupt && last_trap[0].epc == MEPC && mret_count[0] == 1 &&
          retired_total[0] == retired + 1,
        "mret retires and the interrupt replaces its flush to mepc");
    check(hidden, "head hidden and the owed entry kept from dispatch until the interrupt");
    answer_tflush(0);
    expect_irq[0] = 1'b0;
    irq_cause[0]  = '0;
  endtask

  // Take an interrupt in threads that hold nothing, as while a refetch misses
  task automatic test_empty_interrupt();
    int unsigned seen;
    int unsigned retired;
    $display("test: interrupt in a thread that holds nothing");
    do_reset(CFG_SPLIT_PARKED);
    dispatch_plain(0, 3, 1'b1);
    wait_drained(0);
    irq_cause[0] = IRQ_M_TIMER;
    expect_irq[0] = 1'b1;
    expect_irq_epc[0] = arch_pc[0];
    seen = tflush_count[0];
    retired = retired_total[0];
    irq_pending[0] = 1'b1;
    wait_tflush(0, seen);
    irq_pending[0] = 1'b0;
    check(
        tflush_count[0] == seen + 1 && last_tflush[0].reason == TFLUSH_TRAP &&
          last_trap[0].is_interrupt && last_trap[0].epc == expect_irq_epc[0] &&
          retired_total[0] == retired,
        "empty thread takes the interrupt at its architectural PC");
    answer_tflush(0);
    expect_irq[0] = 1'b0;
    irq_cause[0]  = '0;

    // Take it in a pair only once both copies are empty
    reset_pair();
    dispatch_plain_pairs(2, 1'b1);
    wait_drained(0);
    wait_drained(1);
    for (int t = 0; t < NUM_THREADS; t++) begin
      irq_cause[t] = IRQ_M_EXTERNAL;
      expect_irq[t] = 1'b1;
      expect_irq_epc[t] = arch_pc[t];
    end
    seen = tflush_count[0];
    irq_pending = '1;
    wait_tflush(0, seen);
    irq_pending = '0;
    check(
        trap_count[0] == trap_count[1] && last_trap[0].is_interrupt && last_trap[1].is_interrupt &&
          last_trap[0].epc == last_trap[1].epc && last_trap[0].epc == expect_irq_epc[0],
        "both empty copies take the interrupt at one PC");
    answer_tflush(0);
    answer_tflush(1);
    expect_irq = '{default: 1'b0};
    irq_cause = '0;
  endtask

  task automatic test_pair_refetch_interrupt();
    model_instr_t group[$];
    int unsigned  seen;
    $display("test: pair interrupt in place of the refetch of a csr access");
    reset_pair();
    dispatch_plain_pairs(2, 1'b1);
    wait_drained(0);
    retire_stop = '1;
    group.push_back(make_pair(FU_CSR, OP_W'(CSR_RW), 1'b1));
    group.push_back(make_pair(FU_ALU, OP_W'(ALU_ADD), 1'b1));
    dispatch_pairs(group, group);
    step(8);
    wait_head_done(0);
    wait_head_done(1);
    irq_cause[0] = IRQ_M_EXTERNAL;
    irq_cause[1] = IRQ_M_EXTERNAL;
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_irq[t] = 1'b1;
      expect_irq_epc[t] = group[0].pc + 4;
    end
    seen = tflush_count[0];
    irq_pending = '1;
    retire_stop = '0;
    wait_tflush(0, seen);
    irq_pending = '0;
    check(retired_total[0] == 3 && retired_total[1] == 3, "both copies retired the csr access");
    check(
        trap_count[0] == 1 && trap_count[1] == 1 && last_trap[0].epc == group[0].pc + 4 &&
          last_trap[1].epc == group[0].pc + 4 && last_tflush[1].reason == TFLUSH_TRAP,
        "both copies take the interrupt after it, without a refetch");
    flush_pair(FLUSH_THREAD, VECTOR);
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_irq[t] = 1'b0;
      irq_cause[t]  = '0;
    end
  endtask

  task automatic test_pair_refetch();
    model_instr_t load;
    model_instr_t again[$];
    int unsigned  seen;
    $display("test: refetch mark on one copy flushes that copy only");
    reset_pair();
    auto_on = 1'b0;
    dispatch_plain_pairs(2, 1'b0);
    load = make_pair(FU_LOAD, '0, 1'b0);
    begin
      model_instr_t group[$];
      group.push_back(load);
      dispatch_pairs(group, group);
    end
    dispatch_plain_pairs(3, 1'b0);
    retire_stop = '1;
    refetch.valid = 1'b1;
    refetch.thread = 1'b1;
    refetch.rob_idx = ROB_IDX_W'(model_q[1][2].idx);
    model_q[1][2].marked = 1'b1;
    model_q[1][2].traps = 1'b1;
    step();
    refetch = '0;
    complete_copy(0, 0, 5);
    complete_copy(1, 0, 5);
    seen = tflush_count[0];
    retire_stop = '0;
    wait_tflush(1, tflush_count[1]);
    step(5);
    check(last_tflush[1].reason == TFLUSH_REFETCH && last_tflush[1].target == load.pc,
          "the marked copy refetches at the load");
    check(tflush_count[0] == seen && retired_total[0] == 2 && retired_total[1] == 2,
          "the other copy waits at the load");
    check(err_count == 0, "no divergence for a mark on one copy");

    // Dispatch the copy again from the load
    for (int i = 0; i < model_q[0].size(); i++) begin
      model_instr_t m;
      m = model_q[0][i];
      m.completed = 1'b0;
      m.auto_complete = 1'b1;
      again.push_back(m);
    end
    answer_tflush(1);
    check(arch_pc[1] == load.pc, "the marked copy restarts at the load");
    auto_on = 1'b1;
    while (again.size() != 0) begin
      model_instr_t group[$];
      for (int k = 0; k < GROUP_WIDTH && again.size() != 0; k++) group.push_back(again.pop_front());
      dispatch_group(1, group);
    end
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 6 && retired_total[1] == 6, "the pairs retired after the refetch");
    check(err_count == 0, "no error after the refetch");
  endtask

  task automatic test_pair_refetch_irq();
    model_instr_t group[$];
    model_instr_t again[$];
    int unsigned  seen;
    $display("test: a pending interrupt waits while one copy refetches");
    reset_pair();
    auto_on = 1'b0;
    group.push_back(make_pair(FU_LOAD, '0, 1'b0));
    group.push_back(make_pair(FU_ALU, OP_W'(ALU_ADD), 1'b0));
    dispatch_pairs(group, group);
    retire_stop = '1;
    refetch.valid = 1'b1;
    refetch.thread = 1'b0;
    refetch.rob_idx = ROB_IDX_W'(model_q[0][0].idx);
    model_q[0][0].marked = 1'b1;
    model_q[0][0].traps = 1'b1;
    step();
    refetch = '0;
    complete_copy(0, 0, 1);
    complete_copy(1, 0, 1);
    step(2);
    seen = tflush_count[0];
    // Hold the load pair with a pending mark too, so that the unmarked copy sees an
    // interrupt at an unfinished head
    irq_cause[0] = IRQ_M_SOFTWARE;
    irq_pending = '1;
    mark_pending[1] = 1'b1;
    retire_stop = '0;
    wait_tflush(0, seen);
    irq_pending = '0;
    mark_pending[1] = 1'b0;
    step(3);
    check(
        last_tflush[0].reason == TFLUSH_REFETCH && tflush_count[1] == 0 && trap_count[0] == 0 &&
          trap_count[1] == 0,
        "the marked copy refetches and neither copy takes the interrupt");
    for (int i = 0; i < model_q[1].size(); i++) begin
      model_instr_t m;
      m = model_q[1][i];
      m.completed = 1'b0;
      m.auto_complete = 1'b1;
      again.push_back(m);
    end
    answer_tflush(0);
    auto_on = 1'b1;
    dispatch_group(0, again);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 2 && retired_total[1] == 2, "the pairs retired after the refetch");
    irq_cause[0] = '0;
  endtask

  // Dispatch plain, load, plain and hold them complete at the head
  task automatic load_at_head(bit pair);
    model_instr_t group[$];
    group.push_back(pair ? make_pair(FU_ALU, OP_W'(ALU_ADD), 1'b0) : make_instr(
                    0, FU_ALU, OP_W'(ALU_ADD), 1'b0));
    group.push_back(pair ? make_pair(FU_LOAD, '0, 1'b0) : make_instr(0, FU_LOAD, '0, 1'b0));
    group.push_back(pair ? make_pair(FU_ALU, OP_W'(ALU_ADD), 1'b0) : make_instr(
                    0, FU_ALU, OP_W'(ALU_ADD), 1'b0));
    if (pair) dispatch_pairs(group, group);
    else dispatch_group(0, group);
    retire_stop = '1;
    complete_copy(0, 0, GROUP_WIDTH - 1);
    if (pair) complete_copy(1, 0, GROUP_WIDTH - 1);
    step(2);
  endtask

  task automatic test_mark_gate();
    int unsigned base_count;
    $display("test: loads wait for pending ordering marks");
    gate_violations = 0;
    do_reset(CFG_SPLIT_PARKED);
    auto_on = 1'b0;

    // Mark pending while the load is at the head
    load_at_head(1'b0);
    mark_pending[0] = 1'b1;
    retire_stop = '0;
    step(10);
    check(retired_total[0] == 1, "the load waits while a mark is pending");
    mark_pending[0] = 1'b0;
    wait_drained(0);
    check(retired_total[0] == 3, "the load retired after the mark left");

    // Mark pending only in the read cycle of the retiring group
    base_count = retired_total[0];
    load_at_head(1'b0);
    mark_pending[0] = 1'b1;
    step();
    mark_pending[0] = 1'b0;
    retire_stop = '0;
    wait_drained(0);
    check(retired_total[0] == base_count + 3, "the group retired after a one-cycle mark");

    // A mark of either copy holds a load pair
    reset_pair();
    load_at_head(1'b1);
    mark_pending[1] = 1'b1;
    retire_stop = '0;
    step(10);
    check(retired_total[0] == 1 && retired_total[1] == 1, "a mark of one copy holds the load pair");
    mark_pending[1] = 1'b0;
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 3 && retired_total[1] == 3, "the load pair retired after the mark");
    check(gate_violations == 0, "no load retired under a pending mark");
    auto_on = 1'b1;
  endtask

  task automatic test_pair_wfi();
    model_instr_t group[$];
    $display("test: a wfi pair waits together");
    reset_pair();
    group.push_back(make_pair(FU_SYSTEM, OP_W'(SYS_WFI), 1'b0));
    dispatch_pairs(group, group);
    dispatch_plain_pairs(2, 1'b1);
    step(10);
    check(wfi_wait == '1 && retired_total[0] == 0, "both copies wait in wfi");
    wfi_wake[0] = 1'b1;
    step(6);
    check(retired_total[0] == 0 && retired_total[1] == 0, "a wake of one context does not end it");
    wfi_wake[1] = 1'b1;
    step(3);
    wfi_wake = '0;
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 3 && retired_total[1] == 3 && wfi_wait == '0,
          "the wfi pair retired after both woke");
  endtask

  task automatic test_pair_config_change();
    int unsigned pair_cycles;
    $display("test: configuration changes into and out of redundant mode");
    do_reset(CFG_SPLIT_BOTH);
    dispatch_plain(0, 7, 1'b1);
    dispatch_plain(1, 5, 1'b1);
    wait_drained(0);
    wait_drained(1);

    // Resume both copies at thread 0's PC, as the controller does after the switch
    cfg = CFG_REDUNDANT;
    for (int t = 0; t < NUM_THREADS; t++) model_tail[t] = part_base(t);
    step();
    check(
        free_count[0] == ROB_ENTRIES / 2 && free_count[1] == ROB_ENTRIES / 2 &&
          alloc_idx[0][0] == '0 && alloc_idx[1][0] == ROB_IDX_W'(ROB_ENTRIES / 2),
        "redundant partitions restart at their bases");
    flush_pair(FLUSH_THREAD, next_pc_model[0]);
    dispatch_plain_pairs(12, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 19 && retired_total[1] == 17, "pairs retired after the switch");

    pair_cycles = both_retire_cycles;
    cfg = CFG_SPLIT_BOTH;
    for (int t = 0; t < NUM_THREADS; t++) model_tail[t] = part_base(t);
    step();
    do_flush(1, FLUSH_THREAD, 0, 64'h3_0000);
    dispatch_plain(0, 6, 1'b1);
    dispatch_plain(1, 6, 1'b1);
    wait_drained(0);
    wait_drained(1);
    check(retired_total[0] == 25 && retired_total[1] == 23 && both_retire_cycles == pair_cycles,
          "split mode retires one thread per cycle again");
  endtask

  // Random pair traffic: both copies take one instruction stream, each at its own pace
  model_instr_t pair_stream[$];
  int unsigned stream_popped;
  logic [XLEN-1:0] stream_pc;

  // Drop stream entries that both copies retired
  task automatic sync_stream();
    while (retired_total[0] > stream_popped && retired_total[1] > stream_popped &&
           pair_stream.size() != 0) begin
      void'(pair_stream.pop_front());
      stream_popped++;
    end
  endtask

  function automatic model_instr_t stream_instr();
    model_instr_t m;
    int kind;
    next_pc_model[0] = stream_pc;
    m = make_instr(0, FU_ALU, OP_W'(ALU_ADD), 1'b1);
    stream_pc = m.next_pc;
    kind = $urandom_range(0, 99);
    if (kind < 15) begin
      m.fu = FU_STORE;
      m.is_store = 1'b1;
      m.store_addr = {$urandom(), $urandom()};
      m.store_data = {$urandom(), $urandom()};
    end else if (kind < 35) begin
      m.fu = FU_LOAD;
    end else if (kind < 37) begin
      m.exc   = 1'b1;
      m.cause = EXC_LOAD_MISALIGNED;
    end
    return m;
  endfunction

  // Dispatch the next stream entries into one copy
  task automatic dispatch_stream(int t);
    model_instr_t group[$];
    int size;
    sync_stream();
    size = $urandom_range(1, GROUP_WIDTH);
    if (int'(free_count[t]) < size) return;
    for (int k = 0; k < size; k++) begin
      int unsigned  pos;
      model_instr_t m;
      pos = model_q[t].size() + k;
      while (pair_stream.size() <= pos) pair_stream.push_back(stream_instr());
      m = pair_stream[pos];
      m.completed = 1'b0;
      m.marked = 1'b0;
      m.traps = m.exc;
      group.push_back(m);
    end
    dispatch_group(t, group);
  endtask

  // Act as the flush controller for pair traps and one-copy refetches
  task automatic answer_pair_requests(ref int unsigned answered[NUM_THREADS]);
    bit fresh[NUM_THREADS];
    int unsigned seen[NUM_THREADS];
    // Mark answered only what is seen now, because the other copy can raise its own request
    // while this one's flush is applied
    for (int t = 0; t < NUM_THREADS; t++) begin
      seen[t]  = tflush_count[t];
      fresh[t] = seen[t] != answered[t];
    end
    if (fresh[0] && fresh[1] && last_tflush[0].reason == TFLUSH_TRAP &&
        last_tflush[1].reason == TFLUSH_TRAP) begin
      flush_pair(FLUSH_THREAD, VECTOR);
      pair_stream.delete();
      stream_popped = retired_total[0];
      stream_pc = VECTOR;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!fresh[t]) continue;
        check(
            last_tflush[t].reason == TFLUSH_REFETCH && model_q[t].size() != 0 &&
              model_q[t][0].marked && last_tflush[t].target == model_q[t][0].pc,
            "a one-copy flush request is the refetch of a marked load");
        answer_tflush(t);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) answered[t] = seen[t];
  endtask

  task automatic test_pair_random();
    int unsigned answered  [NUM_THREADS];
    int unsigned refetches;
    $display("test: random pair traffic with one-copy marks, pair traps and stops");
    reset_pair();
    pair_stream.delete();
    stream_popped = 0;
    stream_pc = next_pc_model[0];
    refetches = 0;
    answered = '{default: 0};
    for (int n = 0; n < 3000; n++) begin
      int t;
      int action;
      t = $urandom_range(0, NUM_THREADS - 1);
      answer_pair_requests(answered);
      action = $urandom_range(0, 99);
      if (action < 60) begin
        dispatch_stream(t);
      end else if (action < 64) begin
        int loads[$];
        bit older_open;
        // Mark a load of one copy behind an incomplete entry of that copy
        older_open = 1'b0;
        for (int i = 0; i < model_q[t].size(); i++) begin
          if (model_q[t][i].fu == FU_LOAD && older_open && !model_q[t][i].exc) loads.push_back(i);
          if (!model_q[t][i].completed) older_open = 1'b1;
        end
        if (loads.size() != 0) begin
          int i;
          i = loads[$urandom_range(0, loads.size()-1)];
          refetch.valid = 1'b1;
          refetch.thread = t[0];
          refetch.rob_idx = ROB_IDX_W'(model_q[t][i].idx);
          model_q[t][i].marked = 1'b1;
          model_q[t][i].traps = 1'b1;
          refetches++;
          step();
          refetch = '0;
        end
      end else if (action < 67) begin
        retire_stop[t] = 1'b1;
        step($urandom_range(1, 4));
        retire_stop[t] = 1'b0;
      end else if (action < 70) begin
        mark_pending[t] = 1'b1;
        step($urandom_range(1, 3));
        mark_pending[t] = 1'b0;
      end else begin
        step();
      end
    end

    // Let both copies catch up and drain
    for (int n = 0; n < 300; n++) begin
      answer_pair_requests(answered);
      sync_stream();
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (model_q[t].size() < model_q[1-t].size()) dispatch_stream(t);
      end
      step();
    end
    wait_drained(0);
    wait_drained(1);
    $display("random pairs: %0d retired, %0d pair traps, %0d marks", retired_total[0],
             trap_count[0], refetches);
    check(retired_total[0] > 1000 && retired_total[0] == retired_total[1],
          "random pair traffic retired equally in both copies");
    check(trap_count[0] == trap_count[1] && trap_count[0] > 0, "pair traps taken in both copies");
    check(err_count == 0, "no error in random pair traffic");
  endtask


  // Run wfi in U mode, whose legality the CSR unit gives from mstatus.TW
  task automatic test_user_wfi();
    model_instr_t m;
    int unsigned  seen;
    $display("test: wfi in U mode follows the CSR unit's legality");
    do_reset(CFG_SPLIT_PARKED);
    priv[0] = PRIV_U;
    dispatch_plain(0, 2, 1'b1);
    wait_drained(0);

    // Trap when TW is set
    wfi_legal[0] = 1'b0;
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_WFI), 1'b0);
    m.traps = 1'b1;
    dispatch_one(0, m);
    seen = tflush_count[0];
    wait_tflush(0, seen);
    check(
        trap_count[0] == 1 && last_trap[0].cause == CAUSE_W'(EXC_ILLEGAL) &&
          last_trap[0].epc == m.pc && !wfi_wait[0] &&
          last_trap[0].tval == XLEN'(32'h0000_0013 | (32'(m.rd) << 7)),
        "wfi in U mode with TW set is illegal");
    answer_tflush(0);

    // Wait at the head, as in M mode, when TW is clear
    wfi_legal[0] = 1'b1;
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_WFI), 1'b0);
    dispatch_one(0, m);
    dispatch_plain(0, 2, 1'b1);
    step(20);
    check(wfi_wait[0] && model_q[0].size() == 3, "wfi in U mode with TW clear waits at the head");
    wfi_wake[0] = 1'b1;
    step(3);
    wfi_wake[0] = 1'b0;
    wait_drained(0);
    check(!wfi_wait[0] && trap_count[0] == 1, "wfi in U mode retired after wake");

    // Take the interrupt after a U-mode wfi that it wakes
    m = make_instr(0, FU_SYSTEM, OP_W'(SYS_WFI), 1'b0);
    dispatch_one(0, m);
    step(5);
    expect_irq[0] = 1'b1;
    expect_irq_epc[0] = m.pc + 4;
    irq_cause[0] = IRQ_M_TIMER;
    irq_pending[0] = 1'b1;
    wfi_wake[0] = 1'b1;
    seen = tflush_count[0];
    wait_tflush(0, seen);
    irq_pending[0] = 1'b0;
    wfi_wake[0] = 1'b0;
    check(last_trap[0].is_interrupt && last_trap[0].epc == m.pc + 4 && model_q[0].size() == 0,
          "U-mode wfi retired and the interrupt taken after it");
    answer_tflush(0);
    expect_irq[0] = 1'b0;
    priv[0] = PRIV_M;
  endtask

  // Raise an interrupt in the cycle in which the load at the head is performed, as a device load
  // is, and expect it to wait until the load has retired
  task automatic performing_case(bit pair);
    model_instr_t group[$];
    logic [NUM_THREADS-1:0] owners;
    int unsigned n;
    int unsigned seen;
    $display("test: interrupt in the cycle a device load is performed, %s",
             pair ? "redundant mode" : "split mode");
    if (pair) begin
      reset_pair();
      dispatch_plain_pairs(2, 1'b1);
      group.push_back(make_pair(FU_LOAD, '0, 1'b0));
      dispatch_pairs(group, group);
    end else begin
      do_reset(CFG_SPLIT_PARKED);
      dispatch_plain(0, 2, 1'b1);
      group.push_back(make_instr(0, FU_LOAD, '0, 1'b0));
      dispatch_group(0, group);
    end
    owners = pair ? 2'b11 : 2'b01;
    n = 0;
    while (retired_total[0] < 2 && n < 200) begin
      step();
      n++;
    end
    step(2);
    check(model_q[0].size() == 1 && model_q[0][0].fu == FU_LOAD, "load at the head");

    // Perform the load in the cycle in which the interrupt appears, then keep it performed
    for (int t = 0; t < NUM_THREADS; t++) begin
      irq_cause[t] = IRQ_M_EXTERNAL;
      expect_irq[t] = owners[t];
      expect_irq_epc[t] = group[0].pc + 4;
    end
    irq_pending = owners;
    performing = owners;
    step();
    performing = '0;
    performed_pending = owners;
    step($urandom_range(2, 8));
    check(trap_count[0] == 0 && trap_count[1] == 0 && tflush_count[0] == 0,
          "no interrupt while the load is performed");

    // Complete each copy in a cycle of its own, and end the access with its retirement
    complete_copy(0, 0, 0);
    if (pair) complete_copy(1, 0, 0);
    n = 0;
    while (retired_total[0] < 3 && n < 200) begin
      step();
      n++;
    end
    check(retired_total[0] == 3 && trap_count[0] == 0, "the performed load retired");
    seen = tflush_count[0];
    performed_pending = '0;
    wait_tflush(0, seen);
    irq_pending = '0;
    check(
        trap_count[0] == 1 && last_trap[0].is_interrupt && last_trap[0].epc == group[0].pc + 4 &&
          (!pair || (trap_count[1] == 1 && last_trap[1].epc == group[0].pc + 4)),
        "interrupt taken after the load");
    if (pair) flush_pair(FLUSH_THREAD, VECTOR);
    else answer_tflush(0);
    expect_irq = '{default: 1'b0};
    irq_cause = '0;
  endtask

  task automatic test_performing_interrupt();
    performing_case(1'b0);
    performing_case(1'b1);
  endtask

  // Lower the interrupt block in the cycle of a broadcast that moves the architectural PC of an
  // empty thread or pair, as the resume of a mode switch does, and expect the interrupt at the
  // new PC
  task automatic moving_pc_case(bit pair);
    logic [XLEN-1:0] target;
    logic [NUM_THREADS-1:0] owners;
    int unsigned seen;
    int unsigned owner;
    $display("test: interrupt pending through a broadcast that moves the PC, %s",
             pair ? "into redundant mode" : "split mode");
    do_reset(CFG_SPLIT_BOTH);
    dispatch_plain(0, 7, 1'b1);
    dispatch_plain(1, 5, 1'b1);
    wait_drained(0);
    wait_drained(1);
    irq_block = '1;
    if (pair) begin
      cfg = CFG_REDUNDANT;
      for (int t = 0; t < NUM_THREADS; t++) model_tail[t] = part_base(t);
      target = arch_pc[0];
      owners = 2'b11;
    end else begin
      target = 64'h3_0000;
      owners = 2'b10;
    end
    owner = pair ? 0 : 1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      irq_cause[t] = IRQ_M_TIMER;
      expect_irq[t] = owners[t];
      expect_irq_epc[t] = target;
    end
    irq_pending = owners;
    step(3);
    check(trap_count[0] == 0 && trap_count[1] == 0, "no interrupt while blocked");
    seen = tflush_count[owner];
    irq_block = '0;
    if (pair) flush_pair(FLUSH_THREAD, target);
    else do_flush(1, FLUSH_THREAD, 0, target);
    wait_tflush(owner, seen);
    irq_pending = '0;
    check(
        trap_count[owner] == 1 && last_trap[owner].is_interrupt && last_trap[owner].epc == target &&
          (!pair || (trap_count[1] == 1 && last_trap[1].epc == target)),
        "interrupt taken at the PC of the broadcast");
    if (pair) flush_pair(FLUSH_THREAD, VECTOR);
    else answer_tflush(1);
    expect_irq = '{default: 1'b0};
    irq_cause = '0;
  endtask

  task automatic test_moving_pc_interrupt();
    moving_pc_case(1'b0);
    moving_pc_case(1'b1);
  endtask

  // Take a pair's interrupt while only one copy of the head is complete
  task automatic test_pair_incomplete_interrupt();
    int unsigned seen;
    int unsigned raised;
    for (int complete = 0; complete < NUM_THREADS; complete++) begin
      $display("test: pair interrupt with only copy %0d of the head complete", complete);
      reset_pair();
      auto_on = 1'b0;
      dispatch_plain_pairs(3, 1'b0);
      complete_copy(complete, 0, 2);
      step(4);
      check(retired_total[0] == 0 && retired_total[1] == 0, "nothing retires from one copy");
      for (int t = 0; t < NUM_THREADS; t++) begin
        irq_cause[t] = IRQ_M_TIMER;
        expect_irq[t] = 1'b1;
        expect_irq_epc[t] = model_q[0][0].pc;
      end
      seen = tflush_count[0];
      raised = cycle;
      irq_pending = '1;
      wait_tflush(0, seen);
      irq_pending = '0;
      check(
          trap_count[0] == 1 && trap_count[1] == 1 && last_trap[0].epc == last_trap[1].epc &&
            last_trap[0].cause == last_trap[1].cause && retired_total[0] == 0 &&
            retired_total[1] == 0 && cycle - raised <= 3,
          "both copies take the interrupt at the head at once");
      flush_pair(FLUSH_THREAD, VECTOR);
      expect_irq = '{default: 1'b0};
      irq_cause = '0;
      auto_on = 1'b1;
    end
  endtask

  // Run two device loads back to back with an interrupt pending from the first one's access. The
  // load/store unit model performs the second load in the first cycle in which the head names it,
  // which is as early as any unit can. The interrupt must come between the two loads, and a
  // masked one must cost no refetch.
  task automatic device_run_case(bit pair, bit masked);
    model_instr_t group[$];
    logic [NUM_THREADS-1:0] owners;
    int unsigned second_idx[NUM_THREADS];
    int unsigned n;
    int unsigned seen;
    int unsigned retired_at;
    int unsigned trap_at;
    bit second_performed;
    bit at_second;
    $display("test: interrupt between two device loads, %s%s", pair ? "redundant mode" : "split mode",
             masked ? ", interrupts masked" : "");

    // Queue two loads with plain instructions behind them
    if (pair) begin
      reset_pair();
      dispatch_plain_pairs(2, 1'b1);
      group.push_back(make_pair(FU_LOAD, '0, 1'b0));
      group.push_back(make_pair(FU_LOAD, '0, 1'b0));
      dispatch_pairs(group, group);
      dispatch_plain_pairs(2, 1'b1);
    end else begin
      do_reset(CFG_SPLIT_PARKED);
      dispatch_plain(0, 2, 1'b1);
      group.push_back(make_instr(0, FU_LOAD, '0, 1'b0));
      group.push_back(make_instr(0, FU_LOAD, '0, 1'b0));
      dispatch_group(0, group);
      dispatch_plain(0, 2, 1'b1);
    end
    owners = pair ? 2'b11 : 2'b01;
    n = 0;
    while (retired_total[0] < 2 && n < 200) begin
      step();
      n++;
    end
    step(2);
    check(model_q[0].size() == 4 && model_q[0][0].fu == FU_LOAD, "first load at the head");
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (owners[t]) second_idx[t] = model_q[t][1].idx;
    end

    // Perform the first load with the interrupt pending, or with it held by mstatus.MIE alone
    for (int t = 0; t < NUM_THREADS; t++) begin
      irq_cause[t] = IRQ_M_EXTERNAL;
      expect_irq[t] = owners[t] && !masked;
      expect_irq_epc[t] = group[1].pc;
    end
    if (masked) wfi_wake = owners;
    else irq_pending = owners;
    performing = owners;
    step();
    performing = '0;
    performed_pending = owners;
    step($urandom_range(2, 6));
    seen = tflush_count[0];
    complete_copy(0, 0, 0);
    if (pair) complete_copy(1, 0, 0);
    n = 0;
    while (retired_total[0] < 3 && n < 200) begin
      step();
      n++;
    end
    retired_at = cycle;
    check(retired_total[0] == 3 && tflush_count[0] == seen, "the first load retired on its own");

    // End the first access, and perform the second once the head names it
    performed_pending = '0;
    second_performed = 1'b0;
    trap_at = 0;
    n = 0;
    while (tflush_count[0] == seen && n < 24) begin
      at_second = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (owners[t] && head_idx[t] != ROB_IDX_W'(second_idx[t])) at_second = 1'b0;
      end
      if (second_performed) begin
        performing = '0;
        performed_pending = owners;
      end else if (at_second) begin
        performing = owners;
        second_performed = 1'b1;
      end
      step();
      n++;
    end
    performing = '0;
    if (tflush_count[0] != seen) trap_at = cycle;

    if (masked) begin
      check(second_performed && tflush_count[0] == seen && trap_count[0] == 0,
            "a masked interrupt leaves the run of loads alone");
      complete_copy(0, 0, 0);
      if (pair) complete_copy(1, 0, 0);
      n = 0;
      while (retired_total[0] < 4 && n < 200) begin
        step();
        n++;
      end
      performed_pending = '0;
      wfi_wake = '0;
      wait_drained(0);
      if (pair) wait_drained(1);
      check(retired_total[0] == 6 && tflush_count[0] == seen, "the loads retired without a refetch");
    end else begin
      check(
          !second_performed && trap_count[0] == 1 && last_trap[0].is_interrupt &&
            last_trap[0].epc == group[1].pc && trap_at - retired_at <= 2 &&
            (!pair || (trap_count[1] == 1 && last_trap[1].epc == group[1].pc)),
          "interrupt taken between the two loads");
      performed_pending = '0;
      irq_pending = '0;
      if (pair) flush_pair(FLUSH_THREAD, VECTOR);
      else do_flush(0, FLUSH_THREAD, 0, VECTOR);
    end
    expect_irq = '{default: 1'b0};
    irq_cause = '0;
  endtask

  task automatic test_device_run_interrupt();
    device_run_case(1'b0, 1'b0);
    device_run_case(1'b1, 1'b0);
    device_run_case(1'b0, 1'b1);
    device_run_case(1'b1, 1'b1);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    monitor_errors = 0;
    gate_violations = 0;
    pair_violations = 0;
    expect_divergence = 1'b0;
    mark_pending = '0;
    mark_pending_q = '0;
    cfg = CFG_SPLIT_PARKED;
    idle_inputs();
    complete_manual = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      trap_vector[t] = VECTOR;
      mepc[t] = MEPC;
      priv[t] = PRIV_M;
      wfi_legal[t] = 1'b1;
      irq_pending[t] = 1'b0;
      irq_cause[t] = '0;
      wfi_wake[t] = 1'b0;
      sq_drained[t] = 1'b1;
      performed_pending[t] = 1'b0;
      performing[t] = 1'b0;
      pair_wait[t] = 1'b0;
      flush_keep[t] = 1'b0;
      retire_stop[t] = 1'b0;
      irq_block[t] = 1'b0;
    end
    test_in_order();
    test_back_to_back();
    test_two_threads();
    test_exception();
    test_system();
    test_branch_kill();
    test_thread_flush();
    test_parity();
    test_wrong_pc();
    test_head_errors();
    test_amo_interrupt();
    test_refetch_interrupt();
    test_stores_and_refetch();
    test_random();
    test_config_change();
    test_reset_traffic();
    test_mark_gate();
    test_pair_back_to_back();
    test_pair_wait();
    test_pair_divergence();
    test_pair_interrupt();
    test_pair_refetch();
    test_pair_refetch_irq();
    test_pair_refetch_interrupt();
    test_empty_interrupt();
    test_pair_wfi();
    test_pair_random();
    test_pair_config_change();
    test_kept_access();
    test_user_wfi();
    test_performing_interrupt();
    test_moving_pc_interrupt();
    test_pair_incomplete_interrupt();
    test_device_run_interrupt();
    test_head_words_agree();
    check(pair_violations == 0, $sformatf("%0d pair rule violations", pair_violations));
    check(monitor_errors == 0, $sformatf("monitor found %0d mismatches", monitor_errors));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("rob unit test failed");
    $finish;
  end

  initial begin
    #(CLK_PERIOD * 200000);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("timeout");
    $finish;
  end

endmodule
