// Load/store unit testbench

module tb_lsu;
  import bsm_pkg::*;

  localparam int unsigned ROB_SLOTS = ROB_ENTRIES / 2;
  localparam logic [XLEN-1:0] REGION_BASE = 64'h0000_0000_8000_0000;
  localparam logic [XLEN-1:0] REGION_STRIDE = 64'h1000;
  localparam logic [XLEN-1:0] ERROR_OFFSET = 64'h800;
  localparam logic [XLEN-1:0] DEVICE_BASE = DEV_BASE_RESET;
  localparam logic [XLEN-1:0] DEVICE_MASK = DEV_MASK_RESET;
  localparam int unsigned WINDOW = 64;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_BRANCH,
    OP_AMO,
    OP_LR,
    OP_SC
  } op_kind_e;

  typedef struct {
    op_kind_e        kind;
    logic [XLEN-1:0] addr;
    mem_size_e       size;
    logic            is_unsigned;
    logic [XLEN-1:0] data;
    amo_op_e         amo;
    logic            mispredict;
  } op_t;

  typedef struct {
    logic                valid;
    int                  pidx;
    op_t                 op;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic [PREG_W-1:0]   prd;
    logic                rd_used;
    br_mask_t            br_mask;
    int                  ckpt;
    logic                issued;
    logic                completed;
    logic [XLEN-1:0]     value;
    logic                exc_valid;
    exc_cause_e          exc_cause;
    logic                refetch;
    logic                sc_success;
    longint              ready_cycle;
    int                  flush_epoch;
  } rob_entry_t;

  // Test controls
  typedef struct {
    string name;
    int    cycles;
    int    miss_pct;
    int    ready_pct;
    int    error_pct;
    int    device_pct;
    int    mispredict_pct;
    int    atomic_pct;
    int    misaligned_pct;
    int    store_pct;
    int    release_pct;
    logic  check_timing;
    logic  reset_midway;
    logic  parked;
    logic  need_forwarding;
    logic  need_exceptions;
    logic  redundant;
  } phase_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  config_e cfg_i;
  lsu_dispatch_t [GROUP_WIDTH-1:0] dispatch_i;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][LQ_IDX_W-1:0] lq_alloc_idx_o;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][SQ_IDX_W-1:0] sq_alloc_idx_o;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] lq_free_o;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] sq_free_o;
  exec_t exec_i;
  logic ready_o;
  wakeup_t wakeup_o;
  load_confirm_t load_confirm_o;
  wb_t wb_o;
  complete_t [1:0] complete_o;
  refetch_t refetch_o;
  retire_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_head_i;
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_pc_i;
  logic [NUM_THREADS-1:0] mark_pending_o;
  flush_t [NUM_THREADS-1:0] flush_i;
  br_clear_t [1:0] br_clear_i;
  logic [NUM_THREADS-1:0] store_release_allow_i;
  logic head_words_agree_i;
  logic [XLEN-1:0] dev_base_i;
  logic [XLEN-1:0] dev_mask_i;
  logic [NUM_THREADS-1:0] sq_drained_o;
  logic [NUM_THREADS-1:0] idle_o;
  logic [NUM_THREADS-1:0] performed_pending_o;
  logic [NUM_THREADS-1:0] performed_next_o;
  logic [NUM_THREADS-1:0] performing_o;
  logic [NUM_THREADS-1:0] pair_wait_o;
  pending_preg_t [NUM_THREADS-1:0] pending_preg_o;
  store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0] store_view_o;
  logic [XLEN-1:0] store_err_addr_o;
  err_t err_o;
  logic dmem_req_valid_o;
  logic dmem_req_ready_i;
  logic [DMEM_ID_W-1:0] dmem_req_id_o;
  dmem_op_e dmem_req_op_o;
  amo_op_e dmem_req_amo_o;
  logic dmem_req_hart_o;
  logic dmem_req_device_o;
  logic [XLEN-1:0] dmem_req_addr_o;
  mem_size_e dmem_req_size_o;
  logic [XLEN-1:0] dmem_req_wdata_o;
  logic [DMEM_STRB_W-1:0] dmem_req_strb_o;
  logic dmem_rsp_valid_i;
  logic [DMEM_ID_W-1:0] dmem_rsp_id_i;
  logic [XLEN-1:0] dmem_rsp_rdata_i;
  logic dmem_rsp_error_i;

  // Leave the fatal stop to the top-level runs
  logic halted_i;
  assign halted_i = 1'b0;
  logic access_stop_i;

  bsm_lsu dut (
      .flush_i   ({decode_flush(flush_i[1]), decode_flush(flush_i[0])}),
      .br_clear_i({decode_clear(br_clear_i[1]), decode_clear(br_clear_i[0])}),
      .*
  );

  // Check that an access performed now shows in performed_pending next
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_performing
    assert property (@(posedge clk_i) disable iff (!rst_ni) performing_o[t] |-> performed_next_o[t]);
  end

  // Memory model state
  logic [7:0] mem[logic [XLEN-1:0]];
  logic [XLEN-1:0] device_count[logic [XLEN-1:0]];
  logic [XLEN-1:0] device_writes;
  logic [NUM_THREADS-1:0] mem_resv_valid;
  logic [NUM_THREADS-1:0][XLEN-4:0] mem_resv_dword;
  logic [DMEM_IDS-1:0] rsp_pending;
  longint rsp_due[DMEM_IDS];
  logic [XLEN-1:0] rsp_data[DMEM_IDS];
  logic rsp_error[DMEM_IDS];
  logic rsp_hit[DMEM_IDS];
  logic rsp_store[DMEM_IDS];

  // Reference state
  logic [7:0] arch_mem[logic [XLEN-1:0]];
  logic [XLEN-1:0] arch_device_count[logic [XLEN-1:0]];
  logic [XLEN-1:0] arch_device_writes;
  logic [NUM_THREADS-1:0] arch_resv_valid;
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_resv_addr;
  int flush_epoch[NUM_THREADS];
  int lr_epoch[NUM_THREADS];
  logic [NUM_THREADS-1:0] flushed_now;
  int dispatch_gap[NUM_THREADS];
  logic [NUM_THREADS-1:0] resv_at_start;

  // Core model state
  op_t prog[NUM_THREADS][$];
  int next_pidx[NUM_THREADS];
  rob_entry_t rob[NUM_THREADS][ROB_SLOTS];
  int rob_head[NUM_THREADS];
  int rob_count[NUM_THREADS];
  logic [NUM_CKPTS-1:0] ckpt_busy[NUM_THREADS];
  logic [NUM_CKPTS-1:0] ckpt_recent[NUM_THREADS];
  int preg_next;
  logic [XLEN-1:0] preg_value[NUM_PREGS];
  logic preg_written[NUM_PREGS];
  logic [NUM_PREGS-1:0] preg_busy;
  typedef struct {
    logic valid;
    logic doomed;
    int thread;
    int slot;
    rob_entry_t entry;
  } select_t;
  select_t select_pipe[2];
  typedef struct {
    logic [XLEN-1:0] addr;
    logic [DMEM_STRB_W-1:0] strb;
    logic [XLEN-1:0] wdata;
  } release_t;
  release_t release_queue[NUM_THREADS][$];

  // Timing bookkeeping
  logic [PREG_W-1:0] spec_preg_at[longint];
  logic [PREG_W-1:0] hit_preg_at[longint];
  logic [PREG_W-1:0] nonspec_preg_at[longint];

  phase_t phase;
  logic dispatch_enable;
  int drain_pidx;
  longint last_flush_cycle;
  logic [NUM_THREADS-1:0] mark_pending_last;
  logic [NUM_THREADS-1:0][XLEN-1:0] last_lr_addr;
  longint cycle;
  logic [XLEN-1:0] trace_dword;
  int seed;
  int checks;
  int errors;
  int retired_loads;
  int retired_stores;
  int retired_atomics;
  int forwarded_seen;
  int partial_holds;
  int predicted_holds;
  int cancels;
  int exceptions_seen;
  int refetches;
  int interrupts;
  int kills;
  int store_errors_expected;
  int store_errors_seen;
  int timing_checked;
  int max_outstanding;
  int tests_passed;
  int tests_failed;
  logic [XLEN-1:0] last_err_addr;

  always #5 clk_i = ~clk_i;

  // Report a failed check
  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s: %s", cycle, phase.name, message);
  endtask

  task automatic check(logic condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // Memory helpers
  function automatic logic [7:0] init_byte(logic [XLEN-1:0] addr);
    return addr[7:0] ^ addr[15:8] ^ 8'h5a;
  endfunction

  function automatic logic [7:0] mem_byte(logic [XLEN-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return init_byte(addr);
  endfunction

  function automatic logic [7:0] arch_byte(logic [XLEN-1:0] addr);
    if (arch_mem.exists(addr)) return arch_mem[addr];
    return init_byte(addr);
  endfunction

  function automatic int size_bytes(mem_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic logic [XLEN-1:0] extend(logic [XLEN-1:0] raw, mem_size_e size,
                                             logic is_unsigned);
    case (size)
      SIZE_B:  return is_unsigned ? {56'b0, raw[7:0]} : {{56{raw[7]}}, raw[7:0]};
      SIZE_H:  return is_unsigned ? {48'b0, raw[15:0]} : {{48{raw[15]}}, raw[15:0]};
      SIZE_W:  return is_unsigned ? {32'b0, raw[31:0]} : {{32{raw[31]}}, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  function automatic logic [XLEN-1:0] arch_read(logic [XLEN-1:0] addr, mem_size_e size);
    logic [XLEN-1:0] raw;
    raw = '0;
    for (int b = 0; b < size_bytes(size); b++) raw[8*b+:8] = arch_byte(addr + XLEN'(b));
    return raw;
  endfunction

  function automatic void arch_write(logic [XLEN-1:0] addr, mem_size_e size, logic [XLEN-1:0] data);
    for (int b = 0; b < size_bytes(size); b++) arch_mem[addr+XLEN'(b)] = data[8*b+:8];
  endfunction

  function automatic logic is_device(logic [XLEN-1:0] addr);
    return (addr & DEVICE_MASK) == (DEVICE_BASE & DEVICE_MASK);
  endfunction

  function automatic logic is_error(logic [XLEN-1:0] addr);
    return addr[11:0] >= ERROR_OFFSET[11:0] && addr[11:0] < ERROR_OFFSET[11:0] + 12'(2 * WINDOW) &&
        !is_device(addr);
  endfunction

  function automatic logic is_misaligned(logic [XLEN-1:0] addr, mem_size_e size);
    return (addr & XLEN'(size_bytes(size) - 1)) != '0;
  endfunction

  function automatic logic [XLEN-1:0] amo_result(amo_op_e amo, logic [XLEN-1:0] old_value,
                                                 logic [XLEN-1:0] operand, mem_size_e size);
    logic [XLEN-1:0] a;
    logic [XLEN-1:0] b;
    a = extend(old_value, size, 1'b0);
    b = extend(operand, size, 1'b0);
    case (amo)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_XOR:  return a ^ b;
      AMO_OR:   return a | b;
      AMO_AND:  return a & b;
      AMO_MIN:  return $signed(a) < $signed(b) ? a : b;
      AMO_MAX:  return $signed(a) > $signed(b) ? a : b;
      AMO_MINU: return (size == SIZE_W ? {32'b0, a[31:0]} < {32'b0, b[31:0]} : a < b) ? a : b;
      AMO_MAXU: return (size == SIZE_W ? {32'b0, a[31:0]} > {32'b0, b[31:0]} : a > b) ? a : b;
      default:  return b;
    endcase
  endfunction

  // Generate the next operation of a thread's program
  function automatic op_t make_op(int thread);
    op_t op;
    int roll;
    logic [XLEN-1:0] base;
    base = REGION_BASE + XLEN'(thread) * REGION_STRIDE;
    op.kind = OP_LOAD;
    op.size = mem_size_e'(rand_range(0, 3));
    op.is_unsigned = chance(50);
    op.data = {$urandom, $urandom};
    op.amo = AMO_ADD;
    op.mispredict = chance(phase.mispredict_pct);
    roll = rand_range(0, 99);
    if (roll < 10) begin
      op.kind = OP_BRANCH;
    end else if (roll < 10 + phase.atomic_pct) begin
      int which;
      which = rand_range(0, 2);
      op.kind = which == 0 ? OP_AMO : which == 1 ? OP_LR : OP_SC;
      op.size = chance(50) ? SIZE_W : SIZE_D;
      op.is_unsigned = 1'b0;
      case (rand_range(
          0, 8
      ))
        0: op.amo = AMO_ADD;
        1: op.amo = AMO_SWAP;
        2: op.amo = AMO_XOR;
        3: op.amo = AMO_OR;
        4: op.amo = AMO_AND;
        5: op.amo = AMO_MIN;
        6: op.amo = AMO_MAX;
        7: op.amo = AMO_MINU;
        default: op.amo = AMO_MAXU;
      endcase
      if (op.kind == OP_LR) op.amo = AMO_LR;
      if (op.kind == OP_SC) op.amo = AMO_SC;
    end else if (roll < 10 + phase.atomic_pct + phase.store_pct) begin
      op.kind = OP_STORE;
    end
    op.addr = base + XLEN'(rand_range(0, WINDOW - 1));
    op.addr = op.addr & ~XLEN'(size_bytes(op.size) - 1);
    if (op.kind == OP_SC && chance(70)) op.addr = last_lr_addr[thread];
    // Stores fault in a window of their own, so that no load forwards from them
    if (op.kind != OP_SC && chance(phase.error_pct)) begin
      op.addr = op.addr + ERROR_OFFSET + (op.kind == OP_STORE ? XLEN'(WINDOW) : '0);
    end
    if (op.kind == OP_LR && !is_error(op.addr)) last_lr_addr[thread] = op.addr;
    if (op.kind inside {OP_LOAD, OP_STORE} && chance(phase.device_pct)) begin
      op.addr = DEVICE_BASE + XLEN'(8 * rand_range(0, 3));
      op.size = SIZE_D;
    end
    if (op.kind != OP_BRANCH && op.size != SIZE_B && chance(phase.misaligned_pct)) begin
      op.addr = op.addr | 64'h1;
    end
    return op;
  endfunction

  function automatic op_t program_op(int thread, int pidx);
    if (phase.redundant && thread == 1) return program_op(0, pidx);
    while (prog[thread].size() <= pidx) prog[thread].push_back(make_op(thread));
    return prog[thread][pidx];
  endfunction

  function automatic rob_entry_t empty_entry();
    rob_entry_t entry;
    entry.valid = 1'b0;
    entry.pidx = 0;
    entry.op.kind = OP_LOAD;
    entry.op.addr = '0;
    entry.op.size = SIZE_B;
    entry.op.is_unsigned = 1'b0;
    entry.op.data = '0;
    entry.op.amo = AMO_ADD;
    entry.op.mispredict = 1'b0;
    entry.lq_idx = '0;
    entry.sq_idx = '0;
    entry.prd = '0;
    entry.rd_used = 1'b0;
    entry.br_mask = '0;
    entry.ckpt = -1;
    entry.issued = 1'b0;
    entry.completed = 1'b0;
    entry.value = '0;
    entry.exc_valid = 1'b0;
    entry.exc_cause = EXC_INSTR_MISALIGNED;
    entry.refetch = 1'b0;
    entry.sc_success = 1'b0;
    entry.ready_cycle = 0;
    entry.flush_epoch = 0;
    return entry;
  endfunction

  function automatic select_t empty_select();
    return '{valid: 1'b0, doomed: 1'b0, thread: 0, slot: 0, entry: empty_entry()};
  endfunction

  function automatic logic [ROB_IDX_W-1:0] rob_idx_of(int thread, int slot);
    return ROB_IDX_W'(thread * ROB_SLOTS + slot);
  endfunction

  function automatic int slot_of(int thread, int offset);
    return (rob_head[thread] + offset) % ROB_SLOTS;
  endfunction

  // Remove entries of a thread from a given offset on
  task automatic squash(int thread, int from_offset, int restart, logic keep_resv = 1'b0);
    for (int o = from_offset; o < rob_count[thread]; o++) begin
      int slot;
      slot = slot_of(thread, o);
      if (select_pipe[1].valid && select_pipe[1].thread == thread && select_pipe[1].slot == slot) begin
        select_pipe[1].doomed = 1'b1;
        select_pipe[1].entry  = rob[thread][slot];
      end
      if (rob[thread][slot].op.kind == OP_BRANCH && rob[thread][slot].ckpt >= 0) begin
        ckpt_busy[thread][rob[thread][slot].ckpt] = 1'b0;
      end
      rob[thread][slot].valid = 1'b0;
      preg_busy[rob[thread][slot].prd] = 1'b0;
    end
    rob_count[thread] = from_offset;
    next_pidx[thread] = restart;
    if (select_pipe[0].valid && select_pipe[0].thread == thread &&
        !rob[thread][select_pipe[0].slot].valid) begin
      select_pipe[0].valid = 1'b0;
    end
    // Only a thread flush ends a reservation, and not the one an atomic retires with
    if (from_offset == 0 && !keep_resv) begin
      flush_epoch[thread]++;
      arch_resv_valid[thread] = 1'b0;
    end
  endtask

  // Retire both copies of redundant mode together, each copy trapping on its own
  // Hold a load as the reorder buffer does while an ordering mark of its
  // thread is pending, or was pending in the cycle before. Either thread's
  // mark holds a pair.
  function automatic logic load_held(int thread, rob_entry_t entry);
    logic [NUM_THREADS-1:0] hold;
    hold = mark_pending_o | mark_pending_last;
    if (entry.op.kind != OP_LOAD) return 1'b0;
    return phase.redundant ? |hold : hold[thread];
  endfunction

  task automatic retire_pairs(ref logic [NUM_THREADS-1:0] flushed);
    int   slot_count;
    logic store_done;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!flushed[t] && rob_count[t] > 0) begin
        rob_entry_t entry;
        entry = rob[t][rob_head[t]];
        if (entry.completed && !load_held(
                t, entry
            ) && (entry.exc_valid || (entry.refetch && !performed_pending_o[t]))) begin
          check_retire(t, entry, 1'b0, 1'b0);
          flush_i[t].valid = 1'b1;
          flush_i[t].kind  = FLUSH_THREAD;
          if (entry.refetch) refetches++;
          squash(t, 0, entry.refetch ? entry.pidx : entry.pidx + 1);
          flushed[t] = 1'b1;
        end
      end
    end
    slot_count = 0;
    store_done = 1'b0;
    while (flushed == '0 && rob_count[0] > 0 && rob_count[1] > 0 && slot_count < GROUP_WIDTH) begin
      rob_entry_t pair[NUM_THREADS];
      for (int t = 0; t < NUM_THREADS; t++) pair[t] = rob[t][rob_head[t]];
      if (!pair[0].completed || !pair[1].completed || pair[0].pidx != pair[1].pidx) break;
      if (load_held(0, pair[0]) || load_held(1, pair[1])) break;
      if (pair[0].exc_valid || pair[0].refetch || pair[1].exc_valid || pair[1].refetch) break;
      if (pair[0].op.kind == OP_STORE && store_done) break;
      check_retire(1, pair[1], 1'b1, 1'b0);
      check_retire(0, pair[0], 1'b1, 1'b1);
      for (int t = 0; t < NUM_THREADS; t++) begin
        rob_entry_t entry;
        entry = pair[t];
        retire_i[t][slot_count].valid = 1'b1;
        retire_i[t][slot_count].rob_idx = rob_idx_of(t, rob_head[t]);
        retire_i[t][slot_count].is_load = entry.op.kind == OP_LOAD;
        retire_i[t][slot_count].is_store = entry.op.kind == OP_STORE;
        retire_i[t][slot_count].lq_idx = entry.lq_idx;
        retire_i[t][slot_count].sq_idx = entry.sq_idx;
        retire_i[t][slot_count].fu = entry.op.kind == OP_LOAD ? FU_LOAD :
            entry.op.kind == OP_STORE ? FU_STORE : entry.op.kind == OP_BRANCH ? FU_BRANCH : FU_AMO;
        if (entry.op.kind == OP_STORE && t == 0 && !is_device(entry.op.addr)) begin
          release_t expected;
          expected.addr  = entry.op.addr;
          expected.strb  = DMEM_STRB_W'((1 << size_bytes(entry.op.size)) - 1) << entry.op.addr[2:0];
          expected.wdata = entry.op.data << {entry.op.addr[2:0], 3'b000};
          release_queue[0].push_back(expected);
        end
        rob[t][rob_head[t]].valid = 1'b0;
        preg_busy[entry.prd] = 1'b0;
        rob_head[t] = (rob_head[t] + 1) % ROB_SLOTS;
        rob_count[t]--;
      end
      if (pair[0].op.kind == OP_STORE) store_done = 1'b1;
      slot_count++;
      if (pair[0].op.kind inside {OP_AMO, OP_LR, OP_SC}) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          flush_i[t].valid = 1'b1;
          flush_i[t].kind  = FLUSH_THREAD;
          squash(t, 0, pair[t].pidx + 1, 1'b1);
          flushed[t] = 1'b1;
        end
      end
    end
  endtask

  // Give each thread the PC of its oldest instruction
  function automatic logic [XLEN-1:0] pc_of(int pidx);
    return 64'h1000 + XLEN'(pidx * 4);
  endfunction

  task automatic drive_arch_pc();
    for (int t = 0; t < NUM_THREADS; t++) begin
      arch_pc_i[t] = rob_count[t] > 0 ? pc_of(rob[t][rob_head[t]].pidx) : pc_of(next_pidx[t]);
    end
  endtask

  // Drive this cycle's inputs
  task automatic drive_inputs();
    int dispatch_thread;
    int lq_need;
    int sq_need;
    int group;
    logic [NUM_THREADS-1:0] flushed;

    dispatch_i = '0;
    exec_i = '0;
    retire_i = '0;
    flush_i = '0;
    br_clear_i = '0;
    flushed = '0;
    resv_at_start = arch_resv_valid;
    for (int t = 0; t < NUM_THREADS; t++) ckpt_recent[t] = '0;
    dmem_req_ready_i = chance(phase.ready_pct);
    for (int t = 0; t < NUM_THREADS; t++) begin
      store_release_allow_i[t] = chance(phase.release_pct);
      rob_head_i[t] = rob_idx_of(t, rob_head[t]);
    end
    drive_arch_pc();

    // Respond: a hit at exactly its due cycle, else the oldest overdue miss
    dmem_rsp_valid_i = 1'b0;
    dmem_rsp_id_i = '0;
    dmem_rsp_rdata_i = '0;
    dmem_rsp_error_i = 1'b0;
    begin
      int pick;
      pick = -1;
      for (int i = 0; i < DMEM_IDS; i++) begin
        if (rsp_pending[i] && rsp_hit[i] && rsp_due[i] == cycle) pick = i;
      end
      if (pick < 0) begin
        for (int i = 0; i < DMEM_IDS; i++) begin
          if (rsp_pending[i] && !rsp_hit[i] && rsp_due[i] <= cycle &&
              (pick < 0 || rsp_due[i] < rsp_due[pick])) begin
            pick = i;
          end
        end
      end
      if (pick >= 0) begin
        if (rsp_store[pick] && rsp_error[pick]) store_errors_expected++;
        dmem_rsp_valid_i = 1'b1;
        dmem_rsp_id_i = DMEM_ID_W'(pick);
        dmem_rsp_rdata_i = rsp_data[pick];
        dmem_rsp_error_i = rsp_error[pick];
      end
    end

    // Resolve one branch per thread, never while an access is performed
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int o = 0; o < rob_count[t]; o++) begin
        int slot;
        slot = slot_of(t, o);
        if (!flushed[t] && rob[t][slot].op.kind == OP_BRANCH && !rob[t][slot].completed &&
            rob[t][slot].ready_cycle <= cycle && !performed_pending_o[t]) begin
          rob[t][slot].completed = 1'b1;
          if (rob[t][slot].op.mispredict) begin
            flush_i[t].valid = 1'b1;
            flush_i[t].kind = FLUSH_BRANCH;
            flush_i[t].ckpt_id = CKPT_ID_W'(rob[t][slot].ckpt);
            kills++;
            squash(t, o + 1, rob[t][slot].pidx + 1);
            flushed[t] = 1'b1;
          end else begin
            br_clear_i[t].valid   = 1'b1;
            br_clear_i[t].thread  = t[0];
            br_clear_i[t].ckpt_id = CKPT_ID_W'(rob[t][slot].ckpt);
          end
          for (int y = o + 1; y < rob_count[t]; y++) begin
            rob[t][slot_of(t, y)].br_mask[rob[t][slot].ckpt] = 1'b0;
          end
          ckpt_busy[t][rob[t][slot].ckpt] = 1'b0;
          ckpt_recent[t][rob[t][slot].ckpt] = 1'b1;
          rob[t][slot].ckpt = -1;
          break;
        end
      end
    end

    // Take an interrupt now and then, never while an access is performed. It flushes
    // the thread at its head, and the handler returns to the same instruction.
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!flushed[t] && phase.atomic_pct > 0 && !phase.redundant && rob_count[t] > 0 &&
          !performed_pending_o[t] && chance(
              2
          )) begin
        flush_i[t].valid = 1'b1;
        flush_i[t].kind  = FLUSH_THREAD;
        squash(t, 0, rob[t][rob_head[t]].pidx);
        flushed[t] = 1'b1;
        interrupts++;
      end
    end

    // Retire in order, trap or refetch at the head
    if (phase.redundant) retire_pairs(flushed);
    for (int t = 0; t < NUM_THREADS && !phase.redundant; t++) begin
      int   slot_count;
      logic store_done;
      slot_count = 0;
      store_done = 1'b0;
      while (!flushed[t] && rob_count[t] > 0 && slot_count < GROUP_WIDTH) begin
        rob_entry_t entry;
        entry = rob[t][rob_head[t]];
        if (!entry.completed || load_held(t, entry)) break;
        if (entry.op.kind == OP_STORE && store_done) break;
        // A performed access that faults traps at once, and nothing else flushes its thread
        if (entry.exc_valid || (entry.refetch && !performed_pending_o[t])) begin
          check_retire(t, entry, 1'b0);
          flush_i[t].valid = 1'b1;
          flush_i[t].kind  = FLUSH_THREAD;
          if (entry.refetch) refetches++;
          squash(t, 0, entry.refetch ? entry.pidx : entry.pidx + 1);
          flushed[t] = 1'b1;
          break;
        end
        if (entry.exc_valid || entry.refetch) break;
        check_retire(t, entry, 1'b1);
        retire_i[t][slot_count].valid = 1'b1;
        retire_i[t][slot_count].rob_idx = rob_idx_of(t, rob_head[t]);
        retire_i[t][slot_count].is_load = entry.op.kind == OP_LOAD;
        retire_i[t][slot_count].is_store = entry.op.kind == OP_STORE;
        retire_i[t][slot_count].lq_idx = entry.lq_idx;
        retire_i[t][slot_count].sq_idx = entry.sq_idx;
        retire_i[t][slot_count].fu = entry.op.kind == OP_LOAD ? FU_LOAD :
            entry.op.kind == OP_STORE ? FU_STORE : entry.op.kind == OP_BRANCH ? FU_BRANCH : FU_AMO;
        if (entry.op.kind == OP_STORE) begin
          store_done = 1'b1;
          if (!is_device(entry.op.addr) && (cfg_i != CFG_REDUNDANT || t == 0)) begin
            release_t expected;
            expected.addr = entry.op.addr;
            expected.strb = DMEM_STRB_W'((1 << size_bytes(entry.op.size)) - 1) <<
                entry.op.addr[2:0];
            expected.wdata = entry.op.data << {entry.op.addr[2:0], 3'b000};
            release_queue[t].push_back(expected);
          end
        end
        rob[t][rob_head[t]].valid = 1'b0;
        preg_busy[entry.prd] = 1'b0;
        rob_head[t] = (rob_head[t] + 1) % ROB_SLOTS;
        rob_count[t]--;
        slot_count++;

        // An atomic retires with a thread flush that refetches the next instruction
        if (entry.op.kind inside {OP_AMO, OP_LR, OP_SC}) begin
          flush_i[t].valid = 1'b1;
          flush_i[t].kind  = FLUSH_THREAD;
          squash(t, 0, entry.pidx + 1, 1'b1);
          flushed[t] = 1'b1;
          break;
        end
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      flushed_now[t] = flush_i[t].valid && flush_i[t].kind != FLUSH_BRANCH;
    end

    // A flush empties the front end of its thread, so its next group comes three cycles later
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (flushed[t]) dispatch_gap[t] = 3;
      else if (dispatch_gap[t] > 0) dispatch_gap[t]--;
    end

    // Issue the micro-op selected two cycles ago
    if (select_pipe[1].valid) begin
      int t;
      int s;
      rob_entry_t entry;
      logic [31:0] imm;
      t = select_pipe[1].thread;
      s = select_pipe[1].slot;
      entry = select_pipe[1].doomed ? select_pipe[1].entry : rob[t][s];
      imm = 32'($signed(rand_range(-64, 64)));
      exec_i.valid = 1'b1;
      exec_i.payload.thread = t[0];
      exec_i.payload.rob_idx = rob_idx_of(t, s);
      exec_i.payload.fu = entry.op.kind == OP_LOAD ? FU_LOAD :
          entry.op.kind == OP_STORE ? FU_STORE : FU_AMO;
      exec_i.payload.op = entry.op.amo;
      exec_i.payload.prd = entry.prd;
      exec_i.payload.rd_used = entry.rd_used;
      exec_i.payload.imm = imm;
      exec_i.payload.pc = pc_of(entry.pidx);
      exec_i.payload.br_mask = entry.br_mask;
      exec_i.payload.lq_idx = entry.lq_idx;
      exec_i.payload.sq_idx = entry.sq_idx;
      exec_i.payload.mem_size = entry.op.size;
      exec_i.payload.mem_unsigned = entry.op.is_unsigned;
      exec_i.payload.head_only = entry.op.kind inside {OP_AMO, OP_LR, OP_SC};
      exec_i.src1 = entry.op.addr - {{32{imm[31]}}, imm};
      exec_i.src2 = entry.op.data;
      if (trace_dword != 0 && entry.op.addr[XLEN-1:3] == trace_dword[XLEN-1:3])
        $display(
            "TRACE %0d exec t%0d pidx %0d rob %0d kind %0d addr %h doomed %0d",
            cycle,
            t,
            entry.pidx,
            rob_idx_of(
                t, s
            ),
            entry.op.kind,
            entry.op.addr,
            select_pipe[1].doomed
        );
      // A micro-op removed in this cycle still reaches execute, and the unit must drop it
      if (!select_pipe[1].doomed) begin
        // An SC decides against the reservation as it stood when it entered
        // execute. A pair SC of redundant mode fails unless its request goes out.
        rob[t][s].sc_success = resv_at_start[t] && !phase.redundant &&
            arch_resv_addr[t][XLEN-1:3] == entry.op.addr[XLEN-1:3];
        rob[t][s].issued = 1'b1;
        rob[t][s].flush_epoch = flush_epoch[t];
      end
    end

    // Dispatch a group of one thread
    dispatch_thread = int'($urandom % NUM_THREADS);
    if (phase.parked) dispatch_thread = 0;
    lq_need = 0;
    sq_need = 0;
    group   = 0;
    if (!flushed[dispatch_thread] && dispatch_gap[dispatch_thread] == 0) begin
      int t;
      t = dispatch_thread;
      while (group < GROUP_WIDTH && rob_count[t] < ROB_SLOTS - 1 &&
             (dispatch_enable || next_pidx[t] < drain_pidx)) begin
        op_t op;
        int  slot;
        int  free_ckpt;
        op = program_op(t, next_pidx[t]);
        if (op.kind == OP_STORE && sq_need >= int'(sq_free_o[t])) break;
        if (op.kind inside {OP_LOAD, OP_AMO, OP_LR, OP_SC} && lq_need >= int'(lq_free_o[t])) break;
        free_ckpt = -1;
        if (op.kind == OP_BRANCH) begin
          // A checkpoint released in this cycle is reused from the next one on
          for (int c = NUM_CKPTS - 1; c >= 0; c--) begin
            if (!ckpt_busy[t][c] && !ckpt_recent[t][c]) free_ckpt = c;
          end
          if (free_ckpt < 0) break;
        end
        slot = slot_of(t, rob_count[t]);
        rob[t][slot] = empty_entry();
        rob[t][slot].valid = 1'b1;
        rob[t][slot].pidx = next_pidx[t];
        rob[t][slot].op = op;
        rob[t][slot].ckpt = -1;
        rob[t][slot].ready_cycle = cycle + longint'(rand_range(1, 10));
        rob[t][slot].br_mask = '0;
        for (int c = 0; c < NUM_CKPTS; c++) rob[t][slot].br_mask[c] = ckpt_busy[t][c];
        rob[t][slot].rd_used = op.kind != OP_STORE && op.kind != OP_BRANCH && chance(95);
        while (preg_busy[preg_next]) preg_next = (preg_next + 1) % NUM_PREGS;
        rob[t][slot].prd = PREG_W'(preg_next);
        preg_written[preg_next] = 1'b0;
        preg_busy[preg_next] = 1'b1;
        preg_next = (preg_next + 1) % NUM_PREGS;
        if (op.kind == OP_BRANCH) begin
          ckpt_busy[t][free_ckpt] = 1'b1;
          rob[t][slot].ckpt = free_ckpt;
        end
        if (op.kind != OP_BRANCH) begin
          dispatch_i[group].valid = 1'b1;
          dispatch_i[group].thread = t[0];
          dispatch_i[group].rob_idx = rob_idx_of(t, slot);
          dispatch_i[group].is_load = op.kind == OP_LOAD;
          dispatch_i[group].is_store = op.kind == OP_STORE;
          dispatch_i[group].is_amo = op.kind inside {OP_AMO, OP_LR, OP_SC};
          dispatch_i[group].mem_size = op.size;
          dispatch_i[group].br_mask = rob[t][slot].br_mask;
          if (op.kind == OP_STORE) begin
            dispatch_i[group].sq_idx = sq_alloc_idx_o[t][sq_need];
            rob[t][slot].sq_idx = sq_alloc_idx_o[t][sq_need];
            sq_need++;
          end else begin
            dispatch_i[group].lq_idx = lq_alloc_idx_o[t][lq_need];
            rob[t][slot].lq_idx = lq_alloc_idx_o[t][lq_need];
            lq_need++;
          end
        end
        rob_count[t]++;
        next_pidx[t]++;
        group++;
      end
    end

    // Select a ready micro-op for the load/store port
    select_pipe[1] = select_pipe[0];
    select_pipe[0] = empty_select();
    if (ready_o) begin
      int candidates[$];
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int o = 0; o < rob_count[t]; o++) begin
          int slot;
          rob_entry_t entry;
          slot  = slot_of(t, o);
          entry = rob[t][slot];
          if (entry.op.kind == OP_BRANCH || entry.issued || entry.ready_cycle > cycle) continue;
          if (select_pipe[1].valid && select_pipe[1].thread == t && select_pipe[1].slot == slot)
            continue;
          if (entry.op.kind inside {OP_AMO, OP_LR, OP_SC} && (rob_idx_of(
                  t, slot
              ) != rob_head_i[t] || !sq_drained_o[t])) begin
            continue;
          end
          candidates.push_back(t * ROB_SLOTS + slot);
        end
      end
      if (candidates.size() > 0) begin
        int pick;
        pick = candidates[$urandom%candidates.size()];
        select_pipe[0].valid = 1'b1;
        select_pipe[0].thread = pick / ROB_SLOTS;
        select_pipe[0].slot = pick % ROB_SLOTS;
        rob[pick/ROB_SLOTS][pick%ROB_SLOTS].issued = 1'b1;
      end
    end
  endtask

  // Compare a retiring or trapping entry with the reference
  task automatic check_retire(int thread, rob_entry_t entry, logic retiring, logic update = 1'b1);
    logic expect_exc;
    exc_cause_e expect_cause;
    op_t op;
    op = entry.op;
    if (trace_dword != 0 && op.addr[XLEN-1:3] == trace_dword[XLEN-1:3])
      $display(
          "TRACE %0d retire t%0d pidx %0d rob %0d kind %0d addr %h value %h retiring %0d refetch %0d exec %0d",
          cycle,
          thread,
          entry.pidx,
          rob_idx_of(
              thread, rob_head[thread]
          ),
          op.kind,
          op.addr,
          entry.value,
          retiring,
          entry.refetch,
          entry.flush_epoch
      );
    expect_exc   = 1'b0;
    expect_cause = EXC_LOAD_ACCESS;
    if (op.kind == OP_BRANCH) return;
    if (is_misaligned(op.addr, op.size)) begin
      expect_exc   = 1'b1;
      expect_cause = op.kind inside {OP_LOAD, OP_LR} ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
    end else if (is_error(op.addr) && op.kind != OP_STORE) begin
      expect_exc   = 1'b1;
      expect_cause = op.kind inside {OP_LOAD, OP_LR} ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end
    if (entry.refetch && !retiring) return;
    check(entry.exc_valid == expect_exc, $sformatf(
          "t%0d pidx %0d kind %0d addr %h exception %0d expected %0d",
          thread,
          entry.pidx,
          op.kind,
          op.addr,
          entry.exc_valid,
          expect_exc
          ));
    if (expect_exc) begin
      exceptions_seen++;
      check(entry.exc_cause == expect_cause && entry.value == op.addr, $sformatf(
            "t%0d pidx %0d cause %0d mtval %h", thread, entry.pidx, entry.exc_cause, entry.value));
      return;
    end
    case (op.kind)
      OP_LOAD: begin
        logic [XLEN-1:0] expected;
        if (is_device(op.addr)) begin
          expected = arch_device_count.exists(op.addr) ? arch_device_count[op.addr] : '0;
          if (update) arch_device_count[op.addr] = expected + 1;
        end else begin
          expected = extend(arch_read(op.addr, op.size), op.size, op.is_unsigned);
        end
        check(entry.value == expected, $sformatf(
              "t%0d pidx %0d load %h size %0d got %h expected %h",
              thread,
              entry.pidx,
              op.addr,
              op.size,
              entry.value,
              expected
              ));
        if (entry.rd_used) begin
          check(preg_written[entry.prd] && preg_value[entry.prd] == entry.value, $sformatf(
                "t%0d pidx %0d register p%0d not written", thread, entry.pidx, entry.prd));
        end
        retired_loads++;
      end
      OP_STORE: begin
        check(store_view_o[thread][0].valid && store_view_o[thread][0].rob_idx == rob_idx_of(
              thread, rob_head[thread]
              ) && store_view_o[thread][0].addr == op.addr && store_view_o[thread][0].size == op.size &&
                  store_view_o[thread][0].data == extend(
              op.data, op.size, 1'b1), $sformatf(
              "t%0d pidx %0d store view: valid %0d rob %0d/%0d addr %h/%h data %h/%h",
              thread,
              entry.pidx,
              store_view_o[thread][0].valid,
              store_view_o[thread][0].rob_idx,
              rob_idx_of(
                  thread, rob_head[thread]
              ),
              store_view_o[thread][0].addr,
              op.addr,
              store_view_o[thread][0].data,
              extend(
                  op.data, op.size, 1'b1
              )
              ));
        if (!update) begin
          // The copy in thread 1 changes no state of its own
        end else if (is_device(op.addr)) begin
          arch_device_writes++;
        end else if (!is_error(op.addr)) begin
          arch_write(op.addr, op.size, op.data);
          for (int o = 0; o < NUM_THREADS; o++) begin
            if (o != thread && arch_resv_addr[o][XLEN-1:3] == op.addr[XLEN-1:3]) begin
              arch_resv_valid[o] = 1'b0;
            end
          end
        end
        retired_stores++;
      end
      OP_AMO: begin
        logic [XLEN-1:0] old_value;
        old_value = arch_read(op.addr, op.size);
        check(entry.value == extend(old_value, op.size, 1'b0), $sformatf(
              "t%0d pidx %0d amo got %h expected %h",
              thread,
              entry.pidx,
              entry.value,
              extend(
                  old_value, op.size, 1'b0
              )
              ));
        if (update) arch_write(op.addr, op.size, amo_result(op.amo, old_value, op.data, op.size));
        retired_atomics++;
      end
      OP_LR: begin
        logic [XLEN-1:0] expected;
        expected = extend(arch_read(op.addr, op.size), op.size, 1'b0);
        check(entry.value == expected, $sformatf(
              "t%0d pidx %0d lr got %h expected %h", thread, entry.pidx, entry.value, expected));
        arch_resv_valid[thread] = lr_epoch[thread] == flush_epoch[thread];
        arch_resv_addr[thread]  = op.addr;
        retired_atomics++;
      end
      OP_SC: begin
        logic success;
        success = entry.sc_success;
        check(entry.value == (success ? '0 : XLEN'(1)), $sformatf(
              "t%0d pidx %0d sc got %0d expected %0d", thread, entry.pidx, entry.value, !success));
        if (success && update) arch_write(op.addr, op.size, op.data);
        arch_resv_valid[thread] = 1'b0;
        retired_atomics++;
      end
      default: ;
    endcase
  endtask

  // Take the unit's outputs of this cycle
  task automatic sample_outputs();
    int outstanding;

    // Requests
    if (!rst_ni) check(!dmem_req_valid_o, "request valid in reset");
    if (trace_dword != 0 && dmem_req_valid_o && dmem_req_ready_i && dmem_req_addr_o[XLEN-1:3] == trace_dword[XLEN-1:3])
      $display(
          "TRACE %0d req op %0d hart %0d addr %h strb %b wdata %h id %0d",
          cycle,
          dmem_req_op_o,
          dmem_req_hart_o,
          dmem_req_addr_o,
          dmem_req_strb_o,
          dmem_req_wdata_o,
          dmem_req_id_o
      );
    if (trace_dword != 0 && (flush_i[0].valid || flush_i[1].valid)) begin
      $display("TRACE %0d flush %b kinds %0d %0d", cycle, {flush_i[1].valid, flush_i[0].valid},
               flush_i[0].kind, flush_i[1].kind);
    end
    if (trace_dword != 0 && refetch_o.valid)
      $display("TRACE %0d refetch t%0d rob %0d", cycle, refetch_o.thread, refetch_o.rob_idx);
    if (dmem_req_valid_o && dmem_req_ready_i) begin
      int id;
      logic [XLEN-1:0] dword;
      logic [XLEN-1:0] lane;
      id = int'(dmem_req_id_o);
      check(!rsp_pending[id], $sformatf("id %0d reused while outstanding", id));
      dword = {dmem_req_addr_o[XLEN-1:3], 3'b000};
      lane  = '0;
      for (int b = 0; b < 8; b++) lane[8*b+:8] = mem_byte(dword + XLEN'(b));
      rsp_pending[id] = 1'b1;
      rsp_store[id] = 1'b0;
      rsp_hit[id] = !chance(phase.miss_pct) || dmem_req_device_o;
      rsp_due[id] = cycle + DMEM_HIT_LATENCY + (rsp_hit[id] ? 0 : rand_range(3, 30));
      rsp_error[id] = is_error(dmem_req_addr_o);
      rsp_data[id] = lane;
      check(dmem_req_device_o == is_device(dmem_req_addr_o), "device attribute");
      if (dmem_req_device_o) begin
        if (dmem_req_op_o == DOP_LOAD) begin
          logic [XLEN-1:0] count;
          count = device_count.exists(dmem_req_addr_o) ? device_count[dmem_req_addr_o] : '0;
          rsp_data[id] = count;
          device_count[dmem_req_addr_o] = count + 1;
        end else if (dmem_req_op_o == DOP_STORE) begin
          device_writes++;
        end else begin
          fail("atomic to the device region");
        end
        check(
            rob_count[dmem_req_hart_o] > 0 &&
              rob[dmem_req_hart_o][rob_head[dmem_req_hart_o]].op.addr == dmem_req_addr_o,
            "device access not at the head");
      end else if (!rsp_error[id]) begin
        logic success;
        case (dmem_req_op_o)
          DOP_STORE, DOP_SC, DOP_AMO: begin
            success = 1'b1;
            if (dmem_req_op_o == DOP_SC) begin
              success = mem_resv_valid[dmem_req_hart_o] &&
                  mem_resv_dword[dmem_req_hart_o] == dmem_req_addr_o[XLEN-1:3];
              // A pair SC of redundant mode goes out only under thread 0's
              // reservation and takes the outcome of the memory for both copies
              if (cfg_i == CFG_REDUNDANT) begin
                check(
                    arch_resv_valid[0] && arch_resv_addr[0][XLEN-1:3] == dmem_req_addr_o[XLEN-1:3],
                    "paired SC sent without thread 0's reservation");
                for (int t = 0; t < NUM_THREADS; t++) begin
                  if (rob_count[t] > 0 && rob[t][rob_head[t]].op.kind == OP_SC) begin
                    rob[t][rob_head[t]].sc_success = success;
                  end
                end
              end
              rsp_data[id] = success ? '0 : XLEN'(1);
              mem_resv_valid[dmem_req_hart_o] = 1'b0;
            end
            if (dmem_req_op_o == DOP_AMO) begin
              logic [XLEN-1:0] old_value;
              logic [XLEN-1:0] shifted;
              old_value = lane >> {dmem_req_addr_o[2:0], 3'b000};
              shifted = amo_result(
                  dmem_req_amo_o,
                  old_value,
                  dmem_req_wdata_o >> {dmem_req_addr_o[2:0], 3'b000},
                  dmem_req_size_o
              ) << {dmem_req_addr_o[2:0], 3'b000};
              for (int b = 0; b < 8; b++) begin
                if (dmem_req_strb_o[b]) mem[dword+XLEN'(b)] = shifted[8*b+:8];
              end
            end else if (success) begin
              for (int b = 0; b < 8; b++) begin
                if (dmem_req_strb_o[b]) mem[dword+XLEN'(b)] = dmem_req_wdata_o[8*b+:8];
              end
            end
            for (int h = 0; h < NUM_THREADS; h++) begin
              if (h != int'(dmem_req_hart_o) && mem_resv_dword[h] == dmem_req_addr_o[XLEN-1:3]) begin
                mem_resv_valid[h] = 1'b0;
              end
            end
          end
          DOP_LR: begin
            // A flush in the cycle of the request clears the reservation at once
            for (int t = 0; t < NUM_THREADS; t++) begin
              if (t == int'(dmem_req_hart_o) || cfg_i == CFG_REDUNDANT) begin
                lr_epoch[t] = flushed_now[t] ? -1 : flush_epoch[t];
              end
            end
            mem_resv_valid[dmem_req_hart_o] = 1'b1;
            mem_resv_dword[dmem_req_hart_o] = dmem_req_addr_o[XLEN-1:3];
          end
          default: ;
        endcase
      end
      if (dmem_req_op_o == DOP_STORE && !dmem_req_device_o) begin
        rsp_store[id] = 1'b1;
        if (release_queue[dmem_req_hart_o].size() == 0) begin
          fail("store released that never retired");
        end else begin
          release_t expected;
          expected = release_queue[dmem_req_hart_o].pop_front();
          check(
              expected.addr == dmem_req_addr_o && expected.strb == dmem_req_strb_o &&
                (expected.wdata & strb_bits(
              expected.strb)) == (dmem_req_wdata_o & strb_bits(expected.strb)), $sformatf(
              "store release out of order: %h expected %h", dmem_req_addr_o, expected.addr));
        end
      end
    end
    outstanding = $countones(rsp_pending);
    if (outstanding > max_outstanding) max_outstanding = outstanding;

    // Response leaves
    if (dmem_rsp_valid_i) rsp_pending[dmem_rsp_id_i] = 1'b0;

    // Wakeups, confirms and register writes
    if (wakeup_o.valid && wakeup_o.speculative) spec_preg_at[cycle] = wakeup_o.preg;
    if (wakeup_o.valid && !wakeup_o.speculative) nonspec_preg_at[cycle] = wakeup_o.preg;
    if (load_confirm_o.valid && load_confirm_o.hit) hit_preg_at[cycle] = load_confirm_o.preg;
    if (load_confirm_o.valid) begin
      check(spec_preg_at.exists(cycle - 3) && spec_preg_at[cycle-3] == load_confirm_o.preg,
            "confirm without a speculative wakeup three cycles before");
    end
    if (wakeup_o.valid && last_flush_cycle < cycle - 2) begin
      for (int back = 1; back <= 2; back++) begin
        check(!(spec_preg_at.exists(cycle - back) && spec_preg_at[cycle-back] == wakeup_o.preg),
              $sformatf(
              "wakeup of p%0d %0d cycles after its speculative wakeup", wakeup_o.preg, back));
      end
    end
    if (wb_o.valid) begin
      logic announced;
      announced = (hit_preg_at.exists(cycle) && hit_preg_at[cycle] == wb_o.prd) ||
          (nonspec_preg_at.exists(cycle) && nonspec_preg_at[cycle] == wb_o.prd);
      check(announced, $sformatf("write of p%0d without a wakeup in the same cycle", wb_o.prd));
      preg_value[wb_o.prd]   = wb_o.value;
      preg_written[wb_o.prd] = 1'b1;
    end

    // Completions
    for (int port = 0; port < 2; port++) begin
      if (complete_o[port].valid) begin
        int t;
        int s;
        t = int'(complete_o[port].thread);
        s = int'(complete_o[port].rob_idx) - t * ROB_SLOTS;
        if (s < 0 || s >= ROB_SLOTS || !rob[t][s].valid || !rob[t][s].issued ||
            rob[t][s].completed) begin
          fail($sformatf(
               "completion of t%0d rob %0d that is not in flight", t, complete_o[port].rob_idx));
        end else begin
          rob[t][s].completed = 1'b1;
          rob[t][s].value = complete_o[port].value;
          rob[t][s].exc_valid = complete_o[port].exc_valid;
          rob[t][s].exc_cause = complete_o[port].exc_cause;
        end
      end
    end

    // Refetch marks
    if (refetch_o.valid) begin
      int t;
      int s;
      t = int'(refetch_o.thread);
      s = int'(refetch_o.rob_idx) - t * ROB_SLOTS;
      if (s >= 0 && s < ROB_SLOTS && rob[t][s].valid) rob[t][s].refetch = 1'b1;
      else fail("refetch mark of an entry that is not in flight");
    end

    // Store errors
    if (err_o.valid) begin
      check(err_o.kind == ERR_STORE_RESPONSE && is_error(store_err_addr_o), "error report");
      store_errors_seen++;
    end
  endtask

  function automatic logic [XLEN-1:0] strb_bits(logic [DMEM_STRB_W-1:0] strb);
    logic [XLEN-1:0] bits;
    for (int b = 0; b < 8; b++) bits[8*b+:8] = {8{strb[b]}};
    return bits;
  endfunction


  // Reset every model
  task automatic reset_models(logic keep_memory);
    for (int t = 0; t < NUM_THREADS; t++) begin
      prog[t].delete();
      next_pidx[t] = 0;
      rob_head[t]  = 0;
      rob_count[t] = 0;
      ckpt_busy[t] = '0;
      release_queue[t].delete();
      for (int s = 0; s < ROB_SLOTS; s++) rob[t][s] = empty_entry();
      flush_epoch[t]  = 0;
      dispatch_gap[t] = 0;
    end
    arch_resv_valid = '0;
    arch_resv_addr = '0;
    preg_busy = '0;
    mem_resv_valid = '0;
    rsp_pending = '0;
    select_pipe[0] = empty_select();
    select_pipe[1] = empty_select();
    arch_mem.delete();
    foreach (mem[a]) arch_mem[a] = mem[a];
    arch_device_count.delete();
    foreach (device_count[a]) arch_device_count[a] = device_count[a];
    arch_device_writes = device_writes;
    if (!keep_memory) begin
      mem.delete();
      device_count.delete();
    end
  endtask

  // Show what is stuck
  task automatic dump_state();
    for (int t = 0; t < NUM_THREADS; t++) begin
      $display("  thread %0d: rob count %0d idle %0d drained %0d", t, rob_count[t], idle_o[t],
               sq_drained_o[t]);
      for (int o = 0; o < rob_count[t] && o < 4; o++) begin
        rob_entry_t entry;
        entry = rob[t][slot_of(t, o)];
        $display("    rob %0d kind %0d addr %h issued %0d completed %0d lq %0d sq %0d", o,
                 entry.op.kind, entry.op.addr, entry.issued, entry.completed, entry.lq_idx,
                 entry.sq_idx);
      end
    end
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (dut.lq_entry[e].valid) begin
        $display("  lq %0d state %0d rob %0d older %h wait %h %h", e, dut.lq_entry[e].state,
                 dut.lq_entry[e].rob_idx, dut.lq_entry[e].older, dut.lq_entry[e].wait_free,
                 dut.lq_entry[e].wait_addr);
      end
    end
    for (int s = 0; s < SQ_ENTRIES; s++) begin
      if (dut.sq_entry[s].valid) begin
        $display("  sq %0d rob %0d committed %0d addr %h", s, dut.sq_entry[s].rob_idx,
                 dut.sq_entry[s].committed, dut.sq_entry[s].addr);
      end
    end
    $display("  pending responses %b", rsp_pending);
  endtask

  function automatic config_e phase_config(phase_t p);
    if (p.redundant) return CFG_REDUNDANT;
    return p.parked ? CFG_SPLIT_PARKED : CFG_SPLIT_BOTH;
  endfunction

  // Run one phase
  task automatic run_phase(phase_t p);
    int errors_before;
    int loads_before;
    int stores_before;
    int atomics_before;
    int drain_wait;
    int idle_cycles;
    int forwarded_before;
    int partial_before;
    int predicted_before;
    int refetches_before;
    int exceptions_before;
    forwarded_before = forwarded_seen;
    partial_before = partial_holds;
    predicted_before = predicted_holds;
    refetches_before = refetches;
    exceptions_before = exceptions_seen;
    errors_before = errors;
    loads_before = retired_loads;
    stores_before = retired_stores;
    atomics_before = retired_atomics;
    phase = p;
    if (cfg_i != phase_config(p)) arch_resv_valid = '0;
    cfg_i = phase_config(p);
    // Drop operations made for an earlier phase and never retired
    for (int t = 0; t < NUM_THREADS; t++) begin
      while (prog[t].size() > next_pidx[t]) void'(prog[t].pop_back());
    end
    if (p.redundant) next_pidx[1] = next_pidx[0];
    store_errors_expected = 0;
    store_errors_seen = 0;
    max_outstanding = 0;
    timing_checked = 0;
    $display("[%0d] phase %s: start", cycle, p.name);
    for (int c = 0; c < p.cycles; c++) begin
      if (p.reset_midway && c == p.cycles / 2) begin
        @(negedge clk_i);
        // Take the error report of the last cycle before reset clears it
        if (err_o.valid) store_errors_seen++;
        rst_ni = 1'b0;
        dmem_rsp_valid_i = 1'b0;
        dispatch_i = '0;
        exec_i = '0;
        retire_i = '0;
        flush_i = '0;
        br_clear_i = '0;
        #1;
        check(!dmem_req_valid_o, "request valid in reset");
        reset_models(1'b1);
        repeat (3) @(negedge clk_i);
        rst_ni = 1'b1;
        $display("[%0d] phase %s: reset in mid-traffic", cycle, p.name);
      end
      step(1'b1);
    end

    // Stop dispatch and let everything drain. Refetched micro-ops up to the last
    // one dispatched may come again, so that both copies of redundant mode can pair.
    drain_pidx  = next_pidx[0] > next_pidx[1] ? next_pidx[0] : next_pidx[1];
    drain_wait  = 0;
    idle_cycles = 0;
    while (drain_wait < 3000 && idle_cycles < 4) begin
      step(1'b0);
      drain_wait++;
      if (rob_count[0] == 0 && rob_count[1] == 0 && &idle_o && rsp_pending == '0) idle_cycles++;
      else idle_cycles = 0;
    end
    check(rob_count[0] == 0 && rob_count[1] == 0 && &idle_o, "unit did not drain");
    if (rob_count[0] != 0 || rob_count[1] != 0 || !(&idle_o)) dump_state();
    check(store_errors_seen == store_errors_expected, $sformatf(
          "store errors %0d reported, %0d expected", store_errors_seen, store_errors_expected));
    check(device_writes == arch_device_writes, $sformatf(
          "device writes %0d, %0d retired", device_writes, arch_device_writes));
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(release_queue[t].size() == 0, "store not released");
    end
    foreach (arch_mem[a]) check(mem_byte(a) == arch_mem[a], $sformatf("memory at %h", a));
    if (p.check_timing) check(timing_checked > 0, "no load reached the hit timing");
    if (p.need_forwarding) begin
      check(forwarded_seen > forwarded_before, "no load was forwarded");
      check(partial_holds > partial_before, "no load was held on a partial overlap");
      check(predicted_holds > predicted_before, "no load was held by the load-wait predictor");
      check(refetches > refetches_before, "no ordering violation was marked");
    end
    if (p.need_exceptions) check(exceptions_seen > exceptions_before, "no exception was taken");
    if (p.atomic_pct > 0) check(retired_atomics > atomics_before, "no atomic retired");
    if (p.miss_pct >= 40)
      check(max_outstanding == DMEM_IDS, "the port never had every id outstanding");
    if (errors == errors_before) tests_passed++;
    else tests_failed++;
    $display("[%0d] phase %s: %s, %0d loads, %0d stores, %0d atomics retired", cycle, p.name,
             errors == errors_before ? "pass" : "FAIL", retired_loads - loads_before,
             retired_stores - stores_before, retired_atomics - atomics_before);
    $display(
        "[%0d] phase %s: %0d forwarded, %0d partial holds, %0d predicted holds, %0d refetches, %0d exceptions, %0d outstanding at most, %0d timed loads",
        cycle, p.name, forwarded_seen - forwarded_before, partial_holds - partial_before,
        predicted_holds - predicted_before, refetches - refetches_before,
        exceptions_seen - exceptions_before, max_outstanding, timing_checked);
  endtask

  // Exact load-to-use timing of a pipeline load that hits. The model adds the
  // address itself and expects the request in the next cycle, the wakeup one
  // cycle after the request and the register write four cycles after it.
  logic [PREG_W-1:0] agen_preg [longint];
  logic [  XLEN-1:0] agen_addr [longint];
  logic [PREG_W-1:0] timed_preg[longint];
  task automatic check_hit_timing();
    logic [XLEN-1:0] addr;
    addr = exec_i.src1 + {{(XLEN - 32) {exec_i.payload.imm[31]}}, exec_i.payload.imm};
    if (flush_i[0].valid || flush_i[1].valid) last_flush_cycle = cycle;
    if (exec_i.valid && exec_i.payload.fu == FU_LOAD && exec_i.payload.rd_used &&
        (addr & DEVICE_MASK) != (DEVICE_BASE & DEVICE_MASK) &&
        !is_misaligned(
            addr, exec_i.payload.mem_size
        )) begin
      agen_preg[cycle] = exec_i.payload.prd;
      agen_addr[cycle] = addr;
    end
    if (agen_preg.exists(cycle - 1) && phase.check_timing && last_flush_cycle < cycle - 1) begin
      check(dmem_req_valid_o && dmem_req_op_o == DOP_LOAD && dmem_req_addr_o == agen_addr[cycle-1],
            "a load was not sent in the cycle after its address stage");
      if (dmem_req_valid_o && dmem_req_ready_i && dmem_req_addr_o == agen_addr[cycle-1]) begin
        timed_preg[cycle] = agen_preg[cycle-1];
      end
    end
    if (timed_preg.exists(cycle - 1) && phase.check_timing && last_flush_cycle < cycle - 1) begin
      check(wakeup_o.valid && wakeup_o.speculative && wakeup_o.preg == timed_preg[cycle-1],
            "no speculative wakeup one cycle after the request");
    end
    if (timed_preg.exists(cycle - 4) && phase.check_timing && last_flush_cycle < cycle - 4) begin
      check(wb_o.valid && wb_o.prd == timed_preg[cycle-4] && complete_o[0].valid,
            "no register write four cycles after the request");
      timing_checked++;
    end
  endtask

  // Count the cases a phase must reach; the values are never used as expected results
  task automatic count_coverage();
    if (dut.u_load.token_l3.valid && dut.u_load.token_l3.search && dut.u_load.l3_forward_q &&
        !dut.u_load.l3_hold_q) begin
      forwarded_seen++;
    end
    if (dut.u_load.l2_hold && dut.u_load.fwd_partial) partial_holds++;
    if (dut.u_load.l2_hold && !dut.u_load.fwd_partial) predicted_holds++;
    if (load_confirm_o.valid && !load_confirm_o.hit) cancels++;
  endtask

  // Run one cycle of the random phases in the process below, which holds the
  // only copy of the input and output models. The random draws of those
  // models come from that process's own generator.
  logic step_busy = 1'b0;
  logic step_dispatching;

  task automatic step(logic dispatching);
    step_dispatching = dispatching;
    step_busy = 1'b1;
    wait (!step_busy);
  endtask

  always begin : step_process
    wait (step_busy);
    @(negedge clk_i);
    dispatch_enable = step_dispatching;
    drive_inputs();
    #1;
    sample_outputs();
    check_hit_timing();
    count_coverage();
    mark_pending_last = mark_pending_o;
    cycle++;
    step_busy = 1'b0;
  end

  // Record the directed cases, which drive the unit one cycle at a time. The
  // memory model below answers the accepted requests in order of acceptance.
  typedef struct {
    longint          cycle;
    dmem_op_e        op;
    logic            hart;
    logic            device;
    logic [XLEN-1:0] addr;
    logic [XLEN-1:0] wdata;
  } d_request_t;

  typedef struct {
    longint               cycle;
    logic                 thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [XLEN-1:0]      value;
    logic                 exc_valid;
  } d_completion_t;

  d_request_t d_requests[$];
  d_completion_t d_completions[$];
  wb_t d_writes[$];
  err_t d_errors[$];
  refetch_t d_marks[$];
  int d_rsp_id[$];
  longint d_rsp_due[$];
  logic [XLEN-1:0] d_rsp_data[$];
  logic d_rsp_fault[$];
  logic d_fault_device;
  logic [XLEN-1:0] d_mem[logic [XLEN-4:0]];
  logic [XLEN-1:0] d_device[logic [XLEN-1:0]];
  logic [NUM_THREADS-1:0] d_resv_valid;
  logic [NUM_THREADS-1:0][XLEN-4:0] d_resv_dword;
  logic d_hold_responses;
  int d_latency;
  string d_name;
  int d_errors_before;

  function automatic logic [XLEN-1:0] d_read(logic [XLEN-1:0] addr);
    if (d_mem.exists(addr[XLEN-1:3])) return d_mem[addr[XLEN-1:3]];
    return {addr[31:0] ^ 32'h0bad_cafe, addr[31:0]};
  endfunction

  // Take an accepted request into the memory model
  task automatic d_accept();
    d_request_t request;
    logic [XLEN-1:0] lane;
    logic [XLEN-1:0] data;
    logic [XLEN-1:0] mask;
    logic fault;
    request.cycle = cycle;
    request.op = dmem_req_op_o;
    request.hart = dmem_req_hart_o;
    request.device = dmem_req_device_o;
    request.addr = dmem_req_addr_o;
    request.wdata = dmem_req_wdata_o;
    d_requests.push_back(request);
    lane  = d_read(dmem_req_addr_o);
    mask  = strb_bits(dmem_req_strb_o);
    data  = lane;
    fault = dmem_req_device_o ? d_fault_device : is_error(dmem_req_addr_o);
    if (dmem_req_device_o && !fault) begin
      data = d_device.exists(dmem_req_addr_o) ? d_device[dmem_req_addr_o] : '0;
      if (dmem_req_op_o == DOP_LOAD) d_device[dmem_req_addr_o] = data + 1;
    end else if (!fault) begin
      case (dmem_req_op_o)
        DOP_STORE: d_mem[dmem_req_addr_o[XLEN-1:3]] = (lane & ~mask) | (dmem_req_wdata_o & mask);
        DOP_AMO: begin
          logic [XLEN-1:0] shift;
          shift = {dmem_req_addr_o[2:0], 3'b000};
          d_mem[dmem_req_addr_o[XLEN-1:3]] = (lane & ~mask) |
              (mask & (amo_result(dmem_req_amo_o, lane >> shift, dmem_req_wdata_o >> shift,
                                  dmem_req_size_o) << shift));
        end
        DOP_LR: begin
          d_resv_valid[dmem_req_hart_o] = 1'b1;
          d_resv_dword[dmem_req_hart_o] = dmem_req_addr_o[XLEN-1:3];
        end
        DOP_SC: begin
          logic success;
          success = d_resv_valid[dmem_req_hart_o] &&
              d_resv_dword[dmem_req_hart_o] == dmem_req_addr_o[XLEN-1:3];
          if (success) begin
            d_mem[dmem_req_addr_o[XLEN-1:3]] = (lane & ~mask) | (dmem_req_wdata_o & mask);
          end
          d_resv_valid[dmem_req_hart_o] = 1'b0;
          data = success ? '0 : XLEN'(1);
        end
        default:   ;
      endcase
    end
    d_rsp_id.push_back(int'(dmem_req_id_o));
    d_rsp_due.push_back(cycle + longint'(d_latency));
    d_rsp_data.push_back(data);
    d_rsp_fault.push_back(fault);
  endtask

  // Clear the per-cycle inputs
  task automatic d_idle();
    dispatch_i = '0;
    exec_i = '0;
    retire_i = '0;
    flush_i = '0;
    br_clear_i = '0;
    dmem_rsp_valid_i = 1'b0;
    dmem_rsp_id_i = '0;
    dmem_rsp_rdata_i = '0;
    dmem_rsp_error_i = 1'b0;
  endtask

  // Run one cycle with the inputs set so far and record the outputs. The
  // cycle runs in the process below, and a call only hands it over and waits,
  // because Verilator copies a task's body into each of its callers, and the
  // directed cases call this one from more than a hundred places.
  logic d_step_busy = 1'b0;

  task automatic d_step();
    d_step_busy = 1'b1;
    wait (!d_step_busy);
  endtask

  always begin : d_step_process
    d_completion_t completion;
    wait (d_step_busy);
    if (!d_hold_responses && d_rsp_id.size() > 0 && d_rsp_due[0] <= cycle) begin
      dmem_rsp_valid_i = 1'b1;
      dmem_rsp_id_i = DMEM_ID_W'(d_rsp_id.pop_front());
      dmem_rsp_rdata_i = d_rsp_data.pop_front();
      dmem_rsp_error_i = d_rsp_fault.pop_front();
      void'(d_rsp_due.pop_front());
    end
    #1;
    if (dmem_req_valid_o && dmem_req_ready_i) d_accept();
    for (int port = 0; port < 2; port++) begin
      if (complete_o[port].valid) begin
        completion.cycle = cycle;
        completion.thread = complete_o[port].thread;
        completion.rob_idx = complete_o[port].rob_idx;
        completion.value = complete_o[port].value;
        completion.exc_valid = complete_o[port].exc_valid;
        d_completions.push_back(completion);
      end
    end
    if (wb_o.valid) d_writes.push_back(wb_o);
    if (err_o.valid) d_errors.push_back(err_o);
    if (refetch_o.valid) d_marks.push_back(refetch_o);
    @(negedge clk_i);
    d_idle();
    cycle++;
    d_step_busy = 1'b0;
  end

  task automatic d_steps(int count);
    repeat (count) d_step();
  endtask

  // Start a case from reset in the given configuration
  task automatic d_start(string name, config_e config_value);
    d_name = name;
    phase.name = name;
    d_errors_before = errors;
    $display("[%0d] directed %s: start", cycle, name);
    rst_ni = 1'b0;
    d_idle();
    cfg_i = config_value;
    access_stop_i = 1'b0;
    dmem_req_ready_i = 1'b1;
    store_release_allow_i = '1;
    head_words_agree_i = 1'b1;
    arch_pc_i = '0;
    rob_head_i = '0;
    d_requests.delete();
    d_completions.delete();
    d_writes.delete();
    d_errors.delete();
    d_marks.delete();
    d_rsp_id.delete();
    d_rsp_due.delete();
    d_rsp_data.delete();
    d_rsp_fault.delete();
    d_fault_device = 1'b0;
    d_resv_valid = '0;
    d_hold_responses = 1'b0;
    d_latency = DMEM_HIT_LATENCY;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    d_steps(2);
  endtask

  task automatic d_finish();
    d_steps(4);
    check(d_rsp_id.size() == 0, "a response is still owed at the end of the case");
    if (errors == d_errors_before) tests_passed++;
    else tests_failed++;
    $display("[%0d] directed %s: %s, %0d requests", cycle, d_name,
             errors == d_errors_before ? "pass" : "FAIL", d_requests.size());
  endtask

  // Drive one micro-op into dispatch and return its queue index
  task automatic d_dispatch(int thread, int slot, op_kind_e kind, mem_size_e size, br_mask_t mask,
                            output int index);
    dispatch_i[0].valid = 1'b1;
    dispatch_i[0].thread = thread[0];
    dispatch_i[0].rob_idx = rob_idx_of(thread, slot);
    dispatch_i[0].is_load = kind == OP_LOAD;
    dispatch_i[0].is_store = kind == OP_STORE;
    dispatch_i[0].is_amo = kind inside {OP_AMO, OP_LR, OP_SC};
    dispatch_i[0].mem_size = size;
    dispatch_i[0].br_mask = mask;
    if (kind == OP_STORE) begin
      index = int'(sq_alloc_idx_o[thread][0]);
      dispatch_i[0].sq_idx = sq_alloc_idx_o[thread][0];
    end else begin
      index = int'(lq_alloc_idx_o[thread][0]);
      dispatch_i[0].lq_idx = lq_alloc_idx_o[thread][0];
    end
    d_step();
  endtask

  // Set up the address stage of one micro-op for the next step
  task automatic d_exec(int thread, int slot, op_kind_e kind, amo_op_e amo, int index,
                        logic [XLEN-1:0] addr, logic [XLEN-1:0] data, mem_size_e size,
                        br_mask_t mask, int prd);
    exec_i.valid = 1'b1;
    exec_i.payload.thread = thread[0];
    exec_i.payload.rob_idx = rob_idx_of(thread, slot);
    exec_i.payload.fu = kind == OP_LOAD ? FU_LOAD : kind == OP_STORE ? FU_STORE : FU_AMO;
    exec_i.payload.op = kind == OP_LR ? AMO_LR : kind == OP_SC ? AMO_SC : amo;
    exec_i.payload.prd = PREG_W'(prd);
    exec_i.payload.rd_used = kind != OP_STORE;
    exec_i.payload.imm = '0;
    exec_i.payload.pc = pc_of(slot);
    exec_i.payload.br_mask = mask;
    exec_i.payload.lq_idx = LQ_IDX_W'(index);
    exec_i.payload.sq_idx = SQ_IDX_W'(index);
    exec_i.payload.mem_size = size;
    exec_i.payload.head_only = kind inside {OP_AMO, OP_LR, OP_SC};
    exec_i.src1 = addr;
    exec_i.src2 = data;
  endtask

  task automatic d_retire(int thread, int slot, op_kind_e kind, int index);
    retire_i[thread][0].valid = 1'b1;
    retire_i[thread][0].rob_idx = rob_idx_of(thread, slot);
    retire_i[thread][0].pc = pc_of(slot);
    retire_i[thread][0].is_load = kind == OP_LOAD;
    retire_i[thread][0].is_store = kind == OP_STORE;
    retire_i[thread][0].lq_idx = LQ_IDX_W'(index);
    retire_i[thread][0].sq_idx = SQ_IDX_W'(index);
    retire_i[thread][0].fu = kind == OP_LOAD ? FU_LOAD : kind == OP_STORE ? FU_STORE : FU_AMO;
  endtask

  // Put the head of a thread at a ROB slot
  task automatic d_head(int thread, int slot);
    rob_head_i[thread] = rob_idx_of(thread, slot);
    arch_pc_i[thread]  = pc_of(slot);
  endtask

  // Wait for the completion of a ROB entry and return its value
  task automatic d_wait_completion(int thread, int slot, int limit, output logic found,
                                   output logic [XLEN-1:0] value);
    found = 1'b0;
    value = '0;
    for (int c = 0; c <= limit && !found; c++) begin
      foreach (d_completions[i]) begin
        if (!found && d_completions[i].thread == thread[0] &&
            d_completions[i].rob_idx == rob_idx_of(
                thread, slot
            )) begin
          found = 1'b1;
          value = d_completions[i].value;
          check(!d_completions[i].exc_valid, $sformatf(
                "t%0d slot %0d completed with an exception", thread, slot));
        end
      end
      if (!found) d_step();
    end
  endtask

  function automatic int d_count_completions(int thread, int slot);
    int count;
    count = 0;
    foreach (d_completions[i]) begin
      if (d_completions[i].thread == thread[0] && d_completions[i].rob_idx == rob_idx_of(
              thread, slot
          )) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int d_count_writes(int prd, int from = 0);
    int count;
    count = 0;
    for (int i = from; i < d_writes.size(); i++) if (int'(d_writes[i].prd) == prd) count++;
    return count;
  endfunction

  function automatic int d_count_errors(err_kind_e kind);
    int count;
    count = 0;
    foreach (d_errors[i]) if (d_errors[i].kind == kind) count++;
    return count;
  endfunction

  function automatic int d_count_requests(dmem_op_e op);
    int count;
    count = 0;
    foreach (d_requests[i]) if (d_requests[i].op == op) count++;
    return count;
  endfunction

  function automatic dmem_op_e d_op_of(op_kind_e kind);
    case (kind)
      OP_AMO:   return DOP_AMO;
      OP_LR:    return DOP_LR;
      OP_SC:    return DOP_SC;
      OP_STORE: return DOP_STORE;
      default:  return DOP_LOAD;
    endcase
  endfunction

  // Run one pair operation of redundant mode, the copies a gap apart, with a
  // younger load of the first copy's thread issued in the gap
  task automatic d_pair_run(op_kind_e kind, amo_op_e amo, logic [XLEN-1:0] addr,
                            logic [XLEN-1:0] data, int first, int gap, int slot);
    int index[NUM_THREADS];
    int younger;
    int second;
    int requests_before;
    int writes_before;
    int ready_cycles;
    int pair_requests;
    logic found;
    logic local_fail;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected;
    logic [XLEN-1:0] expected_memory;
    second = 1 - first;
    requests_before = d_requests.size();
    writes_before = d_writes.size();
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, slot, kind, SIZE_D, '0, index[t]);
    d_dispatch(first, slot + 1, OP_LOAD, SIZE_D, '0, younger);
    for (int t = 0; t < NUM_THREADS; t++) d_head(t, slot);

    // Expected result from the memory model, taken before the access
    local_fail = kind == OP_SC &&
        !(dut.u_resv.resv_q[0].valid && dut.u_resv.resv_q[0].dword == addr[XLEN-1:3]);
    expected_memory = d_read(addr);
    case (kind)
      OP_AMO: begin
        expected = d_read(addr);
        expected_memory = amo_result(amo, d_read(addr), data, SIZE_D);
      end
      OP_LR:   expected = d_read(addr);
      OP_SC: begin
        expected = !local_fail && d_resv_valid[0] && d_resv_dword[0] == addr[XLEN-1:3] ? '0 :
            XLEN'(1);
        if (expected == '0) expected_memory = data;
      end
      default: expected = d_device.exists(addr) ? d_device[addr] : '0;
    endcase

    // Issue the first copy, then other work, then the second copy
    d_exec(first, slot, kind, amo, index[first], addr, data, SIZE_D, '0, 10 + first);
    d_step();
    ready_cycles = 0;
    for (int c = 0; c < gap; c++) begin
      if (ready_o) ready_cycles++;
      if (c == 2) begin
        d_exec(first, slot + 1, OP_LOAD, AMO_ADD, younger, REGION_BASE + 64'h200, '0, SIZE_D, '0,
               20);
      end
      d_step();
    end
    check(ready_cycles > gap / 2, "queue M was held while a copy waited");
    check(
        d_requests.size() == requests_before + 1 && d_requests[$].op == DOP_LOAD &&
              d_requests[$].hart == first[0] && d_requests[$].addr == REGION_BASE + 64'h200,
        "the younger load did not go out alone while the first copy waited");
    d_exec(second, slot, kind, amo, index[second], addr, data, SIZE_D, '0, 10 + second);
    d_step();

    // Both copies complete with one result, from one request or none
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_wait_completion(t, slot, 40, found, value);
      check(found && value == expected, $sformatf(
            "%s copy t%0d: found %0d value %h expected %h", d_name, t, found, value, expected));
    end
    d_steps(2);
    pair_pending_check(!local_fail);
    pair_requests = 0;
    for (int i = requests_before + 1; i < d_requests.size(); i++) begin
      check(d_requests[i].op == d_op_of(kind
            ) && !d_requests[i].hart && d_requests[i].addr == addr &&
                d_requests[i].device == is_device(
            addr), $sformatf(
            "%s: request op %0d hart %0d addr %h",
            d_name,
            d_requests[i].op,
            d_requests[i].hart,
            d_requests[i].addr
            ));
      pair_requests++;
    end
    check(pair_requests == (local_fail ? 0 : 1), $sformatf(
          "%s: %0d requests for the pair", d_name, pair_requests));
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(d_count_completions(t, slot) == 1 && d_count_writes(10 + t, writes_before) == 1,
            $sformatf(
            "%s: copy t%0d completed %0d times, written %0d times",
            d_name,
            t,
            d_count_completions(
                t, slot
            ),
            d_count_writes(
                10 + t, writes_before
            )
            ));
    end
    if (!is_device(addr)) begin
      check(d_read(addr) == expected_memory, $sformatf(
            "%s: memory %h expected %h", d_name, d_read(addr), expected_memory));
    end

    // Retire both copies together, with the refetch that follows an atomic
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_retire(t, slot, kind, index[t]);
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_THREAD;
    end
    d_step();
    d_steps(3);
    check(performed_pending_o == '0, "performed_pending still set after the pair retired");
  endtask

  // Check the pending state of a performed pair before it retires
  task automatic pair_pending_check(logic performed);
    if (performed) begin
      check(performed_pending_o == '1, "performed_pending not set for both copies");
      for (int t = 0; t < NUM_THREADS; t++) begin
        check(pending_preg_o[t].valid && int'(pending_preg_o[t].preg) == 10 + t, $sformatf(
              "pending register of t%0d is p%0d", t, pending_preg_o[t].preg));
      end
    end else begin
      check(performed_pending_o == '0, "performed_pending set without a request");
    end
  endtask

  // Check that every queue of both threads is empty again
  task automatic d_check_empty();
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(lq_free_o[t] == lq_share(cfg_i, t[0]) && sq_free_o[t] == sq_share(cfg_i, t[0]),
            $sformatf(
            "%s: t%0d queues not empty (%0d, %0d free)", d_name, t, lq_free_o[t], sq_free_o[t]));
    end
  endtask

  // Retire an atomic with the thread flush of its refetch and drain the unit
  task automatic d_retire_flushed(int thread, int slot, op_kind_e kind, int index);
    d_retire(thread, slot, kind, index);
    flush_i[thread].valid = 1'b1;
    flush_i[thread].kind  = FLUSH_THREAD;
    d_step();
    d_steps(3);
    d_check_empty();
  endtask

  // Retire both copies of a pair, with the thread flush that follows an AMO or
  // SC when asked, and end the case with empty queues
  task automatic d_retire_pair(op_kind_e kind, int index[NUM_THREADS], logic flush);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_retire(t, 0, kind, index[t]);
      if (flush) begin
        flush_i[t].valid = 1'b1;
        flush_i[t].kind  = FLUSH_THREAD;
      end
    end
    d_step();
    d_steps(3);
    d_check_empty();
    d_finish();
  endtask

  task automatic d_case_pairs();
    d_start("pair amo, thread 0 first", CFG_REDUNDANT);
    d_pair_run(OP_AMO, AMO_ADD, REGION_BASE + 64'h40, 64'd5, 0, 12, 0);
    d_check_empty();
    d_finish();

    d_start("pair amo, thread 1 first", CFG_REDUNDANT);
    d_pair_run(OP_AMO, AMO_SWAP, REGION_BASE + 64'h48, 64'h1234_5678_9abc_def0, 1, 25, 0);
    d_check_empty();
    d_finish();

    d_start("pair lr then sc", CFG_REDUNDANT);
    d_pair_run(OP_LR, AMO_LR, REGION_BASE + 64'h50, '0, 1, 9, 0);
    d_pair_run(OP_SC, AMO_SC, REGION_BASE + 64'h50, 64'h77, 0, 15, 2);
    check(d_read(REGION_BASE + 64'h50) == 64'h77, "the paired SC did not write");
    d_check_empty();
    d_finish();

    d_start("pair sc without a reservation", CFG_REDUNDANT);
    d_pair_run(OP_SC, AMO_SC, REGION_BASE + 64'h58, 64'h99, 1, 7, 0);
    d_check_empty();
    d_finish();

    d_start("pair device load", CFG_REDUNDANT);
    d_device[DEVICE_BASE+64'h10] = 64'd41;
    d_pair_run(OP_LOAD, AMO_ADD, DEVICE_BASE + 64'h10, '0, 0, 18, 0);
    d_pair_run(OP_LOAD, AMO_ADD, DEVICE_BASE + 64'h10, '0, 1, 6, 2);
    check(d_device[DEVICE_BASE+64'h10] == 64'd43, "device register not read exactly twice");
    d_check_empty();
    d_finish();
  endtask

  task automatic d_case_mismatch();
    int index[NUM_THREADS];
    d_start("pair operand mismatch", CFG_REDUNDANT);
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_AMO, SIZE_D, '0, index[t]);
    for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
    d_exec(0, 0, OP_AMO, AMO_ADD, index[0], REGION_BASE + 64'h60, 64'd5, SIZE_D, '0, 10);
    d_step();
    d_steps(4);
    d_exec(1, 0, OP_AMO, AMO_ADD, index[1], REGION_BASE + 64'h60, 64'd6, SIZE_D, '0, 11);
    d_step();
    d_steps(20);
    check(d_requests.size() == 0, "a pair whose data differ was sent");
    check(d_errors.size() == 1 && d_errors[0].kind == ERR_DIVERGENCE && !d_errors[0].thread,
          $sformatf("%0d error reports for a data mismatch", d_errors.size()));
    check(d_completions.size() == 0, "a copy of a mismatched pair completed");

    // Recover, then try a device load pair whose addresses differ
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_RECOVERY;
    end
    d_step();
    d_steps(3);
    d_check_empty();
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_LOAD, SIZE_D, '0, index[t]);
    d_exec(1, 0, OP_LOAD, AMO_ADD, index[1], DEVICE_BASE + 64'h8, '0, SIZE_D, '0, 11);
    d_step();
    d_exec(0, 0, OP_LOAD, AMO_ADD, index[0], DEVICE_BASE + 64'h18, '0, SIZE_D, '0, 10);
    d_step();
    d_steps(15);
    check(d_requests.size() == 0, "a device pair whose addresses differ was sent");
    check(d_count_errors(ERR_DIVERGENCE) == 2, "no second divergence report");
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_RECOVERY;
    end
    d_step();
    d_steps(3);
    d_check_empty();
    d_finish();
  endtask

  // Issue both copies of a device store pair at slot 0, a cycle apart
  task automatic d_device_store_pair(logic [NUM_THREADS-1:0] issue,
                                     logic [NUM_THREADS-1:0][XLEN-1:0] addr,
                                     logic [NUM_THREADS-1:0][XLEN-1:0] data,
                                     ref int index[NUM_THREADS]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (issue[t]) d_dispatch(t, 0, OP_STORE, SIZE_D, '0, index[t]);
    end
    for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (issue[t]) begin
        d_exec(t, 0, OP_STORE, AMO_ADD, index[t], addr[t], data[t], SIZE_D, '0, 0);
        d_step();
      end
    end
  endtask

  // A flush broadcast in the cycle of the unit's own check of a differing pair
  // removes what was compared. Neither a fault nor a report may outlive it,
  // and the agreeing pair that follows must go out once.
  task automatic d_case_mismatch_flush();
    int index[NUM_THREADS];
    int check_step;
    logic found;
    logic [XLEN-1:0] value;
    logic [NUM_THREADS-1:0] flushed;
    logic [NUM_THREADS-1:0][XLEN-1:0] good_addr;
    logic [NUM_THREADS-1:0][XLEN-1:0] good_data;
    logic [NUM_THREADS-1:0][XLEN-1:0] bad_addr;
    logic [NUM_THREADS-1:0][XLEN-1:0] bad_data;
    good_addr = {DEVICE_BASE + 64'h410, DEVICE_BASE + 64'h410};
    good_data = {64'd5, 64'd5};
    bad_addr = {DEVICE_BASE + 64'h418, DEVICE_BASE + 64'h410};
    bad_data = {64'd5, 64'd9};

    // Find the cycle of the check from the report of a run without a flush
    d_start("device store pair mismatch", CFG_REDUNDANT);
    d_device_store_pair('1, bad_addr, good_data, index);
    check_step = -1;
    for (int s = 0; s < 20 && check_step < 0; s++) begin
      d_step();
      if (d_count_errors(ERR_DIVERGENCE) != 0) check_step = s - 1;
    end
    check(check_step >= 0, "no divergence report for device stores whose addresses differ");
    $display("[%0d] directed %s: checked %0d cycles after the second copy", cycle, d_name,
             check_step);
    check(d_requests.size() == 0, "a device store pair whose addresses differ was sent");
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_RECOVERY;
    end
    d_step();
    d_steps(3);
    d_check_empty();
    d_finish();
    if (check_step < 0) return;

    // Flush both copies, then copy 0 alone, then copy 1 alone, in that cycle
    for (int variant = 0; variant < 3; variant++) begin
      flushed = variant == 0 ? 2'b11 : variant == 1 ? 2'b01 : 2'b10;
      d_start($sformatf("pair check in the cycle of a flush of t%s",
                        variant == 0 ? "0 and t1" : variant == 1 ? "0" : "1"), CFG_REDUNDANT);
      if (variant == 1) d_device_store_pair('1, good_addr, bad_data, index);
      else d_device_store_pair('1, bad_addr, good_data, index);
      d_steps(check_step);
      check(d_errors.size() == 0, "divergence reported before the flush cycle");
      for (int t = 0; t < NUM_THREADS; t++) begin
        flush_i[t].valid = flushed[t];
        flush_i[t].kind  = variant == 0 ? FLUSH_RECOVERY : FLUSH_THREAD;
      end
      d_step();
      d_steps(6);
      check(d_errors.size() == 0, $sformatf(
            "%0d reports of a check whose copies the flush removed", d_errors.size()));
      check(d_requests.size() == 0, "a store left from a pair that disagreed");

      // Refetch the flushed copies with the agreeing store
      d_device_store_pair(flushed, good_addr, good_data, index);
      for (int t = 0; t < NUM_THREADS; t++) begin
        d_wait_completion(t, 0, 40, found, value);
        check(found, $sformatf("t%0d copy of the agreeing pair did not complete", t));
      end
      check(d_requests.size() == 1 && d_requests[0].op == DOP_STORE && !d_requests[0].hart &&
            d_requests[0].device && d_requests[0].addr == good_addr[0] &&
            d_requests[0].wdata == good_data[0], $sformatf(
            "the agreeing pair sent %0d requests, not one store of thread 0", d_requests.size()));
      check(d_errors.size() == 0, "a divergence was reported during the case");
      d_retire_pair(OP_STORE, index, 1'b0);
    end
  endtask

  // A thread flush of one copy in the cycle of the check that fails an
  // uncovered SC pair leaves the other copy waiting, and the pair fails
  // together once the flushed copy comes back
  task automatic d_case_sc_fail_flush();
    int index[NUM_THREADS];
    int check_step;
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] addr;
    addr = REGION_BASE + 64'h158;
    for (int gone = 0; gone < NUM_THREADS; gone++) begin
      d_start($sformatf("sc pair check in the cycle of a flush of t%0d", gone), CFG_REDUNDANT);
      for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_SC, SIZE_D, '0, index[t]);
      for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
      for (int t = 0; t < NUM_THREADS; t++) begin
        d_exec(t, 0, OP_SC, AMO_SC, index[t], addr, 64'h31, SIZE_D, '0, 10 + t);
        d_step();
      end

      // Stop in the cycle of the check
      check_step = -1;
      for (int s = 0; s < 20 && check_step < 0; s++) begin
        if (dut.u_pair.sc_fail_o) check_step = s;
        else d_step();
      end
      check(check_step >= 0, "the uncovered SC pair was never checked");
      flush_i[gone].valid = 1'b1;
      flush_i[gone].kind  = FLUSH_THREAD;
      d_step();
      d_steps(8);
      check(d_completions.size() == 0, $sformatf(
            "t%0d copy completed while its twin was flushed", 1 - gone));

      // Bring the flushed copy back, after which both copies fail alike
      d_dispatch(gone, 0, OP_SC, SIZE_D, '0, index[gone]);
      d_exec(gone, 0, OP_SC, AMO_SC, index[gone], addr, 64'h31, SIZE_D, '0, 10 + gone);
      d_step();
      for (int t = 0; t < NUM_THREADS; t++) begin
        d_wait_completion(t, 0, 40, found, value);
        check(found && value == XLEN'(1), $sformatf(
              "t%0d copy: found %0d value %h", t, found, value));
        check(d_count_completions(t, 0) == 1, $sformatf(
              "t%0d copy completed %0d times", t, d_count_completions(t, 0)));
      end
      check(d_requests.size() == 0 && d_errors.size() == 0, $sformatf(
            "%0d requests and %0d reports for an uncovered SC pair", d_requests.size(),
            d_errors.size()));
      d_retire_pair(OP_SC, index, 1'b1);
    end
  endtask

  // A flush removes a waiting copy, and the pair forms again with its refetch
  task automatic d_case_flush_before();
    int index[NUM_THREADS];
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected;
    for (int gone = 0; gone < NUM_THREADS; gone++) begin
      d_start($sformatf("pair flush of t%0d before the access", gone), CFG_REDUNDANT);
      expected = d_read(REGION_BASE + 64'h68);
      for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_AMO, SIZE_D, '0, index[t]);
      for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
      d_exec(gone, 0, OP_AMO, AMO_ADD, index[gone], REGION_BASE + 64'h68, 64'd3, SIZE_D, '0,
             10 + gone);
      d_step();
      d_steps(3);
      flush_i[gone].valid = 1'b1;
      flush_i[gone].kind  = FLUSH_THREAD;
      d_step();
      d_steps(2);
      d_exec(1 - gone, 0, OP_AMO, AMO_ADD, index[1-gone], REGION_BASE + 64'h68, 64'd3, SIZE_D, '0,
             11 - gone);
      d_step();
      d_steps(15);
      check(d_requests.size() == 0, "a pair was sent with one copy flushed");
      check(performed_pending_o == '0, "performed_pending set before the access");
      d_dispatch(gone, 0, OP_AMO, SIZE_D, '0, index[gone]);
      d_exec(gone, 0, OP_AMO, AMO_ADD, index[gone], REGION_BASE + 64'h68, 64'd3, SIZE_D, '0,
             10 + gone);
      d_step();
      for (int t = 0; t < NUM_THREADS; t++) begin
        d_wait_completion(t, 0, 40, found, value);
        check(found && value == expected, $sformatf("t%0d copy after the refetch: %h", t, value));
      end
      check(d_count_requests(DOP_AMO) == 1, "the pair did not go out exactly once");
      check(d_read(REGION_BASE + 64'h68) == expected + 3, "memory not updated exactly once");
      d_retire_pair(OP_AMO, index, 1'b1);
    end
  endtask

  // A recovery flush meets a performed pair, which keeps its response and retires
  task automatic d_case_flush_after();
    int index[NUM_THREADS];
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected;
    for (int device = 0; device < 2; device++) begin
      logic [XLEN-1:0] addr;
      op_kind_e kind;
      d_start(device ? "pair flush after a device load" : "pair flush after the access",
              CFG_REDUNDANT);
      addr = device ? DEVICE_BASE + 64'h20 : REGION_BASE + 64'h70;
      kind = device ? OP_LOAD : OP_AMO;
      expected = device ? '0 : d_read(addr);
      d_hold_responses = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, kind, SIZE_D, '0, index[t]);
      for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
      d_exec(1, 0, kind, AMO_ADD, index[1], addr, 64'd9, SIZE_D, '0, 11);
      d_step();
      d_steps(3);
      d_exec(0, 0, kind, AMO_ADD, index[0], addr, 64'd9, SIZE_D, '0, 10);
      d_step();
      d_steps(4);
      check(d_requests.size() == 1, "the pair request did not go out");
      for (int t = 0; t < NUM_THREADS; t++) begin
        flush_i[t].valid = 1'b1;
        flush_i[t].kind  = FLUSH_RECOVERY;
      end
      d_step();
      d_steps(5);
      pair_pending_check(1'b1);
      d_hold_responses = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        d_wait_completion(t, 0, 40, found, value);
        check(found && value == expected, $sformatf(
              "t%0d kept copy: found %0d value %h", t, found, value));
        check(d_count_writes(10 + t) == 1, $sformatf("t%0d kept copy not written once", t));
      end
      check(d_requests.size() == 1, "the pair was sent again after the flush");
      pair_pending_check(1'b1);
      for (int t = 0; t < NUM_THREADS; t++) d_retire(t, 0, kind, index[t]);
      d_step();
      d_steps(3);
      check(performed_pending_o == '0, "performed_pending still set after retirement");
      d_check_empty();
      d_finish();
    end
  endtask

  // Head accesses leave only at the architectural PC of their thread
  task automatic d_case_pc_check();
    int index[NUM_THREADS];
    int index_amo;
    logic found;
    logic [XLEN-1:0] value;
    d_start("pc check of a wrong-path amo", CFG_SPLIT_BOTH);
    d_dispatch(0, 0, OP_AMO, SIZE_D, br_mask_t'(1), index_amo);
    rob_head_i[0] = rob_idx_of(0, 0);
    arch_pc_i[0]  = pc_of(0) + 64'h40;
    d_exec(0, 0, OP_AMO, AMO_ADD, index_amo, REGION_BASE + 64'h80, 64'd1, SIZE_D, br_mask_t'(1),
           10);
    d_step();
    d_steps(6);
    check(d_requests.size() == 0, "a wrong-path amo left before its kill");
    flush_i[0].valid = 1'b1;
    flush_i[0].kind = FLUSH_BRANCH;
    flush_i[0].ckpt_id = '0;
    d_step();
    d_steps(6);
    check(d_requests.size() == 0 && d_completions.size() == 0, "the killed amo left or completed");
    d_check_empty();
    d_finish();

    d_start("pc check holds an amo and a device load", CFG_SPLIT_BOTH);
    d_dispatch(0, 1, OP_AMO, SIZE_D, '0, index_amo);
    d_dispatch(1, 0, OP_LOAD, SIZE_D, '0, index[1]);
    d_head(0, 1);
    d_head(1, 0);
    arch_pc_i[0] = pc_of(0);
    arch_pc_i[1] = pc_of(7);
    d_exec(0, 1, OP_AMO, AMO_OR, index_amo, REGION_BASE + 64'h88, 64'h10, SIZE_D, '0, 10);
    d_step();
    d_exec(1, 0, OP_LOAD, AMO_ADD, index[1], DEVICE_BASE + 64'h28, '0, SIZE_D, '0, 11);
    d_step();
    d_steps(6);
    check(d_requests.size() == 0, "a head access left before its PC was architectural");
    arch_pc_i[0] = pc_of(1);
    d_wait_completion(0, 1, 30, found, value);
    check(found && d_count_requests(DOP_AMO) == 1 && d_requests[0].hart == 1'b0,
          "the amo did not leave once its PC matched");
    check(d_count_requests(DOP_LOAD) == 0, "the device load left with a stale PC");
    arch_pc_i[1] = pc_of(0);
    d_wait_completion(1, 0, 30, found, value);
    check(found && value == '0 && d_count_requests(DOP_LOAD
          ) == 1 && d_requests[1].hart && d_requests[1].device,
          "the device load did not leave once its PC matched");
    d_retire(0, 1, OP_AMO, index_amo);
    flush_i[0].valid = 1'b1;
    flush_i[0].kind  = FLUSH_THREAD;
    d_retire(1, 0, OP_LOAD, index[1]);
    d_step();
    d_steps(3);
    d_check_empty();
    d_finish();

    d_start("pc check of a pair", CFG_REDUNDANT);
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_AMO, SIZE_D, '0, index[t]);
    for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
    arch_pc_i[1] = pc_of(3);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_exec(t, 0, OP_AMO, AMO_ADD, index[t], REGION_BASE + 64'h90, 64'd2, SIZE_D, '0, 10 + t);
      d_step();
    end
    d_steps(8);
    check(d_requests.size() == 0 && d_errors.size() == 0,
          "a pair left, or diverged, with one copy off its architectural PC");
    arch_pc_i[1] = pc_of(0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_wait_completion(t, 0, 30, found, value);
      check(found, $sformatf("t%0d copy of the pair did not complete", t));
    end
    check(d_count_requests(DOP_AMO) == 1, "the pair did not leave exactly once");
    d_retire_pair(OP_AMO, index, 1'b1);
  endtask

  // A pair waits for the reorder buffer to find its two words equal, because
  // the unit does not compare the destination
  task automatic d_case_words_agree();
    int index[NUM_THREADS];
    logic found;
    logic [XLEN-1:0] value;
    d_start("pair device load waits for the head words", CFG_REDUNDANT);
    d_device[DEVICE_BASE+64'h40] = 64'd7;
    head_words_agree_i = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_LOAD, SIZE_D, '0, index[t]);
    for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_exec(t, 0, OP_LOAD, AMO_ADD, index[t], DEVICE_BASE + 64'h40, '0, SIZE_D, '0, 10 + t);
      d_step();
    end
    d_steps(12);
    check(d_requests.size() == 0 && d_completions.size() == 0 && d_errors.size() == 0,
          "a device pair left before its head words were found equal");
    check(pair_wait_o == '1, "the waiting pair is not shown on pair_wait");

    // Let the pair go, once
    head_words_agree_i = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_wait_completion(t, 0, 30, found, value);
      check(found && value == 64'd7, $sformatf("t%0d copy: found %0d value %h", t, found, value));
    end
    check(d_requests.size() == 1 && d_requests[0].device && !d_requests[0].hart,
          "the device pair did not leave exactly once as thread 0's read");
    d_retire_pair(OP_LOAD, index, 1'b0);

    d_start("pair operand check waits for the head words", CFG_REDUNDANT);
    head_words_agree_i = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_AMO, SIZE_D, '0, index[t]);
    for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_exec(t, 0, OP_AMO, AMO_ADD, index[t], REGION_BASE + 64'ha0, 64'(t + 1), SIZE_D, '0,
             10 + t);
      d_step();
    end
    d_steps(12);
    check(d_errors.size() == 0, "the unit compared a pair before its head words were equal");

    // Report the data mismatch once the words agree
    head_words_agree_i = 1'b1;
    d_steps(6);
    check(d_requests.size() == 0 && d_count_errors(ERR_DIVERGENCE) == 1,
          "the mismatched pair was not reported once after its head words agreed");
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_RECOVERY;
    end
    d_step();
    d_steps(3);
    d_check_empty();
    d_finish();
  endtask

  // Ordering marks of both threads take turns
  task automatic d_case_marks();
    int amo_index;
    int load_index[3];
    int store_index[2];
    int b_store;
    int b_load;
    int first_mark;
    logic [XLEN-1:0] addr_a;
    logic [XLEN-1:0] addr_b;
    logic [XLEN-1:0] addr_c;
    logic [XLEN-1:0] addr_d;
    logic [NUM_THREADS-1:0] pending_seen[$];
    addr_a = REGION_BASE + 64'ha0;
    addr_b = REGION_BASE + 64'hb0;
    addr_c = REGION_BASE + 64'hc0;
    addr_d = REGION_BASE + 64'hd0;
    d_start("mark arbiter takes turns", CFG_SPLIT_BOTH);

    // Thread 0: amo, load of its address, two stores, loads of their addresses
    d_dispatch(0, 0, OP_AMO, SIZE_D, '0, amo_index);
    d_dispatch(0, 1, OP_LOAD, SIZE_D, '0, load_index[0]);
    d_dispatch(0, 2, OP_STORE, SIZE_D, '0, store_index[0]);
    d_dispatch(0, 3, OP_STORE, SIZE_D, '0, store_index[1]);
    d_dispatch(0, 4, OP_LOAD, SIZE_D, '0, load_index[1]);
    d_dispatch(0, 5, OP_LOAD, SIZE_D, '0, load_index[2]);

    // Thread 1: a store and a younger load of its address
    d_dispatch(1, 0, OP_STORE, SIZE_D, '0, b_store);
    d_dispatch(1, 1, OP_LOAD, SIZE_D, '0, b_load);
    d_head(0, 0);
    d_head(1, 0);
    arch_pc_i[0] = pc_of(9);

    // Run every load ahead of the accesses that overtake it
    d_exec(0, 1, OP_LOAD, AMO_ADD, load_index[0], addr_a, '0, SIZE_D, '0, 21);
    d_step();
    d_exec(0, 4, OP_LOAD, AMO_ADD, load_index[1], addr_c, '0, SIZE_D, '0, 22);
    d_step();
    d_exec(0, 5, OP_LOAD, AMO_ADD, load_index[2], addr_d, '0, SIZE_D, '0, 23);
    d_step();
    d_exec(1, 1, OP_LOAD, AMO_ADD, b_load, addr_b, '0, SIZE_D, '0, 24);
    d_step();
    d_exec(0, 0, OP_AMO, AMO_ADD, amo_index, addr_a, 64'd1, SIZE_D, '0, 20);
    d_step();
    d_steps(6);
    check(d_marks.size() == 0 && d_count_requests(DOP_AMO) == 0,
          "a mark or the amo came before the test released them");

    // Release the amo so that it leaves as thread 1's store executes, then run
    // two stores of thread 0. The PC check takes one cycle and the port's
    // request register another.
    first_mark   = d_marks.size();
    arch_pc_i[0] = pc_of(0);
    d_steps(2);
    d_exec(1, 0, OP_STORE, AMO_ADD, b_store, addr_b, 64'h5, SIZE_D, '0, 0);
    d_step();
    pending_seen.push_back(mark_pending_o);
    d_exec(0, 2, OP_STORE, AMO_ADD, store_index[0], addr_c, 64'h6, SIZE_D, '0, 0);
    d_step();
    pending_seen.push_back(mark_pending_o);
    d_exec(0, 3, OP_STORE, AMO_ADD, store_index[1], addr_d, 64'h7, SIZE_D, '0, 0);
    d_step();
    for (int c = 0; c < 6; c++) begin
      pending_seen.push_back(mark_pending_o);
      d_step();
    end

    // The model: thread 0's atomic mark and thread 1's store mark arrive
    // together, thread 0 goes first, then thread 1 ahead of thread 0's next
    check(d_marks.size() == first_mark + 3, $sformatf(
          "%0d marks delivered, 3 expected", d_marks.size() - first_mark));
    if (d_marks.size() == first_mark + 3) begin
      check(!d_marks[first_mark].thread && d_marks[first_mark].rob_idx == rob_idx_of(0, 1),
            "first mark is not thread 0's load of the amo address");
      check(d_marks[first_mark+1].thread && d_marks[first_mark+1].rob_idx == rob_idx_of(1, 1),
            "thread 1's mark did not follow the first thread 0 mark");
      check(!d_marks[first_mark+2].thread && d_marks[first_mark+2].rob_idx == rob_idx_of(0, 4),
            "last mark is not thread 0's oldest overtaken load");
    end
    foreach (pending_seen[i]) begin
      if (i == 1) check(pending_seen[i] == 2'b11, "both marks were not pending together");
    end
    d_retire(0, 0, OP_AMO, amo_index);
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_THREAD;
    end
    d_step();
    d_steps(6);
    d_check_empty();
    d_finish();
  endtask

  // A store finds a younger load that is already at the head and complete.
  // The reorder buffer model retires that load in the first cycle in which
  // neither this cycle's nor the last cycle's mark_pending is set, and the
  // load must be marked by then.
  task automatic d_case_mark_at_head();
    int store_index;
    int load_index;
    int search_cycle;
    int mark_cycle;
    int retire_cycle;
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] addr;
    logic pending_before;
    addr = REGION_BASE + 64'h1a0;
    d_start("mark in the added cycle with its load at the head", CFG_SPLIT_BOTH);

    // Run the load ahead of the older store and let it complete
    d_dispatch(0, 0, OP_STORE, SIZE_D, '0, store_index);
    d_dispatch(0, 1, OP_LOAD, SIZE_D, '0, load_index);
    d_head(0, 0);
    d_exec(0, 1, OP_LOAD, AMO_ADD, load_index, addr, '0, SIZE_D, '0, 40);
    d_step();
    d_wait_completion(0, 1, 10, found, value);
    check(found, "the load did not complete before the store ran");
    d_head(0, 1);
    d_steps(2);
    check(mark_pending_o == '0, "a mark is pending before the store ran");

    // Run the store and follow the retirement rule from its compare cycle on
    d_exec(0, 0, OP_STORE, AMO_ADD, store_index, addr, 64'h77, SIZE_D, '0, 0);
    d_step();
    search_cycle = cycle;
    mark_cycle = -1;
    retire_cycle = -1;
    pending_before = 1'b0;
    for (int c = 0; c < 8 && retire_cycle < 0; c++) begin
      if (c == 1) begin
        check(mark_pending_o[0], "mark_pending is low in the cycle the hit vector is registered");
      end
      if (c >= 1 && !mark_pending_o[0] && !pending_before) retire_cycle = cycle;
      pending_before = mark_pending_o[0];
      d_step();
      foreach (d_marks[i]) begin
        if (mark_cycle < 0 && d_marks[i].rob_idx == rob_idx_of(0, 1)) mark_cycle = cycle - 1;
      end
    end
    check(mark_cycle >= 0, "the load at the head was not marked");
    check(retire_cycle < 0 || (mark_cycle >= 0 && mark_cycle < retire_cycle), $sformatf(
          "the load could retire in cycle %0d, before its mark (search in %0d, mark in %0d)",
          retire_cycle,
          search_cycle,
          mark_cycle
          ));
    $display("[%0d] mark in the added cycle: compare %0d, mark %0d, first retirement %0d", cycle,
             search_cycle, mark_cycle, retire_cycle);

    // Refetch from the marked load, which also removes the store
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_THREAD;
    end
    d_step();
    d_steps(6);
    d_check_empty();
    d_finish();
  endtask

  // A load or store of the wrong path runs in the cycle before its kill
  task automatic d_case_wrong_path();
    int index;
    d_start("wrong-path load before its kill", CFG_SPLIT_BOTH);
    d_dispatch(0, 0, OP_LOAD, SIZE_D, br_mask_t'(1), index);
    d_head(0, 0);
    d_exec(0, 0, OP_LOAD, AMO_ADD, index, REGION_BASE + 64'he0, '0, SIZE_D, br_mask_t'(1), 30);
    d_step();
    d_step();
    check(d_count_requests(DOP_LOAD) == 1, "the wrong-path load did not reach the port");
    flush_i[0].valid = 1'b1;
    flush_i[0].kind = FLUSH_BRANCH;
    flush_i[0].ckpt_id = '0;
    d_step();
    d_steps(8);
    check(d_completions.size() == 0 && d_count_writes(30) == 0,
          "the killed load completed or wrote its register");
    d_check_empty();
    check(idle_o == '1, "the unit is not idle after the killed load's response");

    d_dispatch(1, 0, OP_STORE, SIZE_D, br_mask_t'(2), index);
    d_head(1, 0);
    d_exec(1, 0, OP_STORE, AMO_ADD, index, REGION_BASE + 64'he8, 64'h55, SIZE_D, br_mask_t'(2), 0);
    d_step();
    flush_i[1].valid = 1'b1;
    flush_i[1].kind = FLUSH_BRANCH;
    flush_i[1].ckpt_id = CKPT_ID_W'(1);
    d_step();
    d_steps(8);
    check(d_completions.size() == 0, "the killed store completed");
    check(d_count_requests(DOP_STORE) == 0, "the killed store was released");
    d_check_empty();
    d_finish();
  endtask

  // A broadcast in the send cycle, the cycle after the address stage: a load
  // and an LR are still sent and their responses dropped, while an AMO is
  // already performed and completes. A device load that a broadcast kills in
  // the cycle in which the port chooses it is never sent.
  task automatic d_case_killed_at_send();
    int index;
    logic chosen;
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected;
    d_start("kill in the send cycle", CFG_SPLIT_BOTH);
    d_dispatch(0, 0, OP_LOAD, SIZE_D, br_mask_t'(1), index);
    d_head(0, 0);
    d_exec(0, 0, OP_LOAD, AMO_ADD, index, REGION_BASE + 64'h1c0, '0, SIZE_D, br_mask_t'(1), 31);
    d_step();
    flush_i[0].valid = 1'b1;
    flush_i[0].kind = FLUSH_BRANCH;
    flush_i[0].ckpt_id = '0;
    d_step();
    check(d_count_requests(DOP_LOAD) == 1, "the load killed in its send cycle was not sent");
    d_steps(8);
    check(d_completions.size() == 0 && d_count_writes(31) == 0,
          "the load killed in its send cycle completed or wrote its register");
    check(idle_o == '1, "the response of the killed load was not taken");
    d_check_empty();

    d_dispatch(1, 0, OP_LR, SIZE_D, '0, index);
    d_head(1, 0);
    d_exec(1, 0, OP_LR, AMO_LR, index, REGION_BASE + 64'h1c8, '0, SIZE_D, '0, 33);
    d_step();
    flush_i[1].valid = 1'b1;
    flush_i[1].kind  = FLUSH_THREAD;
    d_step();
    check(d_count_requests(DOP_LR) == 1, "the LR killed in its send cycle was not sent");
    d_steps(8);
    check(d_completions.size() == 0 && d_count_writes(33) == 0,
          "the LR killed in its send cycle completed or wrote its register");
    check(idle_o == '1 && performed_pending_o == '0, "the response of the killed LR was not taken");
    d_check_empty();

    d_dispatch(1, 1, OP_AMO, SIZE_D, '0, index);
    d_head(1, 1);
    expected = d_read(REGION_BASE + 64'h1d0);
    d_exec(1, 1, OP_AMO, AMO_ADD, index, REGION_BASE + 64'h1d0, 64'd9, SIZE_D, '0, 34);
    d_step();
    flush_i[1].valid = 1'b1;
    flush_i[1].kind  = FLUSH_RECOVERY;
    flush_i[0].valid = 1'b1;
    flush_i[0].kind  = FLUSH_RECOVERY;
    d_step();
    check(d_count_requests(DOP_AMO) == 1, "the AMO met by a flush in its send cycle was not sent");
    d_wait_completion(1, 1, 40, found, value);
    check(found && value == expected, $sformatf("the performed AMO completed with %h", value));
    check(d_read(REGION_BASE + 64'h1d0) == expected + 9, "memory not updated exactly once");
    d_retire(1, 1, OP_AMO, index);
    flush_i[1].valid = 1'b1;
    flush_i[1].kind  = FLUSH_THREAD;
    d_step();
    d_steps(3);
    check(performed_pending_o == '0, "the retired AMO is still pending");
    d_check_empty();

    d_dispatch(1, 2, OP_LOAD, SIZE_D, '0, index);
    d_head(1, 2);
    d_exec(1, 2, OP_LOAD, AMO_ADD, index, DEVICE_BASE + 64'h10, '0, SIZE_D, '0, 32);
    d_step();
    chosen = 1'b0;
    for (int c = 0; c < 12 && !chosen; c++) begin
      if (dut.u_port.pick.valid && !dut.u_port.req_q.valid) begin
        chosen = 1'b1;
        flush_i[1].valid = 1'b1;
        flush_i[1].kind = FLUSH_THREAD;
      end
      d_step();
    end
    check(chosen, "the port never chose the device load");
    d_steps(8);
    check(d_count_requests(DOP_LOAD) == 1,
          "the device load was sent after the flush of its choice");
    check(performed_pending_o == '0, "a device load kept out of the port is pending");
    d_check_empty();
    d_finish();
  endtask

  // A load and an AMO leave in the cycle after their address stage
  task automatic d_case_send_timing();
    int index;
    longint address_cycle;
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected;
    d_start("load and atomic sent after the address stage", CFG_SPLIT_BOTH);
    d_dispatch(0, 0, OP_LOAD, SIZE_D, '0, index);
    d_head(0, 0);
    expected = d_read(REGION_BASE + 64'h200);
    d_exec(0, 0, OP_LOAD, AMO_ADD, index, REGION_BASE + 64'h200, '0, SIZE_D, '0, 40);
    address_cycle = cycle;
    d_step();
    check(d_requests.size() == 0, "the load left in its address stage");
    d_step();
    check(
        d_requests.size() == 1 && d_requests[0].op == DOP_LOAD &&
              d_requests[0].cycle == address_cycle + 1,
        "the load was not sent in the cycle after its address stage");
    d_wait_completion(0, 0, 10, found, value);
    check(found && value == expected, $sformatf("the load completed with %h", value));
    d_retire(0, 0, OP_LOAD, index);
    d_step();

    d_dispatch(0, 1, OP_AMO, SIZE_D, '0, index);
    d_head(0, 1);
    expected = d_read(REGION_BASE + 64'h208);
    d_exec(0, 1, OP_AMO, AMO_ADD, index, REGION_BASE + 64'h208, 64'd7, SIZE_D, '0, 41);
    address_cycle = cycle;
    d_step();
    check(d_count_requests(DOP_AMO) == 0, "the AMO left in its address stage");
    d_step();
    check(d_count_requests(DOP_AMO
          ) == 1 && d_requests[d_requests.size()-1].cycle == address_cycle + 1,
          "the AMO was not sent in the cycle after its address stage");
    d_wait_completion(0, 1, 40, found, value);
    check(found && value == expected, $sformatf("the AMO completed with %h", value));
    check(d_read(REGION_BASE + 64'h208) == expected + 7, "memory not updated exactly once");
    d_retire_flushed(0, 1, OP_AMO, index);
    d_finish();
  endtask

  // Count the requests of one kind that reached the device region
  function automatic int d_count_device(dmem_op_e op);
    int count;
    count = 0;
    foreach (d_requests[i]) if (d_requests[i].op == op && d_requests[i].device) count++;
    return count;
  endfunction

  // The access stop of a mode switch holds a device load and an AMO at their
  // heads, while a plain load still leaves. Both go out once the stop clears.
  task automatic d_case_stop_heads();
    int index_device;
    int index_load;
    int index_amo;
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected_load;
    logic [XLEN-1:0] expected_amo;
    d_start("access stop holds a device load and an amo at the head", CFG_SPLIT_BOTH);
    d_device[DEVICE_BASE+64'h40] = 64'd7;
    expected_load = d_read(REGION_BASE + 64'h308);
    expected_amo = d_read(REGION_BASE + 64'h300);
    access_stop_i = 1'b1;
    d_dispatch(0, 0, OP_LOAD, SIZE_D, '0, index_device);
    d_dispatch(0, 1, OP_LOAD, SIZE_D, '0, index_load);
    d_dispatch(1, 0, OP_AMO, SIZE_D, '0, index_amo);
    d_head(0, 0);
    d_head(1, 0);

    // Keep the AMO off its architectural PC in its address stage, so that it waits at the head
    arch_pc_i[1] = pc_of(5);
    d_exec(0, 0, OP_LOAD, AMO_ADD, index_device, DEVICE_BASE + 64'h40, '0, SIZE_D, '0, 20);
    d_step();
    d_exec(1, 0, OP_AMO, AMO_ADD, index_amo, REGION_BASE + 64'h300, 64'd3, SIZE_D, '0, 21);
    d_step();
    d_exec(0, 1, OP_LOAD, AMO_ADD, index_load, REGION_BASE + 64'h308, '0, SIZE_D, '0, 22);
    d_step();
    arch_pc_i[1] = pc_of(0);
    d_steps(12);
    check(d_count_device(DOP_LOAD) == 0 && d_count_requests(DOP_AMO) == 0,
          "a head access left while the access stop was set");
    check(performed_pending_o == '0, "an access is pending while the access stop was set");
    check(d_count_completions(0, 0) == 0 && d_count_completions(1, 0) == 0,
          "a held head access completed");
    check(d_requests.size() == 1 && d_requests[0].op == DOP_LOAD && !d_requests[0].device &&
          d_requests[0].addr == REGION_BASE + 64'h308,
          $sformatf("%0d requests during the stop, not the one plain load", d_requests.size()));
    d_wait_completion(0, 1, 10, found, value);
    check(found && value == expected_load,
          $sformatf("the plain load behind the held device load completed with %h", value));

    // Release the stop
    access_stop_i = 1'b0;
    d_wait_completion(0, 0, 40, found, value);
    check(found && value == 64'd7, $sformatf("the released device load completed with %h", value));
    d_wait_completion(1, 0, 40, found, value);
    check(found && value == expected_amo, $sformatf("the released AMO completed with %h", value));
    check(d_count_device(DOP_LOAD) == 1 && d_device[DEVICE_BASE+64'h40] == 64'd8,
          "the device load was not sent exactly once");
    check(d_count_requests(DOP_AMO) == 1 && d_read(REGION_BASE + 64'h300) == expected_amo + 3,
          "the AMO was not sent exactly once");
    check(d_requests.size() == 3, $sformatf("%0d requests for three accesses", d_requests.size()));
    d_retire(0, 0, OP_LOAD, index_device);
    d_retire(1, 0, OP_AMO, index_amo);
    flush_i[1].valid = 1'b1;
    flush_i[1].kind  = FLUSH_THREAD;
    d_step();
    d_head(0, 1);
    d_retire(0, 1, OP_LOAD, index_load);
    d_step();
    d_steps(3);
    check(performed_pending_o == '0, "a retired access is still pending");
    d_check_empty();
    d_finish();
  endtask

  // The access stop turns away an AMO and an SC that the address stage would
  // send. Each waits at its head and leaves once the stop clears.
  task automatic d_case_stop_exec();
    int index;
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected;
    d_start("access stop holds an amo and an sc of the address stage", CFG_SPLIT_BOTH);
    d_dispatch(0, 0, OP_AMO, SIZE_D, '0, index);
    d_head(0, 0);
    expected = d_read(REGION_BASE + 64'h310);
    access_stop_i = 1'b1;
    d_exec(0, 0, OP_AMO, AMO_ADD, index, REGION_BASE + 64'h310, 64'd5, SIZE_D, '0, 23);
    d_step();
    d_steps(10);
    check(d_requests.size() == 0, "the address stage sent an AMO while the access stop was set");
    check(performed_pending_o == '0 && d_count_completions(0, 0) == 0,
          "an AMO turned away by the access stop is pending or complete");
    access_stop_i = 1'b0;
    d_wait_completion(0, 0, 40, found, value);
    check(found && value == expected, $sformatf("the released AMO completed with %h", value));
    check(d_count_requests(DOP_AMO) == 1 && d_read(REGION_BASE + 64'h310) == expected + 5,
          "the released AMO was not sent exactly once");
    d_retire_flushed(0, 0, OP_AMO, index);

    // Take a reservation with the stop clear, then hold the SC that uses it
    d_dispatch(1, 1, OP_LR, SIZE_D, '0, index);
    d_head(1, 1);
    d_exec(1, 1, OP_LR, AMO_LR, index, REGION_BASE + 64'h318, '0, SIZE_D, '0, 24);
    d_step();
    d_wait_completion(1, 1, 40, found, value);
    check(found && d_count_requests(DOP_LR) == 1, "the LR did not complete");
    d_retire(1, 1, OP_LR, index);
    flush_i[1].valid = 1'b1;
    flush_i[1].kind  = FLUSH_THREAD;
    d_step();
    d_steps(2);
    d_dispatch(1, 2, OP_SC, SIZE_D, '0, index);
    d_head(1, 2);
    access_stop_i = 1'b1;
    d_exec(1, 2, OP_SC, AMO_SC, index, REGION_BASE + 64'h318, 64'h5c, SIZE_D, '0, 25);
    d_step();
    d_steps(10);
    check(d_count_requests(DOP_SC) == 0, "the address stage sent an SC while the access stop was set");
    check(performed_pending_o == '0 && d_count_completions(1, 2) == 0,
          "an SC turned away by the access stop is pending or complete");
    access_stop_i = 1'b0;
    d_wait_completion(1, 2, 40, found, value);
    check(found && value == '0, $sformatf("the released SC completed with %h", value));
    check(d_count_requests(DOP_SC) == 1 && d_read(REGION_BASE + 64'h318) == 64'h5c,
          "the released SC was not sent exactly once");
    d_retire_flushed(1, 2, OP_SC, index);
    d_finish();
  endtask

  // The access stop holds both copies of a pair, an AMO and a device store
  task automatic d_case_stop_pair();
    int index[NUM_THREADS];
    logic found;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] expected;
    logic [NUM_THREADS-1:0][XLEN-1:0] store_addr;
    logic [NUM_THREADS-1:0][XLEN-1:0] store_data;
    d_start("access stop holds an amo pair", CFG_REDUNDANT);
    expected = d_read(REGION_BASE + 64'h320);
    access_stop_i = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_AMO, SIZE_D, '0, index[t]);
    for (int t = 0; t < NUM_THREADS; t++) d_head(t, 0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_exec(t, 0, OP_AMO, AMO_ADD, index[t], REGION_BASE + 64'h320, 64'd4, SIZE_D, '0, 10 + t);
      d_step();
    end
    d_steps(12);
    check(d_requests.size() == 0 && d_errors.size() == 0,
          "an AMO pair left, or diverged, while the access stop was set");
    check(performed_pending_o == '0, "an AMO pair is pending while the access stop was set");
    access_stop_i = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_wait_completion(t, 0, 40, found, value);
      check(found && value == expected, $sformatf(
            "t%0d copy of the released pair completed with %h", t, value));
    end
    check(d_count_requests(DOP_AMO) == 1 && d_read(REGION_BASE + 64'h320) == expected + 4,
          "the released AMO pair was not sent exactly once");
    d_retire_pair(OP_AMO, index, 1'b1);

    d_start("access stop holds a device store pair", CFG_REDUNDANT);
    store_addr = {DEVICE_BASE + 64'h420, DEVICE_BASE + 64'h420};
    store_data = {64'd6, 64'd6};
    access_stop_i = 1'b1;
    d_device_store_pair('1, store_addr, store_data, index);
    d_steps(12);
    check(d_requests.size() == 0 && d_errors.size() == 0,
          "a device store pair left, or diverged, while the access stop was set");
    check(performed_pending_o == '0, "a device store pair is pending while the access stop was set");
    access_stop_i = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_wait_completion(t, 0, 40, found, value);
      check(found, $sformatf("t%0d copy of the released device store did not complete", t));
    end
    check(d_requests.size() == 1 && d_requests[0].op == DOP_STORE && d_requests[0].device &&
          !d_requests[0].hart && d_requests[0].addr == store_addr[0] &&
          d_requests[0].wdata == store_data[0],
          $sformatf("the released device store pair sent %0d requests, not one", d_requests.size()));
    d_retire_pair(OP_STORE, index, 1'b0);
  endtask

  // The drain flush removes a held access, which sends nothing and leaves
  // nothing pending, and the access runs once when it comes back
  task automatic d_case_stop_drain();
    int index;
    logic found;
    logic [XLEN-1:0] value;
    d_start("drain flush removes an access the stop holds", CFG_SPLIT_BOTH);
    d_device[DEVICE_BASE+64'h48] = 64'd30;
    access_stop_i = 1'b1;
    d_dispatch(1, 0, OP_LOAD, SIZE_D, '0, index);
    d_head(1, 0);
    d_exec(1, 0, OP_LOAD, AMO_ADD, index, DEVICE_BASE + 64'h48, '0, SIZE_D, '0, 26);
    d_step();
    d_steps(6);
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_THREAD;
    end
    d_step();
    d_steps(4);
    check(d_requests.size() == 0 && performed_pending_o == '0,
          "the drain flush left a request or a pending access");
    check(idle_o == '1 && sq_drained_o == '1, "the unit is not idle after the drain flush");
    d_check_empty();
    access_stop_i = 1'b0;
    d_steps(4);
    check(d_requests.size() == 0, "a removed access was sent after the stop cleared");

    // Run the access again after the resume
    d_dispatch(1, 0, OP_LOAD, SIZE_D, '0, index);
    d_head(1, 0);
    d_exec(1, 0, OP_LOAD, AMO_ADD, index, DEVICE_BASE + 64'h48, '0, SIZE_D, '0, 26);
    d_step();
    d_wait_completion(1, 0, 40, found, value);
    check(found && value == 64'd30, $sformatf("the device load after the resume read %h", value));
    check(d_count_device(DOP_LOAD) == 1 && d_device[DEVICE_BASE+64'h48] == 64'd31,
          "the device load was not sent exactly once");
    d_retire(1, 0, OP_LOAD, index);
    d_step();
    d_steps(3);
    d_check_empty();
    d_finish();
  endtask

  // Loads from consecutive address stages, with the port always ready and
  // with a port that refuses every second cycle
  task automatic d_case_back_to_back();
    localparam int Loads = 6;
    int index[Loads];
    logic [XLEN-1:0] expected[Loads];
    logic found;
    logic [XLEN-1:0] value;
    int sent;
    for (int stall = 0; stall < 2; stall++) begin
      d_start(
          stall != 0 ? "back-to-back loads with backpressure" : "back-to-back loads at full rate",
          CFG_SPLIT_BOTH);
      for (int k = 0; k < Loads; k++) d_dispatch(0, k, OP_LOAD, SIZE_D, '0, index[k]);
      d_head(0, 0);
      for (int k = 0; k < Loads; k++) expected[k] = d_read(REGION_BASE + 64'h300 + 64'(8 * k));
      for (int k = 0; k <= Loads; k++) begin
        if (k < Loads) begin
          d_exec(0, k, OP_LOAD, AMO_ADD, index[k], REGION_BASE + 64'h300 + 64'(8 * k), '0, SIZE_D,
                 '0, 60 + k);
        end
        if (stall != 0) dmem_req_ready_i = k[0];
        d_step();
      end
      dmem_req_ready_i = 1'b1;
      if (stall == 0) begin
        check(d_requests.size() == Loads, $sformatf("%0d loads sent at full rate", d_requests.size()
              ));
        for (int k = 1; k < d_requests.size(); k++) begin
          check(
              d_requests[k].cycle == d_requests[k-1].cycle + 1 &&
                    d_requests[k].addr == REGION_BASE + 64'h300 + 64'(8 * k),
              $sformatf("load %0d did not follow load %0d in the next cycle", k, k - 1));
        end
      end
      for (int k = 0; k < Loads; k++) begin
        d_wait_completion(0, k, 40, found, value);
        check(found && value == expected[k], $sformatf("load %0d completed with %h", k, value));
        sent = 0;
        foreach (d_requests[i])
        if (d_requests[i].addr == REGION_BASE + 64'h300 + 64'(8 * k)) sent++;
        check(sent == 1, $sformatf("load %0d was accepted %0d times", k, sent));
        check(d_count_writes(60 + k) >= 1, $sformatf("load %0d wrote no register", k));
      end
      for (int k = 0; k < Loads; k++) begin
        d_retire(0, k, OP_LOAD, index[k]);
        d_step();
      end
      d_steps(3);
      d_check_empty();
      d_finish();
    end
  endtask

  // Stores of redundant mode leave once, from thread 0, after both copies agree
  task automatic d_case_release();
    int index[NUM_THREADS];
    logic [XLEN-1:0] addr;
    bsm_lsu_pkg::sq_entry_t [SQ_ENTRIES-1:0] corrupted;
    addr = REGION_BASE + 64'hf0;
    d_start("release gate", CFG_REDUNDANT);
    store_release_allow_i = '0;
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 0, OP_STORE, SIZE_D, '0, index[t]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_exec(t, 0, OP_STORE, AMO_ADD, index[t], addr, 64'hfeed_0001, SIZE_D, '0, 0);
      d_step();
    end
    d_steps(3);
    for (int t = 0; t < NUM_THREADS; t++) d_retire(t, 0, OP_STORE, index[t]);
    d_step();
    d_steps(10);
    check(d_requests.size() == 0, "a store left while its release was not allowed");
    store_release_allow_i = 2'b01;
    d_steps(6);
    check(
        d_requests.size() == 1 && d_requests[0].op == DOP_STORE && !d_requests[0].hart &&
              d_requests[0].addr == addr,
        "the agreeing pair was not released once by thread 0");
    check(d_read(addr) == 64'hfeed_0001, "the released store did not write memory");
    d_check_empty();

    // Corrupt thread 0's copy in the first cycle after both copies retired,
    // which is also the first cycle in which it could leave
    store_release_allow_i = '1;
    for (int t = 0; t < NUM_THREADS; t++) d_dispatch(t, 1, OP_STORE, SIZE_D, '0, index[t]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      d_exec(t, 1, OP_STORE, AMO_ADD, index[t], addr, 64'hfeed_0002, SIZE_D, '0, 0);
      d_step();
    end
    d_steps(3);
    for (int t = 0; t < NUM_THREADS; t++) d_retire(t, 1, OP_STORE, index[t]);
    d_step();
    corrupted = dut.u_sq.entry_q;
    corrupted[index[0]].data[8] = !corrupted[index[0]].data[8];
    force dut.u_sq.entry_q = corrupted;
    d_step();
    release dut.u_sq.entry_q;
    d_steps(20);
    check(d_requests.size() == 1, "a store that disagrees after retirement was released");
    check(d_count_errors(ERR_STORE_RELEASE) == 1 && d_errors.size() == 1 && !d_errors[0].thread,
          $sformatf("%0d release faults reported", d_count_errors(ERR_STORE_RELEASE)));
    check(d_read(addr) == 64'hfeed_0001, "memory changed after a blocked release");
    d_finish();
  endtask

  // An access that gets an error response traps at itself, and the thread
  // flush of the trap frees its load-queue entries, both copies of a pair
  // included. With recover set, a recovery flush keeps the access first.
  task automatic d_trap_run(string name, config_e config_value, op_kind_e kind, amo_op_e amo,
                            logic [XLEN-1:0] addr, logic recover);
    int index[NUM_THREADS];
    int copies;
    logic [NUM_THREADS-1:0] copy_mask;
    logic [NUM_THREADS-1:0] trapped;
    copies = config_value == CFG_REDUNDANT ? NUM_THREADS : 1;
    copy_mask = config_value == CFG_REDUNDANT ? '1 : NUM_THREADS'(1);
    d_start(name, config_value);
    d_fault_device   = is_device(addr);
    d_hold_responses = recover;
    for (int t = 0; t < copies; t++) d_dispatch(t, 0, kind, SIZE_D, '0, index[t]);
    for (int t = 0; t < copies; t++) d_head(t, 0);

    // Issue each copy, one cycle apart
    for (int t = 0; t < copies; t++) begin
      d_exec(t, 0, kind, amo, index[t], addr, 64'd3, SIZE_D, '0, 10 + t);
      d_step();
    end
    d_steps(4);
    check(d_requests.size() == 1, $sformatf("%s: %0d requests", d_name, d_requests.size()));

    // Keep the access through a recovery flush while its response is held
    if (recover) begin
      for (int t = 0; t < copies; t++) begin
        flush_i[t].valid = 1'b1;
        flush_i[t].kind  = FLUSH_RECOVERY;
      end
      d_step();
      d_steps(3);
      check(performed_pending_o == copy_mask, $sformatf(
            "%s: performed_pending %b after the recovery flush", d_name, performed_pending_o));
      d_hold_responses = 1'b0;
    end

    // Wait until every copy completes with its access fault
    trapped = '0;
    for (int c = 0; c < 40 && trapped != copy_mask; c++) begin
      foreach (d_completions[i]) begin
        if (d_completions[i].exc_valid && d_completions[i].rob_idx == rob_idx_of(
                int'(d_completions[i].thread), 0
            )) begin
          trapped[d_completions[i].thread] = 1'b1;
        end
      end
      if (trapped != copy_mask) d_step();
    end
    check(trapped == copy_mask, $sformatf("%s: copies %b completed with a fault", d_name, trapped));
    check(d_count_writes(10) == 0 && d_count_writes(11) == 0, $sformatf(
          "%s: a faulting access wrote its register", d_name));

    // Trap both copies in one cycle, as the pair does
    for (int t = 0; t < copies; t++) begin
      flush_i[t].valid = 1'b1;
      flush_i[t].kind  = FLUSH_THREAD;
    end
    d_step();
    d_steps(3);
    check(performed_pending_o == '0, $sformatf(
          "%s: performed_pending %b after the trap", d_name, performed_pending_o));
    d_check_empty();
    d_finish();
  endtask

  task automatic d_case_trap();
    d_trap_run("pair amo trap", CFG_REDUNDANT, OP_AMO, AMO_ADD, REGION_BASE + ERROR_OFFSET, 1'b0);
    d_trap_run("kept pair amo trap", CFG_REDUNDANT, OP_AMO, AMO_ADD,
               REGION_BASE + ERROR_OFFSET + 64'h8, 1'b1);
    d_trap_run("kept pair lr trap", CFG_REDUNDANT, OP_LR, AMO_LR,
               REGION_BASE + ERROR_OFFSET + 64'h10, 1'b1);
    d_trap_run("kept pair device load trap", CFG_REDUNDANT, OP_LOAD, AMO_ADD, DEVICE_BASE + 64'h30,
               1'b1);
    d_trap_run("kept pair device store trap", CFG_REDUNDANT, OP_STORE, AMO_ADD,
               DEVICE_BASE + 64'h38, 1'b1);
    d_trap_run("amo trap", CFG_SPLIT_BOTH, OP_AMO, AMO_ADD, REGION_BASE + ERROR_OFFSET + 64'h18,
               1'b0);
    d_trap_run("kept amo trap", CFG_SPLIT_BOTH, OP_AMO, AMO_SWAP,
               REGION_BASE + ERROR_OFFSET + 64'h20, 1'b1);
  endtask

  task automatic run_directed();
    d_case_release();
    d_case_pairs();
    d_case_mismatch();
    d_case_mismatch_flush();
    d_case_sc_fail_flush();
    d_case_flush_before();
    d_case_flush_after();
    d_case_pc_check();
    d_case_words_agree();
    d_case_marks();
    d_case_mark_at_head();
    d_case_wrong_path();
    d_case_killed_at_send();
    d_case_send_timing();
    d_case_back_to_back();
    d_case_trap();
    d_case_stop_heads();
    d_case_stop_exec();
    d_case_stop_pair();
    d_case_stop_drain();
  endtask

  initial begin
    phase_t p;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE=%h", trace_dword)) trace_dword = '0;
    void'($urandom(seed));
    $display("tb_lsu: seed %0d", seed);
    cycle = 0;
    last_flush_cycle = -1;
    mark_pending_last = '0;
    last_lr_addr = '0;
    dispatch_enable = 1'b0;
    preg_next = 1;
    device_writes = 0;
    tests_passed = 0;
    tests_failed = 0;
    dev_base_i = DEVICE_BASE;
    dev_mask_i = DEVICE_MASK;
    cfg_i = CFG_SPLIT_BOTH;
    access_stop_i = 1'b0;
    dispatch_i = '0;
    exec_i = '0;
    retire_i = '0;
    flush_i = '0;
    br_clear_i = '0;
    store_release_allow_i = '1;
    head_words_agree_i = 1'b1;
    arch_pc_i = '0;
    dmem_req_ready_i = 1'b1;
    dmem_rsp_valid_i = 1'b0;
    dmem_rsp_id_i = '0;
    dmem_rsp_rdata_i = '0;
    dmem_rsp_error_i = 1'b0;
    phase = '{name: "reset", default: 0};
    reset_models(1'b0);
    // Give the asynchronous reset an edge, as the port flops need one
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    p = '{
        name: "hit timing",
        cycles: 400,
        miss_pct: 0,
        ready_pct: 100,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 0,
        atomic_pct: 0,
        misaligned_pct: 0,
        store_pct: 0,
        release_pct: 100,
        check_timing: 1,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "forwarding",
        cycles: 2000,
        miss_pct: 0,
        ready_pct: 100,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 0,
        atomic_pct: 0,
        misaligned_pct: 0,
        store_pct: 45,
        release_pct: 30,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 1,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "misses out of order",
        cycles: 3000,
        miss_pct: 40,
        ready_pct: 80,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 0,
        atomic_pct: 0,
        misaligned_pct: 0,
        store_pct: 30,
        release_pct: 80,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "flushes",
        cycles: 3000,
        miss_pct: 20,
        ready_pct: 70,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 40,
        atomic_pct: 0,
        misaligned_pct: 0,
        store_pct: 35,
        release_pct: 60,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "backpressure",
        cycles: 3000,
        miss_pct: 10,
        ready_pct: 30,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 10,
        atomic_pct: 0,
        misaligned_pct: 0,
        store_pct: 40,
        release_pct: 50,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "atomics",
        cycles: 3000,
        miss_pct: 20,
        ready_pct: 70,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 10,
        atomic_pct: 20,
        misaligned_pct: 0,
        store_pct: 30,
        release_pct: 70,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "device and errors",
        cycles: 3000,
        miss_pct: 20,
        ready_pct: 70,
        error_pct: 5,
        device_pct: 8,
        mispredict_pct: 10,
        atomic_pct: 5,
        misaligned_pct: 4,
        store_pct: 30,
        release_pct: 70,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 1,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "parked thread",
        cycles: 2000,
        miss_pct: 10,
        ready_pct: 80,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 10,
        atomic_pct: 5,
        misaligned_pct: 0,
        store_pct: 35,
        release_pct: 80,
        check_timing: 0,
        reset_midway: 0,
        parked: 1,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    p = '{
        name: "redundant stores",
        cycles: 3000,
        miss_pct: 15,
        ready_pct: 70,
        error_pct: 0,
        device_pct: 0,
        mispredict_pct: 15,
        atomic_pct: 0,
        misaligned_pct: 0,
        store_pct: 40,
        release_pct: 70,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 1,
        need_exceptions: 0,
        redundant: 1
    };
    run_phase(p);
    p = '{
        name: "redundant pairs",
        cycles: 3000,
        miss_pct: 15,
        ready_pct: 70,
        error_pct: 0,
        device_pct: 6,
        mispredict_pct: 15,
        atomic_pct: 15,
        misaligned_pct: 0,
        store_pct: 30,
        release_pct: 70,
        check_timing: 0,
        reset_midway: 0,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 1
    };
    run_phase(p);
    p = '{
        name: "reset in traffic",
        cycles: 3000,
        miss_pct: 20,
        ready_pct: 70,
        error_pct: 2,
        device_pct: 3,
        mispredict_pct: 20,
        atomic_pct: 5,
        misaligned_pct: 2,
        store_pct: 35,
        release_pct: 60,
        check_timing: 0,
        reset_midway: 1,
        parked: 0,
        need_forwarding: 0,
        need_exceptions: 0,
        redundant: 0
    };
    run_phase(p);
    run_directed();

    $display("tb_lsu: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $error("tb_lsu failed");
    $finish;
  end

endmodule
