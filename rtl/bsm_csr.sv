// CSR, privilege and trap state

module bsm_csr
  import bsm_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  config_e                                        cfg_i,
    input  logic        [NUM_THREADS-1:0]                  irq_timer_i,
    input  logic        [NUM_THREADS-1:0]                  irq_software_i,
    input  logic        [NUM_THREADS-1:0]                  irq_external_i,
    input  csr_access_t                                    access_i,
    output csr_result_t                                    result_o,
    input  retire_t     [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input  flush_t      [NUM_THREADS-1:0]                  flush_i,
    input  trap_req_t   [NUM_THREADS-1:0]                  trap_req_i,
    output logic        [NUM_THREADS-1:0][       XLEN-1:0] trap_vector_o,
    input  logic        [NUM_THREADS-1:0]                  mret_i,
    output logic        [NUM_THREADS-1:0][       XLEN-1:0] mepc_o,
    output priv_e       [NUM_THREADS-1:0]                  priv_o,
    output logic        [NUM_THREADS-1:0]                  irq_pending_o,
    output logic        [NUM_THREADS-1:0][    CAUSE_W-1:0] irq_cause_o,
    output logic        [NUM_THREADS-1:0]                  wfi_wake_o,
    output logic        [NUM_THREADS-1:0]                  wfi_legal_o,
    input  switch_t                                        switch_i,
    output err_t                                           err_o
);

  localparam int unsigned CONTEXT_REGS = 12;

  // Divergence syndrome of a pair access
  localparam int unsigned SYN_ADDR = 0;
  localparam int unsigned SYN_ADDR_DIFFERS = 12;
  localparam int unsigned SYN_OP_DIFFERS = 13;
  localparam int unsigned SYN_OPERAND_DIFFERS = 14;
  localparam int unsigned SYN_WRITES_DIFFER = 15;

  // First copy's access of a redundant pair and the value it read
  typedef struct packed {
    logic            valid;
    logic            thread;
    csr_op_e         op;
    logic [11:0]     addr;
    logic [XLEN-1:0] operand;
    logic            writes;
    logic [XLEN-1:0] rdata;
    logic            illegal;
  } pair_record_t;

  logic         [NUM_THREADS-1:0][        XLEN-1:0]           hartid;
  logic         [NUM_THREADS-1:0]                             line_timer;
  logic         [NUM_THREADS-1:0]                             line_software;
  logic         [NUM_THREADS-1:0]                             line_external;
  logic         [NUM_THREADS-1:0]                             access_valid;
  logic         [NUM_THREADS-1:0][        XLEN-1:0]           access_rdata;
  logic         [NUM_THREADS-1:0]                             access_illegal;
  logic         [NUM_THREADS-1:0]                             flush_all;
  logic         [NUM_THREADS-1:0]                             count_enable;
  logic         [NUM_THREADS-1:0]                             sampled_valid;
  logic         [NUM_THREADS-1:0][CONTEXT_REGS-1:0][XLEN-1:0] context_state;
  logic                                                       context_load;
  logic                                                       context_reset;
  pair_record_t                                               record_q;
  logic                                                       pair_mode;
  logic                                                       pair_second;
  logic                                                       pair_first;
  logic                                                       addr_differs;
  logic                                                       op_differs;
  logic                                                       operand_differs;
  logic                                                       writes_differ;
  err_t                                                       err_d;
  err_t                                                       err_q;

  // Route hart numbers and interrupt lines by configuration, thread 0 lines to both copies
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!thread_runs(cfg_i, t[0])) begin
        hartid[t]        = XLEN'(t);
        line_timer[t]    = 1'b0;
        line_software[t] = 1'b0;
        line_external[t] = 1'b0;
      end else if (cfg_i == CFG_REDUNDANT) begin
        hartid[t]        = '0;
        line_timer[t]    = irq_timer_i[0];
        line_software[t] = irq_software_i[0];
        line_external[t] = irq_external_i[0];
      end else begin
        hartid[t]        = XLEN'(t);
        line_timer[t]    = irq_timer_i[t];
        line_software[t] = irq_software_i[t];
        line_external[t] = irq_external_i[t];
      end
      access_valid[t] = access_i.valid && access_i.thread == t[THREAD_W-1:0];
      flush_all[t] = flush_i[t].kill_all;

      // Stop the counters of a parked thread, which restarts from reset values
      count_enable[t] = thread_runs(cfg_i, t[0]);
      sampled_valid[t] = pair_second && access_i.thread == t[THREAD_W-1:0];
    end
  end

  // Copy context 0 into context 1, or reset context 1, in the first cycle of a new configuration
  assign context_load  = switch_i.valid && switch_i.t1_init == T1_COPY;
  assign context_reset = switch_i.valid && switch_i.t1_init == T1_RESET;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_context
    bsm_csr_context u_context (
        .clk_i,
        .rst_ni,
        .hartid_i         (hartid[t]),
        .count_enable_i   (count_enable[t]),
        .irq_timer_i      (line_timer[t]),
        .irq_software_i   (line_software[t]),
        .irq_external_i   (line_external[t]),
        .access_valid_i   (access_valid[t]),
        .access_op_i      (access_i.op),
        .access_addr_i    (access_i.addr),
        .access_operand_i (access_i.operand),
        .access_writes_i  (access_i.writes),
        .sampled_valid_i  (sampled_valid[t]),
        .sampled_rdata_i  (record_q.rdata),
        .sampled_illegal_i(record_q.illegal),
        .access_rdata_o   (access_rdata[t]),
        .access_illegal_o (access_illegal[t]),
        .retire_i         (retire_i[t]),
        .flush_i          (flush_all[t]),
        .trap_req_i       (trap_req_i[t]),
        .trap_vector_o    (trap_vector_o[t]),
        .mret_i           (mret_i[t]),
        .mepc_o           (mepc_o[t]),
        .priv_o           (priv_o[t]),
        .irq_pending_o    (irq_pending_o[t]),
        .irq_cause_o      (irq_cause_o[t]),
        .wfi_wake_o       (wfi_wake_o[t]),
        .wfi_legal_o      (wfi_legal_o[t]),
        .state_o          (context_state[t]),
        .load_i           (t == 1 && context_load),
        .load_priv_i      (priv_o[NUM_THREADS-1-t]),
        .load_state_i     (context_state[NUM_THREADS-1-t]),
        .reset_i          (t == 1 && context_reset)
    );
  end

  // Pair the two copies of a redundant CSR access
  assign pair_mode = cfg_i == CFG_REDUNDANT;
  assign pair_second = pair_mode && access_i.valid && record_q.valid
      && record_q.thread != access_i.thread;
  assign pair_first = pair_mode && access_i.valid && !pair_second;

  assign addr_differs = access_i.addr != record_q.addr;
  assign op_differs = access_i.op != record_q.op;
  assign operand_differs = access_i.operand != record_q.operand;
  assign writes_differ = access_i.writes != record_q.writes;

  // Record the first copy, or drop the record once the second copy has used it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else if (pair_first && !flush_all[access_i.thread] && !switch_i.valid) begin
      record_q.valid   <= 1'b1;
      record_q.thread  <= access_i.thread;
      record_q.op      <= access_i.op;
      record_q.addr    <= access_i.addr;
      record_q.operand <= access_i.operand;
      record_q.writes  <= access_i.writes;
      record_q.rdata   <= access_rdata[access_i.thread];
      record_q.illegal <= access_illegal[access_i.thread];
    end else if (pair_second || |flush_all || switch_i.valid || !pair_mode) begin
      record_q.valid <= 1'b0;
    end
  end

  // Return the sampled value to the second copy, else the accessed thread's own
  always_comb begin
    if (pair_second) begin
      result_o.rdata   = record_q.rdata;
      result_o.illegal = record_q.illegal;
    end else begin
      result_o.rdata   = access_rdata[access_i.thread];
      result_o.illegal = access_illegal[access_i.thread];
    end
  end

  // Report a second copy that differs from the first
  always_comb begin
    err_d = '0;
    err_d.kind = ERR_DIVERGENCE;
    err_d.syndrome[SYN_ADDR+:12] = record_q.addr;
    err_d.syndrome[SYN_ADDR_DIFFERS] = addr_differs;
    err_d.syndrome[SYN_OP_DIFFERS] = op_differs;
    err_d.syndrome[SYN_OPERAND_DIFFERS] = operand_differs;
    err_d.syndrome[SYN_WRITES_DIFFER] = writes_differ;
    err_d.valid = pair_second && !(|flush_all)
        && (addr_differs || op_differs || operand_differs || writes_differ);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

endmodule
