// Boyle-SMT core top level

module bsm_core
  import bsm_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Instruction fetch port
    output logic                                      ifetch_req_valid_o,
    input  logic                                      ifetch_req_ready_i,
    output logic         [        XLEN-1:0]           ifetch_req_addr_o,
    output logic         [ IFETCH_ID_W-1:0]           ifetch_req_id_o,
    input  logic                                      ifetch_rsp_valid_i,
    input  logic         [ IFETCH_ID_W-1:0]           ifetch_rsp_id_i,
    input  logic         [FETCH_DATA_W-1:0]           ifetch_rsp_data_i,
    input  logic                                      ifetch_rsp_error_i,
    // Data port
    output logic                                      dmem_req_valid_o,
    input  logic                                      dmem_req_ready_i,
    output logic         [   DMEM_ID_W-1:0]           dmem_req_id_o,
    output dmem_op_e                                  dmem_req_op_o,
    output amo_op_e                                   dmem_req_amo_o,
    output logic                                      dmem_req_hart_o,
    output logic                                      dmem_req_device_o,
    output logic         [        XLEN-1:0]           dmem_req_addr_o,
    output mem_size_e                                 dmem_req_size_o,
    output logic         [        XLEN-1:0]           dmem_req_wdata_o,
    output logic         [ DMEM_STRB_W-1:0]           dmem_req_strb_o,
    input  logic                                      dmem_rsp_valid_i,
    input  logic         [   DMEM_ID_W-1:0]           dmem_rsp_id_i,
    input  logic         [        XLEN-1:0]           dmem_rsp_rdata_i,
    input  logic                                      dmem_rsp_error_i,
    // Interrupts, one wire of each kind per thread
    input  logic         [ NUM_THREADS-1:0]           irq_timer_i,
    input  logic         [ NUM_THREADS-1:0]           irq_software_i,
    input  logic         [ NUM_THREADS-1:0]           irq_external_i,
    // Boot addresses, static while out of reset
    input  logic         [ NUM_THREADS-1:0][XLEN-1:0] boot_addr_i,
    // Fault report
    output logic                                      fault_fatal_o,
    output logic                                      fault_fatal_n_o,
    output logic                                      fault_event_valid_o,
    output event_class_e                              fault_event_class_o,
    // Mode
    output logic                                      mode_redundant_o,
    // APB slave
    input  logic                                      psel_i,
    input  logic                                      penable_i,
    input  logic                                      pwrite_i,
    input  logic         [  APB_ADDR_W-1:0]           paddr_i,
    input  logic         [  APB_DATA_W-1:0]           pwdata_i,
    input  logic         [             3:0]           pstrb_i,
    input  logic         [             2:0]           pprot_i,
    output logic         [  APB_DATA_W-1:0]           prdata_o,
    output logic                                      pready_o,
    output logic                                      pslverr_o
);

  // Configuration and control
  config_e                                                               cfg;
  flush_t        [    NUM_THREADS-1:0]                                   flush;
  br_clear_t     [                1:0]                                   br_clear;
  logic          [    NUM_THREADS-1:0]                                   fetch_stop;
  logic          [    NUM_THREADS-1:0]                                   dispatch_stop;
  logic          [    NUM_THREADS-1:0]                                   retire_stop;
  logic          [    NUM_THREADS-1:0]                                   irq_block;
  logic          [    NUM_THREADS-1:0]                                   store_release_allow;
  switch_t                                                               mode_switch;
  logic                                                                  rename_busy;
  logic          [           XLEN-1:0]                                   dev_base;
  logic          [           XLEN-1:0]                                   dev_mask;

  // Front end
  fq_entry_t     [    NUM_THREADS-1:0][  GROUP_WIDTH-1:0]                fq_head;
  logic          [    NUM_THREADS-1:0][     FQ_CNT_W-1:0]                fq_count;
  logic          [    NUM_THREADS-1:0][  GROUP_CNT_W-1:0]                fq_pop;
  logic          [    NUM_THREADS-1:0][     ICOUNT_W-1:0]                fetch_icount;
  fq_entry_t     [    GROUP_WIDTH-1:0]                                   de_entry;
  logic          [    GROUP_WIDTH-1:0]                                   de_valid;
  logic                                                                  de_thread;
  uop_t          [    GROUP_WIDTH-1:0]                                   rn1_uop;
  logic          [    GROUP_WIDTH-1:0]                                   rn1_valid;
  logic                                                                  rn1_thread;
  rn_uop_t       [    GROUP_WIDTH-1:0]                                   ds_uop;
  logic          [    GROUP_WIDTH-1:0]                                   ds_valid;
  logic                                                                  ds_thread;

  // Resource accounting
  logic          [    NUM_THREADS-1:0][  GROUP_WIDTH-1:0][ROB_IDX_W-1:0] rob_alloc_idx;
  logic          [    NUM_THREADS-1:0][    ROB_CNT_W-1:0]                rob_free;
  logic          [    NUM_THREADS-1:0][    ROB_IDX_W-1:0]                rob_head;
  logic          [    NUM_THREADS-1:0][  GROUP_WIDTH-1:0][ LQ_IDX_W-1:0] lq_alloc_idx;
  logic          [    NUM_THREADS-1:0][  GROUP_WIDTH-1:0][ SQ_IDX_W-1:0] sq_alloc_idx;
  logic          [    NUM_THREADS-1:0][     LQ_CNT_W-1:0]                lq_free;
  logic          [    NUM_THREADS-1:0][     SQ_CNT_W-1:0]                sq_free;
  logic          [        NUM_IQS-1:0][  NUM_THREADS-1:0][ IQ_CNT_W-1:0] iq_count;
  logic          [    NUM_THREADS-1:0][   PREG_CNT_W-1:0]                freelist_count;
  logic          [    NUM_THREADS-1:0][   CKPT_CNT_W-1:0]                ckpt_free;

  // Dispatch
  rob_dispatch_t [    GROUP_WIDTH-1:0]                                   rob_dispatch;
  lsu_dispatch_t [    GROUP_WIDTH-1:0]                                   lsu_dispatch;
  iq_write_t     [        NUM_IQS-1:0][  GROUP_WIDTH-1:0]                iq_write;

  // Issue, execute and writeback
  wakeup_t       [     NUM_WAKEUP-1:0]                                   wakeup;
  wakeup_t       [        NUM_IQS-1:0][NUM_IQ_WAKEUP-1:0]                iq_wakeup;
  load_confirm_t                                                         load_confirm;
  issue_t        [        NUM_IQS-1:0][              1:0]                iq_issue;
  logic          [        NUM_IQS-1:0][              1:0]                iq_cancel;
  logic          [NUM_ISSUE_PORTS-1:0]                                   cancel_ex;
  issue_t        [NUM_ISSUE_PORTS-1:0]                                   issue_rf;
  exec_t         [NUM_ISSUE_PORTS-1:0]                                   exec;
  logic          [    NUM_RF_READ-1:0][       PREG_W-1:0]                rf_raddr;
  logic          [    NUM_RF_READ-1:0][         XLEN-1:0]                rf_rdata;
  logic          [    NUM_RF_READ-1:0][       PREG_W-1:0]                bypass_raddr;
  rf_copy_t      [   NUM_WB_PORTS-1:0]                                   rf_copy;
  wb_t           [   NUM_WB_PORTS-1:0]                                   rf_write;
  wb_t           [   NUM_WB_PORTS-1:0]                                   wb;
  complete_t     [   NUM_COMPLETE-1:0]                                   complete;
  br_resolve_t   [                1:0]                                   resolve;
  wakeup_t                                                               muldiv_wakeup;
  wakeup_t                                                               lsu_wakeup;
  logic                                                                  mul_ready;
  logic                                                                  div_ready;
  logic                                                                  lsu_ready;
  csr_access_t                                                           csr_access;
  csr_result_t                                                           csr_result;
  csr_access_t                                                           alu0_csr_access;
  refetch_t                                                              lsu_refetch;

  // Retirement, traps and memory ordering
  retire_t       [    NUM_THREADS-1:0][  GROUP_WIDTH-1:0]                retire;
  commit_trace_t [    NUM_THREADS-1:0][  GROUP_WIDTH-1:0]                commit_trace;
  trap_trace_t   [    NUM_THREADS-1:0]                                   trap_trace;
  trap_req_t     [    NUM_THREADS-1:0]                                   trap_req;
  logic          [    NUM_THREADS-1:0][         XLEN-1:0]                trap_vector;
  logic          [    NUM_THREADS-1:0]                                   mret;
  logic          [    NUM_THREADS-1:0][         XLEN-1:0]                mepc;
  priv_e         [    NUM_THREADS-1:0]                                   priv;
  logic          [    NUM_THREADS-1:0]                                   irq_pending;
  logic          [    NUM_THREADS-1:0][      CAUSE_W-1:0]                irq_cause;
  logic          [    NUM_THREADS-1:0]                                   wfi_wake;
  logic          [    NUM_THREADS-1:0]                                   wfi_legal;
  tflush_req_t   [    NUM_THREADS-1:0]                                   tflush_req;
  logic          [    NUM_THREADS-1:0][         XLEN-1:0]                arch_pc;
  logic          [    NUM_THREADS-1:0]                                   wfi_wait;
  logic          [    NUM_THREADS-1:0]                                   has_work;
  logic          [    NUM_THREADS-1:0]                                   sq_drained;
  logic          [    NUM_THREADS-1:0]                                   lsu_idle;
  logic          [    NUM_THREADS-1:0]                                   performed_pending;
  logic          [    NUM_THREADS-1:0]                                   performed_next;
  logic          [    NUM_THREADS-1:0]                                   performing;
  logic                                                                  access_stop;
  logic          [    NUM_THREADS-1:0]                                   pair_wait;
  logic                                                                  head_words_agree;
  logic          [    NUM_THREADS-1:0]                                   flush_keep;
  logic                                                                  rebuild_start;
  logic          [    NUM_THREADS-1:0]                                   rob_kept;
  logic          [    NUM_THREADS-1:0]                                   mark_pending;
  pending_preg_t [    NUM_THREADS-1:0]                                   pending_preg;
  store_view_t   [    NUM_THREADS-1:0][  STORE_VIEWS-1:0]                store_view;
  logic          [           XLEN-1:0]                                   store_err_addr;

  // Error reports
  err_t                                                                  rename_err;
  err_t                                                                  rob_err;
  err_t          [        NUM_IQS-1:0]                                   iq_err;
  err_t                                                                  lsu_err;
  err_t                                                                  csr_err;

  // Synchronized interrupt wires
  logic          [    NUM_THREADS-1:0]                                   irq_timer_sync;
  logic          [    NUM_THREADS-1:0]                                   irq_software_sync;
  logic          [    NUM_THREADS-1:0]                                   irq_external_sync;

  // Synchronize interrupts
  bsm_sync #(
      .WIDTH(3 * NUM_THREADS)
  ) u_irq_sync (
      .clk_i,
      .rst_ni,
      .data_i({irq_timer_i, irq_software_i, irq_external_i}),
      .data_o({irq_timer_sync, irq_software_sync, irq_external_sync})
  );

  // Fetch
  bsm_fetch u_fetch (
      .clk_i,
      .rst_ni,
      .cfg_i        (cfg),
      .boot_addr_i,
      .fetch_stop_i (fetch_stop),
      .icount_i     (fetch_icount),
      .flush_i      (flush),
      .resolve_i    (resolve),
      .retire_i     (retire),
      .retire_kept_i(rob_kept),
      .ifetch_req_valid_o,
      .ifetch_req_ready_i,
      .ifetch_req_addr_o,
      .ifetch_req_id_o,
      .ifetch_rsp_valid_i,
      .ifetch_rsp_id_i,
      .ifetch_rsp_data_i,
      .ifetch_rsp_error_i,
      .fq_head_o    (fq_head),
      .fq_count_o   (fq_count),
      .fq_pop_i     (fq_pop)
  );

  // Thread select and dispersal
  bsm_thread_select u_thread_select (
      .clk_i,
      .rst_ni,
      .cfg_i           (cfg),
      .dispatch_stop_i (dispatch_stop),
      .rename_busy_i   (rename_busy),
      .flush_i         (flush),
      .br_clear_i      (br_clear),
      .fq_head_i       (fq_head),
      .fq_count_i      (fq_count),
      .fq_pop_o        (fq_pop),
      .de_entry_o      (de_entry),
      .de_valid_o      (de_valid),
      .de_thread_o     (de_thread),
      .fetch_icount_o  (fetch_icount),
      .ds_uop_i        (ds_uop),
      .ds_valid_i      (ds_valid),
      .ds_thread_i     (ds_thread),
      .rob_alloc_idx_i (rob_alloc_idx),
      .rob_free_i      (rob_free),
      .lq_alloc_idx_i  (lq_alloc_idx),
      .sq_alloc_idx_i  (sq_alloc_idx),
      .lq_free_i       (lq_free),
      .sq_free_i       (sq_free),
      .iq_count_i      (iq_count),
      .freelist_count_i(freelist_count),
      .ckpt_free_i     (ckpt_free),
      .rob_dispatch_o  (rob_dispatch),
      .lsu_dispatch_o  (lsu_dispatch),
      .iq_write_o      (iq_write)
  );

  // Decode
  bsm_decode u_decode (
      .clk_i,
      .rst_ni,
      .de_entry_i  (de_entry),
      .de_valid_i  (de_valid),
      .de_thread_i (de_thread),
      .flush_i     (flush),
      .rn1_uop_o   (rn1_uop),
      .rn1_valid_o (rn1_valid),
      .rn1_thread_o(rn1_thread)
  );

  // Rename
  bsm_rename u_rename (
      .clk_i,
      .rst_ni,
      .cfg_i           (cfg),
      .rn1_uop_i       (rn1_uop),
      .rn1_valid_i     (rn1_valid),
      .rn1_thread_i    (rn1_thread),
      .ds_uop_o        (ds_uop),
      .ds_valid_o      (ds_valid),
      .ds_thread_o     (ds_thread),
      .freelist_count_o(freelist_count),
      .ckpt_free_o     (ckpt_free),
      .flush_i         (flush),
      .br_clear_i      (br_clear),
      .retire_i        (retire),
      .wakeup_i        (wakeup),
      .load_confirm_i  (load_confirm),
      .pending_preg_i  (pending_preg),
      .flush_keep_i    (flush_keep),
      .rebuild_start_i (rebuild_start),
      .switch_i        (mode_switch),
      .rf_copy_o       (rf_copy),
      .busy_o          (rename_busy),
      .err_o           (rename_err)
  );

  // Reorder buffer
  bsm_rob u_rob (
      .clk_i,
      .rst_ni,
      .cfg_i              (cfg),
      .boot_addr_i,
      .dispatch_i         (rob_dispatch),
      .alloc_idx_o        (rob_alloc_idx),
      .free_count_o       (rob_free),
      .head_idx_o         (rob_head),
      .complete_i         (complete),
      .refetch_i          (lsu_refetch),
      .mark_pending_i     (mark_pending),
      .store_view_i       (store_view),
      .flush_i            (flush),
      .flush_keep_i       (flush_keep),
      .br_clear_i         (br_clear),
      .retire_o           (retire),
      .commit_trace_o     (commit_trace),
      .trap_trace_o       (trap_trace),
      .trap_req_o         (trap_req),
      .trap_vector_i      (trap_vector),
      .mret_o             (mret),
      .mepc_i             (mepc),
      .priv_i             (priv),
      .wfi_legal_i        (wfi_legal),
      .irq_pending_i      (irq_pending),
      .irq_cause_i        (irq_cause),
      .wfi_wake_i         (wfi_wake),
      .sq_drained_i       (sq_drained),
      .performed_pending_i(performed_pending),
      .performing_i       (performing),
      .pair_wait_i        (pair_wait),
      .retire_stop_i      (retire_stop),
      .irq_block_i        (irq_block),
      .tflush_req_o       (tflush_req),
      .arch_pc_o          (arch_pc),
      .wfi_wait_o         (wfi_wait),
      .has_work_o         (has_work),
      .kept_o             (rob_kept),
      .head_words_agree_o (head_words_agree),
      .err_o              (rob_err)
  );

  // CSR and trap state
  bsm_csr u_csr (
      .clk_i,
      .rst_ni,
      .cfg_i         (cfg),
      .irq_timer_i   (irq_timer_sync),
      .irq_software_i(irq_software_sync),
      .irq_external_i(irq_external_sync),
      .access_i      (csr_access),
      .result_o      (csr_result),
      .retire_i      (retire),
      .flush_i       (flush),
      .trap_req_i    (trap_req),
      .trap_vector_o (trap_vector),
      .mret_i        (mret),
      .mepc_o        (mepc),
      .priv_o        (priv),
      .irq_pending_o (irq_pending),
      .irq_cause_o   (irq_cause),
      .wfi_wake_o    (wfi_wake),
      .wfi_legal_o   (wfi_legal),
      .switch_i      (mode_switch),
      .err_o         (csr_err)
  );

  // Issue queues
  bsm_issue_queue #(
      .QUEUE(IQ_A)
  ) u_iq_a (
      .clk_i,
      .rst_ni,
      .cfg_i         (cfg),
      .write_i       (iq_write[IQ_A]),
      .count_o       (iq_count[IQ_A]),
      .wakeup_i      (wakeup),
      .load_confirm_i(load_confirm),
      .wakeup_o      (iq_wakeup[IQ_A]),
      .issue_o       (iq_issue[IQ_A]),
      .cancel_o      (iq_cancel[IQ_A]),
      .port0_ready_i (1'b1),
      .mul_ready_i   (1'b0),
      .div_ready_i   (1'b0),
      .flush_i       (flush),
      .br_clear_i    (br_clear),
      .rob_head_i    (rob_head),
      .sq_drained_i  (sq_drained),
      .err_o         (iq_err[IQ_A])
  );

  bsm_issue_queue #(
      .QUEUE(IQ_B)
  ) u_iq_b (
      .clk_i,
      .rst_ni,
      .cfg_i         (cfg),
      .write_i       (iq_write[IQ_B]),
      .count_o       (iq_count[IQ_B]),
      .wakeup_i      (wakeup),
      .load_confirm_i(load_confirm),
      .wakeup_o      (iq_wakeup[IQ_B]),
      .issue_o       (iq_issue[IQ_B]),
      .cancel_o      (iq_cancel[IQ_B]),
      .port0_ready_i (1'b1),
      .mul_ready_i   (mul_ready),
      .div_ready_i   (div_ready),
      .flush_i       (flush),
      .br_clear_i    (br_clear),
      .rob_head_i    (rob_head),
      .sq_drained_i  (sq_drained),
      .err_o         (iq_err[IQ_B])
  );

  bsm_issue_queue #(
      .QUEUE(IQ_M)
  ) u_iq_m (
      .clk_i,
      .rst_ni,
      .cfg_i         (cfg),
      .write_i       (iq_write[IQ_M]),
      .count_o       (iq_count[IQ_M]),
      .wakeup_i      (wakeup),
      .load_confirm_i(load_confirm),
      .wakeup_o      (iq_wakeup[IQ_M]),
      .issue_o       (iq_issue[IQ_M]),
      .cancel_o      (iq_cancel[IQ_M]),
      .port0_ready_i (lsu_ready),
      .mul_ready_i   (1'b0),
      .div_ready_i   (1'b0),
      .flush_i       (flush),
      .br_clear_i    (br_clear),
      .rob_head_i    (rob_head),
      .sq_drained_i  (sq_drained),
      .err_o         (iq_err[IQ_M])
  );

  // Gather wakeup buses
  assign wakeup = {lsu_wakeup, muldiv_wakeup, iq_wakeup[IQ_B], iq_wakeup[IQ_A]};

  // Map queues to issue ports
  assign issue_rf = {iq_issue[IQ_M][0], iq_issue[IQ_B][1], iq_issue[IQ_B][0], iq_issue[IQ_A][0]};
  assign cancel_ex = {
    iq_cancel[IQ_M][0], iq_cancel[IQ_B][1], iq_cancel[IQ_B][0], iq_cancel[IQ_A][0]
  };

  // Register file and bypass
  bsm_regfile u_regfile (
      .clk_i,
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata),
      .write_i(rf_write)
  );

  // Register copies of a mode switch share the register file ports
  bsm_rf_copy u_rf_copy (
      .clk_i,
      .rst_ni,
      .copy_i        (rf_copy),
      .bypass_raddr_i(bypass_raddr),
      .rf_rdata_i    (rf_rdata),
      .wb_i          (wb),
      .rf_raddr_o    (rf_raddr),
      .rf_write_o    (rf_write)
  );

  bsm_bypass u_bypass (
      .clk_i,
      .rst_ni,
      .issue_rf_i (issue_rf),
      .rf_raddr_o (bypass_raddr),
      .rf_rdata_i (rf_rdata),
      .wb_i       (wb),
      .flush_i    (flush),
      .br_clear_i (br_clear),
      .cancel_ex_i(cancel_ex),
      .exec_o     (exec)
  );

  // Execution units
  bsm_alu #(
      .CSR_PORT(1'b0)
  ) u_alu0 (
      .clk_i,
      .rst_ni,
      .exec_i      (exec[0]),
      .flush_i     (flush),
      .br_clear_i  (br_clear),
      .wb_o        (wb[0]),
      .complete_o  (complete[0]),
      .resolve_o   (resolve[0]),
      .csr_access_o(alu0_csr_access),
      .csr_result_i('0)
  );

  bsm_alu #(
      .CSR_PORT(1'b1)
  ) u_alu1 (
      .clk_i,
      .rst_ni,
      .exec_i      (exec[1]),
      .flush_i     (flush),
      .br_clear_i  (br_clear),
      .wb_o        (wb[1]),
      .complete_o  (complete[1]),
      .resolve_o   (resolve[1]),
      .csr_access_o(csr_access),
      .csr_result_i(csr_result)
  );

  bsm_muldiv u_muldiv (
      .clk_i,
      .rst_ni,
      .exec_i     (exec[2]),
      .flush_i    (flush),
      .br_clear_i (br_clear),
      .mul_ready_o(mul_ready),
      .div_ready_o(div_ready),
      .wakeup_o   (muldiv_wakeup),
      .wb_o       (wb[2]),
      .complete_o (complete[2])
  );

  // Load/store unit
  bsm_lsu u_lsu (
      .clk_i,
      .rst_ni,
      .cfg_i                (cfg),
      .dispatch_i           (lsu_dispatch),
      .lq_alloc_idx_o       (lq_alloc_idx),
      .sq_alloc_idx_o       (sq_alloc_idx),
      .lq_free_o            (lq_free),
      .sq_free_o            (sq_free),
      .exec_i               (exec[3]),
      .ready_o              (lsu_ready),
      .wakeup_o             (lsu_wakeup),
      .load_confirm_o       (load_confirm),
      .wb_o                 (wb[3]),
      .complete_o           (complete[4:3]),
      .refetch_o            (lsu_refetch),
      .retire_i             (retire),
      .rob_head_i           (rob_head),
      .arch_pc_i            (arch_pc),
      .mark_pending_o       (mark_pending),
      .flush_i              (flush),
      .br_clear_i           (br_clear),
      .store_release_allow_i(store_release_allow),
      .head_words_agree_i   (head_words_agree),
      .halted_i             (fault_fatal_o),
      .access_stop_i        (access_stop),
      .dev_base_i           (dev_base),
      .dev_mask_i           (dev_mask),
      .sq_drained_o         (sq_drained),
      .idle_o               (lsu_idle),
      .performed_pending_o  (performed_pending),
      .performed_next_o     (performed_next),
      .performing_o         (performing),
      .pair_wait_o          (pair_wait),
      .pending_preg_o       (pending_preg),
      .store_view_o         (store_view),
      .store_err_addr_o     (store_err_addr),
      .err_o                (lsu_err),
      .dmem_req_valid_o,
      .dmem_req_ready_i,
      .dmem_req_id_o,
      .dmem_req_op_o,
      .dmem_req_amo_o,
      .dmem_req_hart_o,
      .dmem_req_device_o,
      .dmem_req_addr_o,
      .dmem_req_size_o,
      .dmem_req_wdata_o,
      .dmem_req_strb_o,
      .dmem_rsp_valid_i,
      .dmem_rsp_id_i,
      .dmem_rsp_rdata_i,
      .dmem_rsp_error_i
  );

  // Redundancy controller and registers
  bsm_redundancy u_redundancy (
      .clk_i,
      .rst_ni,
      .cfg_o                (cfg),
      .mode_redundant_o,
      .resolve_i            (resolve),
      .tflush_req_i         (tflush_req),
      .arch_pc_i            (arch_pc),
      .performed_pending_i  (performed_pending),
      .performed_next_i     (performed_next),
      .flush_o              (flush),
      .flush_keep_o         (flush_keep),
      .br_clear_o           (br_clear),
      .rename_err_i         (rename_err),
      .rob_err_i            (rob_err),
      .iq_err_i             (iq_err),
      .lsu_err_i            (lsu_err),
      .store_err_addr_i     (store_err_addr),
      .retire_i             (retire),
      .wfi_wait_i           (wfi_wait),
      .has_work_i           (has_work),
      .lsu_idle_i           (lsu_idle),
      .sq_drained_i         (sq_drained),
      .csr_err_i            (csr_err),
      .switch_o             (mode_switch),
      .rename_busy_i        (rename_busy),
      .rebuild_start_o      (rebuild_start),
      .fetch_stop_o         (fetch_stop),
      .dispatch_stop_o      (dispatch_stop),
      .retire_stop_o        (retire_stop),
      .access_stop_o        (access_stop),
      .irq_block_o          (irq_block),
      .store_release_allow_o(store_release_allow),
      .dev_base_o           (dev_base),
      .dev_mask_o           (dev_mask),
      .fault_fatal_o,
      .fault_fatal_n_o,
      .fault_event_valid_o,
      .fault_event_class_o,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .prdata_o,
      .pready_o,
      .pslverr_o
  );

endmodule
