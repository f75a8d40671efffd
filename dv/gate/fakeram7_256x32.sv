// Netlist model of the 256 x 32 single-port macro

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  bsm_gate_sram_1rw #(
      .DEPTH(256),
      .WIDTH(32),
      .MACRO("fakeram7_256x32")
  ) u_sram (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );

endmodule
