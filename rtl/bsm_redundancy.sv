// Redundancy controller

module bsm_redundancy
  import bsm_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    output config_e                                         cfg_o,
    output logic                                            mode_redundant_o,
    input  br_resolve_t  [            1:0]                  resolve_i,
    input  tflush_req_t  [NUM_THREADS-1:0]                  tflush_req_i,
    input  logic         [NUM_THREADS-1:0][       XLEN-1:0] arch_pc_i,
    input  logic         [NUM_THREADS-1:0]                  performed_pending_i,
    input  logic         [NUM_THREADS-1:0]                  performed_next_i,
    output flush_t       [NUM_THREADS-1:0]                  flush_o,
    output logic         [NUM_THREADS-1:0]                  flush_keep_o,
    output br_clear_t    [            1:0]                  br_clear_o,
    input  err_t                                            rename_err_i,
    input  err_t                                            rob_err_i,
    input  err_t         [    NUM_IQS-1:0]                  iq_err_i,
    input  err_t                                            lsu_err_i,
    input  logic         [       XLEN-1:0]                  store_err_addr_i,
    input  retire_t      [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input  logic         [NUM_THREADS-1:0]                  wfi_wait_i,
    input  logic         [NUM_THREADS-1:0]                  has_work_i,
    input  logic         [NUM_THREADS-1:0]                  lsu_idle_i,
    input  logic         [NUM_THREADS-1:0]                  sq_drained_i,
    input  err_t                                            csr_err_i,
    output switch_t                                         switch_o,
    input  logic                                            rename_busy_i,
    output logic                                            rebuild_start_o,
    output logic         [NUM_THREADS-1:0]                  fetch_stop_o,
    output logic         [NUM_THREADS-1:0]                  dispatch_stop_o,
    output logic         [NUM_THREADS-1:0]                  retire_stop_o,
    output logic                                            access_stop_o,
    output logic         [NUM_THREADS-1:0]                  irq_block_o,
    output logic         [NUM_THREADS-1:0]                  store_release_allow_o,
    output logic         [       XLEN-1:0]                  dev_base_o,
    output logic         [       XLEN-1:0]                  dev_mask_o,
    output logic                                            fault_fatal_o,
    output logic                                            fault_fatal_n_o,
    output logic                                            fault_event_valid_o,
    output event_class_e                                    fault_event_class_o,
    input  logic                                            psel_i,
    input  logic                                            penable_i,
    input  logic                                            pwrite_i,
    input  logic         [ APB_ADDR_W-1:0]                  paddr_i,
    input  logic         [ APB_DATA_W-1:0]                  pwdata_i,
    input  logic         [            3:0]                  pstrb_i,
    input  logic         [            2:0]                  pprot_i,
    output logic         [ APB_DATA_W-1:0]                  prdata_o,
    output logic                                            pready_o,
    output logic                                            pslverr_o
);

  localparam int unsigned NUM_ERR_KINDS = 1 << $bits(err_kind_e);
  localparam int unsigned SRC_RENAME = 0;
  localparam int unsigned SRC_ROB = 1;
  localparam int unsigned SRC_IQ = 2;
  localparam int unsigned SRC_LSU = SRC_IQ + NUM_IQS;
  localparam int unsigned SRC_CSR = SRC_LSU + 1;
  localparam int unsigned SRC_WATCHDOG = SRC_CSR + 1;
  localparam int unsigned NUM_SOURCES = SRC_WATCHDOG + NUM_THREADS;

  typedef enum logic [1:0] {
    SEVERITY_EVENT    = 2'd0,
    SEVERITY_STORE    = 2'd1,
    SEVERITY_RECOVERY = 2'd2,
    SEVERITY_FATAL    = 2'd3
  } severity_e;

  function automatic logic needs_recovery(err_kind_e kind);
    case (kind)
      ERR_MAP_SPECULATIVE, ERR_FREELIST, ERR_ALLOCATION, ERR_ROB_PARITY, ERR_RETIRE_PC,
      ERR_IQ_PARITY, ERR_WATCHDOG, ERR_DIVERGENCE:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // A released store that broke the gate can't be taken back, so it stops the
  // core like a committed map error.
  function automatic logic is_fatal(err_kind_e kind);
    return (kind == ERR_MAP_COMMITTED) || (kind == ERR_STORE_RELEASE);
  endfunction

  function automatic severity_e severity_of(err_kind_e kind);
    if (is_fatal(kind)) return SEVERITY_FATAL;
    if (needs_recovery(kind)) return SEVERITY_RECOVERY;
    if (kind == ERR_STORE_RESPONSE) return SEVERITY_STORE;
    return SEVERITY_EVENT;
  endfunction

  config_e cfg;
  config_e mode_target;
  logic redundant;
  err_t [NUM_SOURCES-1:0] source;
  logic [NUM_THREADS-1:0] retired;
  logic [NUM_THREADS-1:0] thread_flush;
  logic [NUM_THREADS-1:0] replay_retired;
  logic [NUM_THREADS-1:0] replay_flush;
  logic replay_thread;
  logic [NUM_THREADS-1:0] watchdog_expire;
  logic [WATCHDOG_W-1:0] watchdog_limit;
  logic [XLEN-1:0] t1_vector;

  logic recover_valid;
  err_kind_e recover_kind;
  logic recover_thread;
  logic fatal_valid;
  err_kind_e fatal_kind;
  logic fatal_thread;
  logic syndrome_valid;
  err_t syndrome;
  logic [NUM_ERR_KINDS-1:0] err_seen;
  logic [3:0] corrected_count;
  logic store_error;

  logic recovery;
  logic replay;
  logic fatal_flush;
  logic fatal;
  logic retire_hold;
  logic rebuild_wait;
  logic rebuild_go;
  logic recovery_active;
  logic replay_busy;
  logic replay_open;
  logic replay_open_thread;
  logic replay_waiting;
  logic replay_waiting_q;
  logic mode_locked;
  logic mode_request;
  config_e mode_request_cfg;
  logic switching;
  logic switch_fetch_stop;
  logic switch_irq_block;
  logic switch_dispatch_stop;
  logic switch_retire_stop;
  logic drain_flush;
  logic resume;
  logic [NUM_THREADS-1:0][XLEN-1:0] resume_pc;
  logic release_block;
  err_kind_e fatal_cause_kind;
  logic fatal_cause_thread;
  logic fatal_cause_replay;
  logic [XLEN-1:0] fatal_pc;
  logic fatal_n_q;
  logic event_valid_q;
  event_class_e event_class_q;

  assign cfg_o = cfg;
  assign redundant = (cfg == CFG_REDUNDANT);

  // Note retirements per thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retired[t] = 1'b0;
      for (int k = 0; k < GROUP_WIDTH; k++) retired[t] |= retire_i[t][k].valid;
      thread_flush[t] = tflush_req_i[t].valid;
    end
  end

  // Count a redundant pair as one thread for the replay limit
  //
  // Both copies retire together, so a retirement or thread flush of either
  // copy moves the pair, and every recovery is charged to thread 0.
  always_comb begin
    replay_retired = retired;
    replay_flush   = thread_flush;
    replay_thread  = recover_thread;
    if (redundant) begin
      replay_retired = {NUM_THREADS{|retired}};
      replay_flush   = {NUM_THREADS{|thread_flush}};
      replay_thread  = 1'b0;
    end
  end

  // Gather the error reports
  always_comb begin
    source[SRC_RENAME] = rename_err_i;
    source[SRC_ROB] = rob_err_i;
    for (int q = 0; q < NUM_IQS; q++) source[SRC_IQ+q] = iq_err_i[q];
    source[SRC_LSU] = lsu_err_i;
    source[SRC_CSR] = csr_err_i;
    for (int t = 0; t < NUM_THREADS; t++) begin
      source[SRC_WATCHDOG+t] = '0;
      source[SRC_WATCHDOG+t].valid = watchdog_expire[t];
      source[SRC_WATCHDOG+t].kind = ERR_WATCHDOG;
      source[SRC_WATCHDOG+t].thread = t[0];
    end
  end

  // Classify them, the first source winning a tie
  always_comb begin
    severity_e best;
    recover_valid = 1'b0;
    recover_kind = ERR_NONE;
    recover_thread = 1'b0;
    fatal_valid = 1'b0;
    fatal_kind = ERR_NONE;
    fatal_thread = 1'b0;
    syndrome_valid = 1'b0;
    syndrome = '0;
    best = SEVERITY_EVENT;
    err_seen = '0;
    corrected_count = '0;
    store_error = 1'b0;
    for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
      if (source[s].valid && (source[s].kind != ERR_NONE)) begin
        err_seen[source[s].kind] = 1'b1;
        if (needs_recovery(source[s].kind)) begin
          recover_valid  = 1'b1;
          recover_kind   = source[s].kind;
          recover_thread = source[s].thread;
        end
        if (is_fatal(source[s].kind)) begin
          fatal_valid  = 1'b1;
          fatal_kind   = source[s].kind;
          fatal_thread = source[s].thread;
        end
        if (!syndrome_valid || (severity_of(source[s].kind) >= best)) begin
          best = severity_of(source[s].kind);
          syndrome = source[s];
        end
        syndrome_valid = 1'b1;
        if (source[s].kind == ERR_MAP_CORRECTED) corrected_count += 4'd1;
        if (source[s].kind == ERR_STORE_RESPONSE) store_error = 1'b1;
      end
    end
  end

  // Retirement watchdog
  // Pause the count while a switch holds the head accesses. A held thread
  // cannot retire until the other thread's performed accesses have answered.
  bsm_redundancy_watchdog u_watchdog (
      .clk_i,
      .rst_ni,
      .limit_i(watchdog_limit),
      .enable_i(!fatal && !access_stop_o),
      .redundant_i(redundant),
      .clear_i(recovery),
      .has_work_i,
      .wfi_wait_i,
      .retired_i(retired),
      .expire_o(watchdog_expire)
  );

  // Recovery, replay counting and the fatal stop
  bsm_redundancy_replay u_replay (
      .clk_i,
      .rst_ni,
      .recover_valid_i (recover_valid),
      .recover_kind_i  (recover_kind),
      .recover_thread_i(replay_thread),
      .fatal_valid_i   (fatal_valid),
      .fatal_kind_i    (fatal_kind),
      .fatal_thread_i  (fatal_thread),
      .performed_pending_i,
      .performed_next_i,
      .arch_pc_i,
      .retired_i       (replay_retired),
      .thread_flush_i  (replay_flush),
      .rename_busy_i,
      .recovery_o      (recovery),
      .replay_o        (replay),
      .fatal_flush_o   (fatal_flush),
      .fatal_o         (fatal),
      .retire_hold_o   (retire_hold),
      .rebuild_wait_o  (rebuild_wait),
      .rebuild_go_o    (rebuild_go),
      .busy_o          (replay_busy),
      .open_o          (replay_open),
      .open_thread_o   (replay_open_thread),
      .fatal_kind_o    (fatal_cause_kind),
      .fatal_thread_o  (fatal_cause_thread),
      .fatal_replay_o  (fatal_cause_replay),
      .fatal_pc_o      (fatal_pc)
  );

  // Hold a switch while a recovery runs or its instruction has not retired
  //
  // A thread that sleeps in wfi may never retire, and the drain flush removes
  // its wfi anyway, so it does not hold the switch. A thread without work
  // still holds it, because its reorder buffer is empty right after every
  // rebuild, before the replayed instruction has been dispatched again. The
  // wfi state is registered because it depends on retire_stop, which the
  // sequencer drives.
  always_comb begin
    replay_waiting = !wfi_wait_i[replay_open_thread];
    if (redundant) replay_waiting = !(&wfi_wait_i);
    recovery_active = replay_busy || (replay_open && replay_waiting_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) replay_waiting_q <= 1'b0;
    else replay_waiting_q <= replay_waiting;
  end

  // Mode switches
  bsm_redundancy_switch u_switch (
      .clk_i,
      .rst_ni,
      .request_i        (mode_request),
      .request_cfg_i    (mode_request_cfg),
      .performed_pending_i,
      .sq_drained_i,
      .lsu_idle_i,
      .recovery_active_i(recovery_active),
      .fatal_i          (fatal || fatal_flush),
      .rename_busy_i,
      .t0_arch_pc_i     (arch_pc_i[0]),
      .t1_vector_i      (t1_vector),
      .cfg_o            (cfg),
      .redundant_o      (mode_redundant_o),
      .target_o         (mode_target),
      .switch_o,
      .busy_o           (switching),
      .fetch_stop_o     (switch_fetch_stop),
      .irq_block_o      (switch_irq_block),
      .dispatch_stop_o  (switch_dispatch_stop),
      .retire_stop_o    (switch_retire_stop),
      .drain_flush_o    (drain_flush),
      .access_stop_o,
      .resume_o         (resume),
      .resume_pc_o      (resume_pc)
  );

  // Flush arbitration
  bsm_redundancy_flush u_flush (
      .clk_i,
      .rst_ni,
      .cfg_i        (cfg),
      .resolve_i,
      .tflush_req_i,
      .arch_pc_i,
      .recovery_i   (recovery),
      .keep_i       (performed_next_i),
      .fatal_i      (fatal_flush),
      .halted_i     (fatal),
      .drain_flush_i(drain_flush),
      .resume_i     (resume),
      .resume_pc_i  (resume_pc),
      .flush_o,
      .keep_o       (flush_keep_o),
      .br_clear_o
  );

  // Start the rebuild with the recovery broadcast, or later once no kept
  // access is left at a head
  //
  // Taking it from the arbiter output keeps rename in step with the flush
  // whatever the arbiter latency. A fatal flush has no redirect and starts
  // no rebuild.
  always_comb begin
    rebuild_start_o = rebuild_go;
    if (!(|flush_keep_o)) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_o[t].valid && flush_o[t].kind == FLUSH_RECOVERY && flush_o[t].redirect) begin
          rebuild_start_o = 1'b1;
        end
      end
    end
  end

  // Drive the thread controls
  assign release_block = fatal || fatal_flush;
  assign mode_locked = switching || fatal || fatal_flush;
  assign fetch_stop_o = {NUM_THREADS{fatal || switch_fetch_stop}};
  assign dispatch_stop_o = {NUM_THREADS{fatal || rebuild_wait || switch_dispatch_stop}};
  assign retire_stop_o = {NUM_THREADS{fatal || retire_hold || switch_retire_stop}};
  assign irq_block_o = {NUM_THREADS{fatal || switch_irq_block}};
  assign store_release_allow_o = {NUM_THREADS{!release_block}};

  // Register the fault report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_n_q <= 1'b1;
      event_valid_q <= 1'b0;
      event_class_q <= EVENT_CORRECTED;
    end else begin
      if (fatal_flush) fatal_n_q <= 1'b0;
      event_valid_q <= store_error || recovery || (corrected_count != '0);
      if (store_error) event_class_q <= EVENT_STORE_ERROR;
      else if (replay) event_class_q <= EVENT_REPLAY;
      else if (recovery) event_class_q <= EVENT_RECOVERY;
      else if (corrected_count != '0) event_class_q <= EVENT_CORRECTED;
    end
  end

  assign fault_fatal_o = fatal;
  assign fault_fatal_n_o = fatal_n_q;
  assign fault_event_valid_o = event_valid_q;
  assign fault_event_class_o = event_class_q;

  // Software registers
  bsm_apb_regs u_apb_regs (
      .clk_i,
      .rst_ni,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .prdata_o,
      .pready_o,
      .pslverr_o,
      .mode_i            (cfg),
      .mode_target_i     (mode_target),
      .switching_i       (switching),
      .mode_locked_i     (mode_locked),
      .fatal_i           (fatal),
      .rebuild_busy_i    (rename_busy_i),
      .err_seen_i        (err_seen),
      .syndrome_valid_i  (syndrome_valid),
      .syndrome_i        (syndrome),
      .fatal_kind_i      (fatal_cause_kind),
      .fatal_thread_i    (fatal_cause_thread),
      .fatal_replay_i    (fatal_cause_replay),
      .fatal_pc_i        (fatal_pc),
      .corrected_inc_i   (corrected_count),
      .recovery_inc_i    (recovery && !replay),
      .replay_inc_i      (replay),
      .store_err_valid_i (store_error),
      .store_err_addr_i,
      .watchdog_limit_o  (watchdog_limit),
      .dev_base_o,
      .dev_mask_o,
      .t1_vector_o       (t1_vector),
      .mode_request_o    (mode_request),
      .mode_request_cfg_o(mode_request_cfg)
  );

endmodule
