// Fetch unit assertions

module bsm_fetch_checker
  import bsm_pkg::*;
#(
    parameter int unsigned REQ_CNT_W = $clog2(IFETCH_MAX_OUTSTANDING + 1),
    parameter int unsigned ROOM_W = FQ_CNT_W + 2
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input config_e                                    cfg_i,
    input logic    [NUM_THREADS-1:0]                  fetch_stop_i,
    input logic    [NUM_THREADS-1:0][   ICOUNT_W-1:0] icount_q,
    input logic                                       ifetch_req_valid_o,
    input logic                                       ifetch_req_ready_i,
    input logic    [       XLEN-1:0]                  ifetch_req_addr_o,
    input logic                                       ifetch_rsp_valid_i,
    input logic    [NUM_THREADS-1:0][GROUP_CNT_W-1:0] fq_pop_i,
    input logic    [NUM_THREADS-1:0][   FQ_CNT_W-1:0] fq_count,
    input logic    [NUM_THREADS-1:0][    FTQ_IDX_W:0] ftq_count,
    input logic    [NUM_THREADS-1:0][     ROOM_W-1:0] inflight,
    input logic    [  REQ_CNT_W-1:0]                  port_count,
    input logic    [  REQ_CNT_W-1:0]                  seq_count,
    input logic                                       hold_q,
    input logic    [NUM_THREADS-1:0]                  eligible_f1,
    input logic    [NUM_THREADS-1:0]                  restart_q,
    input logic                                       thread_f1
);

  logic [REQ_CNT_W-1:0] outstanding_q;
  logic                 tie_pick_q;
  logic                 tie_cycle;

  // Count requests on the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + REQ_CNT_W'(ifetch_req_valid_o && ifetch_req_ready_i)
                     - REQ_CNT_W'(ifetch_rsp_valid_i);
    end
  end

  // Alternate the winner of equal threads
  assign tie_cycle = !hold_q && (&eligible_f1) && (restart_q[0] == restart_q[1])
                && (icount_q[0] == icount_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_pick_q <= 1'b0;
    end else if (tie_cycle && ifetch_req_valid_o && ifetch_req_ready_i) begin
      tie_pick_q <= !tie_pick_q;
    end
  end

  // Port handshake
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !ifetch_req_valid_o);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o && !ifetch_req_ready_i |=> ifetch_req_valid_o && $stable(
      ifetch_req_addr_o
  ));

  a_request_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o |-> (ifetch_req_addr_o[$clog2(
      FETCH_BYTES
  )-1:0] == '0));

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_rsp_valid_i |-> (outstanding_q != '0));

  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q <= REQ_CNT_W'(IFETCH_MAX_OUTSTANDING));

  a_sequential_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_count <= REQ_CNT_W'(IFETCH_MAX_SEQUENTIAL));

  a_table_tracks_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_count == outstanding_q);

  // Thread choice
  a_stopped_thread_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ifetch_req_valid_o && !hold_q |-> thread_runs(
      cfg_i, thread_f1
  ) && !fetch_stop_i[thread_f1]);

  a_restart_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q && (&eligible_f1) && (restart_q[0] != restart_q[1]) |-> restart_q[thread_f1]);

  a_icount_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !hold_q && (&eligible_f1) && (restart_q[0] == restart_q[1]) && (icount_q[0] != icount_q[1])
    |-> (thread_f1 == (icount_q[1] < icount_q[0])));

  a_tie_alternates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_cycle |-> (thread_f1 == tie_pick_q));

  // Queue invariants of each thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_fq_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fq_count[t] <= FQ_CNT_W'(FQ_DEPTH));

    a_fq_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ROOM_W'(fq_count[t]) + inflight[t]) <= ROOM_W'(FQ_DEPTH));

    a_fq_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) FQ_CNT_W'(fq_pop_i[t]) <= fq_count[t]);

    a_ftq_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_count[t] <= (FTQ_IDX_W + 1)'(FTQ_DEPTH));
  end

endmodule

bind bsm_fetch bsm_fetch_checker u_checker (.*);
