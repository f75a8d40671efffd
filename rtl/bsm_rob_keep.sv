// Kept access copies

module bsm_rob_keep
  import bsm_pkg::*;
  import bsm_rob_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic      [NUM_THREADS-1:0] capture_i,
    input  rob_keep_t [NUM_THREADS-1:0] head_i,
    input  logic      [NUM_THREADS-1:0] clear_i,
    output logic      [NUM_THREADS-1:0] valid_o,
    output rob_keep_t [NUM_THREADS-1:0] copy_o,
    output logic      [NUM_THREADS-1:0] corrected_o,
    output logic      [NUM_THREADS-1:0] uncorrectable_o
);

  localparam int unsigned DATA_W = $bits(rob_keep_t);
  localparam int unsigned CODE_W = DATA_W + $clog2(DATA_W + $clog2(DATA_W) + 2) + 1;

  logic [NUM_THREADS-1:0] valid_q;
  logic [NUM_THREADS-1:0][CODE_W-1:0] code_q;
  logic [NUM_THREADS-1:0][CODE_W-1:0] code_d;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    // Encode the head entry as read
    bsm_secded_enc #(
        .DATA_W(DATA_W),
        .CODE_W(CODE_W)
    ) u_enc (
        .data_i(head_i[t]),
        .code_o(code_d[t])
    );

    // Decode the copy in every cycle, so that a flipped bit never leaves it
    bsm_secded_dec #(
        .DATA_W(DATA_W),
        .CODE_W(CODE_W)
    ) u_dec (
        .code_i         (code_q[t]),
        .data_o         (copy_o[t]),
        .corrected_o    (corrected_o[t]),
        .uncorrectable_o(uncorrectable_o[t])
    );

    // Take one copy per head, the first clean read of it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[t] <= 1'b0;
      end else if (clear_i[t]) begin
        valid_q[t] <= 1'b0;
      end else if (capture_i[t] && !valid_q[t]) begin
        valid_q[t] <= 1'b1;
      end
    end

    // Copy payload is qualified by valid_q and needs no reset
    always_ff @(posedge clk_i) begin
      if (capture_i[t] && !valid_q[t] && !clear_i[t]) code_q[t] <= code_d[t];
    end
  end

  assign valid_o = valid_q;

endmodule
