// Rename rebuild engine

module bsm_rename_rebuild
  import bsm_pkg::*;
  import bsm_rename_pkg::*;
(
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  config_e                                                           cfg_i,
    input  logic                                                              start_i,
    input  logic          [ NUM_THREADS-1:0][RENAMED_AREGS:1][MAP_CODE_W-1:0] comm_a_i,
    input  logic          [ NUM_THREADS-1:0][RENAMED_AREGS:1][MAP_CODE_W-1:0] comm_b_i,
    input  logic          [   NUM_PREGS-1:0]                                  alloc_i,
    input  pending_preg_t [ NUM_THREADS-1:0]                                  pending_preg_i,
    input  switch_t                                                           switch_i,
    output logic                                                              busy_o,
    output logic                                                              map_we_o,
    output logic                                                              map_thread_o,
    output logic          [      AREG_W-1:0]                                  map_areg_o,
    output logic          [  MAP_CODE_W-1:0]                                  map_code_o,
    output logic          [             1:0]                                  set_valid_o,
    output logic          [             1:0][     PREG_W-1:0]                 set_preg_o,
    output logic          [             1:0]                                  set_ready_o,
    output logic          [ NUM_THREADS-1:0]                                  fill_o,
    output logic          [      PREG_W-1:0]                                  fill_preg_o,
    output rf_copy_t      [NUM_WB_PORTS-1:0]                                  copy_o,
    output err_t                                                              err_o
);

  localparam int unsigned ARCH_REGS = RENAMED_AREGS;
  localparam int unsigned COPY_INDEX_W = AREG_W + 1;

  typedef enum logic [2:0] {
    REBUILD_IDLE       = 3'd0,
    REBUILD_SCRUB      = 3'd1,
    REBUILD_WALK       = 3'd2,
    REBUILD_COPY       = 3'd3,
    REBUILD_COPY_READ  = 3'd4,
    REBUILD_COPY_WRITE = 3'd5
  } rebuild_state_e;

  rebuild_state_e                                    state_q;
  logic           [      PREG_W-1:0]                 index_q;
  logic                                              thread_q;
  logic           [ NUM_THREADS-1:0]                 map_live_q;
  logic           [ NUM_THREADS-1:0][      AREG_W:0] assign_index_q;
  logic           [ NUM_THREADS-1:0][PREG_CNT_W-1:0] fill_count_q;
  logic           [ NUM_THREADS-1:0][PREG_CNT_W-1:0] quota;
  logic           [ NUM_THREADS-1:0]                 assign_need;
  logic           [ NUM_THREADS-1:0]                 assign_now;
  logic           [      AREG_W-1:0]                 scrub_areg;
  logic           [  MAP_CODE_W-1:0]                 scrub_code_a;
  logic           [  MAP_CODE_W-1:0]                 scrub_code_b;
  logic                                              scrub;
  logic           [      PREG_W-1:0]                 scrub_value;
  logic                                              scrub_fix;
  logic                                              scrub_bad;
  logic                                              scrub_double;
  lookup_flags_t                                     scrub_flags;
  logic           [  MAP_CODE_W-1:0]                 scrub_code;
  logic           [  MAP_CODE_W-1:0]                 walk_code;
  logic                                              walk_free;
  logic                                              walk_last;
  logic                                              copy_pending_q;
  logic                                              copy_zero_q;
  logic           [COPY_INDEX_W-1:0]                 copy_index_q;
  logic                                              copy_last;
  rf_copy_t       [NUM_WB_PORTS-1:0]                 copy_d;
  rf_copy_t       [NUM_WB_PORTS-1:0]                 copy_q;
  err_t                                              copy_err;
  logic           [NUM_WB_PORTS-1:0][    AREG_W-1:0] copy_areg;
  logic           [NUM_WB_PORTS-1:0]                 copy_in_range;
  logic           [NUM_WB_PORTS-1:0]                 copy_src_bad;
  logic           [NUM_WB_PORTS-1:0]                 copy_dst_bad;
  lookup_flags_t  [NUM_WB_PORTS-1:0]                 copy_src_flags;
  lookup_flags_t  [NUM_WB_PORTS-1:0]                 copy_dst_flags;
  err_t                                              scrub_err;

  assign busy_o = state_q != REBUILD_IDLE;

  // Shares of the configuration
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      quota[t] = '0;
      if (thread_runs(cfg_i, t[0])) quota[t] = preg_share(cfg_i, t[0]) - PREG_CNT_W'(ARCH_REGS);
      assign_need[t] = !map_live_q[t] && thread_runs(cfg_i, t[0]) &&
          assign_index_q[t] <= (AREG_W + 1)'(ARCH_REGS);
    end
  end

  // Scrub one committed entry per cycle, thread 0 first
  assign scrub_areg = index_q[AREG_W-1:0];
  assign scrub = state_q == REBUILD_SCRUB && map_live_q[thread_q] && thread_runs(
      cfg_i, thread_q
  ) && scrub_areg != '0;
  assign scrub_code_a = map_entry(comm_a_i[thread_q], scrub_areg);
  assign scrub_code_b = map_entry(comm_b_i[thread_q], scrub_areg);

  bsm_rename_lookup u_lookup (
      .code_a_i         (scrub_code_a),
      .code_b_i         (scrub_code_b),
      .value_o          (scrub_value),
      .corrected_o      (scrub_fix),
      .bad_o            (scrub_bad),
      .a_corrected_o    (scrub_flags[0]),
      .b_corrected_o    (scrub_flags[1]),
      .a_uncorrectable_o(scrub_flags[2]),
      .b_uncorrectable_o(scrub_flags[3]),
      .disagree_o       (scrub_flags[4])
  );

  bsm_secded_enc u_scrub_enc (
      .data_i(scrub_value),
      .code_o(scrub_code)
  );

  // Flag a register mapped twice or out of range
  assign scrub_double = 32'(scrub_value) >= NUM_PREGS || alloc_i[scrub_value];

  // Hand each unmapped register to an architectural register, then to a free list
  assign walk_free = state_q == REBUILD_WALK && !alloc_i[index_q];
  assign walk_last = 32'(index_q) == NUM_PREGS - 1;

  bsm_secded_enc u_walk_enc (
      .data_i(index_q),
      .code_o(walk_code)
  );

  always_comb begin
    logic taken;
    taken      = !walk_free;
    assign_now = '0;
    fill_o     = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!taken && assign_need[t]) begin
        assign_now[t] = 1'b1;
        taken = 1'b1;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!taken && fill_count_q[t] < quota[t]) begin
        fill_o[t] = 1'b1;
        taken = 1'b1;
      end
    end
  end

  assign fill_preg_o = index_q;

  // Write both map copies of one thread
  always_comb begin
    map_we_o     = scrub;
    map_thread_o = thread_q;
    map_areg_o   = scrub_areg;
    map_code_o   = scrub_code;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (assign_now[t]) begin
        map_we_o     = 1'b1;
        map_thread_o = t[0];
        map_areg_o   = assign_index_q[t][AREG_W-1:0];
        map_code_o   = walk_code;
      end
    end
  end

  // Mark mapped registers allocated and ready, except a pending destination
  always_comb begin
    set_valid_o[0] = scrub && 32'(scrub_value) < NUM_PREGS;
    set_preg_o[0]  = scrub_value;
    set_ready_o[0] = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pending_preg_i[t].valid && pending_preg_i[t].preg == scrub_value) set_ready_o[0] = 1'b0;
    end
    set_valid_o[1] = |assign_now;
    set_preg_o[1]  = index_q;
    set_ready_o[1] = 1'b1;
  end

  // Report scrub results
  always_comb begin
    scrub_err = '0;
    scrub_err.thread = thread_q;
    scrub_err.syndrome[SYN_AREG+:AREG_W] = scrub_areg;
    scrub_err.syndrome[SYN_FLAGS+:LOOKUP_FLAGS_W] = scrub_flags;
    scrub_err.syndrome[SYN_DOUBLE_MAP] = scrub_double;
    scrub_err.syndrome[SYN_LOOKUP+:LOOKUP_W] = SYN_LOOKUP_SCRUB;
    if (scrub && (scrub_bad || scrub_double)) begin
      scrub_err.valid = 1'b1;
      scrub_err.kind  = ERR_MAP_COMMITTED;
    end else if (scrub && scrub_fix) begin
      scrub_err.valid = 1'b1;
      scrub_err.kind  = ERR_MAP_CORRECTED;
    end
  end

  // Pair thread 0's committed registers with thread 1's, four per cycle
  assign copy_last = 32'(copy_index_q) + NUM_WB_PORTS > ARCH_REGS;

  for (genvar k = 0; k < NUM_WB_PORTS; k++) begin : g_copy
    logic [COPY_INDEX_W-1:0] index;
    logic [      PREG_W-1:0] src;
    logic [      PREG_W-1:0] dst;
    logic                    src_fix_unused;
    logic                    dst_fix_unused;

    assign index            = copy_index_q + COPY_INDEX_W'(k);
    assign copy_in_range[k] = 32'(index) <= ARCH_REGS;
    assign copy_areg[k]     = index[AREG_W-1:0];

    bsm_rename_lookup u_src (
        .code_a_i         (map_entry(comm_a_i[0], copy_areg[k])),
        .code_b_i         (map_entry(comm_b_i[0], copy_areg[k])),
        .value_o          (src),
        .corrected_o      (src_fix_unused),
        .bad_o            (copy_src_bad[k]),
        .a_corrected_o    (copy_src_flags[k][0]),
        .b_corrected_o    (copy_src_flags[k][1]),
        .a_uncorrectable_o(copy_src_flags[k][2]),
        .b_uncorrectable_o(copy_src_flags[k][3]),
        .disagree_o       (copy_src_flags[k][4])
    );

    bsm_rename_lookup u_dst (
        .code_a_i         (map_entry(comm_a_i[1], copy_areg[k])),
        .code_b_i         (map_entry(comm_b_i[1], copy_areg[k])),
        .value_o          (dst),
        .corrected_o      (dst_fix_unused),
        .bad_o            (copy_dst_bad[k]),
        .a_corrected_o    (copy_dst_flags[k][0]),
        .b_corrected_o    (copy_dst_flags[k][1]),
        .a_uncorrectable_o(copy_dst_flags[k][2]),
        .b_uncorrectable_o(copy_dst_flags[k][3]),
        .disagree_o       (copy_dst_flags[k][4])
    );

    // Drop a copy whose map entry cannot be trusted, which is fatal anyway
    always_comb begin
      copy_d[k] = '0;
      copy_d[k].valid = state_q == REBUILD_COPY && copy_in_range[k] && !copy_src_bad[k]
          && !copy_dst_bad[k];
      copy_d[k].zero = copy_zero_q;
      copy_d[k].src = src;
      copy_d[k].dst = dst;
    end
  end

  // Report the first copy slot whose entry is uncorrectable
  always_comb begin
    copy_err = '0;
    for (int k = NUM_WB_PORTS - 1; k >= 0; k--) begin
      if (state_q == REBUILD_COPY && copy_in_range[k] && (copy_src_bad[k] || copy_dst_bad[k])) begin
        copy_err.valid = 1'b1;
        copy_err.kind = ERR_MAP_COMMITTED;
        copy_err.thread = !copy_src_bad[k];
        copy_err.syndrome[SYN_AREG+:AREG_W] = copy_areg[k];
        copy_err.syndrome[SYN_FLAGS+:LOOKUP_FLAGS_W] = copy_src_bad[k] ? copy_src_flags[k]
                                                                       : copy_dst_flags[k];
        copy_err.syndrome[SYN_LOOKUP+:LOOKUP_W] = SYN_LOOKUP_SCRUB;
      end
    end
  end

  assign err_o = state_q == REBUILD_COPY ? copy_err : scrub_err;

  // Drive the register file ports from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= '0;
    end else begin
      copy_q <= copy_d;
    end
  end

  assign copy_o = copy_q;

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= REBUILD_SCRUB;
      index_q        <= PREG_W'(1);
      thread_q       <= 1'b0;
      map_live_q     <= '0;
      assign_index_q <= '0;
      fill_count_q   <= '0;
      copy_pending_q <= 1'b0;
      copy_zero_q    <= 1'b0;
      copy_index_q   <= '0;
    end else if (start_i) begin
      state_q      <= REBUILD_SCRUB;
      index_q      <= PREG_W'(1);
      thread_q     <= 1'b0;
      fill_count_q <= '0;

      // Keep a pending copy across a restart so thread 1 never resumes half copied
      if (switch_i.valid) begin
        copy_pending_q <= switch_i.t1_init inside {T1_COPY, T1_RESET};
        copy_zero_q    <= switch_i.t1_init == T1_RESET;
      end
    end else begin
      case (state_q)
        REBUILD_SCRUB: begin
          index_q <= index_q + 1'b1;
          if (32'(index_q) == ARCH_REGS && !thread_q) begin
            thread_q <= 1'b1;
            index_q  <= PREG_W'(1);
          end else if (32'(index_q) == ARCH_REGS) begin
            state_q <= REBUILD_WALK;
            index_q <= '0;
            for (int t = 0; t < NUM_THREADS; t++) assign_index_q[t] <= (AREG_W + 1)'(1);
          end
        end
        REBUILD_WALK: begin
          index_q <= index_q + 1'b1;
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (assign_now[t]) assign_index_q[t] <= assign_index_q[t] + 1'b1;
            if (fill_o[t]) fill_count_q[t] <= fill_count_q[t] + 1'b1;
          end
          if (walk_last) begin
            state_q <= copy_pending_q && thread_runs(cfg_i, 1'b1) ? REBUILD_COPY : REBUILD_IDLE;
            copy_index_q <= COPY_INDEX_W'(1);
            for (int t = 0; t < NUM_THREADS; t++) map_live_q[t] <= thread_runs(cfg_i, t[0]);
          end
        end
        REBUILD_COPY: begin
          copy_index_q <= copy_index_q + COPY_INDEX_W'(NUM_WB_PORTS);
          if (copy_last) begin
            state_q        <= REBUILD_COPY_READ;
            copy_pending_q <= 1'b0;
          end
        end

        // Wait for the register file to read and then write the last group
        REBUILD_COPY_READ: state_q <= REBUILD_COPY_WRITE;
        REBUILD_COPY_WRITE: state_q <= REBUILD_IDLE;
        default: ;
      endcase
    end
  end

endmodule
