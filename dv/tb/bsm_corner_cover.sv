// Corner-case cover points

module bsm_corner_cover
  import bsm_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 mode_redundant_i,
    input config_e                                              cfg_i,
    input logic                                                 switch_busy_i,
    input logic                                                 switch_stop_i,
    input flush_t        [NUM_THREADS-1:0]                      flush_i,
    input br_resolve_t   [            1:0]                      resolve_i,
    input err_t                                                 rename_err_i,
    input err_t                                                 rob_err_i,
    input err_t                                                 lsu_err_i,
    input err_t                                                 csr_err_i,
    input logic                                                 fault_event_valid_i,
    input event_class_e                                         fault_event_class_i,
    input trap_trace_t   [NUM_THREADS-1:0]                      trap_trace_i,
    input commit_trace_t [NUM_THREADS-1:0][    GROUP_WIDTH-1:0] commit_trace_i,
    input logic          [NUM_THREADS-1:0][      ROB_CNT_W-1:0] rob_free_i
);

  // Map syndrome bits of the specification's error syndrome table
  localparam int unsigned SYN_A_CORRECTED = 5;
  localparam int unsigned SYN_B_CORRECTED = 6;
  localparam int unsigned SYN_A_BAD = 7;
  localparam int unsigned SYN_B_BAD = 8;

  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [4:0] FUNCT5_LR = 5'b00010;
  localparam logic [4:0] FUNCT5_SC = 5'b00011;

  typedef enum int {
    COVER_DIVERGE_IN_DRAIN,
    COVER_MAP_BOTH_COPIES,
    COVER_IRQ_PAIR,
    COVER_LRSC_REPLAY,
    COVER_MISPREDICT_DIVERGE,
    COVER_ROB_CAP_MISPREDICT,
    COVER_SWITCH_BOTH_PARKED,
    COVER_SWITCH_BOTH_REDUNDANT,
    COVER_SWITCH_PARKED_BOTH,
    COVER_SWITCH_PARKED_REDUNDANT,
    COVER_SWITCH_REDUNDANT_BOTH,
    COVER_SWITCH_REDUNDANT_PARKED,
    COVER_BRANCH_FLUSH_T0,
    COVER_BRANCH_FLUSH_T1,
    COVER_THREAD_FLUSH_T0,
    COVER_THREAD_FLUSH_T1,
    COVER_RECOVERY_FLUSH_T0,
    COVER_RECOVERY_FLUSH_T1,
    COVER_POINTS
  } cover_point_e;

  localparam string COVER_NAMES[COVER_POINTS] = '{
      "c_diverge_in_drain",
      "c_map_both_copies",
      "c_irq_pair",
      "c_lrsc_replay",
      "c_mispredict_diverge",
      "c_rob_cap_mispredict",
      "c_switch_both_parked",
      "c_switch_both_redundant",
      "c_switch_parked_both",
      "c_switch_parked_redundant",
      "c_switch_redundant_both",
      "c_switch_redundant_parked",
      "c_branch_flush_t0",
      "c_branch_flush_t1",
      "c_thread_flush_t0",
      "c_thread_flush_t1",
      "c_recovery_flush_t0",
      "c_recovery_flush_t1"
  };

  logic [COVER_POINTS-1:0] hit;
  longint unsigned hits[COVER_POINTS];
  config_e cfg_last;
  logic [NUM_THREADS-1:0] lr_open;

  logic divergence;
  logic map_error;
  logic [NUM_THREADS-1:0] mispredict;
  logic replay;

  // Events of this cycle
  always_comb begin
    divergence = (rob_err_i.valid && rob_err_i.kind == ERR_DIVERGENCE) ||
        (lsu_err_i.valid && lsu_err_i.kind == ERR_DIVERGENCE) ||
        (csr_err_i.valid && csr_err_i.kind == ERR_DIVERGENCE);
    map_error = rename_err_i.valid && (rename_err_i.kind == ERR_MAP_CORRECTED ||
        rename_err_i.kind == ERR_MAP_SPECULATIVE || rename_err_i.kind == ERR_MAP_COMMITTED);
    mispredict = '0;
    for (int r = 0; r < 2; r++) begin
      if (resolve_i[r].valid && resolve_i[r].mispredict) mispredict[resolve_i[r].thread] = 1'b1;
    end
    replay = fault_event_valid_i && fault_event_class_i == EVENT_REPLAY;
  end

  // Set one bit per point
  always_comb begin
    hit = '0;
    hit[COVER_DIVERGE_IN_DRAIN] = divergence && switch_busy_i && switch_stop_i;
    hit[COVER_MAP_BOTH_COPIES] = map_error &&
        (rename_err_i.syndrome[SYN_A_CORRECTED] || rename_err_i.syndrome[SYN_A_BAD]) &&
        (rename_err_i.syndrome[SYN_B_CORRECTED] || rename_err_i.syndrome[SYN_B_BAD]);
    hit[COVER_IRQ_PAIR] = mode_redundant_i && trap_trace_i[0].valid && trap_trace_i[1].valid &&
        trap_trace_i[0].is_interrupt && trap_trace_i[1].is_interrupt &&
        trap_trace_i[0].epc == trap_trace_i[1].epc;
    hit[COVER_LRSC_REPLAY] = replay && |lr_open;
    hit[COVER_MISPREDICT_DIVERGE] = divergence && |mispredict;
    hit[COVER_ROB_CAP_MISPREDICT] = cfg_i == CFG_SPLIT_BOTH &&
        ((rob_free_i[0] == '0 && mispredict[1]) || (rob_free_i[1] == '0 && mispredict[0]));
    hit[COVER_SWITCH_BOTH_PARKED] = cfg_last == CFG_SPLIT_BOTH && cfg_i == CFG_SPLIT_PARKED;
    hit[COVER_SWITCH_BOTH_REDUNDANT] = cfg_last == CFG_SPLIT_BOTH && cfg_i == CFG_REDUNDANT;
    hit[COVER_SWITCH_PARKED_BOTH] = cfg_last == CFG_SPLIT_PARKED && cfg_i == CFG_SPLIT_BOTH;
    hit[COVER_SWITCH_PARKED_REDUNDANT] = cfg_last == CFG_SPLIT_PARKED && cfg_i == CFG_REDUNDANT;
    hit[COVER_SWITCH_REDUNDANT_BOTH] = cfg_last == CFG_REDUNDANT && cfg_i == CFG_SPLIT_BOTH;
    hit[COVER_SWITCH_REDUNDANT_PARKED] = cfg_last == CFG_REDUNDANT && cfg_i == CFG_SPLIT_PARKED;
    hit[COVER_BRANCH_FLUSH_T0] = flush_i[0].valid && flush_i[0].kind == FLUSH_BRANCH;
    hit[COVER_BRANCH_FLUSH_T1] = flush_i[1].valid && flush_i[1].kind == FLUSH_BRANCH;
    hit[COVER_THREAD_FLUSH_T0] = flush_i[0].valid && flush_i[0].kind == FLUSH_THREAD;
    hit[COVER_THREAD_FLUSH_T1] = flush_i[1].valid && flush_i[1].kind == FLUSH_THREAD;
    hit[COVER_RECOVERY_FLUSH_T0] = flush_i[0].valid && flush_i[0].kind == FLUSH_RECOVERY;
    hit[COVER_RECOVERY_FLUSH_T1] = flush_i[1].valid && flush_i[1].kind == FLUSH_RECOVERY;
  end

  // Follow the configuration and the open LR of each thread
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_last <= CFG_SPLIT_BOTH;
      lr_open  <= '0;
    end else begin
      cfg_last <= cfg_i;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (commit_trace_i[t][k].valid && commit_trace_i[t][k].instr[6:0] == OPC_AMO) begin
            if (commit_trace_i[t][k].instr[31:27] == FUNCT5_LR) lr_open[t] <= 1'b1;
            if (commit_trace_i[t][k].instr[31:27] == FUNCT5_SC) lr_open[t] <= 1'b0;
          end
        end
      end
    end
  end

  // Count the hits for the end-of-test report
  initial for (int p = 0; p < COVER_POINTS; p++) hits[p] = 0;

  // Print the switch steps and divergences with +COVER_TRACE
  always @(posedge clk_i) begin
    if (rst_ni && $test$plusargs("COVER_TRACE") && (switch_busy_i === 1'b1 || divergence === 1'b1))
    begin
      $display("cover trace %0t: switch busy %b stop %b, divergence %b, mispredict %b", $time,
               switch_busy_i, switch_stop_i, divergence, mispredict);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < COVER_POINTS; p++) if (hit[p] === 1'b1) hits[p]++;
    end
  end

  // One cover property per point, each with its own label, so that the
  // coverage data keeps them apart
  c_diverge_in_drain:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_DIVERGE_IN_DRAIN]);
  c_map_both_copies:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_MAP_BOTH_COPIES]);
  c_irq_pair:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_IRQ_PAIR]);
  c_lrsc_replay:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_LRSC_REPLAY]);
  c_mispredict_diverge:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_MISPREDICT_DIVERGE]);
  c_rob_cap_mispredict:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_ROB_CAP_MISPREDICT]);
  c_switch_both_parked:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_SWITCH_BOTH_PARKED]);
  c_switch_both_redundant:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_SWITCH_BOTH_REDUNDANT]);
  c_switch_parked_both:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_SWITCH_PARKED_BOTH]);
  c_switch_parked_redundant:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_SWITCH_PARKED_REDUNDANT]);
  c_switch_redundant_both:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_SWITCH_REDUNDANT_BOTH]);
  c_switch_redundant_parked:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_SWITCH_REDUNDANT_PARKED]);
  c_branch_flush_t0:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_BRANCH_FLUSH_T0]);
  c_branch_flush_t1:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_BRANCH_FLUSH_T1]);
  c_thread_flush_t0:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_THREAD_FLUSH_T0]);
  c_thread_flush_t1:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_THREAD_FLUSH_T1]);
  c_recovery_flush_t0:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_RECOVERY_FLUSH_T0]);
  c_recovery_flush_t1:
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit[COVER_RECOVERY_FLUSH_T1]);

  // Print every count, in any simulator
  function automatic void report();
    for (int p = 0; p < COVER_POINTS; p++) begin
      $display("corner cover: %0d x %s", hits[p], COVER_NAMES[p]);
    end
  endfunction

  // Count the points of +EXPECT_COVER=name,name that were never hit
  function automatic int unsigned require();
    string text;
    string name;
    int position;
    int unsigned missed;
    missed = 0;
    if (!$value$plusargs("EXPECT_COVER=%s", text)) return 0;
    position = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        int found;
        name  = text.substr(position, i - 1);
        found = -1;
        for (int p = 0; p < COVER_POINTS; p++) if (COVER_NAMES[p] == name) found = p;
        if (found < 0) begin
          $display("CHECK FAILED: +EXPECT_COVER names no cover point %s", name);
          missed++;
        end else if (hits[found] == 0) begin
          $display("CHECK FAILED: cover point %s was not hit", name);
          missed++;
        end else begin
          $display("corner cover: %s hit as required", name);
        end
        position = i + 1;
      end
    end
    return missed;
  endfunction

endmodule
