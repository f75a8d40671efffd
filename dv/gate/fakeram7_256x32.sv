// Netlist model of the 256 x 32 single-port macro

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 32;

  logic [WIDTH-1:0] rows[DEPTH];
  logic [WIDTH-1:0] read_data;

  // Write or read one row. The output holds through a write.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      if ($isunknown(addr_in)) $error("fakeram7_256x32: write with unknown address");
      else rows[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      read_data <= $isunknown(addr_in) ? 'x : rows[addr_in];
    end else if (ce_in !== 1'b0) begin
      read_data <= 'x;
    end
  end

  assign rd_out = read_data;

endmodule
