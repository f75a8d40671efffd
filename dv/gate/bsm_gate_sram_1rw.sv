// Single-port macro model

module bsm_gate_sram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter string       MACRO = "sram"
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] rows[DEPTH];
  logic [WIDTH-1:0] read_data;

  // Write or read one row. The output holds through a write.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      if ($isunknown(addr_in)) $error("%s: write with unknown address", MACRO);
      else rows[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      read_data <= $isunknown(addr_in) ? 'x : rows[addr_in];
    end else if (ce_in !== 1'b0) begin
      read_data <= 'x;
    end
  end

  assign rd_out = read_data;

endmodule
