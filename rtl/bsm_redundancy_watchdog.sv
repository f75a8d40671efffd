// Retirement watchdog

module bsm_redundancy_watchdog
  import bsm_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [ WATCHDOG_W-1:0] limit_i,
    input  logic                   enable_i,
    input  logic                   redundant_i,
    input  logic                   clear_i,
    input  logic [NUM_THREADS-1:0] has_work_i,
    input  logic [NUM_THREADS-1:0] wfi_wait_i,
    input  logic [NUM_THREADS-1:0] retired_i,
    output logic [NUM_THREADS-1:0] expire_o
);

  logic [NUM_THREADS-1:0][WATCHDOG_W-1:0] count_next_q;
  logic [NUM_THREADS-1:0][WATCHDOG_W-1:0] count_next_d;
  logic [NUM_THREADS-1:0] counting;
  logic [NUM_THREADS-1:0] work;
  logic [NUM_THREADS-1:0] retired;
  logic [NUM_THREADS-1:0] waiting;

  // Count a redundant pair as one thread on counter 0
  //
  // The pair waits in wfi only when both copies do, so a copy that never
  // reaches its wfi still expires.
  always_comb begin
    work = has_work_i;
    retired = retired_i;
    waiting = wfi_wait_i;
    if (redundant_i) begin
      work = '0;
      retired = '0;
      waiting = '0;
      work[0] = |has_work_i;
      retired[0] = |retired_i;
      waiting[0] = &wfi_wait_i;
    end
  end

  // Count stalled cycles per thread. The register holds the count plus one
  // (modulo the width), so the expiry test needs no adder.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      counting[t] = enable_i && work[t] && !retired[t] && !waiting[t];
      expire_o[t] = counting[t] && (limit_i != '0) && (count_next_q[t] >= limit_i);
      if (clear_i || retired[t] || !work[t] || expire_o[t]) count_next_d[t] = WATCHDOG_W'(1);
      else if (counting[t]) count_next_d[t] = count_next_q[t] + WATCHDOG_W'(1);
      else count_next_d[t] = count_next_q[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) count_next_q[t] <= WATCHDOG_W'(1);
    end else begin
      count_next_q <= count_next_d;
    end
  end

endmodule
