// Fetch target queue of one thread

module bsm_fetch_ftq
  import bsm_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned NUM_READ = 3
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic                                cut_valid_i,
    input  logic [FTQ_IDX_W-1:0]                cut_idx_i,
    input  logic                                alloc_valid_i,
    input  logic                                alloc_requested_i,
    input  logic [    WIDTH-1:0]                alloc_data_i,
    output logic [FTQ_IDX_W-1:0]                alloc_idx_o,
    input  logic                                request_i,
    output logic                                request_valid_o,
    output logic [FTQ_IDX_W-1:0]                request_idx_o,
    output logic [    WIDTH-1:0]                request_data_o,
    input  logic                                retire_valid_i,
    input  logic [FTQ_IDX_W-1:0]                retire_idx_i,
    output logic [  FTQ_IDX_W:0]                count_o,
    output logic [          1:0]                room_next_o,
    input  logic [ NUM_READ-1:0]                read_load_i,
    input  logic [ NUM_READ-1:0][FTQ_IDX_W-1:0] read_idx_i,
    output logic [ NUM_READ-1:0][    WIDTH-1:0] read_data_o
);

  // Pointers carry one wrap bit above the index. Blocks from the head up to
  // the request pointer have been requested, the rest wait for the request
  // stage.
  logic [FTQ_IDX_W:0] head_q;
  logic [FTQ_IDX_W:0] request_q;
  logic [FTQ_IDX_W:0] tail_q;
  logic [FTQ_IDX_W:0] head_d;
  logic [FTQ_IDX_W:0] request_d;
  logic [FTQ_IDX_W:0] tail_d;
  logic [FTQ_IDX_W:0] count_q;
  logic [FTQ_IDX_W:0] count_d;
  logic [FTQ_DEPTH-1:0][WIDTH-1:0] entry_q;
  logic retire_valid_q;
  logic [FTQ_IDX_W-1:0] retire_idx_q;
  logic [NUM_READ-1:0][FTQ_IDX_W-1:0] read_idx_q;

  // Register the retirement and the read indices here rather than in the
  // callers, so that no index flop drives the decoders across the module
  // border. Both take effect in the cycle after they are given.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_idx_q   <= '0;
    end else begin
      retire_valid_q <= retire_valid_i;
      if (retire_valid_i) retire_idx_q <= retire_idx_i;
    end
  end

  for (genvar r = 0; r < NUM_READ; r++) begin : g_read_idx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_idx_q[r] <= '0;
      end else if (read_load_i[r]) begin
        read_idx_q[r] <= read_idx_i[r];
      end
    end
  end

  // Move the pointers by index distances from the head
  logic [FTQ_IDX_W-1:0] retire_distance;
  logic [FTQ_IDX_W-1:0] cut_distance;

  assign retire_distance = retire_idx_q - head_q[FTQ_IDX_W-1:0];
  assign cut_distance = cut_idx_i - head_q[FTQ_IDX_W-1:0];

  // A redirect leaves only requested blocks, so the request pointer follows
  // the tail of a cut. The late request only picks one of two results.
  always_comb begin
    logic [FTQ_IDX_W:0] request_stay;
    logic [FTQ_IDX_W:0] request_step;
    head_d = head_q;
    tail_d = tail_q;
    request_stay = request_q;
    request_step = request_q + 1'b1;
    if (retire_valid_q) begin
      head_d = head_q + {1'b0, retire_distance};
    end
    if (cut_valid_i) begin
      tail_d = head_q + {1'b0, cut_distance} + 1'b1;
      request_stay = tail_d;
      request_step = tail_d;
    end else if (alloc_valid_i) begin
      tail_d = tail_q + 1'b1;
      if (alloc_requested_i) begin
        request_stay = tail_d;
        request_step = tail_d;
      end
    end
    if (clear_i) begin
      head_d = '0;
      tail_d = '0;
      request_stay = '0;
      request_step = '0;
    end
    request_d = request_i ? request_step : request_stay;
    count_d = tail_d - head_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      request_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      head_q <= head_d;
      request_q <= request_d;
      tail_q <= tail_d;
      count_q <= count_d;
    end
  end

  // Write the new block at the tail. The caller never allocates in the cycle
  // of a cut or a clear, so the late allocation alone enables the writes.
  for (genvar i = 0; i < FTQ_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (alloc_valid_i && (tail_q[FTQ_IDX_W-1:0] == FTQ_IDX_W'(i))) begin
        entry_q[i] <= alloc_data_i;
      end
    end
  end

  // Read ports
  for (genvar r = 0; r < NUM_READ; r++) begin : g_read
    assign read_data_o[r] = entry_q[read_idx_q[r]];
  end

  assign request_valid_o = (request_q != tail_q);
  assign request_idx_o = request_q[FTQ_IDX_W-1:0];
  assign request_data_o = entry_q[request_q[FTQ_IDX_W-1:0]];
  assign alloc_idx_o = tail_q[FTQ_IDX_W-1:0];
  assign count_o = count_q;

  // Room for one block and for two after this cycle, which the caller
  // registers beside the readers rather than behind this module's border
  assign room_next_o[0] = count_d < (FTQ_IDX_W + 1)'(FTQ_DEPTH);
  assign room_next_o[1] = count_d < (FTQ_IDX_W + 1)'(FTQ_DEPTH - 1);

endmodule
