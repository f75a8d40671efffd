// Physical register file

module bsm_regfile
  import bsm_pkg::*;
(
    input  logic                                clk_i,
    input  logic [ NUM_RF_READ-1:0][PREG_W-1:0] raddr_i,
    output logic [ NUM_RF_READ-1:0][  XLEN-1:0] rdata_o,
    input  wb_t  [NUM_WB_PORTS-1:0]             write_i
);

  logic [NUM_PREGS-1:0][XLEN-1:0] regs_q;

  // Write every port, higher ports last
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_WB_PORTS; port++) begin
      if (write_i[port].valid) regs_q[write_i[port].prd] <= write_i[port].value;
    end
  end

  // Read
  always_comb begin
    for (int port = 0; port < NUM_RF_READ; port++) begin
      rdata_o[port] = regs_q[raddr_i[port]];
    end
  end

endmodule
