// Retirement order assertions

// verilator coverage_off
module bsm_retire_order_checker
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input config_e                                         cfg_i,
    input rob_dispatch_t [GROUP_WIDTH-1:0]                 dispatch_i,
    input flush_t        [NUM_THREADS-1:0]                 flush_i,
    input logic          [NUM_THREADS-1:0]                 flush_keep_i,
    input br_clear_t     [            1:0]                 br_clear_i,
    input retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_o
);

  // Dispatch order model: live entries, their branch masks and each head
  logic     [ROB_ENTRIES-1:0]                 live_q;
  br_mask_t [ROB_ENTRIES-1:0]                 mask_q;
  logic     [NUM_THREADS-1:0][ ROB_IDX_W-1:0] head_q;
  config_e                                    built_cfg_q;
  logic     [ROB_ENTRIES-1:0]                 live_d;
  br_mask_t [ROB_ENTRIES-1:0]                 mask_d;
  logic     [NUM_THREADS-1:0][ ROB_IDX_W-1:0] head_d;
  br_mask_t [NUM_THREADS-1:0]                 clear_bits;
  logic     [ROB_ENTRIES-1:0]                 owner;
  logic                                       reinit;

  assign reinit = cfg_i != built_cfg_q;

  always_comb begin
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      owner[e] = cfg_i != CFG_SPLIT_PARKED && e >= ROB_ENTRIES / 2;
    end

    clear_bits = '0;
    for (int b = 0; b < 2; b++) begin
      if (br_clear_i[b].valid) clear_bits[br_clear_i[b].thread][br_clear_i[b].ckpt_id] = 1'b1;
    end

    // Remove killed, flushed and retired entries. A recovery that keeps a
    // performed access leaves the head.
    live_d = live_q;
    mask_d = mask_q;
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      mask_d[e] = mask_q[e] & ~clear_bits[owner[e]];
      if (flush_i[owner[e]].valid && (flush_i[owner[e]].kind != FLUSH_BRANCH
          || ckpt_held(mask_q[e], flush_i[owner[e]].ckpt_id))
          && !(flush_keep_i[owner[e]] && ROB_IDX_W'(e) == head_q[owner[e]])) begin
        live_d[e] = 1'b0;
      end
      if (reinit) live_d[e] = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [ROB_CNT_W-1:0] retired;
      retired = '0;
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (retire_o[t][j].valid) begin
          live_d[retire_o[t][j].rob_idx] = 1'b0;
          retired = retired + 1'b1;
        end
      end
      head_d[t] = rob_wrap_add(head_q[t], retired, rob_base(cfg_i, t[0]), rob_share(cfg_i, t[0]));
      if (reinit) head_d[t] = rob_base(cfg_i, t[0]);
    end

    // Add the group unless a flush of its thread or a new configuration drops it
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (dispatch_i[k].valid && !flush_i[dispatch_i[k].thread].valid && !reinit) begin
        live_d[dispatch_i[k].rob_idx] = 1'b1;
        mask_d[dispatch_i[k].rob_idx] = dispatch_i[k].br_mask & ~clear_bits[dispatch_i[k].thread];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      mask_q      <= '0;
      built_cfg_q <= CFG_SPLIT_BOTH;
      for (int t = 0; t < NUM_THREADS; t++) head_q[t] <= rob_base(CFG_SPLIT_BOTH, t[0]);
    end else begin
      live_q      <= live_d;
      mask_q      <= mask_d;
      built_cfg_q <= cfg_i;
      head_q      <= head_d;
    end
  end

  // Check each retirement slot against the model
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar j = 0; j < GROUP_WIDTH; j++) begin : g_slot
      logic [ROB_IDX_W-1:0] expected_idx;

      assign expected_idx = rob_wrap_add(head_q[t], ROB_CNT_W'(j), rob_base(cfg_i, 1'(t)),
                                         rob_share(cfg_i, 1'(t)));

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_o[t][j].valid |-> retire_o[t][j].rob_idx == expected_idx)
      else $error("thread %0d slot %0d retired entry %0d, the next in order is %0d", t, j,
                  retire_o[t][j].rob_idx, expected_idx);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire_o[t][j].valid |-> live_q[retire_o[t][j].rob_idx]
          && owner[retire_o[t][j].rob_idx] == 1'(t))
      else $error("thread %0d slot %0d retired entry %0d, which is not in flight", t, j,
                  retire_o[t][j].rob_idx);

      if (j > 0) begin : g_after
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            retire_o[t][j].valid |-> retire_o[t][j-1].valid)
        else $error("thread %0d slot %0d retired behind an empty slot", t, j);
      end
    end
  end

endmodule

bind bsm_rob bsm_retire_order_checker u_retire_order_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .dispatch_i,
    .flush_i,
    .flush_keep_i,
    .br_clear_i,
    .retire_o
);

// verilator coverage_on
