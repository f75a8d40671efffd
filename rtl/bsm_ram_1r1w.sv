// Two-port RAM wrapper

module bsm_ram_1r1w #(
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

`ifdef BSM_ASAP7_MACROS
  // Map to the PDK register-file macro of the same shape
  if (DEPTH == 128 && WIDTH == 64) begin : g_macro_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in (write_mask_i)
    );
  end else begin : g_model
    bsm_ram_1r1w_model #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_model (
        .clk_i,
        .read_i,
        .read_addr_i,
        .read_data_o,
        .write_i,
        .write_addr_i,
        .write_data_i,
        .write_mask_i
    );
  end
`else
  bsm_ram_1r1w_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk_i,
      .read_i,
      .read_addr_i,
      .read_data_o,
      .write_i,
      .write_addr_i,
      .write_data_i,
      .write_mask_i
  );
`endif

endmodule
