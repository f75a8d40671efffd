// Fetch predictor training

module bsm_fetch_train
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned RECENT_ENTRIES = 16
) (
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

  localparam int unsigned RECENT_W = $clog2(RECENT_ENTRIES);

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

  // Counter value last sent to the table
  typedef struct packed {
    logic                 valid;
    logic [PHT_ROW_W-1:0] row;
    logic [PHT_COL_W-1:0] col;
    logic [1:0]           counter;
  } recent_t;

  train_t  [   NUM_RESOLVE-1:0]                     train_q;
  logic    [   NUM_RESOLVE-1:0]                     train_live;
  logic    [   NUM_RESOLVE-1:0]                     train_push;
  logic    [   NUM_RESOLVE-1:0][     PHT_COL_W-1:0] train_col;
  logic    [   NUM_RESOLVE-1:0][               1:0] train_counter;
  logic    [   NUM_RESOLVE-1:0][RECENT_ENTRIES-1:0] recent_hit;
  logic                                             same_counter;
  recent_t [   NUM_RESOLVE-1:0]                     sent_q;
  recent_t [RECENT_ENTRIES-1:0]                     recent_q;
  recent_t [RECENT_ENTRIES-1:0]                     recent_d;
  logic    [      RECENT_W-1:0]                     recent_next_q;
  logic    [      RECENT_W-1:0]                     recent_next_d;

  function automatic logic [1:0] step_counter(logic [1:0] counter, logic taken);
    if (taken && (counter != 2'b11)) return counter + 1'b1;
    if (!taken && (counter != 2'b00)) return counter - 1'b1;
    return counter;
  endfunction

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
      train_push[k] = train_live[k] && (train_q[k].ctrl == CTRL_BRANCH);
    end
  end

  // Step the latest value of each counter. The predictor runs many blocks
  // ahead of resolution, so the row kept at prediction often misses the
  // trainings of earlier passes over the same branch, and a loop's exit would
  // step its counter from a stale value. A counter sent since is taken from
  // the last cycle's trainings or else from the recent table, and the second
  // training of a cycle follows the first on the same counter. Columns are
  // matched on the history bits against the stored column with the PC folded
  // in, which comes from flops, so the column's own XOR stays off the match.
  always_comb begin
    logic [NUM_RESOLVE-1:0][1:0] counter;
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      train_col[k] = pht_col(read_entry_i[k].ghist, train_q[k].pc);
      counter[k]   = '0;
      for (int e = 0; e < RECENT_ENTRIES; e++) begin
        recent_hit[k][e] = recent_q[e].valid && (recent_q[e].row == read_entry_i[k].row_addr)
                        && ((recent_q[e].col ^ train_q[k].pc[2+:PHT_COL_W])
                            == read_entry_i[k].ghist[PHT_COL_W-1:0]);
        counter[k] = counter[k] | ({2{recent_hit[k][e]}} & recent_q[e].counter);
      end
      if (!(|recent_hit[k])) counter[k] = read_entry_i[k].row[2*train_col[k]+:2];
      for (int j = 0; j < NUM_RESOLVE; j++) begin
        if (sent_q[j].valid && (sent_q[j].row == read_entry_i[k].row_addr)
            && ((sent_q[j].col ^ train_q[k].pc[2+:PHT_COL_W])
                == read_entry_i[k].ghist[PHT_COL_W-1:0])) begin
          counter[k] = sent_q[j].counter;
        end
      end
    end
    same_counter = train_push[0] && (read_entry_i[1].row_addr == read_entry_i[0].row_addr)
                && ((read_entry_i[1].ghist[PHT_COL_W-1:0] ^ read_entry_i[0].ghist[PHT_COL_W-1:0])
                    == (train_q[1].pc[2+:PHT_COL_W] ^ train_q[0].pc[2+:PHT_COL_W]));
    train_counter[0] = step_counter(counter[0], train_q[0].taken);
    train_counter[1] = step_counter(same_counter ? train_counter[0] : counter[1], train_q[1].taken);
  end

  // Send the counters, and the BTB update after a mispredict
  //
  // A taken branch that the BTB held at its slot, and that its counter at
  // prediction called not taken, mispredicted on direction alone. Its entry
  // is left as it is, so that direction mispredicts do not fill the BTB
  // update queue.
  always_comb begin
    logic held;
    logic direction_only;
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      held = 1'b0;
      for (int w = 0; w < BTB_WAYS; w++) begin
        if (read_entry_i[k].btb_usable[w]
            && (read_entry_i[k].btb_slot[w] == train_q[k].pc[BLOCK_W-1:2])) begin
          held = 1'b1;
        end
      end
      direction_only = (train_q[k].ctrl == CTRL_BRANCH) && held
                    && !read_entry_i[k].row[2*train_col[k]+1];
      pht_push_o[k] = train_push[k];
      pht_row_o[k] = read_entry_i[k].row_addr;
      pht_col_o[k] = train_col[k];
      pht_counter_o[k] = train_counter[k];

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

  // Keep the counters sent, and write them into the recent table a cycle
  // later. The lookup above covers that cycle from these flops, and the
  // table write then starts from flops rather than from the training read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        sent_q[k].valid <= train_push[k];
        if (train_push[k]) begin
          sent_q[k].row <= read_entry_i[k].row_addr;
          sent_q[k].col <= train_col[k];
          sent_q[k].counter <= train_counter[k];
        end
      end
    end
  end

  // Record each counter sent. A counter already held is rewritten in place
  // and a new one takes the next entry in turn. The second of two counters
  // sent in one cycle is the later one, and it takes the first one's entry
  // when both are the same counter.
  always_comb begin
    logic [   NUM_RESOLVE-1:0][RECENT_ENTRIES-1:0] held;
    logic [   NUM_RESOLVE-1:0][RECENT_ENTRIES-1:0] write;
    logic [   NUM_RESOLVE-1:0]                     allocate;
    logic [RECENT_ENTRIES-1:0]                     next_first;
    logic [RECENT_ENTRIES-1:0]                     next_second;
    logic                                          same_sent;
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      for (int e = 0; e < RECENT_ENTRIES; e++) begin
        held[k][e] = recent_q[e].valid && (recent_q[e].row == sent_q[k].row)
                  && (recent_q[e].col == sent_q[k].col);
      end
    end
    same_sent = sent_q[0].valid && (sent_q[1].row == sent_q[0].row)
             && (sent_q[1].col == sent_q[0].col);
    allocate[0] = sent_q[0].valid && !(|held[0]);
    allocate[1] = sent_q[1].valid && !(|held[1]) && !same_sent;
    next_first = RECENT_ENTRIES'(1) << recent_next_q;
    next_second = RECENT_ENTRIES'(1) << (recent_next_q + 1'b1);
    for (int e = 0; e < RECENT_ENTRIES; e++) begin
      write[0][e] = sent_q[0].valid && (held[0][e] || (allocate[0] && next_first[e]));
      write[1][e] = sent_q[1].valid && (same_sent ? write[0][e] : (held[1][e] || (allocate[1] && (
          allocate[0] ? next_second[e] : next_first[e]))));
      recent_d[e] = recent_q[e];
      if (write[0][e]) recent_d[e] = sent_q[0];
      if (write[1][e]) recent_d[e] = sent_q[1];
    end
    recent_next_d = recent_next_q + RECENT_W'(allocate[0]) + RECENT_W'(allocate[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
      recent_next_q <= '0;
    end else if (sent_q[0].valid || sent_q[1].valid) begin
      recent_q <= recent_d;
      recent_next_q <= recent_next_d;
    end
  end

  for (genvar k = 0; k < NUM_RESOLVE; k++) begin : g_read
    assign read_thread_o[k] = train_q[k].thread;
  end

endmodule
