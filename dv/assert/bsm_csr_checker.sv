// CSR unit assertions

module bsm_csr_checker
  import bsm_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input csr_access_t                             access_i,
    input csr_result_t                             result_o,
    input flush_t      [NUM_THREADS-1:0]           flush_i,
    input trap_req_t   [NUM_THREADS-1:0]           trap_req_i,
    input logic        [NUM_THREADS-1:0]           mret_i,
    input logic        [NUM_THREADS-1:0][XLEN-1:0] mepc_o,
    input priv_e       [NUM_THREADS-1:0]           priv_o,
    input logic        [NUM_THREADS-1:0]           irq_pending_o,
    input logic        [NUM_THREADS-1:0]           wfi_wake_o,
    input logic        [NUM_THREADS-1:0]           status_mie,
    input priv_e       [NUM_THREADS-1:0]           status_mpp,
    input logic        [NUM_THREADS-1:0]           pending_valid
);

  localparam int unsigned INSTR_ALIGN_BITS = 2;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_mepc_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mepc_o[t][INSTR_ALIGN_BITS-1:0] == '0)
    else $error("thread %0d mepc not aligned", t);

    a_trap_enters_m :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trap_req_i[t].valid |=> priv_o[t] == PRIV_M && !status_mie[t])
    else $error("thread %0d trap did not enter M mode with interrupts off", t);

    a_trap_or_mret :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(trap_req_i[t].valid && mret_i[t]))
    else $error("thread %0d trap and mret in one cycle", t);

    a_mret_returns :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mret_i[t] && !trap_req_i[t].valid |=> priv_o[t] == $past(
        status_mpp[t]
    ) && status_mpp[t] == PRIV_U)
    else $error("thread %0d mret did not restore the privilege", t);

    a_pending_needs_enable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) irq_pending_o[t] |-> wfi_wake_o[t])
    else $error("thread %0d interrupt pending without being enabled", t);

    a_flush_drops_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i[t].valid && flush_i[t].kind != FLUSH_BRANCH |=> !pending_valid[t])
    else $error("thread %0d kept a CSR write across a flush", t);
  end

  // Check U mode never reaches a machine register
  a_user_denied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i.valid && priv_o[access_i.thread] == PRIV_U && access_i.addr[9:8] != 2'b00 |->
      result_o.illegal)
  else $error("U-mode access to a machine CSR allowed");

  // Check writes to read-only registers are refused
  a_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i.valid && access_i.writes && access_i.addr[11:10] == 2'b11 |-> result_o.illegal)
  else $error("write to a read-only CSR allowed");

endmodule

bind bsm_csr bsm_csr_checker u_csr_checker (
    .clk_i,
    .rst_ni,
    .access_i,
    .result_o,
    .flush_i,
    .trap_req_i,
    .mret_i,
    .mepc_o,
    .priv_o,
    .irq_pending_o,
    .wfi_wake_o,
    .status_mie({g_context[1].u_context.mie_bit_q, g_context[0].u_context.mie_bit_q}),
    .status_mpp({g_context[1].u_context.mpp_q, g_context[0].u_context.mpp_q}),
    .pending_valid({g_context[1].u_context.pending_valid_q, g_context[0].u_context.pending_valid_q})
);
