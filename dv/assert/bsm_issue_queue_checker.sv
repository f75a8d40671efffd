// Issue queue assertions

module bsm_issue_queue_checker
  import bsm_pkg::*;
#(
    parameter iq_sel_e     QUEUE     = IQ_A,
    parameter int unsigned NUM_PORTS = 1
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic          [   IQ_ENTRIES-1:0]                 valid_q,
    input iq_payload_t   [   IQ_ENTRIES-1:0]                 entry_payload_q,
    input logic          [  GROUP_WIDTH-1:0]                 write_request,
    input logic          [  GROUP_WIDTH-1:0]                 write_live,
    input logic          [    NUM_PORTS-1:0][IQ_ENTRIES-1:0] select_grant,
    input logic          [    NUM_PORTS-1:0]                 ex_spec_q,
    input logic          [    NUM_PORTS-1:0][  IQ_IDX_W-1:0] ex_index_q,
    input logic          [  NUM_THREADS-1:0][  IQ_CNT_W-1:0] count_o,
    input load_confirm_t                                     load_confirm_i,
    input flush_t        [  NUM_THREADS-1:0]                 flush_i,
    input wakeup_t       [   NUM_WAKEUP-1:0]                 wakeup_i,
    input wakeup_t       [NUM_IQ_WAKEUP-1:0]                 wakeup_o,
    input issue_t        [              1:0]                 issue_o,
    input err_t                                              err_o
);

  logic [IQ_ENTRIES-1:0][IQ_ENTRIES-1:0] older;
  assign older = u_age.older_q;

  // Flushes of the last three cycles, which may drop a load confirm
  logic [2:0] flush_seen;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_seen <= '0;
    else flush_seen <= {flush_seen[1:0], flush_i[0].valid || flush_i[1].valid};
  end

  // Sources of the micro-op that each port has in execute
  function automatic logic reads_preg(iq_payload_t payload, logic [PREG_W-1:0] preg);
    return (payload.rs1_used && payload.prs1 == preg) || (payload.rs2_used && payload.prs2 == preg);
  endfunction

  // Occupancy may lag a release by a cycle, never a write
  a_count_covers_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_o[0]) + 32'(count_o[1]) >= $countones(
      valid_q
  ));

  a_count_one_cycle_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_o[0]) + 32'(count_o[1]) == $past(
      $countones(valid_q) + $countones(write_live)
  ));

  a_writes_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      write_request
  ) <= $countones(
      ~valid_q
  ));

  // Select
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select_grant[port]));

    a_grant_waiting_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (select_grant[port] & ~valid_q) == '0);

    // The queue takes the confirm of the cycle without comparing its register
    a_speculative_issue_confirmed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_spec_q[port] |->
        (load_confirm_i.valid &&
         reads_preg(
        entry_payload_q[ex_index_q[port]], load_confirm_i.preg
    )) || flush_i[0].valid || flush_i[1].valid || (|flush_seen));

    for (genvar entry = 0; entry < IQ_ENTRIES; entry++) begin : g_entry
      if (QUEUE == IQ_B && port == 1) begin : g_muldiv
        a_muldiv_port :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          select_grant[port][entry] |-> entry_payload_q[entry].fu inside {FU_MUL, FU_DIV});
      end else if (QUEUE == IQ_B) begin : g_alu
        a_alu_port :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          select_grant[port][entry] |-> !(entry_payload_q[entry].fu inside {FU_MUL, FU_DIV}));
      end
    end
  end

  // Age order is a strict order among valid entries
  for (genvar row = 0; row < IQ_ENTRIES; row++) begin : g_row
    for (genvar col = row + 1; col < IQ_ENTRIES; col++) begin : g_col
      a_age_antisymmetric :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[row] && valid_q[col] |-> older[row][col] != older[col][row]);
    end
  end

  // Outputs of queues without the port or bus
  if (QUEUE != IQ_B) begin : g_one_port
    a_port1_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !issue_o[1].valid);
  end
  if (QUEUE == IQ_M) begin : g_no_wakeup
    a_no_wakeup :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wakeup_o[0].valid && !wakeup_o[1].valid);
  end

  // A speculative wakeup is confirmed three cycles later unless a flush came
  // in between, and the register gets no firm wakeup before the confirm
  a_confirm_follows_speculation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wakeup_i[NUM_WAKEUP-1].valid && wakeup_i[NUM_WAKEUP-1].speculative |->
      ##3 (load_confirm_i.valid && load_confirm_i.preg == $past(
      wakeup_i[NUM_WAKEUP-1].preg, 3
  )) || flush_i[0].valid || flush_i[1].valid || (|flush_seen));

  for (genvar bus = 0; bus < NUM_WAKEUP; bus++) begin : g_bus
    for (genvar delay = 1; delay <= 2; delay++) begin : g_delay
      a_no_firm_wakeup_before_confirm :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        wakeup_i[NUM_WAKEUP-1].valid && wakeup_i[NUM_WAKEUP-1].speculative |-> ##delay
          !(wakeup_i[bus].valid && !wakeup_i[bus].speculative &&
            wakeup_i[bus].preg == $past(
          wakeup_i[NUM_WAKEUP-1].preg, delay
      )));
    end
  end

  a_err_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o.valid |-> err_o.kind == ERR_IQ_PARITY);

endmodule

bind bsm_issue_queue bsm_issue_queue_checker #(
    .QUEUE    (QUEUE),
    .NUM_PORTS(NUM_PORTS)
) u_checker (.*);
