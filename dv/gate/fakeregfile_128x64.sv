// Netlist model of the 128 x 64 register-file macro

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned DEPTH = 128;
  localparam int unsigned WIDTH = 64;

  logic [WIDTH-1:0] rows[DEPTH];
  logic [WIDTH-1:0] read_data;

  // Read the old row when the same row is written at the same edge
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      read_data <= $isunknown(raddr_in) ? 'x : rows[raddr_in];
    end else if (ren_in !== 1'b0) begin
      read_data <= 'x;
    end
  end

  // Write the bits of the mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      if ($isunknown(waddr_in)) $error("fakeregfile_128x64: write with unknown address");
      else rows[waddr_in] <= (rows[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  assign rdata_out = read_data;

endmodule
