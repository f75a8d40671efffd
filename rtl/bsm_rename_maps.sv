// Rename map tables, copies A and B

module bsm_rename_maps
  import bsm_pkg::*;
  import bsm_rename_pkg::*;
(
    input  logic                                                         clk_i,
    output map_t          [NUM_THREADS-1:0]                              spec_a_o,
    output map_t          [NUM_THREADS-1:0]                              spec_b_o,
    output map_t          [NUM_THREADS-1:0]                              comm_a_o,
    output map_t          [NUM_THREADS-1:0]                              comm_b_o,
    input  rn2_slot_t     [GROUP_WIDTH-1:0]                              rn2_slot_i,
    input  logic          [GROUP_WIDTH-1:0]                              rn2_live_i,
    input  logic                                                         rn2_thread_i,
    input  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][AREG_W-1:0] rn2_areg_i,
    output logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][PREG_W-1:0] rn2_value_o,
    output logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_fix_o,
    output logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_bad_o,
    output lookup_flags_t [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_flags_o,
    output code_t         [GROUP_WIDTH-1:0]                              rn2_old_code_o,
    input  logic          [NUM_THREADS-1:0]                              thread_flush_i,
    input  logic          [NUM_THREADS-1:0]                              branch_flush_i,
    input  map_t          [NUM_THREADS-1:0]                              restore_a_i,
    input  map_t          [NUM_THREADS-1:0]                              restore_b_i,
    input  retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             retire_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             commit_i,
    input  logic                                                         rebuild_we_i,
    input  logic                                                         rebuild_thread_i,
    input  logic          [     AREG_W-1:0]                              rebuild_areg_i,
    input  code_t                                                        rebuild_code_i
);

  map_t  [NUM_THREADS-1:0]                              spec_a_q;
  map_t  [NUM_THREADS-1:0]                              spec_b_q;
  map_t  [NUM_THREADS-1:0]                              comm_a_q;
  map_t  [NUM_THREADS-1:0]                              comm_b_q;
  map_t  [NUM_THREADS-1:0]                              comm_a_next;
  map_t  [NUM_THREADS-1:0]                              comm_b_next;
  code_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             ret_code;
  logic  [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][PREG_W-1:0] map_value;
  code_t [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             fix_code;
  code_t [GROUP_WIDTH-1:0]                              prd_code;
  map_t                                                 image_a;
  map_t                                                 image_b;

  assign spec_a_o = spec_a_q;
  assign spec_b_o = spec_b_q;
  assign comm_a_o = comm_a_q;
  assign comm_b_o = comm_b_q;

  // Correct and compare both copies of every lookup
  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_rn2_slot
    for (genvar l = 0; l < NUM_LOOKUPS; l++) begin : g_lookup
      logic fix;
      logic bad;

      bsm_rename_lookup u_lookup (
          .code_a_i         (rn2_slot_i[k].code_a[l]),
          .code_b_i         (rn2_slot_i[k].code_b[l]),
          .value_o          (map_value[k][l]),
          .corrected_o      (fix),
          .bad_o            (bad),
          .a_corrected_o    (rn2_flags_o[k][l][0]),
          .b_corrected_o    (rn2_flags_o[k][l][1]),
          .a_uncorrectable_o(rn2_flags_o[k][l][2]),
          .b_uncorrectable_o(rn2_flags_o[k][l][3]),
          .disagree_o       (rn2_flags_o[k][l][4])
      );

      assign rn2_fix_o[k][l] = rn2_slot_i[k].map_read[l] && fix;
      assign rn2_bad_o[k][l] = rn2_slot_i[k].map_read[l] && bad;
      assign rn2_value_o[k][l] = rn2_slot_i[k].map_read[l] ? map_value[k][l]
                                                           : rn2_slot_i[k].fwd_value[l];

      bsm_secded_enc u_fix_enc (
          .data_i(map_value[k][l]),
          .code_o(fix_code[k][l])
      );
    end

    bsm_secded_enc u_prd_enc (
        .data_i(rn2_slot_i[k].prd),
        .code_o(prd_code[k])
    );

    // Encode the mapping that the destination had before this slot
    bsm_secded_enc u_old_enc (
        .data_i(rn2_value_o[k][LOOKUP_RD]),
        .code_o(rn2_old_code_o[k])
    );
  end

  // Build the map image after the group, with corrected entries written back.
  // Rename writes go on top of the write-backs, so a write-back never undoes a
  // newer mapping. A lookup that forwarded from the older group has no
  // write-back at all, because its map read predates that group's write.
  always_comb begin
    image_a = spec_a_q[rn2_thread_i];
    image_b = spec_b_q[rn2_thread_i];
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        if (rn2_live_i[k] && rn2_fix_o[k][l]) begin
          image_a[rn2_areg_i[k][l]] = fix_code[k][l];
          image_b[rn2_areg_i[k][l]] = fix_code[k][l];
        end
      end
    end
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (rn2_live_i[k] && rn2_slot_i[k].writes) begin
        image_a[rn2_slot_i[k].uop.rd] = prd_code[k];
        image_b[rn2_slot_i[k].uop.rd] = prd_code[k];
      end
    end
  end

  // Update the committed maps at retirement
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_ret_thread
    for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_ret_slot
      bsm_secded_enc u_ret_enc (
          .data_i(retire_i[t][k].prd),
          .code_o(ret_code[t][k])
      );
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      comm_a_next[t] = comm_a_q[t];
      comm_b_next[t] = comm_b_q[t];
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (commit_i[t][k]) begin
          comm_a_next[t][retire_i[t][k].rd] = ret_code[t][k];
          comm_b_next[t][retire_i[t][k].rd] = ret_code[t][k];
        end
      end
    end
  end

  // Write the tables
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      comm_a_q[t] <= comm_a_next[t];
      comm_b_q[t] <= comm_b_next[t];

      if (thread_flush_i[t]) begin
        spec_a_q[t] <= comm_a_next[t];
        spec_b_q[t] <= comm_b_next[t];
      end else if (branch_flush_i[t]) begin
        spec_a_q[t] <= restore_a_i[t];
        spec_b_q[t] <= restore_b_i[t];
      end else if (rn2_thread_i == t[0] && |rn2_live_i) begin
        spec_a_q[t] <= image_a;
        spec_b_q[t] <= image_b;
      end

      // Scrub or assign during the rebuild
      if (rebuild_we_i && rebuild_thread_i == t[0]) begin
        comm_a_q[t][rebuild_areg_i] <= rebuild_code_i;
        comm_b_q[t][rebuild_areg_i] <= rebuild_code_i;
        spec_a_q[t][rebuild_areg_i] <= rebuild_code_i;
        spec_b_q[t][rebuild_areg_i] <= rebuild_code_i;
      end
    end
  end

endmodule
