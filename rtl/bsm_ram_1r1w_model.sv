// Two-port RAM behavioural model

module bsm_ram_1r1w_model #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] read_data_o,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] write_data_i,
    input  logic [        WIDTH-1:0] write_mask_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  // Read and write in one edge. A read of the row written in the same cycle
  // returns the old row, as the macro does.
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_q <= mem_q[read_addr_i];
    end
    if (write_i) begin
      mem_q[write_addr_i] <= (mem_q[write_addr_i] & ~write_mask_i) | (write_data_i & write_mask_i);
    end
  end

  assign read_data_o = read_data_q;

endmodule
