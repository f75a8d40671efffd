// Issue queue testbench

module tb_issue_queue;
  import bsm_pkg::*;

  localparam int unsigned MAX_OPS = 1 << ROB_IDX_W;
  localparam int unsigned PHASE_OPS = 70;
  localparam int unsigned FIRST_EXTERNAL = 80;
  localparam int unsigned NUM_EXTERNAL = 36;
  localparam int unsigned FIRST_CONSTANT = FIRST_EXTERNAL + NUM_EXTERNAL;
  localparam int unsigned PHASE_TIMEOUT = 4000;
  localparam int unsigned DIV_WAKE_DELAY = 12;
  localparam int unsigned BUS_EXTERNAL = 1;
  localparam int unsigned BUS_QUEUE_B = 2;
  localparam int unsigned BUS_QUEUE_B_DELAYED = 3;
  localparam int unsigned BUS_MULDIV = 4;
  localparam int unsigned BUS_LSU = 5;

  logic                                             clk;
  logic                                             rst_n;
  iq_write_t     [  GROUP_WIDTH-1:0]                write;
  logic          [  NUM_THREADS-1:0][ IQ_CNT_W-1:0] count;
  wakeup_t       [   NUM_WAKEUP-1:0]                wakeup;
  wakeup_t       [   NUM_WAKEUP-1:0]                wakeup_tb;
  load_confirm_t                                    confirm;
  wakeup_t       [NUM_IQ_WAKEUP-1:0]                wakeup_out;
  issue_t        [              1:0]                issue;
  logic          [              1:0]                cancel;
  logic                                             mul_ready;
  logic                                             div_ready;
  flush_t        [  NUM_THREADS-1:0]                flush;
  br_clear_t     [              1:0]                br_clear;
  logic          [  NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_head;
  logic          [  NUM_THREADS-1:0]                sq_drained;
  err_t                                             err;

  // Memory queue, for the load/store port gating
  iq_write_t     [  GROUP_WIDTH-1:0]                write_m;
  logic          [  NUM_THREADS-1:0][ IQ_CNT_W-1:0] count_m;
  wakeup_t       [NUM_IQ_WAKEUP-1:0]                wakeup_out_m;
  issue_t        [              1:0]                issue_m;
  logic          [              1:0]                cancel_m;
  logic                                             lsu_ready;
  err_t                                             err_m;

  int unsigned                                      passed;
  int unsigned                                      failed;
  int unsigned                                      errors;
  int                                               cycle;
  int unsigned                                      seed;
  logic                                             model_on;
  logic          [   IQ_ENTRIES-1:0]                flipped;

  bsm_issue_queue #(
      .QUEUE(IQ_B)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (CFG_SPLIT_BOTH),
      .write_i       (write),
      .count_o       (count),
      .wakeup_i      (wakeup),
      .load_confirm_i(confirm),
      .wakeup_o      (wakeup_out),
      .issue_o       (issue),
      .cancel_o      (cancel),
      .port0_ready_i (1'b1),
      .mul_ready_i   (mul_ready),
      .div_ready_i   (div_ready),
      .flush_i       ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .br_clear_i    ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .rob_head_i    (rob_head),
      .sq_drained_i  (sq_drained),
      .err_o         (err)
  );

  bsm_issue_queue #(
      .QUEUE(IQ_M)
  ) u_dut_m (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (CFG_SPLIT_BOTH),
      .write_i       (write_m),
      .count_o       (count_m),
      .wakeup_i      (wakeup),
      .load_confirm_i(confirm),
      .wakeup_o      (wakeup_out_m),
      .issue_o       (issue_m),
      .cancel_o      (cancel_m),
      .port0_ready_i (lsu_ready),
      .mul_ready_i   (1'b0),
      .div_ready_i   (1'b0),
      .flush_i       ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .br_clear_i    ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .rob_head_i    (rob_head),
      .sq_drained_i  (sq_drained),
      .err_o         (err_m)
  );

  // Queue B's own broadcasts return on its buses, as in the core
  always_comb begin
    wakeup = wakeup_tb;
    wakeup[BUS_QUEUE_B] = wakeup_out[0];
    wakeup[BUS_QUEUE_B_DELAYED] = wakeup_out[1];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model of queue B
  typedef struct {
    logic        valid;
    logic        inflight;
    logic        done;
    logic        killed;
    int          seq;
    int          write_cycle;
    int          issue_cycle;
    iq_payload_t payload;
  } op_t;

  op_t      ops               [    MAX_OPS];
  int       firm_cycle        [  NUM_PREGS];
  int       spec_cycle        [  NUM_PREGS];
  int       next_seq;
  int       expect_rf         [          2];
  logic     expect_rf_spec    [          2];
  int       expect_ex         [          2];
  logic     div_selected_last;
  logic     csr_selected_last;
  int       expect_csr_ex;
  br_mask_t csr_ex_mask;
  int       head_last         [NUM_THREADS];
  int       sched_wake        [int];
  int       sched_confirm_preg[int];
  logic     sched_confirm_hit [int];
  logic     external_pending  [  NUM_PREGS];
  br_mask_t active_mask       [NUM_THREADS];
  int       ckpt_order        [NUM_THREADS] [$];
  int       written_ops;
  int       issued_ops;
  int       killed_ops;
  int       cancels;
  int       hits;
  int       held_last         [NUM_THREADS];

  task automatic check(string what, logic ok);
    if (!ok) begin
      errors++;
      if (errors < 30) $display("  FAIL cycle %0d: %s", cycle, what);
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

  function automatic logic killed_by(flush_t [NUM_THREADS-1:0] f, logic thread, br_mask_t mask);
    if (!f[thread].valid) return 1'b0;
    if (f[thread].kind == FLUSH_BRANCH) return mask[f[thread].ckpt_id];
    return 1'b1;
  endfunction

  function automatic br_mask_t mask_after(br_mask_t mask, logic thread);
    br_mask_t result;
    result = mask;
    for (int port = 0; port < 2; port++) begin
      if (br_clear[port].valid && br_clear[port].thread == thread)
        result[br_clear[port].ckpt_id] = 1'b0;
    end
    return result;
  endfunction

  task automatic idle_inputs();
    write = '0;
    write_m = '0;
    wakeup_tb = '0;
    confirm = '0;
    flush = '0;
    br_clear = '0;
    mul_ready = 1'b1;
    div_ready = 1'b1;
    lsu_ready = 1'b1;
    rob_head = '0;
    sq_drained = '1;
  endtask

  function automatic op_t empty_op();
    op_t op;
    op.valid = 1'b0;
    op.inflight = 1'b0;
    op.done = 1'b0;
    op.killed = 1'b0;
    op.seq = 0;
    op.write_cycle = 0;
    op.issue_cycle = 0;
    op.payload = '0;
    return op;
  endfunction

  task automatic model_reset();
    foreach (ops[index]) ops[index] = empty_op();
    foreach (firm_cycle[index]) begin
      firm_cycle[index] = -1;
      spec_cycle[index] = -10;
      external_pending[index] = 1'b0;
    end
    for (int preg = FIRST_CONSTANT; preg < NUM_PREGS; preg++) firm_cycle[preg] = 0;
    next_seq = 0;
    held_last = '{0, 0};
    expect_rf = '{-1, -1};
    expect_rf_spec = '{1'b0, 1'b0};
    expect_ex = '{-1, -1};
    div_selected_last = 1'b0;
    csr_selected_last = 1'b0;
    expect_csr_ex = -1;
    csr_ex_mask = '0;
    head_last = '{-1, -1};
    sched_wake.delete();
    sched_confirm_preg.delete();
    sched_confirm_hit.delete();
    for (int thread = 0; thread < NUM_THREADS; thread++) begin
      active_mask[thread] = '0;
      ckpt_order[thread].delete();
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Readiness of one source at select cycle s
  function automatic logic src_ok(logic used, logic [PREG_W-1:0] preg, int s);
    if (!used) return 1'b1;
    if (firm_cycle[preg] >= 0 && firm_cycle[preg] < s) return 1'b1;
    return spec_cycle[preg] == s - 1;
  endfunction

  function automatic logic src_spec(logic used, logic [PREG_W-1:0] preg, int s);
    if (!used) return 1'b0;
    if (firm_cycle[preg] >= 0 && firm_cycle[preg] < s) return 1'b0;
    return spec_cycle[preg] == s - 1;
  endfunction

  function automatic logic eligible(int id, int port, int s);
    iq_payload_t payload;
    logic port_ok;
    if (!ops[id].valid || ops[id].inflight || ops[id].write_cycle >= s) return 1'b0;
    payload = ops[id].payload;
    if (!src_ok(payload.rs1_used, payload.prs1, s) || !src_ok(payload.rs2_used, payload.prs2, s))
      return 1'b0;
    // The queue compares the head a cycle before the select
    if (payload.head_only && int'(payload.rob_idx) != head_last[payload.thread]) return 1'b0;
    if (port == 0) port_ok = !(payload.fu inside {FU_MUL, FU_DIV}) && !csr_selected_last;
    else
      port_ok = (payload.fu == FU_MUL && mul_ready) ||
        (payload.fu == FU_DIV && div_ready && !div_selected_last);
    return port_ok;
  endfunction

  // Oldest eligible micro-op of a port, or -1
  function automatic int oldest_eligible(int port, int s);
    int best;
    best = -1;
    for (int id = 0; id < MAX_OPS; id++) begin
      if (eligible(id, port, s) && (best < 0 || ops[id].seq < ops[best].seq)) best = id;
    end
    return best;
  endfunction

  function automatic logic reads_preg(iq_payload_t payload, logic [PREG_W-1:0] preg);
    return (payload.rs1_used && payload.prs1 == preg) || (payload.rs2_used && payload.prs2 == preg);
  endfunction

  // Settle a micro-op that leaves the queue for good
  task automatic retire_op(int id, int delay);
    iq_payload_t payload;
    payload = ops[id].payload;
    ops[id].valid = 1'b0;
    ops[id].inflight = 1'b0;
    ops[id].done = 1'b1;
    issued_ops++;
    if (payload.fu == FU_MUL && payload.rd_used) schedule_wake(payload.prd, cycle + 2 - delay);
    if (payload.fu == FU_DIV && payload.rd_used)
      schedule_wake(payload.prd, cycle + DIV_WAKE_DELAY - delay);
  endtask

  // Check this cycle's outputs and advance the model to the next cycle
  task automatic model_step();
    int selected[2];
    logic selected_spec[2];

    // Speculative issues in execute meet their load confirm
    for (int port = 0; port < 2; port++) begin
      int id;
      id = expect_ex[port];
      if (id < 0) begin
        check($sformatf("port %0d no cancel", port), !cancel[port]);
        if (port == 0 && expect_csr_ex < 0) check("no delayed wakeup", !wakeup_out[1].valid);
      end else begin
        logic live;
        logic hit;
        iq_payload_t payload;
        payload = ops[id].payload;
        live = !killed_by(flush, payload.thread, payload.br_mask);
        hit = confirm.valid && confirm.hit && reads_preg(payload, confirm.preg);
        check($sformatf("speculative issue of rob %0d needs its confirm", id),
              confirm.valid && reads_preg(payload, confirm.preg));
        check($sformatf("port %0d cancel of rob %0d", port, id), cancel[port] == !hit);
        if (port == 0) begin
          logic want;
          want = hit && live && payload.rd_used;
          check("delayed wakeup",
                wakeup_out[1].valid == want && (!want || wakeup_out[1].preg == payload.prd));
        end
        if (hit && live) begin
          retire_op(id, 1);
          hits++;
        end else if (live) begin
          ops[id].inflight = 1'b0;
          cancels++;
        end
      end
    end

    // CSR ops wake their register from execute
    if (expect_csr_ex >= 0) begin
      logic want;
      iq_payload_t payload;
      payload = ops[expect_csr_ex].payload;
      want = payload.rd_used && !killed_by(flush, payload.thread, csr_ex_mask);
      check($sformatf("CSR wakeup of rob %0d in execute", payload.rob_idx),
            wakeup_out[1].valid == want && (!want || wakeup_out[1].preg == payload.prd));
    end

    // Register read of last cycle's selects
    for (int port = 0; port < 2; port++) begin
      int id;
      id = expect_rf[port];
      if (id < 0) begin
        check($sformatf("port %0d idle in register read", port), !issue[port].valid);
      end else begin
        logic live;
        iq_payload_t payload;
        payload = ops[id].payload;
        live = !killed_by(flush, payload.thread, payload.br_mask);
        check($sformatf(
              "port %0d issue valid for rob %0d (got %0d rob %0d)",
              port,
              id,
              issue[port].valid,
              issue[port].payload.rob_idx
              ), issue[port].valid == live);
        if (issue[port].valid) begin
          check("issued payload",
                issue[port].payload.rob_idx == payload.rob_idx &&
                issue[port].payload.prd == payload.prd &&
                issue[port].payload.prs1 == payload.prs1 &&
                issue[port].payload.prs2 == payload.prs2 &&
                issue[port].payload.br_mask == mask_after(
                payload.br_mask, payload.thread));
          ops[id].issue_cycle = cycle;
          if (!expect_rf_spec[port]) retire_op(id, 0);
        end
      end
    end

    // Select of this cycle
    for (int port = 0; port < 2; port++) begin
      selected[port] = oldest_eligible(port, cycle);
      selected_spec[port] = 1'b0;
      if (selected[port] >= 0) begin
        iq_payload_t payload;
        payload = ops[selected[port]].payload;
        selected_spec[port] = src_spec(payload.rs1_used, payload.prs1, cycle) ||
            src_spec(payload.rs2_used, payload.prs2, cycle);
      end
    end
    begin
      logic want;
      int   id;
      id = selected[0];
      want = id >= 0 && !selected_spec[0] && ops[id].payload.rd_used &&
          ops[id].payload.fu != FU_CSR &&
          !killed_by(flush, ops[id].payload.thread, ops[id].payload.br_mask);
      check($sformatf(
            "select wakeup (want %0d rob %0d, got %0d preg %0d)",
            want,
            id,
            wakeup_out[0].valid,
            wakeup_out[0].preg
            ), wakeup_out[0].valid == want && (!want || wakeup_out[0].preg == ops[id].payload.prd));
    end

    // Record wakeups of this cycle for the next one
    for (int bus = 0; bus < NUM_WAKEUP; bus++) begin
      if (wakeup[bus].valid) begin
        if (wakeup[bus].speculative) spec_cycle[wakeup[bus].preg] = cycle;
        else if (firm_cycle[wakeup[bus].preg] < 0) firm_cycle[wakeup[bus].preg] = cycle;
      end
    end
    if (confirm.valid && confirm.hit && firm_cycle[confirm.preg] < 0)
      firm_cycle[confirm.preg] = cycle;

    // Move register read into execute and selects into register read
    expect_csr_ex = -1;
    if (expect_rf[0] >= 0 && !expect_rf_spec[0] && issue[0].valid &&
        ops[expect_rf[0]].payload.fu == FU_CSR) begin
      expect_csr_ex = expect_rf[0];
      csr_ex_mask = mask_after(ops[expect_rf[0]].payload.br_mask, ops[expect_rf[0]].payload.thread);
    end
    for (int port = 0; port < 2; port++) begin
      expect_ex[port] = (expect_rf[port] >= 0 && expect_rf_spec[port] && issue[port].valid) ?
          expect_rf[port] : -1;
      expect_rf[port] = -1;
      expect_rf_spec[port] = 1'b0;
      if (selected[port] >= 0) begin
        int id;
        id = selected[port];
        if (!killed_by(flush, ops[id].payload.thread, ops[id].payload.br_mask)) begin
          expect_rf[port] = id;
          expect_rf_spec[port] = selected_spec[port];
          ops[id].inflight = 1'b1;
        end
      end
    end
    div_selected_last = expect_rf[1] >= 0 && ops[expect_rf[1]].payload.fu == FU_DIV;
    csr_selected_last = expect_rf[0] >= 0 && ops[expect_rf[0]].payload.fu == FU_CSR;
    for (int thread = 0; thread < NUM_THREADS; thread++) head_last[thread] = int'(rob_head[thread]);

    // Kills and releases
    for (int id = 0; id < MAX_OPS; id++) begin
      if (ops[id].valid) begin
        if (killed_by(flush, ops[id].payload.thread, ops[id].payload.br_mask)) begin
          ops[id].valid = 1'b0;
          ops[id].inflight = 1'b0;
          ops[id].killed = 1'b1;
          killed_ops++;
          if (expect_rf[0] == id) expect_rf[0] = -1;
          if (expect_rf[1] == id) expect_rf[1] = -1;
        end else begin
          ops[id].payload.br_mask = mask_after(ops[id].payload.br_mask, ops[id].payload.thread);
        end
      end
    end
  endtask

  // Count check. The count covers the entries held in the previous cycle and
  // the writes of that cycle, so a release shows one cycle late.
  task automatic check_counts();
    int held[NUM_THREADS];
    held = '{0, 0};
    for (int id = 0; id < MAX_OPS; id++) begin
      logic freed;
      freed = (expect_rf[0] == id && !expect_rf_spec[0]) ||
          (expect_rf[1] == id && !expect_rf_spec[1]);
      if (ops[id].valid && !freed) held[ops[id].payload.thread]++;
    end
    for (int thread = 0; thread < NUM_THREADS; thread++) begin
      int expected;
      expected = held_last[thread];
      for (int id = 0; id < MAX_OPS; id++) begin
        if (ops[id].payload.thread == thread && ops[id].write_cycle == cycle - 1 &&
            (ops[id].valid || ops[id].done || ops[id].killed)) begin
          expected++;
        end
      end
      check($sformatf("thread %0d count %0d want %0d", thread, count[thread], expected),
            int'(count[thread]) == expected);
    end
    held_last = held;
  endtask

  function automatic int occupancy();
    int total;
    total = 0;
    for (int id = 0; id < MAX_OPS; id++) if (ops[id].valid) total++;
    return total;
  endfunction

  task automatic schedule_wake(logic [PREG_W-1:0] preg, int at);
    while (sched_wake.exists(at)) at++;
    sched_wake[at] = preg;
  endtask

  // Build a micro-op for queue B
  function automatic iq_payload_t make_op(int id, logic thread, fu_e fu, logic [PREG_W-1:0] src1,
                                          logic used1, logic [PREG_W-1:0] src2, logic used2);
    iq_payload_t payload;
    payload = '0;
    payload.thread = thread;
    payload.rob_idx = ROB_IDX_W'(id);
    payload.fu = fu;
    payload.op = (fu == FU_DIV) ? OP_W'(MD_DIV) : '0;
    payload.prd = PREG_W'(id);
    payload.rd_used = 1'b1;
    payload.prs1 = src1;
    payload.prs2 = src2;
    payload.rs1_used = used1;
    payload.rs2_used = used2;
    payload.imm = $urandom;
    payload.pc = {$urandom, $urandom};
    payload.br_mask = active_mask[thread];
    payload.head_only = fu == FU_CSR;
    return payload;
  endfunction

  // Put a micro-op on a write slot and into the model
  task automatic write_op(int slot, iq_payload_t payload);
    int id;
    id = payload.rob_idx;
    write[slot].valid = 1'b1;
    write[slot].payload = payload;
    write[slot].prs1_ready = firm_cycle[payload.prs1] >= 0 && firm_cycle[payload.prs1] < cycle;
    write[slot].prs2_ready = firm_cycle[payload.prs2] >= 0 && firm_cycle[payload.prs2] < cycle;
    if (!killed_by(flush, payload.thread, payload.br_mask)) begin
      ops[id] = '{
          valid: 1'b1,
          inflight: 1'b0,
          done: 1'b0,
          killed: 1'b0,
          seq: next_seq,
          write_cycle: cycle,
          issue_cycle: -1,
          payload: payload
      };
      ops[id].payload.br_mask = mask_after(payload.br_mask, payload.thread);
      next_seq++;
      written_ops++;
    end
  endtask

  // Random source: an earlier live op of the thread, an external register or a ready one
  function automatic logic [PREG_W-1:0] random_source(logic thread, int last_id);
    int choice;
    choice = $urandom_range(0, 9);
    if (choice < 4 && last_id > 0) begin
      for (int attempt = 0; attempt < 6; attempt++) begin
        int id;
        id = $urandom_range(0, last_id - 1);
        if ((ops[id].valid || ops[id].done) && !ops[id].killed && ops[id].payload.thread == thread &&
            ops[id].payload.rd_used) begin
          return PREG_W'(id);
        end
      end
    end
    if (choice < 7) begin
      int preg;
      for (int attempt = 0; attempt < 4; attempt++) begin
        preg = FIRST_EXTERNAL + $urandom_range(0, NUM_EXTERNAL - 1);
        if (firm_cycle[preg] < 0) break;
      end
      if (firm_cycle[preg] < 0 && !spec_inflight(preg)) external_pending[preg] = 1'b1;
      return PREG_W'(preg);
    end
    return PREG_W'(FIRST_CONSTANT + $urandom_range(0, NUM_PREGS - FIRST_CONSTANT - 1));
  endfunction

  // Drive external wakeups, speculative load wakeups and their confirms
  task automatic drive_external(logic with_spec);
    wakeup_tb = '0;
    confirm   = '0;
    if (sched_wake.exists(cycle)) begin
      wakeup_tb[BUS_MULDIV] = '{
          valid: 1'b1,
          preg: PREG_W'(sched_wake[cycle]),
          speculative: 1'b0
      };
      sched_wake.delete(cycle);
    end
    if (sched_confirm_preg.exists(cycle)) begin
      confirm = '{
          valid: 1'b1,
          preg: PREG_W'(sched_confirm_preg[cycle]),
          hit: sched_confirm_hit[cycle]
      };
      if (!sched_confirm_hit[cycle]) external_pending[sched_confirm_preg[cycle]] = 1'b1;
      sched_confirm_preg.delete(cycle);
      sched_confirm_hit.delete(cycle);
    end
    for (
        int attempt = 0;
        attempt < 3 && !wakeup_tb[BUS_LSU].valid && !wakeup_tb[BUS_EXTERNAL].valid;
        attempt++
    ) begin
      int preg;
      preg = FIRST_EXTERNAL + $urandom_range(0, NUM_EXTERNAL - 1);
      if (firm_cycle[preg] >= 0) external_pending[preg] = 1'b0;
      if (external_pending[preg] && !spec_inflight(preg)) begin
        external_pending[preg] = 1'b0;
        if (with_spec && $urandom_range(0, 1) == 0) begin
          wakeup_tb[BUS_LSU] = '{valid: 1'b1, preg: PREG_W'(preg), speculative: 1'b1};
          sched_confirm_preg[cycle+3] = preg;
          sched_confirm_hit[cycle+3] = $urandom_range(0, 9) < 6;
        end else if ($urandom_range(0, 1) == 0) begin
          wakeup_tb[BUS_LSU] = '{valid: 1'b1, preg: PREG_W'(preg), speculative: 1'b0};
        end else begin
          wakeup_tb[BUS_EXTERNAL] = '{valid: 1'b1, preg: PREG_W'(preg), speculative: 1'b0};
        end
      end
    end
  endtask

  function automatic logic spec_inflight(int preg);
    foreach (sched_confirm_preg[at]) if (sched_confirm_preg[at] == preg) return 1'b1;
    return 1'b0;
  endfunction

  // Random branch kills, thread flushes and checkpoint releases
  task automatic drive_control(logic with_kills);
    flush = '0;
    br_clear = '0;
    if (!with_kills) return;
    for (int thread = 0; thread < NUM_THREADS; thread++) begin
      int roll;
      roll = $urandom_range(0, 99);
      if (roll < 3 && ckpt_order[thread].size() != 0) begin
        int position;
        int ckpt;
        position = $urandom_range(0, ckpt_order[thread].size() - 1);
        ckpt = ckpt_order[thread][position];
        flush[thread] = '{
            valid: 1'b1,
            kind: FLUSH_BRANCH,
            ckpt_id: CKPT_ID_W'(ckpt),
            default: '0
        };
        while (ckpt_order[thread].size() > position) begin
          active_mask[thread][ckpt_order[thread][position]] = 1'b0;
          ckpt_order[thread].delete(position);
        end
      end else if (roll == 3) begin
        flush[thread] = '{valid: 1'b1, kind: FLUSH_THREAD, default: '0};
        active_mask[thread] = '0;
        ckpt_order[thread].delete();
      end else if (roll < 12 && ckpt_order[thread].size() != 0 && !br_clear[0].valid) begin
        int position;
        position = $urandom_range(0, ckpt_order[thread].size() - 1);
        br_clear[0] = '{
            valid: 1'b1,
            thread: 1'(thread),
            ckpt_id: CKPT_ID_W'(ckpt_order[thread][position]),
            mask: '0
        };
        active_mask[thread][ckpt_order[thread][position]] = 1'b0;
        ckpt_order[thread].delete(position);
      end
    end
  endtask

  // Open a checkpoint, as a branch would, for the ops written after it
  task automatic maybe_open_ckpt(logic thread);
    if ($urandom_range(0, 9) == 0) begin
      for (int ckpt = 0; ckpt < NUM_CKPTS; ckpt++) begin
        logic in_use;
        in_use = active_mask[thread][ckpt] || (br_clear[0].valid && br_clear[0].ckpt_id == ckpt);
        if (!in_use) begin
          active_mask[thread][ckpt] = 1'b1;
          ckpt_order[thread].push_back(ckpt);
          break;
        end
      end
    end
  endtask

  // Random stream against the model
  task automatic run_random(string name, logic with_kills, logic with_spec, logic with_backpressure,
                            int unsigned ops_total);
    int unsigned errors_before;
    int next_id;
    int guard;
    errors_before = errors;
    do_reset();
    written_ops = 0;
    issued_ops = 0;
    killed_ops = 0;
    cancels = 0;
    hits = 0;
    next_id = 0;
    guard = 0;
    model_on = 1'b1;
    while ((next_id < int'(ops_total) || occupancy() != 0 || expect_rf[0] >= 0 || expect_rf[1] >= 0 ||
            expect_ex[0] >= 0 || expect_ex[1] >= 0 || sched_confirm_preg.size() != 0) &&
           guard < PHASE_TIMEOUT) begin
      int room;
      guard++;
      @(negedge clk);
      check_counts();
      write = '0;
      drive_control(with_kills);
      drive_external(with_spec);
      mul_ready = with_backpressure ? $urandom_range(0, 9) < 7 : 1'b1;
      div_ready = with_backpressure ? $urandom_range(0, 9) < 4 : 1'b1;
      for (int thread = 0; thread < NUM_THREADS; thread++) begin
        int oldest;
        oldest = -1;
        for (int id = 0; id < MAX_OPS; id++) begin
          if (ops[id].valid && ops[id].payload.thread == thread &&
              (oldest < 0 || ops[id].seq < ops[oldest].seq))
            oldest = id;
        end
        rob_head[thread] = (oldest >= 0 && $urandom_range(0, 2) != 0) ? ROB_IDX_W'(oldest) :
            ROB_IDX_W'($urandom);
      end

      // Dispatch a group of one thread when the queue has room
      room = IQ_ENTRIES - occupancy();
      if (next_id < int'(ops_total) && $urandom_range(0, 2) != 0) begin
        logic thread;
        int   group;
        thread = 1'($urandom);
        group  = $urandom_range(1, GROUP_WIDTH);
        if (group > room) group = room;
        for (int slot = 0; slot < group && next_id < int'(ops_total); slot++) begin
          fu_e fu;
          int roll;
          iq_payload_t payload;
          roll = $urandom_range(0, 99);
          fu = roll < 55 ? FU_ALU : roll < 70 ? FU_BRANCH : roll < 85 ? FU_MUL : roll < 95 ? FU_DIV : FU_CSR;
          maybe_open_ckpt(thread);
          payload = make_op(
              next_id,
              thread,
              fu,
              random_source(
                  thread, next_id
              ),
              $urandom_range(
                  0, 4
              ) != 0,
              random_source(
                  thread, next_id
              ),
              $urandom_range(
                  0, 2) != 0
          );
          payload.rd_used = $urandom_range(0, 9) != 0;

          // Dispatch still carries a checkpoint that is released in this cycle
          if (br_clear[0].valid && br_clear[0].thread == thread && $urandom_range(0, 1) == 0) begin
            payload.br_mask[br_clear[0].ckpt_id] = 1'b1;
          end
          write_op(slot, payload);
          next_id++;
        end
      end
      #1;
      model_step();
    end
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    model_on = 1'b0;
    check($sformatf("stream drained (%0d left)", occupancy()), guard < PHASE_TIMEOUT);
    check("queue empty at the end", count == '0);
    $display("  %0d written, %0d issued, %0d killed, %0d speculative hits, %0d cancels",
             written_ops, issued_ops, killed_ops, hits, cancels);
    check("every written micro-op issued or was killed", written_ops == issued_ops + killed_ops);
    finish_test(name, errors_before);
  endtask

  // Run one cycle of a directed sequence with the model checking it
  task automatic directed_cycle();
    #1;
    model_step();
    @(negedge clk);
    check_counts();
    write = '0;
    wakeup_tb = '0;
    confirm = '0;
    flush = '0;
    br_clear = '0;
  endtask

  // Dependent chain issues back to back
  task automatic run_back_to_back(string name);
    int unsigned errors_before;
    iq_payload_t payload;
    errors_before = errors;
    do_reset();
    model_on = 1'b1;
    @(negedge clk);
    payload = make_op(0, 1'b0, FU_ALU, PREG_W'(FIRST_CONSTANT), 1'b1, '0, 1'b0);
    write_op(0, payload);
    payload = make_op(1, 1'b0, FU_ALU, PREG_W'(0), 1'b1, PREG_W'(FIRST_CONSTANT), 1'b1);
    write_op(1, payload);
    payload = make_op(2, 1'b0, FU_BRANCH, PREG_W'(1), 1'b1, PREG_W'(0), 1'b1);
    write_op(2, payload);
    repeat (6) directed_cycle();
    check($sformatf(
          "chain issue cycles %0d %0d %0d",
          ops[0].issue_cycle,
          ops[1].issue_cycle,
          ops[2].issue_cycle
          ),
          ops[0].issue_cycle > 0 && ops[1].issue_cycle == ops[0].issue_cycle + 1 &&
          ops[2].issue_cycle == ops[1].issue_cycle + 1);
    model_on = 1'b0;
    finish_test(name, errors_before);
  endtask

  // Consumer of a load hit issues with the confirm, and is put back on a cancel
  task automatic run_speculative(string name, logic hit);
    int unsigned errors_before;
    int load_cycle;
    iq_payload_t payload;
    errors_before = errors;
    do_reset();
    model_on = 1'b1;
    @(negedge clk);
    payload = make_op(0, 1'b1, FU_ALU, PREG_W'(FIRST_EXTERNAL), 1'b1, '0, 1'b0);
    write_op(0, payload);
    payload = make_op(1, 1'b1, FU_ALU, PREG_W'(0), 1'b1, '0, 1'b0);
    write_op(1, payload);
    directed_cycle();
    directed_cycle();
    load_cycle = cycle;
    wakeup_tb[BUS_LSU] = '{valid: 1'b1, preg: PREG_W'(FIRST_EXTERNAL), speculative: 1'b1};
    repeat (3) directed_cycle();
    confirm = '{valid: 1'b1, preg: PREG_W'(FIRST_EXTERNAL), hit: hit};
    check("consumer waits in the queue for the confirm", count[1] == 2);
    directed_cycle();
    if (hit) begin
      directed_cycle();
      check("hit frees the consumer", count[1] == 0 || count[1] == 1);
      repeat (3) directed_cycle();
      check($sformatf(
            "consumer issue at %0d, its dependant at %0d (load woke at %0d)",
            ops[0].issue_cycle,
            ops[1].issue_cycle,
            load_cycle
            ), ops[0].issue_cycle == load_cycle + 2 && ops[1].issue_cycle == load_cycle + 5);
    end else begin
      check("cancel keeps the consumer", count[1] == 2);
      repeat (3) directed_cycle();
      check("nothing issues after a cancel", !ops[0].done && !ops[1].done);
      wakeup_tb[BUS_LSU] = '{valid: 1'b1, preg: PREG_W'(FIRST_EXTERNAL), speculative: 1'b0};
      repeat (5) directed_cycle();
      check("data return wakes the consumer again",
            ops[0].done && ops[1].done && ops[1].issue_cycle == ops[0].issue_cycle + 1);
    end
    check("queue empty", count == '0);
    model_on = 1'b0;
    finish_test(name, errors_before);
  endtask

  // Head-only micro-ops wait for the head of their thread
  task automatic run_head_only(string name);
    int unsigned errors_before;
    iq_payload_t payload;
    errors_before = errors;
    do_reset();
    model_on = 1'b1;
    @(negedge clk);
    payload = make_op(9, 1'b0, FU_CSR, PREG_W'(FIRST_CONSTANT), 1'b1, '0, 1'b0);
    write_op(0, payload);
    rob_head = '{ROB_IDX_W'(9), ROB_IDX_W'(3)};
    rob_head[0] = ROB_IDX_W'(8);
    repeat (5) begin
      rob_head[0] = ROB_IDX_W'(8);
      rob_head[1] = ROB_IDX_W'(9);
      directed_cycle();
    end
    check("head-only waits", !ops[9].done);
    rob_head[0] = ROB_IDX_W'(9);
    repeat (3) directed_cycle();
    check("head-only issues at the head", ops[9].done);
    model_on = 1'b0;

    // Memory micro-ops also wait for drained stores and the port
    payload = make_op(10, 1'b1, FU_STORE, PREG_W'(FIRST_CONSTANT), 1'b1, '0, 1'b0);
    payload.head_only = 1'b1;
    write_m[0] = '{valid: 1'b1, payload: payload, prs1_ready: 1'b1, prs2_ready: 1'b1};
    payload = make_op(11, 1'b0, FU_LOAD, PREG_W'(FIRST_CONSTANT), 1'b1, '0, 1'b0);
    write_m[1] = '{valid: 1'b1, payload: payload, prs1_ready: 1'b1, prs2_ready: 1'b1};
    rob_head[1] = ROB_IDX_W'(10);
    sq_drained = 2'b01;
    lsu_ready = 1'b0;
    @(negedge clk);
    write_m = '0;
    repeat (4) begin
      @(negedge clk);
      check("nothing issues without the port", !issue_m[0].valid);
    end
    lsu_ready = 1'b1;
    @(negedge clk);
    check("load issues once the port is ready",
          issue_m[0].valid && issue_m[0].payload.rob_idx == 11);
    repeat (4) begin
      @(negedge clk);
      check("store waits for drained stores", !issue_m[0].valid);
    end
    sq_drained = 2'b11;
    repeat (2) @(negedge clk);
    check("store issues when drained", issue_m[0].valid && issue_m[0].payload.rob_idx == 10);
    check("memory queue never wakes", !wakeup_out_m[0].valid && !wakeup_out_m[1].valid);
    @(negedge clk);
    check("memory queue empty", count_m == '0);
    finish_test(name, errors_before);
  endtask

  // Fill to capacity, then flush one thread and release a checkpoint
  task automatic run_counts_and_kills(string name);
    int unsigned errors_before;
    iq_payload_t payload;
    errors_before = errors;
    do_reset();
    model_on = 1'b1;
    @(negedge clk);
    active_mask[0] = 6'b000001;
    ckpt_order[0].push_back(0);
    for (int id = 0; id < IQ_ENTRIES; id++) begin
      logic thread;
      thread = id % 3 == 0;
      if (id == 8) begin
        active_mask[0][1] = 1'b1;
        ckpt_order[0].push_back(1);
      end
      payload = make_op(id, thread, FU_ALU, PREG_W'(FIRST_EXTERNAL), 1'b1, '0, 1'b0);
      write_op(id % GROUP_WIDTH, payload);
      if (id % GROUP_WIDTH == GROUP_WIDTH - 1 || id == IQ_ENTRIES - 1) directed_cycle();
    end
    directed_cycle();
    check($sformatf("full queue counts %0d %0d", count[0], count[1]),
          int'(count[0]) + int'(count[1]) == IQ_ENTRIES);

    // Release checkpoint 0 and kill checkpoint 1 of thread 0
    br_clear[0] = '{valid: 1'b1, thread: 1'b0, ckpt_id: '0, mask: '0};
    directed_cycle();
    flush[0] = '{valid: 1'b1, kind: FLUSH_BRANCH, ckpt_id: CKPT_ID_W'(1), default: '0};
    directed_cycle();
    flush[0] = '{valid: 1'b1, kind: FLUSH_BRANCH, ckpt_id: CKPT_ID_W'(0), default: '0};
    directed_cycle();
    check("released checkpoint kills nothing", count[0] != 0);
    flush[1] = '{valid: 1'b1, kind: FLUSH_RECOVERY, default: '0};
    directed_cycle();
    directed_cycle();
    check("recovery flush empties the thread", count[1] == 0);
    wakeup_tb[BUS_EXTERNAL] = '{valid: 1'b1, preg: PREG_W'(FIRST_EXTERNAL), speculative: 1'b0};
    repeat (12) directed_cycle();
    check("queue drains", count == '0);
    model_on = 1'b0;
    finish_test(name, errors_before);
  endtask

  // Flip a stored parity bit and check blocking and the report
  task automatic run_parity(string name);
    int unsigned errors_before;
    iq_payload_t payload;
    logic reported;
    logic [SYNDROME_W-1:0] syndrome;
    errors_before = errors;
    do_reset();
    model_on = 1'b0;
    @(negedge clk);
    payload  = make_op(0, 1'b1, FU_ALU, PREG_W'(FIRST_EXTERNAL), 1'b1, '0, 1'b0);
    write[0] = '{valid: 1'b1, payload: payload, prs1_ready: 1'b0, prs2_ready: 1'b1};
    @(negedge clk);
    write   = '0;
    flipped = u_dut.entry_parity_q ^ IQ_ENTRIES'(1);
    force u_dut.entry_parity_q = flipped;
    wakeup_tb[BUS_EXTERNAL] = '{valid: 1'b1, preg: PREG_W'(FIRST_EXTERNAL), speculative: 1'b0};
    @(negedge clk);
    wakeup_tb = '0;
    reported  = 1'b0;
    repeat (6) begin
      @(negedge clk);
      check("corrupted entry never issues", !issue[0].valid && !wakeup_out[0].valid);
      if (err.valid) begin
        check("one report", !reported);
        reported = 1'b1;
        syndrome = err.syndrome;
        check("report kind and thread", err.kind == ERR_IQ_PARITY && err.thread == 1'b1);
      end
    end
    check("background error reported", reported);
    release u_dut.entry_parity_q;
    flush[1] = '{valid: 1'b1, kind: FLUSH_RECOVERY, default: '0};
    @(negedge clk);
    flush = '0;
    @(negedge clk);
    check("recovery flush clears the entry", count == '0);

    // Corrupt the payload in register read
    payload  = make_op(1, 1'b0, FU_ALU, PREG_W'(FIRST_CONSTANT), 1'b1, '0, 1'b0);
    write[0] = '{valid: 1'b1, payload: payload, prs1_ready: 1'b1, prs2_ready: 1'b1};
    @(negedge clk);
    write = '0;
    #1;
    check("select", wakeup_out[0].valid);
    @(negedge clk);
    flipped = u_dut.entry_parity_q ^ IQ_ENTRIES'(1);
    force u_dut.entry_parity_q = flipped;
    #1;
    check("register read check kills the issue", !issue[0].valid);
    @(negedge clk);
    release u_dut.entry_parity_q;
    check("register read error reported",
          err.valid && err.kind == ERR_IQ_PARITY && err.thread == 1'b0 && err.syndrome != syndrome);
    @(negedge clk);
    check("single report", !err.valid);
    finish_test(name, errors_before);
  endtask

  // Reset while the queue holds work
  task automatic run_reset_in_traffic(string name);
    int unsigned errors_before;
    errors_before = errors;
    do_reset();
    @(negedge clk);
    for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
      write[slot] = '{
          valid: 1'b1,
          payload: make_op(slot, 1'b0, FU_ALU, PREG_W'(FIRST_EXTERNAL), 1'b1, '0, 1'b0),
          prs1_ready: 1'b0,
          prs2_ready: 1'b1
      };
    end
    @(negedge clk);
    write = '0;
    @(negedge clk);
    check("work held before reset", count[0] == GROUP_WIDTH);
    rst_n = 1'b0;
    #1;
    check("reset clears counts", count == '0 && !issue[0].valid && !issue[1].valid);
    @(negedge clk);
    rst_n = 1'b1;
    wakeup_tb[BUS_EXTERNAL] = '{valid: 1'b1, preg: PREG_W'(FIRST_EXTERNAL), speculative: 1'b0};
    @(negedge clk);
    wakeup_tb = '0;
    repeat (4) begin
      @(negedge clk);
      check("nothing survives reset", !issue[0].valid && count == '0);
    end
    finish_test(name, errors_before);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    model_on = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("issue queue testbench, seed %0d", seed);

    run_back_to_back("back-to-back wakeup");
    run_speculative("speculative wakeup with hit", 1'b1);
    run_speculative("speculative wakeup with cancel", 1'b0);
    run_head_only("head-only gating");
    run_counts_and_kills("counts, kills and releases");
    run_parity("parity blocking and reports");
    run_reset_in_traffic("reset in traffic");
    run_random("random stream", 1'b0, 1'b0, 1'b0, PHASE_OPS);
    run_random("random stream with speculation", 1'b0, 1'b1, 1'b1, PHASE_OPS);
    for (int round = 0; round < 10; round++) begin
      run_random($sformatf("random stream with kills %0d", round), 1'b1, 1'b1, 1'b1, PHASE_OPS);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("issue queue testbench failed");
    $finish;
  end

endmodule
