// Retirement watchdog

module bsm_redundancy_watchdog
  import bsm_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [ WATCHDOG_W-1:0] limit_i,
    input  logic                   enable_i,
    input  logic                   clear_i,
    input  logic [NUM_THREADS-1:0] has_work_i,
    input  logic [NUM_THREADS-1:0] wfi_wait_i,
    input  logic [NUM_THREADS-1:0] retired_i,
    output logic [NUM_THREADS-1:0] expire_o
);

  logic [NUM_THREADS-1:0][WATCHDOG_W-1:0] count_q;
  logic [NUM_THREADS-1:0][WATCHDOG_W-1:0] count_d;
  logic [NUM_THREADS-1:0] counting;

  // Count stalled cycles per thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      counting[t] = enable_i && has_work_i[t] && !retired_i[t] && !wfi_wait_i[t];
      expire_o[t] = counting[t] && (limit_i != '0) && ((count_q[t] + WATCHDOG_W'(1)) >= limit_i);
      if (clear_i || retired_i[t] || !has_work_i[t] || expire_o[t]) count_d[t] = '0;
      else if (counting[t]) count_d[t] = count_q[t] + WATCHDOG_W'(1);
      else count_d[t] = count_q[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_d;
  end

endmodule
