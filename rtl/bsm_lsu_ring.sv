// Queue partition ring

module bsm_lsu_ring
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
#(
    parameter int unsigned                              ENTRIES     = 16,
    parameter int unsigned                              IDX_W       = 4,
    parameter int unsigned                              CNT_W       = 5,
    parameter logic        [NUM_THREADS-1:0][IDX_W-1:0] RESET_BASE  = '0,
    parameter logic        [NUM_THREADS-1:0][CNT_W-1:0] RESET_SHARE = '0
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               cfg_change_i,
    input  logic [NUM_THREADS-1:0][      IDX_W-1:0]            base_i,
    input  logic [NUM_THREADS-1:0][      CNT_W-1:0]            share_i,
    input  logic [NUM_THREADS-1:0][      CNT_W-1:0]            alloc_count_i,
    input  logic [NUM_THREADS-1:0][    ENTRIES-1:0]            killed_i,
    input  logic [NUM_THREADS-1:0][      CNT_W-1:0]            step_i,
    input  logic [NUM_THREADS-1:0][      CNT_W-1:0]            removed_i,
    output logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][IDX_W-1:0] alloc_idx_o,
    output logic [NUM_THREADS-1:0][      IDX_W-1:0]            head_o,
    output logic [NUM_THREADS-1:0][      CNT_W-1:0]            count_o,
    output logic [NUM_THREADS-1:0][      CNT_W-1:0]            free_o
);

  logic [NUM_THREADS-1:0][IDX_W-1:0] head_q, head_d;
  logic [NUM_THREADS-1:0][CNT_W-1:0] count_q, count_d;
  logic [NUM_THREADS-1:0][CNT_W-1:0] free_q, free_d;
  logic [NUM_THREADS-1:0][ENTRIES-1:0] killed_q;
  logic [NUM_THREADS-1:0][  CNT_W-1:0] kill_count;
  logic [NUM_THREADS-1:0][  IDX_W-1:0] tail;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][IDX_W-1:0] alloc_idx_q, alloc_idx_d;

  function automatic logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][IDX_W-1:0] first_alloc_idx();
    logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][IDX_W-1:0] result;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        result[t][k] =
            IDX_W'(ring_wrap(int'(RESET_BASE[t]) + k, int'(RESET_BASE[t]), int'(RESET_SHARE[t])));
      end
    end
    return result;
  endfunction

  localparam logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][IDX_W-1:0] ResetAllocIdx = first_alloc_idx();

  function automatic logic [IDX_W-1:0] wrap(int unsigned index, logic [IDX_W-1:0] base,
                                            logic [CNT_W-1:0] share);
    return IDX_W'(ring_wrap(index, int'(base), int'(share)));
  endfunction

  // Count killed entries a cycle late to keep the kill off the timing path.
  // The free count then lags, and a flushed thread dispatches nothing in the next cycle.
  always_comb begin
    kill_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int t = 0; t < NUM_THREADS; t++) kill_count[t] = kill_count[t] + killed_q[t][e];
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      head_d[t]  = wrap(int'(head_q[t]) + int'(step_i[t]), base_i[t], share_i[t]);
      count_d[t] = count_q[t] + alloc_count_i[t] - kill_count[t] - removed_i[t];
      free_d[t]  = share_i[t] - count_q[t] - alloc_count_i[t];
    end

    // Restart the partitions on a configuration change
    if (cfg_change_i) begin
      head_d  = base_i;
      count_d = '0;
      free_d  = share_i;
    end

    // Compute next cycle's allocation indices, which dispatch uses at once.
    // The tail moves only with allocations and kills, because a removal at
    // the head steps the head and takes one off the count, so the indices
    // do not wait for this cycle's retirement or release.
    for (int t = 0; t < NUM_THREADS; t++) begin
      int offset;
      offset = int'(alloc_idx_q[t][0]) - int'(base_i[t]) + int'(alloc_count_i[t]) -
          int'(kill_count[t]);
      if (offset < 0) offset = offset + int'(share_i[t]);
      else if (offset >= int'(share_i[t])) offset = offset - int'(share_i[t]);
      tail[t] = cfg_change_i ? base_i[t] : IDX_W'(int'(base_i[t]) + offset);
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        alloc_idx_d[t][k] = wrap(int'(tail[t]) + k, base_i[t], share_i[t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= RESET_BASE;
      count_q     <= '0;
      free_q      <= RESET_SHARE;
      killed_q    <= '0;
      alloc_idx_q <= ResetAllocIdx;
    end else begin
      alloc_idx_q <= alloc_idx_d;
      head_q <= head_d;
      count_q <= count_d;
      free_q <= free_d;
      killed_q <= cfg_change_i ? '0 : killed_i;
    end
  end

  assign alloc_idx_o = alloc_idx_q;
  assign head_o = head_q;
  assign count_o = count_q;
  assign free_o = free_q;

endmodule
