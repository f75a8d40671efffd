// Fetch predictor training

module bsm_fetch_train
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  br_resolve_t [NUM_RESOLVE-1:0]                resolve_i,
    input  flush_t      [NUM_THREADS-1:0]                flush_i,
    output logic        [NUM_RESOLVE-1:0]                read_thread_o,
    input  ftq_entry_t  [NUM_RESOLVE-1:0]                read_entry_i,
    input  logic                                         victim_i,
    output logic        [NUM_RESOLVE-1:0]                pht_push_o,
    output logic        [NUM_RESOLVE-1:0][PHT_ROW_W-1:0] pht_row_o,
    output logic        [NUM_RESOLVE-1:0][PHT_COL_W-1:0] pht_col_o,
    output logic        [NUM_RESOLVE-1:0][          1:0] pht_counter_o,
    output logic        [NUM_RESOLVE-1:0]                btb_push_o,
    output btb_update_t [NUM_RESOLVE-1:0]                btb_update_o
);

  // Resolution waiting for its training read
  typedef struct packed {
    logic            valid;
    logic            thread;
    logic [XLEN-1:0] pc;
    ctrl_kind_e      ctrl;
    logic            taken;
    logic [XLEN-1:0] target;
    logic            mispredict;
    br_mask_t        br_mask;
  } train_t;

  train_t [NUM_RESOLVE-1:0] train_q;
  logic   [NUM_RESOLVE-1:0] train_live;

  // Keep resolutions that the broadcast of their own cycle does not kill. The
  // mask leaves out the resolution's own checkpoint, so a mispredict is still
  // trained when its own kill arrives in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q <= '0;
    end else begin
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        train_q[k].valid <= resolve_i[k].valid && !is_killed(
            flush_i, resolve_i[k].thread, resolve_i[k].br_mask
        );
        if (resolve_i[k].valid) begin
          train_q[k].thread <= resolve_i[k].thread;
          train_q[k].pc <= resolve_i[k].pc;
          train_q[k].ctrl <= resolve_i[k].ctrl;
          train_q[k].taken <= resolve_i[k].taken;
          train_q[k].target <= resolve_i[k].target;
          train_q[k].mispredict <= resolve_i[k].mispredict;
          train_q[k].br_mask <= resolve_i[k].br_mask & ~(resolve_i[k].ckpt_valid ? ckpt_bit(
              resolve_i[k].ckpt_id
          ) : '0);
        end
      end
    end
  end

  // Drop a resolution that the broadcast of the next cycle kills. With the
  // flush register, a kill by an older branch of the same cycle arrives here.
  always_comb begin
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      train_live[k] = train_q[k].valid &&
          !is_killed(flush_i, train_q[k].thread, train_q[k].br_mask);
    end
  end

  // Step the counter read at prediction, and the BTB after a mispredict
  //
  // A taken branch that the BTB held at its slot, and that its counter called
  // not taken, mispredicted on direction alone. Its entry is left as it is, so
  // that direction mispredicts do not fill the BTB update queue.
  always_comb begin
    logic [PHT_COL_W-1:0] col;
    logic [1:0] counter;
    logic held;
    logic direction_only;
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      col = pht_col(read_entry_i[k].ghist, train_q[k].pc);
      counter = read_entry_i[k].row[2*col+:2];
      held = 1'b0;
      for (int w = 0; w < BTB_WAYS; w++) begin
        if (read_entry_i[k].btb_usable[w]
            && (read_entry_i[k].btb_slot[w] == train_q[k].pc[BLOCK_W-1:2])) begin
          held = 1'b1;
        end
      end
      direction_only = (train_q[k].ctrl == CTRL_BRANCH) && held && !counter[1];
      if (train_q[k].taken && (counter != 2'b11)) counter = counter + 1'b1;
      if (!train_q[k].taken && (counter != 2'b00)) counter = counter - 1'b1;
      pht_push_o[k] = train_live[k] && (train_q[k].ctrl == CTRL_BRANCH);
      pht_row_o[k] = read_entry_i[k].row_addr;
      pht_col_o[k] = col;
      pht_counter_o[k] = counter;

      btb_push_o[k] = train_live[k] && train_q[k].taken && train_q[k].mispredict
                   && (train_q[k].ctrl != CTRL_NONE) && !direction_only;
      btb_update_o[k].set = btb_set(train_q[k].pc);
      btb_update_o[k].way = btb_way(
        read_entry_i[k].btb_usable,
        read_entry_i[k].btb_valid,
        read_entry_i[k].btb_slot,
        train_q[k].pc[BLOCK_W-1:2],
        victim_i
      );
      btb_update_o[k].entry.valid = 1'b1;
      btb_update_o[k].entry.kind = train_q[k].ctrl;
      btb_update_o[k].entry.slot = train_q[k].pc[BLOCK_W-1:2];
      btb_update_o[k].entry.tag = btb_tag(train_q[k].pc);
      btb_update_o[k].entry.target = train_q[k].target[2+:BTB_TARGET_W];
    end
  end

  for (genvar k = 0; k < NUM_RESOLVE; k++) begin : g_read
    assign read_thread_o[k] = train_q[k].thread;
  end

endmodule
