// Head operations, pair checks and the store release gate

module bsm_lsu_pair
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      redundant_i,
    input  logic                                      cfg_change_i,
    input  flush_t    [NUM_THREADS-1:0]               flush_i,
    input  logic      [NUM_THREADS-1:0][    XLEN-1:0] arch_pc_i,
    input  logic      [NUM_THREADS-1:0]               sq_drained_i,
    input  logic                                      head_words_agree_i,
    input  logic      [NUM_THREADS-1:0]               lq_head_valid_i,
    input  logic      [NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_head_idx_i,
    input  lq_entry_t [NUM_THREADS-1:0]               lq_head_i,
    input  logic      [NUM_THREADS-1:0]               sq_device_valid_i,
    input  logic      [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_device_idx_i,
    input  sq_entry_t [NUM_THREADS-1:0]               sq_device_i,
    input  logic                                      resv_valid_i,
    input  logic      [    DWORD_W-1:0]               resv_dword_i,
    input  logic      [NUM_THREADS-1:0]               release_valid_i,
    input  sq_entry_t [NUM_THREADS-1:0]               release_entry_i,
    input  logic      [NUM_THREADS-1:0]               store_release_allow_i,
    input  err_t                                      wb_err_i,
    output logic      [NUM_THREADS-1:0]               head_ready_o,
    output logic                                      head_thread_o,
    output logic                                      head_is_sq_o,
    output logic                                      sc_fail_o,
    output logic      [NUM_THREADS-1:0]               release_ready_o,
    output logic      [NUM_THREADS-1:0]               pair_wait_o,
    output err_t                                      err_o
);

  logic [NUM_THREADS-1:0] present;
  logic [NUM_THREADS-1:0] pc_ok;
  logic pair_match;
  logic sc_uncovered;
  logic [NUM_THREADS-1:0] pc_ok_q;
  logic pair_match_q;
  logic sc_uncovered_q;
  logic [NUM_THREADS-1:0] lq_valid_q;
  logic [NUM_THREADS-1:0] sq_valid_q;
  logic [NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_idx_q;
  logic [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_idx_q;
  logic [NUM_THREADS-1:0] checked;
  logic pair_go;
  logic pair_flushed;
  logic pair_mismatch;
  logic release_match;
  logic release_mismatch;
  logic pair_fault_q;
  logic release_fault_q;
  logic [NUM_THREADS-1:0] pair_wait_q;
  err_t own_err_q, own_err_d;

  // Check each head access against the architectural PC
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      present[t] = lq_head_valid_i[t] || sq_device_valid_i[t];
      pc_ok[t] = lq_head_valid_i[t] ? lq_head_i[t].pc == arch_pc_i[t] :
          sq_device_i[t].pc == arch_pc_i[t];
    end
  end

  // Compare the operands of the two copies
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t first;
    lq_entry_t second;
    // verilator lint_on UNUSEDSIGNAL
    logic [XLEN-1:0] store_mask;
    first = lq_head_i[0];
    second = lq_head_i[1];
    store_mask = strb_bits(sq_device_i[0].strb);
    if (lq_head_valid_i[0] != lq_head_valid_i[1]) begin
      pair_match = 1'b0;
    end else if (lq_head_valid_i[0]) begin
      pair_match = first.addr == second.addr && first.size == second.size &&
          first.strb == second.strb && first.is_amo == second.is_amo &&
          first.device == second.device;
      if (first.is_amo) begin
        pair_match = pair_match && first.amo_op == second.amo_op &&
            (first.amo_op == AMO_LR ||
             (first.wdata & strb_bits(first.strb)) == (second.wdata & strb_bits(second.strb)));
      end else begin
        pair_match = pair_match && first.is_unsigned == second.is_unsigned;
      end
    end else begin
      pair_match = sq_device_i[0].addr == sq_device_i[1].addr &&
          sq_device_i[0].size == sq_device_i[1].size &&
          sq_device_i[0].strb == sq_device_i[1].strb &&
          (sq_device_i[0].data & store_mask) == (sq_device_i[1].data & store_mask);
    end

    // The pair's reservation is thread 0's, so an SC that thread 0 no longer
    // covers fails in both copies without a request
    sc_uncovered = lq_head_valid_i[0] && first.is_amo && first.amo_op == AMO_SC &&
        !(resv_valid_i && resv_dword_i == first.addr[XLEN-1:LANE_OFS_W]);
  end

  // Register the checks to keep the comparators off the port path. An access
  // that waits at the head does not change, and the architectural PC moves off
  // it only through a flush that also kills it, so a check one cycle old holds
  // as long as the head indices stay the same.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_ok_q <= '0;
      pair_match_q <= 1'b0;
      sc_uncovered_q <= 1'b0;
      lq_valid_q <= '0;
      sq_valid_q <= '0;
      lq_idx_q <= '0;
      sq_idx_q <= '0;
    end else begin
      pc_ok_q <= pc_ok;
      pair_match_q <= pair_match;
      sc_uncovered_q <= sc_uncovered;
      lq_valid_q <= lq_head_valid_i;
      sq_valid_q <= sq_device_valid_i;
      lq_idx_q <= lq_head_idx_i;
      sq_idx_q <= sq_device_idx_i;
    end
  end

  // Tell the reorder buffer which copies hold a pair operation at the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_wait_q <= '0;
    end else begin
      pair_wait_q <= present & {NUM_THREADS{redundant_i}};
    end
  end

  assign pair_wait_o = pair_wait_q;

  // Drop the pair checks of a cycle whose flush removes a copy. What they
  // compared is gone, and a fault latched then would hold the refetched pair
  // for ever.
  assign pair_flushed = cfg_change_i || flush_i[0].kill_all || flush_i[1].kill_all;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      checked[t] = present[t] && pc_ok_q[t] && lq_head_valid_i[t] == lq_valid_q[t] &&
          sq_device_valid_i[t] == sq_valid_q[t] && lq_head_idx_i[t] == lq_idx_q[t] &&
          sq_device_idx_i[t] == sq_idx_q[t];
    end
    // Hold the pair until the reorder buffer has found its two words equal,
    // because the operands compared here leave out fields such as the destination
    pair_go = redundant_i && head_words_agree_i && &checked && !pair_fault_q;
    pair_mismatch = pair_go && !pair_match_q && !pair_flushed;
  end

  // Choose the head access that may take the port
  always_comb begin
    head_ready_o  = '0;
    head_thread_o = 1'b0;
    head_is_sq_o  = 1'b0;
    sc_fail_o     = 1'b0;
    if (redundant_i) begin
      sc_fail_o = pair_go && pair_match_q && sc_uncovered_q && !pair_flushed;
      head_ready_o[0] = pair_go && pair_match_q && !sc_uncovered_q && &sq_drained_i;
      head_is_sq_o = !lq_head_valid_i[0];
    end else begin
      for (int t = NUM_THREADS - 1; t >= 0; t--) begin
        head_ready_o[t] = checked[t] && sq_drained_i[t];
        if (head_ready_o[t]) begin
          head_thread_o = t[0];
          head_is_sq_o  = !lq_head_valid_i[t];
        end
      end
    end
  end

  // Release the committed stores, in redundant mode only agreeing pairs of thread 0
  always_comb begin
    logic [XLEN-1:0] mask;
    mask = strb_bits(release_entry_i[0].strb);
    release_match = release_entry_i[0].addr == release_entry_i[1].addr &&
        release_entry_i[0].size == release_entry_i[1].size &&
        release_entry_i[0].strb == release_entry_i[1].strb &&
        (release_entry_i[0].data & mask) == (release_entry_i[1].data & mask);
    release_mismatch = redundant_i && &release_valid_i && !release_match && !release_fault_q;
    if (redundant_i) begin
      release_ready_o[0] = &release_valid_i && release_match && !release_fault_q &&
          store_release_allow_i[0];
      release_ready_o[1] = 1'b0;
    end else begin
      release_ready_o = release_valid_i & store_release_allow_i;
    end
  end

  // Hold a pair fault until a flush answers it, and a release fault until reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_fault_q <= 1'b0;
      release_fault_q <= 1'b0;
    end else begin
      if (pair_flushed) pair_fault_q <= 1'b0;
      else if (pair_mismatch) pair_fault_q <= 1'b1;
      if (release_mismatch) release_fault_q <= 1'b1;
    end
  end

  // Report a fault, after any store error report of the same cycle
  always_comb begin
    own_err_d = own_err_q;
    if (own_err_q.valid && !wb_err_i.valid) own_err_d.valid = 1'b0;
    if (pair_mismatch && !(own_err_q.valid && own_err_q.kind == ERR_STORE_RELEASE)) begin
      own_err_d.valid = 1'b1;
      own_err_d.kind = ERR_DIVERGENCE;
      own_err_d.thread = 1'b0;
      own_err_d.syndrome = lq_head_valid_i[0] ? lq_head_i[0].addr[SYNDROME_W-1:0] :
          sq_device_i[0].addr[SYNDROME_W-1:0];
    end
    if (release_mismatch) begin
      own_err_d.valid = 1'b1;
      own_err_d.kind = ERR_STORE_RELEASE;
      own_err_d.thread = 1'b0;
      own_err_d.syndrome = release_entry_i[0].addr[SYNDROME_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_err_q <= '0;
    end else begin
      own_err_q <= own_err_d;
    end
  end

  assign err_o = wb_err_i.valid ? wb_err_i : own_err_q;

endmodule
