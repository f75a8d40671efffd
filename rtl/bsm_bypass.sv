// Register read and bypass network

module bsm_bypass
  import bsm_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  issue_t    [NUM_ISSUE_PORTS-1:0]             issue_rf_i,
    output logic      [    NUM_RF_READ-1:0][PREG_W-1:0] rf_raddr_o,
    input  logic      [    NUM_RF_READ-1:0][  XLEN-1:0] rf_rdata_i,
    input  wb_t       [   NUM_WB_PORTS-1:0]             wb_i,
    input  flush_t    [    NUM_THREADS-1:0]             flush_i,
    input  br_clear_t [                1:0]             br_clear_i,
    input  logic      [NUM_ISSUE_PORTS-1:0]             cancel_ex_i,
    output exec_t     [NUM_ISSUE_PORTS-1:0]             exec_o
);

  localparam int unsigned NUM_SRCS = 2;

  logic  [NUM_ISSUE_PORTS-1:0] ex_valid_q;
  exec_t [NUM_ISSUE_PORTS-1:0] ex_q;
  exec_t [NUM_ISSUE_PORTS-1:0] ex_d;
  logic  [NUM_ISSUE_PORTS-1:0] ex_valid_d;

  // Take a matching writeback bus in place of the given value
  function automatic logic [XLEN-1:0] forward(logic used, logic [PREG_W-1:0] preg,
                                              logic [XLEN-1:0] value, wb_t [NUM_WB_PORTS-1:0] wb);
    logic [XLEN-1:0] result;
    result = value;
    for (int port = 0; port < NUM_WB_PORTS; port++) begin
      if (wb[port].valid && wb[port].prd == preg) result = wb[port].value;
    end
    return used ? result : '0;
  endfunction

  // Address the register file
  always_comb begin
    for (int port = 0; port < NUM_ISSUE_PORTS; port++) begin
      rf_raddr_o[NUM_SRCS*port]   = issue_rf_i[port].payload.prs1;
      rf_raddr_o[NUM_SRCS*port+1] = issue_rf_i[port].payload.prs2;
    end
  end

  // Read with write-through and apply this cycle's kills and releases
  always_comb begin
    for (int port = 0; port < NUM_ISSUE_PORTS; port++) begin
      iq_payload_t payload;
      payload = issue_rf_i[port].payload;
      payload.br_mask = mask_cleared(br_clear_i, payload.thread, payload.br_mask);
      ex_valid_d[port] = issue_rf_i[port].valid &&
          !is_killed(flush_i, issue_rf_i[port].payload.thread, issue_rf_i[port].payload.br_mask);
      ex_d[port].valid = ex_valid_d[port];
      ex_d[port].payload = payload;
      ex_d[port].src1 = forward(payload.rs1_used, payload.prs1, rf_rdata_i[NUM_SRCS*port], wb_i);
      ex_d[port].src2 = forward(payload.rs2_used, payload.prs2, rf_rdata_i[NUM_SRCS*port+1], wb_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= '0;
    end else begin
      ex_valid_q <= ex_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_ISSUE_PORTS; port++) begin
      if (issue_rf_i[port].valid) ex_q[port] <= ex_d[port];
    end
  end

  // Forward this cycle's results into execute and drop consumers of a
  // cancelled load wakeup
  always_comb begin
    for (int port = 0; port < NUM_ISSUE_PORTS; port++) begin
      exec_o[port] = ex_q[port];
      exec_o[port].valid = ex_valid_q[port] && !cancel_ex_i[port];
      exec_o[port].src1 =
          forward(ex_q[port].payload.rs1_used, ex_q[port].payload.prs1, ex_q[port].src1, wb_i);
      exec_o[port].src2 =
          forward(ex_q[port].payload.rs2_used, ex_q[port].payload.prs2, ex_q[port].src2, wb_i);
    end
  end

endmodule
