// Reorder buffer entry array

module bsm_rob_array
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  config_e                                                          cfg_i,
    input  rob_dispatch_t [ GROUP_WIDTH-1:0]                                 dispatch_i,
    input  logic          [ NUM_THREADS-1:0][ ROB_BANK_W-1:0]                tail_bank_i,
    input  logic          [ ROB_ENTRIES-1:0]                                 next_group_i,
    input  complete_t     [NUM_COMPLETE-1:0]                                 complete_i,
    input  refetch_t                                                         refetch_i,
    input  flush_t        [ NUM_THREADS-1:0]                                 flush_i,
    input  logic          [ NUM_THREADS-1:0]                                 keep_i,
    input  logic          [ NUM_THREADS-1:0][  ROB_IDX_W-1:0]                keep_idx_i,
    input  br_clear_t     [             1:0]                                 br_clear_i,
    input  logic          [ ROB_ENTRIES-1:0]                                 retire_clear_i,
    input  logic          [ NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] port_idx_i,
    output logic          [ NUM_THREADS-1:0][GROUP_WIDTH-1:0]                port_valid_o,
    output rob_view_t     [ NUM_THREADS-1:0][GROUP_WIDTH-1:0]                port_view_o,
    output logic          [ NUM_THREADS-1:0]                                 killed_any_o,
    output logic          [ NUM_THREADS-1:0]                                 killed_edge_o,
    output logic          [ NUM_THREADS-1:0][  ROB_IDX_W-1:0]                killed_first_o,
    output logic          [ NUM_THREADS-1:0][ ROB_BANK_W-1:0]                killed_bank_o
);

  rob_entry_t  [ ROB_ENTRIES-1:0] entries;
  rob_view_t   [ ROB_ENTRIES-1:0] views;
  logic        [ ROB_ENTRIES-1:0] valid;
  logic                           parked;
  logic        [ ROB_ENTRIES-1:0] owner;
  logic        [ ROB_ENTRIES-1:0] kill;
  logic        [ ROB_ENTRIES-1:0] kill_before;
  logic        [ ROB_ENTRIES-1:0] dispatch_write;
  logic        [ ROB_ENTRIES-1:0] info_write;
  logic        [ ROB_ENTRIES-1:0] next_pc_write;
  logic        [ ROB_ENTRIES-1:0] result_write;

  rob_entry_t  [ GROUP_WIDTH-1:0] slot_write;
  rob_entry_t  [   ROB_BANKS-1:0] bank_write;
  logic        [   ROB_BANKS-1:0] bank_valid;
  br_mask_t    [ NUM_THREADS-1:0] release_bits;
  rob_result_t [NUM_COMPLETE-1:0] complete_result;
  logic        [NUM_COMPLETE-1:0] complete_result_parity;
  logic        [NUM_COMPLETE-1:0] complete_next_pc_parity;

  // Map entries to threads
  assign parked = cfg_i == CFG_SPLIT_PARKED;

  always_comb begin
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      owner[e] = !parked && (e >= ROB_ENTRIES / 2);
    end
  end

  // Collect checkpoint releases per thread
  always_comb begin
    release_bits = '0;
    for (int c = 0; c < 2; c++) release_bits[br_clear_i[c].thread] |= br_clear_i[c].mask;
  end

  // Place the dispatch fields, which rename and dispersal have already formed
  always_comb begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      slot_write[k].info.retire.pc = dispatch_i[k].pc;
      slot_write[k].info.retire.instr = dispatch_i[k].instr;
      slot_write[k].info.retire.fu = dispatch_i[k].fu;
      slot_write[k].info.retire.op = dispatch_i[k].op;
      slot_write[k].info.retire.rd_used = dispatch_i[k].rd_used;
      slot_write[k].info.retire.rd = dispatch_i[k].rd;
      slot_write[k].info.retire.prd = dispatch_i[k].prd;
      slot_write[k].info.retire.old_prd = dispatch_i[k].old_prd;
      slot_write[k].info.retire.is_load = dispatch_i[k].is_load;
      slot_write[k].info.retire.is_store = dispatch_i[k].is_store;
      slot_write[k].info.retire.lq_idx = dispatch_i[k].lq_idx;
      slot_write[k].info.retire.sq_idx = dispatch_i[k].sq_idx;
      slot_write[k].info.retire.ftq_idx = dispatch_i[k].ftq_idx;
      slot_write[k].info.retire.head_only = dispatch_i[k].head_only;
      slot_write[k].info.br_mask = dispatch_i[k].br_mask;
      slot_write[k].info_parity = dispatch_i[k].info_parity;
      slot_write[k].br_mask_parity = dispatch_i[k].br_mask_parity;
      slot_write[k].next_pc = dispatch_i[k].next_pc;
      slot_write[k].next_pc_parity = dispatch_i[k].next_pc_parity;
      slot_write[k].result.complete = dispatch_i[k].complete;
      slot_write[k].result.refetch = 1'b0;
      slot_write[k].result.exc_valid = dispatch_i[k].exc_valid;
      slot_write[k].result.exc_cause = dispatch_i[k].exc_cause;
      slot_write[k].result.value = dispatch_i[k].value;
      slot_write[k].result_parity = dispatch_i[k].result_parity;
    end
  end

  // Steer each dispatch slot to its bank. A group belongs to one thread and takes consecutive
  // entries from the tail, so slot k lands on the bank k places after the tail's. The tail's
  // bank comes from flops, and the steering waits for neither the indices nor the valid bits.
  always_comb begin
    logic [ROB_BANK_W-1:0] bank;
    bank_write = '0;
    bank_valid = '0;
    bank = tail_bank_i[dispatch_i[0].thread];
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int b = 0; b < ROB_BANKS; b++) begin
        if (bank == ROB_BANK_W'(b)) begin
          bank_write[b] = slot_write[k];
          bank_valid[b] = dispatch_i[k].valid;
        end
      end
      bank = (bank == ROB_BANK_W'(ROB_BANKS - 1)) ? '0 : bank + 1'b1;
    end
  end

  // Form completion write data
  always_comb begin
    for (int p = 0; p < NUM_COMPLETE; p++) begin
      complete_result[p].complete = 1'b1;
      complete_result[p].refetch = 1'b0;
      complete_result[p].exc_valid = complete_i[p].exc_valid;
      complete_result[p].exc_cause = complete_i[p].exc_cause;
      complete_result[p].value = complete_i[p].value;
      complete_result_parity[p] = ^complete_result[p];
      complete_next_pc_parity[p] = ^complete_i[p].next_pc;
    end
  end

  // Update each entry
  for (genvar e = 0; e < ROB_ENTRIES; e++) begin : g_entry
    localparam int unsigned BANK = e % ROB_BANKS;
    logic [GROUP_WIDTH-1:0] dispatch_hit;
    logic [NUM_COMPLETE-1:0] complete_hit;
    logic refetch_hit;
    br_mask_t clear_bits;
    rob_entry_t dispatch_entry;
    logic dispatch_we;
    logic info_we;
    logic next_pc_we;
    logic result_we;
    rob_entry_t entry_d;
    rob_entry_t entry_q;
    logic valid_q;

    always_comb begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        dispatch_hit[k] = dispatch_i[k].valid && dispatch_i[k].rob_idx == ROB_IDX_W'(e);
      end
      for (int p = 0; p < NUM_COMPLETE; p++) begin
        complete_hit[p] = complete_i[p].valid && valid_q && complete_i[p].rob_idx == ROB_IDX_W'(e);
      end
      refetch_hit = refetch_i.valid && valid_q && refetch_i.thread == owner[e] &&
          refetch_i.rob_idx == ROB_IDX_W'(e);
      kill[e] = valid_q && is_killed(flush_i, owner[e], entry_q.info.br_mask) &&
          !(keep_i[owner[e]] && keep_idx_i[owner[e]] == ROB_IDX_W'(e));
      clear_bits = entry_q.info.br_mask & release_bits[owner[e]];

      // Take the bank's write where the registered next group marks this entry, or with a
      // single bank the slot that hits
      dispatch_entry = bank_write[BANK];
      dispatch_we = next_group_i[e] && bank_valid[BANK] && dispatch_i[0].thread == owner[e];
      if (ROB_BANKS == 1) begin
        dispatch_we = |dispatch_hit;
        for (int k = GROUP_WIDTH - 1; k >= 0; k--) begin
          if (dispatch_hit[k]) dispatch_entry = slot_write[k];
        end
      end

      entry_d = entry_q;
      info_we = 1'b0;
      next_pc_we = 1'b0;
      result_we = 1'b0;

      // Write dispatch data only into the entries that dispatch takes
      if (dispatch_we) begin
        info_we = 1'b1;
        next_pc_we = 1'b1;
        result_we = 1'b1;
        entry_d = dispatch_entry;
      end else if (valid_q) begin
        // Release checkpoints and keep the parity in step
        if (|clear_bits) begin
          info_we = 1'b1;
          entry_d.info.br_mask = entry_q.info.br_mask & ~clear_bits;
          entry_d.br_mask_parity = entry_q.br_mask_parity ^ (^clear_bits);
        end

        // Write completions
        for (int p = NUM_COMPLETE - 1; p >= 0; p--) begin
          if (complete_hit[p]) begin
            result_we = 1'b1;
            entry_d.result = complete_result[p];
            entry_d.result_parity = complete_result_parity[p];
            if (complete_i[p].next_pc_valid) begin
              next_pc_we = 1'b1;
              entry_d.next_pc = complete_i[p].next_pc;
              entry_d.next_pc_parity = complete_next_pc_parity[p];
            end else begin
              next_pc_we = 1'b0;
              entry_d.next_pc = entry_q.next_pc;
              entry_d.next_pc_parity = entry_q.next_pc_parity;
            end
          end
        end

        // Mark refetch on top of any completion
        if (|complete_hit) begin
          entry_d.result.refetch = entry_q.result.refetch | refetch_hit;
          entry_d.result_parity  = entry_d.result_parity ^ entry_d.result.refetch;
        end else if (refetch_hit && !entry_q.result.refetch) begin
          result_we = 1'b1;
          entry_d.result.refetch = 1'b1;
          entry_d.result_parity = ~entry_q.result_parity;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else if (dispatch_we) begin
        valid_q <= 1'b1;
      end else if (kill[e] || retire_clear_i[e]) begin
        valid_q <= 1'b0;
      end
    end

    // Entry payload is qualified by valid_q and needs no reset
    always_ff @(posedge clk_i) begin
      if (info_we) begin
        entry_q.info <= entry_d.info;
        entry_q.info_parity <= entry_d.info_parity;
        entry_q.br_mask_parity <= entry_d.br_mask_parity;
      end
      if (next_pc_we) begin
        entry_q.next_pc <= entry_d.next_pc;
        entry_q.next_pc_parity <= entry_d.next_pc_parity;
      end
      if (result_we) begin
        entry_q.result <= entry_d.result;
        entry_q.result_parity <= entry_d.result_parity;
      end
    end

    assign entries[e]        = entry_q;
    assign valid[e]          = valid_q;
    assign dispatch_write[e] = dispatch_we;
    assign info_write[e]     = info_we;
    assign next_pc_write[e]  = next_pc_we;
    assign result_write[e]   = result_we;
  end

  // Check the branch mask in place, because retirement does not read it
  always_comb begin
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      views[e].info           = entries[e].info.retire;
      views[e].info_parity    = entries[e].info_parity;
      views[e].br_mask_fail   = ^{entries[e].info.br_mask, entries[e].br_mask_parity};
      views[e].next_pc        = entries[e].next_pc;
      views[e].next_pc_parity = entries[e].next_pc_parity;
      views[e].result         = entries[e].result;
      views[e].result_parity  = entries[e].result_parity;
    end
  end

  // Find each thread's oldest killed entry, the one whose predecessor in the partition
  // survives. A branch kill removes the youngest entries of a partition, so the killed entries
  // run from there to the tail, and a search for that edge is much shorter than a count.
  always_comb begin
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (e == 0) begin
        kill_before[e] = parked ? kill[ROB_ENTRIES-1] : kill[ROB_ENTRIES/2-1];
      end else if (e == ROB_ENTRIES / 2) begin
        kill_before[e] = parked ? kill[e-1] : kill[ROB_ENTRIES-1];
      end else begin
        kill_before[e] = kill[e-1];
      end
    end

    // Reduce the edge to an index bit by bit, so each bit is one OR tree
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [ROB_ENTRIES-1:0] killed;
      logic [ROB_ENTRIES-1:0] edge_hit;
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        killed[e]   = kill[e] && owner[e] == t[0];
        edge_hit[e] = killed[e] && !kill_before[e];
      end
      killed_any_o[t]  = |killed;
      killed_edge_o[t] = |edge_hit;

      // Give the edge's bank too, which the tail's bank flops take
      killed_bank_o[t] = '0;
      for (int b = 1; b < ROB_BANKS; b++) begin
        logic [ROB_ENTRIES-1:0] in_bank;
        for (int e = 0; e < ROB_ENTRIES; e++) in_bank[e] = edge_hit[e] && e % ROB_BANKS == b;
        if (|in_bank) killed_bank_o[t] = killed_bank_o[t] | ROB_BANK_W'(b);
      end
      for (int b = 0; b < ROB_IDX_W; b++) begin
        logic [ROB_ENTRIES-1:0] with_bit;
        for (int e = 0; e < ROB_ENTRIES; e++) with_bit[e] = edge_hit[e] && ((e >> b) & 1) == 1;
        killed_first_o[t][b] = |with_bit;
      end
    end
  end

  // Read each port from its own bank only. An index outside the bank or past the array, as an
  // unused partition may give, reads nothing.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int p = 0; p < GROUP_WIDTH; p++) begin
        port_valid_o[t][p] = 1'b0;
        port_view_o[t][p]  = '0;
        for (int e = p % ROB_BANKS; e < ROB_ENTRIES; e += ROB_BANKS) begin
          if (port_idx_i[t][p] == ROB_IDX_W'(e)) begin
            port_valid_o[t][p] = port_valid_o[t][p] | (valid[e] && owner[e] == t[0]);
            port_view_o[t][p]  = port_view_o[t][p] | views[e];
          end
        end
      end
    end
  end

endmodule
