// Fetch request stage

module bsm_fetch_request
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned ROOM_W = FQ_CNT_W + 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  config_e                                        cfg_i,
    input  logic                                           boot_i,
    input  logic       [NUM_THREADS-1:0][        XLEN-1:0] boot_addr_i,
    input  logic       [NUM_THREADS-1:0]                   fetch_stop_i,
    input  logic       [NUM_THREADS-1:0][    ICOUNT_W-1:0] icount_i,
    input  flush_t     [NUM_THREADS-1:0]                   flush_i,
    input  logic                                           redirect_i,
    input  logic                                           redirect_thread_i,
    input  logic       [       XLEN-1:0]                   redirect_target_i,
    input  logic       [NUM_THREADS-1:0]                   alloc_i,
    input  logic                                           alloc_taken_i,
    input  logic       [NUM_THREADS-1:0]                   ftq_valid_i,
    input  logic       [NUM_THREADS-1:0][   FTQ_IDX_W-1:0] ftq_idx_i,
    input  ftq_entry_t [NUM_THREADS-1:0]                   ftq_entry_i,
    output logic       [NUM_THREADS-1:0]                   ftq_request_o,
    output logic       [NUM_THREADS-1:0]                   alloc_requested_o,
    output logic       [NUM_THREADS-1:0][      SLOT_W-1:0] predict_slot_o,
    output logic       [NUM_THREADS-1:0]                   urgent_o,
    output logic       [NUM_THREADS-1:0]                   waiting_o,
    output logic       [NUM_THREADS-1:0]                   idle_o,
    input  logic       [NUM_THREADS-1:0][IFETCH_SLOTS-1:0] slot_taken_i,
    input  logic       [NUM_THREADS-1:0][IFETCH_SLOTS-1:0] slot_busy_i,
    input  logic       [NUM_THREADS-1:0][      ROOM_W-1:0] inflight_i,
    input  logic       [NUM_THREADS-1:0][    FQ_CNT_W-1:0] fq_count_i,
    output logic                                           load_o,
    output logic                                           load_thread_o,
    output logic       [     SLOT_W-1:0]                   load_slot_o,
    output request_t                                       load_req_o,
    output logic                                           load_predicted_o,
    output logic       [       XLEN-1:0]                   load_next_o,
    output logic                                           load_dropped_o,
    output logic                                           drop_o,
    output logic                                           drop_thread_o,
    output logic       [     SLOT_W-1:0]                   drop_slot_o,
    output logic                                           ifetch_req_valid_o,
    input  logic                                           ifetch_req_ready_i,
    output logic       [       XLEN-1:0]                   ifetch_req_addr_o,
    output logic       [IFETCH_ID_W-1:0]                   ifetch_req_id_o
);

  localparam int unsigned AHEAD_W = 2;

  // Per-thread redirect state
  logic [NUM_THREADS-1:0]                               direct_q;
  logic [NUM_THREADS-1:0][        XLEN-1:0]             direct_pc_q;
  logic [NUM_THREADS-1:0]                               restart_q;
  logic [NUM_THREADS-1:0]                               recovery_q;
  logic [NUM_THREADS-1:0]                               guess_q;
  logic [NUM_THREADS-1:0][        XLEN-1:0]             guess_pc_q;
  logic [NUM_THREADS-1:0][     AHEAD_W-1:0]             ahead_q;
  logic [NUM_THREADS-1:0][             1:0][SLOT_W-1:0] await_q;
  logic [NUM_THREADS-1:0]                               idle_q;
  logic                                                 tie_q;

  // Request register
  logic                                                 req_valid_q;
  logic [       XLEN-1:0]                               req_addr_q;
  logic [IFETCH_ID_W-1:0]                               req_id_q;

  // Candidates of each thread
  logic [NUM_THREADS-1:0]                               redirect_now;
  logic [NUM_THREADS-1:0]                               predecode_now;
  logic [NUM_THREADS-1:0]                               normal_alloc;
  logic [NUM_THREADS-1:0]                               merge;
  logic [NUM_THREADS-1:0]                               want_direct;
  logic [NUM_THREADS-1:0]                               want_guess;
  logic [NUM_THREADS-1:0]                               want_block;
  logic [NUM_THREADS-1:0]                               restart;
  logic [NUM_THREADS-1:0]                               recovery;
  logic [NUM_THREADS-1:0]                               runs;
  logic [NUM_THREADS-1:0]                               room;
  logic [NUM_THREADS-1:0][IFETCH_SLOTS-1:0]             slot_free;
  logic [NUM_THREADS-1:0]                               slot_found;
  logic [NUM_THREADS-1:0][      SLOT_W-1:0]             slot_pick;
  logic [NUM_THREADS-1:0][        XLEN-1:0]             pc_pick;
  logic [NUM_THREADS-1:0]                               eligible_rq;
  logic [NUM_THREADS-1:0]                               pool_rq;
  logic                                                 free;
  logic                                                 thread_rq;
  logic                                                 tie_rq;
  logic [       XLEN-1:0]                               load_pc;
  logic [       XLEN-1:0]                               load_block;

  // Find each thread's next request: its redirect block, the guessed block
  // behind it, or its oldest target-queue block not yet requested. The
  // predictor never takes a thread whose redirect request waits, so that
  // block is never written to the target queue ahead of its request.
  always_comb begin
    logic [ROOM_W-1:0] need;
    for (int t = 0; t < NUM_THREADS; t++) begin
      redirect_now[t] = flush_i[t].valid && flush_i[t].redirect;
      predecode_now[t] = redirect_i && (redirect_thread_i == t[0]);
      normal_alloc[t] = alloc_i[t] && (ahead_q[t] == '0);
      merge[t] = alloc_i[t] && (ahead_q[t] != '0);

      want_direct[t] = redirect_now[t] || (direct_q[t] && !flush_i[t].valid);
      want_guess[t] = !want_direct[t] && guess_q[t] && !flush_i[t].valid && !normal_alloc[t];
      want_block[t] = !want_direct[t] && !guess_q[t] && !direct_q[t] && (ahead_q[t] == '0)
                    && ftq_valid_i[t] && !flush_i[t].valid;

      restart[t] = want_direct[t] && (redirect_now[t] ? flush_i[t].kill_all : restart_q[t]);
      recovery[t] = redirect_now[t] ? (flush_i[t].kind == FLUSH_RECOVERY) : recovery_q[t];

      if (want_direct[t]) pc_pick[t] = redirect_now[t] ? flush_i[t].target : direct_pc_q[t];
      else if (want_guess[t]) pc_pick[t] = guess_pc_q[t];
      else pc_pick[t] = ftq_entry_i[t].pc;

      // Pick a slot: a restart identifier for the first request after a
      // thread or recovery flush, else the lowest free sequential slot. A
      // flush empties every slot that holds a response, so its own redirect
      // request can take one.
      slot_free[t]  = redirect_now[t] ? ~slot_busy_i[t] : ~slot_taken_i[t];
      slot_found[t] = 1'b0;
      slot_pick[t]  = '0;
      for (int s = SEQ_SLOTS - 1; s >= 0; s--) begin
        if (slot_free[t][s]) begin
          slot_found[t] = 1'b1;
          slot_pick[t]  = SLOT_W'(s);
        end
      end
      if (restart[t] && recovery[t] && slot_free[t][IFETCH_RECOVERY_SLOT]) begin
        slot_found[t] = 1'b1;
        slot_pick[t]  = SLOT_W'(IFETCH_RECOVERY_SLOT);
      end
      if (restart[t] && slot_free[t][IFETCH_RESTART_SLOT]) begin
        slot_found[t] = 1'b1;
        slot_pick[t]  = SLOT_W'(IFETCH_RESTART_SLOT);
      end

      // Apply the room rule. A flush empties the fetch queue and kills every
      // block in flight, so its own redirect request always fits.
      need = ROOM_W'(fq_count_i[t]) + inflight_i[t] + ROOM_W'(FETCH_INSTRS);
      room[t] = redirect_now[t] || (need <= ROOM_W'(FQ_DEPTH));

      runs[t] = !boot_i && thread_runs(cfg_i, t[0]) && !fetch_stop_i[t] &&
          (redirect_now[t] || (!idle_q[t] && !flush_i[t].valid));
      eligible_rq[t] = runs[t] && (want_direct[t] || want_guess[t] || want_block[t]) && slot_found[t]
                  && room[t];
    end
  end

  // Pick a thread: restarts first, then the smaller icount, alternating on a tie
  always_comb begin
    pool_rq = (|(eligible_rq & restart)) ? (eligible_rq & restart) : eligible_rq;
    tie_rq  = 1'b0;
    if (&pool_rq) begin
      if (icount_i[0] != icount_i[1]) begin
        thread_rq = (icount_i[1] < icount_i[0]);
      end else begin
        thread_rq = tie_q;
        tie_rq = 1'b1;
      end
    end else begin
      thread_rq = pool_rq[1];
    end
  end

  assign free = !req_valid_q || ifetch_req_ready_i;
  assign load_o = free && (|eligible_rq);
  assign load_thread_o = thread_rq;
  assign load_slot_o = slot_pick[thread_rq];
  assign load_pc = pc_pick[thread_rq];
  assign load_block = {load_pc[XLEN-1:BLOCK_W], BLOCK_W'(0)};
  assign load_next_o = prefix_add(load_block, XLEN'(FETCH_BYTES));
  assign load_predicted_o = want_block[thread_rq];

  // A guess loaded while its redirect block is predicted taken goes out
  // killed, as does every request of a thread that predecode redirects now
  assign load_dropped_o = predecode_now[thread_rq]
                        || (want_guess[thread_rq] && merge[thread_rq] && alloc_taken_i);

  always_comb begin
    load_req_o = '0;
    if (want_block[thread_rq])
      load_req_o = block_request(ftq_entry_i[thread_rq], ftq_idx_i[thread_rq]);
    load_req_o.pc = load_pc;
    load_req_o.restart = restart[thread_rq];
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ftq_request_o[t] = load_o && (thread_rq == t[0]) && want_block[t];
      alloc_requested_o[t] = (ahead_q[t] != '0);
      predict_slot_o[t] = await_q[t][0];
      urgent_o[t] = (ahead_q[t] != '0);
      waiting_o[t] = direct_q[t];
    end
  end

  assign idle_o = idle_q;

  // Kill the guess when the prediction of its redirect block exits taken
  always_comb begin
    drop_o = 1'b0;
    drop_thread_o = 1'b0;
    drop_slot_o = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (merge[t] && alloc_taken_i && (ahead_q[t] == AHEAD_W'(2))) begin
        drop_o = 1'b1;
        drop_thread_o = t[0];
        drop_slot_o = await_q[t][1];
      end
    end
  end

  // Request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_addr_q <= '0;
      req_id_q <= '0;
      tie_q <= 1'b0;
    end else begin
      if (load_o) begin
        req_valid_q <= 1'b1;
        req_addr_q <= load_block;
        req_id_q <= {thread_rq, load_slot_o};
      end else if (ifetch_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      if (load_o && tie_rq) tie_q <= !tie_q;
    end
  end

  assign ifetch_req_valid_o = req_valid_q;
  assign ifetch_req_addr_o  = req_addr_q;
  assign ifetch_req_id_o    = req_id_q;

  // Redirect, guess and prediction state of each thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic loaded;
    logic sent_ahead;
    logic [AHEAD_W-1:0] ahead;
    logic [1:0][SLOT_W-1:0] waits;

    assign loaded = load_o && (thread_rq == t[0]);
    assign sent_ahead = loaded && (want_direct[t] || want_guess[t]) && !load_dropped_o;

    // Pair each prediction with the oldest request sent ahead of it, and drop
    // the rest after a taken exit
    always_comb begin
      ahead = ahead_q[t];
      waits = await_q[t];
      if (merge[t]) begin
        waits[0] = waits[1];
        ahead = ahead - 1'b1;
        if (alloc_taken_i) ahead = '0;
      end
      if (sent_ahead) begin
        waits[ahead[0]] = load_slot_o;
        ahead = ahead + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        direct_q[t] <= 1'b0;
        direct_pc_q[t] <= '0;
        restart_q[t] <= 1'b0;
        recovery_q[t] <= 1'b0;
        guess_q[t] <= 1'b0;
        guess_pc_q[t] <= '0;
        ahead_q[t] <= '0;
        await_q[t] <= '0;
        idle_q[t] <= 1'b0;
      end else if (boot_i) begin
        direct_q[t] <= 1'b1;
        direct_pc_q[t] <= boot_addr_i[t];
      end else if (flush_i[t].valid) begin
        idle_q[t] <= !flush_i[t].redirect;
        direct_q[t] <= redirect_now[t] && !loaded;
        direct_pc_q[t] <= flush_i[t].target;
        restart_q[t] <= redirect_now[t] && flush_i[t].kill_all && !loaded;
        recovery_q[t] <= redirect_now[t] && (flush_i[t].kind == FLUSH_RECOVERY) && !loaded;
        guess_q[t] <= loaded;
        guess_pc_q[t] <= load_next_o;
        ahead_q[t] <= loaded ? AHEAD_W'(1) : '0;
        await_q[t][0] <= load_slot_o;
      end else if (predecode_now[t]) begin
        direct_q[t] <= 1'b1;
        direct_pc_q[t] <= redirect_target_i;
        restart_q[t] <= 1'b0;
        recovery_q[t] <= 1'b0;
        guess_q[t] <= 1'b0;
        ahead_q[t] <= '0;
      end else begin
        if (loaded && want_direct[t]) begin
          direct_q[t] <= 1'b0;
          restart_q[t] <= 1'b0;
          recovery_q[t] <= 1'b0;
          guess_q[t] <= 1'b1;
          guess_pc_q[t] <= load_next_o;
        end else if ((loaded && want_guess[t]) || normal_alloc[t] || (merge[t] && alloc_taken_i))
        begin
          guess_q[t] <= 1'b0;
        end
        ahead_q[t] <= ahead;
        await_q[t] <= waits;
      end
    end
  end

endmodule
