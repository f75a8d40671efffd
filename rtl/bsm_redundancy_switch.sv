// Mode-switch sequencer

module bsm_redundancy_switch
  import bsm_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                request_i,
    input  config_e                             request_cfg_i,
    input  logic    [NUM_THREADS-1:0]           performed_pending_i,
    input  logic    [NUM_THREADS-1:0]           sq_drained_i,
    input  logic    [NUM_THREADS-1:0]           lsu_idle_i,
    input  logic                                recovery_active_i,
    input  logic                                fatal_i,
    input  logic                                rename_busy_i,
    input  logic    [       XLEN-1:0]           t0_arch_pc_i,
    input  logic    [       XLEN-1:0]           t1_vector_i,
    output config_e                             cfg_o,
    output logic                                redundant_o,
    output config_e                             target_o,
    output switch_t                             switch_o,
    output logic                                busy_o,
    output logic                                fetch_stop_o,
    output logic                                irq_block_o,
    output logic                                dispatch_stop_o,
    output logic                                retire_stop_o,
    output logic                                drain_flush_o,
    output logic                                access_stop_o,
    output logic                                resume_o,
    output logic    [NUM_THREADS-1:0][XLEN-1:0] resume_pc_o
);

  typedef enum logic [2:0] {
    SWITCH_IDLE   = 3'd0,
    SWITCH_REPLAY = 3'd1,
    SWITCH_STOP   = 3'd2,
    SWITCH_FLUSH  = 3'd3,
    SWITCH_DRAIN  = 3'd4,
    SWITCH_APPLY  = 3'd5,
    SWITCH_RESUME = 3'd6
  } switch_state_e;

  // Pick the state thread 1 takes in the new configuration
  function automatic t1_init_e t1_init_for(config_e from_cfg, config_e to_cfg);
    if (to_cfg == CFG_REDUNDANT) return T1_COPY;
    if (to_cfg == CFG_SPLIT_PARKED) return T1_PARK;
    if (from_cfg != CFG_SPLIT_BOTH) return T1_RESET;
    return T1_KEEP;
  endfunction

  switch_state_e state_q;
  switch_state_e state_d;
  config_e cfg_q;
  logic redundant_q;
  config_e target_q;
  switch_t switch_q;
  logic settle_q;

  logic performed_any;
  logic drained;
  logic apply;
  logic stopped;

  always_comb begin
    performed_any = |performed_pending_i;
    drained = (&sq_drained_i) && (&lsu_idle_i) && !performed_any;
  end

  // Step the sequence
  //
  // Any recovery while the drain runs sends the sequence back to SWITCH_REPLAY,
  // where fetch runs in the old configuration until the replayed instruction
  // has retired. The drain then starts again from SWITCH_STOP, so a fault that
  // diverges every time reaches the replay limit instead of being switched
  // away.
  always_comb begin
    state_d = state_q;
    drain_flush_o = 1'b0;
    apply = 1'b0;
    unique case (state_q)
      SWITCH_IDLE: begin
        if (request_i) state_d = recovery_active_i ? SWITCH_REPLAY : SWITCH_STOP;
      end
      SWITCH_REPLAY: begin
        if (!recovery_active_i) state_d = SWITCH_STOP;
      end
      SWITCH_STOP: begin
        if (recovery_active_i) begin
          state_d = SWITCH_REPLAY;
        end else if (!performed_any) begin
          // The access stop holds every head access in this step, so none is
          // performed in the cycle of the drain flush. The flush would free
          // the pair of such an access, and its response would then complete
          // a free entry while performed_pending never clears.
          state_d = SWITCH_FLUSH;
          drain_flush_o = 1'b1;
        end
      end
      SWITCH_FLUSH: begin
        state_d = recovery_active_i ? SWITCH_REPLAY : SWITCH_DRAIN;
      end
      SWITCH_DRAIN: begin
        if (recovery_active_i) begin
          state_d = SWITCH_REPLAY;
        end else if (drained) begin
          state_d = SWITCH_APPLY;
          apply   = 1'b1;
        end
      end
      SWITCH_APPLY: state_d = SWITCH_RESUME;
      SWITCH_RESUME: state_d = SWITCH_IDLE;
      default: state_d = SWITCH_IDLE;
    endcase
    if (fatal_i) begin
      state_d = SWITCH_IDLE;
      drain_flush_o = 1'b0;
      apply = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= SWITCH_IDLE;
    else state_q <= state_d;
  end

  // Hold the requested configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= CFG_SPLIT_BOTH;
    end else if ((state_q == SWITCH_IDLE) && request_i && !fatal_i) begin
      target_q <= request_cfg_i;
    end else if (fatal_i && (state_q != SWITCH_IDLE)) begin
      target_q <= cfg_q;
    end
  end

  // Change the configuration and announce it in the same cycle. The mode
  // output has a flop of its own, so that the core port leaves a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_SPLIT_BOTH;
      redundant_q <= 1'b0;
      switch_q <= '0;
    end else begin
      switch_q.valid <= apply;
      if (apply) begin
        cfg_q <= target_q;
        redundant_q <= target_q == CFG_REDUNDANT;
        switch_q.t1_init <= t1_init_for(cfg_q, target_q);
      end
    end
  end

  // Hold dispatch after the switch until rename has rebuilt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settle_q <= 1'b0;
    else if (apply) settle_q <= 1'b1;
    else if ((state_q == SWITCH_IDLE) && !rename_busy_i) settle_q <= 1'b0;
  end

  // Drive the thread controls
  always_comb begin
    unique case (state_q)
      SWITCH_STOP, SWITCH_FLUSH, SWITCH_DRAIN: stopped = !recovery_active_i;
      SWITCH_APPLY, SWITCH_RESUME: stopped = 1'b1;
      default: stopped = 1'b0;
    endcase
    busy_o = state_q != SWITCH_IDLE;
    fetch_stop_o = stopped;
    irq_block_o = stopped;
    dispatch_stop_o = stopped || settle_q;
    retire_stop_o = drain_flush_o || (state_q == SWITCH_FLUSH);
    access_stop_o = state_q inside {SWITCH_STOP, SWITCH_FLUSH, SWITCH_DRAIN};
    resume_o = (state_q == SWITCH_RESUME) && !fatal_i;
    resume_pc_o[0] = t0_arch_pc_i;
    for (int t = 1; t < NUM_THREADS; t++) begin
      resume_pc_o[t] = (cfg_q == CFG_REDUNDANT) ? t0_arch_pc_i : t1_vector_i;
    end
  end

  assign cfg_o = cfg_q;
  assign redundant_o = redundant_q;
  assign target_o = target_q;
  assign switch_o = switch_q;

endmodule
