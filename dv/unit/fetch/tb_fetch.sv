// Fetch unit testbench

module tb_fetch;
  import bsm_pkg::*;
  import tb_fetch_model_pkg::*;

  localparam int unsigned ROB_MODEL_DEPTH = 48;
  localparam int unsigned MISS_LATENCY = 30;
  localparam int unsigned QUIET_CYCLES = 2 * MISS_LATENCY;
  localparam int unsigned FIRST_BLOCK_MARGIN = 8;

  // Cycles that the restart phases wait before they look for a restart
  // request, which covers a few cycles of a stalled port
  localparam int unsigned RESTART_WINDOW = 8;
  localparam logic [XLEN-1:0] NOP = 64'h0000_0013;
  localparam logic [XLEN-1:0] BLOCK_MASK = ~64'(FETCH_BYTES - 1);

  typedef enum int {
    BEH_LOOP6,
    BEH_LOOP3,
    BEH_ALT,
    BEH_HASH,
    BEH_TAKEN,
    BEH_NEVER
  } behaviour_e;

  typedef enum int {
    LATENCY_HIT_MISS,
    LATENCY_SPREAD
  } latency_e;

  typedef struct {
    fq_entry_t entry;
    bit        executed;
    bit        trap;
  } rob_entry_t;

  typedef struct {
    logic [XLEN-1:0]        addr;
    logic [IFETCH_ID_W-1:0] id;
    longint                 due;
    longint                 sent;
  } port_req_t;

  // Clock, reset and DUT ports
  logic clk;
  logic rst_n;
  config_e cfg;
  logic [NUM_THREADS-1:0][XLEN-1:0] boot_addr;
  logic [NUM_THREADS-1:0] fetch_stop;
  logic [NUM_THREADS-1:0][ICOUNT_W-1:0] icount;
  flush_t [NUM_THREADS-1:0] flush;
  br_resolve_t [1:0] resolve;
  retire_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire;
  logic req_valid;
  logic req_ready;
  logic [XLEN-1:0] req_addr;
  logic [IFETCH_ID_W-1:0] req_id;
  logic [IFETCH_ID_W-1:0] rsp_id;
  logic rsp_valid;
  logic [FETCH_DATA_W-1:0] rsp_data;
  logic rsp_error;
  fq_entry_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] fq_head;
  logic [NUM_THREADS-1:0][FQ_CNT_W-1:0] fq_count;
  logic [NUM_THREADS-1:0][GROUP_CNT_W-1:0] fq_pop;

  bsm_fetch u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .boot_addr_i       (boot_addr),
      .fetch_stop_i      (fetch_stop),
      .icount_i          (icount),
      .flush_i           ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .resolve_i         (resolve),
      .retire_i          (retire),
      .retire_kept_i     ('0),
      .ifetch_req_valid_o(req_valid),
      .ifetch_req_ready_i(req_ready),
      .ifetch_req_addr_o (req_addr),
      .ifetch_req_id_o   (req_id),
      .ifetch_rsp_id_i   (rsp_id),
      .ifetch_rsp_valid_i(rsp_valid),
      .ifetch_rsp_data_i (rsp_data),
      .ifetch_rsp_error_i(rsp_error),
      .fq_head_o         (fq_head),
      .fq_count_o        (fq_count),
      .fq_pop_i          (fq_pop)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Two-port RAM and counter table, tested beside the fetch unit
  localparam int unsigned RAM_DEPTH = 8;
  localparam int unsigned RAM_WIDTH = 64;
  localparam int unsigned COLS = PHT_COUNTERS_PER_ROW;

  logic ram_read;
  logic [$clog2(RAM_DEPTH)-1:0] ram_read_addr;
  logic [RAM_WIDTH-1:0] ram_read_data;
  logic ram_write;
  logic [$clog2(RAM_DEPTH)-1:0] ram_write_addr;
  logic [RAM_WIDTH-1:0] ram_write_data;
  logic [RAM_WIDTH-1:0] ram_write_mask;

  bsm_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .clk_i       (clk),
      .read_i      (ram_read),
      .read_addr_i (ram_read_addr),
      .read_data_o (ram_read_data),
      .write_i     (ram_write),
      .write_addr_i(ram_write_addr),
      .write_data_i(ram_write_data),
      .write_mask_i(ram_write_mask)
  );

  logic pht_busy;
  logic pht_read;
  logic [PHT_ROW_W-1:0] pht_read_row;
  logic [PHT_ROW_BITS-1:0] pht_read_data;
  logic [1:0] pht_update;
  logic [1:0][PHT_ROW_W-1:0] pht_update_row;
  logic [1:0][$clog2(COLS)-1:0] pht_update_col;
  logic [1:0][1:0] pht_update_counter;
  logic [1:0] pht_dropped;

  bsm_fetch_gshare u_pht (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .busy_o          (pht_busy),
      .read_i          (pht_read),
      .read_row_i      (pht_read_row),
      .read_data_o     (pht_read_data),
      .update_i        (pht_update),
      .update_row_i    (pht_update_row),
      .update_col_i    (pht_update_col),
      .update_counter_i(pht_update_counter),
      .update_dropped_o(pht_dropped)
  );

  // Memory and program model
  logic [ILEN-1:0] mem[logic [XLEN-1:0]];
  bit error_block[logic [XLEN-1:0]];
  behaviour_e behaviour[logic [XLEN-1:0]];
  logic [XLEN-1:0] indirect_target[logic [XLEN-1:0]];
  logic [XLEN-1:0] other_target[logic [XLEN-1:0]];
  int exec_count[NUM_THREADS][logic [XLEN-1:0]];
  logic [XLEN-1:0] call_stack[NUM_THREADS][$];
  logic [XLEN-1:0] arch_pc[NUM_THREADS];
  logic [XLEN-1:0] program_base[NUM_THREADS];
  logic [XLEN-1:0] expect_pc[NUM_THREADS];
  bit expect_ftq_valid[NUM_THREADS];
  logic [FTQ_IDX_W-1:0] expect_ftq[NUM_THREADS];
  logic [FTQ_IDX_W-1:0] last_ftq[NUM_THREADS];
  rob_entry_t rob[NUM_THREADS][$];
  port_req_t port_queue[$];
  longint cycle;
  longint quiet_until;
  front_end_model model;

  // Fetch memory latency: a fixed plan per block address, a fixed value per
  // thread, or the mode's random draw
  latency_e latency_mode;
  int thread_latency[NUM_THREADS];
  int block_latency[logic [XLEN-1:0]];
  int accepted_since_reset;
  longint reset_end_cycle;
  longint first_request_after_reset;
  longint first_valid_after_reset;
  longint first_block_after_reset;
  bit reset_disturbed;
  int first_blocks_checked;
  int first_blocks_bounded;
  longint first_block_worst;

  // Branch outcomes set per thread, and forced taken resolutions
  behaviour_e thread_behaviour[NUM_THREADS][logic [XLEN-1:0]];
  int force_taken[NUM_THREADS];
  bit force_now;
  bit delayed_forced[NUM_THREADS];
  bit flush_forced[NUM_THREADS];
  longint forced_kill_cycle[NUM_THREADS];
  int next_latency[NUM_THREADS][$];
  int pending_latency[NUM_THREADS][$];
  bit expect_progress[NUM_THREADS];
  bit hold_ready;
  bit fixed_icount;
  logic [NUM_THREADS-1:0] stop_request;
  logic [NUM_THREADS-1:0][ICOUNT_W-1:0] icount_fixed;
  typedef struct {
    bit                     valid;
    bit                     ready;
    logic [IFETCH_ID_W-1:0] id;
    logic [XLEN-1:0]        addr;
  } port_view_t;
  port_view_t port_log[longint];
  logic [XLEN-1:0] pending_base[NUM_THREADS];
  bit pending_base_valid[NUM_THREADS];

  // Queue counts of the previous cycle, for the blocks each edge wrote
  int previous_count[NUM_THREADS];
  int previous_pop[NUM_THREADS];
  bit previous_flush[NUM_THREADS];
  bit previous_running;
  int max_count_seen[NUM_THREADS];

  // Per-address figures of the directed cases
  int resolved_at[NUM_THREADS][logic [XLEN-1:0]];
  int mispredicted_at[NUM_THREADS][logic [XLEN-1:0]];
  int taken_predicted_at[NUM_THREADS][logic [XLEN-1:0]];
  longint last_flush_cycle[NUM_THREADS];
  logic [XLEN-1:0] last_kill_target[NUM_THREADS];
  flush_t delayed_flush[NUM_THREADS];
  int unsigned ckpt_counter;

  // Knobs of the running phase, applied on the falling edge with every other input
  int ready_percent;
  int miss_percent;
  int pop_percent;
  int exec_percent;
  int retire_percent;
  int drain_percent;
  int recovery_percent;
  int stop_percent;
  int long_stall_percent;
  bit check_restart;
  config_e cfg_next;
  bit release_stops;
  bit port_stalled;
  bit parked_check;
  bit swap_targets;
  bit flush_delay;
  int miss_thread_percent[NUM_THREADS];
  bit force_recovery;
  bit retire_together;
  bit force_thread_flush;
  int force_thread;
  bit clear_next[NUM_THREADS];

  // Drain and flush requests
  bit drain[NUM_THREADS];
  bit drain_recovery;
  bit drain_no_redirect[NUM_THREADS];
  bit swap_program[NUM_THREADS];
  logic [XLEN-1:0] pending_error[NUM_THREADS][$];
  bit restart_pending[NUM_THREADS];
  longint restart_cycle[NUM_THREADS];
  logic [XLEN-1:0] restart_addr[NUM_THREADS];
  int stall_left;

  // Scoreboard counts
  int errors;
  int phase_errors;
  int passed;
  int failed;
  longint executed[NUM_THREADS];
  int count_mispredict[ctrl_kind_e];
  int count_resolved[ctrl_kind_e];
  int alt_resolved;
  int alt_mispredict;
  int max_fq_count;
  int thread_flushes;
  int branch_flushes;
  int recovery_flushes;
  int error_traps;
  int parked_requests;
  int restarts_measured;
  longint restart_worst;
  int out_of_order;
  int max_outstanding;
  int forced_recoveries;

  // -------------------------------------------------------------------------
  // Encoders

  function automatic logic [ILEN-1:0] enc_i(int imm, int rs1, int funct3, int rd, int opcode);
    logic [11:0] value;
    value = 12'(imm);
    return {value, 5'(rs1), 3'(funct3), 5'(rd), 7'(opcode)};
  endfunction

  function automatic logic [ILEN-1:0] enc_b(int funct3, int rs1, int rs2, longint offset);
    logic [12:0] off;
    off = 13'(offset);
    return {off[12], off[10:5], 5'(rs2), 5'(rs1), 3'(funct3), off[4:1], off[11], 7'h63};
  endfunction

  function automatic logic [ILEN-1:0] enc_jal(int rd, longint offset);
    logic [20:0] off;
    off = 21'(offset);
    return {off[20], off[10:1], off[11], off[19:12], 5'(rd), 7'h6f};
  endfunction

  function automatic logic [ILEN-1:0] enc_jalr(int rd, int rs1, int imm);
    return enc_i(imm, rs1, 0, rd, 7'h67);
  endfunction

  // Straight-line instructions of every issue class
  function automatic logic [ILEN-1:0] filler(int pick);
    case (pick % 12)
      0: return enc_i(5, 6, 0, 5, 7'h13);
      1: return 32'h0094_03b3;
      2: return 32'h02c5_8533;
      3: return 32'h0081_3683;
      4: return 32'h00e1_3823;
      5: return 32'h0118_27af;
      6: return 32'h3409_9973;
      7: return 32'h0ff0_000f;
      8: return 32'h0000_1037;
      9: return 32'h0000_0000;
      10: return 32'h0000_0073;
      default: return 32'h0020_871b;
    endcase
  endfunction

  // Expected predecode, from the opcode table
  function automatic void expect_predecode(logic [ILEN-1:0] instr, output ctrl_kind_e ctrl,
                                           output bit ckpt, output bit wr, output bit ld,
                                           output bit st, output iq_sel_e iq);
    logic [4:0] rd;
    logic [4:0] rs1;
    rd   = instr[11:7];
    rs1  = instr[19:15];
    ctrl = CTRL_NONE;
    ckpt = 0;
    wr   = 0;
    ld   = 0;
    st   = 0;
    iq   = IQ_NONE;
    case (instr[6:0])
      7'h13, 7'h1b, 7'h37, 7'h17: begin
        iq = IQ_A;
        wr = (rd != 0);
      end
      7'h33, 7'h3b: begin
        iq = (instr[31:25] == 7'h01) ? IQ_B : IQ_A;
        wr = (rd != 0);
      end
      7'h03: begin
        iq = IQ_M;
        ld = 1;
        wr = (rd != 0);
      end
      7'h23: begin
        iq = IQ_M;
        st = 1;
      end
      7'h2f: begin
        iq = IQ_M;
        ld = 1;
        wr = (rd != 0);
      end
      7'h73: begin
        if (instr[14:12] != 0) begin
          iq = IQ_B;
          wr = (rd != 0);
        end
      end
      7'h6f: begin
        iq   = IQ_A;
        wr   = (rd != 0);
        ctrl = (rd == 1 || rd == 5) ? CTRL_CALL : CTRL_JUMP;
      end
      7'h67: begin
        iq   = IQ_A;
        wr   = (rd != 0);
        ckpt = 1;
        if (rd == 1 || rd == 5) ctrl = CTRL_CALL;
        else if ((rs1 == 1 || rs1 == 5) && rd == 0) ctrl = CTRL_RETURN;
        else ctrl = CTRL_INDIRECT;
      end
      7'h63: begin
        iq   = IQ_A;
        ckpt = 1;
        ctrl = CTRL_BRANCH;
      end
      default: ;
    endcase
  endfunction

  function automatic logic [XLEN-1:0] imm_b(logic [ILEN-1:0] instr);
    return {{52{instr[31]}}, instr[7], instr[30:25], instr[11:8], 1'b0};
  endfunction

  function automatic logic [XLEN-1:0] imm_j(logic [ILEN-1:0] instr);
    return {{44{instr[31]}}, instr[19:12], instr[20], instr[30:21], 1'b0};
  endfunction

  function automatic logic [ILEN-1:0] read_mem(logic [XLEN-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return ILEN'(NOP);
  endfunction

  // -------------------------------------------------------------------------
  // Program generator

  logic [XLEN-1:0] emit_at;

  function automatic void emit(logic [ILEN-1:0] instr);
    mem[emit_at] = instr;
    emit_at += 4;
  endfunction

  function automatic void emit_fill(int count);
    for (int i = 0; i < count; i++) emit(filler($urandom));
  endfunction

  function automatic void emit_branch(int funct3, logic [XLEN-1:0] target, behaviour_e kind);
    behaviour[emit_at] = kind;
    emit(enc_b(funct3, 8, 9, longint'(target - emit_at)));
  endfunction

  // Main loop with a call, an indirect call with a spare target, nested calls, loops and
  // jumps. At most two transfers share a fetch block, which is what the two BTB ways can hold.
  function automatic void build_program(int t, logic [XLEN-1:0] base);
    logic [XLEN-1:0] loop_head;
    logic [XLEN-1:0] func1;
    logic [XLEN-1:0] func2;
    logic [XLEN-1:0] func3;
    logic [XLEN-1:0] func4;
    logic [XLEN-1:0] indirect;
    logic [XLEN-1:0] inner;
    int skip;
    func1 = base + 'h400 + 64'($urandom_range(0, 3) * 4);
    func2 = base + 'h500 + 64'($urandom_range(0, 3) * 4);
    func3 = base + 'h600 + 64'($urandom_range(0, 3) * 4);
    func4 = base + 'h700;
    indirect = base + 'h300 + 64'($urandom_range(0, 3) * 4);
    for (logic [XLEN-1:0] a = base; a < base + 'h800; a += 4) begin
      mem.delete(a);
      behaviour.delete(a);
      indirect_target.delete(a);
      other_target.delete(a);
    end
    program_base[t] = base;

    emit_at = base;
    emit_fill($urandom_range(0, 3));
    loop_head = emit_at;
    emit_fill($urandom_range(0, 2));
    emit_branch(1, emit_at + 12, BEH_ALT);
    emit_fill(2);
    emit(enc_jal(1, longint'(func1 - emit_at)));
    emit_fill($urandom_range(2, 3));
    indirect_target[emit_at] = func2;
    other_target[emit_at] = func4;
    emit(enc_jalr(1, 6, 0));
    emit_fill($urandom_range(2, 3));
    emit_branch(4, loop_head, BEH_LOOP6);
    emit_fill(2);
    skip = $urandom_range(2, 3);
    emit(enc_jal(0, 4 * (skip + 1)));
    emit_fill(skip);
    indirect_target[emit_at] = indirect;
    emit(enc_jalr(0, 7, 0));

    emit_at = indirect;
    emit_fill($urandom_range(0, 2));
    emit_branch(0, emit_at + 12, BEH_HASH);
    emit_fill(2);
    emit(enc_jal(0, longint'(base - emit_at)));

    emit_at = func1;
    emit_fill($urandom_range(0, 2));
    emit(enc_jal(5, longint'(func3 - emit_at)));
    emit_fill($urandom_range(0, 1));
    emit(enc_jalr(0, 1, 0));

    emit_at = func2;
    emit_fill($urandom_range(0, 1));
    inner = emit_at;
    emit_fill(1);
    emit_branch(1, inner, BEH_LOOP3);
    emit(enc_jalr(0, 1, 0));

    emit_at = func3;
    emit_fill($urandom_range(0, 2));
    emit(enc_jalr(0, 5, 0));

    emit_at = func4;
    emit_fill(1);
    emit(enc_jalr(0, 1, 0));
  endfunction

  // -------------------------------------------------------------------------
  // Architectural model of control flow

  function automatic void arch_step(int t, logic [XLEN-1:0] pc, output bit taken,
                                    output logic [XLEN-1:0] next);
    logic [ILEN-1:0] instr;
    logic [4:0] rd;
    logic [4:0] rs1;
    int n;
    instr = read_mem(pc);
    rd = instr[11:7];
    rs1 = instr[19:15];
    taken = 0;
    next = pc + 4;
    case (instr[6:0])
      7'h6f: begin
        taken = 1;
        next  = pc + imm_j(instr);
        if (rd == 1 || rd == 5) call_stack[t].push_back(pc + 4);
      end
      7'h67: begin
        taken = 1;
        if ((rs1 == 1 || rs1 == 5) && rd == 0) begin
          if (call_stack[t].size() == 0) begin
            report_error($sformatf("thread %0d return at %h with an empty call stack", t, pc));
            next = program_base[t];
          end else begin
            next = call_stack[t].pop_back();
          end
        end else begin
          next = indirect_target.exists(pc) ? indirect_target[pc] : program_base[t];

          // Swap the target of the indirect call after every use
          if (swap_targets && other_target.exists(pc)) begin
            indirect_target[pc] = other_target[pc];
            other_target[pc] = next;
          end
          if (rd == 1 || rd == 5) call_stack[t].push_back(pc + 4);
        end
      end
      7'h63: begin
        n = exec_count[t].exists(pc) ? exec_count[t][pc] : 0;
        exec_count[t][pc] = n + 1;
        case (thread_behaviour[t].exists(
            pc
        ) ? thread_behaviour[t][pc] : behaviour.exists(
            pc
        ) ? behaviour[pc] : BEH_HASH)
          BEH_LOOP6: taken = (n % 6) != 5;
          BEH_LOOP3: taken = (n % 3) != 2;
          BEH_ALT:   taken = (n % 2) == 0;
          BEH_TAKEN: taken = 1;
          BEH_NEVER: taken = 0;
          default:   taken = (((n * 37) ^ (n >> 2)) % 5) < 2;
        endcase
        if (force_now) taken = 1;
        if (taken) next = pc + imm_b(instr);
      end
      default: ;
    endcase
  endfunction

  function automatic void report_error(string message);
    errors++;
    phase_errors++;
    if (errors <= 200) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // Reset every model to the boot state
  function automatic void reset_models();
    for (int t = 0; t < NUM_THREADS; t++) begin
      arch_pc[t]   = program_base[t];
      expect_pc[t] = program_base[t];
      rob[t].delete();
      call_stack[t].delete();
      exec_count[t].delete();
      drain[t] = 0;
      drain_no_redirect[t] = 0;
      swap_program[t] = 0;
      expect_ftq_valid[t] = 1;
      expect_ftq[t] = '0;
      restart_pending[t] = 0;
      delayed_flush[t] = '0;
    end
    drain_recovery = 0;
    force_recovery = 0;
    retire_together = 0;
    force_thread_flush = 0;
    port_queue.delete();
    stall_left = 0;
    model.reset();
    block_latency.delete();
    for (int t = 0; t < NUM_THREADS; t++) begin
      force_taken[t] = 0;
      pending_base_valid[t] = 0;
      previous_count[t] = 0;
      previous_pop[t] = 0;
      previous_flush[t] = 0;
    end
    previous_running = 0;
  endfunction

  // -------------------------------------------------------------------------
  // Per-cycle stimulus and checks, applied on the falling edge

  // Pop entries and check them against memory and the predicted path
  function automatic void check_pop(int t, fq_entry_t entry);
    ctrl_kind_e ctrl;
    bit ckpt;
    bit wr;
    bit ld;
    bit st;
    iq_sel_e iq;
    bit err;
    logic [XLEN-1:0] fall;
    err  = error_block.exists(entry.pc & BLOCK_MASK);
    fall = entry.pc + 4;
    if (expect_ftq_valid[t] && entry.ftq_idx !== expect_ftq[t]) begin
      report_error($sformatf(
                   "thread %0d first block after a flush in target queue entry %0d, expected %0d",
                   t,
                   entry.ftq_idx,
                   expect_ftq[t]
                   ));
    end
    if (!expect_ftq_valid[t] && entry.ftq_idx !== last_ftq[t]
        && entry.ftq_idx !== FTQ_IDX_W'(last_ftq[t] + 1'b1)) begin
      report_error($sformatf(
                   "thread %0d target queue entry %0d follows %0d", t, entry.ftq_idx, last_ftq[t]));
    end
    expect_ftq_valid[t] = 0;
    last_ftq[t] = entry.ftq_idx;
    if (entry.pc !== expect_pc[t]) begin
      report_error($sformatf("thread %0d popped pc %h, expected %h", t, entry.pc, expect_pc[t]));
    end
    if (entry.fetch_error !== err) begin
      report_error(
          $sformatf(
          "thread %0d pc %h fetch_error %0b, expected %0b", t, entry.pc, entry.fetch_error, err));
    end
    if (!err) begin
      if (entry.instr !== read_mem(entry.pc)) begin
        report_error(
            $sformatf(
            "thread %0d pc %h instr %h, expected %h", t, entry.pc, entry.instr, read_mem(entry.pc)
            ));
      end
      expect_predecode(entry.instr, ctrl, ckpt, wr, ld, st, iq);
      if (entry.ctrl !== ctrl || entry.needs_ckpt !== ckpt || entry.writes_rd !== wr
          || entry.is_load !== ld || entry.is_store !== st || entry.iq !== iq) begin
        report_error($sformatf(
                     "pc %h instr %h predecode %s/%0b/%0b/%0b/%0b/%s",
                     entry.pc,
                     entry.instr,
                     entry.ctrl.name(),
                     entry.needs_ckpt,
                     entry.writes_rd,
                     entry.is_load,
                     entry.is_store,
                     entry.iq.name()
                     ));
      end
    end else if (entry.iq !== IQ_NONE || entry.ctrl !== CTRL_NONE) begin
      report_error($sformatf(
                   "pc %h with fetch error is not sent to the reorder buffer alone", entry.pc));
    end
    if (!entry.pred_taken && entry.pred_target !== fall) begin
      report_error($sformatf("pc %h not taken with target %h", entry.pc, entry.pred_target));
    end
    if ($test$plusargs("DEBUG"))
      $display(
          "[%0d] t%0d pop %h err %0b taken %0b %h ftq %0d",
          cycle,
          t,
          entry.pc,
          entry.fetch_error,
          entry.pred_taken,
          entry.pred_target,
          entry.ftq_idx
      );
    expect_pc[t] = entry.pred_taken ? entry.pred_target : fall;
    if (entry.pred_taken) taken_predicted_at[t][entry.pc]++;
    model.pop(t, entry);
    rob[t].push_back('{entry: entry, executed: 0, trap: 0});
  endfunction

  // A restart of an earlier flush can still hold the restart identifiers of
  // its thread: slot 2 for a thread flush, slots 2 and 3 for a recovery
  function automatic bit restart_busy(int t, flush_kind_e kind);
    logic [IFETCH_ID_W-1:0] first;
    logic [IFETCH_ID_W-1:0] second;
    bit first_busy;
    bit second_busy;
    first = {t[0], IFETCH_SLOT_W'(RESTART_SLOT)};
    second = {t[0], IFETCH_SLOT_W'(RECOVERY_SLOT)};
    first_busy = 0;
    second_busy = kind != FLUSH_RECOVERY;
    foreach (port_queue[i]) begin
      if (port_queue[i].id == first) first_busy = 1;
      if (port_queue[i].id == second) second_busy = 1;
    end
    return (first_busy && second_busy) || port_stalled || restart_pending[t];
  endfunction

  // Issue a flush and start the restart clock of a thread or recovery flush
  function automatic void send_flush(int t, flush_kind_e kind, logic [XLEN-1:0] target,
                                     bit redirect);
    if ($test$plusargs("DEBUG"))
      $display("[%0d] t%0d flush %s to %h redirect %0b", cycle, t, kind.name(), target, redirect);
    flush[t].valid = 1'b1;
    flush[t].kind = kind;
    flush[t].target = target;
    flush[t].redirect = redirect;
    flush[t].clear_predictor = clear_next[t];
    rob[t].delete();
    expect_ftq_valid[t] = 1;
    expect_ftq[t] = '0;
    if (kind != FLUSH_BRANCH) quiet_until = cycle + QUIET_CYCLES;
    expect_pc[t] = target;
    delayed_flush[t] = '0;
    delayed_forced[t] = 0;
    flush_forced[t] = 0;
    if (redirect && kind != FLUSH_BRANCH && !restart_busy(t, kind)) begin
      restart_pending[t] = 1;
      restart_cycle[t] = cycle;
      restart_addr[t] = target & BLOCK_MASK;
    end
  endfunction

  // Retire stage: thread flushes at a drained head, then in-order retirement
  function automatic void drive_retire(ref bit flushed[NUM_THREADS]);
    int t;
    int n;
    bit all_drained;
    all_drained = 1;
    for (int i = 0; i < NUM_THREADS; i++) begin
      if (!(drain[i] && (rob[i].size() == 0 || !rob[i][0].executed))) all_drained = 0;
    end

    // Recovery flush at once, with requests of the threads still missing
    if (force_thread_flush) begin
      send_flush(force_thread, FLUSH_THREAD, arch_pc[force_thread], 1);
      flushed[force_thread] = 1;
      drain[force_thread] = 0;
      force_thread_flush = 0;
      return;
    end

    if (force_recovery) begin
      for (int i = 0; i < NUM_THREADS; i++) begin
        send_flush(i, FLUSH_RECOVERY, arch_pc[i], 1);
        flushed[i] = 1;
        drain[i]   = 0;
      end
      force_recovery = 0;
      forced_recoveries++;
      return;
    end

    // Recovery flush of both threads
    if (drain_recovery && all_drained) begin
      for (int i = 0; i < NUM_THREADS; i++) begin
        send_flush(i, FLUSH_RECOVERY, arch_pc[i], 1);
        flushed[i] = 1;
        drain[i]   = 0;
      end
      drain_recovery = 0;
      recovery_flushes++;
      return;
    end

    // Thread flush of one drained thread
    for (int i = 0; i < NUM_THREADS; i++) begin
      if (!drain_recovery && drain[i] && (rob[i].size() == 0 || !rob[i][0].executed)) begin
        while (pending_error[i].size() > 0) error_block[pending_error[i].pop_front()] = 1;
        if (pending_latency[i].size() > 0) begin
          next_latency[i] = pending_latency[i];
          pending_latency[i].delete();
        end
        if (pending_base_valid[i]) begin
          program_base[i] = pending_base[i];
          arch_pc[i] = pending_base[i];
          call_stack[i].delete();
          exec_count[i].delete();
          pending_base_valid[i] = 0;
        end
        if (swap_program[i]) begin
          build_program(i, program_base[i]);
          arch_pc[i] = program_base[i];
          call_stack[i].delete();
          exec_count[i].delete();
          swap_program[i] = 0;
        end
        send_flush(i, FLUSH_THREAD, arch_pc[i], !drain_no_redirect[i]);
        drain_no_redirect[i] = 0;
        flushed[i] = 1;
        drain[i] = 0;
        thread_flushes++;
        return;
      end
    end

    // Trap at the head: repair the block and restart at the program entry
    for (int i = 0; i < NUM_THREADS; i++) begin
      if (rob[i].size() > 0 && rob[i][0].executed && rob[i][0].trap) begin
        error_block.delete(rob[i][0].entry.pc & BLOCK_MASK);
        arch_pc[i] = program_base[i];
        call_stack[i].delete();
        send_flush(i, FLUSH_THREAD, program_base[i], 1);
        flushed[i] = 1;
        error_traps++;
        return;
      end
    end

    // Retire the head of each thread in one cycle
    if (retire_together) begin
      retire_together = 0;
      for (int i = 0; i < NUM_THREADS; i++) begin
        if (rob[i].size() > 0 && rob[i][0].executed && !rob[i][0].trap) begin
          retire[i][0].valid = 1'b1;
          retire[i][0].pc = rob[i][0].entry.pc;
          retire[i][0].ftq_idx = rob[i][0].entry.ftq_idx;
          void'(rob[i].pop_front());
        end
      end
      return;
    end

    if ($urandom_range(0, 99) >= retire_percent) return;
    t = $urandom_range(0, NUM_THREADS - 1);
    n = 0;
    while (n < GROUP_WIDTH && rob[t].size() > 0 && rob[t][0].executed && !rob[t][0].trap) begin
      retire[t][n].valid = 1'b1;
      retire[t][n].pc = rob[t][0].entry.pc;
      retire[t][n].ftq_idx = rob[t][0].entry.ftq_idx;
      void'(rob[t].pop_front());
      n++;
    end
  endfunction

  // Execute stage: two in-order resolutions a cycle
  function automatic void drive_execute(bit flushed[NUM_THREADS]);
    int port;
    int t;
    int idx;
    bit taken;
    bit mispredict;
    logic [XLEN-1:0] next;
    logic [XLEN-1:0] predicted;
    fq_entry_t entry;
    bit blocked[NUM_THREADS];
    for (int i = 0; i < NUM_THREADS; i++) blocked[i] = flushed[i] || drain[i] || flush[i].valid;
    port = 0;
    for (int slot = 0; slot < 3 && port < 2; slot++) begin
      t = $urandom_range(0, NUM_THREADS - 1);
      if (blocked[t] || $urandom_range(0, 99) >= exec_percent) continue;
      idx = -1;
      for (int i = 0; i < rob[t].size(); i++) begin
        if (rob[t][i].trap) break;
        if (!rob[t][i].executed) begin
          idx = i;
          break;
        end
      end
      if (idx < 0) continue;
      entry = rob[t][idx].entry;
      rob[t][idx].executed = 1;
      executed[t]++;
      if (entry.pc !== arch_pc[t]) begin
        report_error($sformatf(
                     "thread %0d executes pc %h off the path at %h", t, entry.pc, arch_pc[t]));
        arch_pc[t] = entry.pc;
      end
      if (entry.fetch_error) begin
        rob[t][idx].trap = 1;
        blocked[t] = 1;
        continue;
      end
      force_now = force_taken[t] > 0 && entry.instr[6:0] == 7'h63 && !entry.pred_taken;
      if (force_now) force_taken[t]--;
      arch_step(t, entry.pc, taken, next);
      arch_pc[t] = next;
      predicted  = entry.pred_taken ? entry.pred_target : entry.pc + 4;
      mispredict = (predicted !== next);
      if (entry.ctrl == CTRL_NONE) begin
        if (entry.pred_taken) report_error($sformatf("pc %h is predicted taken", entry.pc));
        continue;
      end
      count_resolved[entry.ctrl]++;
      if (behaviour.exists(entry.pc) && behaviour[entry.pc] == BEH_ALT) begin
        alt_resolved++;
        alt_mispredict += int'(mispredict);
      end
      if (mispredict) count_mispredict[entry.ctrl]++;
      resolved_at[t][entry.pc]++;
      if (mispredict) mispredicted_at[t][entry.pc]++;
      if (mispredict && $test$plusargs("DEBUG"))
        $display(
            "[%0d] t%0d mispredict %s pc %h pred %0b %h actual %h ftq %0d",
            cycle,
            t,
            entry.ctrl.name(),
            entry.pc,
            entry.pred_taken,
            entry.pred_target,
            next,
            entry.ftq_idx
        );
      if (mispredict && entry.instr[6:0] == 7'h6f)
        report_error($sformatf("jal at %h mispredicted", entry.pc));
      resolve[port].valid = 1'b1;
      resolve[port].thread = t[0];
      resolve[port].pc = entry.pc;
      resolve[port].ctrl = entry.ctrl;
      resolve[port].taken = taken;
      resolve[port].target = next;
      resolve[port].mispredict = mispredict;
      resolve[port].ftq_idx = entry.ftq_idx;
      resolve[port].ckpt_valid = entry.needs_ckpt;
      resolve[port].ckpt_id = CKPT_ID_W'(ckpt_counter % NUM_CKPTS);
      ckpt_counter++;
      port++;
      if (mispredict) begin
        flush_t kill;
        while (rob[t].size() > idx + 1) void'(rob[t].pop_back());
        kill = '0;
        kill.valid = 1'b1;
        kill.kind = FLUSH_BRANCH;
        kill.ckpt_id = resolve[port-1].ckpt_id;
        kill.target = next;
        kill.redirect = 1'b1;
        kill.ftq_idx = entry.ftq_idx;
        kill.taken = taken;

        // The flush register sends the kill in the next cycle
        if (flush_delay) begin
          delayed_flush[t]  = kill;
          delayed_forced[t] = force_now;
        end else begin
          flush[t] = kill;
          flush_forced[t] = force_now;
        end
        expect_pc[t] = next;
        expect_ftq_valid[t] = 1;
        expect_ftq[t] = entry.ftq_idx + 1'b1;
        branch_flushes++;
        blocked[t] = 1;
      end
    end
  endfunction

  // Thread select model: one thread pops up to three entries
  function automatic void drive_pop(bit flushed[NUM_THREADS]);
    int t;
    int n;
    if ($urandom_range(0, 99) >= pop_percent) return;
    t = $urandom_range(0, NUM_THREADS - 1);
    if (flushed[t] || flush[t].valid || delayed_flush[t].valid || fq_count[t] == 0) return;
    n = $urandom_range(1, GROUP_WIDTH);
    if (n > int'(fq_count[t])) n = int'(fq_count[t]);
    if (rob[t].size() + n > ROB_MODEL_DEPTH) return;
    fq_pop[t] = GROUP_CNT_W'(n);
    for (int k = 0; k < n; k++) check_pop(t, fq_head[t][k]);
  endfunction

  // Fetch port model: responses in any order, a hit often before an older miss
  function automatic void drive_port();
    int ready_list[$];
    int pick;
    logic [XLEN-1:0] addr;
    foreach (port_queue[i]) if (port_queue[i].due <= cycle) ready_list.push_back(i);
    if (ready_list.size() > 0) begin
      pick = ready_list[$urandom_range(0, ready_list.size()-1)];

      // Answer a request at its last allowed cycle first
      foreach (ready_list[i]) begin
        if (port_queue[ready_list[i]].sent + LONGEST_ANSWER <= cycle) pick = ready_list[i];
      end
      if (pick != 0) out_of_order++;
      addr   = port_queue[pick].addr;
      rsp_id = port_queue[pick].id;
      port_queue.delete(pick);
      rsp_valid = 1'b1;
      rsp_error = error_block.exists(addr);
      model.answer(cycle, rsp_id, rsp_error);
      if ($test$plusargs("DEBUG")) $display("[%0d] respond %h id %0d", cycle, addr, rsp_id);
      for (int j = 0; j < FETCH_INSTRS; j++) begin
        rsp_data[j*ILEN+:ILEN] = read_mem(addr + 64'(4 * j));
      end
    end
    if (hold_ready) begin
      req_ready = 1'b0;
    end else if (stall_left > 0) begin
      stall_left--;
      req_ready = 1'b0;
    end else if ($urandom_range(0, 999) < long_stall_percent) begin
      stall_left = $urandom_range(8, 20);
      req_ready  = 1'b0;
    end else begin
      req_ready = ($urandom_range(0, 99) < ready_percent);
    end

    // Accept a request in the first cycle after reset
    if (cycle == reset_end_cycle) req_ready = 1'b1;
  endfunction

  // Accept a request once the inputs of the cycle have settled
  function automatic void sample_port();
    longint due;
    int t;
    if (!req_valid) begin
      port_stalled = 0;
      return;
    end
    t = int'(req_id[IFETCH_SLOT_W]);
    if (restart_pending[t] && req_addr == restart_addr[t]) begin
      restarts_measured++;
      if (cycle - restart_cycle[t] > restart_worst) restart_worst = cycle - restart_cycle[t];
      restart_pending[t] = 0;
    end
    if (parked_check && t == 1 && !port_stalled) parked_requests++;
    port_stalled = !req_ready;
    if (!req_ready) return;
    if (accepted_since_reset == 0) first_request_after_reset = cycle - reset_end_cycle;
    accepted_since_reset++;
    due = cycle + answer_latency(t, req_addr, int'(req_id[IFETCH_SLOT_W-1:0]));
    port_queue.push_back('{addr: req_addr, id: req_id, due: due, sent: cycle});
    if ($test$plusargs("DEBUG"))
      $display("[%0d] accept %h id %0d due %0d", cycle, req_addr, req_id, due);
    if (port_queue.size() > max_outstanding) max_outstanding = port_queue.size();
  endfunction

  // Latency of a new request: planned for its block, fixed for its thread, or drawn
  function automatic int answer_latency(int t, logic [XLEN-1:0] addr, int slot);
    int latency;
    bit miss;
    // A request on the port in the cycle of a flush was loaded before it
    if (slot < RESTART_SLOT && cycle > last_flush_cycle[t] && next_latency[t].size() > 0)
      return next_latency[t].pop_front();
    if (block_latency.exists(addr)) begin
      latency = block_latency[addr];
      block_latency.delete(addr);
      return latency;
    end
    if (thread_latency[t] > 0) return thread_latency[t];
    if (latency_mode == LATENCY_SPREAD) begin
      if ($urandom_range(0, 99) < miss_percent + miss_thread_percent[t])
        return $urandom_range(20, LONGEST_ANSWER);
      return $urandom_range(3, 19);
    end
    miss = ($urandom_range(0, 99) < miss_percent) ||
        ($urandom_range(0, 99) < miss_thread_percent[t]);
    return miss ? MISS_LATENCY : $urandom_range(1, 3);
  endfunction

  // Start drains and stops at random. A drain waits until the restart of the
  // last one has left the port, because back-to-back restarts share one spare slot.
  function automatic void drive_events();
    bit quiet;
    quiet = (cycle < quiet_until);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!quiet && !drain[t] && !drain_recovery && $urandom_range(0, 9999) < drain_percent)
        drain[t] = 1;
      if ($urandom_range(0, 999) < stop_percent) stop_request[t] = !stop_request[t];
      icount[t] = fixed_icount ? icount_fixed[t] : ICOUNT_W'($urandom_range(0, 40));
    end
    if (!quiet && !drain_recovery && $urandom_range(0, 9999) < recovery_percent) begin
      drain_recovery = 1;
      drain[0] = 1;
      drain[1] = 1;
    end
    if (restart_pending[0] && fetch_stop[0]) restart_pending[0] = 0;
    if (restart_pending[1] && fetch_stop[1]) restart_pending[1] = 0;
  endfunction

  // Run every cycle from one process. The phases only wait for it, so that
  // the body is not copied into each of their loops.
  event cycle_done;
  bit   engine_on;

  always @(negedge clk) begin
    if (engine_on) begin
      run_cycle();
      ->cycle_done;
    end
  end

  // The predictor makes no read until the BTB is cleared after reset, one set
  // a cycle, so the first block is queued no earlier than BTB_SETS cycles
  // after the first request. The upper bound adds a margin of the
  // testbench's own to the later of the clear and the longest answer, and
  // holds only when no flush or stop came since the reset.
  function automatic void check_first_block();
    longint earliest;
    longint latest;
    if (first_valid_after_reset < 0) begin
      report_error("block queued after reset before any request was on the port");
      return;
    end
    earliest = first_valid_after_reset + BTB_SETS;
    latest = reset_end_cycle + longint'(BTB_SETS > LONGEST_ANSWER ? BTB_SETS : LONGEST_ANSWER)
        + FIRST_BLOCK_MARGIN;
    if (first_block_after_reset < earliest)
      report_error($sformatf(
                   "first block after reset queued in cycle %0d, %0d cycles after the first request, before the BTB clear",
                   first_block_after_reset,
                   first_block_after_reset - first_valid_after_reset
                   ));
    if (!reset_disturbed && first_block_after_reset > latest)
      report_error($sformatf(
                   "first block after reset queued in cycle %0d, %0d cycles after the reset, later than %0d",
                   first_block_after_reset,
                   first_block_after_reset - reset_end_cycle,
                   latest - reset_end_cycle
                   ));
    first_blocks_checked++;
    if (!reset_disturbed) begin
      first_blocks_bounded++;
      if (first_block_after_reset - reset_end_cycle > first_block_worst)
        first_block_worst = first_block_after_reset - reset_end_cycle;
    end
  endfunction

  task automatic step_cycle();
    @(cycle_done);
  endtask

  task automatic run_cycle();
    bit flushed[NUM_THREADS];
    int delivered[NUM_THREADS];
    int counts[NUM_THREADS];
    int pops[NUM_THREADS];
    cycle++;
    model.begin_cycle();

    // Take the blocks that the last edge wrote into each queue
    for (int t = 0; t < NUM_THREADS; t++) begin
      counts[t] = rst_n ? int'(fq_count[t]) : 0;
      delivered[t] = 0;
      if (rst_n && previous_running) begin
        if (previous_flush[t]) begin
          if (counts[t] != 0)
            report_error($sformatf("thread %0d queue holds %0d after a flush", t, counts[t]));
        end else begin
          delivered[t] = counts[t] - previous_count[t] + previous_pop[t];
          model.queue(cycle, t, delivered[t]);
        end
        if (counts[t] > max_count_seen[t]) max_count_seen[t] = counts[t];
      end
    end
    if (delivered[0] > 0 && delivered[1] > 0)
      report_error("both threads took a block in one cycle");
    if (first_block_after_reset < 0 && (delivered[0] > 0 || delivered[1] > 0)) begin
      first_block_after_reset = cycle;
      check_first_block();
    end

    // Change inputs only here, before the port is sampled
    cfg = cfg_next;
    if (release_stops) stop_request = '0;
    release_stops = 0;
    fetch_stop = stop_request;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush[t] = delayed_flush[t];
      flush_forced[t] = delayed_forced[t];
      delayed_flush[t] = '0;
      delayed_forced[t] = 0;
    end
    resolve = '0;
    retire = '0;
    fq_pop = '0;
    rsp_valid = 1'b0;
    rsp_error = 1'b0;
    rsp_data = '0;
    rsp_id = '0;
    for (int t = 0; t < NUM_THREADS; t++) flushed[t] = 0;
    if (rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (int'(fq_count[t]) > max_fq_count) max_fq_count = int'(fq_count[t]);
        if (fq_count[t] > FQ_DEPTH) report_error("fetch queue overrun");
      end
      drive_events();
      drive_retire(flushed);
      drive_execute(flushed);
      drive_pop(flushed);
      drive_port();

      // Tell the model of this cycle's flushes before it sees the port
      model.note_register(req_valid, req_id);
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush[t].valid) begin
          reset_disturbed = 1;
          model.flush(cycle, t, flush[t].kind, flush[t].redirect, flush[t].target);
          last_flush_cycle[t] = cycle;
          last_kill_target[t] = flush[t].target;
          if (flush_forced[t]) forced_kill_cycle[t] = cycle;
        end
        if (fetch_stop[t]) begin
          model.stop(t);
          reset_disturbed = 1;
        end
        pops[t] = int'(fq_pop[t]);
      end
      #1;
      model.port(cycle, req_valid, req_ready, req_id, req_addr, counts, pops);
      port_log[cycle] = '{valid: req_valid, ready: req_ready, id: req_id, addr: req_addr};
      if (first_valid_after_reset < 0 && req_valid) first_valid_after_reset = cycle;
      if ($test$plusargs("DEBUG") && req_valid && !req_ready)
        $display("[%0d] held %h id %0d", cycle, req_addr, req_id);
      sample_port();
      model.check_rooms(0);
      for (int t = 0; t < NUM_THREADS; t++) begin
        previous_count[t] = counts[t];
        previous_pop[t]   = pops[t];
        previous_flush[t] = flush[t].valid;
      end
      previous_running = 1;
    end else begin
      if (req_valid) report_error("request valid in reset");
      previous_running = 0;
    end
    while (model.messages.size() > 0) report_error(model.messages.pop_front());
  endtask

  bit ram_done;
  bit counters_done;

  // Two sequential requests of a thread on the port, both missing
  function automatic bit two_missing(int t);
    int n;
    n = 0;
    foreach (port_queue[i]) begin
      if (port_queue[i].id[IFETCH_SLOT_W] == t[0]
          && port_queue[i].id[IFETCH_SLOT_W-1:0] < RESTART_SLOT
          && port_queue[i].due > cycle + 5)
        n++;
    end
    return n >= 2;
  endfunction

  // A request of one slot of a thread is on the port and will not answer soon
  function automatic bit slot_missing(int t, int unsigned slot);
    foreach (port_queue[i]) begin
      if (port_queue[i].id == {t[0], IFETCH_SLOT_W'(slot)} && port_queue[i].due > cycle + 5) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic run_cycles(int n);
    repeat (n) step_cycle();
  endtask

  task automatic set_knobs(int ready, int miss, int pop, int exec, int ret, int drains,
                           int recoveries, int stops, int long_stalls);
    ready_percent = ready;
    miss_percent = miss;
    pop_percent = pop;
    exec_percent = exec;
    retire_percent = ret;
    drain_percent = drains;
    recovery_percent = recoveries;
    stop_percent = stops;
    long_stall_percent = long_stalls;
  endtask

  task automatic clear_stats();
    count_mispredict.delete();
    count_resolved.delete();
    alt_resolved = 0;
    alt_mispredict = 0;
    max_fq_count = 0;
    executed[0] = 0;
    executed[1] = 0;
    thread_flushes = 0;
    branch_flushes = 0;
    recovery_flushes = 0;
    error_traps = 0;
    restarts_measured = 0;
    restart_worst = 0;
    out_of_order = 0;
    max_outstanding = 0;
    forced_recoveries = 0;
    model.clear_figures();
    max_count_seen = '{default: 0};
  endtask

  task automatic begin_phase(string name);
    phase_errors = 0;
    expect_progress = '{default: 1};
    clear_stats();
    $display("[%0d] phase %s", cycle, name);
  endtask

  task automatic end_phase(string name, bit ok);
    if ((expect_progress[0] && executed[0] < 50)
        || (expect_progress[1] && cfg != CFG_SPLIT_PARKED && executed[1] < 50)) begin
      report_error($sformatf(
                   "too little progress: %0d and %0d instructions", executed[0], executed[1]));
    end
    if (phase_errors == 0 && ok) begin
      passed++;
      $display(
          "[%0d] phase %s passed (executed %0d/%0d, flushes %0d branch %0d thread %0d recovery)",
          cycle, name, executed[0], executed[1], branch_flushes, thread_flushes, recovery_flushes);
    end else begin
      failed++;
      $display(
          "[%0d] phase %s FAILED (%0d errors, executed %0d/%0d, flushes %0d branch %0d thread %0d recovery)",
          cycle, name, phase_errors, executed[0], executed[1], branch_flushes, thread_flushes,
          recovery_flushes);
    end
  endtask

  function automatic int kind_count(ref int table_in[ctrl_kind_e], input ctrl_kind_e kind);
    return table_in.exists(kind) ? table_in[kind] : 0;
  endfunction

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((drain[0] || drain[1] || drain_recovery) && guard < 2000) begin
      step_cycle();
      guard++;
    end
    if (guard >= 2000) report_error("drain did not finish");
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    reset_models();
    req_ready = 1'b1;
    repeat (cycles) step_cycle();
    rst_n = 1'b1;
    reset_end_cycle = cycle + 1;
    accepted_since_reset = 0;
    first_valid_after_reset = -1;
    first_block_after_reset = -1;
    reset_disturbed = 0;
  endtask

  // -------------------------------------------------------------------------
  // Two-port RAM: random reads and masked writes, many to the row read in the
  // same cycle, which must return the row as it was before the write

  task automatic test_ram();
    logic [RAM_WIDTH-1:0] model[RAM_DEPTH];
    logic [RAM_WIDTH-1:0] expected;
    bit expect_read;
    int same_row;
    int bad;
    bad = 0;
    same_row = 0;
    expect_read = 0;
    ram_read = 0;
    ram_write = 0;
    ram_read_addr = '0;
    ram_write_addr = '0;
    ram_write_data = '0;
    ram_write_mask = '0;

    // Fill every row first
    for (int r = 0; r < RAM_DEPTH; r++) begin
      @(negedge clk);
      ram_write = 1;
      ram_write_addr = r[$clog2(RAM_DEPTH)-1:0];
      ram_write_data = {$urandom, $urandom};
      ram_write_mask = '1;
      model[r] = ram_write_data;
    end
    for (int i = 0; i < 600; i++) begin
      @(negedge clk);
      if (expect_read && ram_read_data !== expected) begin
        bad++;
        report_error($sformatf(
                     "RAM row %0d read %h, expected %h", ram_read_addr, ram_read_data, expected));
      end
      ram_read = ($urandom_range(0, 3) != 0);
      ram_read_addr = $urandom_range(0, RAM_DEPTH - 1);
      ram_write = ($urandom_range(0, 3) != 0);
      ram_write_addr = ($urandom_range(0, 2) == 0) ? ram_read_addr :
          $urandom_range(0, RAM_DEPTH - 1);
      ram_write_data = {$urandom, $urandom};
      ram_write_mask = {$urandom, $urandom};
      expect_read = ram_read;
      expected = model[ram_read_addr];
      if (ram_read && ram_write && ram_write_addr == ram_read_addr) same_row++;
      if (ram_write) begin
        model[ram_write_addr] = (model[ram_write_addr] & ~ram_write_mask)
                              | (ram_write_data & ram_write_mask);
      end
    end
    @(negedge clk);
    if (expect_read && ram_read_data !== expected) begin
      bad++;
      report_error("RAM last read");
    end
    ram_read  = 0;
    ram_write = 0;
    $display("[%0d] RAM: %0d reads of the row written in the same cycle, %0d mismatches", cycle,
             same_row, bad);
    if (bad == 0 && same_row > 50) passed++;
    else failed++;
  endtask

  // -------------------------------------------------------------------------
  // Counter table: two branches of one row train from the same stale copy of
  // the row, in one cycle or in two, and both updates must stay

  task automatic test_counters();
    logic [1:0] model[PHT_ROWS][COLS];
    logic [PHT_ROW_BITS-1:0] stale;
    int row;
    int col[2];
    int bad;
    int pairs;
    int guard;
    bad = 0;
    pairs = 0;
    pht_read = 0;
    pht_read_row = '0;
    pht_update = '0;
    pht_update_row = '0;
    pht_update_col = '0;
    pht_update_counter = '0;
    for (int r = 0; r < PHT_ROWS; r++) for (int c = 0; c < COLS; c++) model[r][c] = 2'b01;
    guard = 0;
    while (pht_busy !== 1'b0 && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
    if (pht_busy !== 1'b0) begin
      report_error("counter table never left its reset sweep");
      bad++;
    end

    for (int i = 0; i < 200; i++) begin
      // Read the row at prediction
      row = $urandom_range(0, PHT_ROWS - 1);
      col[0] = $urandom_range(0, COLS - 1);
      col[1] = (col[0] + $urandom_range(1, COLS - 1)) % COLS;
      @(negedge clk);
      pht_update = '0;
      pht_read = 1;
      pht_read_row = row[PHT_ROW_W-1:0];
      @(negedge clk);
      pht_read = 0;
      stale = pht_read_data;
      for (int c = 0; c < COLS; c++) begin
        if (stale[2*c+:2] !== model[row][c]) begin
          bad++;
          report_error($sformatf(
                       "counter row %0d column %0d read %0d, expected %0d",
                       row,
                       c,
                       stale[2*c+:2],
                       model[row][c]
                       ));
        end
      end

      // Train both branches from the stale row, in one cycle or two
      for (int k = 0; k < 2; k++) begin
        logic [1:0] counter;
        bit taken;
        counter = stale[2*col[k]+:2];
        taken   = $urandom_range(0, 3) != 0;
        if (taken && counter != 2'b11) counter++;
        if (!taken && counter != 2'b00) counter--;
        model[row][col[k]] = counter;
        pht_update[k] = 1;
        pht_update_row[k] = row[PHT_ROW_W-1:0];
        pht_update_col[k] = col[k][$clog2(COLS)-1:0];
        pht_update_counter[k] = counter;
      end
      if ($urandom_range(0, 1) == 0) begin
        // The second branch trains a cycle after the first
        pht_update[1] = 0;
        #1;
        if (pht_dropped !== 2'b00) begin
          bad++;
          report_error("counter update dropped");
        end
        @(negedge clk);
        pht_update = 2'b10;
      end
      #1;
      if (pht_dropped !== 2'b00) begin
        bad++;
        report_error("counter update dropped");
      end
      pairs++;
      @(negedge clk);
      pht_update = '0;
      repeat (4) @(negedge clk);
    end

    // Read a row in the cycle in which its training reaches the head of the
    // update queue, which returns the old counter, and in the next cycle,
    // which returns the new one
    for (int i = 0; i < 40; i++) begin
      logic [1:0] old_counter;
      row = $urandom_range(0, PHT_ROWS - 1);
      col[0] = $urandom_range(0, COLS - 1);
      old_counter = model[row][col[0]];
      model[row][col[0]] = ~old_counter;
      @(negedge clk);
      pht_update = 2'b01;
      pht_update_row[0] = row[PHT_ROW_W-1:0];
      pht_update_col[0] = col[0][$clog2(COLS)-1:0];
      pht_update_counter[0] = ~old_counter;
      @(negedge clk);
      pht_update = '0;
      pht_read = 1;
      pht_read_row = row[PHT_ROW_W-1:0];
      @(negedge clk);
      if (pht_read_data[2*col[0]+:2] !== old_counter) begin
        bad++;
        report_error($sformatf(
                     "counter row %0d read beside its write gave %0d, expected %0d",
                     row,
                     pht_read_data[2*col[0]+:2],
                     old_counter
                     ));
      end
      @(negedge clk);
      pht_read = 0;
      if (pht_read_data[2*col[0]+:2] !== ~old_counter) begin
        bad++;
        report_error($sformatf(
                     "counter row %0d read after its write gave %0d, expected %0d",
                     row,
                     pht_read_data[2*col[0]+:2],
                     ~old_counter
                     ));
      end
      repeat (3) @(negedge clk);
    end

    // Read every row back
    for (int r = 0; r < PHT_ROWS; r++) begin
      @(negedge clk);
      pht_read = 1;
      pht_read_row = r[PHT_ROW_W-1:0];
      @(negedge clk);
      pht_read = 0;
      for (int c = 0; c < COLS; c++) begin
        if (pht_read_data[2*c+:2] !== model[r][c]) begin
          bad++;
          report_error($sformatf(
                       "counter row %0d column %0d holds %0d, expected %0d",
                       r,
                       c,
                       pht_read_data[2*c+:2],
                       model[r][c]
                       ));
        end
      end
    end
    $display("[%0d] counters: %0d pairs of branches in one row trained, %0d mismatches", cycle,
             pairs, bad);
    if (bad == 0 && pairs > 0) passed++;
    else failed++;
  endtask

  // -------------------------------------------------------------------------
  // Directed programs of the front-end cases

  function automatic void clear_region(logic [XLEN-1:0] base, int bytes);
    for (logic [XLEN-1:0] a = base; a < base + 64'(bytes); a += 4) begin
      mem.delete(a);
      behaviour.delete(a);
      indirect_target.delete(a);
      other_target.delete(a);
      for (int t = 0; t < NUM_THREADS; t++) thread_behaviour[t].delete(a);
    end
  endfunction

  // Straight blocks of three fillers and a branch that is taken only when
  // forced, then a jump back to the start
  function automatic void build_straight(logic [XLEN-1:0] base, int blocks,
                                         logic [XLEN-1:0] branch_target);
    clear_region(base, 16 * blocks + 16);
    emit_at = base;
    for (int b = 0; b < blocks; b++) begin
      emit_fill(3);
      behaviour[emit_at] = BEH_NEVER;
      emit_branch(1, branch_target, BEH_NEVER);
    end
    emit(enc_jal(0, longint'(base - emit_at)));
  endfunction

  // Twelve taken branches, one a block, then the branch under test, so that
  // both threads reach it with the same history
  function automatic void build_history_loop(logic [XLEN-1:0] base, output logic [XLEN-1:0] test);
    clear_region(base, 16 * 16);
    emit_at = base;
    for (int b = 0; b < GHIST_W; b++) begin
      emit_fill(2);
      emit_branch(0, emit_at + 8, BEH_TAKEN);
      emit_fill(1);
    end
    emit_fill(2);
    test = emit_at;
    emit_branch(0, emit_at + 8, BEH_TAKEN);
    emit_fill(1);
    emit_fill(1);
    emit(enc_jal(0, longint'(base - emit_at)));
  endfunction

  // Move a thread to new code with a drained thread flush
  task automatic move_thread(int t, logic [XLEN-1:0] base);
    pending_base[t] = base;
    pending_base_valid[t] = 1;
    drain[t] = 1;
    wait_drained();
  endtask

  // Wait for sequential requests sent since the thread's last flush
  task automatic wait_outstanding(int t, int count, int limit, output bit reached);
    int guard;
    guard = 0;
    while (model.sequential_since(
        t, last_flush_cycle[t]
    ) < count && guard < limit) begin
      step_cycle();
      guard++;
    end
    reached = model.sequential_since(t, last_flush_cycle[t]) >= count;
  endtask

  // Wait until a thread has no request outstanding
  task automatic wait_thread_idle(int t, int limit);
    int guard;
    guard = 0;
    while (model.thread_outstanding(
        t, 0
    ) > 0 && guard < limit) begin
      step_cycle();
      guard++;
    end
  endtask

  task automatic wait_port_idle(int limit);
    int guard;
    guard = 0;
    while (port_queue.size() > 0 && guard < limit) begin
      step_cycle();
      guard++;
    end
  endtask

  // Requests of a thread sent from a cycle on, as the model logged them
  function automatic void requests_since(int t, longint from, ref request_t found[$]);
    found.delete();
    foreach (model.requests[serial]) begin
      if (model.requests[serial].thread == t && model.requests[serial].sent >= from)
        found.push_back(model.requests[serial]);
    end
  endfunction

  function automatic int count_requests(int t, logic [XLEN-1:0] addr, longint from);
    int n;
    n = 0;
    foreach (model.requests[serial]) begin
      if (model.requests[serial].thread == t && model.requests[serial].addr == addr
          && model.requests[serial].sent >= from)
        n++;
    end
    return n;
  endfunction

  function automatic void clear_address_figures();
    for (int t = 0; t < NUM_THREADS; t++) begin
      resolved_at[t].delete();
      mispredicted_at[t].delete();
      taken_predicted_at[t].delete();
    end
  endfunction

  function automatic int count_at(ref int table_in[logic [XLEN-1:0]], input logic [XLEN-1:0] pc);
    return table_in.exists(pc) ? table_in[pc] : 0;
  endfunction

  // -------------------------------------------------------------------------
  // Front-end cases

  // A miss with three hits behind it: the hits wait in their slots and follow
  // the miss into the queue one block a cycle
  task automatic case_miss_three_hits();
    logic [XLEN-1:0] base;
    request_t found[$];
    request_t miss;
    request_t hits[$];
    longint start;
    bit ok;
    begin_phase("miss with three hits behind");
    set_knobs(100, 0, 70, 100, 60, 0, 0, 0, 0);
    stop_request[1] = 1;
    expect_progress[1] = 0;
    ok = 1;
    for (int round = 0; round < 4; round++) begin
      base = 64'h8010_0000 + 64'(round) * 'h1000;
      build_straight(base, 48, base + 'h800);
      build_straight(base + 'h800, 4, base + 'h800);
      pop_percent = 0;
      block_latency[base+'h10] = 40;
      block_latency[base+'h20] = 3;
      block_latency[base+'h30] = 3;
      block_latency[base+'h40] = 3;
      start = cycle;
      move_thread(0, base);
      run_cycles(80);
      pop_percent = 70;
      run_cycles(60);

      // Find the miss and the three requests after it
      requests_since(0, last_flush_cycle[0] + 1, found);
      hits.delete();
      miss.serial   = 0;
      miss.answered = -1;
      foreach (found[i]) begin
        if (found[i].addr == base + 'h10 && miss.answered < 0) miss = found[i];
        else if (found[i].addr > base + 'h10 && found[i].addr <= base + 'h40 && hits.size() < 3)
          hits.push_back(found[i]);
      end
      if (miss.answered < 0 || hits.size() < 3) begin
        report_error($sformatf("round %0d: miss and three hits not found", round));
        ok = 0;
        continue;
      end
      $display("  round %0d: miss %h answered %0d delivered %0d, hits delivered %0d %0d %0d",
               round, miss.addr, miss.answered, model.requests[miss.serial].delivered,
               model.requests[hits[0].serial].delivered, model.requests[hits[1].serial].delivered,
               model.requests[hits[2].serial].delivered);
      if (model.requests[miss.serial].delivered != miss.answered + 2) begin
        report_error($sformatf(
                     "miss answered in %0d reached the queue in %0d, expected %0d",
                     miss.answered,
                     model.requests[miss.serial].delivered,
                     miss.answered + 2
                     ));
        ok = 0;
      end
      foreach (hits[i]) begin
        if (hits[i].answered >= miss.answered) begin
          report_error($sformatf(
                       "hit %h answered in %0d, not before the miss", hits[i].addr, hits[i].answered
                       ));
          ok = 0;
        end
        if (model.requests[hits[i].serial].delivered
            != model.requests[miss.serial].delivered + i + 1) begin
          report_error($sformatf(
                       "hit %0d behind the miss reached the queue in %0d, expected %0d",
                       i + 1,
                       model.requests[hits[i].serial].delivered,
                       model.requests[miss.serial].delivered + i + 1
                       ));
          ok = 0;
        end
      end
    end
    if (model.max_sequential[0] != SEQUENTIAL_SLOTS) begin
      report_error($sformatf(
                   "at most %0d sequential requests outstanding, expected %0d",
                   model.max_sequential[0],
                   SEQUENTIAL_SLOTS
                   ));
      ok = 0;
    end
    stop_request[1] = 0;
    end_phase("miss with three hits behind", ok);
  endtask

  // Full queue with every sequential request outstanding: nothing is sent
  // without room for a whole block, and every response finds a place
  task automatic case_room_rule();
    logic [XLEN-1:0] base;
    int sent_full;
    bit ok;
    begin_phase("room rule");
    set_knobs(100, 0, 0, 100, 60, 0, 0, 0, 0);
    stop_request[1] = 1;
    expect_progress[1] = 0;
    base = 64'h8014_0000;
    build_straight(base, 48, base + 'h800);
    build_straight(base + 'h800, 4, base + 'h800);
    thread_latency[0] = 40;
    move_thread(0, base);
    run_cycles(250);
    $display("  queue filled to %0d with pops stopped, %0d sequential requests outstanding at most",
             max_count_seen[0], model.max_sequential[0]);
    ok = 1;
    if (max_count_seen[0] < FQ_DEPTH - FETCH_INSTRS || max_count_seen[0] > FQ_DEPTH) begin
      report_error($sformatf(
                   "queue filled to %0d, expected %0d to %0d",
                   max_count_seen[0],
                   FQ_DEPTH - FETCH_INSTRS,
                   FQ_DEPTH
                   ));
      ok = 0;
    end
    if (model.max_sequential[0] != SEQUENTIAL_SLOTS) begin
      report_error("the sequential slots were never all outstanding");
      ok = 0;
    end

    // Hold the full queue and check that nothing more is sent
    sent_full = model.sent[0];
    run_cycles(60);
    if (model.sent[0] != sent_full) begin
      report_error($sformatf("%0d requests sent to a full queue", model.sent[0] - sent_full));
      ok = 0;
    end

    // Drain slowly, then fast, with misses and hits mixed
    pop_percent = 10;
    run_cycles(300);
    thread_latency[0] = 0;
    miss_percent = 50;
    pop_percent = 30;
    run_cycles(600);
    model.check_rooms(1);
    $display("  %0d requests checked against the room rule", model.room_checked);
    if (model.room_checked < 30) begin
      report_error("fewer than 30 requests checked against the room rule");
      ok = 0;
    end
    stop_request[1] = 0;
    end_phase("room rule", ok);
  endtask

  // Branch kill, thread flush and recovery with four requests outstanding
  task automatic case_flush_outstanding();
    logic [XLEN-1:0] base;
    request_t found[$];
    flush_kind_e kinds[3];
    bit reached;
    bit ok;
    int late_answers;
    longint flush_cycle;
    kinds = '{FLUSH_BRANCH, FLUSH_THREAD, FLUSH_RECOVERY};
    begin_phase("flushes with four requests outstanding");
    set_knobs(100, 0, 70, 100, 60, 0, 0, 0, 0);
    model.check_restart_time = 1;
    ok = 1;
    for (int round = 0; round < 6; round++) begin
      flush_kind_e kind;
      kind = kinds[round%3];
      base = 64'h8018_0000 + 64'(round) * 'h1000;
      build_straight(base, 48, base + 'h800);
      build_straight(base + 'h800, 16, base + 'h800);
      exec_percent = 0;
      pending_latency[0] = '{46, 40, 40, 40};
      stop_request[0] = 1;
      wait_thread_idle(0, 100);
      stop_request[0] = 0;
      move_thread(0, base);
      wait_outstanding(0, SEQUENTIAL_SLOTS, 100, reached);
      if (!reached) begin
        report_error($sformatf("round %0d: four requests never outstanding", round));
        ok = 0;
        continue;
      end

      // Kill them: a forced branch, or a flush at the head
      flush_cycle  = cycle;
      exec_percent = 100;
      case (kind)
        FLUSH_BRANCH: force_taken[0] = 1;
        FLUSH_THREAD: begin
          force_thread = 0;
          force_thread_flush = 1;
        end
        default: force_recovery = 1;
      endcase
      for (int i = 0; i < 30 && last_flush_cycle[0] < flush_cycle; i++) step_cycle();
      force_taken[0] = 0;
      if (last_flush_cycle[0] < flush_cycle) begin
        report_error($sformatf("round %0d: no %s", round, kind.name()));
        ok = 0;
      end
      run_cycles(100);

      // The killed hits answered after the kill and nothing of them was queued
      requests_since(0, flush_cycle - 20, found);
      late_answers = 0;
      foreach (found[i]) begin
        if (found[i].sent <= last_flush_cycle[0] && found[i].answered > last_flush_cycle[0]) begin
          late_answers++;
          if (!found[i].dead) begin
            report_error($sformatf("request %h killed by the %s is live", found[i].addr, kind.name()
                         ));
            ok = 0;
          end
        end
      end
      $display("  %s in cycle %0d: %0d killed requests answered after it", kind.name(),
               last_flush_cycle[0], late_answers);
      if (late_answers < SEQUENTIAL_SLOTS) begin
        report_error($sformatf(
                     "round %0d: only %0d killed requests answered after the %s",
                     round,
                     late_answers,
                     kind.name()
                     ));
        ok = 0;
      end
    end
    $display("  restarts: %0d and %0d, worst %0d cycles, slot %0d taken %0d times, slot %0d %0d",
             model.restarts[0], model.restarts[1], model.restart_worst, RESTART_SLOT,
             model.restart_slot_uses[RESTART_SLOT], RECOVERY_SLOT,
             model.restart_slot_uses[RECOVERY_SLOT]);
    model.check_restart_time = 0;
    end_phase("flushes with four requests outstanding", ok);
  endtask

  // A stalled port holds its request through a flush, and the restart
  // follows once the killed request is taken
  task automatic case_held_request();
    logic [XLEN-1:0] base;
    bit ok;
    int guard;
    longint taken_cycle;
    begin_phase("held request");
    set_knobs(100, 0, 70, 100, 60, 0, 0, 0, 0);
    model.check_restart_time = 1;
    ok = 1;
    stop_request[1] = 1;
    expect_progress[1] = 0;
    base = 64'h8020_0000;
    build_straight(base, 48, base + 'h800);
    build_straight(base + 'h800, 16, base + 'h800);
    move_thread(0, base);
    for (int round = 0; round < 6; round++) begin
      run_cycles(20 + round);

      // Stall the port with a request of thread 0 in the register
      hold_ready = 1;
      guard = 0;
      do begin
        step_cycle();
        guard++;
      end while (!(port_log[cycle].valid && int'(port_log[cycle].id[IFETCH_SLOT_W]) == 0) &&
                 guard < 50);
      run_cycles(3);
      if (round % 2 == 0) begin
        force_thread = 0;
        force_thread_flush = 1;
      end else begin
        force_recovery = 1;
      end
      run_cycles(10);
      hold_ready  = 0;

      // The held request leaves first, the restart in the next cycle
      taken_cycle = -1;
      for (int i = 0; i < 4; i++) begin
        step_cycle();
        if (port_log[cycle].valid && port_log[cycle].ready && taken_cycle < 0) taken_cycle = cycle;
      end
      if (taken_cycle < 0 || !port_log[taken_cycle+1].valid
          || (port_log[taken_cycle+1].addr != (last_kill_target[0] & BLOCK_MASK))) begin
        report_error($sformatf(
                     "round %0d: restart not on the port in the cycle after the held request", round
                     ));
        ok = 0;
      end else if (int'(port_log[taken_cycle+1].id[IFETCH_SLOT_W-1:0]) != RESTART_SLOT) begin
        report_error(
            $sformatf(
            "round %0d: restart took slot %0d", round, port_log[taken_cycle+1].id[IFETCH_SLOT_W-1:0]
            ));
        ok = 0;
      end
      run_cycles(60);
    end
    $display("  %0d cycles held, %0d killed requests sent from the held register",
             model.held_cycles, model.held_killed_sent);
    if (model.held_killed_sent < 6) begin
      report_error("fewer than six killed requests left the held register");
      ok = 0;
    end
    stop_request[1] = 0;
    model.check_restart_time = 0;
    end_phase("held request", ok);
  endtask

  // ICOUNT choice of the request stage. Both threads run straight code that
  // always hits, and the port takes a request in about a third of the cycles,
  // so both threads always have a block to send.
  task automatic case_icount();
    int shares[3];
    int low[3][NUM_THREADS];
    bit ok;
    begin_phase("icount choice");
    set_knobs(20, 0, 100, 100, 100, 0, 0, 0, 0);
    build_straight(64'h8040_0000, 48, 64'h8040_0800);
    build_straight(64'h8040_0800, 4, 64'h8040_0800);
    build_straight(64'h8041_0000, 48, 64'h8041_0800);
    build_straight(64'h8041_0800, 4, 64'h8041_0800);
    move_thread(0, 64'h8040_0000);
    move_thread(1, 64'h8041_0000);
    thread_latency = '{3, 3};
    fixed_icount = 1;
    low = '{'{2, 30}, '{30, 2}, '{10, 10}};
    ok = 1;
    for (int round = 0; round < 3; round++) begin
      icount_fixed[0] = ICOUNT_W'(low[round][0]);
      icount_fixed[1] = ICOUNT_W'(low[round][1]);
      run_cycles(100);
      model.sent[0] = 0;
      model.sent[1] = 0;
      run_cycles(1200);
      shares[round] = (100 * model.sent[0]) / (model.sent[0] + model.sent[1] + 1);
      $display("  counts %0d and %0d: thread 0 sent %0d, thread 1 sent %0d (%0d%% thread 0)",
               low[round][0], low[round][1], model.sent[0], model.sent[1], shares[round]);
    end
    if (shares[0] < 90) begin
      report_error("thread 0 with the smaller count sent less than 90% of the requests");
      ok = 0;
    end
    if (shares[1] > 10) begin
      report_error("thread 1 with the smaller count sent less than 90% of the requests");
      ok = 0;
    end
    if (shares[2] < 40 || shares[2] > 60) begin
      report_error("equal counts did not share the port");
      ok = 0;
    end
    fixed_icount   = 0;
    thread_latency = '{0, 0};
    move_thread(0, program_base[0]);
    move_thread(1, program_base[1]);
    end_phase("icount choice", ok);
  endtask

  // A loop of blocks that each hold one jal to the next block, so that every
  // target-queue entry holds one instruction
  function automatic void build_jump_chain(logic [XLEN-1:0] base, int blocks);
    clear_region(base, 16 * blocks);
    emit_at = base;
    for (int b = 0; b < blocks; b++) begin
      emit(enc_jal(0, b == blocks - 1 ? -longint'(16 * b) : 16));
      emit_fill(3);
    end
  endfunction

  // Predictor choice between two threads that get a target-queue entry back
  // in the same cycle. Retirement is held until both target queues are full
  // and every block is requested, delivered and popped. One instruction of
  // each thread then retires in one cycle, which frees one entry per thread,
  // so the predictor chooses with neither thread in fetch 2 and the request
  // stage holding nothing else. The first request after the retirement shows
  // the predictor's first choice. Ties are only made in these rounds, so
  // consecutive tie rounds must alternate.
  task automatic case_predictor_choice();
    localparam int unsigned CHOICE_ROUNDS = 60;
    localparam int unsigned IDLE_CYCLES = 6;
    int kinds[$];
    int first_thread;
    int second_thread;
    int last_tie_winner;
    int tie_wins[NUM_THREADS];
    int checked[3];
    int skipped;
    int idle;
    int guard;
    int rob_size[NUM_THREADS];
    longint retire_cycle;
    int low;
    int high;
    bit ok;
    begin_phase("predictor choice");
    set_knobs(100, 0, 100, 100, 100, 0, 0, 0, 0);
    build_jump_chain(64'h8044_0000, 16);
    build_jump_chain(64'h8044_0800, 16);
    move_thread(0, 64'h8044_0000);
    move_thread(1, 64'h8044_0800);
    thread_latency = '{2, 2};
    fixed_icount   = 1;
    icount_fixed   = '0;

    // Train the jumps, so that no predecode redirect falls into a round
    run_cycles(300);

    // Round kinds: 0 thread 0 lower, 1 thread 1 lower, 2 equal counts
    for (int round = 0; round < CHOICE_ROUNDS; round++) kinds.push_back(round % 3);
    kinds.shuffle();
    last_tie_winner = -1;
    tie_wins = '{default: 0};
    checked = '{default: 0};
    skipped = 0;
    ok = 1;
    foreach (kinds[round]) begin
      // Hold retirement until both target queues are full and the port idle
      retire_percent = 0;
      low = $urandom_range(0, 30);
      high = low + $urandom_range(1, 8);
      case (kinds[round])
        0: icount_fixed = {ICOUNT_W'(high), ICOUNT_W'(low)};
        1: icount_fixed = {ICOUNT_W'(low), ICOUNT_W'(high)};
        default: icount_fixed = {ICOUNT_W'(low), ICOUNT_W'(low)};
      endcase
      idle = 0;
      guard = 0;
      rob_size = '{-1, -1};
      while (idle < IDLE_CYCLES && guard < 300) begin
        step_cycle();
        guard++;
        if (port_queue.size() == 0 && !port_log[cycle].valid && fq_count[0] == 0
            && fq_count[1] == 0 && rob[0].size() == rob_size[0] && rob[1].size() == rob_size[1]
            && rob[0].size() > 0 && rob[1].size() > 0 && rob[0][0].executed && rob[1][0].executed)
          idle++;
        else idle = 0;
        rob_size = '{rob[0].size(), rob[1].size()};
      end
      if (idle < IDLE_CYCLES) begin
        skipped++;
        retire_percent = 100;
        run_cycles(20);
        continue;
      end

      // Retire one instruction of each thread and find the next two requests
      retire_together = 1;
      retire_cycle = cycle + 1;
      first_thread = -1;
      second_thread = -1;
      for (int i = 0; i < 12; i++) begin
        step_cycle();
        if (port_log[cycle].valid && port_log[cycle].ready) begin
          if (first_thread < 0) first_thread = int'(port_log[cycle].id[IFETCH_SLOT_W]);
          else if (second_thread < 0) second_thread = int'(port_log[cycle].id[IFETCH_SLOT_W]);
        end
      end
      if ($test$plusargs("DEBUG"))
        $display(
            "[%0d] choice round %0d: counts %0d and %0d, first thread %0d, second %0d",
            retire_cycle,
            round,
            icount_fixed[0],
            icount_fixed[1],
            first_thread,
            second_thread
        );
      checked[kinds[round]]++;

      // Check the first choice against the counts and the tie before
      if (first_thread < 0 || second_thread < 0 || first_thread == second_thread) begin
        report_error(
            $sformatf(
            "retirement in cycle %0d: not one request per thread within 12 cycles", retire_cycle));
        ok = 0;
      end else if (kinds[round] < 2) begin
        if (first_thread != kinds[round]) begin
          report_error($sformatf(
                       "retirement in cycle %0d: counts %0d and %0d, thread %0d predicted first",
                       retire_cycle,
                       icount_fixed[0],
                       icount_fixed[1],
                       first_thread
                       ));
          ok = 0;
        end
      end else begin
        if (first_thread == last_tie_winner) begin
          report_error($sformatf(
                       "retirement in cycle %0d: tie at %0d won by thread %0d, as the tie before",
                       retire_cycle,
                       low,
                       first_thread
                       ));
          ok = 0;
        end
        last_tie_winner = first_thread;
        tie_wins[first_thread]++;
      end
    end
    $display("  %0d and %0d rounds with unequal counts, %0d ties (thread 0 won %0d), %0d skipped",
             checked[0], checked[1], checked[2], tie_wins[0], skipped);
    if (skipped > CHOICE_ROUNDS / 10) begin
      report_error($sformatf("%0d rounds never reached full target queues", skipped));
      ok = 0;
    end
    retire_percent = 100;
    fixed_icount   = 0;
    thread_latency = '{0, 0};
    move_thread(0, program_base[0]);
    move_thread(1, program_base[1]);
    end_phase("predictor choice", ok);
  endtask

  // A jal that the BTB does not know, in a hit behind an outstanding miss:
  // its predecode redirect waits for the delivery of its block
  task automatic case_predecode_behind_miss();
    logic [XLEN-1:0] base;
    logic [XLEN-1:0] jump_pc;
    logic [XLEN-1:0] target;
    request_t found[$];
    request_t miss;
    request_t redirect;
    longint start;
    bit ok;
    begin_phase("predecode redirect behind a miss");
    set_knobs(100, 0, 70, 100, 60, 0, 0, 0, 0);
    stop_request[1] = 1;
    expect_progress[1] = 0;
    ok = 1;
    for (int round = 0; round < 4; round++) begin
      base   = 64'h8028_0000 + 64'(round) * 'h1000;
      target = base + 'h600;
      build_straight(base, 48, base + 'h800);
      build_straight(target, 16, base + 'h800);
      build_straight(base + 'h800, 4, base + 'h800);

      // Put the jal in the second block behind the restart block
      jump_pc = base + 'h24;
      behaviour.delete(jump_pc);
      mem[jump_pc] = enc_jal(0, longint'(target - jump_pc));
      block_latency[base+'h10] = 40;
      block_latency[base+'h20] = 3;
      block_latency[base+'h30] = 3;
      block_latency[base+'h40] = 3;
      start = cycle;
      move_thread(0, base);
      run_cycles(120);

      requests_since(0, start, found);
      miss.answered = -1;
      redirect.sent = -1;
      foreach (found[i]) begin
        if (found[i].addr == base + 'h10 && miss.answered < 0) miss = found[i];
        if (found[i].addr == target && redirect.sent < 0) redirect = found[i];
      end
      if (miss.answered < 0 || redirect.sent < 0) begin
        report_error($sformatf("round %0d: miss or redirect request not found", round));
        ok = 0;
        continue;
      end
      $display(
          "  round %0d: miss answered in %0d, redirect request to %h sent in %0d with slot %0d",
          round, miss.answered, target, redirect.sent, id_slot(redirect.id));
      if (redirect.sent <= miss.answered) begin
        report_error("predecode redirect acted before the older miss was delivered");
        ok = 0;
      end
      if (id_slot(redirect.id) >= RESTART_SLOT) begin
        report_error("predecode redirect took a restart slot");
        ok = 0;
      end
      if (count_at(taken_predicted_at[0], jump_pc) == 0) begin
        report_error("the jal never reached the queue as a taken transfer");
        ok = 0;
      end
    end
    stop_request[1] = 0;
    end_phase("predecode redirect behind a miss", ok);
  endtask

  // Refill after a branch kill: the redirect block at once, the guessed block
  // a cycle later, and the guess killed when the redirect block exits taken
  task automatic case_refill();
    logic [XLEN-1:0] base;
    logic [XLEN-1:0] target;
    logic [XLEN-1:0] jump_target;
    request_t found[$];
    longint kill;
    int measured[2];
    int late[2];
    int target_on_time;
    bit ok;
    begin_phase("refill after a redirect");
    set_knobs(100, 0, 100, 100, 80, 0, 0, 0, 0);
    stop_request[1] = 1;
    expect_progress[1] = 0;
    thread_latency[0] = 1;
    ok = 1;
    measured = '{0, 0};
    late = '{0, 0};
    target_on_time = 0;
    for (int round = 0; round < 12; round++) begin
      bit exits;
      exits = round >= 6;
      base = 64'h8030_0000 + 64'(exits) * 'h1000;
      target = base + 'h800;
      jump_target = base + 'h900;
      if (round % 6 == 0) begin
        build_straight(base, 48, target);
        build_straight(target, 8, target);
        build_straight(jump_target, 8, target);
        mem[target+'h70] = enc_jal(0, longint'(base - (target + 'h70)));
        mem[jump_target+'h70] = enc_jal(0, longint'(base - (jump_target + 'h70)));
        if (exits) mem[target+4] = enc_jal(0, longint'(jump_target - (target + 4)));
        move_thread(0, base);
      end
      run_cycles(30);
      force_taken[0] = 1;
      forced_kill_cycle[0] = -1;
      for (int i = 0; i < 40 && forced_kill_cycle[0] < 0; i++) step_cycle();
      force_taken[0] = 0;
      kill = forced_kill_cycle[0];
      run_cycles(40);
      if (kill < 0) begin
        report_error($sformatf("round %0d: the forced branch gave no kill", round));
        ok = 0;
        continue;
      end

      // The first round of each program teaches the BTB the jal
      if (round % 6 == 0) continue;
      if (!port_log[kill+1].valid || port_log[kill+1].addr != target || id_slot(
              port_log[kill+1].id
          ) >= RESTART_SLOT) begin
        report_error(
            $sformatf(
            "round %0d: redirect request not on the port in the cycle after the kill", round));
        ok = 0;
      end
      if (!port_log[kill+2].valid || port_log[kill+2].addr != target + 'h10) begin
        report_error($sformatf(
                     "round %0d: guessed block not on the port two cycles after the kill", round));
        ok = 0;
      end
      requests_since(0, kill + 1, found);
      foreach (found[i]) begin
        if (found[i].addr == target && found[i].sent == kill + 1) begin
          // Four cycles is the earliest. A predictor cycle taken by a queued
          // update can add one, so a late round is counted, not failed.
          if (found[i].delivered < kill + 4) begin
            report_error($sformatf(
                         "round %0d: redirect block queued %0d cycles after the kill, before the earliest 4",
                         round,
                         found[i].delivered - kill
                         ));
            ok = 0;
          end else if (found[i].delivered == kill + 4) begin
            measured[exits]++;
          end else begin
            late[exits]++;
            $display("  round %0d: redirect block queued %0d cycles after the kill", round,
                     found[i].delivered - kill);
          end
        end
        if (found[i].addr == target + 'h10 && found[i].sent == kill + 2
            && found[i].dead != exits) begin
          report_error($sformatf(
                       "round %0d: guessed block %s",
                       round,
                       exits ? "live behind a taken exit" : "killed without a taken exit"
                       ));
          ok = 0;
        end
      end
      if (exits) begin
        for (int c = 1; c < 6; c++) begin
          if (port_log[kill+c].valid && port_log[kill+c].addr == jump_target) begin
            report_error($sformatf(
                         "round %0d: jal target on the port %0d cycles after the kill, before its prediction",
                         round,
                         c
                         ));
            ok = 0;
          end
        end
        if (port_log[kill+6].valid && port_log[kill+6].addr == jump_target) target_on_time++;
      end
    end
    $display(
        "  redirect block in the queue 4 cycles after the kill in %0d and %0d rounds, later in %0d and %0d (falling through, exiting taken)",
        measured[0], measured[1], late[0], late[1]);
    $display("  jal target on the port 6 cycles after the kill in %0d of 5 rounds", target_on_time);
    if (measured[0] < 3 || measured[1] < 3 || target_on_time < 3) begin
      report_error("the refill missed the stated timing in most rounds");
      ok = 0;
    end
    thread_latency[0] = 0;
    stop_request[1]   = 0;
    end_phase("refill after a redirect", ok);
  endtask

  // Switch both threads to a configuration as the switch sequencer does:
  // fetch stops, every fetched instruction resolves, both threads are
  // flushed, and training of the old configuration is written before the
  // new one takes effect
  task automatic switch_config(config_e next);
    logic [NUM_THREADS-1:0] stopped;
    stopped = stop_request;
    stop_request = '1;
    run_cycles(60);
    drain[0] = 1;
    drain[1] = 1;
    wait_drained();
    run_cycles(40);
    cfg_next = next;
    run_cycles(2);
    stop_request = stopped;
  endtask

  // Run one thread alone on the history loop with the given test outcome
  task automatic run_on(int t, logic [XLEN-1:0] park_base, logic [XLEN-1:0] base,
                        behaviour_e outcome);
    logic [XLEN-1:0] test;
    test = base + 16 * GHIST_W + 8;
    stop_request[1-t] = 1;
    move_thread(1 - t, park_base);
    thread_behaviour[t][test] = outcome;
    stop_request[t] = 0;
    move_thread(t, base);
    clear_address_figures();
    run_cycles(1200);
  endtask

  // Redundant mode trains from thread 0 alone
  task automatic case_redundant_training();
    logic [XLEN-1:0] first_base;
    logic [XLEN-1:0] test_first;
    logic [XLEN-1:0] park_base;
    int resolved;
    int mispredicted;
    int behind_jal;
    int behind_jal_t1;
    int resolved_t1;
    longint start;
    logic [XLEN-1:0] after_jal;
    bit ok;
    begin_phase("redundant training");
    set_knobs(100, 0, 80, 100, 80, 0, 0, 0, 0);
    ok = 1;
    first_base = 64'h8038_0000;
    park_base = 64'h803a_0000;
    build_history_loop(first_base, test_first);
    after_jal = first_base + 16 * (GHIST_W + 2);
    build_straight(park_base, 16, park_base);
    switch_config(CFG_REDUNDANT);

    // Thread 1 alone: its taken branches never enter the BTB, and neither
    // does its loop's jal, so the block behind the jal is requested on every
    // pass and killed by the predecode redirect
    stop_request[0] = 1;
    move_thread(1, first_base);
    clear_address_figures();
    start = cycle;
    run_cycles(1200);
    resolved   = count_at(resolved_at[1], test_first);
    behind_jal = count_requests(1, after_jal, start);
    $display(
        "  thread 1 alone: %0d resolutions of the test branch, %0d predicted taken, %0d requests behind the jal",
        resolved, count_at(taken_predicted_at[1], test_first), behind_jal);
    if (2 * behind_jal < resolved) begin
      report_error("thread 1's predecode correction of its jal wrote the BTB");
      ok = 0;
    end
    behind_jal_t1 = behind_jal;
    resolved_t1   = resolved;
    if (resolved < 5) begin
      report_error("thread 1 resolved the test branch fewer than five times");
      ok = 0;
    end
    if (count_at(
            taken_predicted_at[1], test_first
        ) != 0 || count_at(
            taken_predicted_at[1], first_base + 8
        ) != 0) begin
      report_error("thread 1's resolutions in redundant mode wrote the BTB");
      ok = 0;
    end

    // Thread 0 alone on the same code: it trains
    stop_request[1] = 1;
    move_thread(1, park_base);
    stop_request[0] = 0;
    move_thread(0, first_base);
    clear_address_figures();
    start = cycle;
    run_cycles(1200);
    behind_jal = count_requests(0, after_jal, start);
    $display("  thread 0 alone: %0d resolutions, %0d predicted taken, %0d requests behind the jal",
             count_at(resolved_at[0], test_first), count_at(taken_predicted_at[0], test_first),
             behind_jal);
    if (count_at(taken_predicted_at[0], test_first) == 0) begin
      report_error("thread 0's resolutions in redundant mode did not train the BTB");
      ok = 0;
    end
    // Guesses after thread 0's early mispredicts still fetch that block, so
    // compare its rate per pass with thread 1's
    if (2 * behind_jal * resolved_t1 >= behind_jal_t1 * count_at(resolved_at[0], test_first)) begin
      report_error("thread 0's predecode correction of its jal did not write the BTB");
      ok = 0;
    end

    // Thread 1 resolves the test branch against the trained counter
    run_on(1, park_base, first_base, BEH_NEVER);
    $display("  thread 1 against the trained counter: %0d resolutions, %0d mispredicted", count_at(
             resolved_at[1], test_first), count_at(mispredicted_at[1], test_first));
    if (count_at(resolved_at[1], test_first) < 5) begin
      report_error("thread 1 resolved the test branch fewer than five times");
      ok = 0;
    end

    // Thread 0 back on the trained outcome finds the counter as it left it.
    // Its history at the test branch is the one it trained with, so a
    // counter that thread 1 moved shows as a mispredict here.
    run_on(0, park_base, first_base, BEH_TAKEN);
    resolved = count_at(resolved_at[0], test_first);
    mispredicted = count_at(mispredicted_at[0], test_first);
    $display("  thread 0 back on the trained outcome: %0d resolutions, %0d mispredicted", resolved,
             mispredicted);
    if (resolved < 5 || mispredicted != 0) begin
      report_error("thread 1's resolutions in redundant mode moved a counter");
      ok = 0;
    end

    // The same sequence with thread 0 in place of thread 1 moves it
    run_on(0, park_base, first_base, BEH_NEVER);
    run_on(0, park_base, first_base, BEH_TAKEN);
    resolved = count_at(resolved_at[0], test_first);
    mispredicted = count_at(mispredicted_at[0], test_first);
    $display("  thread 0 after its own opposite outcomes: %0d resolutions, %0d mispredicted",
             resolved, mispredicted);
    if (resolved < 5 || mispredicted == 0) begin
      report_error("thread 0's resolutions in redundant mode did not move the counter");
      ok = 0;
    end

    thread_behaviour[0].delete();
    thread_behaviour[1].delete();
    stop_request = '0;
    switch_config(CFG_SPLIT_BOTH);
    pending_base[0] = 64'h0000_0000_8000_0000;
    pending_base[1] = 64'h0000_0000_9000_0800;
    program_base[0] = pending_base[0];
    program_base[1] = pending_base[1];
    build_program(0, program_base[0]);
    build_program(1, program_base[1]);
    move_thread(0, pending_base[0]);
    move_thread(1, pending_base[1]);
    end_phase("redundant training", ok);
  endtask

  // Refetch and interrupt restarts of a thread still missing when a recovery
  // comes: the recovery's restart leaves at once with its own identifier
  task automatic case_restart_identifiers();
    request_t found[$];
    longint recovery;
    int recovery_slot_uses;
    bit ok;
    begin_phase("recovery behind refetch and interrupt restarts");
    set_knobs(100, 5, 70, 60, 60, 0, 0, 0, 0);
    model.check_restart_time = 1;
    ok = 1;
    for (int round = 0; round < 8; round++) begin
      int t;
      t = round % 2;
      if (round == 4) switch_config(CFG_REDUNDANT);
      wait_port_idle(200);
      run_cycles(30);
      thread_latency[t] = LONGEST_ANSWER;
      force_thread = t;
      force_thread_flush = 1;
      run_cycles(4);
      force_thread = t;
      force_thread_flush = 1;
      run_cycles(4);
      recovery_slot_uses = model.restart_slot_uses[RECOVERY_SLOT];
      force_recovery = 1;
      step_cycle();
      recovery = cycle;
      thread_latency[t] = 0;
      run_cycles(RESTART_CYCLES + 2);
      if (!model.slot_busy(
              t, RESTART_SLOT
          ) || model.restart_slot_uses[RECOVERY_SLOT] != recovery_slot_uses + 1) begin
        report_error(
            $sformatf(
            "round %0d: thread %0d recovery restart did not take slot %0d", round, t, RECOVERY_SLOT
            ));
        ok = 0;
      end
      requests_since(t, recovery - 8, found);
      foreach (found[i]) begin
        if (found[i].sent > recovery && id_slot(
                found[i].id
            ) == RECOVERY_SLOT && found[i].sent > recovery + RESTART_CYCLES) begin
          report_error($sformatf(
                       "round %0d: recovery restart sent %0d cycles after the broadcast",
                       round,
                       found[i].sent - recovery
                       ));
          ok = 0;
        end
      end
      run_cycles(120);
    end
    switch_config(CFG_SPLIT_BOTH);
    $display("  slot %0d taken %0d times, worst restart %0d cycles", RECOVERY_SLOT,
             model.restart_slot_uses[RECOVERY_SLOT], model.restart_worst);
    model.check_restart_time = 0;
    end_phase("recovery behind refetch and interrupt restarts", ok);
  endtask

  // Random traffic with a slow and reordering memory, and resets in it
  task automatic case_random();
    bit ok;
    begin_phase("random traffic");
    latency_mode = LATENCY_SPREAD;
    model.check_restart_time = 1;
    ok = 1;
    for (int round = 0; round < 4; round++) begin
      set_knobs(70, 30, 70, 60, 60, 30, 8, 3, 10);
      run_cycles(1500);
      set_knobs(70, 30, 70, 60, 60, 0, 0, 0, 0);
      release_stops = 1;
      if (round == 3) begin
        wait_drained();
        break;
      end
      $display("  reset with %0d requests outstanding", port_queue.size());
      apply_reset(2 + round);
      run_cycles(10);
      if (accepted_since_reset == 0) begin
        report_error("no request accepted in the first ten cycles after reset");
        ok = 0;
      end else begin
        $display("  first request after reset accepted in cycle %0d after it",
                 first_request_after_reset);
      end
    end
    model.check_rooms(1);
    $display("  %0d responses out of order, %0d killed answers, %0d rooms checked",
             model.answered_out_of_order, model.answered_dead, model.room_checked);
    latency_mode = LATENCY_HIT_MISS;
    model.check_restart_time = 0;
    if (model.answered_out_of_order <= 20) begin
      report_error("20 or fewer responses out of order");
      ok = 0;
    end
    end_phase("random traffic", ok);
  endtask

  // -------------------------------------------------------------------------
  // Phases

  initial begin
    int seed;
    bit ok;
    rst_n = 1'b1;
    #1;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fetch: seed %0d", seed);
    model = new();
    engine_on = 0;
    latency_mode = LATENCY_HIT_MISS;
    thread_latency = '{default: 0};
    fixed_icount = 0;
    hold_ready = 0;
    force_now = 0;
    reset_end_cycle = -1;
    forced_kill_cycle = '{default: -1};
    last_flush_cycle = '{default: -1};
    cycle = 0;
    quiet_until = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    ckpt_counter = 0;
    cfg = CFG_SPLIT_BOTH;
    cfg_next = CFG_SPLIT_BOTH;
    release_stops = 0;
    fetch_stop = '0;
    stop_request = '0;
    icount = '0;
    flush = '0;
    resolve = '0;
    retire = '0;
    fq_pop = '0;
    req_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp_data = '0;
    rsp_error = 1'b0;
    check_restart = 0;
    model.check_restart_time = 0;
    parked_check = 0;
    swap_targets = 0;
    flush_delay = 1;
    miss_thread_percent = '{default: 0};
    clear_next = '{default: 0};
    parked_requests = 0;
    first_blocks_checked = 0;
    first_blocks_bounded = 0;
    first_block_worst = 0;
    ram_done = 0;
    counters_done = 0;
    program_base[0] = 64'h0000_0000_8000_0000;
    program_base[1] = 64'h0000_0000_9000_0800;
    boot_addr[0] = program_base[0];
    boot_addr[1] = program_base[1];
    build_program(0, program_base[0]);
    build_program(1, program_base[1]);
    set_knobs(85, 5, 70, 60, 60, 0, 0, 0, 0);
    engine_on = 1;
    apply_reset(4);
    fork
      begin
        test_ram();
        ram_done = 1;
      end
      begin
        test_counters();
        counters_done = 1;
      end
    join_none

    // Prediction after training: BTB hits, gshare and the return stack
    begin_phase("training");
    run_cycles(2500);
    clear_stats();
    run_cycles(2500);
    ok = 1;
`ifdef BSM_SMALL
    $display("  accuracy checks skipped, they need the full-size predictor");
`else
    $display("  resolved %0d branches, %0d returns, %0d calls, %0d indirect", kind_count(
             count_resolved, CTRL_BRANCH), kind_count(count_resolved, CTRL_RETURN), kind_count(
             count_resolved, CTRL_CALL), kind_count(count_resolved, CTRL_INDIRECT));
    $display("  mispredicted %0d branches (alternating %0d of %0d), %0d returns, %0d calls",
             kind_count(count_mispredict, CTRL_BRANCH), alt_mispredict, alt_resolved, kind_count(
             count_mispredict, CTRL_RETURN), kind_count(count_mispredict, CTRL_CALL));
    if (kind_count(count_mispredict, CTRL_RETURN) != 0) begin
      report_error("returns mispredicted after training");
      ok = 0;
    end
    if (kind_count(
            count_mispredict, CTRL_CALL
        ) != 0 || kind_count(
            count_mispredict, CTRL_INDIRECT
        ) != 0) begin
      report_error("fixed indirect targets mispredicted after training");
      ok = 0;
    end
    // The hashed branch puts noise into the history, so allow one miss in five
    if (alt_resolved == 0 || alt_mispredict * 5 > alt_resolved) begin
      report_error("alternating branch not learned by gshare");
      ok = 0;
    end
    if (kind_count(
            count_mispredict, CTRL_BRANCH
        ) * 4 > kind_count(
            count_resolved, CTRL_BRANCH
        )) begin
      report_error("branch accuracy below 75% after training");
      ok = 0;
    end
`endif
    end_phase("training", ok);

    // Thread and recovery flushes with a missing fetch memory
    begin_phase("flushes");
    set_knobs(90, 60, 70, 60, 60, 40, 30, 0, 0);
    check_restart = 1;
    model.check_restart_time = 1;
    run_cycles(4000);
    set_knobs(90, 60, 70, 60, 60, 0, 0, 0, 0);
    wait_drained();
    check_restart = 0;
    model.check_restart_time = 0;
    $display("  %0d restarts measured, worst %0d cycles to the request", restarts_measured,
             restart_worst);
    $display("  %0d responses out of order, at most %0d requests outstanding", out_of_order,
             max_outstanding);
    end_phase("flushes",
              thread_flushes > 3 && recovery_flushes > 0 && branch_flushes > 20
                         && restarts_measured > 0 && out_of_order > 20);

    // Recovery while both sequential requests of a thread miss. The restart
    // request of every thread must still leave at once.
    begin_phase("recovery with two misses");
    set_knobs(90, 0, 70, 60, 60, 0, 0, 0, 0);
    check_restart = 1;
    model.check_restart_time = 1;
    ok = 1;
    for (int i = 0; i < 16; i++) begin
      int t;
      int guard;
      t = i % 2;
      miss_thread_percent[t] = 100;
      run_cycles(40);
      guard = 0;
      while (!two_missing(
          t
      ) && guard < 200) begin
        step_cycle();
        guard++;
      end
      if (!two_missing(t)) begin
        report_error($sformatf("thread %0d never had two requests missing", t));
        ok = 0;
      end
      force_recovery = 1;
      miss_thread_percent[t] = 0;
      run_cycles(RESTART_WINDOW);
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (restart_pending[u]) begin
          report_error($sformatf("thread %0d restart request not sent", u));
          restart_pending[u] = 0;
          ok = 0;
        end
      end
      run_cycles(60);
    end
    check_restart = 0;
    model.check_restart_time = 0;
    $display("  %0d recoveries, %0d restarts measured, worst %0d cycles to the request",
             forced_recoveries, restarts_measured, restart_worst);
    end_phase("recovery with two misses", ok && forced_recoveries == 16 && restarts_measured >= 24);

    // A thread flush and then a recovery before any answer. The thread flush's
    // restart holds slot 2 on a miss, and the recovery's restart of that thread
    // must take slot 3 within the bound.
    begin_phase("recovery behind a thread flush");
    set_knobs(90, 0, 70, 60, 60, 0, 0, 0, 0);
    check_restart = 1;
    model.check_restart_time = 1;
    ok = 1;

    // Add up to four rounds when a restart slot still held a miss at a flush,
    // so that restart went unmeasured, until 24 restarts are measured
    for (int i = 0; (i < 8) || ((i < 12) && (restarts_measured < 24)); i++) begin
      int t;
      int guard;
      t = i % 2;
      miss_thread_percent[t] = 100;
      run_cycles(40);
      guard = 0;
      while (!two_missing(
          t
      ) && guard < 200) begin
        step_cycle();
        guard++;
      end
      force_thread = t;
      force_thread_flush = 1;
      guard = 0;
      while (!slot_missing(
          t, RESTART_SLOT
      ) && guard < 40) begin
        step_cycle();
        guard++;
      end
      if (!slot_missing(t, RESTART_SLOT)) begin
        report_error($sformatf("thread %0d thread-flush restart not missing in slot 2", t));
        ok = 0;
      end
      force_recovery = 1;
      miss_thread_percent[t] = 0;
      run_cycles(RESTART_WINDOW);
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (restart_pending[u]) begin
          report_error($sformatf("thread %0d recovery restart request not sent", u));
          restart_pending[u] = 0;
          ok = 0;
        end
      end
      run_cycles(60);
    end
    check_restart = 0;
    model.check_restart_time = 0;
    $display("  %0d restarts measured, worst %0d cycles to the request", restarts_measured,
             restart_worst);
    end_phase("recovery behind a thread flush", ok && restarts_measured >= 24);

    // Thread flushes with and without the predictor clear of a mode switch
    begin_phase("predictor clear");
    set_knobs(85, 5, 70, 60, 60, 0, 0, 0, 0);
    ok = 1;
    for (int i = 0; i < 12; i++) begin
      int t;
      logic [GHIST_W-1:0] history;
      logic [RAS_PTR_W-1:0] ras;
      t = i % 2;
      clear_next[t] = (i % 4) >= 2;
      run_cycles(150);

      // Hold resolutions before the flush. The cycle in which a branch kill
      // restores the history is not specified, so no kill may be on its way
      // when the history is sampled.
      exec_percent = 0;
      run_cycles(8);
      drain[t] = 1;
      while (drain[t]) begin
        step_cycle();
        history = u_dut.ghist_q[t];
        ras = u_dut.ras_ptr[t];
      end
      exec_percent = 60;
      run_cycles(2);
      if (clear_next[t] && (u_dut.ghist_q[t] !== '0 || u_dut.ras_ptr[t] !== '0)) begin
        report_error($sformatf(
                     "thread %0d history %h and return stack %0d after a clear",
                     t,
                     u_dut.ghist_q[t],
                     u_dut.ras_ptr[t]
                     ));
        ok = 0;
      end
      if (!clear_next[t] && (u_dut.ghist_q[t] !== history || u_dut.ras_ptr[t] !== ras)) begin
        report_error(
            $sformatf(
            "thread %0d history %h changed to %h by a thread flush", t, history, u_dut.ghist_q[t]));
        ok = 0;
      end
      clear_next[t] = 0;
    end
    end_phase("predictor clear", ok);

    // Branch kills in the cycle of their resolution, as from a combinational arbiter
    begin_phase("same-cycle kills");
    set_knobs(85, 10, 70, 60, 60, 10, 5, 0, 0);
    flush_delay = 0;
    run_cycles(3000);
    set_knobs(85, 10, 70, 60, 60, 0, 0, 0, 0);
    wait_drained();
    flush_delay = 1;
    end_phase("same-cycle kills", branch_flushes > 20);

    // Error responses trap and restart at the program entry
    begin_phase("errors");
    set_knobs(85, 10, 70, 60, 60, 0, 0, 0, 0);
    for (int i = 0; i < 6; i++) begin
      pending_error[i%2].push_back(program_base[i%2] + 64'('h10 * $urandom_range(0, 3)));
      pending_error[i%2].push_back(program_base[i%2] + 'h400);
      drain[i%2] = 1;
      wait_drained();
      run_cycles(400);
    end
    end_phase("errors", error_traps > 3);

    // Full queues, stops and long port stalls
    begin_phase("backpressure");
    set_knobs(70, 20, 3, 60, 60, 0, 0, 0, 20);
    run_cycles(1500);
    // A full queue has no room for one more block
    ok = (max_fq_count > FQ_DEPTH - FETCH_INSTRS);
    if (!ok) $display("  fetch queue never filled (max %0d)", max_fq_count);
    set_knobs(70, 20, 60, 60, 60, 0, 0, 30, 5);
    run_cycles(2000);
    release_stops = 1;
    end_phase("backpressure", ok);

    // Thread 1 parked, then restarted by a redirect
    begin_phase("parked");
    set_knobs(85, 5, 70, 60, 60, 0, 0, 0, 0);
    drain[1] = 1;
    drain_no_redirect[1] = 1;
    wait_drained();
    run_cycles(40);
    cfg_next = CFG_SPLIT_PARKED;
    parked_requests = 0;
    parked_check = 1;
    run_cycles(1000);
    parked_check = 0;
    ok = (parked_requests == 0);
    if (!ok) $display("  parked thread sent %0d requests", parked_requests);
    cfg_next = CFG_SPLIT_BOTH;
    drain[1] = 1;
    wait_drained();
    run_cycles(1000);
    end_phase("parked", ok);

    // New programs behind stale BTB entries
    begin_phase("stale predictions");
    set_knobs(85, 5, 70, 60, 60, 0, 0, 0, 0);
    for (int i = 0; i < 4; i++) begin
      swap_program[i%2] = 1;
      drain[i%2] = 1;
      wait_drained();
      run_cycles(800);
    end
    end_phase("stale predictions", 1);

    // Indirect call that changes its target every time. Every call is mispredicted,
    // and the branch kill must push its return address, so no return misses.
    begin_phase("moving call target");
    set_knobs(85, 5, 70, 60, 60, 0, 0, 0, 0);
    swap_targets = 1;
    run_cycles(1500);
    clear_stats();
    run_cycles(2500);
    swap_targets = 0;
    $display("  resolved %0d calls and %0d returns, mispredicted %0d calls and %0d returns",
             kind_count(count_resolved, CTRL_CALL), kind_count(count_resolved, CTRL_RETURN),
             kind_count(count_mispredict, CTRL_CALL), kind_count(count_mispredict, CTRL_RETURN));
    ok = kind_count(count_mispredict, CTRL_CALL) > 10;
`ifndef BSM_SMALL
    if (kind_count(count_mispredict, CTRL_RETURN) != 0) begin
      report_error("return after a mispredicted call mispredicted");
      ok = 0;
    end
`endif
    end_phase("moving call target", ok);

    // Both programs at the same offset of code regions 4 MB apart, as the
    // harts' regions are placed
    begin_phase("same offsets");
    set_knobs(85, 5, 70, 60, 60, 0, 0, 0, 0);
    program_base[1] = program_base[0] + 64'h40_0000;
    swap_program[1] = 1;
    drain[1] = 1;
    wait_drained();
    run_cycles(2500);
    clear_stats();
    run_cycles(2500);
    ok = 1;
`ifndef BSM_SMALL
    $display("  resolved %0d branches, %0d returns, mispredicted %0d branches and %0d returns",
             kind_count(count_resolved, CTRL_BRANCH), kind_count(count_resolved, CTRL_RETURN),
             kind_count(count_mispredict, CTRL_BRANCH), kind_count(count_mispredict, CTRL_RETURN));
    if (kind_count(count_mispredict, CTRL_RETURN) != 0) begin
      report_error("returns mispredicted with both programs at one offset");
      ok = 0;
    end
    if (kind_count(
            count_mispredict, CTRL_BRANCH
        ) * 4 > kind_count(
            count_resolved, CTRL_BRANCH
        )) begin
      report_error("branch accuracy below 75% with both programs at one offset");
      ok = 0;
    end
`endif
    program_base[1] = 64'h0000_0000_9000_0800;
    swap_program[1] = 1;
    drain[1] = 1;
    wait_drained();
    end_phase("same offsets", ok);

    // Decoupled front end
    case_miss_three_hits();
    case_room_rule();
    case_flush_outstanding();
    case_held_request();
    case_icount();
    case_predictor_choice();
    case_predecode_behind_miss();
    case_refill();
    case_redundant_training();
    case_restart_identifiers();
    case_random();

    // Reset in mid-traffic
    begin_phase("reset");
    set_knobs(80, 30, 70, 60, 60, 20, 5, 0, 0);
    ok = 1;
    for (int i = 0; i < 4; i++) begin
      int guard;
      run_cycles(300);
      guard = 0;
      while (port_queue.size() < 2 && guard < 500) begin
        step_cycle();
        guard++;
      end
      $display("  reset with %0d requests outstanding", port_queue.size());
      if (port_queue.size() < 2) ok = 0;
      apply_reset(3);
    end
    run_cycles(2000);
    set_knobs(80, 30, 70, 60, 60, 0, 0, 0, 0);
    wait_drained();
    $display(
        "  first block after %0d resets checked, %0d with no flush or stop since, the latest of these %0d cycles after its reset",
        first_blocks_checked, first_blocks_bounded, first_block_worst);
    if (first_blocks_checked < 5)
      report_error("fewer than five first blocks after a reset checked");
    if (first_blocks_bounded == 0)
      report_error("no first block after a reset without a flush or stop since");
    end_phase("reset", 1);

    wait (ram_done && counters_done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_fetch failed");
    $finish;
  end

endmodule
