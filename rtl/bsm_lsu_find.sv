// Head access search

module bsm_lsu_find
  import bsm_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned IDX_W   = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [    ENTRIES-1:0]                waiting_i,
    input  logic [    ENTRIES-1:0]                thread_i,
    input  logic [    ENTRIES-1:0][ROB_IDX_W-1:0] rob_idx_i,
    input  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_head_i,
    output logic [NUM_THREADS-1:0]                found_o,
    output logic [NUM_THREADS-1:0][    IDX_W-1:0] idx_o
);

  logic [NUM_THREADS-1:0] found, found_q;
  logic [NUM_THREADS-1:0][IDX_W-1:0] found_idx, found_idx_q;

  // Find the waiting entry at the head of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      found[t] = 1'b0;
      found_idx[t] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (waiting_i[e] && thread_i[e] == t[0] && rob_idx_i[e] == rob_head_i[t]) begin
          found[t] = 1'b1;
          found_idx[t] = IDX_W'(e);
        end
      end
    end
  end

  // Register the result, which keeps the head pointer off the port path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= '0;
      found_idx_q <= '0;
    end else begin
      found_q <= found;
      found_idx_q <= found_idx;
    end
  end

  assign found_o = found_q;
  assign idx_o   = found_idx_q;

endmodule
