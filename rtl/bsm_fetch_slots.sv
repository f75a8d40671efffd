// Fetch port slots and response buffers

module bsm_fetch_slots
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned ROOM_W = FQ_CNT_W + 2
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          accept_i,
    input  logic                                          accept_thread_i,
    input  logic     [      SLOT_W-1:0]                   accept_slot_i,
    input  logic     [        XLEN-1:0]                   accept_pc_i,
    input  logic                                          accept_restart_i,
    input  logic                                          accept_dropped_i,
    input  logic                                          predict_i,
    input  logic                                          predict_thread_i,
    input  logic     [      SLOT_W-1:0]                   predict_slot_i,
    input  request_t                                      predict_data_i,
    input  logic                                          rsp_valid_i,
    input  logic     [ IFETCH_ID_W-1:0]                   rsp_id_i,
    input  logic     [FETCH_DATA_W-1:0]                   rsp_data_i,
    input  logic                                          rsp_error_i,
    input  logic     [ NUM_THREADS-1:0]                   flush_i,
    input  logic                                          redirect_f3_i,
    output logic     [ NUM_THREADS-1:0][IFETCH_SLOTS-1:0] taken_o,
    output logic     [ NUM_THREADS-1:0][  SLOT_COUNT-1:0] dropped_o,
    output logic     [ NUM_THREADS-1:0][      ROOM_W-1:0] inflight_o,
    output logic                                          valid_f3_o,
    output logic                                          thread_f3_o,
    output logic     [      SLOT_W-1:0]                   slot_f3_o,
    output request_t                                      req_f3_o,
    output logic     [FETCH_DATA_W-1:0]                   data_f3_o,
    output logic                                          error_f3_o,
    output logic                                          rsp_discard_o
);

  localparam int unsigned ORDER_CNT_W = $clog2(IFETCH_SLOTS + 1);

  // Slot state: waiting on the port, or holding a response for the fetch queue
  logic     [NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   busy_q;
  logic     [NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   done_q;
  logic     [NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   dropped_q;
  request_t [NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   req_q;
  logic     [NUM_THREADS-1:0][  SLOT_COUNT-1:0][FETCH_DATA_W-1:0] data_q;
  logic     [NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   error_q;

  // Live slots of each thread in request order
  logic     [NUM_THREADS-1:0][IFETCH_SLOTS-1:0][      SLOT_W-1:0] order_q;
  logic     [NUM_THREADS-1:0][ ORDER_CNT_W-1:0]                   order_count_q;

  logic     [NUM_THREADS-1:0]                                     ready;
  logic     [NUM_THREADS-1:0]                                     pop;
  logic                                                           pick_q;
  logic     [NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   drop_now;
  logic                                                           rsp_thread;
  logic     [     SLOT_W-1:0]                                     rsp_slot;

  assign rsp_thread = rsp_id_i[SLOT_W+:THREAD_W];
  assign rsp_slot   = rsp_id_i[SLOT_W-1:0];

  // Pick the thread whose oldest live request has its response, alternating
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready[t] = (order_count_q[t] != '0) && done_q[t][order_q[t][0]];
    end
    thread_f3_o = (&ready) ? pick_q : ready[1];
    valid_f3_o = |ready;
    slot_f3_o = order_q[thread_f3_o][0];
    req_f3_o = req_q[thread_f3_o][slot_f3_o];
    data_f3_o = data_q[thread_f3_o][slot_f3_o];
    error_f3_o = error_q[thread_f3_o][slot_f3_o];
    for (int t = 0; t < NUM_THREADS; t++) pop[t] = valid_f3_o && (thread_f3_o == t[0]);
  end

  // Kill every request of a flushed thread, and every request behind a
  // predecode redirect
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        drop_now[t][s] = flush_i[t]
                       || (redirect_f3_i && (thread_f3_o == t[0]) && (slot_f3_o != SLOT_W'(s)));
      end
    end
  end

  // Report slots that fetch 1 cannot take. A response written to the fetch
  // queue in this cycle frees its slot for the request of the same cycle.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      inflight_o[t] = '0;
      for (int s = 0; s < IFETCH_SLOTS; s++) begin
        taken_o[t][s] = busy_q[t][s] || (done_q[t][s] && !(pop[t] && (slot_f3_o == SLOT_W'(s))));
        if ((busy_q[t][s] || done_q[t][s]) && !dropped_q[t][s]) begin
          inflight_o[t] = inflight_o[t] + ROOM_W'(FETCH_INSTRS - int'(req_q[t][s].pc[BLOCK_W-1:2]));
        end
      end
    end
  end

  assign dropped_o = dropped_q;

  assign rsp_discard_o = rsp_valid_i
                       && (dropped_q[rsp_thread][rsp_slot] || drop_now[rsp_thread][rsp_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
      dropped_q <= '0;
      req_q <= '0;
      data_q <= '0;
      error_q <= '0;
      order_q <= '0;
      order_count_q <= '0;
      pick_q <= 1'b0;
    end else begin
      if (&ready) pick_q <= !pick_q;

      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int s = 0; s < IFETCH_SLOTS; s++) begin
          // Kill
          if (drop_now[t][s]) begin
            dropped_q[t][s] <= busy_q[t][s];
            done_q[t][s] <= 1'b0;
          end

          // Take the response, or discard it for a killed request
          if (rsp_valid_i && (rsp_thread == t[0]) && (rsp_slot == SLOT_W'(s))) begin
            busy_q[t][s] <= 1'b0;
            dropped_q[t][s] <= 1'b0;
            done_q[t][s] <= !(dropped_q[t][s] || drop_now[t][s]);
            data_q[t][s] <= rsp_data_i;
            error_q[t][s] <= rsp_error_i;
          end

          // Free the slot written to the fetch queue
          if (pop[t] && (slot_f3_o == SLOT_W'(s))) done_q[t][s] <= 1'b0;

          // Record the prediction
          if (predict_i && (predict_thread_i == t[0]) && (predict_slot_i == SLOT_W'(s))) begin
            request_t predicted;
            predicted = predict_data_i;
            predicted.valid = req_q[t][s].valid;
            predicted.thread = req_q[t][s].thread;
            predicted.pc = req_q[t][s].pc;
            predicted.dropped = req_q[t][s].dropped;
            predicted.restart = req_q[t][s].restart;
            req_q[t][s] <= predicted;
          end

          // Enter the accepted request
          if (accept_i && (accept_thread_i == t[0]) && (accept_slot_i == SLOT_W'(s))) begin
            busy_q[t][s] <= 1'b1;
            done_q[t][s] <= 1'b0;
            dropped_q[t][s] <= accept_dropped_i;
            req_q[t][s] <= '0;
            req_q[t][s].valid <= 1'b1;
            req_q[t][s].thread <= accept_thread_i;
            req_q[t][s].pc <= accept_pc_i;
            req_q[t][s].dropped <= accept_dropped_i;
            req_q[t][s].restart <= accept_restart_i;
          end
        end

        // Keep the request order of live slots
        if (flush_i[t] || (redirect_f3_i && (thread_f3_o == t[0]))) begin
          order_count_q[t] <= '0;
        end else begin
          logic [IFETCH_SLOTS-1:0][SLOT_W-1:0] order;
          logic [ORDER_CNT_W-1:0] count;
          order = order_q[t];
          count = order_count_q[t];
          if (pop[t]) begin
            for (int i = 0; i < IFETCH_SLOTS - 1; i++) order[i] = order[i+1];
            count = count - 1'b1;
          end
          if (accept_i && !accept_dropped_i && (accept_thread_i == t[0])) begin
            order[count] = accept_slot_i;
            count = count + 1'b1;
          end
          order_q[t] <= order;
          order_count_q[t] <= count;
        end
      end
    end
  end

endmodule
