// Rename error retirement hold checker

// verilator coverage_off
module bsm_rename_hold_checker
  import bsm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rn2_thread,
    input logic [GROUP_WIDTH-1:0] rn2_live,
    input logic [GROUP_WIDTH-1:0] rn2_hold,
    input br_mask_t [GROUP_WIDTH-1:0] rn2_mask,
    input logic [GROUP_WIDTH-1:0] ds_valid,
    input rn_uop_t [GROUP_WIDTH-1:0] ds_uop,
    input rob_dispatch_t [GROUP_WIDTH-1:0] rob_dispatch,
    input flush_t [NUM_THREADS-1:0] flush,
    input br_clear_t [1:0] br_clear,
    input logic switch_valid,
    input retire_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire
);

  localparam int unsigned ROB_SLOTS = 1 << ROB_IDX_W;

  function automatic logic is_system(fu_e fu);
    return fu inside {FU_SYSTEM, FU_CSR};
  endfunction

  // Erroneous micro-op of each thread and the entries dispatched behind it
  logic [NUM_THREADS-1:0] detected;
  br_mask_t [NUM_THREADS-1:0] detected_mask;
  logic [NUM_THREADS-1:0] error_killed;
  logic [GROUP_WIDTH-1:0] ds_behind_hold;
  logic [GROUP_WIDTH-1:0] ds_younger_system;
  logic [NUM_THREADS-1:0] error_q;
  logic [NUM_THREADS-1:0] open_q;
  br_mask_t [NUM_THREADS-1:0] error_mask_q;
  logic [NUM_THREADS-1:0][ROB_SLOTS-1:0] younger_q;

  // Find the oldest held slot of rename 2
  always_comb begin
    detected = '0;
    detected_mask = '0;
    for (int k = GROUP_WIDTH - 1; k >= 0; k--) begin
      if (rn2_live[k] && rn2_hold[k]) begin
        detected[rn2_thread] = 1'b1;
        detected_mask[rn2_thread] = rn2_mask[k];
      end
    end
  end

  // Decide whether this cycle's flush removes the erroneous micro-op. A branch
  // kill outside its mask leaves it, and every entry behind it, in place.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      error_killed[t] = switch_valid || flush[t].valid && (flush[t].kind != FLUSH_BRANCH ||
          flush[t].kill_all || (error_mask_q[t] & flush[t].kill_mask) != '0);
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (flush[u].valid && flush[u].kind == FLUSH_RECOVERY) error_killed[t] = 1'b1;
      end
    end
  end

  // Take the held slot of the dispatch group and every slot after it, which
  // thread select must drop
  always_comb begin
    logic held;
    held = 1'b0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      ds_younger_system[k] = held && ds_valid[k] && is_system(ds_uop[k].uop.fu);
      held = held || ds_valid[k] && ds_uop[k].hold;
      ds_behind_hold[k] = held;
    end
  end

  // Mark every entry that the thread dispatches from two cycles after the
  // detection. The group of the erroneous micro-op dispatches in the cycle
  // between, and only its slots ahead of the held one may leave rename.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      open_q <= '0;
      error_mask_q <= '0;
      younger_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (error_killed[t]) begin
          error_q[t] <= 1'b0;
          open_q[t] <= 1'b0;
          error_mask_q[t] <= '0;
          younger_q[t] <= '0;
        end else begin
          if (!error_q[t] && detected[t]) begin
            error_q[t] <= 1'b1;
            error_mask_q[t] <= mask_cleared(br_clear, t[0], detected_mask[t]);
          end else begin
            error_mask_q[t] <= mask_cleared(br_clear, t[0], error_mask_q[t]);
          end
          open_q[t] <= error_q[t];
          for (int k = 0; k < GROUP_WIDTH; k++) begin
            if ((open_q[t] || ds_behind_hold[k]) && rob_dispatch[k].valid
                && rob_dispatch[k].thread == t[0] && !flush[t].valid) begin
              younger_q[t][rob_dispatch[k].rob_idx] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Count the lookups followed, the entries held behind them and the system
  // instructions among the younger micro-ops
  int unsigned lookups_followed = 0;
  int unsigned entries_marked = 0;
  int unsigned system_behind = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!error_q[t] && detected[t] && !error_killed[t]) lookups_followed++;
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if ((open_q[t] || ds_behind_hold[k]) && rob_dispatch[k].valid
              && rob_dispatch[k].thread == t[0] && !flush[t].valid && !error_killed[t]) begin
            entries_marked++;
          end
          if (open_q[t] && rob_dispatch[k].valid && rob_dispatch[k].thread == t[0] && is_system(
                  rob_dispatch[k].fu
              ) && !flush[t].valid && !error_killed[t]) begin
            system_behind++;
          end
        end
        if (error_q[t] && !open_q[t] && !error_killed[t]) begin
          system_behind += $countones(ds_younger_system);
        end
      end
    end
  end

  // Fail a run that must place system instructions behind an erroneous lookup
  // (+EXPECT_HOLD_SYSTEM) but placed none
  final begin
    $display(
        "rename hold checker: %0d erroneous lookups followed, %0d entries dispatched behind them",
        lookups_followed, entries_marked);
    $display("rename hold checker: %0d system instructions younger than an erroneous lookup",
             system_behind);
    if ($test$plusargs("EXPECT_HOLD_SYSTEM") && system_behind == 0) begin
      $error("rename hold checker: no system instruction followed an erroneous lookup");
    end
  end

  // Nothing behind an erroneous lookup retires
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar j = 0; j < GROUP_WIDTH; j++) begin : g_slot
      a_younger_uop_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          retire[t][j].valid |-> !younger_q[t][retire[t][j].rob_idx])
      else
        $error(
            "thread %0d retired entry %0d (pc %h, rd_used %0d) behind an erroneous lookup",
            t,
            retire[t][j].rob_idx,
            retire[t][j].pc,
            retire[t][j].rd_used
        );
    end

    c_younger_uop_waits :
    cover property (@(posedge clk_i) disable iff (!rst_ni) younger_q[t] != '0);
  end

endmodule

bind bsm_core bsm_rename_hold_checker u_rename_hold_checker (
    .clk_i,
    .rst_ni,
    .rn2_thread  (u_rename.rn2_thread_q),
    .rn2_live    (u_rename.rn2_live),
    .rn2_hold    (u_rename.rn2_hold),
    .rn2_mask    (u_rename.rn2_mask),
    .ds_valid,
    .ds_uop,
    .rob_dispatch,
    .flush,
    .br_clear,
    .switch_valid(mode_switch.valid),
    .retire
);

// verilator coverage_on
