// Recovery at a performed access

module bsm_recover_inject
  import bsm_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             mode_redundant_i,
    input logic                                             ifetch_req_valid_i,
    input logic          [       XLEN-1:0]                  ifetch_req_addr_i,
    input logic          [IFETCH_ID_W-1:0]                  ifetch_req_id_i,
    input logic                                             dmem_req_valid_i,
    input logic                                             dmem_req_ready_i,
    input logic          [  DMEM_ID_W-1:0]                  dmem_req_id_i,
    input dmem_op_e                                         dmem_req_op_i,
    input logic                                             dmem_req_hart_i,
    input logic                                             dmem_req_device_i,
    input logic          [       XLEN-1:0]                  dmem_req_addr_i,
    input logic                                             dmem_rsp_valid_i,
    input logic          [  DMEM_ID_W-1:0]                  dmem_rsp_id_i,
    input logic                                             dmem_rsp_error_i,
    input commit_trace_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] commit_trace_i,
    input trap_trace_t   [NUM_THREADS-1:0]                  trap_trace_i,
    input flush_t        [NUM_THREADS-1:0]                  flush_i,
    input logic          [NUM_THREADS-1:0]                  performed_pending_i
);

  localparam longint unsigned RESTART_WAIT = 1000;
  localparam logic [6:0] OPC_AMO = 7'h2f;
  localparam logic [4:0] FUNCT5_LR = 5'h02;
  localparam logic [4:0] FUNCT5_SC = 5'h03;
  localparam logic [5:0] CAUSE_LOAD_ACCESS = 6'd5;

  // Settings
  logic on_amo;
  logic on_device;
  logic from_response;
  logic [NUM_THREADS-1:0] running;
  logic [XLEN-1:0] error_addr;

  // Recovery being measured
  logic active;
  logic flushed;
  logic [DMEM_ID_W-1:0] access_id;
  logic response_seen;
  longint unsigned detect_cycle;
  longint unsigned bound_start;
  longint unsigned response_cycle;
  longint unsigned flush_cycle;
  logic [NUM_THREADS-1:0] restarted;

  // Counts
  longint unsigned cycle;
  int unsigned injected;
  int unsigned measured;
  int unsigned over_bound;
  int unsigned missing;
  longint unsigned worst;
  longint unsigned amo_requests;
  longint unsigned amo_retired;
  longint unsigned error_requests;
  longint unsigned error_traps;

  initial begin
    string text;
    logic [NUM_THREADS-1:0] harts;
    text = "";
    void'($value$plusargs("RECOVER_AT=%s", text));
    on_amo = 1'b0;
    on_device = 1'b0;
    for (int i = 0; i + 2 < text.len(); i++) begin
      if (text.substr(i, i + 2) == "amo") on_amo = 1'b1;
    end
    for (int i = 0; i + 5 < text.len(); i++) begin
      if (text.substr(i, i + 5) == "device") on_device = 1'b1;
    end
    from_response = $test$plusargs("RECOVER_BOUND_FROM_RESPONSE");
    harts = '1;
    void'($value$plusargs("HARTS=%h", harts));
    running = harts;
    error_addr = bsm_ref_pkg::DEVICE_ERROR_ADDR;
    active = 1'b0;
    cycle = 0;
    injected = 0;
    measured = 0;
    over_bound = 0;
    missing = 0;
    worst = 0;
    amo_requests = 0;
    amo_retired = 0;
    error_requests = 0;
    error_traps = 0;
    if (on_amo || on_device) begin
      $display("recover: recovery at each accepted%s%s, bound counted from the %s",
               on_amo ? " AMO" : "", on_device ? " error device load" : "",
               from_response ? "response" : "detection");
    end
  end

  function automatic logic is_amo(logic [ILEN-1:0] instr);
    return instr[6:0] == OPC_AMO && instr[31:27] != FUNCT5_LR && instr[31:27] != FUNCT5_SC;
  endfunction

  function automatic logic trigger();
    if (dmem_req_valid_i !== 1'b1 || dmem_req_ready_i !== 1'b1) return 1'b0;
    if (on_amo && dmem_req_op_i == DOP_AMO) return 1'b1;
    return on_device && dmem_req_op_i == DOP_LOAD && dmem_req_device_i &&
        {dmem_req_addr_i[XLEN-1:3], 3'b000} == error_addr;
  endfunction

  // Restart block of a thread. Both copies of a pair restart at hart 0's pc.
  function automatic logic [XLEN-1:0] restart_block(int unsigned thread);
    logic [XLEN-1:0] pc;
    pc = bsm_ref_pkg::sb.model.pc[bsm_ref_pkg::sb.redundant ? 0 : thread];
    return {pc[XLEN-1:$clog2(FETCH_BYTES)], {$clog2(FETCH_BYTES) {1'b0}}};
  endfunction

  // Report an error of the reorder buffer in the cycle in which the port
  // accepts the access. The report is forced after the falling edge and
  // released after the next rising edge, so the controller takes it once.
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1 && !active && trigger()) begin
      err_t report;
      report = '0;
      report.valid = 1'b1;
      report.kind = ERR_ROB_PARITY;
      report.thread = mode_redundant_i === 1'b1 ? 1'b0 : dmem_req_hart_i;
      active = 1'b1;
      flushed = 1'b0;
      response_seen = 1'b0;
      restarted = '0;
      access_id = dmem_req_id_i;
      detect_cycle = cycle + 1;
      bound_start = detect_cycle;
      injected++;
      $display("recover %0d: %s of hart %0d at %h accepted, recovery raised", detect_cycle,
               dmem_req_op_i.name(), dmem_req_hart_i, dmem_req_addr_i);
      force bsm_core.rob_err = report;
      @(posedge clk_i);
      #1;
      release bsm_core.rob_err;
    end
  end

  // Count performed accesses against retirements and traps
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      if (dmem_req_valid_i === 1'b1 && dmem_req_ready_i === 1'b1) begin
        if (dmem_req_op_i == DOP_AMO) amo_requests++;
        if (dmem_req_op_i == DOP_LOAD && {dmem_req_addr_i[XLEN-1:3], 3'b000} == error_addr) begin
          error_requests++;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (mode_redundant_i === 1'b1 && t != 0) continue;
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (commit_trace_i[t][k].valid === 1'b1 && is_amo(commit_trace_i[t][k].instr)) begin
            amo_retired++;
          end
        end
        if (trap_trace_i[t].valid === 1'b1 && !trap_trace_i[t].is_interrupt &&
            trap_trace_i[t].cause == CAUSE_LOAD_ACCESS &&
            {trap_trace_i[t].tval[XLEN-1:3], 3'b000} == error_addr) begin
          error_traps++;
        end
      end
    end
  end

  // Measure from the detection, or from the response with
  // +RECOVER_BOUND_FROM_RESPONSE, to the restart request of every running
  // thread
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      cycle++;
      if (active) begin
        if (!response_seen && dmem_rsp_valid_i === 1'b1 && dmem_rsp_id_i == access_id) begin
          response_seen = 1'b1;
          response_cycle = cycle;
          $display("recover %0d: response%s", cycle, dmem_rsp_error_i ? " with an error" : "");
        end
        if (from_response && !flushed && performed_pending_i != '0) bound_start = cycle + 1;
        if (!flushed && (flush_i[0].valid === 1'b1 && flush_i[0].kind == FLUSH_RECOVERY ||
                         flush_i[1].valid === 1'b1 && flush_i[1].kind == FLUSH_RECOVERY)) begin
          flushed = 1'b1;
          flush_cycle = cycle;
          $display("recover %0d: recovery flush", cycle);
        end
        if (flushed && ifetch_req_valid_i === 1'b1) begin
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (running[t] && !restarted[t] && ifetch_req_id_i[IFETCH_ID_W-1] == t[0] &&
                ifetch_req_addr_i == restart_block(t)) begin
              longint unsigned latency;
              restarted[t] = 1'b1;
              // A restart ahead of the response meets a bound counted from it
              latency = cycle > bound_start ? cycle - bound_start : 0;
              if (latency > worst) worst = latency;
              if (latency > 64'(REPLAY_BOUND)) begin
                over_bound++;
                $display(
                    "CHECK FAILED: recover %0d: restart fetch of thread %0d at %h %0d cycles after the %s at cycle %0d, bound %0d",
                    cycle, t, ifetch_req_addr_i, latency, from_response ? "response" : "detection",
                    bound_start, REPLAY_BOUND);
              end else begin
                $display("recover %0d: restart fetch of thread %0d at %h after %0d cycles", cycle,
                         t, ifetch_req_addr_i, latency);
              end
            end
          end
          if ((restarted & running) == running) begin
            active = 1'b0;
            measured++;
          end
        end
        if (active && cycle - detect_cycle > RESTART_WAIT) begin
          active = 1'b0;
          missing++;
          $display("CHECK FAILED: recover: no restart of every running thread within %0d cycles of the detection at cycle %0d (flush %0d, restarted %b)",
                   RESTART_WAIT, detect_cycle, flushed, restarted);
        end
      end
    end
  end

  // Print the figures and return the number of failed checks
  function automatic int unsigned report();
    int unsigned failed;
    if (!on_amo && !on_device) return 0;
    failed = over_bound + missing;
    $display("recover: %0d injected, %0d measured, worst restart %0d cycles, bound %0d, %0d over",
             injected, measured, worst, REPLAY_BOUND, over_bound);
    $display("recover: %0d AMO requests, %0d AMOs retired, %0d error loads sent, %0d trapped",
             amo_requests, amo_retired, error_requests, error_traps);
    if (injected == 0) begin
      $display("CHECK FAILED: recover: no access met a recovery");
      failed++;
    end
    if (amo_requests != amo_retired) begin
      $display("CHECK FAILED: recover: %0d AMO requests for %0d AMOs", amo_requests, amo_retired);
      failed++;
    end
    if (error_requests != error_traps) begin
      $display("CHECK FAILED: recover: %0d error loads sent for %0d traps", error_requests,
               error_traps);
      failed++;
    end
    return failed;
  endfunction

endmodule
