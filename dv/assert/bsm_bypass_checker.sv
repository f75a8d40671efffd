// Bypass assertions

module bsm_bypass_checker
  import bsm_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input issue_t [NUM_ISSUE_PORTS-1:0] issue_rf_i,
    input wb_t    [   NUM_WB_PORTS-1:0] wb_i,
    input logic   [NUM_ISSUE_PORTS-1:0] cancel_ex_i,
    input exec_t  [NUM_ISSUE_PORTS-1:0] exec_o
);

  for (genvar port = 0; port < NUM_ISSUE_PORTS; port++) begin : g_port
    a_execute_follows_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) exec_o[port].valid |-> $past(
        issue_rf_i[port].valid
    ));

    a_cancel_drops_execute :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_ex_i[port] |-> !exec_o[port].valid);

    a_unused_source_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_o[port].valid && !exec_o[port].payload.rs1_used |-> exec_o[port].src1 == '0);

    for (genvar bus = 0; bus < NUM_WB_PORTS; bus++) begin : g_bus
      a_forward_src1 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        exec_o[port].valid && exec_o[port].payload.rs1_used && wb_i[bus].valid &&
          wb_i[bus].prd == exec_o[port].payload.prs1 |-> exec_o[port].src1 == wb_i[bus].value);
    end
  end

endmodule

bind bsm_bypass bsm_bypass_checker u_checker (.*);
