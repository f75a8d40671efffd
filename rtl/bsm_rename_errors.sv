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

  // Corrected entries of the last group, kept with a zero bit for x0
  logic [NUM_AREGS-1:0] fixed;
  logic [NUM_AREGS-1:0] ds_fixed_q;
  logic                 ds_fixed_thread_q;
  err_t                 err_d;
  err_t                 err_q;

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

  // Collect corrected entries so that the next group, which read them before
  // the write-back, does not count the same upset again
  always_comb begin
    fixed = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        if (rn2_live_i[k] && rn2_fix_i[k][l] && rn2_areg_i[k][l] != '0) begin
          fixed[rn2_areg_i[k][l]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_fixed_q <= '0;
      ds_fixed_thread_q <= 1'b0;
    end else begin
      ds_fixed_q <= fixed;
      ds_fixed_thread_q <= rn2_thread_i;
    end
  end

  // Choose the most severe error of the cycle
  always_comb begin
    err_t candidate;

    err_d = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        candidate = '0;
        candidate.thread = rn2_thread_i;
        candidate.syndrome[SYN_AREG+:AREG_W] = rn2_areg_i[k][l];
        candidate.syndrome[SYN_FLAGS+:LOOKUP_FLAGS_W] = rn2_flags_i[k][l];
        candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
        candidate.syndrome[SYN_LOOKUP+:LOOKUP_W] = LOOKUP_W'(l);
        if (rn2_live_i[k] && rn2_bad_i[k][l]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_MAP_SPECULATIVE;
        end else if (rn2_live_i[k] && rn2_fix_i[k][l] && !(ds_fixed_thread_q == rn2_thread_i
                     && ds_fixed_q[rn2_areg_i[k][l]])) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_MAP_CORRECTED;
        end
        if (severity(candidate.kind) > severity(err_d.kind)) err_d = candidate;
      end

      candidate = '0;
      candidate.thread = rn2_thread_i;
      candidate.syndrome[SYN_PREG+:PREG_W] = rn2_slot_i[k].prd;
      candidate.syndrome[SYN_ENTRY_PARITY] = rn2_slot_i[k].entry_err;
      candidate.syndrome[SYN_PTR_PARITY] = rn2_slot_i[k].ptr_err;
      candidate.syndrome[SYN_ALLOC] = rn2_slot_i[k].alloc_err;
      candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
      if (rn2_live_i[k] && (rn2_slot_i[k].entry_err || rn2_slot_i[k].ptr_err)) begin
        candidate.valid = 1'b1;
        candidate.kind  = ERR_FREELIST;
      end else if (rn2_live_i[k] && rn2_slot_i[k].alloc_err) begin
        candidate.valid = 1'b1;
        candidate.kind  = ERR_ALLOCATION;
      end
      if (severity(candidate.kind) > severity(err_d.kind)) err_d = candidate;
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        candidate = '0;
        candidate.thread = t[0];
        candidate.syndrome[SYN_PREG+:PREG_W] = retire_i[t][k].old_prd;
        candidate.syndrome[SYN_PTR_PARITY] = free_ptr_err_i[t];
        candidate.syndrome[SYN_ALLOC] = free_alloc_err_i[t][k];
        candidate.syndrome[SYN_AT_FREE] = 1'b1;
        candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
        if (free_i[t][k] && free_ptr_err_i[t]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_FREELIST;
        end else if (free_alloc_err_i[t][k]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_ALLOCATION;
        end
        if (severity(candidate.kind) > severity(err_d.kind)) err_d = candidate;
      end
    end
  end

  // Report the rebuild engine's errors ahead of the pipeline's
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (rebuild_err_i.valid) begin
      err_q <= rebuild_err_i;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

endmodule
