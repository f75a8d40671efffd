// Thread select unit test

module tb_thread_select;
  import bsm_pkg::*;

  localparam time PERIOD = 10ns;
  localparam int CYCLES_PER_PHASE = 6000;
  localparam int CAP_CYCLES = 2000;
  localparam int ARCH_REGS = NUM_AREGS - 1;

  // Instruction kinds the stimulus draws from
  localparam int K_ADDI = 0;
  localparam int K_ADD = 1;
  localparam int K_LUI = 2;
  localparam int K_BRANCH = 3;
  localparam int K_JAL = 4;
  localparam int K_JALR = 5;
  localparam int K_MUL = 6;
  localparam int K_LOAD = 7;
  localparam int K_STORE = 8;
  localparam int K_AMO = 9;
  localparam int K_CSR = 10;
  localparam int K_ECALL = 11;
  localparam int K_FENCE = 12;
  localparam int K_FETCH_ERROR = 13;
  localparam int K_ILLEGAL = 14;
  localparam int NUM_KINDS = 15;

  localparam int CLASS_NONE = 0;
  localparam int CLASS_ALU = 1;
  localparam int CLASS_B = 2;
  localparam int CLASS_M = 3;

  typedef struct packed {
    logic                        valid;
    logic                        thread;
    logic [1:0]                  count;
    logic [GROUP_WIDTH-1:0][3:0] kind;
    logic [GROUP_WIDTH-1:0]      writes_rd;
    iq_sel_e [GROUP_WIDTH-1:0]   steer;
  } model_group_t;

  logic clk;
  logic rst_n;
  config_e cfg;
  logic [NUM_THREADS-1:0] dispatch_stop;
  logic rename_busy;
  flush_t [NUM_THREADS-1:0] flush;
  br_clear_t [1:0] br_clear;
  fq_entry_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] fq_head;
  logic [NUM_THREADS-1:0][FQ_CNT_W-1:0] fq_count;
  logic [NUM_THREADS-1:0][GROUP_CNT_W-1:0] fq_pop;
  fq_entry_t [GROUP_WIDTH-1:0] de_entry;
  logic [GROUP_WIDTH-1:0] de_valid;
  logic de_thread;
  logic [NUM_THREADS-1:0][ICOUNT_W-1:0] fetch_icount;
  rn_uop_t [GROUP_WIDTH-1:0] ds_uop;
  logic [GROUP_WIDTH-1:0] ds_valid;
  logic ds_thread;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] rob_alloc_idx;
  logic [NUM_THREADS-1:0][ROB_CNT_W-1:0] rob_free;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][LQ_IDX_W-1:0] lq_alloc_idx;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][SQ_IDX_W-1:0] sq_alloc_idx;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] lq_free;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] sq_free;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_count;
  logic [NUM_THREADS-1:0][PREG_CNT_W-1:0] freelist_count;
  logic [NUM_THREADS-1:0][CKPT_CNT_W-1:0] ckpt_free;
  rob_dispatch_t [GROUP_WIDTH-1:0] rob_dispatch;
  lsu_dispatch_t [GROUP_WIDTH-1:0] lsu_dispatch;
  iq_write_t [NUM_IQS-1:0][GROUP_WIDTH-1:0] iq_write;

  bsm_thread_select u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .dispatch_stop_i (dispatch_stop),
      .rename_busy_i   (rename_busy),
      .flush_i         ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .br_clear_i      ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .fq_head_i       (fq_head),
      .fq_count_i      (fq_count),
      .fq_pop_o        (fq_pop),
      .de_entry_o      (de_entry),
      .de_valid_o      (de_valid),
      .de_thread_o     (de_thread),
      .fetch_icount_o  (fetch_icount),
      .ds_uop_i        (ds_uop),
      .ds_valid_i      (ds_valid),
      .ds_thread_i     (ds_thread),
      .rob_alloc_idx_i (rob_alloc_idx),
      .rob_free_i      (rob_free),
      .lq_alloc_idx_i  (lq_alloc_idx),
      .sq_alloc_idx_i  (sq_alloc_idx),
      .lq_free_i       (lq_free),
      .sq_free_i       (sq_free),
      .iq_count_i      (iq_count),
      .freelist_count_i(freelist_count),
      .ckpt_free_i     (ckpt_free),
      .rob_dispatch_o  (rob_dispatch),
      .lsu_dispatch_o  (lsu_dispatch),
      .iq_write_o      (iq_write)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Model state
  fq_entry_t fq_entry[NUM_THREADS][$];
  int fq_kind[NUM_THREADS][$];
  int rob_used[NUM_THREADS];
  int lq_used[NUM_THREADS];
  int sq_used[NUM_THREADS];
  int preg_used[NUM_THREADS];
  int ckpt_used[NUM_THREADS];
  int iq_used[NUM_IQS][NUM_THREADS];
  model_group_t stage_rn1;
  model_group_t stage_rn2;
  model_group_t stage_ds;
  logic last_thread;
  logic alu_pref;
  int flush_rate;
  int stop_rate;
  int release_rate;
  int only_class;
  int phase_cycle;
  int icount_expected[NUM_THREADS];
  int cap_hits[NUM_IQS][NUM_THREADS];

  int passed;
  int failed;
  int groups_seen;
  int uops_dispatched;
  int full_groups;
  int kills_seen;
  int ds_kills;
  int holds_seen;

  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Independent decode of a kind
  function automatic int kind_class(int kind);
    case (kind)
      K_ADDI, K_ADD, K_LUI, K_BRANCH, K_JAL, K_JALR: return CLASS_ALU;
      K_MUL, K_CSR: return CLASS_B;
      K_LOAD, K_STORE, K_AMO: return CLASS_M;
      default: return CLASS_NONE;
    endcase
  endfunction

  function automatic bit kind_load(int kind);
    return kind == K_LOAD || kind == K_AMO;
  endfunction

  function automatic bit kind_store(int kind);
    return kind == K_STORE;
  endfunction

  function automatic bit kind_ckpt(int kind);
    return kind == K_BRANCH || kind == K_JALR;
  endfunction

  function automatic bit kind_head_only(int kind);
    return kind == K_AMO || kind == K_CSR || kind == K_ECALL || kind == K_FENCE;
  endfunction

  function automatic bit kind_writes(int kind);
    return !(kind == K_BRANCH || kind == K_STORE || kind == K_ECALL || kind == K_FENCE
             || kind == K_FETCH_ERROR || kind == K_ILLEGAL);
  endfunction

  function automatic fu_e kind_fu(int kind);
    case (kind)
      K_ADDI, K_ADD, K_LUI: return FU_ALU;
      K_BRANCH, K_JAL, K_JALR: return FU_BRANCH;
      K_MUL: return FU_MUL;
      K_LOAD: return FU_LOAD;
      K_STORE: return FU_STORE;
      K_AMO: return FU_AMO;
      K_CSR: return FU_CSR;
      K_ECALL, K_FENCE: return FU_SYSTEM;
      default: return FU_NONE;
    endcase
  endfunction

  // Build a fetch-queue entry of a kind
  function automatic fq_entry_t make_entry(int kind);
    fq_entry_t entry;
    logic [6:0] opcode;
    entry = '0;
    entry.pc = {$urandom, $urandom} & ~64'h3;
    entry.instr = $urandom;
    entry.iq = iq_sel_e'($urandom_range(0, 3));
    entry.ftq_idx = FTQ_IDX_W'($urandom);
    case (kind)
      K_ADDI: opcode = 7'b0010011;
      K_ADD: opcode = 7'b0110011;
      K_LUI: opcode = 7'b0110111;
      K_BRANCH: opcode = 7'b1100011;
      K_JAL: opcode = 7'b1101111;
      K_JALR: opcode = 7'b1100111;
      K_MUL: opcode = 7'b0110011;
      K_LOAD: opcode = 7'b0000011;
      K_STORE: opcode = 7'b0100011;
      K_AMO: opcode = 7'b0101111;
      K_CSR: opcode = 7'b1110011;
      K_ECALL: opcode = 7'b1110011;
      K_FENCE: opcode = 7'b0001111;
      K_ILLEGAL: opcode = 7'b0000000;
      default: opcode = entry.instr[6:0];
    endcase
    entry.instr[6:0] = opcode;
    if (kind == K_ADD) entry.instr[25] = 1'b0;
    if (kind == K_MUL) entry.instr[25] = 1'b1;
    if (kind == K_CSR) entry.instr[14:12] = 3'b001 + 3'($urandom_range(0, 1));
    if (kind == K_ECALL) entry.instr[14:12] = 3'b000;
    entry.fetch_error = (kind == K_FETCH_ERROR);
    case (kind_class(
        kind
    ))
      CLASS_ALU: entry.iq = IQ_A;
      CLASS_B:   entry.iq = IQ_B;
      CLASS_M:   entry.iq = IQ_M;
      default:   entry.iq = (kind == K_FETCH_ERROR) ? entry.iq : IQ_NONE;
    endcase
    entry.writes_rd = kind_writes(kind) && ($urandom_range(0, 7) != 0);
    entry.needs_ckpt = kind_ckpt(kind);
    entry.is_load = kind_load(kind);
    entry.is_store = kind_store(kind);
    return entry;
  endfunction

  function automatic int draw_kind();
    int pick;
    pick = $urandom_range(0, 99);
    case (only_class)
      CLASS_ALU: return (pick < 50) ? K_ADDI : K_ADD;
      CLASS_B:   return K_MUL;
      CLASS_M:   return (pick < 60) ? K_LOAD : K_STORE;
      default:   ;
    endcase
    if (pick < 30) return K_ADDI;
    if (pick < 40) return K_ADD;
    if (pick < 44) return K_LUI;
    if (pick < 54) return K_BRANCH;
    if (pick < 57) return K_JAL;
    if (pick < 60) return K_JALR;
    if (pick < 66) return K_MUL;
    if (pick < 78) return K_LOAD;
    if (pick < 86) return K_STORE;
    if (pick < 89) return K_AMO;
    if (pick < 92) return K_CSR;
    if (pick < 94) return K_ECALL;
    if (pick < 96) return K_FENCE;
    if (pick < 98) return K_FETCH_ERROR;
    return K_ILLEGAL;
  endfunction

  function automatic int preg_budget(logic thread);
    int share;
    share = int'(preg_share(cfg, thread));
    return (share > ARCH_REGS) ? share - ARCH_REGS : 0;
  endfunction

  function automatic int in_flight(model_group_t group, logic thread);
    return (group.valid && group.thread == thread) ? int'(group.count) : 0;
  endfunction

  function automatic int group_sum(model_group_t group, logic thread, int what);
    int sum;
    sum = 0;
    if (group.valid && group.thread == thread) begin
      for (int k = 0; k < int'(group.count); k++) begin
        case (what)
          0: sum += kind_load(group.kind[k]) ? 1 : 0;
          1: sum += kind_store(group.kind[k]) ? 1 : 0;
          2: sum += group.writes_rd[k] ? 1 : 0;
          3: sum += kind_ckpt(group.kind[k]) ? 1 : 0;
          default: sum += (group.steer[k] == iq_sel_e'(what - 4)) ? 1 : 0;
        endcase
      end
    end
    return sum;
  endfunction

  function automatic int floor_zero(int value);
    return (value < 0) ? 0 : value;
  endfunction

  // Room the unit registers from this cycle's counts and groups in flight
  int base_rob[NUM_THREADS];
  int base_lq[NUM_THREADS];
  int base_sq[NUM_THREADS];
  int base_preg[NUM_THREADS];
  int base_ckpt[NUM_THREADS];
  int base_cap[NUM_IQS][NUM_THREADS];
  int base_queue[NUM_IQS];

  task automatic sample_base();
    int total;
    int own;
    for (int t = 0; t < NUM_THREADS; t++) begin
      base_rob[t] = floor_zero(
          int'(rob_share(
              cfg, t[0]
          )) - rob_used[t] - in_flight(
              stage_rn1, t[0]
          ) - in_flight(
              stage_rn2, t[0]
          ) - in_flight(
              stage_ds, t[0])
      );
      base_lq[t] = floor_zero(
          int'(lq_share(
              cfg, t[0]
          )) - lq_used[t] - group_sum(
              stage_rn1, t[0], 0
          ) - group_sum(
              stage_rn2, t[0], 0
          ) - group_sum(
              stage_ds, t[0], 0)
      );
      base_sq[t] = floor_zero(
          int'(sq_share(
              cfg, t[0]
          )) - sq_used[t] - group_sum(
              stage_rn1, t[0], 1
          ) - group_sum(
              stage_rn2, t[0], 1
          ) - group_sum(
              stage_ds, t[0], 1)
      );
      base_preg[t] = floor_zero(preg_budget(t[0]) - preg_used[t] - group_sum(stage_rn1, t[0], 2));
      base_ckpt[t] = floor_zero(NUM_CKPTS - ckpt_used[t] - group_sum(stage_rn1, t[0], 3));
    end
    for (int q = 0; q < NUM_IQS; q++) begin
      total = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        own = iq_used[q][t] + group_sum(stage_rn1, t[0], 4 + q) +
            group_sum(stage_rn2, t[0], 4 + q) + group_sum(stage_ds, t[0], 4 + q);
        base_cap[q][t] = floor_zero(int'(iq_cap(cfg, t[0])) - own);
        total += own;
      end
      base_queue[q] = floor_zero(IQ_ENTRIES - total);
    end
  endtask

  // Expected group of one thread, from the room registered in the last cycle
  // less what the group chosen then takes
  function automatic model_group_t expected_group(input logic thread, output logic pref_out);
    model_group_t group;
    int rob_room;
    int lq_room;
    int sq_room;
    int preg_room;
    int ckpt_room;
    int room[NUM_IQS];
    int heads;
    bit pref;
    int kind;
    iq_sel_e queue;
    int total;
    int cap;

    group = '0;
    group.thread = thread;
    rob_room = floor_zero(base_rob[thread] - in_flight(stage_rn1, thread));
    lq_room = floor_zero(base_lq[thread] - group_sum(stage_rn1, thread, 0));
    sq_room = floor_zero(base_sq[thread] - group_sum(stage_rn1, thread, 1));
    preg_room = floor_zero(base_preg[thread] - group_sum(stage_rn1, thread, 2));
    ckpt_room = floor_zero(base_ckpt[thread] - group_sum(stage_rn1, thread, 3));
    for (int q = 0; q < NUM_IQS; q++) begin
      total = floor_zero(base_queue[q] - group_sum(stage_rn1, stage_rn1.thread, 4 + q));
      cap = floor_zero(base_cap[q][thread] - group_sum(stage_rn1, thread, 4 + q));
      room[q] = (cap < total) ? cap : total;
    end

    heads = 0;
    pref = alu_pref;
    pref_out = alu_pref;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (k >= fq_kind[thread].size()) break;
      kind  = fq_kind[thread][k];
      queue = IQ_NONE;
      case (kind_class(
          kind
      ))
        CLASS_B: queue = IQ_B;
        CLASS_M: queue = IQ_M;
        CLASS_ALU: begin
          if (room[IQ_A] > room[IQ_B]) queue = IQ_A;
          else if (room[IQ_B] > room[IQ_A]) queue = IQ_B;
          else begin
            queue = pref ? IQ_B : IQ_A;
            pref  = !pref;
          end
        end
        default: queue = IQ_NONE;
      endcase
      rob_room -= 1;
      lq_room -= kind_load(kind) ? 1 : 0;
      sq_room -= kind_store(kind) ? 1 : 0;
      preg_room -= fq_entry[thread][k].writes_rd ? 1 : 0;
      ckpt_room -= kind_ckpt(kind) ? 1 : 0;
      if (queue != IQ_NONE) room[queue] -= 1;
      heads += kind_head_only(kind) ? 1 : 0;
      if (rob_room < 0 || lq_room < 0 || sq_room < 0 || preg_room < 0 || ckpt_room < 0
          || room[IQ_A] < 0 || room[IQ_B] < 0 || room[IQ_M] < 0 || heads > 1)
        break;
      group.count = 2'(k + 1);
      group.kind[k] = 4'(kind);
      group.writes_rd[k] = fq_entry[thread][k].writes_rd;
      group.steer[k] = queue;
      pref_out = pref;
    end
    group.valid = thread_runs(cfg, thread) && group.count != 0;
    return group;
  endfunction

  // Fill the unit's inputs for the coming cycle
  model_group_t choice[NUM_THREADS];
  logic choice_pref[NUM_THREADS];
  logic [NUM_THREADS-1:0] eligible;
  logic pick_valid;
  logic pick_thread;
  logic [GROUP_WIDTH-1:0] ds_hold_at;

  task automatic drive_inputs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      fq_count[t] = FQ_CNT_W'(fq_kind[t].size());
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        fq_head[t][k] = (k < fq_kind[t].size()) ? fq_entry[t][k] : make_entry(draw_kind());
      end
      rob_free[t] = ROB_CNT_W'(int'(rob_share(cfg, t[0])) - rob_used[t]);
      lq_free[t] = LQ_CNT_W'(int'(lq_share(cfg, t[0])) - lq_used[t]);
      sq_free[t] = SQ_CNT_W'(int'(sq_share(cfg, t[0])) - sq_used[t]);
      freelist_count[t] = PREG_CNT_W'(preg_budget(t[0]) - preg_used[t]);
      ckpt_free[t] = CKPT_CNT_W'(NUM_CKPTS - ckpt_used[t]);
      for (int q = 0; q < NUM_IQS; q++) iq_count[q][t] = IQ_CNT_W'(iq_used[q][t]);
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        rob_alloc_idx[t][k] = ROB_IDX_W'($urandom);
        lq_alloc_idx[t][k]  = LQ_IDX_W'($urandom);
        sq_alloc_idx[t][k]  = SQ_IDX_W'($urandom);
      end
    end

    // Random controls
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush[t] = '0;
      flush[t].valid = ($urandom_range(0, 999) < flush_rate);
      flush[t].kind = flush_kind_e'($urandom_range(0, 2));
      dispatch_stop[t] = ($urandom_range(0, 99) < stop_rate);

      // Stop each thread in turn for a while, so the other one can fill the
      // shared queue up to its own cap
      if ((only_class != CLASS_NONE) && ((phase_cycle / 250) % 3 == t + 1)) dispatch_stop[t] = 1'b1;
    end
    rename_busy = ($urandom_range(0, 99) < 2);
    for (int c = 0; c < 2; c++) begin
      br_clear[c].valid   = $urandom_range(0, 3) == 0;
      br_clear[c].thread  = 1'($urandom);
      br_clear[c].ckpt_id = CKPT_ID_W'($urandom_range(0, NUM_CKPTS - 1));
    end

    // Renamed group in dispatch
    ds_thread  = stage_ds.valid ? stage_ds.thread : 1'($urandom);
    ds_hold_at = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      ds_uop[k] = rn_uop_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      ds_valid[k] = stage_ds.valid && (k < int'(stage_ds.count));
      ds_uop[k].thread = ds_thread;
      ds_uop[k].hold = ds_valid[k] && ($urandom_range(0, 99) < 2);
      ds_hold_at[k] = ds_uop[k].hold;
      if (ds_valid[k]) begin
        ds_uop[k].uop.fu = kind_fu(stage_ds.kind[k]);
        ds_uop[k].uop.exc_valid = (stage_ds.kind[k] == K_FETCH_ERROR)
                                  || (stage_ds.kind[k] == K_ILLEGAL);
        ds_uop[k].uop.rd_used = stage_ds.writes_rd[k];
      end
    end
  endtask

  // Compare the decode-side outputs with the model
  task automatic check_select();
    int expected_icount;
    for (int t = 0; t < NUM_THREADS; t++) begin
      choice[t]   = expected_group(t[0], choice_pref[t]);
      eligible[t] = choice[t].valid && !dispatch_stop[t] && !rename_busy && !flush[t].valid;
    end
    pick_valid  = |eligible;
    pick_thread = (eligible[0] && eligible[1]) ? !last_thread : eligible[1];

    check(|de_valid == pick_valid, $sformatf("group chosen %b, expected %b", |de_valid, pick_valid
          ));
    if (pick_valid) begin
      check(de_thread == pick_thread, "round-robin thread choice");
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        check(de_valid[k] == (k < int'(choice[pick_thread].count)), $sformatf(
              "thread %0d slot %0d valid %b, expected group of %0d",
              pick_thread,
              k,
              de_valid[k],
              choice[pick_thread].count
              ));
        if (de_valid[k]) check(de_entry[k] == fq_entry[pick_thread][k], "decode entry");
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(fq_pop[t] == ((pick_valid && pick_thread == t[0]) ? choice[t].count : 2'd0), $sformatf(
            "thread %0d pops %0d", t, fq_pop[t]));
      expected_icount = in_flight(stage_rn1, t[0]) + in_flight(stage_rn2, t[0]) +
          in_flight(stage_ds, t[0]);
      for (int q = 0; q < NUM_IQS; q++) expected_icount += iq_used[q][t];
      check(int'(fetch_icount[t]) == icount_expected[t], $sformatf(
            "icount %0d, expected %0d", fetch_icount[t], icount_expected[t]));
      icount_expected[t] = expected_icount;
    end
  endtask

  // Compare the dispatch writes with the model and take the resources
  task automatic check_dispatch(output int taken_rob, output int taken_lq, output int taken_sq,
                                output int taken_iq[NUM_IQS]);
    bit go;
    bit held;
    int loads;
    int stores;
    int kind;
    iq_sel_e queue;
    br_mask_t mask;
    logic t;
    t = ds_thread;
    taken_rob = 0;
    taken_lq = 0;
    taken_sq = 0;
    for (int q = 0; q < NUM_IQS; q++) taken_iq[q] = 0;
    mask = '1;
    for (int c = 0; c < 2; c++) begin
      if (br_clear[c].valid && br_clear[c].thread == t) mask[br_clear[c].ckpt_id] = 1'b0;
    end
    held   = 1'b0;
    loads  = 0;
    stores = 0;
    if (stage_ds.valid && flush[t].valid) ds_kills++;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      held = held || (ds_valid[k] && ds_hold_at[k]);
      go   = ds_valid[k] && !held && !flush[t].valid;
      if (ds_valid[k] && ds_hold_at[k]) holds_seen++;
      kind  = stage_ds.kind[k];
      queue = go ? stage_ds.steer[k] : IQ_NONE;
      check(rob_dispatch[k].valid == go, $sformatf(
            "ROB write slot %0d is %b, expected %b", k, rob_dispatch[k].valid, go));
      if (go) begin
        uops_dispatched++;
        taken_rob++;
        check(rob_dispatch[k].thread == t && rob_dispatch[k].rob_idx == rob_alloc_idx[t][k],
              "ROB index is the slot's allocation");
        check(rob_dispatch[k].complete == (kind_class(kind) == CLASS_NONE),
              "ROB-only micro-ops are written complete");
        check(rob_dispatch[k].is_load == kind_load(kind) && rob_dispatch[k].is_store == kind_store(
              kind), "ROB load and store marks");
        check(rob_dispatch[k].br_mask == (ds_uop[k].br_mask & mask),
              "same-cycle checkpoint release applied");
        check(rob_dispatch[k].prd == ds_uop[k].prd && rob_dispatch[k].old_prd == ds_uop[k].old_prd,
              "ROB register fields");
        check(lsu_dispatch[k].valid == (kind_load(kind) || kind_store(kind)),
              "load/store queue write");
        if (kind_load(kind) || kind_store(kind)) begin
          check(
              lsu_dispatch[k].lq_idx == lq_alloc_idx[t][loads]
                && lsu_dispatch[k].sq_idx == sq_alloc_idx[t][stores]
                && lsu_dispatch[k].rob_idx == rob_alloc_idx[t][k],
              "load/store queue indices follow the allocation order");
          check(lsu_dispatch[k].is_amo == (kind == K_AMO), "atomic mark");
        end
        for (int q = 0; q < NUM_IQS; q++) begin
          check(iq_write[q][k].valid == (queue == iq_sel_e'(q)), $sformatf(
                "slot %0d kind %0d queue %0d write %b", k, kind, q, iq_write[q][k].valid));
        end
        if (queue != IQ_NONE) begin
          check(
              iq_write[queue][k].payload.rob_idx == rob_alloc_idx[t][k]
                && iq_write[queue][k].payload.prd == ds_uop[k].prd
                && iq_write[queue][k].payload.prs1 == ds_uop[k].prs1
                && iq_write[queue][k].prs1_ready == ds_uop[k].prs1_ready
                && iq_write[queue][k].prs2_ready == ds_uop[k].prs2_ready
                && iq_write[queue][k].payload.br_mask == (ds_uop[k].br_mask & mask)
                && iq_write[queue][k].payload.lq_idx == lq_alloc_idx[t][loads]
                && iq_write[queue][k].payload.thread == t,
              "issue-queue payload");
          taken_iq[queue]++;
        end
        if (kind_load(kind)) begin
          loads++;
          taken_lq++;
        end
        if (kind_store(kind)) begin
          stores++;
          taken_sq++;
        end
      end else begin
        check(
            !lsu_dispatch[k].valid && !iq_write[IQ_A][k].valid && !iq_write[IQ_B][k].valid
              && !iq_write[IQ_M][k].valid,
            "nothing written for a killed or held slot");
      end
    end
  endtask

  function automatic int shrink(int used, int most);
    int amount;
    amount = $urandom_range(0, most);
    return (amount > used) ? 0 : used - amount;
  endfunction

  // Move the model across the clock edge
  task automatic advance();
    int taken_rob;
    int taken_lq;
    int taken_sq;
    int taken_iq  [NUM_IQS];
    int refill;

    check_dispatch(taken_rob, taken_lq, taken_sq, taken_iq);
    sample_base();
    @(posedge clk);

    // Takes at the stage that owns each count
    rob_used[ds_thread] += taken_rob;
    lq_used[ds_thread] += taken_lq;
    sq_used[ds_thread] += taken_sq;
    for (int q = 0; q < NUM_IQS; q++) iq_used[q][ds_thread] += taken_iq[q];
    if (stage_rn1.valid && !flush[stage_rn1.thread].valid) begin
      preg_used[stage_rn1.thread] += group_sum(stage_rn1, stage_rn1.thread, 2);
      ckpt_used[stage_rn1.thread] += group_sum(stage_rn1, stage_rn1.thread, 3);
    end

    // Check the caps before this cycle's releases, which thread select only
    // sees a cycle later
    for (int q = 0; q < NUM_IQS; q++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        check(iq_used[q][t] <= int'(iq_cap(cfg, t[0])), $sformatf(
              "queue %0d thread %0d holds %0d over its cap before releases", q, t, iq_used[q][t]));
      end
      check(iq_used[q][0] + iq_used[q][1] <= IQ_ENTRIES, "issue queue overrun before releases");
    end

    // Drain the other resources, and release at most one issue-queue entry of
    // each thread per cycle, often in a cycle whose writes reach the cap
    if (only_class != CLASS_NONE) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        rob_used[t]  = shrink(rob_used[t], 8);
        lq_used[t]   = shrink(lq_used[t], 4);
        sq_used[t]   = shrink(sq_used[t], 4);
        preg_used[t] = shrink(preg_used[t], 8);
        ckpt_used[t] = shrink(ckpt_used[t], NUM_CKPTS);
        for (int q = 0; q < NUM_IQS; q++) begin
          bit filled;
          filled = (ds_thread == t[0]) && (taken_iq[q] != 0) && (iq_used[q][t] != 0)
                && (iq_used[q][t] >= int'(iq_cap(cfg, t[0])));
          if (filled && ($urandom_range(0, 1) == 0)) begin
            cap_hits[q][t]++;
            iq_used[q][t]--;
          end else if ($urandom_range(0, 2) == 0) begin
            iq_used[q][t] = shrink(iq_used[q][t], 1);
          end
        end
      end
    end

    // Releases, more of them for a flushed thread
    for (int t = 0; t < NUM_THREADS; t++) begin
      if ((only_class == CLASS_NONE) && (($urandom_range(
              0, 99
          ) < release_rate) || flush[t].valid)) begin
        rob_used[t]  = shrink(rob_used[t], flush[t].valid ? 16 : 3);
        lq_used[t]   = shrink(lq_used[t], flush[t].valid ? 8 : 1);
        sq_used[t]   = shrink(sq_used[t], 1);
        preg_used[t] = shrink(preg_used[t], flush[t].valid ? 16 : 3);
        ckpt_used[t] = shrink(ckpt_used[t], flush[t].valid ? NUM_CKPTS : 1);
        for (int q = 0; q < NUM_IQS; q++) iq_used[q][t] = shrink(iq_used[q][t], 2);
      end
    end

    // Pipeline, killed by flushes of its thread
    if (stage_rn2.valid && flush[stage_rn2.thread].valid) kills_seen++;
    stage_ds  = (stage_rn2.valid && !flush[stage_rn2.thread].valid) ? stage_rn2 : '0;
    stage_rn2 = (stage_rn1.valid && !flush[stage_rn1.thread].valid) ? stage_rn1 : '0;
    stage_rn1 = pick_valid ? choice[pick_thread] : '0;
    if (pick_valid) begin
      groups_seen++;
      if (choice[pick_thread].count == 3) full_groups++;
      last_thread = pick_thread;
      alu_pref = choice_pref[pick_thread];
      for (int k = 0; k < int'(choice[pick_thread].count); k++) begin
        void'(fq_entry[pick_thread].pop_front());
        void'(fq_kind[pick_thread].pop_front());
      end
    end

    // Fetch refills, and drops its queue on a flush
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (flush[t].valid) begin
        fq_entry[t].delete();
        fq_kind[t].delete();
      end
      refill = $urandom_range(0, 4);
      for (int i = 0; i < refill && fq_kind[t].size() < FQ_DEPTH; i++) begin
        fq_kind[t].push_back(draw_kind());
        fq_entry[t].push_back(make_entry(fq_kind[t][$]));
      end
    end

    // Owners never run over their shares
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(rob_used[t] <= int'(rob_share(cfg, t[0])), "ROB partition overrun");
      check(lq_used[t] <= int'(lq_share(cfg, t[0])), "load queue overrun");
      check(sq_used[t] <= int'(sq_share(cfg, t[0])), "store queue overrun");
      check(preg_used[t] <= preg_budget(t[0]), "free list overrun");
      check(ckpt_used[t] <= NUM_CKPTS, "checkpoint overrun");
      for (int q = 0; q < NUM_IQS; q++) begin
        check(iq_used[q][t] <= int'(iq_cap(cfg, t[0])), "issue-queue cap overrun");
      end
    end
    for (int q = 0; q < NUM_IQS; q++) begin
      check(iq_used[q][0] + iq_used[q][1] <= IQ_ENTRIES, "issue queue overrun");
    end
  endtask

  task automatic clear_model();
    for (int t = 0; t < NUM_THREADS; t++) begin
      fq_entry[t].delete();
      fq_kind[t].delete();
      rob_used[t]  = 0;
      lq_used[t]   = 0;
      sq_used[t]   = 0;
      preg_used[t] = 0;
      ckpt_used[t] = 0;
      for (int q = 0; q < NUM_IQS; q++) iq_used[q][t] = 0;
    end
    for (int t = 0; t < NUM_THREADS; t++) icount_expected[t] = 0;
    stage_rn1 = '0;
    stage_rn2 = '0;
    stage_ds = '0;
    last_thread = 1'b1;
    alu_pref = 1'b0;
  endtask

  // Reset the unit and its model, optionally in the middle of traffic
  task automatic reset_to(input config_e config_value);
    @(negedge clk);
    rst_n = 1'b0;
    cfg   = config_value;
    clear_model();
    sample_base();
    drive_inputs();
    repeat (2) @(negedge clk);
    #1;
    check(de_valid == '0 && fq_pop == '0 && rob_dispatch[0].valid == 1'b0, "quiet while in reset");
    rst_n = 1'b1;
  endtask

  task automatic run_phase(input string name, input config_e config_value, input int cycles);
    $display("phase: %s", name);
    reset_to(config_value);
    for (int i = 0; i < cycles; i++) begin
      phase_cycle = i;
      @(negedge clk);
      drive_inputs();
      #1;
      check_select();
      advance();
      if (i % 2000 == 1999) begin
        $display("  %0d cycles, %0d groups, %0d full, %0d micro-ops dispatched, %0d checks", i + 1,
                 groups_seen, full_groups, uops_dispatched, passed + failed);
      end
    end
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    groups_seen = 0;
    uops_dispatched = 0;
    full_groups = 0;
    kills_seen = 0;
    ds_kills = 0;
    holds_seen = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cfg   = CFG_SPLIT_BOTH;
    clear_model();
    drive_inputs();

    only_class = CLASS_NONE;
    flush_rate = 30;
    stop_rate = 5;
    release_rate = 60;
    run_phase("split, both threads", CFG_SPLIT_BOTH, CYCLES_PER_PHASE);

    release_rate = 20;
    run_phase("split, scarce resources", CFG_SPLIT_BOTH, CYCLES_PER_PHASE);

    // Reset lands in the middle of the traffic above
    flush_rate   = 10;
    release_rate = 70;
    run_phase("split, thread 1 parked", CFG_SPLIT_PARKED, CYCLES_PER_PHASE);

    flush_rate   = 80;
    release_rate = 50;
    run_phase("redundant caps, many flushes", CFG_REDUNDANT, CYCLES_PER_PHASE);

    // Every cap of every configuration, with releases in the cycles that
    // dispatch fills the queue up to its cap
    flush_rate = 2;
    stop_rate  = 2;
    for (int c = 0; c < 3; c++) begin
      config_e config_value;
      config_value = (c == 0) ? CFG_SPLIT_BOTH : (c == 1) ? CFG_SPLIT_PARKED : CFG_REDUNDANT;
      for (only_class = CLASS_ALU; only_class <= CLASS_M; only_class++) begin
        int queue;
        queue = (only_class == CLASS_M) ? int'(IQ_M) : (only_class == CLASS_B) ? int'(IQ_B) :
            int'(IQ_A);
        for (int q = 0; q < NUM_IQS; q++) cap_hits[q] = '{default: 0};
        run_phase(
            $sformatf(
            "caps of %s, queue class %0d, releases at the cap", config_value.name(), only_class),
            config_value, CAP_CYCLES);
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (thread_runs(config_value, t[0])) begin
            $display("  thread %0d: %0d releases in cycles that filled queue %0d to its cap of %0d",
                     t, cap_hits[queue][t], queue, iq_cap(config_value, t[0]));
            check(
                cap_hits[queue][t] > 10, $sformatf(
                "thread %0d reached its cap of queue %0d with a release in the same cycle", t, queue
                ));
          end
        end
      end
    end
    only_class = CLASS_NONE;

    check(
        groups_seen > 1000 && full_groups > 100 && kills_seen > 50 && ds_kills > 20
          && holds_seen > 20,
        "stimulus reached groups, full groups, kills and holds");
    $display("%0d groups, %0d full, %0d killed in flight, %0d killed in dispatch, %0d holds",
             groups_seen, full_groups, kills_seen, ds_kills, holds_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("thread select unit test failed");
    $finish;
  end

endmodule
