// Multiply and divide assertions

module bsm_muldiv_checker
  import bsm_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input flush_t    [NUM_THREADS-1:0] flush_i,
    input logic                        div_start,
    input logic                        div_busy,
    input logic                        div_done,
    input logic                        div_killed,
    input logic      [            3:1] mul_live,
    input logic                        wb_valid_q,
    input wakeup_t                     wakeup_o,
    input wb_t                         wb_o,
    input complete_t                   complete_o
);

  logic any_flush;
  assign any_flush = flush_i[0].valid || flush_i[1].valid;

  // One result per cycle on the shared writeback port
  a_writeback_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(mul_live[3] && div_done && !div_killed));

  a_divide_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy);

  // A write without its completion only happens under a flush
  a_write_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_o.valid |-> complete_o.valid || any_flush);

  // A wakeup is followed by the result three cycles later unless a flush intervened
  a_wakeup_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wakeup_o.valid ##1 !any_flush ##1 !any_flush |=> wb_valid_q);

endmodule

bind bsm_muldiv bsm_muldiv_checker u_checker (.*);
