// Redundancy controller checker

module bsm_redundancy_checker
  import bsm_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic      [NUM_THREADS-1:0][       XLEN-1:0] arch_pc_i,
    input logic      [NUM_THREADS-1:0]                  performed_pending_i,
    input flush_t    [NUM_THREADS-1:0]                  flush_o,
    input br_clear_t [            1:0]                  br_clear_o,
    input retire_t   [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input logic                                         rebuild_start_o,
    input logic      [NUM_THREADS-1:0]                  flush_keep_o,
    input logic                                         rebuild_deferred,
    input logic                                         rebuild_go,
    input logic      [NUM_THREADS-1:0]                  fetch_stop_o,
    input logic      [NUM_THREADS-1:0]                  dispatch_stop_o,
    input logic      [NUM_THREADS-1:0]                  retire_stop_o,
    input logic                                         access_stop_o,
    input logic                                         fault_fatal_o,
    input logic                                         fault_fatal_n_o,
    input logic                                         psel_i,
    input logic                                         penable_i,
    input logic      [ APB_DATA_W-1:0]                  prdata_o,
    input logic                                         pready_o,
    input logic                                         pslverr_o,
    input logic      [(1<<$bits(err_kind_e))-1:0]       err_seen,
    input logic      [(1<<$bits(err_kind_e))-1:0]       err_status,
    input logic                                         err_status_write,
    input logic                                         recovery_pending,
    input config_e                                      cfg_o,
    input logic                                         mode_redundant_o,
    input switch_t                                      switch_o,
    input logic      [NUM_THREADS-1:0]                  irq_block_o,
    input logic      [NUM_THREADS-1:0]                  store_release_allow_o,
    input logic      [NUM_THREADS-1:0]                  sq_drained_i,
    input logic      [NUM_THREADS-1:0]                  lsu_idle_i,
    input logic                                         drain_flush,
    input logic                                         switching
);

  localparam int unsigned NUM_ERR_KINDS = 1 << $bits(err_kind_e);

  logic retiring;

  always_comb begin
    retiring = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) retiring |= retire_i[t][k].valid;
    end
  end

  // Fatal outputs are complementary and latched
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_fatal_o != fault_fatal_n_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_fatal_o |=> fault_fatal_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fault_fatal_o |-> (&fetch_stop_o) && (&dispatch_stop_o) && (&retire_stop_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fault_fatal_o |=> !flush_o[0].valid && !flush_o[1].valid);

  // A recovery restarts both threads from a quiet retirement stage, and its
  // rebuild waits until no kept access is left at a head
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rebuild_start_o && !fault_fatal_o |-> (performed_pending_i == '0) && !retiring
                                                         && (&dispatch_stop_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rebuild_start_o && !rebuild_go |-> (&retire_stop_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (flush_keep_o != '0) |-> !rebuild_start_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rebuild_deferred && (performed_pending_i == '0) && !fault_fatal_o
                   |=> rebuild_start_o || fault_fatal_o);
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rebuild_start_o && !rebuild_go
                     |-> flush_o[t].valid && (flush_o[t].kind == FLUSH_RECOVERY)
                         && (!flush_o[t].redirect || (flush_o[t].target == arch_pc_i[t])));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flush_o[t].valid && (flush_o[t].kind == FLUSH_RECOVERY)
                     |-> rebuild_start_o || !flush_o[t].redirect || (flush_keep_o != '0));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flush_keep_o[t] |-> flush_o[t].valid && (flush_o[t].kind == FLUSH_RECOVERY)
                                         && flush_o[t].redirect && performed_pending_i[t]
                                         && (flush_o[t].target == arch_pc_i[t] + XLEN'(4)));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flush_o[t].valid && (flush_o[t].kind == FLUSH_THREAD) && !flush_o[t].redirect
                     |-> $past(
        drain_flush
    ));
  end

  // A released checkpoint is never the one being killed
  for (genvar j = 0; j < 2; j++) begin : g_clear
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     br_clear_o[j].valid && flush_o[br_clear_o[j].thread].valid
                     |-> (flush_o[br_clear_o[j].thread].kind == FLUSH_BRANCH)
                         && (flush_o[br_clear_o[j].thread].ckpt_id != br_clear_o[j].ckpt_id));
  end

  // A pending recovery leaves at once, even while an access is performed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   recovery_pending && !fault_fatal_o
                   |-> ##[0:1] flush_o[0].valid && (flush_o[0].kind == FLUSH_RECOVERY));

  // The configuration changes once per switch, announced and drained
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mode_redundant_o == (cfg_o == CFG_REDUNDANT));
  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_o.valid == (cfg_o != $past(
      cfg_o
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_o.valid |-> $past(
      (&sq_drained_i) && (&lsu_idle_i) && (performed_pending_i == '0) && switching
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   switch_o.valid |-> (switch_o.t1_init != T1_KEEP));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_flush |-> (&retire_stop_o) && (&fetch_stop_o) && (&irq_block_o)
                                   && !fault_fatal_o);

  // Request the drain flush only with no access performed, and with every
  // head access held, so that none becomes performed in that cycle
  a_drain_none_performed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_flush |-> performed_pending_i == '0)
  else
    $error("drain flush requested while performed_pending is %b", $sampled(performed_pending_i));

  a_drain_accesses_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_flush |-> access_stop_o)
  else $error("drain flush requested while the access stop is clear");

  // Nothing is released after the fatal stop
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fault_fatal_o |-> (store_release_allow_o == '0) && !switching);

  // APB answers only in the access phase and never in reset
  assert property (@(posedge clk_i) pready_o |-> rst_ni && psel_i && penable_i);
  assert property (@(posedge clk_i) pslverr_o |-> pready_o);
  assert property (@(posedge clk_i) (prdata_o != '0) |-> pready_o);

  // An error report sets its ERR_STATUS bit, even beside a W1C clear of it
  for (genvar k = 1; k < NUM_ERR_KINDS; k++) begin : g_err_status
    assert property (@(posedge clk_i) disable iff (!rst_ni) err_seen[k] |=> err_status[k]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_status[ERR_NONE]);

  // Cover the meeting points
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  flush_o[0].valid && flush_o[1].valid && (flush_o[0].kind == FLUSH_BRANCH)
                  && (flush_o[1].kind == FLUSH_BRANCH));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  recovery_pending && (performed_pending_i != '0));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  br_clear_o[0].valid && flush_o[br_clear_o[0].thread].valid);
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(fault_fatal_o));
  cover property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_status_write && (err_seen != '0));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  switch_o.valid && (switch_o.t1_init == T1_COPY));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  switch_o.valid && (switch_o.t1_init == T1_RESET));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  switch_o.valid && (switch_o.t1_init == T1_PARK));
  cover property (@(posedge clk_i) disable iff (!rst_ni) switching && rebuild_start_o);

endmodule

bind bsm_redundancy bsm_redundancy_checker u_checker (
    .clk_i,
    .rst_ni,
    .arch_pc_i,
    .performed_pending_i,
    .flush_o,
    .br_clear_o,
    .retire_i,
    .rebuild_start_o,
    .flush_keep_o,
    .rebuild_deferred(u_replay.defer_q),
    .rebuild_go      (u_replay.rebuild_go_q),
    .fetch_stop_o,
    .dispatch_stop_o,
    .retire_stop_o,
    .access_stop_o,
    .fault_fatal_o,
    .fault_fatal_n_o,
    .psel_i,
    .penable_i,
    .prdata_o,
    .pready_o,
    .pslverr_o,
    .err_seen        (u_apb_regs.err_seen_i),
    .err_status      (u_apb_regs.err_status_q),
    .err_status_write(u_apb_regs.write && (u_apb_regs.paddr_i == bsm_pkg::REG_ERR_STATUS)),
    .recovery_pending(u_replay.pending_q),
    .cfg_o,
    .mode_redundant_o,
    .switch_o,
    .irq_block_o,
    .store_release_allow_o,
    .sq_drained_i,
    .lsu_idle_i,
    .drain_flush     (u_switch.drain_flush_o),
    .switching       (u_switch.busy_o)
);
