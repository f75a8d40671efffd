// CSR unit assertions

module bsm_csr_checker
  import bsm_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input config_e                                 cfg_i,
    input switch_t                                 switch_i,
    input err_t                                    err_o,
    input csr_access_t                             access_i,
    input csr_result_t                             result_o,
    input flush_t      [NUM_THREADS-1:0]           flush_i,
    input trap_req_t   [NUM_THREADS-1:0]           trap_req_i,
    input logic        [NUM_THREADS-1:0]           mret_i,
    input logic        [NUM_THREADS-1:0][XLEN-1:0] mepc_o,
    input priv_e       [NUM_THREADS-1:0]           priv_o,
    input logic        [NUM_THREADS-1:0]           irq_pending_o,
    input logic        [NUM_THREADS-1:0]           wfi_wake_o,
    input logic        [NUM_THREADS-1:0]           wfi_legal_o,
    input logic        [NUM_THREADS-1:0]           status_mie,
    input priv_e       [NUM_THREADS-1:0]           status_mpp,
    input logic        [NUM_THREADS-1:0]           status_mprv,
    input logic        [NUM_THREADS-1:0]           status_tw,
    input logic        [NUM_THREADS-1:0]           pending_valid,
    input logic        [NUM_THREADS-1:0][XLEN-1:0] enabled_lines
);

  localparam int unsigned INSTR_ALIGN_BITS = 2;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MENVCFG = 12'h30A;
  localparam logic [11:0] CSR_MHPMEVENT3 = 12'h323;
  localparam logic [11:0] CSR_MHPMEVENT31 = 12'h33F;
  localparam logic [11:0] CSR_MHPMCOUNTER3 = 12'hB03;
  localparam logic [11:0] CSR_MHPMCOUNTER31 = 12'hB1F;
  localparam logic [11:0] CSR_HPMCOUNTER3 = 12'hC03;
  localparam logic [11:0] CSR_HPMCOUNTER31 = 12'hC1F;

  logic user_counter;
  logic hpm_access;

  // Find the performance counter and event accesses
  assign user_counter = access_i.addr >= CSR_HPMCOUNTER3 && access_i.addr <= CSR_HPMCOUNTER31;
  assign hpm_access = user_counter ||
      (access_i.addr >= CSR_MHPMCOUNTER3 && access_i.addr <= CSR_MHPMCOUNTER31) ||
      (access_i.addr >= CSR_MHPMEVENT3 && access_i.addr <= CSR_MHPMEVENT31);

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

    a_mret_clears_mprv :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mret_i[t] && !trap_req_i[t].valid && !switch_i.valid && status_mpp[t] == PRIV_U |=>
        !status_mprv[t])
    else $error("thread %0d mret to U mode kept MPRV", t);

    a_wfi_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wfi_legal_o[t] == (priv_o[t] == PRIV_M || !status_tw[t]))
    else $error("thread %0d wfi legality differs from the privilege and mstatus.TW", t);

    a_pending_needs_enable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) irq_pending_o[t] |-> wfi_wake_o[t])
    else $error("thread %0d interrupt pending without being enabled", t);

    a_pending_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        irq_pending_o[t] == (enabled_lines[t] != '0 && (priv_o[t] == PRIV_U || status_mie[t]))
        && wfi_wake_o[t] == (enabled_lines[t] != '0))
    else $error("thread %0d interrupt decision differs from mip, mie and mstatus", t);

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

  // Check U mode never reads a performance counter, which mcounteren hides
  a_user_counter_denied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i.valid && priv_o[access_i.thread] == PRIV_U && user_counter |-> result_o.illegal)
  else $error("U-mode access to a performance counter allowed");

  // Check the performance counters and events read 0, and menvcfg nothing but FIOM
  a_hpm_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i.valid && hpm_access && !result_o.illegal |-> result_o.rdata == '0)
  else $error("performance counter or event %h read nonzero", access_i.addr);

  a_menvcfg_fiom_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i.valid && access_i.addr == CSR_MENVCFG && !result_o.illegal |->
      result_o.rdata[XLEN-1:1] == '0)
  else $error("menvcfg read a bit other than FIOM");

  // Check writes to read-only registers are refused
  a_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i.valid && access_i.writes && access_i.addr[11:10] == 2'b11 |-> result_o.illegal)
  else $error("write to a read-only CSR allowed");


  // Check both copies of a redundant pair are hart 0
  a_pair_hart_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i.valid && cfg_i == CFG_REDUNDANT && access_i.addr == CSR_MHARTID && !result_o.illegal
      |-> result_o.rdata == '0)
  else $error("redundant copy read a nonzero mhartid");

  // Check divergences come only from paired accesses
  a_divergence_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_o.valid |-> err_o.kind == ERR_DIVERGENCE && $past(
      cfg_i
  ) == CFG_REDUNDANT)
  else $error("CSR error outside a redundant pair");

  // Check the state thread 1 takes at a mode switch
  a_copy_privilege :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switch_i.valid && switch_i.t1_init == T1_COPY |=> priv_o[1] == $past(
      priv_o[0]
  ))
  else $error("context copy did not take thread 0's privilege");

  a_reset_privilege :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switch_i.valid && switch_i.t1_init == T1_RESET |=> priv_o[1] == PRIV_M && !pending_valid[1])
  else $error("context reset did not enter M mode");

endmodule

bind bsm_csr bsm_csr_checker u_csr_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .switch_i,
    .err_o,
    .access_i,
    .result_o,
    .flush_i,
    .trap_req_i,
    .mret_i,
    .mepc_o,
    .priv_o,
    .irq_pending_o,
    .wfi_wake_o,
    .wfi_legal_o,
    .status_mie({g_context[1].u_context.mie_bit_q, g_context[0].u_context.mie_bit_q}),
    .status_mpp({g_context[1].u_context.mpp_q, g_context[0].u_context.mpp_q}),
    .status_mprv({g_context[1].u_context.mprv_q, g_context[0].u_context.mprv_q}),
    .status_tw({g_context[1].u_context.tw_q, g_context[0].u_context.tw_q}),
    .pending_valid({
      g_context[1].u_context.pending_valid_q, g_context[0].u_context.pending_valid_q
    }),
    .enabled_lines({
      g_context[1].u_context.mip_q & g_context[1].u_context.mie_q,
      g_context[0].u_context.mip_q & g_context[0].u_context.mie_q
    })
);
