// Throughput window counters

module bsm_window_monitor
  import bsm_pkg::*;
  import bsm_loss_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        window_open_i,
    input commit_trace_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] commit_trace_i,
    input logic          [NUM_THREADS-1:0][       63:0] fetch_requests_i,
    input logic          [NUM_THREADS-1:0][       63:0] fetch_responses_i,
    input logic          [NUM_THREADS-1:0][       63:0] data_requests_i,
    input var longint unsigned                          loss_counts_i  [NUM_THREADS][NUM_COUNTS]
);

  longint unsigned cycles;
  longint unsigned retired[NUM_THREADS];
  longint unsigned widths[NUM_THREADS][GROUP_WIDTH+1];
  longint unsigned both_idle;
  logic [NUM_THREADS-1:0][63:0] fetch_requests_start;
  logic [NUM_THREADS-1:0][63:0] fetch_responses_start;
  logic [NUM_THREADS-1:0][63:0] data_requests_start;
  logic [NUM_THREADS-1:0][63:0] fetch_requests_end;
  logic [NUM_THREADS-1:0][63:0] fetch_responses_end;
  logic [NUM_THREADS-1:0][63:0] data_requests_end;
  longint unsigned loss_start[NUM_THREADS][NUM_COUNTS];
  longint unsigned loss_end[NUM_THREADS][NUM_COUNTS];
  logic was_open;
  logic closed;

  initial begin
    cycles = 0;
    both_idle = 0;
    was_open = 1'b0;
    closed = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      retired[t] = 0;
      for (int w = 0; w <= GROUP_WIDTH; w++) widths[t][w] = 0;
    end
  end

  // Count the cycles and retirements of the window
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (window_open_i && !was_open) begin
        fetch_requests_start  = fetch_requests_i;
        fetch_responses_start = fetch_responses_i;
        data_requests_start   = data_requests_i;
        loss_start            = loss_counts_i;
      end
      if (!window_open_i && was_open) begin
        fetch_requests_end  = fetch_requests_i;
        fetch_responses_end = fetch_responses_i;
        data_requests_end   = data_requests_i;
        loss_end            = loss_counts_i;
        closed = 1'b1;
      end
      if (window_open_i) begin
        int total;
        total = 0;
        cycles++;
        for (int t = 0; t < NUM_THREADS; t++) begin
          int width;
          width = 0;
          for (int k = 0; k < GROUP_WIDTH; k++) begin
            if (commit_trace_i[t][k].valid === 1'b1) width++;
          end
          retired[t] += longint'(width);
          widths[t][width]++;
          total += width;
        end
        if (total == 0) both_idle++;
      end
      was_open = window_open_i;
    end
  end

  function automatic real ratio(longint unsigned numerator, longint unsigned denominator);
    if (denominator == 0) return 0.0;
    return real'(numerator) / real'(denominator);
  endfunction

  // Print the window figures, returns the number of failed checks
  function automatic int unsigned report(logic required);
    if (!closed) begin
      if (required) $display("CHECK FAILED: the throughput window never closed");
      return required ? 1 : 0;
    end
    $display("window: %0d cycles, %0d retired, IPC %0.3f", cycles, retired[0] + retired[1],
             ratio(retired[0] + retired[1], cycles));
    for (int t = 0; t < NUM_THREADS; t++) begin
      $display("window hart %0d: %0d retired, IPC %0.3f, cycles retiring 0/1/2/3: %0d %0d %0d %0d",
               t, retired[t], ratio(retired[t], cycles), widths[t][0], widths[t][1], widths[t][2],
               widths[t][3]);
      $display("window hart %0d: fetch %0d requests, %0d responses; data %0d requests", t,
               fetch_requests_end[t] - fetch_requests_start[t],
               fetch_responses_end[t] - fetch_responses_start[t],
               data_requests_end[t] - data_requests_start[t]);
    end
    $display("window: %0d cycles with no retirement of either hart", both_idle);
    for (int c = 0; c < NUM_COUNTS; c++) begin
      $display("window loss: %0d %0d %s", loss_end[0][c] - loss_start[0][c],
               loss_end[1][c] - loss_start[1][c], count_name(c));
    end
    return 0;
  endfunction

endmodule
