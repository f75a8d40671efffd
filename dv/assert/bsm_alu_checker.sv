// ALU assertions

module bsm_alu_checker
  import bsm_pkg::*;
#(
    parameter bit CSR_PORT = 1'b0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input exec_t                         exec_i,
    input flush_t      [NUM_THREADS-1:0] flush_i,
    input logic                          wb_valid_q,
    input logic                          csr_valid_q,
    input wb_t                           wb_o,
    input complete_t                     complete_o,
    input br_resolve_t                   resolve_o,
    input csr_access_t                   csr_access_o
);

  a_accepted_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    exec_i.valid |-> exec_i.payload.fu inside {FU_ALU, FU_BRANCH, FU_CSR});

  if (!CSR_PORT) begin : g_no_csr
    a_csr_port_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !csr_access_o.valid);
  end

  // The cycle after a CSR op is left empty for its late writeback
  a_csr_writeback_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_valid_q |-> !exec_i.valid);

  // A write without its completion only happens under a flush
  a_write_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_o.valid |-> complete_o.valid || flush_i[0].valid || flush_i[1].valid);

  a_resolve_from_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_o.valid |-> wb_valid_q);

  a_exception_causes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_o.valid && complete_o.exc_valid |->
      complete_o.exc_cause inside {EXC_INSTR_MISALIGNED, EXC_ILLEGAL});

  a_no_write_on_exception :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_o.valid && complete_o.exc_valid |-> !wb_o.valid);

endmodule

bind bsm_alu bsm_alu_checker #(.CSR_PORT(CSR_PORT)) u_checker (.*);
