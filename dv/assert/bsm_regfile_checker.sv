// Register file assertions

module bsm_regfile_checker
  import bsm_pkg::*;
(
    input logic                    clk_i,
    input wb_t  [NUM_WB_PORTS-1:0] write_i
);

  // Two ports never write one register in a cycle
  for (genvar first = 0; first < NUM_WB_PORTS; first++) begin : g_first
    for (genvar second = first + 1; second < NUM_WB_PORTS; second++) begin : g_second
      a_distinct_writes :
      assert property (@(posedge clk_i)
        write_i[first].valid && write_i[second].valid |->
          write_i[first].prd != write_i[second].prd);
    end
  end

endmodule

bind bsm_regfile bsm_regfile_checker u_checker (.*);
