// Rename unit testbench

// verilator coverage_off
module tb_rename;
  import bsm_pkg::*;

  localparam int unsigned ARCH_REGS = NUM_AREGS - 1;
  localparam int unsigned FL_PTR_W = PREG_W + 1;
  localparam int unsigned FL_DEPTH = 1 << PREG_W;
  localparam int unsigned MAP_BITS = ARCH_REGS * MAP_CODE_W;
  localparam int unsigned ROB_LIMIT = ROB_ENTRIES / 2;
  localparam int unsigned REBUILD_CYCLES = NUM_THREADS * ARCH_REGS + NUM_PREGS;
  localparam int unsigned COPY_CYCLES = (ARCH_REGS + NUM_WB_PORTS - 1) / NUM_WB_PORTS + 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #10 clk = ~clk;

  // Design ports
  config_e                                           cfg;
  uop_t          [ GROUP_WIDTH-1:0]                  rn1_uop;
  logic          [ GROUP_WIDTH-1:0]                  rn1_valid;
  logic                                              rn1_thread;
  rn_uop_t       [ GROUP_WIDTH-1:0]                  ds_uop;
  logic          [ GROUP_WIDTH-1:0]                  ds_valid;
  logic                                              ds_thread;
  logic          [ NUM_THREADS-1:0][ PREG_CNT_W-1:0] freelist_count;
  logic          [ NUM_THREADS-1:0][ CKPT_CNT_W-1:0] ckpt_free;
  flush_t        [ NUM_THREADS-1:0]                  flush;
  br_clear_t     [             1:0]                  br_clear;
  retire_t       [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire;
  wakeup_t       [  NUM_WAKEUP-1:0]                  wakeup;
  load_confirm_t                                     load_confirm;
  pending_preg_t [ NUM_THREADS-1:0]                  pending_preg;
  logic                                              busy;
  err_t                                              err;
  switch_t                                           mode_switch;
  rf_copy_t      [NUM_WB_PORTS-1:0]                  rf_copy;

  // Register file model behind the copy ports
  logic          [ NUM_RF_READ-1:0][     PREG_W-1:0] bypass_raddr;
  wb_t           [NUM_WB_PORTS-1:0]                  bypass_wb;
  logic          [ NUM_RF_READ-1:0][     PREG_W-1:0] rf_raddr;
  logic          [ NUM_RF_READ-1:0][       XLEN-1:0] rf_rdata;
  wb_t           [NUM_WB_PORTS-1:0]                  rf_write;
  logic          [        XLEN-1:0]                  rf_model       [NUM_PREGS];

  // Start the rebuild with every recovery broadcast, as the controller does
  // when no access is kept
  logic                                              rebuild_start;
  assign rebuild_start = (flush[0].valid && flush[0].kind == FLUSH_RECOVERY) ||
      (flush[1].valid && flush[1].kind == FLUSH_RECOVERY);

  bsm_rename dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .rn1_uop_i       (rn1_uop),
      .rn1_valid_i     (rn1_valid),
      .rn1_thread_i    (rn1_thread),
      .ds_uop_o        (ds_uop),
      .ds_valid_o      (ds_valid),
      .ds_thread_o     (ds_thread),
      .freelist_count_o(freelist_count),
      .ckpt_free_o     (ckpt_free),
      .flush_i         ({decode_flush(flush[1]), decode_flush(flush[0])}),
      .br_clear_i      ({decode_clear(br_clear[1]), decode_clear(br_clear[0])}),
      .retire_i        (retire),
      .wakeup_i        (wakeup),
      .load_confirm_i  (load_confirm),
      .pending_preg_i  (pending_preg),
      .flush_keep_i    ('0),
      .rebuild_start_i (rebuild_start),
      .switch_i        (mode_switch),
      .rf_copy_o       (rf_copy),
      .busy_o          (busy),
      .err_o           (err)
  );

  bsm_rf_copy u_rf_copy (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .copy_i        (rf_copy),
      .bypass_raddr_i(bypass_raddr),
      .rf_rdata_i    (rf_rdata),
      .wb_i          (bypass_wb),
      .rf_raddr_o    (rf_raddr),
      .rf_write_o    (rf_write)
  );

  always_comb begin
    for (int port = 0; port < NUM_RF_READ; port++) rf_rdata[port] = rf_model[rf_raddr[port]];
  end

  always @(posedge clk) begin
    for (int port = 0; port < NUM_WB_PORTS; port++) begin
      if (rf_write[port].valid) rf_model[rf_write[port].prd] <= rf_write[port].value;
    end
  end

  // Reference model of maps, free lists and checkpoints
  int       spec_map  [NUM_THREADS] [NUM_AREGS];
  int       comm_map  [NUM_THREADS] [NUM_AREGS];
  int       fifo      [NUM_THREADS] [ FL_DEPTH];
  int       spec_ptr  [NUM_THREADS];
  int       commit_ptr[NUM_THREADS];
  int       tail_ptr  [NUM_THREADS];
  bit       ckpt_busy [NUM_THREADS] [NUM_CKPTS];
  br_mask_t ckpt_older[NUM_THREADS] [NUM_CKPTS];
  int       ckpt_map  [NUM_THREADS] [NUM_CKPTS] [NUM_AREGS];
  int       ckpt_ptr  [NUM_THREADS] [NUM_CKPTS];
  bit       map_live  [NUM_THREADS];
  bit       ready     [  NUM_PREGS];

  // In-flight micro-ops after dispatch
  typedef struct {
    logic [AREG_W-1:0] rd;
    bit                writes;
    int                prd;
    int                old_prd;
    bit                ckpt_valid;
    int                ckpt_id;
    br_mask_t          mask;
    bit                resolved;
    bit                woken;
  } rob_entry_t;

  rob_entry_t rob[NUM_THREADS][$];

  // Expected group in rename 1, rename 2 and dispatch
  typedef struct {
    bit       live;
    int       thread;
    uop_t     uop[GROUP_WIDTH];
    bit       valid[GROUP_WIDTH];
    int       prs1[GROUP_WIDTH];
    int       prs2[GROUP_WIDTH];
    int       prd[GROUP_WIDTH];
    int       old_prd[GROUP_WIDTH];
    bit       ckpt_valid[GROUP_WIDTH];
    int       ckpt_id[GROUP_WIDTH];
    br_mask_t mask[GROUP_WIDTH];
    bit       hold[GROUP_WIDTH];
  } group_t;

  group_t      exp_rn1;
  group_t      exp_rn2;
  group_t      exp_ds;

  // Plan of the current cycle
  bit          plan_group;
  int          plan_thread;
  int          plan_size;
  uop_t        plan_uop                [GROUP_WIDTH];
  bit          plan_hold               [GROUP_WIDTH];
  bit          plan_flush              [NUM_THREADS];
  flush_kind_e plan_flush_kind         [NUM_THREADS];
  int          plan_flush_ckpt         [NUM_THREADS];
  bit          plan_rebuild;
  bit          plan_switch;
  t1_init_e    plan_t1_init;
  int          plan_clear_count;
  int          plan_clear_thread       [          2];
  int          plan_clear_ckpt         [          2];
  int          plan_retire             [NUM_THREADS];
  int          plan_wake               [          $];
  int          plan_spec_wake;
  bit          plan_confirm;
  int          plan_confirm_preg;
  bit          plan_confirm_hit;

  // Knobs
  int          prob_group = 80;
  int          prob_branch = 20;
  int          prob_mispredict = 4;
  int          prob_clear = 25;
  int          prob_thread_flush = 1;
  int          prob_retire = 60;
  int          prob_wake = 50;
  bit          errors_expected = 1'b0;
  bit          parked_traffic = 1'b0;

  // Results
  int          passed = 0;
  int          failed = 0;
  int          cycle_count = 0;
  int          checked_uops = 0;
  int          err_seen                [ err_kind_e];
  err_t        last_err;
  int          hold_seen = 0;
  int          exp_count               [NUM_THREADS];
  int          exp_ckpt_free           [NUM_THREADS];
  bit          exp_counts_valid = 1'b0;
  int          seed = 1;
  int          scale = 1;

  // Independent SECDED encoder
  function automatic logic [MAP_CODE_W-1:0] encode(int value);
    logic [MAP_CODE_W-1:0] code;
    int data_bit;
    code = '0;
    data_bit = 0;
    for (int pos = 1; pos < MAP_CODE_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        code[pos] = value[data_bit];
        data_bit++;
      end
    end
    for (int pos = 1; pos < MAP_CODE_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        for (int r = 0; (1 << r) < MAP_CODE_W; r++) begin
          if (pos & (1 << r)) code[1<<r] = code[1<<r] ^ code[pos];
        end
      end
    end
    code[0] = ^code[MAP_CODE_W-1:1];
    return code;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    failed++;
    $error("[%0t] %s", $time, message);
    if (failed > 20) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "too many failures");
    end
  endtask

  function automatic int popcount_mask(br_mask_t mask);
    int count;
    count = 0;
    for (int c = 0; c < NUM_CKPTS; c++) count += mask[c];
    return count;
  endfunction

  function automatic br_mask_t busy_mask(int t);
    br_mask_t mask;
    for (int c = 0; c < NUM_CKPTS; c++) mask[c] = ckpt_busy[t][c];
    return mask;
  endfunction

  function automatic int model_free(int t);
    return tail_ptr[t] - spec_ptr[t];
  endfunction

  // Rebuild: scrub live maps, give new threads registers, refill free lists
  task automatic model_rebuild();
    bit mapped[NUM_PREGS];
    int next_areg[NUM_THREADS];
    int quota[NUM_THREADS];
    int fill[NUM_THREADS];

    for (int p = 0; p < NUM_PREGS; p++) mapped[p] = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_areg[t] = 1;
      fill[t] = 0;
      quota[t] = thread_runs(cfg, t[0]) ? int'(preg_share(cfg, t[0])) - ARCH_REGS : 0;
      if (thread_runs(cfg, t[0]) && map_live[t]) begin
        for (int a = 1; a < NUM_AREGS; a++) begin
          mapped[comm_map[t][a]] = 1'b1;
          ready[comm_map[t][a]]  = 1'b1;
          for (int s = 0; s < NUM_THREADS; s++) begin
            if (pending_preg[s].valid && int'(pending_preg[s].preg) == comm_map[t][a]) begin
              ready[comm_map[t][a]] = 1'b0;
            end
          end
        end
      end
    end
    for (int p = 0; p < NUM_PREGS; p++) begin
      bit taken;
      taken = mapped[p];
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!taken && thread_runs(cfg, t[0]) && !map_live[t] && next_areg[t] < NUM_AREGS) begin
          comm_map[t][next_areg[t]] = p;
          next_areg[t]++;
          ready[p] = 1'b1;
          taken = 1'b1;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!taken && fill[t] < quota[t]) begin
          fifo[t][fill[t]] = p;
          fill[t]++;
          taken = 1'b1;
        end
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      spec_map[t]   = comm_map[t];
      spec_ptr[t]   = 0;
      commit_ptr[t] = 0;
      tail_ptr[t]   = fill[t];
      map_live[t]   = thread_runs(cfg, t[0]);
      for (int c = 0; c < NUM_CKPTS; c++) begin
        ckpt_busy[t][c]  = 1'b0;
        ckpt_older[t][c] = '0;
      end
      rob[t].delete();
    end
    exp_rn1.live = 1'b0;
    exp_rn2.live = 1'b0;
    exp_ds.live  = 1'b0;
  endtask

  // Expected register copies of a mode switch and the register file after them
  typedef struct {
    int src;
    int dst;
    bit zero;
  } copy_t;

  copy_t            exp_copies[        $];
  copy_t            got_copies[        $];
  logic  [XLEN-1:0] exp_rf    [NUM_PREGS];

  task automatic model_copies(bit zero);
    exp_copies.delete();
    for (int p = 0; p < NUM_PREGS; p++) exp_rf[p] = rf_model[p];
    for (int a = 1; a < NUM_AREGS; a++) begin
      copy_t copy;
      copy.src  = comm_map[0][a];
      copy.dst  = comm_map[1][a];
      copy.zero = zero;
      exp_copies.push_back(copy);
      exp_rf[copy.dst] = zero ? '0 : rf_model[copy.src];
    end
  endtask

  // Record the copy stream in port order
  always @(posedge clk) begin
    for (int k = 0; k < NUM_WB_PORTS; k++) begin
      if (rst_n && rf_copy[k].valid) begin
        copy_t copy;
        copy.src  = int'(rf_copy[k].src);
        copy.dst  = int'(rf_copy[k].dst);
        copy.zero = rf_copy[k].zero;
        got_copies.push_back(copy);
      end
    end
  end

  // Release checkpoints everywhere they are tracked
  task automatic model_release(int t, br_mask_t release_mask);
    for (int c = 0; c < NUM_CKPTS; c++) begin
      if (release_mask[c]) ckpt_busy[t][c] = 1'b0;
      ckpt_older[t][c] = ckpt_older[t][c] & ~release_mask;
    end
    for (int i = 0; i < rob[t].size(); i++) rob[t][i].mask = rob[t][i].mask & ~release_mask;
  endtask

  // Rename a group into the model
  task automatic model_rename(ref group_t group, input br_mask_t clear_now);
    br_mask_t group_ckpts;
    group_ckpts = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      uop_t uop;
      if (!group.valid[k]) continue;
      uop = group.uop[k];
      group.prs1[k] = uop.rs1_used ? spec_map[group.thread][uop.rs1] : 0;
      group.prs2[k] = uop.rs2_used ? spec_map[group.thread][uop.rs2] : 0;
      group.old_prd[k] = uop.rd_used ? spec_map[group.thread][uop.rd] : 0;
      group.prd[k] = 0;
      if (uop.rd_used) begin
        group.prd[k] = fifo[group.thread][spec_ptr[group.thread]%FL_DEPTH];
        spec_ptr[group.thread]++;
        spec_map[group.thread][uop.rd] = group.prd[k];
      end
      group.mask[k] = (busy_mask(group.thread) & ~clear_now) | group_ckpts;
      group.ckpt_valid[k] = uop.needs_ckpt;
      group.ckpt_id[k] = 0;
      if (uop.needs_ckpt) begin
        int id;
        id = -1;
        for (int c = NUM_CKPTS - 1; c >= 0; c--) begin
          if (!ckpt_busy[group.thread][c] && !group_ckpts[c]) id = c;
        end
        if (id < 0) fail("model ran out of checkpoints");
        group.ckpt_id[k] = id;
        group_ckpts[id] = 1'b1;
        ckpt_map[group.thread][id] = spec_map[group.thread];
        ckpt_ptr[group.thread][id] = spec_ptr[group.thread];
        ckpt_older[group.thread][id] = group.mask[k];
      end
    end
    for (int c = 0; c < NUM_CKPTS; c++) begin
      if (group_ckpts[c]) ckpt_busy[group.thread][c] = 1'b1;
    end
  endtask

  function automatic uop_t random_uop(bit branch);
    uop_t uop;
    uop = '0;
    uop.fu = branch ? FU_BRANCH : FU_ALU;
    uop.rs1 = AREG_W'(rand_range(0, NUM_AREGS - 1));
    uop.rs2 = AREG_W'(rand_range(0, NUM_AREGS - 1));
    uop.rd = AREG_W'(rand_range(0, NUM_AREGS - 1));
    uop.rs1_used = uop.rs1 != 0 && chance(85);
    uop.rs2_used = uop.rs2 != 0 && chance(60);
    uop.rd_used = uop.rd != 0 && chance(branch ? 30 : 85);
    uop.needs_ckpt = branch;
    return uop;
  endfunction

  function automatic bit thread_ok(int t);
    if (!thread_runs(cfg, t[0])) return 1'b0;
    if (!parked_traffic && cfg == CFG_SPLIT_PARKED && t == 1) return 1'b0;
    return 1'b1;
  endfunction

  // Random plan for one cycle
  task automatic random_plan();
    int free_regs;
    int free_ckpts;
    plan_group = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      plan_flush[t]  = 1'b0;
      plan_retire[t] = 0;
    end
    plan_rebuild = 1'b0;
    plan_switch = 1'b0;
    plan_clear_count = 0;
    plan_wake.delete();
    plan_spec_wake = -1;
    plan_confirm   = 1'b0;
    for (int k = 0; k < GROUP_WIDTH; k++) plan_hold[k] = 1'b0;
    if (busy || !rst_n) return;

    // Resolve branches
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!thread_ok(t)) continue;
      if (chance(prob_thread_flush)) begin
        plan_flush[t] = 1'b1;
        plan_flush_kind[t] = FLUSH_THREAD;
      end else if (chance(prob_mispredict)) begin
        int candidates[$];
        for (int i = 0; i < rob[t].size(); i++)
        if (rob[t][i].ckpt_valid && !rob[t][i].resolved) candidates.push_back(i);
        if (candidates.size() > 0) begin
          int pick;
          pick = candidates[rand_range(0, candidates.size()-1)];
          plan_flush[t] = 1'b1;
          plan_flush_kind[t] = FLUSH_BRANCH;
          plan_flush_ckpt[t] = rob[t][pick].ckpt_id;
        end
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (chance(prob_clear)) begin
        int t;
        int candidates[$];
        t = rand_range(0, NUM_THREADS - 1);
        for (int i = 0; i < rob[t].size(); i++) begin
          bit killed;
          killed = plan_flush[t] && (plan_flush_kind[t] != FLUSH_BRANCH
              || rob[t][i].mask[plan_flush_ckpt[t]]
              || rob[t][i].ckpt_id == plan_flush_ckpt[t]);
          if (rob[t][i].ckpt_valid && !rob[t][i].resolved && !killed) candidates.push_back(i);
        end
        for (int j = 0; j < plan_clear_count; j++) begin
          foreach (candidates[i]) begin
            if (plan_clear_thread[j] == t && rob[t][candidates[i]].ckpt_id == plan_clear_ckpt[j]) begin
              candidates.delete(i);
              break;
            end
          end
        end
        if (candidates.size() > 0) begin
          int pick;
          pick = candidates[rand_range(0, candidates.size()-1)];
          plan_clear_thread[plan_clear_count] = t;
          plan_clear_ckpt[plan_clear_count] = rob[t][pick].ckpt_id;
          plan_clear_count++;
        end
      end
    end

    // Retire and wake
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (chance(prob_retire)) plan_retire[t] = rand_range(1, GROUP_WIDTH);
    end
    for (int w = 0; w < NUM_WAKEUP - 1; w++) begin
      if (chance(prob_wake)) begin
        int t;
        t = rand_range(0, NUM_THREADS - 1);
        if (rob[t].size() > 0) begin
          int i;
          i = rand_range(0, rob[t].size() - 1);
          if (rob[t][i].writes && !rob[t][i].woken) begin
            plan_wake.push_back(rob[t][i].prd);
            rob[t][i].woken = 1'b1;
          end
        end
      end
    end
    if (chance(20)) plan_spec_wake = rand_range(0, NUM_PREGS - 1);
    if (chance(20)) begin
      int t;
      t = rand_range(0, NUM_THREADS - 1);
      if (rob[t].size() > 0) begin
        int i;
        i = rand_range(0, rob[t].size() - 1);
        if (rob[t][i].writes && !rob[t][i].woken) begin
          plan_confirm = 1'b1;
          plan_confirm_preg = rob[t][i].prd;
          plan_confirm_hit = chance(50);
          if (plan_confirm_hit) rob[t][i].woken = 1'b1;
        end
      end
    end

    // New group within the free registers and checkpoints
    if (chance(prob_group)) begin
      int t;
      t = rand_range(0, NUM_THREADS - 1);
      if (!thread_ok(t)) t = 1 - t;
      if (thread_ok(t) && rob[t].size() < ROB_LIMIT) begin
        free_regs  = model_free(t);
        free_ckpts = 0;
        for (int c = 0; c < NUM_CKPTS; c++) free_ckpts += !ckpt_busy[t][c];
        plan_thread = t;
        plan_size   = 0;
        for (int k = 0; k < rand_range(1, GROUP_WIDTH); k++) begin
          uop_t uop;
          uop = random_uop(chance(prob_branch));
          if (uop.rd_used && free_regs == 0) break;
          if (uop.needs_ckpt && free_ckpts == 0) break;
          free_regs -= uop.rd_used;
          free_ckpts -= uop.needs_ckpt;
          plan_uop[k] = uop;
          plan_size++;
        end
        plan_group = plan_size > 0;
      end
    end
  endtask

  function automatic void clear_plan();
    plan_group = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      plan_flush[t]  = 1'b0;
      plan_retire[t] = 0;
    end
    plan_rebuild = 1'b0;
    plan_switch = 1'b0;
    plan_clear_count = 0;
    plan_wake.delete();
    plan_spec_wake = -1;
    plan_confirm   = 1'b0;
    for (int k = 0; k < GROUP_WIDTH; k++) plan_hold[k] = 1'b0;
  endfunction

  // Drive the plan onto the ports
  task automatic drive_plan();
    rn1_valid = '0;
    rn1_uop = '0;
    rn1_thread = plan_group ? plan_thread[0] : 1'b0;
    if (plan_group) begin
      for (int k = 0; k < plan_size; k++) begin
        rn1_valid[k] = 1'b1;
        rn1_uop[k]   = plan_uop[k];
      end
    end
    flush = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (plan_rebuild) begin
        flush[t].valid = 1'b1;
        flush[t].kind  = FLUSH_RECOVERY;
      end else if (plan_flush[t]) begin
        flush[t].valid = 1'b1;
        flush[t].kind = plan_flush_kind[t];
        flush[t].ckpt_id = CKPT_ID_W'(plan_flush_ckpt[t]);
      end
    end
    mode_switch = '0;
    mode_switch.valid = plan_switch;
    mode_switch.t1_init = plan_t1_init;
    br_clear = '0;
    for (int j = 0; j < plan_clear_count; j++) begin
      br_clear[j].valid   = 1'b1;
      br_clear[j].thread  = plan_clear_thread[j][0];
      br_clear[j].ckpt_id = CKPT_ID_W'(plan_clear_ckpt[j]);
    end

    // Retire the oldest entries whose older branches are resolved
    retire = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < plan_retire[t] && k < rob[t].size(); k++) begin
        if (rob[t][k].mask != '0 || (rob[t][k].ckpt_valid && !rob[t][k].resolved)) begin
          plan_retire[t] = k;
          break;
        end
        retire[t][k].valid = 1'b1;
        retire[t][k].rd_used = rob[t][k].writes;
        retire[t][k].rd = rob[t][k].rd;
        retire[t][k].prd = PREG_W'(rob[t][k].prd);
        retire[t][k].old_prd = PREG_W'(rob[t][k].old_prd);
      end
      if (plan_retire[t] > rob[t].size()) plan_retire[t] = rob[t].size();
    end

    wakeup = '0;
    foreach (plan_wake[i]) begin
      wakeup[i].valid = 1'b1;
      wakeup[i].preg  = PREG_W'(plan_wake[i]);
    end
    if (plan_spec_wake >= 0) begin
      wakeup[NUM_WAKEUP-1].valid = 1'b1;
      wakeup[NUM_WAKEUP-1].preg = PREG_W'(plan_spec_wake);
      wakeup[NUM_WAKEUP-1].speculative = 1'b1;
    end
    load_confirm = '0;
    if (plan_confirm) begin
      load_confirm.valid = 1'b1;
      load_confirm.preg  = PREG_W'(plan_confirm_preg);
      load_confirm.hit   = plan_confirm_hit;
    end
  endtask

  function automatic bit woken_now(int preg);
    foreach (plan_wake[i]) if (plan_wake[i] == preg) return 1'b1;
    return plan_confirm && plan_confirm_hit && plan_confirm_preg == preg;
  endfunction

  // Compare the dispatch stage with the model
  task automatic check_outputs();
    if (exp_counts_valid && !busy) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (int'(freelist_count[t]) != exp_count[t]) begin
          fail($sformatf(
               "thread %0d free count %0d, expected %0d", t, freelist_count[t], exp_count[t]));
        end
        if (int'(ckpt_free[t]) != exp_ckpt_free[t]) begin
          fail($sformatf(
               "thread %0d free checkpoints %0d, expected %0d", t, ckpt_free[t], exp_ckpt_free[t]));
        end
      end
    end
    if (err.valid) begin
      err_seen[err.kind]++;
      last_err = err;
      if (!errors_expected)
        fail($sformatf("unexpected error %s syndrome %h", err.kind.name(), err.syndrome));
    end
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      bit expected_valid;
      expected_valid = exp_ds.live && exp_ds.valid[k];
      if (ds_valid[k] !== expected_valid) begin
        fail($sformatf("slot %0d valid %b, expected %b", k, ds_valid[k], expected_valid));
        continue;
      end
      if (!expected_valid) continue;
      checked_uops++;
      if (ds_thread !== exp_ds.thread[0]) fail("dispatch thread differs");
      if (ds_uop[k].hold !== exp_ds.hold[k]) begin
        fail($sformatf("slot %0d hold %b, expected %b", k, ds_uop[k].hold, exp_ds.hold[k]));
      end
      if (ds_uop[k].hold) begin
        hold_seen++;
        continue;
      end
      if (exp_ds.uop[k].rs1_used && int'(ds_uop[k].prs1) != exp_ds.prs1[k]) begin
        fail($sformatf("slot %0d prs1 %0d, expected %0d", k, ds_uop[k].prs1, exp_ds.prs1[k]));
      end
      if (exp_ds.uop[k].rs2_used && int'(ds_uop[k].prs2) != exp_ds.prs2[k]) begin
        fail($sformatf("slot %0d prs2 %0d, expected %0d", k, ds_uop[k].prs2, exp_ds.prs2[k]));
      end
      if (exp_ds.uop[k].rd_used && int'(ds_uop[k].prd) != exp_ds.prd[k]) begin
        fail($sformatf("slot %0d prd %0d, expected %0d", k, ds_uop[k].prd, exp_ds.prd[k]));
      end
      if (exp_ds.uop[k].rd_used && int'(ds_uop[k].old_prd) != exp_ds.old_prd[k]) begin
        fail($sformatf("slot %0d old_prd %0d, expected %0d", k, ds_uop[k].old_prd, exp_ds.old_prd[k]
             ));
      end
      if (ds_uop[k].ckpt_valid !== exp_ds.ckpt_valid[k]
          || (exp_ds.ckpt_valid[k] && int'(ds_uop[k].ckpt_id) != exp_ds.ckpt_id[k])) begin
        fail($sformatf(
             "slot %0d checkpoint %b/%0d, expected %b/%0d",
             k,
             ds_uop[k].ckpt_valid,
             ds_uop[k].ckpt_id,
             exp_ds.ckpt_valid[k],
             exp_ds.ckpt_id[k]
             ));
      end
      if (ds_uop[k].br_mask !== exp_ds.mask[k]) begin
        fail($sformatf("slot %0d br_mask %b, expected %b", k, ds_uop[k].br_mask, exp_ds.mask[k]));
      end
      if (exp_ds.uop[k].rs1_used && ds_uop[k].prs1_ready !== (ready[exp_ds.prs1[k]] || woken_now(
              exp_ds.prs1[k]
          ))) begin
        fail($sformatf("slot %0d prs1_ready %b", k, ds_uop[k].prs1_ready));
      end
      if (exp_ds.uop[k].rs2_used && ds_uop[k].prs2_ready !== (ready[exp_ds.prs2[k]] || woken_now(
              exp_ds.prs2[k]
          ))) begin
        fail($sformatf("slot %0d prs2_ready %b", k, ds_uop[k].prs2_ready));
      end
    end
  endtask

  // Apply this cycle's events to the model, as the clock edge does
  task automatic model_edge();
    br_mask_t clear_now[NUM_THREADS];
    group_t   group;

    for (int t = 0; t < NUM_THREADS; t++) clear_now[t] = '0;
    for (int j = 0; j < plan_clear_count; j++) begin
      clear_now[plan_clear_thread[j]][plan_clear_ckpt[j]] = 1'b1;
    end

    // Dispatch the group in its last rename stage, up to a held micro-op
    if (exp_ds.live && !(plan_flush[exp_ds.thread] || plan_rebuild || plan_switch)) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        rob_entry_t entry;
        if (!exp_ds.valid[k] || exp_ds.hold[k]) break;
        entry.rd = exp_ds.uop[k].rd;
        entry.writes = exp_ds.uop[k].rd_used;
        entry.prd = exp_ds.prd[k];
        entry.old_prd = exp_ds.old_prd[k];
        entry.ckpt_valid = exp_ds.ckpt_valid[k];
        entry.ckpt_id = exp_ds.ckpt_id[k];
        entry.mask = exp_ds.mask[k] & ~clear_now[exp_ds.thread];
        entry.resolved = 1'b0;
        entry.woken = 1'b0;
        rob[exp_ds.thread].push_back(entry);
      end
    end

    // Rename the new group unless its thread is flushed now
    group.live = 1'b0;
    if (plan_group) begin
      group.live   = !(plan_flush[plan_thread] || plan_rebuild || plan_switch);
      group.thread = plan_thread;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        group.valid[k] = k < plan_size;
        group.uop[k]   = plan_uop[k];
        group.hold[k]  = plan_hold[k];
      end
      if (group.live) model_rename(group, clear_now[plan_thread]);
    end

    // Ready table
    if (group.live) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (group.valid[k] && group.uop[k].rd_used && !group.hold[k]) ready[group.prd[k]] = 1'b0;
      end
    end
    foreach (plan_wake[i]) ready[plan_wake[i]] = 1'b1;
    if (plan_confirm && plan_confirm_hit) ready[plan_confirm_preg] = 1'b1;

    // Checkpoint releases by correct branches
    for (int j = 0; j < plan_clear_count; j++) begin
      int t;
      t = plan_clear_thread[j];
      for (int i = 0; i < rob[t].size(); i++) begin
        if (rob[t][i].ckpt_valid && rob[t][i].ckpt_id == plan_clear_ckpt[j])
          rob[t][i].resolved = 1'b1;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) model_release(t, clear_now[t]);
    if (exp_rn2.live) begin
      for (int k = 0; k < GROUP_WIDTH; k++) exp_rn2.mask[k] &= ~clear_now[exp_rn2.thread];
    end

    // Retirement
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < plan_retire[t]; k++) begin
        rob_entry_t entry;
        entry = rob[t].pop_front();
        if (entry.writes) begin
          if (fifo[t][commit_ptr[t]%FL_DEPTH] != entry.prd) fail("model free list out of order");
          commit_ptr[t]++;
          comm_map[t][entry.rd] = entry.prd;
          fifo[t][tail_ptr[t]%FL_DEPTH] = entry.old_prd;
          tail_ptr[t]++;
        end
      end
    end

    // Flushes
    exp_ds  = exp_rn2;
    exp_rn2 = group;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!plan_flush[t] || plan_rebuild) continue;
      if (exp_ds.live && exp_ds.thread == t) exp_ds.live = 1'b0;
      if (exp_rn2.live && exp_rn2.thread == t) exp_rn2.live = 1'b0;
      if (plan_flush_kind[t] == FLUSH_BRANCH) begin
        int c;
        br_mask_t release_mask;
        c = plan_flush_ckpt[t];
        release_mask = '0;
        release_mask[c] = 1'b1;
        for (int d = 0; d < NUM_CKPTS; d++) if (ckpt_older[t][d][c]) release_mask[d] = 1'b1;
        spec_map[t] = ckpt_map[t][c];
        spec_ptr[t] = ckpt_ptr[t][c];
        while (rob[t].size() > 0 && rob[t][$].mask[c]) void'(rob[t].pop_back());
        for (int i = 0; i < rob[t].size(); i++)
        if (rob[t][i].ckpt_valid && rob[t][i].ckpt_id == c) rob[t][i].resolved = 1'b1;
        model_release(t, release_mask);
      end else begin
        spec_map[t] = comm_map[t];
        spec_ptr[t] = commit_ptr[t];
        rob[t].delete();
        model_release(t, '1);
      end
    end
    if (plan_rebuild || plan_switch) model_rebuild();
    if (plan_switch && plan_t1_init inside {T1_COPY, T1_RESET})
      model_copies(plan_t1_init == T1_RESET);

    for (int t = 0; t < NUM_THREADS; t++) begin
      exp_count[t] = model_free(t);
      exp_ckpt_free[t] = NUM_CKPTS - popcount_mask(busy_mask(t));
    end
  endtask

  // One clock cycle: drive, check, advance the model
  task automatic step();
    drive_plan();
    #2;
    check_outputs();
    model_edge();
    @(posedge clk);
    #1;
    cycle_count++;
    exp_counts_valid = 1'b1;
  endtask

  task automatic idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      clear_plan();
      step();
    end
  endtask

  // Wait for the rebuild and check its length
  task automatic wait_rebuild();
    int cycles;
    cycles = 0;
    while (busy) begin
      clear_plan();
      step();
      cycles++;
      if (cycles > 4 * REBUILD_CYCLES) begin
        fail("rebuild does not finish");
        return;
      end
    end
    if (cycles != REBUILD_CYCLES && cycles != REBUILD_CYCLES - 1) begin
      fail($sformatf("rebuild took %0d cycles", cycles));
    end
  endtask

  task automatic recovery();
    clear_plan();
    plan_rebuild = 1'b1;
    step();
    wait_rebuild();
  endtask

  task automatic random_cycles(int cycles);
    for (int i = 0; i < cycles; i++) begin
      random_plan();
      step();
    end
  endtask

  // Quiesce: no new groups, resolve and retire everything
  task automatic drain();
    int guard;
    guard = 0;
    idle(3);
    while ((rob[0].size() > 0 || rob[1].size() > 0) && guard < 400) begin
      clear_plan();
      for (int t = 0; t < NUM_THREADS; t++) begin
        plan_retire[t] = GROUP_WIDTH;
        for (int i = 0; i < rob[t].size(); i++) begin
          if (rob[t][i].ckpt_valid && !rob[t][i].resolved && plan_clear_count < 2) begin
            plan_clear_thread[plan_clear_count] = t;
            plan_clear_ckpt[plan_clear_count]   = rob[t][i].ckpt_id;
            plan_clear_count++;
            break;
          end
        end
      end
      step();
      guard++;
    end
    idle(2);
  endtask

  int failed_mark = 0;

  function automatic bit clean_since_mark();
    return failed == failed_mark;
  endfunction

  task automatic check(bit condition, string name);
    failed_mark = failed;
    if (condition) begin
      passed++;
      $display("[%0t] PASS %s", $time, name);
    end else begin
      failed++;
      $error("[%0t] FAIL %s", $time, name);
    end
  endtask

  // Upset injection on stored state, through force and release
  logic [              NUM_THREADS*MAP_BITS-1:0]           force_map;
  logic [                          FL_DEPTH-1:0][PREG_W:0] force_entries;
  logic [                            FL_PTR_W:0]           force_ptr;
  logic [                         NUM_PREGS-1:0]           force_alloc;
  logic [    NUM_THREADS*NUM_CKPTS*MAP_BITS-1:0]           force_ckpt;
  logic [NUM_THREADS*NUM_CKPTS*(FL_PTR_W+1)-1:0]           force_ckpt_ptr;

  task automatic flip_spec(int copy, int t, int areg, int bit_index);
    logic [NUM_THREADS*MAP_BITS-1:0] value;
    int position;
    position = t * MAP_BITS + (areg - 1) * MAP_CODE_W + bit_index;
    if (copy == 0) begin
      value = dut.u_maps.spec_a_q;
      value[position] = ~value[position];
      force_map = value;
      force dut.u_maps.spec_a_q = force_map;
      #1 release dut.u_maps.spec_a_q;
    end else begin
      value = dut.u_maps.spec_b_q;
      value[position] = ~value[position];
      force_map = value;
      force dut.u_maps.spec_b_q = force_map;
      #1 release dut.u_maps.spec_b_q;
    end
  endtask

  task automatic set_spec(int copy, int t, int areg, logic [MAP_CODE_W-1:0] code);
    logic [NUM_THREADS*MAP_BITS-1:0] value;
    int position;
    position = t * MAP_BITS + (areg - 1) * MAP_CODE_W;
    if (copy == 0) begin
      value = dut.u_maps.spec_a_q;
      value[position+:MAP_CODE_W] = code;
      force_map = value;
      force dut.u_maps.spec_a_q = force_map;
      #1 release dut.u_maps.spec_a_q;
    end else begin
      value = dut.u_maps.spec_b_q;
      value[position+:MAP_CODE_W] = code;
      force_map = value;
      force dut.u_maps.spec_b_q = force_map;
      #1 release dut.u_maps.spec_b_q;
    end
  endtask

  task automatic flip_comm(int copy, int t, int areg, int bit_index);
    logic [NUM_THREADS*MAP_BITS-1:0] value;
    int position;
    position = t * MAP_BITS + (areg - 1) * MAP_CODE_W + bit_index;
    if (copy == 0) begin
      value = dut.u_maps.comm_a_q;
      value[position] = ~value[position];
      force_map = value;
      force dut.u_maps.comm_a_q = force_map;
      #1 release dut.u_maps.comm_a_q;
    end else begin
      value = dut.u_maps.comm_b_q;
      value[position] = ~value[position];
      force_map = value;
      force dut.u_maps.comm_b_q = force_map;
      #1 release dut.u_maps.comm_b_q;
    end
  endtask

  function automatic logic [MAP_CODE_W-1:0] spec_code(int copy, int t, int areg);
    logic [NUM_THREADS*MAP_BITS-1:0] value;
    value = copy == 0 ? dut.u_maps.spec_a_q : dut.u_maps.spec_b_q;
    return value[t*MAP_BITS+(areg-1)*MAP_CODE_W+:MAP_CODE_W];
  endfunction

  function automatic logic [MAP_CODE_W-1:0] comm_code(int copy, int t, int areg);
    logic [NUM_THREADS*MAP_BITS-1:0] value;
    value = copy == 0 ? dut.u_maps.comm_a_q : dut.u_maps.comm_b_q;
    return value[t*MAP_BITS+(areg-1)*MAP_CODE_W+:MAP_CODE_W];
  endfunction

  // Overwrite the free-list entry at the speculative pointer of thread 0
  task automatic set_fl_entry(int offset, logic [PREG_W:0] entry);
    logic [FL_DEPTH-1:0][PREG_W:0] value;
    value = dut.g_freelist[0].u_freelist.entry_q;
    value[(spec_ptr[0]+offset)%FL_DEPTH] = entry;
    force_entries = value;
    force dut.g_freelist[0].u_freelist.entry_q = force_entries;
    #1 release dut.g_freelist[0].u_freelist.entry_q;
  endtask

  task automatic flip_spec_ptr(int bit_index);
    logic [FL_PTR_W:0] value;
    value = dut.g_freelist[0].u_freelist.spec_q;
    value[bit_index] = ~value[bit_index];
    force_ptr = value;
    force dut.g_freelist[0].u_freelist.spec_q = force_ptr;
    #1 release dut.g_freelist[0].u_freelist.spec_q;
  endtask

  task automatic flip_commit_ptr();
    force_ptr = dut.g_freelist[0].u_freelist.commit_q;
    force_ptr[FL_PTR_W] = ~force_ptr[FL_PTR_W];
    force dut.g_freelist[0].u_freelist.commit_q = force_ptr;
    #1 release dut.g_freelist[0].u_freelist.commit_q;
  endtask

  task automatic flip_alloc(int preg);
    logic [NUM_PREGS-1:0] value;
    value = dut.u_regstate.alloc_q;
    value[preg] = ~value[preg];
    force_alloc = value;
    force dut.u_regstate.alloc_q = force_alloc;
    #1 release dut.u_regstate.alloc_q;
  endtask

  task automatic flip_ckpt(int c, int areg, int bit_index);
    force_ckpt = dut.u_ckpt.map_a_q;
    force_ckpt[c*MAP_BITS+(areg-1)*MAP_CODE_W+bit_index] ^= 1'b1;
    force dut.u_ckpt.map_a_q = force_ckpt;
    #1 release dut.u_ckpt.map_a_q;
  endtask

  task automatic flip_ckpt_ptr(int c);
    force_ckpt_ptr = dut.u_ckpt.ptr_q;
    force_ckpt_ptr[c*(FL_PTR_W+1)+FL_PTR_W] ^= 1'b1;
    force dut.u_ckpt.ptr_q = force_ckpt_ptr;
    #1 release dut.u_ckpt.ptr_q;
  endtask

  // Send one chosen group on thread 0
  task automatic send_uop(int slot, int rs1, int rs2, int rd, bit branch = 1'b0);
    uop_t uop;
    uop = '0;
    uop.fu = FU_ALU;
    uop.rs1 = AREG_W'(rs1);
    uop.rs2 = AREG_W'(rs2);
    uop.rd = AREG_W'(rd);
    uop.rs1_used = rs1 != 0;
    uop.rs2_used = rs2 != 0;
    uop.rd_used = rd != 0;
    uop.needs_ckpt = branch;
    plan_uop[slot] = uop;
    plan_group = 1'b1;
    plan_thread = 0;
    if (slot + 1 > plan_size) plan_size = slot + 1;
  endtask

  function automatic void new_group();
    clear_plan();
    plan_size = 0;
  endfunction

  function automatic int errors_of(err_kind_e kind);
    return err_seen.exists(kind) ? err_seen[kind] : 0;
  endfunction

  function automatic void clear_errors();
    err_seen.delete();
    hold_seen = 0;
  endfunction

  task automatic expect_clean_entry(int t, int areg, string name);
    logic [MAP_CODE_W-1:0] expected;
    expected = encode(spec_map[t][areg]);
    check(spec_code(0, t, areg) == expected && spec_code(1, t, areg) == expected, $sformatf(
          "%s: both copies of x%0d hold the clean codeword", name, areg));
  endtask

  // Tests
  task automatic test_random(int cycles, string name);
    int checked_before;
    checked_before = checked_uops;
    $display("[%0t] random traffic: %s, %0d cycles", $time, name, cycles * scale);
    random_cycles(cycles * scale);
    drain();
    check(clean_since_mark() && checked_uops > checked_before, $sformatf(
          "%s (%0d micro-ops checked)", name, checked_uops - checked_before));
  endtask

  task automatic test_map_single(int copy);
    bit single_ok;
    int areg;
    int bit_index;
    $display("[%0t] single-bit upset in copy %s", $time, copy ? "B" : "A");
    errors_expected = 1'b1;
    clear_errors();
    areg = rand_range(1, NUM_AREGS - 1);
    bit_index = rand_range(0, MAP_CODE_W - 1);
    flip_spec(copy, 0, areg, bit_index);
    new_group();
    send_uop(0, areg, 0, 0);
    step();
    new_group();
    send_uop(0, 0, areg, 0);
    send_uop(1, areg, areg, 0);
    step();
    idle(4);
    single_ok = errors_of(ERR_MAP_CORRECTED) == 1 && errors_of(ERR_MAP_SPECULATIVE) == 0;
    check(single_ok && hold_seen == 0, $sformatf(
          "copy %s bit %0d of x%0d corrected once", copy ? "B" : "A", bit_index, areg));
    check(last_err.syndrome[4:0] == areg[4:0] && last_err.syndrome[5+copy] == 1'b1,
          "corrected syndrome names the entry and copy");
    expect_clean_entry(0, areg, "write-back");
    errors_expected = 1'b0;
  endtask

  task automatic test_map_double(int copy);
    int areg;
    $display("[%0t] double-bit upset in copy %s", $time, copy ? "B" : "A");
    errors_expected = 1'b1;
    clear_errors();
    areg = rand_range(1, NUM_AREGS - 1);
    flip_spec(copy, 0, areg, 1);
    flip_spec(copy, 0, areg, 4);
    new_group();
    send_uop(0, 0, areg, 0);
    step();
    idle(4);
    check(errors_of(ERR_MAP_CORRECTED) >= 1 && hold_seen == 0, $sformatf(
          "copy %s uncorrectable, the other copy used", copy ? "B" : "A"));
    check(last_err.syndrome[7+copy] == 1'b1, "syndrome marks the uncorrectable copy");
    expect_clean_entry(0, areg, "write-back from the good copy");
    errors_expected = 1'b0;
  endtask

  task automatic test_map_both_single();
    int areg;
    $display("[%0t] single-bit upsets of one entry in both copies", $time);
    errors_expected = 1'b1;
    clear_errors();
    areg = rand_range(1, NUM_AREGS - 1);
    flip_spec(0, 0, areg, 2);
    flip_spec(1, 0, areg, 9);
    new_group();
    send_uop(0, areg, 0, 0);
    step();
    idle(4);
    check(errors_of(ERR_MAP_CORRECTED) >= 1 && hold_seen == 0, "both copies corrected and agree");
    expect_clean_entry(0, areg, "both-copy write-back");
    errors_expected = 1'b0;
  endtask

  task automatic test_map_fatal(bit disagree);
    int areg;
    logic [MAP_CODE_W-1:0] upset_a;
    logic [MAP_CODE_W-1:0] upset_b;
    $display("[%0t] speculative entry %s", $time,
             disagree ? "copies disagree" : "uncorrectable in both copies");
    errors_expected = 1'b1;
    clear_errors();
    areg = rand_range(1, NUM_AREGS - 1);
    dut.u_checker.check_enable = 1'b0;
    if (disagree) begin
      set_spec(1, 0, areg, encode((spec_map[0][areg] + 1) % NUM_PREGS));
    end else begin
      flip_spec(0, 0, areg, 0);
      flip_spec(0, 0, areg, 3);
      flip_spec(1, 0, areg, 5);
      flip_spec(1, 0, areg, 6);
    end
    upset_a = spec_code(0, 0, areg);
    upset_b = spec_code(1, 0, areg);
    new_group();
    send_uop(0, 0, 0, 0);
    send_uop(1, areg, 0, 0);
    plan_hold[1] = 1'b1;
    step();
    idle(3);
    check(hold_seen == 1 && errors_of(ERR_MAP_SPECULATIVE) == 1,
          "micro-op held, speculative map error");
    check(spec_code(0, 0, areg) == upset_a && spec_code(1, 0, areg) == upset_b,
          "entry left to the rebuild, not written back");
    check(
        last_err.syndrome[4:0] == areg[4:0] && last_err.syndrome[12:11] == 2'd1
          && last_err.syndrome[9] == disagree,
        "syndrome names entry, slot and kind");
    recovery();
    dut.u_checker.check_enable = 1'b1;
    expect_clean_entry(0, areg, "rebuild restored the speculative entry");
    errors_expected = 1'b0;
  endtask

  // A corrected entry whose write-back meets a rename write of the same entry
  task automatic test_scrub_race(int iterations);
    int bad;
    $display("[%0t] scrub against rename writes, %0d iterations", $time, iterations);
    errors_expected = 1'b1;
    bad = 0;
    for (int i = 0; i < iterations; i++) begin
      int areg;
      int pattern;
      areg = rand_range(1, NUM_AREGS - 1);
      pattern = i % 4;
      if (model_free(0) < 8) drain();
      flip_spec(i % 2, 0, areg, rand_range(0, MAP_CODE_W - 1));
      new_group();
      case (pattern)
        // Same group reads and then writes the entry
        0: begin
          send_uop(0, areg, 0, 0);
          send_uop(1, 0, 0, areg);
        end
        // The same micro-op reads and writes the entry
        1: send_uop(0, areg, 0, areg);
        // Next group writes the entry
        2: send_uop(0, areg, 0, 0);
        // Reads of the entry in rename 1 while the older group writes it in rename 2
        default: begin
          send_uop(0, 0, 0, areg);
        end
      endcase
      step();
      new_group();
      case (pattern)
        2: send_uop(0, 0, 0, areg);
        3: send_uop(0, areg, areg, 0);
        default: send_uop(0, areg, 0, 0);
      endcase
      step();
      new_group();
      send_uop(0, areg, 0, 0);
      step();
      idle(3);
      if (spec_code(
              0, 0, areg
          ) != encode(
              spec_map[0][areg]
          ) || spec_code(
              1, 0, areg
          ) != encode(
              spec_map[0][areg]
          )) begin
        bad++;
      end
      clear_plan();
      plan_retire[0] = GROUP_WIDTH;
      step();
      plan_retire[0] = GROUP_WIDTH;
      step();
    end
    drain();
    check(bad == 0 && clean_since_mark(), "scrub write-back never undoes a newer mapping");
    errors_expected = 1'b0;
  endtask

  task automatic test_checkpoints();
    int ids[$];
    $display("[%0t] restore with several checkpoints live", $time);
    drain();
    for (int i = 0; i < NUM_CKPTS; i++) begin
      new_group();
      send_uop(0, rand_range(1, 31), 0, rand_range(1, 31));
      send_uop(1, rand_range(1, 31), 0, rand_range(1, 31), 1'b1);
      send_uop(2, rand_range(1, 31), rand_range(1, 31), rand_range(1, 31));
      step();
    end
    idle(3);
    for (int i = 0; i < rob[0].size(); i++)
      if (rob[0][i].ckpt_valid) ids.push_back(rob[0][i].ckpt_id);
    check(ids.size() == NUM_CKPTS && ckpt_free[0] == 0, "every checkpoint of the thread live");
    clear_plan();
    plan_flush[0] = 1'b1;
    plan_flush_kind[0] = FLUSH_BRANCH;
    plan_flush_ckpt[0] = ids[1];
    step();
    idle(1);
    check(int'(ckpt_free[0]) == NUM_CKPTS - 1 && clean_since_mark(),
          "restore released its checkpoint and every younger one");
    new_group();
    for (int a = 0; a < GROUP_WIDTH; a++) send_uop(a, rand_range(1, 31), rand_range(1, 31), 0);
    step();
    idle(3);
    check(clean_since_mark(), "reads after the restore see the checkpoint state");
    drain();
  endtask

  // Upsets in checkpoint storage surface after the restore
  task automatic test_checkpoint_upsets();
    int areg;
    int id;
    $display("[%0t] upsets in checkpoint storage", $time);
    errors_expected = 1'b1;
    drain();
    clear_errors();
    areg = rand_range(1, NUM_AREGS - 1);
    new_group();
    send_uop(0, 1, 0, 2, 1'b1);
    send_uop(1, 3, 0, 4);
    step();
    idle(3);
    id = rob[0][0].ckpt_id;
    flip_ckpt(id, areg, rand_range(0, MAP_CODE_W - 1));
    clear_plan();
    plan_flush[0] = 1'b1;
    plan_flush_kind[0] = FLUSH_BRANCH;
    plan_flush_ckpt[0] = id;
    step();
    new_group();
    send_uop(0, areg, 0, 0);
    step();
    idle(3);
    check(errors_of(ERR_MAP_CORRECTED) >= 1 && hold_seen == 0,
          "restored checkpoint entry corrected at its next lookup");
    expect_clean_entry(0, areg, "checkpoint upset write-back");

    clear_errors();
    dut.u_checker.check_enable = 1'b0;
    new_group();
    send_uop(0, 1, 0, 5, 1'b1);
    step();
    idle(3);
    id = rob[0][rob[0].size()-1].ckpt_id;
    flip_ckpt_ptr(id);
    clear_plan();
    plan_flush[0] = 1'b1;
    plan_flush_kind[0] = FLUSH_BRANCH;
    plan_flush_ckpt[0] = id;
    step();
    new_group();
    send_uop(0, 1, 0, 6);
    plan_hold[0] = 1'b1;
    step();
    idle(3);
    check(hold_seen == 1 && errors_of(ERR_FREELIST) == 1 && last_err.syndrome[8],
          "checkpoint pointer parity found at the next pop");
    recovery();
    dut.u_checker.check_enable = 1'b1;
    errors_expected = 1'b0;
  endtask

  task automatic test_freelist_errors();
    int victim;
    $display("[%0t] free-list entry, pointer and allocation errors", $time);
    errors_expected = 1'b1;

    // Entry parity
    clear_errors();
    drain();
    dut.u_checker.check_enable = 1'b0;
    set_fl_entry(
        0, {~^fifo[0][spec_ptr[0]%FL_DEPTH][PREG_W-1:0], PREG_W'(fifo[0][spec_ptr[0]%FL_DEPTH])});
    new_group();
    send_uop(0, 1, 0, 5);
    plan_hold[0] = 1'b1;
    step();
    idle(3);
    check(hold_seen == 1 && errors_of(ERR_FREELIST) == 1 && last_err.syndrome[7],
          "entry parity error holds the micro-op");
    recovery();

    // Pointer parity
    clear_errors();
    flip_spec_ptr(FL_PTR_W);
    new_group();
    send_uop(0, 1, 0, 6);
    plan_hold[0] = 1'b1;
    step();
    idle(3);
    check(hold_seen == 1 && errors_of(ERR_FREELIST) == 1 && last_err.syndrome[8],
          "pointer parity error holds the micro-op");
    recovery();

    // Pop of an allocated register
    clear_errors();
    victim = comm_map[0][7];
    set_fl_entry(1, {^PREG_W'(victim), PREG_W'(victim)});
    new_group();
    send_uop(0, 1, 0, 8);
    send_uop(1, 2, 0, 9);
    plan_hold[1] = 1'b1;
    step();
    idle(3);
    check(hold_seen == 1 && errors_of(ERR_ALLOCATION
          ) == 1 && int'(last_err.syndrome[6:0]) == victim,
          "pop of a mapped register holds the micro-op");
    recovery();

    // Free of an unallocated register
    clear_errors();
    new_group();
    send_uop(0, 1, 0, 10);
    step();
    idle(3);
    flip_alloc(rob[0][0].old_prd);
    clear_plan();
    plan_retire[0] = 1;
    step();
    idle(2);
    check(errors_of(ERR_ALLOCATION) == 1 && last_err.syndrome[10],
          "free of an unallocated register");
    recovery();

    // Committed pointer parity at retirement
    clear_errors();
    new_group();
    send_uop(0, 1, 0, 11);
    step();
    idle(3);
    flip_commit_ptr();
    clear_plan();
    plan_retire[0] = 1;
    step();
    idle(2);
    check(errors_of(ERR_FREELIST) == 1 && last_err.syndrome[8] && last_err.syndrome[10],
          "committed pointer parity found at retirement");
    recovery();
    dut.u_checker.check_enable = 1'b1;
    check(clean_since_mark(), "free-list errors recovered by the rebuild");
    errors_expected = 1'b0;
  endtask

  task automatic test_committed_errors();
    int areg;
    $display("[%0t] committed map upsets found by the rebuild", $time);
    errors_expected = 1'b1;
    drain();
    clear_errors();
    areg = rand_range(1, NUM_AREGS - 1);
    flip_comm(0, 1, areg, rand_range(0, MAP_CODE_W - 1));
    flip_comm(1, 0, areg, rand_range(0, MAP_CODE_W - 1));
    recovery();
    check(errors_of(ERR_MAP_CORRECTED) == 2 && errors_of(ERR_MAP_COMMITTED) == 0,
          "single-bit committed upsets corrected by the scrub");
    check(comm_code(0, 1, areg) == encode(comm_map[1][areg]) && comm_code(1, 0, areg) == encode(
          comm_map[0][areg]), "scrub rewrote both copies");

    clear_errors();
    dut.u_checker.check_enable = 1'b0;
    flip_comm(0, 0, areg, 1);
    flip_comm(0, 0, areg, 2);
    flip_comm(1, 0, areg, 3);
    flip_comm(1, 0, areg, 5);
    clear_plan();
    plan_rebuild = 1'b1;
    step();
    wait_rebuild();
    check(errors_of(ERR_MAP_COMMITTED) == 1 && last_err.syndrome[10:0] != '0,
          "uncorrectable committed entry is fatal");

    // Restore the entry as a reset would
    rst_n = 1'b0;
    model_reset();
    idle(2);
    rst_n = 1'b1;
    model_rebuild();
    wait_rebuild();
    dut.u_checker.check_enable = 1'b1;
    errors_expected = 1'b0;
  endtask

  task automatic test_thread_flush();
    $display("[%0t] thread flush in traffic", $time);
    random_cycles(60);
    clear_plan();
    plan_flush[0] = 1'b1;
    plan_flush_kind[0] = FLUSH_THREAD;
    plan_flush[1] = 1'b1;
    plan_flush_kind[1] = FLUSH_THREAD;
    step();
    idle(2);
    check(clean_since_mark() && int'(ckpt_free[0]) == NUM_CKPTS && int'(ckpt_free[1]) == NUM_CKPTS,
          "thread flush releases every checkpoint");
    random_cycles(60);
    drain();
  endtask

  task automatic test_ready_after_rebuild();
    int preg;
    $display("[%0t] ready table after a rebuild with a pending register", $time);
    random_cycles(40);
    drain();
    preg = comm_map[0][3];
    pending_preg[0].valid = 1'b1;
    pending_preg[0].preg = PREG_W'(preg);
    recovery();
    check(dut.ready[preg] == 1'b0 && dut.ready[comm_map[0][4]] == 1'b1,
          "pending register stays not ready");
    pending_preg = '0;
    clear_plan();
    plan_wake.push_back(preg);
    step();
    check(dut.ready[preg] == 1'b1, "its later wakeup sets it ready");
  endtask

  task automatic test_configs();
    $display("[%0t] rebuild across configurations", $time);
    drain();
    cfg = CFG_SPLIT_PARKED;
    recovery();
    check(int'(freelist_count[0]) == NUM_PREGS - ARCH_REGS && freelist_count[1] == 0,
          "parked configuration gives thread 0 every register");
    test_random(300, "thread 1 parked");
    cfg = CFG_REDUNDANT;
    recovery();
    check(
        int'(freelist_count[0]) == NUM_PREGS / 2 - ARCH_REGS
          && int'(freelist_count[1]) == NUM_PREGS / 2 - ARCH_REGS,
        "redundant shares");
    test_random(300, "redundant configuration");
  endtask

  task automatic model_reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      map_live[t] = 1'b0;
      rob[t].delete();
    end
    for (int p = 0; p < NUM_PREGS; p++) ready[p] = 1'b0;
    exp_rn1.live = 1'b0;
    exp_rn2.live = 1'b0;
    exp_ds.live = 1'b0;
    exp_counts_valid = 1'b0;
  endtask

  task automatic test_reset_in_traffic();
    $display("[%0t] reset in mid-traffic", $time);
    random_cycles(rand_range(50, 150));
    #2 rst_n = 1'b0;
    model_reset();
    clear_plan();
    drive_plan();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    model_rebuild();
    wait_rebuild();
    check(clean_since_mark() && int'(freelist_count[0]) == NUM_PREGS / 2 - ARCH_REGS,
          "reset restarts with the fixed assignment");
    test_random(300, "traffic after reset");
  endtask


  // Every register is held once: committed maps of running threads and free lists
  function automatic bit model_owned_once();
    int owners[NUM_PREGS];
    for (int p = 0; p < NUM_PREGS; p++) owners[p] = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!thread_runs(cfg, t[0])) continue;
      for (int a = 1; a < NUM_AREGS; a++) owners[comm_map[t][a]]++;
      for (int i = commit_ptr[t]; i < tail_ptr[t]; i++) owners[fifo[t][i%FL_DEPTH]]++;
    end
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (owners[p] != 1) begin
        $display("[%0t] register %0d owned %0d times", $time, p, owners[p]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit dut_maps_match();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!thread_runs(cfg, t[0])) continue;
      for (int a = 1; a < NUM_AREGS; a++) begin
        if (comm_code(
                0, t, a
            ) != encode(
                comm_map[t][a]
            ) || comm_code(
                1, t, a
            ) != encode(
                comm_map[t][a]
            ) || spec_code(
                0, t, a
            ) != encode(
                comm_map[t][a]
            )) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit shares_match();
    for (int t = 0; t < NUM_THREADS; t++) begin
      int expected;
      expected = thread_runs(cfg, t[0]) ? int'(preg_share(cfg, t[0])) - ARCH_REGS : 0;
      if (int'(freelist_count[t]) != expected) begin
        $display("[%0t] thread %0d free count %0d, expected %0d", $time, t, freelist_count[t],
                 expected);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Compare the last copies sent with the expected stream
  function automatic bit copies_match();
    int offset;
    if (got_copies.size() < exp_copies.size()) return 1'b0;
    offset = got_copies.size() - exp_copies.size();
    foreach (exp_copies[i]) begin
      if (got_copies[offset+i] != exp_copies[i]) begin
        $display("[%0t] copy %0d: %0d to %0d zero %0d, expected %0d to %0d zero %0d", $time, i,
                 got_copies[offset+i].src, got_copies[offset+i].dst, got_copies[offset+i].zero,
                 exp_copies[i].src, exp_copies[i].dst, exp_copies[i].zero);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit rf_matches();
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (rf_model[p] !== exp_rf[p]) begin
        $display("[%0t] register %0d holds %h, expected %h", $time, p, rf_model[p], exp_rf[p]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic fill_registers();
    for (int p = 0; p < NUM_PREGS; p++) begin
      rf_model[p] = {$urandom, $urandom};
      exp_rf[p]   = rf_model[p];
    end
  endtask

  // Wait for busy to fall, counting the cycles after the start
  task automatic wait_busy(output int cycles);
    cycles = 0;
    while (busy && cycles < 4 * REBUILD_CYCLES) begin
      clear_plan();
      step();
      cycles++;
    end
  endtask

  // Switch to a new configuration and check the rebuild and the register copies
  task automatic test_switch(config_e new_cfg, t1_init_e init);
    int cycles;
    int expected;
    bit copying;
    bit kept;
    bit keep_expected;
    int t1_before[NUM_AREGS];
    bit t1_fresh;
    $display("[%0t] switch from %s to %s with %s", $time, cfg.name(), new_cfg.name(), init.name());
    drain();
    fill_registers();
    got_copies.delete();
    exp_copies.delete();
    copying = init inside {T1_COPY, T1_RESET};
    keep_expected = map_live[1] && thread_runs(new_cfg, 1'b1);
    t1_before = comm_map[1];
    clear_plan();
    plan_switch = 1'b1;
    plan_t1_init = init;
    cfg = new_cfg;
    step();
    wait_busy(cycles);
    expected = REBUILD_CYCLES + (copying ? COPY_CYCLES : 0);
    check(cycles == expected || cycles == expected - 1, $sformatf(
          "%s: busy for %0d cycles (%0d expected)", init.name(), cycles, expected));
    check(copying ? got_copies.size() == ARCH_REGS && copies_match() : got_copies.size() == 0,
          $sformatf(
          "%s: %0d register copies sent as the maps require", init.name(), got_copies.size()));
    check(rf_matches(), $sformatf(
          "%s: thread 1 holds %s and thread 0 is unchanged when busy falls",
          init.name(),
          init == T1_RESET ? "zeros" : init == T1_COPY ? "thread 0's values" : "nothing new"
          ));
    kept = 1'b1;
    for (int a = 1; a < NUM_AREGS; a++) kept = kept && comm_map[1][a] == t1_before[a];
    if (thread_runs(new_cfg, 1'b1)) begin
      t1_fresh = 1'b1;
      for (int a = 1; a < NUM_AREGS; a++) begin
        for (int b = 1; b < NUM_AREGS; b++) t1_fresh = t1_fresh && comm_map[1][a] != comm_map[0][b];
      end
      check(kept == keep_expected && t1_fresh, $sformatf(
            "%s: thread 1 %s, none shared with thread 0",
            init.name(),
            keep_expected ? "kept its mappings" : "took new mappings"
            ));
    end
    check(model_owned_once() && dut_maps_match(), $sformatf(
          "%s: maps match the model and every register is owned once", init.name()));
    check(shares_match(), $sformatf(
          "%s: free lists hold the shares of %s", init.name(), new_cfg.name()));
    test_random(300, $sformatf("traffic after %s", init.name()));
  endtask

  // A recovery in the middle of the copies restarts the rebuild and still copies everything
  task automatic test_switch_restart();
    int cycles;
    $display("[%0t] recovery during the register copies", $time);
    drain();
    fill_registers();
    got_copies.delete();
    clear_plan();
    plan_switch = 1'b1;
    plan_t1_init = T1_COPY;
    cfg = CFG_REDUNDANT;
    step();
    cycles = 0;
    while (got_copies.size() < NUM_WB_PORTS && cycles < 4 * REBUILD_CYCLES) begin
      clear_plan();
      step();
      cycles++;
    end
    clear_plan();
    plan_rebuild = 1'b1;
    step();
    wait_busy(cycles);
    check(got_copies.size() > ARCH_REGS && copies_match() && rf_matches(),
          "copies restart with the rebuild and finish");
    check(model_owned_once() && dut_maps_match() && shares_match(),
          "maps and shares after the restarted switch");
    test_random(200, "traffic after the restarted switch");
  endtask

  // A flush that restores a map cancels the write-back of an entry corrected on the wrong path
  task automatic test_restore_cancels_writeback(bit same_cycle);
    int id;
    int areg;
    $display("[%0t] restore %s the wrong-path write-back", $time,
             same_cycle ? "in the cycle of" : "one cycle after");
    errors_expected = 1'b1;
    drain();
    clear_errors();
    areg = rand_range(1, NUM_AREGS - 1);

    // Branch, then a wrong-path group that renames the entry
    new_group();
    send_uop(0, 0, 0, 0, 1'b1);
    step();
    idle(3);
    id = rob[0][rob[0].size()-1].ckpt_id;
    new_group();
    send_uop(0, 0, 0, areg);
    step();
    idle(1);

    // Upset the wrong-path mapping and read it on the wrong path
    flip_spec(same_cycle ? 0 : 1, 0, areg, rand_range(0, MAP_CODE_W - 1));
    new_group();
    send_uop(0, areg, 0, 0);
    send_uop(1, 0, areg, 0);
    step();
    if (!same_cycle) idle(1);
    clear_plan();
    plan_flush[0] = 1'b1;
    plan_flush_kind[0] = FLUSH_BRANCH;
    plan_flush_ckpt[0] = id;
    step();
    idle(2);
    expect_clean_entry(0, areg, "restored entry, not the corrected wrong-path mapping");
    check(clean_since_mark(), "ownership holds after the restore");
    drain();
    errors_expected = 1'b0;
  endtask

  // Copy ports: address borrowing, one-cycle write, zero and pass-through
  rf_copy_t [NUM_WB_PORTS-1:0]             unit_copy;
  logic     [ NUM_RF_READ-1:0][PREG_W-1:0] unit_bypass_raddr;
  logic     [ NUM_RF_READ-1:0][PREG_W-1:0] unit_raddr;
  logic     [ NUM_RF_READ-1:0][  XLEN-1:0] unit_rdata;
  wb_t      [NUM_WB_PORTS-1:0]             unit_wb;
  wb_t      [NUM_WB_PORTS-1:0]             unit_write;

  bsm_rf_copy u_rf_copy_unit (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .copy_i        (unit_copy),
      .bypass_raddr_i(unit_bypass_raddr),
      .rf_rdata_i    (unit_rdata),
      .wb_i          (unit_wb),
      .rf_raddr_o    (unit_raddr),
      .rf_write_o    (unit_write)
  );

  function automatic logic [XLEN-1:0] unit_value(logic [PREG_W-1:0] preg);
    return 64'hc0de_0000_0000_0000 | (XLEN'(preg) * 64'h1_0001);
  endfunction

  always_comb begin
    for (int port = 0; port < NUM_RF_READ; port++) unit_rdata[port] = unit_value(unit_raddr[port]);
  end

  task automatic test_rf_copy(int cycles);
    rf_copy_t [NUM_WB_PORTS-1:0] previous;
    int bad_reads;
    int bad_writes;
    int copies;
    $display("[%0t] register copy ports, %0d cycles", $time, cycles);
    clear_plan();
    drive_plan();
    previous = '0;
    bad_reads = 0;
    bad_writes = 0;
    copies = 0;
    for (int i = 0; i < cycles; i++) begin
      for (int k = 0; k < NUM_WB_PORTS; k++) begin
        unit_copy[k].valid = chance(50);
        unit_copy[k].zero  = chance(30);
        unit_copy[k].src   = PREG_W'(rand_range(0, NUM_PREGS - 1));
        unit_copy[k].dst   = PREG_W'(rand_range(0, NUM_PREGS - 1));
        unit_wb[k].valid   = chance(50);
        unit_wb[k].prd     = PREG_W'(rand_range(0, NUM_PREGS - 1));
        unit_wb[k].value   = {$urandom, $urandom};
      end
      for (int port = 0; port < NUM_RF_READ; port++) begin
        unit_bypass_raddr[port] = PREG_W'(rand_range(0, NUM_PREGS - 1));
      end
      #2;
      for (int port = 0; port < NUM_RF_READ; port++) begin
        logic [PREG_W-1:0] expected;
        expected = unit_bypass_raddr[port];
        if (port < NUM_WB_PORTS && unit_copy[port].valid) expected = unit_copy[port].src;
        if (unit_raddr[port] !== expected) bad_reads++;
      end
      for (int k = 0; k < NUM_WB_PORTS; k++) begin
        wb_t expected;
        expected = unit_wb[k];
        if (previous[k].valid) begin
          expected.valid = 1'b1;
          expected.prd   = previous[k].dst;
          expected.value = previous[k].zero ? '0 : unit_value(previous[k].src);
          copies++;
        end
        if (unit_write[k] !== expected) bad_writes++;
      end
      previous = unit_copy;
      @(posedge clk);
      #1;
    end
    unit_copy = '0;
    check(bad_reads == 0 && bad_writes == 0 && copies > cycles, $sformatf(
          "copy ports: %0d copies, %0d wrong read addresses, %0d wrong writes",
          copies,
          bad_reads,
          bad_writes
          ));
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SCALE=%d", scale)) scale = 1;
    void'($urandom(seed));
    $display("rename testbench, seed %0d, %0d physical registers, %0d checkpoints", seed,
             NUM_PREGS, NUM_CKPTS);
    cfg = CFG_SPLIT_BOTH;
    pending_preg = '0;
    unit_copy = '0;
    unit_wb = '0;
    unit_bypass_raddr = '0;
    bypass_raddr = '0;
    bypass_wb = '0;
    for (int p = 0; p < NUM_PREGS; p++) rf_model[p] = '0;
    clear_plan();
    drive_plan();
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    model_rebuild();
    wait_rebuild();
    check(clean_since_mark() && int'(freelist_count[0]) == NUM_PREGS / 2 - ARCH_REGS,
          "reset rebuild gives each thread its share");

    test_random(2000, "mixed traffic");
    test_map_single(0);
    test_map_single(1);
    test_map_double(0);
    test_map_double(1);
    test_map_both_single();
    test_map_fatal(1'b0);
    test_map_fatal(1'b1);
    test_scrub_race(60);
    test_checkpoints();
    test_checkpoint_upsets();
    test_freelist_errors();
    test_committed_errors();
    test_thread_flush();
    test_ready_after_rebuild();
    test_reset_in_traffic();
    test_configs();
    cfg = CFG_SPLIT_BOTH;
    recovery();
    test_restore_cancels_writeback(1'b1);
    test_restore_cancels_writeback(1'b0);
    test_rf_copy(200);

    // Mode switches: every thread 1 start state, parking and starting again
    test_switch(CFG_REDUNDANT, T1_COPY);
    test_switch(CFG_SPLIT_BOTH, T1_RESET);
    test_switch(CFG_SPLIT_PARKED, T1_PARK);
    test_switch(CFG_REDUNDANT, T1_COPY);
    test_switch(CFG_SPLIT_PARKED, T1_PARK);
    test_switch(CFG_SPLIT_BOTH, T1_RESET);
    test_switch(CFG_SPLIT_BOTH, T1_KEEP);
    test_switch_restart();
    test_switch(CFG_SPLIT_BOTH, T1_RESET);

    prob_mispredict   = 10;
    prob_thread_flush = 3;
    test_random(2000, "flush-heavy traffic");

    check(dut.u_checker.checks_done > 1000, "ownership checker ran");
    $display("%0d cycles, %0d micro-ops checked", cycle_count, checked_uops);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// verilator coverage_on
