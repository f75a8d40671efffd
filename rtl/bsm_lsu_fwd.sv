// Store-to-load forwarding search

module bsm_lsu_fwd
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      search_i,
    input  logic                                      thread_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [       XLEN-1:0]               addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [DMEM_STRB_W-1:0]               strb_i,
    input  logic      [ SQ_ENTRIES-1:0]               older_i,
    input  sq_entry_t [ SQ_ENTRIES-1:0]               sq_entry_i,
    input  logic      [NUM_THREADS-1:0][SQ_IDX_W-1:0] sq_head_i,
    output logic                                      forward_o,
    output logic                                      partial_o,
    output logic      [       XLEN-1:0]               forward_data_o,
    output logic      [ SQ_ENTRIES-1:0]               partial_mask_o,
    output logic      [ SQ_ENTRIES-1:0]               unknown_o
);

  logic [SQ_ENTRIES-1:0] overlap_d, overlap_q;
  logic [SQ_ENTRIES-1:0] cover_d, cover_q;
  logic [SQ_ENTRIES-1:0] unknown_d, unknown_q;
  logic [SQ_IDX_W-1:0] head_q;
  logic [SQ_ENTRIES-1:0] upper;
  logic [SQ_ENTRIES-1:0] lower;
  logic youngest_valid;
  logic [SQ_IDX_W-1:0] youngest;

  // Compare the load against every older store
  always_comb begin
    for (int s = 0; s < SQ_ENTRIES; s++) begin
      logic same_dword;
      logic [DMEM_STRB_W-1:0] common;
      same_dword = sq_entry_i[s].addr[XLEN-1:LANE_OFS_W] == addr_i[XLEN-1:LANE_OFS_W];
      common = sq_entry_i[s].strb & strb_i;
      overlap_d[s] = search_i && older_i[s] && sq_entry_i[s].valid && sq_entry_i[s].addr_valid &&
          same_dword && common != '0;
      cover_d[s] = overlap_d[s] && common == strb_i;
      unknown_d[s] = search_i && older_i[s] && sq_entry_i[s].valid && !sq_entry_i[s].addr_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overlap_q <= '0;
      cover_q <= '0;
      unknown_q <= '0;
      head_q <= '0;
    end else begin
      overlap_q <= overlap_d;
      cover_q <= cover_d;
      unknown_q <= unknown_d;
      head_q <= sq_head_i[thread_i];
    end
  end

  function automatic logic [SQ_IDX_W-1:0] last_set(logic [SQ_ENTRIES-1:0] bits);
    logic [SQ_IDX_W-1:0] index;
    index = '0;
    for (int s = 0; s < SQ_ENTRIES; s++) begin
      if (bits[s]) index = SQ_IDX_W'(s);
    end
    return index;
  endfunction

  // Find the youngest overlapping store. Entries below the head wrapped
  // around the partition, so they are younger than those at or above it.
  always_comb begin
    for (int s = 0; s < SQ_ENTRIES; s++) begin
      upper[s] = overlap_q[s] && SQ_IDX_W'(s) >= head_q;
      lower[s] = overlap_q[s] && SQ_IDX_W'(s) < head_q;
    end
    youngest_valid = |upper || |lower;
    youngest = |lower ? last_set(lower) : last_set(upper);
  end

  assign forward_o = youngest_valid && cover_q[youngest];
  assign partial_o = youngest_valid && !cover_q[youngest];
  assign forward_data_o = sq_entry_i[youngest].data;
  assign unknown_o = unknown_q;

  always_comb begin
    partial_mask_o = '0;
    if (partial_o) partial_mask_o[youngest] = 1'b1;
  end

endmodule
