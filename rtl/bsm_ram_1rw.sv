// Single-port RAM wrapper

module bsm_ram_1rw #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     clk_i,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [        WIDTH-1:0] wdata_i,
  output logic [        WIDTH-1:0] rdata_o
);

`ifdef BSM_ASAP7_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Map to the PDK macro of the same shape
  if (USE_MACROS && DEPTH == 256 && WIDTH == 64) begin : g_macro_256x64
    fakeram_256x64 u_macro (
      .clk     (clk_i),
      .ce_in   (req_i),
      .we_in   (we_i),
      .addr_in (addr_i),
      .wd_in   (wdata_i),
      .rd_out  (rdata_o)
    );
  end else if (USE_MACROS && DEPTH == 256 && WIDTH == 32) begin : g_macro_256x32
    fakeram7_256x32 u_macro (
      .clk     (clk_i),
      .ce_in   (req_i),
      .we_in   (we_i),
      .addr_in (addr_i),
      .wd_in   (wdata_i),
      .rd_out  (rdata_o)
    );
  end else begin : g_model
    bsm_ram_1rw_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_model (
      .clk_i,
      .req_i,
      .we_i,
      .addr_i,
      .wdata_i,
      .rdata_o
    );
  end

endmodule
