// Register copy ports of a mode switch

module bsm_rf_copy
  import bsm_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  rf_copy_t [NUM_WB_PORTS-1:0]             copy_i,
    input  logic     [ NUM_RF_READ-1:0][PREG_W-1:0] bypass_raddr_i,
    input  logic     [ NUM_RF_READ-1:0][  XLEN-1:0] rf_rdata_i,
    input  wb_t      [NUM_WB_PORTS-1:0]             wb_i,
    output logic     [ NUM_RF_READ-1:0][PREG_W-1:0] rf_raddr_o,
    output wb_t      [NUM_WB_PORTS-1:0]             rf_write_o
);

  wb_t [NUM_WB_PORTS-1:0] copy_write_q;

  // Borrow the first read ports for the copy sources
  always_comb begin
    rf_raddr_o = bypass_raddr_i;
    for (int k = 0; k < NUM_WB_PORTS; k++) begin
      if (copy_i[k].valid) rf_raddr_o[k] = copy_i[k].src;
    end
  end

  // Write the copied value one cycle after its read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_write_q <= '0;
    end else begin
      for (int k = 0; k < NUM_WB_PORTS; k++) begin
        copy_write_q[k].valid <= copy_i[k].valid;
        if (copy_i[k].valid) begin
          copy_write_q[k].prd   <= copy_i[k].dst;
          copy_write_q[k].value <= copy_i[k].zero ? '0 : rf_rdata_i[k];
        end
      end
    end
  end

  // Copies run only while the pipeline is empty, so they never meet a result
  always_comb begin
    for (int k = 0; k < NUM_WB_PORTS; k++) begin
      rf_write_o[k] = copy_write_q[k].valid ? copy_write_q[k] : wb_i[k];
    end
  end

endmodule
