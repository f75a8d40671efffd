// Reorder-buffer port monitor

module bsm_rob_monitor
  import bsm_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input config_e                               cfg_i,
    input logic        [NUM_THREADS-1:0][ROB_CNT_W-1:0] free_count_i,
    input flush_t      [NUM_THREADS-1:0]         flush_i,
    input logic        [NUM_THREADS-1:0]         wfi_wait_i,
    input refetch_t                              refetch_i,
    input tflush_req_t [NUM_THREADS-1:0]         tflush_req_i,
    input logic        [NUM_THREADS-1:0][XLEN-1:0] arch_pc_i,
    input retire_t     [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i
);

  longint unsigned marks[NUM_THREADS];
  longint unsigned refetches[NUM_THREADS];
  longint unsigned pair_marks[NUM_THREADS];
  longint unsigned pair_refetches[NUM_THREADS];
  int only_thread;
  int cap_thread;
  longint unsigned cap_meets[NUM_THREADS];
  longint unsigned cycle;
  longint unsigned store_pairs;
  longint unsigned store_pairs_back_to_back;
  longint unsigned store_pairs_needed;
  logic store_pair_last;

  initial begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      marks[t] = 0;
      refetches[t] = 0;
      pair_marks[t] = 0;
      pair_refetches[t] = 0;
    end
    cycle = 0;
    only_thread = -1;
    void'($value$plusargs("MARKS_ONLY=%d", only_thread));
    cap_thread = -1;
    void'($value$plusargs("CAP_COVER=%d", cap_thread));
    for (int t = 0; t < NUM_THREADS; t++) cap_meets[t] = 0;
    store_pairs = 0;
    store_pairs_back_to_back = 0;
    store_pairs_needed = 0;
    store_pair_last = 1'b0;
    void'($value$plusargs("STORE_PAIRS_B2B=%d", store_pairs_needed));
  end

  // Count store pairs that retire in redundant mode, and those that retire in
  // the cycle after another store pair
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      logic store_pair;
      store_pair = 1'b0;
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (cfg_i == CFG_REDUNDANT && retire_i[0][j].valid === 1'b1 &&
            retire_i[0][j].is_store === 1'b1 && retire_i[1][j].valid === 1'b1) begin
          store_pair = 1'b1;
        end
      end
      if (store_pair) store_pairs++;
      if (store_pair && store_pair_last) store_pairs_back_to_back++;
      store_pair_last = store_pair;
    end else begin
      store_pair_last = 1'b0;
    end
  end

  // Count marks written into the reorder buffer, and the refetches of a
  // marked load, which restart at the thread's own architectural PC. The
  // counts of redundant mode are kept apart.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      cycle++;
      if (refetch_i.valid === 1'b1) begin
        marks[refetch_i.thread]++;
        if (cfg_i == CFG_REDUNDANT) pair_marks[refetch_i.thread]++;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (tflush_req_i[t].valid === 1'b1 && tflush_req_i[t].reason == TFLUSH_REFETCH &&
            tflush_req_i[t].target == arch_pc_i[t]) begin
          refetches[t]++;
          if (cfg_i == CFG_REDUNDANT) pair_refetches[t]++;
          if (only_thread >= 0) begin
            $display("marks %0d: thread %0d refetches its load at %h", cycle, t, arch_pc_i[t]);
          end
        end
      end
    end
  end

  // Count branch kills of one thread in cycles in which the other thread's
  // partition has no free entry. A thread asleep in wfi fills its partition
  // with its wait loop, so it does not count.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && cfg_i == CFG_SPLIT_BOTH) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (free_count_i[t] == '0 && wfi_wait_i[t] !== 1'b1 && flush_i[1-t].valid === 1'b1 &&
            flush_i[1-t].kind == FLUSH_BRANCH) begin
          cap_meets[t]++;
        end
      end
    end
  end

  // Print the counts, and with +MARKS_ONLY=t fail unless thread t refetched a
  // marked load in redundant mode and the other copy had no mark there. With
  // +CAP_COVER=t fail unless thread t at its cap met a kill of the other, and
  // with +STORE_PAIRS_B2B=n unless n store pairs retired each in the
  // cycle after another.
  function automatic int unsigned report();
    int unsigned failed;
    failed = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      $display("rob cap: %0d branch kills of thread %0d while thread %0d had no free entry",
               cap_meets[t], 1 - t, t);
    end
    $display("store pairs: %0d retired in redundant mode, %0d in the cycle after another",
             store_pairs, store_pairs_back_to_back);
    if (store_pairs_back_to_back < store_pairs_needed) begin
      $display("CHECK FAILED: %0d store pairs retired back to back, at least %0d required",
               store_pairs_back_to_back, store_pairs_needed);
      failed++;
    end
    if (cap_thread >= 0 && cap_meets[cap_thread] == 0) begin
      $display("CHECK FAILED: no branch kill met thread %0d at its reorder buffer cap", cap_thread);
      failed++;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      $display("ordering marks: thread %0d %0d marks, %0d refetches, in redundant mode %0d and %0d",
               t, marks[t], refetches[t], pair_marks[t], pair_refetches[t]);
    end
    if (only_thread >= 0) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (t == only_thread && pair_refetches[t] == 0) begin
          $display("CHECK FAILED: thread %0d never refetched a marked load", t);
          failed++;
        end
        if (t != only_thread && (pair_refetches[t] != 0 || pair_marks[t] != 0)) begin
          $display("CHECK FAILED: thread %0d has %0d marks and %0d refetches, none expected", t,
                   pair_marks[t], pair_refetches[t]);
          failed++;
        end
      end
    end
    return failed;
  endfunction

endmodule
