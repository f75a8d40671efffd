// LR reservations

module bsm_lsu_resv
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            redundant_i,
    input  logic                                            cfg_change_i,
    input  flush_t       [NUM_THREADS-1:0]                  flush_i,
    input  retire_t      [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input  logic                                            req_accept_i,
    input  logic                                            req_thread_i,
    input  dmem_op_e                                        req_op_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [       XLEN-1:0]                  req_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                            sc_fail_valid_i,
    input  logic                                            sc_fail_thread_i,
    input  logic                                            pair_sc_fail_i,
    output reservation_t [NUM_THREADS-1:0]                  resv_o
);

  reservation_t [NUM_THREADS-1:0] resv_q, resv_d;
  logic [NUM_THREADS-1:0] atomic_retire_q;
  logic [NUM_THREADS-1:0] atomic_retire;

  // Keep the local reservations
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      atomic_retire[t] = 1'b0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (retire_i[t][k].valid && retire_i[t][k].fu == FU_AMO) atomic_retire[t] = 1'b1;
      end
    end
    resv_d = resv_q;
    if (req_accept_i) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!redundant_i && t[0] != req_thread_i &&
            resv_q[t].dword == req_addr_i[XLEN-1:LANE_OFS_W] &&
            req_op_i inside {DOP_STORE, DOP_AMO, DOP_SC}) begin
          resv_d[t].valid = 1'b0;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (t[0] == req_thread_i) begin
          if (req_op_i == DOP_SC) resv_d[t].valid = 1'b0;
          if (req_op_i == DOP_LR) begin
            resv_d[t].valid = 1'b1;
            resv_d[t].dword = req_addr_i[XLEN-1:LANE_OFS_W];
          end
        end
      end
    end
    if (sc_fail_valid_i) resv_d[sc_fail_thread_i].valid = 1'b0;
    if (pair_sc_fail_i) resv_d[0].valid = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      // Keep the reservation through a branch kill, which removes only younger
      // micro-ops, and through the refetch that an atomic or LR retires with.
      // That refetch is broadcast in the cycle after the retirement.
      if ((flush_i[t].kill_all &&
           !(flush_i[t].kind == FLUSH_THREAD && (atomic_retire[t] || atomic_retire_q[t]))) ||
          cfg_change_i) begin
        resv_d[t].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
      atomic_retire_q <= '0;
    end else begin
      resv_q <= resv_d;
      atomic_retire_q <= atomic_retire;
    end
  end

  assign resv_o = resv_q;

endmodule
