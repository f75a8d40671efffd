// Replay bound of every restart request

module bsm_restart_monitor
  import bsm_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input config_e                    cfg_i,
    input logic                       mode_redundant_i,
    input err_t                       rename_err_i,
    input err_t                       rob_err_i,
    input err_t     [    NUM_IQS-1:0] iq_err_i,
    input err_t                       lsu_err_i,
    input err_t                       csr_err_i,
    input logic                       rename_busy_i,
    input logic                       rebuild_start_i,
    input flush_t   [NUM_THREADS-1:0] flush_i,
    input logic                       dmem_req_valid_i,
    input logic                       dmem_req_ready_i,
    input dmem_op_e                   dmem_req_op_i,
    input logic                       dmem_req_hart_i,
    input logic                       dmem_req_device_i,
    input logic                       fault_fatal_i,
    input logic                       ifetch_req_valid_i,
    input logic                       ifetch_req_ready_i,
    input logic     [       XLEN-1:0] ifetch_req_addr_i,
    input logic     [IFETCH_ID_W-1:0] ifetch_req_id_i,
    input logic                       ifetch_rsp_valid_i,
    input logic     [IFETCH_ID_W-1:0] ifetch_rsp_id_i,
    input trap_trace_t [NUM_THREADS-1:0] trap_trace_i
);

  localparam longint unsigned RESTART_WAIT = 1000;
  localparam int unsigned FETCH_IDS = 1 << IFETCH_ID_W;
  localparam int unsigned THREAD_IDS = 1 << IFETCH_SLOT_W;
  localparam int unsigned SEQUENTIAL_SLOTS = IFETCH_RESTART_SLOT;
  localparam longint unsigned TRAP_TO_FLUSH = 4;

  typedef enum logic [2:0] {
    CAUSE_NONE,
    CAUSE_RESET,
    CAUSE_REFETCH,
    CAUSE_INTERRUPT,
    CAUSE_TRAP,
    CAUSE_RECOVERY,
    CAUSE_COUNT
  } restart_cause_e;

  logic enabled;

  // Detection and rebuild window
  longint unsigned cycle;
  logic detect_open;
  longint unsigned detect_cycle;
  logic in_window;
  logic rebuild_started;
  logic rebuild_busy_seen;

  // Restart awaited per thread
  logic [NUM_THREADS-1:0] awaiting;
  logic [NUM_THREADS-1:0] late;
  longint unsigned thread_detect[NUM_THREADS];
  logic [NUM_THREADS-1:0][XLEN-1:0] expected_block;
  logic [FETCH_IDS-1:0] restart_outstanding;
  logic [NUM_THREADS-1:0] accept_pending;
  logic [NUM_THREADS-1:0][IFETCH_ID_W-1:0] pending_id;

  // Every identifier outstanding on the port, and the flush that sent each
  // restart identifier
  logic [FETCH_IDS-1:0] id_outstanding;
  restart_cause_e id_cause[FETCH_IDS];
  restart_cause_e flush_cause[NUM_THREADS];
  longint unsigned trap_cycle[NUM_THREADS];
  logic [NUM_THREADS-1:0] trap_interrupt;
  longint unsigned thread_flush_cycle[NUM_THREADS];
  logic [NUM_THREADS-1:0] first_pending;
  logic [NUM_THREADS-1:0] first_sent;
  logic [NUM_THREADS-1:0][IFETCH_ID_W-1:0] first_id;
  logic [NUM_THREADS-1:0] first_skip;
  logic [NUM_THREADS-1:0][IFETCH_ID_W-1:0] first_skip_id;
  logic offer_held;
  logic [IFETCH_ID_W-1:0] offer_id;
  logic [NUM_THREADS-1:0] stale_valid;
  logic [NUM_THREADS-1:0][IFETCH_ID_W-1:0] stale_id;

  // Last performed access of each hart, until the model's pc leaves it
  logic [NUM_THREADS-1:0] performed;
  logic [NUM_THREADS-1:0][XLEN-1:0] performed_pc;

  // Counts
  int unsigned recoveries;
  int unsigned checked[NUM_THREADS];
  longint unsigned worst[NUM_THREADS];
  int unsigned over_bound;
  int unsigned replaced;
  int unsigned superseded;
  int unsigned met_outstanding;
  int unsigned met_full;
  int unsigned met_cause[CAUSE_COUNT];
  int unsigned met_both;
  int unsigned worst_outstanding;
  int unsigned wrong_slot;
  string required;

  initial begin
    enabled = $test$plusargs("RESTART_BOUND");
    cycle = 0;
    detect_open = 1'b0;
    in_window = 1'b0;
    rebuild_started = 1'b0;
    rebuild_busy_seen = 1'b0;
    awaiting = '0;
    late = '0;
    performed = '0;
    restart_outstanding = '0;
    accept_pending = '0;
    recoveries = 0;
    over_bound = 0;
    replaced = 0;
    superseded = 0;
    met_outstanding = 0;
    met_full = 0;
    for (int c = 0; c < CAUSE_COUNT; c++) met_cause[c] = 0;
    met_both = 0;
    worst_outstanding = 0;
    wrong_slot = 0;
    id_outstanding = '0;
    offer_held = 1'b0;
    stale_valid = '0;
    trap_interrupt = '0;
    first_pending = '1;
    first_sent = '0;
    first_skip = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_cause[t] = CAUSE_RESET;
      trap_cycle[t] = 0;
      thread_flush_cycle[t] = 0;
    end
    required = "";
    void'($value$plusargs("RESTART_MET=%s", required));
    for (int t = 0; t < NUM_THREADS; t++) begin
      checked[t] = 0;
      worst[t]   = 0;
    end
    if (enabled) begin
      $display("restart bound: every restart request of every thread within %0d cycles",
               REPLAY_BOUND);
    end
  end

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

  function automatic logic starts_recovery(err_t report);
    return report.valid === 1'b1 && report.kind inside {ERR_MAP_SPECULATIVE, ERR_FREELIST,
        ERR_ALLOCATION, ERR_ROB_PARITY, ERR_RETIRE_PC, ERR_IQ_PARITY, ERR_WATCHDOG,
        ERR_DIVERGENCE};
  endfunction

  // Restart block of a thread from the reference model. A pair restarts at
  // hart 0's pc, and a thread whose performed access has not yet retired
  // restarts behind it.
  function automatic logic [XLEN-1:0] restart_block(int unsigned thread);
    logic [XLEN-1:0] pc;
    int unsigned hart;
    hart = thread;
    if (mode_redundant_i === 1'b1) hart = 0;
    pc = bsm_ref_pkg::sb.model.pc[hart];
    if (performed[hart] && performed_pc[hart] == pc) pc += XLEN'(4);
    return {pc[XLEN-1:$clog2(FETCH_BYTES)], {$clog2(FETCH_BYTES) {1'b0}}};
  endfunction

  function automatic int unsigned sequential_count(int unsigned thread);
    int unsigned count;
    count = 0;
    for (int unsigned s = 0; s < SEQUENTIAL_SLOTS; s++) begin
      if (id_outstanding[thread*THREAD_IDS+s]) count++;
    end
    return count;
  endfunction

  function automatic string outstanding_text();
    string text;
    text = "";
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned count;
      string causes;
      count  = 0;
      causes = "";
      for (int unsigned s = 0; s < THREAD_IDS; s++) begin
        if (id_outstanding[t*THREAD_IDS+s] && s >= IFETCH_RESTART_SLOT) count++;
        if (id_outstanding[t*THREAD_IDS+s] && id_cause[t*THREAD_IDS+s] != CAUSE_NONE) begin
          causes = {causes, $sformatf(" slot %0d after %s", s, id_cause[t*THREAD_IDS+s].name())};
        end
      end
      text = {
        text,
        $sformatf(
            " thread %0d %0d of %0d sequential, %0d restart%s",
            t,
            sequential_count(t),
            SEQUENTIAL_SLOTS,
            count,
            causes
        )
      };
    end
    return text;
  endfunction

  // Note what the requests outstanding at a detection show
  function automatic void count_meetings();
    int unsigned total;
    logic [CAUSE_COUNT-1:0] causes;
    total  = 0;
    causes = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned thread_total;
      if (!thread_runs(cfg_i, t[0])) continue;
      thread_total = 0;
      for (int unsigned s = 0; s < THREAD_IDS; s++) begin
        if (id_outstanding[t*THREAD_IDS+s]) begin
          thread_total++;
          causes[id_cause[t*THREAD_IDS+s]] = 1'b1;
        end
      end
      if (thread_total > total) total = thread_total;
    end
    if (total > worst_outstanding) worst_outstanding = total;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_runs(cfg_i, t[0]) && sequential_count(t) == SEQUENTIAL_SLOTS) begin
        met_full++;
        break;
      end
    end
    for (int c = 0; c < CAUSE_COUNT; c++) if (causes[c]) met_cause[c]++;
    if (causes[CAUSE_REFETCH] && causes[CAUSE_INTERRUPT]) met_both++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      detect_open = 1'b0;
      in_window = 1'b0;
      awaiting = '0;
      restart_outstanding = '0;
      accept_pending = '0;
      performed = '0;
      id_outstanding = '0;
      offer_held = 1'b0;
      stale_valid = '0;
      for (int t = 0; t < NUM_THREADS; t++) flush_cause[t] = CAUSE_RESET;
      first_pending = '1;
      first_sent = '0;
      first_skip = '0;
    end else if (enabled) begin
      logic reported;
      logic recovery_flush;
      cycle++;

      // Note the flush that each thread's first request after it follows. A
      // thread flush within a few cycles of a trap of the thread belongs to
      // that trap, and any other one to a refetch. The first request is the
      // first one accepted after the flush that was not already waiting on
      // the port.
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_i[t].valid === 1'b1 &&
            (flush_i[t].kind == FLUSH_RECOVERY || flush_i[t].kind == FLUSH_THREAD)) begin
          first_pending[t] = 1'b1;
          first_sent[t] = 1'b0;
          first_skip[t] = offer_held && offer_id[IFETCH_ID_W-1] == t[0];
          first_skip_id[t] = offer_id;
          if (flush_i[t].kind == FLUSH_RECOVERY) begin
            flush_cause[t] = CAUSE_RECOVERY;
          end else begin
            thread_flush_cycle[t] = cycle;
            if (trap_cycle[t] != 0 && cycle - trap_cycle[t] <= TRAP_TO_FLUSH) begin
              flush_cause[t] = trap_interrupt[t] ? CAUSE_INTERRUPT : CAUSE_TRAP;
            end else begin
              flush_cause[t] = CAUSE_REFETCH;
            end
          end
        end
        if (trap_trace_i[t].valid === 1'b1) begin
          trap_cycle[t] = cycle;
          trap_interrupt[t] = trap_trace_i[t].is_interrupt;
          if (flush_cause[t] == CAUSE_REFETCH && cycle - thread_flush_cycle[t] <= TRAP_TO_FLUSH) begin
            flush_cause[t] = trap_interrupt[t] ? CAUSE_INTERRUPT : CAUSE_TRAP;
            if (first_sent[t]) id_cause[first_id[t]] = flush_cause[t];
          end
        end
      end

      // Track every identifier until its response, and restart requests,
      // those in a restart slot and those measured after a recovery in
      // another slot
      if (ifetch_rsp_valid_i === 1'b1) begin
        restart_outstanding[ifetch_rsp_id_i] = 1'b0;
        id_outstanding[ifetch_rsp_id_i] = 1'b0;
      end
      if (ifetch_req_valid_i === 1'b1 && ifetch_req_ready_i === 1'b1) begin
        int thread;
        thread = int'(ifetch_req_id_i[IFETCH_ID_W-1]);
        id_outstanding[ifetch_req_id_i] = 1'b1;
        id_cause[ifetch_req_id_i] = CAUSE_NONE;
        if (first_skip[thread] && ifetch_req_id_i == first_skip_id[thread]) begin
          first_skip[thread] = 1'b0;
        end else if (first_pending[thread]) begin
          first_pending[thread] = 1'b0;
          first_sent[thread] = 1'b1;
          first_id[thread] = ifetch_req_id_i;
          id_cause[ifetch_req_id_i] = flush_cause[thread];
        end
        if (ifetch_req_id_i[IFETCH_SLOT_W-1:0] >= IFETCH_SLOT_W'(IFETCH_RESTART_SLOT)) begin
          restart_outstanding[ifetch_req_id_i] = 1'b1;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (accept_pending[t] && ifetch_req_valid_i === 1'b1 && ifetch_req_ready_i === 1'b1 &&
            ifetch_req_id_i == pending_id[t]) begin
          accept_pending[t] = 1'b0;
          restart_outstanding[pending_id[t]] = 1'b1;
        end
      end

      // Note an AMO, SC or device access when the port accepts it. A pair's
      // access is sent as hart 0's.
      for (int h = 0; h < NUM_THREADS; h++) begin
        if (performed[h] && bsm_ref_pkg::sb.model.pc[h] != performed_pc[h]) performed[h] = 1'b0;
      end
      if (dmem_req_valid_i === 1'b1 && dmem_req_ready_i === 1'b1 &&
          (dmem_req_op_i inside {DOP_AMO, DOP_SC} || dmem_req_device_i === 1'b1)) begin
        performed[dmem_req_hart_i] = 1'b1;
        performed_pc[dmem_req_hart_i] = bsm_ref_pkg::sb.model.pc[dmem_req_hart_i];
      end

      // Open a detection outside the window of the last recovery
      reported = starts_recovery(rename_err_i) || starts_recovery(rob_err_i) ||
          starts_recovery(lsu_err_i) || starts_recovery(csr_err_i);
      for (int q = 0; q < NUM_IQS; q++) reported |= starts_recovery(iq_err_i[q]);
      if (reported && !detect_open && !in_window && fault_fatal_i !== 1'b1) begin
        detect_open  = 1'b1;
        detect_cycle = cycle;
        if (restart_outstanding != '0) met_outstanding++;
        count_meetings();
        $display("restart bound %0d: detection, restart requests outstanding:%s", cycle,
                 outstanding_text());
      end

      // Arm every running thread at the recovery flush
      recovery_flush = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_i[t].valid === 1'b1 && flush_i[t].kind == FLUSH_RECOVERY) recovery_flush = 1'b1;
      end
      if (recovery_flush && !in_window) begin
        if (!detect_open) detect_cycle = cycle - 1;
        detect_open = 1'b0;
        in_window = 1'b1;
        rebuild_started = 1'b0;
        rebuild_busy_seen = 1'b0;
        recoveries++;
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (!thread_runs(cfg_i, t[0])) continue;
          if (awaiting[t] && !late[t]) superseded++;
          awaiting[t] = 1'b1;
          late[t] = 1'b0;
          stale_valid[t] = offer_held && offer_id[IFETCH_ID_W-1] == t[0];
          stale_id[t] = offer_id;
          if (!stale_valid[t] && ifetch_req_valid_i === 1'b1 &&
              ifetch_req_id_i[IFETCH_ID_W-1] == t[0] &&
              ifetch_req_id_i[IFETCH_SLOT_W-1:0] < IFETCH_SLOT_W'(IFETCH_RESTART_SLOT)) begin
            stale_valid[t] = 1'b1;
            stale_id[t] = ifetch_req_id_i;
          end
          thread_detect[t] = detect_cycle;
          expected_block[t] = restart_block(t);
        end
        $display("restart bound %0d: recovery flush, detected at %0d, restart blocks %h %h", cycle,
                 detect_cycle, expected_block[0], expected_block[1]);
      end

      // Close the window when the rebuild has ended
      if (in_window) begin
        if (rebuild_start_i === 1'b1) rebuild_started = 1'b1;
        else if (rebuild_started && rename_busy_i === 1'b1) rebuild_busy_seen = 1'b1;
        else if (rebuild_busy_seen && rename_busy_i !== 1'b1) in_window = 1'b0;
      end

      // Restart request of each awaited thread. A request held on the
      // stalled port since before the flush is not the restart, which waits
      // behind it, and neither is a sequential request on the port in the
      // cycle of the flush, which a request register loaded before the
      // broadcast. A thread flush still replaces the restart meanwhile.
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic stale_offer;
        if (!awaiting[t]) continue;
        stale_offer = stale_valid[t] && ifetch_req_valid_i === 1'b1 &&
            ifetch_req_id_i == stale_id[t];
        if (stale_offer && ifetch_req_ready_i === 1'b1) stale_valid[t] = 1'b0;
        if (!stale_offer && ifetch_req_valid_i === 1'b1 && ifetch_req_id_i[IFETCH_ID_W-1] == t[0] &&
            ifetch_req_addr_i == expected_block[t]) begin
          longint unsigned latency;
          latency = cycle - thread_detect[t];
          awaiting[t] = 1'b0;
          stale_valid[t] = 1'b0;
          checked[t]++;
          if (ifetch_req_id_i[IFETCH_SLOT_W-1:0] < IFETCH_SLOT_W'(IFETCH_RESTART_SLOT)) begin
            wrong_slot++;
            $display(
                "CHECK FAILED: restart bound %0d: restart request of thread %0d at %h takes sequential slot %0d",
                cycle, t, ifetch_req_addr_i, ifetch_req_id_i[IFETCH_SLOT_W-1:0]);
          end
          if (latency > worst[t]) worst[t] = latency;
          if (ifetch_req_ready_i === 1'b1) restart_outstanding[ifetch_req_id_i] = 1'b1;
          else begin
            accept_pending[t] = 1'b1;
            pending_id[t] = ifetch_req_id_i;
          end
          if (latency > 64'(REPLAY_BOUND) && !late[t]) begin
            over_bound++;
            $display(
                "CHECK FAILED: restart bound %0d: restart request of thread %0d at %h %0d cycles after the detection at %0d, bound %0d",
                cycle, t, ifetch_req_addr_i, latency, thread_detect[t], REPLAY_BOUND);
          end else begin
            $display(
                "restart bound %0d: restart request of thread %0d at %h id %b after %0d cycles",
                cycle, t, ifetch_req_addr_i, ifetch_req_id_i, latency);
          end
        end else if (flush_i[t].valid === 1'b1 && flush_i[t].kind == FLUSH_THREAD && !late[t]) begin
          awaiting[t] = 1'b0;
          replaced++;
          $display("restart bound %0d: thread flush of thread %0d replaces its restart", cycle, t);
        end else if (fault_fatal_i === 1'b1) begin
          awaiting[t] = 1'b0;
        end else if (!late[t] && cycle - thread_detect[t] > 64'(REPLAY_BOUND)) begin
          late[t] = 1'b1;
          over_bound++;
          $display(
              "CHECK FAILED: restart bound %0d: no restart request of thread %0d at %h within %0d cycles of the detection at %0d",
              cycle, t, expected_block[t], REPLAY_BOUND, thread_detect[t]);
        end else if (cycle - thread_detect[t] > RESTART_WAIT) begin
          awaiting[t] = 1'b0;
        end
      end

      // Remember a request that the port leaves waiting
      offer_held = ifetch_req_valid_i === 1'b1 && ifetch_req_ready_i !== 1'b1;
      offer_id   = ifetch_req_id_i;
    end
  end

  // Print the figures and return the number of failed checks
  function automatic int unsigned report();
    int unsigned failed;
    if (!enabled) return 0;
    failed = over_bound + wrong_slot;
    $display(
        "restart bound: %0d recoveries, %0d and %0d restart requests checked, worst %0d and %0d cycles, bound %0d, %0d over",
        recoveries, checked[0], checked[1], worst[0], worst[1], REPLAY_BOUND, over_bound);
    $display(
        "restart bound: %0d replaced by a thread flush, %0d superseded by a recovery, %0d detections with a restart request outstanding",
        replaced, superseded, met_outstanding);
    $display(
        "restart bound: detections with a thread's %0d sequential slots outstanding %0d, at most %0d requests of one thread outstanding",
        SEQUENTIAL_SLOTS, met_full, worst_outstanding);
    $display(
        "restart bound: detections with the first request after a flush outstanding, a refetch %0d, an interrupt %0d, a trap %0d, a recovery %0d",
        met_cause[CAUSE_REFETCH], met_cause[CAUSE_INTERRUPT], met_cause[CAUSE_TRAP],
        met_cause[CAUSE_RECOVERY]);
    $display("restart bound: detections with the requests of a refetch and an interrupt outstanding %0d",
             met_both);
    if (listed(required, "full") && met_full == 0) begin
      $display("CHECK FAILED: restart bound: no detection met a thread with every sequential slot outstanding");
      failed++;
    end
    if (listed(required, "refetch") && met_cause[CAUSE_REFETCH] == 0) begin
      $display("CHECK FAILED: restart bound: no detection met the missing request of a refetch");
      failed++;
    end
    if (listed(required, "interrupt") && met_cause[CAUSE_INTERRUPT] == 0) begin
      $display("CHECK FAILED: restart bound: no detection met the missing request of an interrupt");
      failed++;
    end
    if (listed(required, "both") && met_both == 0) begin
      $display("CHECK FAILED: restart bound: no detection met the missing requests of a refetch and an interrupt at once");
      failed++;
    end
    if (recoveries == 0) begin
      $display("CHECK FAILED: restart bound: no recovery to measure");
      failed++;
    end
    return failed;
  endfunction

endmodule
