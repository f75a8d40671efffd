// Predictor training assertions

module bsm_fetch_train_checker
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned RECENT_ENTRIES = 16,
    parameter int unsigned RECENT_BITS = 1 + PHT_ROW_W + PHT_COL_W + 2
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic [   NUM_RESOLVE-1:0]                     pht_push_o,
    input logic [   NUM_RESOLVE-1:0][     PHT_ROW_W-1:0] pht_row_o,
    input logic [   NUM_RESOLVE-1:0][     PHT_COL_W-1:0] pht_col_o,
    input logic [   NUM_RESOLVE-1:0][               1:0] pht_counter_o,
    input logic [   NUM_RESOLVE-1:0][RECENT_ENTRIES-1:0] recent_hit,
    input logic [RECENT_ENTRIES-1:0][   RECENT_BITS-1:0] recent_q,
    input logic [   NUM_RESOLVE-1:0][   RECENT_BITS-1:0] sent_q
);

  // Split the recent entries into their fields
  logic [RECENT_ENTRIES-1:0]                valid;
  logic [RECENT_ENTRIES-1:0][PHT_ROW_W-1:0] row;
  logic [RECENT_ENTRIES-1:0][PHT_COL_W-1:0] col;
  logic [RECENT_ENTRIES-1:0][          1:0] counter;

  for (genvar e = 0; e < RECENT_ENTRIES; e++) begin : g_fields
    assign valid[e]   = recent_q[e][RECENT_BITS-1];
    assign row[e]     = recent_q[e][2+PHT_COL_W+:PHT_ROW_W];
    assign col[e]     = recent_q[e][2+:PHT_COL_W];
    assign counter[e] = recent_q[e][1:0];
  end

  // Delay the counters sent by the cycle that the table takes to record them
  logic [NUM_RESOLVE-1:0]                push_q;
  logic [NUM_RESOLVE-1:0][PHT_ROW_W-1:0] row_q;
  logic [NUM_RESOLVE-1:0][PHT_COL_W-1:0] col_q;
  logic [NUM_RESOLVE-1:0][          1:0] counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= '0;
      row_q <= '0;
      col_q <= '0;
      counter_q <= '0;
    end else begin
      push_q <= pht_push_o;
      row_q <= pht_row_o;
      col_q <= pht_col_o;
      counter_q <= pht_counter_o;
    end
  end

  // Keep the last counter sent for every row and column
  logic [PHT_ROWS-1:0][PHT_COUNTERS_PER_ROW-1:0][1:0] recorded_q;
  logic [PHT_ROWS-1:0][PHT_COUNTERS_PER_ROW-1:0]      seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= '0;
      seen_q <= '0;
    end else begin
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        if (push_q[k]) begin
          recorded_q[row_q[k]][col_q[k]] <= counter_q[k];
          seen_q[row_q[k]][col_q[k]] <= 1'b1;
        end
      end
    end
  end

  // Keep the last counter sent for every row and column, without delay
  logic [PHT_ROWS-1:0][PHT_COUNTERS_PER_ROW-1:0][1:0] latest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
    end else begin
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        if (pht_push_o[k]) latest_q[pht_row_o[k]][pht_col_o[k]] <= pht_counter_o[k];
      end
    end
  end

  // Find the value a training must start from when the table or the flops
  // hold its counter, and the second training's start after a first one on
  // the same counter
  logic [NUM_RESOLVE-1:0]      start_known;
  logic [NUM_RESOLVE-1:0][1:0] start;

  always_comb begin
    for (int k = 0; k < NUM_RESOLVE; k++) begin
      start_known[k] = |recent_hit[k];
      for (int j = 0; j < NUM_RESOLVE; j++) begin
        if (sent_q[j][RECENT_BITS-1] && (sent_q[j][2+PHT_COL_W+:PHT_ROW_W] == pht_row_o[k])
            && (sent_q[j][2+:PHT_COL_W] == pht_col_o[k])) begin
          start_known[k] = 1'b1;
        end
      end
      start[k] = latest_q[pht_row_o[k]][pht_col_o[k]];
    end
    if (pht_push_o[0] && (pht_row_o[1] == pht_row_o[0]) && (pht_col_o[1] == pht_col_o[0])) begin
      start_known[1] = 1'b1;
      start[1] = pht_counter_o[0];
    end
  end

  // Step a held counter by one from its latest value
  for (genvar k = 0; k < NUM_RESOLVE; k++) begin : g_start
    a_train_from_latest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pht_push_o[k] && start_known[k] |->
        (pht_counter_o[k] == ((start[k] == 2'b11) ? 2'b11 : start[k] + 2'b01))
        || (pht_counter_o[k] == ((start[k] == 2'b00) ? 2'b00 : start[k] - 2'b01)));
  end

  for (genvar e = 0; e < RECENT_ENTRIES; e++) begin : g_entry
    // Hold a counter once, at the value last sent for it
    a_recent_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid[e] |-> seen_q[row[e]][col[e]] && (counter[e] == recorded_q[row[e]][col[e]]));

    for (genvar o = e + 1; o < RECENT_ENTRIES; o++) begin : g_other
      a_recent_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid[e] && valid[o] |-> (row[e] != row[o]) || (col[e] != col[o]));
    end
  end

  // Find a training's counter in one entry at most
  for (genvar k = 0; k < NUM_RESOLVE; k++) begin : g_train
    a_recent_hit_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(recent_hit[k]));
  end

  // Hold the last counter sent in a cycle from the second cycle on
  logic                 last_valid_q;
  logic [PHT_ROW_W-1:0] last_row_q;
  logic [PHT_COL_W-1:0] last_col_q;
  logic [          1:0] last_counter_q;
  logic                 last_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_row_q <= '0;
      last_col_q <= '0;
      last_counter_q <= '0;
    end else begin
      last_valid_q <= |push_q;
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        if (push_q[k]) begin
          last_row_q <= row_q[k];
          last_col_q <= col_q[k];
          last_counter_q <= counter_q[k];
        end
      end
    end
  end

  always_comb begin
    last_held = 1'b0;
    for (int e = 0; e < RECENT_ENTRIES; e++) begin
      if (valid[e] && (row[e] == last_row_q) && (col[e] == last_col_q)
          && (counter[e] == last_counter_q)) begin
        last_held = 1'b1;
      end
    end
  end

  a_recent_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_valid_q |-> last_held);

endmodule

bind bsm_fetch_train bsm_fetch_train_checker #(
    .RECENT_ENTRIES(RECENT_ENTRIES)
) u_train_checker (
    .recent_q(recent_q),
    .sent_q  (sent_q),
    .*
);
