// Commit comparator of redundant pairs

module bsm_rob_compare
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  rob_read_t      [NUM_THREADS-1:0][GROUP_WIDTH-1:0] read_i,
    input  logic           [NUM_THREADS-1:0][GROUP_WIDTH-1:0] refetch_i,
    input  store_view_t    [NUM_THREADS-1:0][STORE_VIEWS-1:0] store_view_i,
    input  logic           [NUM_THREADS-1:0]                  kept_i,
    input  logic           [NUM_THREADS-1:0]                  pair_wait_i,
    input  logic           [NUM_THREADS-1:0]                  performed_pending_i,
    output logic           [GROUP_WIDTH-1:0]                  pair_ok_o,
    output logic           [GROUP_WIDTH-1:0]                  pair_diverge_o,
    output logic           [GROUP_WIDTH-1:0][PAIR_DIFF_W-1:0] pair_diff_o,
    output logic                                              head_same_o,
    output store_outcome_t [STORE_VIEWS-1:0]                  store_outcome_o
);

  logic           [GROUP_WIDTH-1:0]                  both_present;
  logic           [GROUP_WIDTH-1:0]                  both_checked;
  logic           [GROUP_WIDTH-1:0][PAIR_DIFF_W-1:0] diff;
  logic           [GROUP_WIDTH-1:0]                  pair_ok;
  logic           [GROUP_WIDTH-1:0]                  pair_diverge;
  logic                                              head_differs;
  logic                                              head_same;
  logic                                              head_waits_alone;
  logic                                              kept_pair;
  store_outcome_t [STORE_VIEWS-1:0]                  store_outcome;

  // Compare each slot of the two copies
  always_comb begin
    kept_pair = &kept_i;
    head_same = 1'b0;
    for (int j = 0; j < GROUP_WIDTH; j++) begin
      // Fields that retirement alone uses are not compared
      // verilator lint_off UNUSEDSIGNAL
      rob_slot_t first;
      rob_slot_t second;
      // verilator lint_on UNUSEDSIGNAL
      logic value_used;
      first = read_i[0][j].entry;
      second = read_i[1][j].entry;

      // Take only slots that are unmarked in both copies, and for the full comparison complete
      // in both. The parity check runs beside this comparison and qualifies its flags in the
      // retire stage.
      both_present[j] = read_i[0][j].valid && read_i[1][j].valid &&
          !(first.result.refetch || refetch_i[0][j]) && !(second.result.refetch || refetch_i[1][j]);
      both_checked[j] = both_present[j] && first.result.complete && second.result.complete;

      // Ignore the value of an instruction that writes no register and does not trap, because
      // units may leave it undefined
      value_used = (first.info.rd_used && first.info.rd != '0) || first.result.exc_valid;

      diff[j] = '0;
      diff[j][PAIR_DIFF_PC] = first.info.pc != second.info.pc ||
          first.info.instr != second.info.instr;
      diff[j][PAIR_DIFF_NEXT_PC] = first.next_pc != second.next_pc;
      diff[j][PAIR_DIFF_DEST] = first.info.rd_used != second.info.rd_used ||
          first.info.rd != second.info.rd ||
          (value_used && first.result.value != second.result.value);
      diff[j][PAIR_DIFF_EXCEPTION] = first.result.exc_valid != second.result.exc_valid ||
          (first.result.exc_valid && first.result.exc_cause != second.result.exc_cause);
      if (j == 0) head_same = both_present[0] && !diff[0][PAIR_DIFF_PC];

      // Leave a kept pair uncompared. The load/store unit compared it before sending it, and
      // it retires from its protected copies, which its entries no longer back.
      if (j == 0 && kept_pair) diff[j] = '0;

      pair_ok[j] = both_checked[j] && diff[j] == '0;
      pair_diverge[j] = both_checked[j] && diff[j] != '0;
    end

    // Compare the head pair on its instruction group before completion too. A pair operation
    // that waits in its unit in one copy never meets the other copy there when the other copy
    // holds a different instruction, so the pair would wait for ever. The other groups are final
    // only once both copies complete, so they stay out of the syndrome.
    head_differs = diff[0][PAIR_DIFF_PC];

    // Find a head that waits as a pair operation while its other copy is already complete. The
    // copies took different kinds of access, such as a device read against an ordinary one, and
    // the waiting copy would never meet its twin. A performed pair completes its two copies a
    // cycle apart, so nothing is found while an access is performed.
    head_waits_alone = both_present[0] && !kept_pair && !(|performed_pending_i) &&
        ((read_i[0][0].entry.result.complete && !read_i[1][0].entry.result.complete &&
          pair_wait_i[1]) ||
         (read_i[1][0].entry.result.complete && !read_i[0][0].entry.result.complete &&
          pair_wait_i[0]));

    if (!both_checked[0]) begin
      diff[0] = '0;
      diff[0][PAIR_DIFF_PC] = head_differs;
      pair_diverge[0] = both_present[0] && (head_differs || head_waits_alone);
    end
  end

  // Compare the store views of both copies and register each outcome with the entries it
  // names. Registering here keeps the store-view port off the path through retirement to the
  // error output.
  always_comb begin
    for (int v = 0; v < STORE_VIEWS; v++) begin
      store_outcome[v].valid = store_view_i[0][v].valid && store_view_i[0][v].addr_valid &&
          store_view_i[1][v].valid && store_view_i[1][v].addr_valid;
      for (int t = 0; t < NUM_THREADS; t++) begin
        store_outcome[v].rob_idx[t] = store_view_i[t][v].rob_idx;
        store_outcome[v].sq_idx[t]  = store_view_i[t][v].sq_idx;
      end
      store_outcome[v].equal = store_view_i[0][v].addr == store_view_i[1][v].addr &&
          store_view_i[0][v].size == store_view_i[1][v].size &&
          store_view_i[0][v].data == store_view_i[1][v].data;
    end
  end

  // Register the flags for the retire stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_ok_o       <= '0;
      pair_diverge_o  <= '0;
      pair_diff_o     <= '0;
      head_same_o     <= 1'b0;
      store_outcome_o <= '0;
    end else begin
      pair_ok_o       <= pair_ok;
      pair_diverge_o  <= pair_diverge;
      pair_diff_o     <= diff;
      head_same_o     <= head_same;
      store_outcome_o <= store_outcome;
    end
  end

endmodule
