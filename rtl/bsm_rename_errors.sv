// Rename error report

module bsm_rename_errors
  import bsm_pkg::*;
  import bsm_rename_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  rn2_slot_t     [GROUP_WIDTH-1:0]                              rn2_slot_i,
    input  logic          [GROUP_WIDTH-1:0]                              rn2_live_i,
    input  logic                                                         rn2_thread_i,
    input  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][AREG_W-1:0] rn2_areg_i,
    input  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_fix_i,
    input  logic          [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_bad_i,
    input  lookup_flags_t [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_flags_i,
    input  retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             retire_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             free_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             free_alloc_err_i,
    input  logic          [NUM_THREADS-1:0]                              free_ptr_err_i,
    input  err_t                                                         rebuild_err_i,
    output err_t                                                         err_o
);

  localparam int unsigned NUM_CANDIDATES = GROUP_WIDTH * (NUM_LOOKUPS + 1) + NUM_THREADS * GROUP_WIDTH;
  localparam int unsigned NUM_SEVERITIES = 6;

  // Reports of the last rename 2 group and retirement, registered
  logic          [   GROUP_WIDTH-1:0]                              ds_live_q;
  logic                                                            ds_thread_q;
  logic          [   GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][AREG_W-1:0] ds_areg_q;
  logic          [   GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             ds_fix_q;
  logic          [   GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             ds_bad_q;
  lookup_flags_t [   GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             ds_flags_q;
  logic          [   GROUP_WIDTH-1:0][     PREG_W-1:0]             ds_prd_q;
  logic          [   GROUP_WIDTH-1:0]                              ds_entry_err_q;
  logic          [   GROUP_WIDTH-1:0]                              ds_ptr_err_q;
  logic          [   GROUP_WIDTH-1:0]                              ds_alloc_err_q;
  logic          [   NUM_THREADS-1:0][GROUP_WIDTH-1:0]             free_q;
  logic          [   NUM_THREADS-1:0][GROUP_WIDTH-1:0]             free_alloc_err_q;
  logic          [   NUM_THREADS-1:0]                              free_ptr_err_q;
  logic          [   NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] free_prd_q;
  err_t                                                            rebuild_err_q;

  // Corrected entries of the group before, kept with a zero bit for x0
  logic          [     NUM_AREGS-1:0]                              fixed;
  logic          [     NUM_AREGS-1:0]                              last_fixed_q;
  logic                                                            last_fixed_thread_q;
  err_t          [NUM_CANDIDATES-1:0]                              candidates;
  err_t                                                            err_d;
  err_t                                                            err_q;

  function automatic int unsigned severity(err_kind_e kind);
    case (kind)
      ERR_MAP_COMMITTED:   return 5;
      ERR_MAP_SPECULATIVE: return 4;
      ERR_FREELIST:        return 3;
      ERR_ALLOCATION:      return 2;
      ERR_MAP_CORRECTED:   return 1;
      default:             return 0;
    endcase
  endfunction

  // Register every input of the selection, which keeps the map lookup and
  // the severity pick in separate cycles. The report is one cycle later, but
  // dispatch still stops at the held micro-op in the cycle after rename 2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_live_q        <= '0;
      ds_thread_q      <= 1'b0;
      ds_areg_q        <= '0;
      ds_fix_q         <= '0;
      ds_bad_q         <= '0;
      ds_flags_q       <= '0;
      ds_prd_q         <= '0;
      ds_entry_err_q   <= '0;
      ds_ptr_err_q     <= '0;
      ds_alloc_err_q   <= '0;
      free_q           <= '0;
      free_alloc_err_q <= '0;
      free_ptr_err_q   <= '0;
      free_prd_q       <= '0;
      rebuild_err_q    <= '0;
    end else begin
      ds_live_q   <= rn2_live_i;
      ds_thread_q <= rn2_thread_i;
      ds_areg_q   <= rn2_areg_i;
      ds_fix_q    <= rn2_fix_i;
      ds_bad_q    <= rn2_bad_i;
      ds_flags_q  <= rn2_flags_i;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        ds_prd_q[k]       <= rn2_slot_i[k].prd;
        ds_entry_err_q[k] <= rn2_slot_i[k].entry_err;
        ds_ptr_err_q[k]   <= rn2_slot_i[k].ptr_err;
        ds_alloc_err_q[k] <= rn2_slot_i[k].alloc_err;
      end
      free_q           <= free_i;
      free_alloc_err_q <= free_alloc_err_i;
      free_ptr_err_q   <= free_ptr_err_i;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < GROUP_WIDTH; k++) free_prd_q[t][k] <= retire_i[t][k].old_prd;
      end
      rebuild_err_q <= rebuild_err_i;
    end
  end

  // Collect corrected entries so that the next group, which read them before
  // the write-back, does not count the same upset again
  always_comb begin
    fixed = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        if (ds_live_q[k] && ds_fix_q[k][l] && ds_areg_q[k][l] != '0) begin
          fixed[ds_areg_q[k][l]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_fixed_q <= '0;
      last_fixed_thread_q <= 1'b0;
    end else begin
      last_fixed_q <= fixed;
      last_fixed_thread_q <= ds_thread_q;
    end
  end

  // Build the candidates in report order
  always_comb begin
    err_t candidate;
    int   n;

    n = 0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        candidate = '0;
        candidate.thread = ds_thread_q;
        candidate.syndrome[SYN_AREG+:AREG_W] = ds_areg_q[k][l];
        candidate.syndrome[SYN_FLAGS+:LOOKUP_FLAGS_W] = ds_flags_q[k][l];
        candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
        candidate.syndrome[SYN_LOOKUP+:LOOKUP_W] = LOOKUP_W'(l);
        if (ds_live_q[k] && ds_bad_q[k][l]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_MAP_SPECULATIVE;
        end else if (ds_live_q[k] && ds_fix_q[k][l] && !(last_fixed_thread_q == ds_thread_q
                     && last_fixed_q[ds_areg_q[k][l]])) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_MAP_CORRECTED;
        end
        candidates[n] = candidate;
        n++;
      end

      candidate = '0;
      candidate.thread = ds_thread_q;
      candidate.syndrome[SYN_PREG+:PREG_W] = ds_prd_q[k];
      candidate.syndrome[SYN_ENTRY_PARITY] = ds_entry_err_q[k];
      candidate.syndrome[SYN_PTR_PARITY] = ds_ptr_err_q[k];
      candidate.syndrome[SYN_ALLOC] = ds_alloc_err_q[k];
      candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
      if (ds_live_q[k] && (ds_entry_err_q[k] || ds_ptr_err_q[k])) begin
        candidate.valid = 1'b1;
        candidate.kind  = ERR_FREELIST;
      end else if (ds_live_q[k] && ds_alloc_err_q[k]) begin
        candidate.valid = 1'b1;
        candidate.kind  = ERR_ALLOCATION;
      end
      candidates[n] = candidate;
      n++;
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        candidate = '0;
        candidate.thread = t[0];
        candidate.syndrome[SYN_PREG+:PREG_W] = free_prd_q[t][k];
        candidate.syndrome[SYN_PTR_PARITY] = free_ptr_err_q[t];
        candidate.syndrome[SYN_ALLOC] = free_alloc_err_q[t][k];
        candidate.syndrome[SYN_AT_FREE] = 1'b1;
        candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
        if (free_q[t][k] && free_ptr_err_q[t]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_FREELIST;
        end else if (free_alloc_err_q[t][k]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_ALLOCATION;
        end
        candidates[n] = candidate;
        n++;
      end
    end
  end

  // Take the first candidate of each severity, then the most severe one. The
  // levels are searched side by side, so no chain of severity compares
  // follows the candidates.
  always_comb begin
    logic [NUM_SEVERITIES-1:0] found;
    err_t [NUM_SEVERITIES-1:0] first;
    logic                      seen;

    for (int level = 1; level < NUM_SEVERITIES; level++) begin
      seen = 1'b0;
      first[level] = '0;
      for (int i = 0; i < NUM_CANDIDATES; i++) begin
        if (!seen && candidates[i].valid && severity(candidates[i].kind) == level) begin
          first[level] = candidates[i];
        end
        seen = seen || (candidates[i].valid && severity(candidates[i].kind) == level);
      end
      found[level] = seen;
    end
    found[0] = 1'b0;
    first[0] = '0;

    err_d = '0;
    for (int level = 1; level < NUM_SEVERITIES; level++) begin
      if (found[level]) err_d = first[level];
    end
  end

  // Report the rebuild engine's errors ahead of the pipeline's
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (rebuild_err_q.valid) begin
      err_q <= rebuild_err_q;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

endmodule
