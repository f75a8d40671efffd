// Replay flush proof harness

module bsm_replay_flush_formal
  import bsm_pkg::*;
#(
    parameter int unsigned FLUSH_BOUND   = 2,
    parameter int unsigned RESTART_BOUND = 12
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input br_resolve_t [            1:0]                   resolve_i,
    input tflush_req_t [NUM_THREADS-1:0]                   tflush_req_i,
    input logic        [NUM_THREADS-1:0][        XLEN-1:0] arch_pc_i,
    input logic        [NUM_THREADS-1:0]                   performed_pending_i,
    input logic        [NUM_THREADS-1:0]                   performed_next_i,
    input err_t                                            rename_err_i,
    input err_t                                            rob_err_i,
    input err_t        [    NUM_IQS-1:0]                   iq_err_i,
    input err_t                                            lsu_err_i,
    input err_t                                            csr_err_i,
    input logic        [       XLEN-1:0]                   store_err_addr_i,
    input retire_t     [NUM_THREADS-1:0][ GROUP_WIDTH-1:0] retire_i,
    input logic        [NUM_THREADS-1:0]                   wfi_wait_i,
    input logic        [NUM_THREADS-1:0]                   has_work_i,
    input logic        [NUM_THREADS-1:0]                   lsu_idle_i,
    input logic        [NUM_THREADS-1:0]                   sq_drained_i,
    input logic                                            rename_busy_i,
    input logic                                            psel_i,
    input logic                                            penable_i,
    input logic                                            pwrite_i,
    input logic        [ APB_ADDR_W-1:0]                   paddr_i,
    input logic        [ APB_DATA_W-1:0]                   pwdata_i,
    input logic        [            3:0]                   pstrb_i,
    input logic        [            2:0]                   pprot_i
);

  localparam int unsigned COUNT_W = 6;

  config_e cfg;
  flush_t [NUM_THREADS-1:0] flush;
  logic [NUM_THREADS-1:0] fetch_stop;
  logic fatal;
  logic rebuild_start;

  bsm_redundancy u_redundancy (
      .clk_i,
      .rst_ni,
      .cfg_o                (cfg),
      .mode_redundant_o     (),
      .resolve_i,
      .tflush_req_i,
      .arch_pc_i,
      .performed_pending_i,
      .performed_next_i,
      .flush_o              (flush),
      .flush_keep_o         (),
      .br_clear_o           (),
      .rename_err_i,
      .rob_err_i,
      .iq_err_i,
      .lsu_err_i,
      .store_err_addr_i,
      .retire_i,
      .wfi_wait_i,
      .has_work_i,
      .lsu_idle_i,
      .sq_drained_i,
      .csr_err_i,
      .switch_o             (),
      .rename_busy_i,
      .rebuild_start_o      (rebuild_start),
      .fetch_stop_o         (fetch_stop),
      .dispatch_stop_o      (),
      .retire_stop_o        (),
      .irq_block_o          (),
      .store_release_allow_o(),
      .dev_base_o           (),
      .dev_mask_o           (),
      .fault_fatal_o        (fatal),
      .fault_fatal_n_o      (),
      .fault_event_valid_o  (),
      .fault_event_class_o  (),
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .prdata_o             (),
      .pready_o             (),
      .pslverr_o            ()
  );

  // Start from reset and stay out of it
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Find the reports that start a recovery
  function automatic logic starts_recovery(err_t report);
    return report.valid && (report.kind inside {ERR_MAP_SPECULATIVE, ERR_FREELIST, ERR_ALLOCATION,
                                                ERR_ROB_PARITY, ERR_RETIRE_PC, ERR_IQ_PARITY,
                                                ERR_WATCHDOG, ERR_DIVERGENCE});
  endfunction

  logic reported;
  logic rebuilding_q;
  logic detect_open_q;
  logic [COUNT_W-1:0] detect_count_q;
  logic [NUM_THREADS-1:0] window_q;
  logic [NUM_THREADS-1:0][COUNT_W-1:0] window_count_q;
  logic [NUM_THREADS-1:0] recovery_flush;

  always_comb begin
    reported = starts_recovery(rename_err_i) || starts_recovery(rob_err_i)
             || starts_recovery(lsu_err_i) || starts_recovery(csr_err_i);
    for (int q = 0; q < NUM_IQS; q++) reported |= starts_recovery(iq_err_i[q]);
    reported |= u_redundancy.watchdog_expire != '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      recovery_flush[t] = flush[t].valid && (flush[t].kind == FLUSH_RECOVERY) && flush[t].redirect;
    end
  end

  // Follow the oldest report that starts a recovery. Reports that meet a
  // recovery or its rebuild come from removed state and start nothing. A
  // performed access no longer holds the broadcast back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuilding_q <= 1'b0;
      detect_open_q <= 1'b0;
      detect_count_q <= '0;
    end else begin
      if (recovery_flush != '0) rebuilding_q <= 1'b1;
      else if (!u_redundancy.rebuild_wait) rebuilding_q <= 1'b0;

      if (recovery_flush != '0 || fatal) begin
        detect_open_q <= 1'b0;
      end else if (detect_open_q) begin
        detect_count_q <= detect_count_q + 1'b1;
      end else if (reported && !rebuilding_q) begin
        detect_open_q <= 1'b1;
        detect_count_q <= COUNT_W'(1);
      end
    end
  end

  // Follow each thread for RESTART_BOUND cycles after its recovery broadcast
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      window_count_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (recovery_flush[t]) begin
          window_q[t] <= 1'b1;
          window_count_q[t] <= COUNT_W'(1);
        end else if (window_count_q[t] == COUNT_W'(RESTART_BOUND)) begin
          window_q[t] <= 1'b0;
        end else begin
          window_count_q[t] <= window_count_q[t] + 1'b1;
        end
      end
    end
  end

  // Keep rename busy with the rebuild from the cycle after it starts, which
  // is at the broadcast or, with a kept access, once that access has left
  logic rebuild_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rebuild_started_q <= 1'b0;
    else if (window_q == '0 && recovery_flush == '0) rebuild_started_q <= 1'b0;
    else if (rebuild_start) rebuild_started_q <= 1'b1;
  end

  always_comb begin
    if (window_q != '0 && rebuild_started_q) assume (rename_busy_i);
  end

  // Detection to recovery broadcast
  always_comb begin
    if (rst_ni && detect_open_q) assert (detect_count_q <= COUNT_W'(FLUSH_BOUND));
  end

  // The recovery broadcast restarts every running thread
  always_comb begin
    if (rst_ni && recovery_flush != '0) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thread_runs(cfg, t[0])) assert (recovery_flush[t]);
      end
    end
  end

  // Fetch runs after the broadcast, and nothing else flushes the thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (rst_ni && window_q[t] && !fatal) assert (!fetch_stop[t]);
    end
  end

endmodule
