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
    input  switch_t                                        switch_i,
    output err_t                                           err_o
);

  logic [NUM_THREADS-1:0][XLEN-1:0] hartid;
  logic [NUM_THREADS-1:0]           line_timer;
  logic [NUM_THREADS-1:0]           line_software;
  logic [NUM_THREADS-1:0]           line_external;
  logic [NUM_THREADS-1:0]           access_valid;
  logic [NUM_THREADS-1:0][XLEN-1:0] access_rdata;
  logic [NUM_THREADS-1:0]           access_illegal;
  logic [NUM_THREADS-1:0]           flush_all;

  // Give both copies of a redundant pair hart 0 and the lines of thread 0
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (cfg_i == CFG_REDUNDANT) begin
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
      flush_all[t] = flush_i[t].valid && flush_i[t].kind != FLUSH_BRANCH;
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_context
    bsm_csr_context u_context (
        .clk_i,
        .rst_ni,
        .hartid_i        (hartid[t]),
        .irq_timer_i     (line_timer[t]),
        .irq_software_i  (line_software[t]),
        .irq_external_i  (line_external[t]),
        .access_valid_i  (access_valid[t]),
        .access_op_i     (access_i.op),
        .access_addr_i   (access_i.addr),
        .access_operand_i(access_i.operand),
        .access_writes_i (access_i.writes),
        .access_rdata_o  (access_rdata[t]),
        .access_illegal_o(access_illegal[t]),
        .retire_i        (retire_i[t]),
        .flush_i         (flush_all[t]),
        .trap_req_i      (trap_req_i[t]),
        .trap_vector_o   (trap_vector_o[t]),
        .mret_i          (mret_i[t]),
        .mepc_o          (mepc_o[t]),
        .priv_o          (priv_o[t]),
        .irq_pending_o   (irq_pending_o[t]),
        .irq_cause_o     (irq_cause_o[t]),
        .wfi_wake_o      (wfi_wake_o[t])
    );
  end

  // Return the accessed thread's old value
  assign result_o.rdata   = access_rdata[access_i.thread];
  assign result_o.illegal = access_illegal[access_i.thread];

  // Pair operations and mode switches are not handled yet
  logic switch_unused;
  assign switch_unused = ^switch_i;
  assign err_o = '0;

endmodule
