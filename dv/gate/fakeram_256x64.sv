// Netlist model of the 256 x 64 single-port macro

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  bsm_gate_sram_1rw #(
      .DEPTH(256),
      .WIDTH(64),
      .MACRO("fakeram_256x64")
  ) u_sram (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );

endmodule
