// Issue-queue entry allocation

module bsm_iq_alloc
  import bsm_pkg::*;
(
    input  logic [ IQ_ENTRIES-1:0]                 free_i,
    input  logic [GROUP_WIDTH-1:0]                 request_i,
    output logic [GROUP_WIDTH-1:0][IQ_ENTRIES-1:0] grant_o
);

  localparam int unsigned RANK_W = $clog2(GROUP_WIDTH + 1);

  typedef logic [RANK_W-1:0] rank_t;

  rank_t [ IQ_ENTRIES-1:0] free_upto;
  rank_t [ IQ_ENTRIES-1:0] free_below;
  rank_t [GROUP_WIDTH-1:0] slot_rank;

  function automatic rank_t saturating_add(rank_t a, rank_t b);
    logic [RANK_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (RANK_W + 1)'(GROUP_WIDTH)) ? rank_t'(GROUP_WIDTH) : rank_t'(sum);
  endfunction

  // Count free entries below each entry, saturating at the group width. A
  // prefix of counts keeps the path logarithmic where a chain of lowest-bit
  // picks would ripple through every entry once per slot.
  always_comb begin
    for (int entry = 0; entry < IQ_ENTRIES; entry++) free_upto[entry] = rank_t'(free_i[entry]);
    for (int span = 1; span < IQ_ENTRIES; span = 2 * span) begin
      for (int entry = IQ_ENTRIES - 1; entry >= span; entry--) begin
        free_upto[entry] = saturating_add(free_upto[entry], free_upto[entry-span]);
      end
    end
    free_below[0] = '0;
    for (int entry = 1; entry < IQ_ENTRIES; entry++) free_below[entry] = free_upto[entry-1];
  end

  // Rank each valid write among the writes of lower slots
  always_comb begin
    rank_t rank;
    rank = '0;
    for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
      slot_rank[slot] = rank;
      rank = rank + rank_t'(request_i[slot]);
    end
  end

  // Give the write of rank k the free entry with k free entries below it
  always_comb begin
    for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
      for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
        grant_o[slot][entry] = request_i[slot] && free_i[entry] &&
            free_below[entry] == slot_rank[slot];
      end
    end
  end

endmodule
