// Load-wait predictor

module bsm_lsu_lwp
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       train_i,
    input  logic [LOAD_WAIT_IDX_W-1:0] train_idx_i,
    input  logic [LOAD_WAIT_IDX_W-1:0] lookup_idx_i,
    output logic                       wait_o
);

  logic [LOAD_WAIT_ENTRIES-1:0] table_q;
  logic [LOAD_WAIT_CLEAR_W-1:0] age_q;

  // Clear every entry now and then, so that a load that stopped aliasing runs free again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      age_q   <= '0;
    end else begin
      age_q <= age_q + 1'b1;
      if (age_q == '1) begin
        table_q <= '0;
      end else if (train_i) begin
        table_q[train_idx_i] <= 1'b1;
      end
    end
  end

  assign wait_o = table_q[lookup_idx_i];

endmodule
