// Thread select checker

module bsm_thread_select_checker
  import bsm_pkg::*;
(
    input logic                                                           clk_i,
    input logic                                                           rst_ni,
    input config_e                                                        cfg_i,
    input logic          [NUM_THREADS-1:0]                                dispatch_stop_i,
    input logic                                                           rename_busy_i,
    input flush_t        [NUM_THREADS-1:0]                                flush_i,
    input logic          [NUM_THREADS-1:0][   FQ_CNT_W-1:0]               fq_count_i,
    input logic          [NUM_THREADS-1:0][GROUP_CNT_W-1:0]               fq_pop_o,
    input logic          [GROUP_WIDTH-1:0]                                de_valid_o,
    input logic                                                           de_thread_o,
    input rn_uop_t       [GROUP_WIDTH-1:0]                                ds_uop_i,
    input logic          [GROUP_WIDTH-1:0]                                ds_valid_i,
    input logic                                                           ds_thread_i,
    input logic          [NUM_THREADS-1:0][  ROB_CNT_W-1:0]               rob_free_i,
    input logic          [NUM_THREADS-1:0][   LQ_CNT_W-1:0]               lq_free_i,
    input logic          [NUM_THREADS-1:0][   SQ_CNT_W-1:0]               sq_free_i,
    input logic          [    NUM_IQS-1:0][NUM_THREADS-1:0][IQ_CNT_W-1:0] iq_count_i,
    input rob_dispatch_t [GROUP_WIDTH-1:0]                                rob_dispatch_o,
    input lsu_dispatch_t [GROUP_WIDTH-1:0]                                lsu_dispatch_o,
    input iq_write_t     [    NUM_IQS-1:0][GROUP_WIDTH-1:0]               iq_write_o,
    input logic                                                           shadow_ds_valid,
    input logic                                                           shadow_ds_thread,
    input logic          [GROUP_CNT_W-1:0]                                shadow_ds_uops,
    input iq_sel_e       [GROUP_WIDTH-1:0]                                shadow_ds_slot_iq
);

  int rob_writes;
  int lq_writes;
  int sq_writes;
  int queue_writes[NUM_IQS];
  logic [NUM_THREADS-1:0] popping;
  logic ds_count_ok;
  logic slots_match;

  // Count what dispatch writes this cycle
  always_comb begin
    rob_writes  = 0;
    lq_writes   = 0;
    sq_writes   = 0;
    slots_match = 1'b1;
    for (int q = 0; q < NUM_IQS; q++) queue_writes[q] = 0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (rob_dispatch_o[k].valid) rob_writes++;
      if (lsu_dispatch_o[k].valid && lsu_dispatch_o[k].is_load) lq_writes++;
      if (lsu_dispatch_o[k].valid && lsu_dispatch_o[k].is_store) sq_writes++;
      for (int q = 0; q < NUM_IQS; q++) begin
        if (iq_write_o[q][k].valid) begin
          queue_writes[q]++;
          if (shadow_ds_slot_iq[k] != iq_sel_e'(q)) slots_match = 1'b0;
        end
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) popping[t] = fq_pop_o[t] != '0;
    ds_count_ok = 1'b1;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (ds_valid_i[k] && (k >= int'(shadow_ds_uops))) ds_count_ok = 1'b0;
    end
  end

  // One thread per cycle, within its queue and its controls
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(popping));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     popping[t] |-> (FQ_CNT_W'(fq_pop_o[t]) <= fq_count_i[t])
                                    && !dispatch_stop_i[t] && !rename_busy_i
                                    && !flush_i[t].valid && thread_runs(
        cfg_i, t[0]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     popping[t] |-> (de_thread_o == t[0])
                                    && (de_valid_o == GROUP_WIDTH'((1 << fq_pop_o[t]) - 1)));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (|de_valid_o) |-> (|popping));

  // The shadow pipeline follows the real groups
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (|ds_valid_i) |-> shadow_ds_valid && (shadow_ds_thread == ds_thread_i)
                                     && ds_count_ok);

  // No group overruns a resource
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rob_writes <= int'(rob_free_i[ds_thread_i]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lq_writes <= int'(lq_free_i[ds_thread_i]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sq_writes <= int'(sq_free_i[ds_thread_i]));

  for (genvar q = 0; q < NUM_IQS; q++) begin : g_queue
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     queue_writes[q] + int'(iq_count_i[q][ds_thread_i])
                     <= int'(iq_cap(
        cfg_i, ds_thread_i
    )));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     queue_writes[q] + int'(iq_count_i[q][0]) + int'(iq_count_i[q][1])
                     <= IQ_ENTRIES);
  end

  // Each queue write uses the entry that select reserved for it
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_match);

  // Writes go with their reorder-buffer entry and never after a hold
  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (lsu_dispatch_o[k].valid || iq_write_o[IQ_A][k].valid
                      || iq_write_o[IQ_B][k].valid || iq_write_o[IQ_M][k].valid)
                     |-> rob_dispatch_o[k].valid);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rob_dispatch_o[k].valid |-> !ds_uop_i[k].hold && ds_valid_i[k]
                                                 && !flush_i[ds_thread_i].valid);
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {iq_write_o[IQ_A][k].valid, iq_write_o[IQ_B][k].valid, iq_write_o[IQ_M][k].valid}
    ));
  end

  // Cover the interesting groups
  cover property (@(posedge clk_i) disable iff (!rst_ni) &de_valid_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (|ds_valid_i) && flush_i[ds_thread_i].valid);
  cover property (@(posedge clk_i) disable iff (!rst_ni) ds_valid_i[0] && ds_uop_i[0].hold);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (queue_writes[IQ_A] != 0) && (queue_writes[IQ_B] != 0)
                  && (queue_writes[IQ_M] != 0));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (fq_count_i[0] >= FQ_CNT_W'(GROUP_WIDTH)) && !(|popping) && !rename_busy_i
                  && (dispatch_stop_i == '0));

endmodule

bind bsm_thread_select bsm_thread_select_checker u_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .dispatch_stop_i,
    .rename_busy_i,
    .flush_i,
    .fq_count_i,
    .fq_pop_o,
    .de_valid_o,
    .de_thread_o,
    .ds_uop_i,
    .ds_valid_i,
    .ds_thread_i,
    .rob_free_i,
    .lq_free_i,
    .sq_free_i,
    .iq_count_i,
    .rob_dispatch_o,
    .lsu_dispatch_o,
    .iq_write_o,
    .shadow_ds_valid  (shadow_q[2].valid),
    .shadow_ds_thread (shadow_q[2].thread),
    .shadow_ds_uops   (shadow_q[2].uops),
    .shadow_ds_slot_iq(shadow_q[2].slot_iq)
);
