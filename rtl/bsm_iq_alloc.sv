// Issue-queue entry allocation

module bsm_iq_alloc
  import bsm_pkg::*;
(
    input  logic [ IQ_ENTRIES-1:0]                 free_i,
    input  logic [GROUP_WIDTH-1:0]                 request_i,
    output logic [GROUP_WIDTH-1:0][IQ_ENTRIES-1:0] grant_o
);

  // Pick the lowest free entry for each valid write, in slot order
  always_comb begin
    logic [IQ_ENTRIES-1:0] remaining;
    logic [IQ_ENTRIES-1:0] pick;
    remaining = free_i;
    for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
      pick = remaining & (~remaining + IQ_ENTRIES'(1));
      grant_o[slot] = request_i[slot] ? pick : '0;
      remaining = remaining & ~grant_o[slot];
    end
  end

endmodule
