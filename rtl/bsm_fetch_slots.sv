// Fetch port slots and response buffers

module bsm_fetch_slots
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned ROOM_W = FQ_CNT_W + 2
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            load_i,
    input  logic                                            load_thread_i,
    input  logic       [      SLOT_W-1:0]                   load_slot_i,
    input  request_t                                        load_req_i,
    input  logic                                            load_predicted_i,
    input  logic       [        XLEN-1:0]                   load_next_i,
    input  logic                                            load_dropped_i,
    input  logic                                            predict_i,
    input  logic                                            predict_thread_i,
    input  logic       [      SLOT_W-1:0]                   predict_slot_i,
    input  request_t                                        predict_data_i,
    input  logic                                            drop_i,
    input  logic                                            drop_thread_i,
    input  logic       [      SLOT_W-1:0]                   drop_slot_i,
    input  logic                                            rsp_valid_i,
    input  logic       [ IFETCH_ID_W-1:0]                   rsp_id_i,
    input  logic       [FETCH_DATA_W-1:0]                   rsp_data_i,
    input  logic                                            rsp_error_i,
    input  logic       [ NUM_THREADS-1:0]                   flush_i,
    input  logic                                            redirect_f3_i,
    output logic       [ NUM_THREADS-1:0][IFETCH_SLOTS-1:0] taken_o,
    output logic       [ NUM_THREADS-1:0][IFETCH_SLOTS-1:0] busy_o,
    output logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0] dropped_o,
    output logic       [ NUM_THREADS-1:0][      ROOM_W-1:0] inflight_o,
    output logic                                            valid_f3_o,
    output logic                                            thread_f3_o,
    output logic       [      SLOT_W-1:0]                   slot_f3_o,
    output request_t                                        req_f3_o,
    output logic       [FETCH_DATA_W-1:0]                   data_f3_o,
    output lane_t      [FETCH_INSTRS-1:0]                   lane_f3_o,
    output logic       [        XLEN-1:0]                   next_block_f3_o,
    output logic                                            error_f3_o,
    output logic                                            rsp_discard_o
);

  localparam int unsigned ORDER_CNT_W = $clog2(IFETCH_SLOTS + 1);
  localparam int unsigned INSTRS_W = $clog2((IFETCH_SLOTS + 1) * FETCH_INSTRS + 1);

  // Slot state: waiting on the port, or holding a response for fetch 3
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   busy_q;
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   done_q;
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   dropped_q;
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   predicted_q;
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0][ BLOCK_CNT_W-1:0] count_q;
  request_t   [ NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   req_q;
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0][FETCH_DATA_W-1:0] data_q;
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0]                   error_q;

  // Live slots of each thread in request order
  logic       [ NUM_THREADS-1:0][IFETCH_SLOTS-1:0][      SLOT_W-1:0] order_q;
  logic       [ NUM_THREADS-1:0][ ORDER_CNT_W-1:0]                   order_count_q;

  // Block in fetch 3, taken out of its slot in the cycle before, in lanes
  logic                                                              f3_valid_q;
  logic                                                              f3_thread_q;
  logic       [      SLOT_W-1:0]                                     f3_slot_q;
  request_t                                                          f3_req_q;
  logic       [FETCH_DATA_W-1:0]                                     f3_data_q;
  logic                                                              f3_error_q;
  lane_t      [FETCH_INSTRS-1:0]                                     f3_lane_q;
  logic       [        XLEN-1:0]                                     f3_next_block_q;

  logic       [ NUM_THREADS-1:0][      SLOT_W-1:0]                   head_slot;
  logic       [ NUM_THREADS-1:0]                                     head_arriving;
  logic       [ NUM_THREADS-1:0]                                     head_predicted;
  logic       [ NUM_THREADS-1:0][        XLEN-1:0]                   head_pc;
  logic       [ NUM_THREADS-1:0][FETCH_SLOT_W-1:0]                   head_start;
  logic       [ NUM_THREADS-1:0][FETCH_DATA_W-1:0]                   head_data;
  logic       [ NUM_THREADS-1:0]                                     head_error;
  logic       [   NUM_THREADS:0][FETCH_DATA_W-1:0]                   source_data;
  logic       [   NUM_THREADS:0][        XLEN-1:0]                   source_pc;
  predecode_t [   NUM_THREADS:0][FETCH_INSTRS-1:0]                   source_decode;
  predecode_t [ NUM_THREADS-1:0][FETCH_INSTRS-1:0]                   head_decode;
  logic       [ NUM_THREADS-1:0][  SLOT_COUNT-1:0][        XLEN-1:0] next_block_q;
  logic       [ NUM_THREADS-1:0]                                     ready;
  logic       [ NUM_THREADS-1:0]                                     take;
  logic       [ NUM_THREADS-1:0]                                     kill_now;
  logic                                                              pick_q;
  logic                                                              pick_valid;
  logic                                                              pick_thread;
  logic       [      SLOT_W-1:0]                                     pick_slot;
  request_t                                                          pick_req;
  logic       [FETCH_DATA_W-1:0]                                     pick_data;
  logic                                                              pick_error;
  lane_t      [FETCH_INSTRS-1:0]                                     pick_lane;
  logic       [        XLEN-1:0]                                     pick_next_block;
  logic                                                              rsp_thread;
  logic       [      SLOT_W-1:0]                                     rsp_slot;

  assign rsp_thread = rsp_id_i[SLOT_W+:THREAD_W];
  assign rsp_slot   = rsp_id_i[SLOT_W-1:0];

  // Merge a prediction into the request it belongs to, which keeps only a few
  // fields of the request
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic request_t add_prediction(request_t request, request_t prediction);
    request_t result;
    result = prediction;
    result.valid = request.valid;
    result.thread = request.thread;
    result.pc = request.pc;
    result.dropped = request.dropped;
    result.restart = request.restart;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Put a block's slots in fetch order, from its start slot on
  function automatic logic [FETCH_INSTRS-1:0][ILEN-1:0] data_lanes(
      logic [FETCH_INSTRS-1:0][ILEN-1:0] data, logic [FETCH_SLOT_W-1:0] start);
    logic [FETCH_INSTRS-1:0][ILEN-1:0] lanes;
    for (int k = 0; k < FETCH_INSTRS; k++) lanes[k] = data[start+FETCH_SLOT_W'(k)];
    return lanes;
  endfunction

  function automatic predecode_t [FETCH_INSTRS-1:0] decode_lanes(
      predecode_t [FETCH_INSTRS-1:0] decode, logic [FETCH_SLOT_W-1:0] start);
    predecode_t [FETCH_INSTRS-1:0] lanes;
    for (int k = 0; k < FETCH_INSTRS; k++) lanes[k] = decode[start+FETCH_SLOT_W'(k)];
    return lanes;
  endfunction

  // Pick the thread whose oldest live request has its response and its
  // prediction, or gets them now, alternating. The block moves into the fetch 3 register, so fetch 3
  // starts from flops. The flush broadcast comes from a register and keeps a
  // flushed thread out of the pick, but a predecode redirect comes too late.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_slot[t] = order_q[t][0];
      head_arriving[t] = (order_count_q[t] != '0) && rsp_valid_i && (rsp_thread == t[0])
                       && (rsp_slot == head_slot[t]);
      head_predicted[t] = predicted_q[t][head_slot[t]]
                        || (predict_i && (predict_thread_i == t[0]) && (predict_slot_i == head_slot[t]));
      ready[t] = (order_count_q[t] != '0) && (done_q[t][head_slot[t]] || head_arriving[t])
               && head_predicted[t] && !flush_i[t];
    end
    pick_thread = (&ready) ? pick_q : ready[1];
    pick_valid  = |ready;
    pick_slot   = head_slot[pick_thread];
    for (int t = 0; t < NUM_THREADS; t++) take[t] = pick_valid && (pick_thread == t[0]);
  end

  // Take the head block of each thread from the port or from its slot, in
  // lanes. The start slot comes from the slot's request, so the rotation
  // selects are known early and the port data passes one mux more.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_pc[t] = req_q[t][head_slot[t]].pc;
      head_start[t] = head_pc[t][BLOCK_W-1:2];
      source_data[t] = data_lanes(data_q[t][head_slot[t]], head_start[t]);
      source_pc[t] = head_pc[t];
      if (head_arriving[t]) begin
        head_data[t]  = data_lanes(rsp_data_i, head_start[t]);
        head_error[t] = rsp_error_i;
      end else begin
        head_data[t]  = source_data[t];
        head_error[t] = error_q[t][head_slot[t]];
      end
    end
    source_data[NUM_THREADS] = rsp_data_i;
    source_pc[NUM_THREADS]   = head_pc[rsp_thread];
  end

  // Predecode the stored head block of each thread and the block on the port,
  // a cycle ahead of fetch 3. The port data is decoded apart from the stored
  // blocks, so the late response only picks a result. The stored blocks are
  // decoded in lanes and the port block in slots.
  for (genvar b = 0; b <= NUM_THREADS; b++) begin : g_source
    for (genvar j = 0; j < FETCH_INSTRS; j++) begin : g_predecode
      logic [ILEN-1:0] instr;
      logic [FETCH_SLOT_W-1:0] slot;
      logic [XLEN-1:0] slot_pc;
      logic [XLEN-1:0] jal_offset;

      if (b < NUM_THREADS) begin : g_lane
        assign slot = head_start[b] + FETCH_SLOT_W'(j);
      end else begin : g_slot
        assign slot = FETCH_SLOT_W'(j);
      end

      assign instr = source_data[b][j*ILEN+:ILEN];
      assign slot_pc = {source_pc[b][XLEN-1:BLOCK_W], slot, 2'b00};
      assign jal_offset = {
        {(XLEN - 21) {instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0
      };
      assign source_decode[b][j].jal_target = prefix_add(slot_pc, jal_offset);

      bsm_predecode u_predecode (
          .instr_i     (instr),
          .ctrl_o      (source_decode[b][j].ctrl),
          .needs_ckpt_o(source_decode[b][j].needs_ckpt),
          .writes_rd_o (source_decode[b][j].writes_rd),
          .is_load_o   (source_decode[b][j].is_load),
          .is_store_o  (source_decode[b][j].is_store),
          .iq_o        (source_decode[b][j].iq),
          .is_jal_o    (source_decode[b][j].is_jal)
      );
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_decode[t] = head_arriving[t] ? decode_lanes(source_decode[NUM_THREADS], head_start[t])
                                        : source_decode[t];
    end
  end

  // Choose the picked thread's block, with a prediction of this cycle
  always_comb begin
    pick_req = req_q[pick_thread][pick_slot];
    if (predict_i && (predict_thread_i == pick_thread) && (predict_slot_i == pick_slot)) begin
      pick_req = add_prediction(pick_req, predict_data_i);
    end
    pick_data = head_data[pick_thread];
    pick_error = head_error[pick_thread];
    pick_next_block = next_block_q[pick_thread][pick_slot];
  end

  // Give each lane of the picked block its slot, so that fetch 3 reads no
  // start slot
  always_comb begin
    logic [FETCH_SLOT_W:0] slot;
    for (int k = 0; k < FETCH_INSTRS; k++) begin
      slot = {1'b0, head_start[pick_thread]} + (FETCH_SLOT_W + 1)'(k);
      pick_lane[k].decode = head_decode[pick_thread][k];
      pick_lane[k].slot = slot[FETCH_SLOT_W-1:0];
      pick_lane[k].fetched = !slot[FETCH_SLOT_W];
      pick_lane[k].block_end = (slot == (FETCH_SLOT_W + 1)'(FETCH_INSTRS - 1));
    end
  end

  // Kill every request of a flushed thread, and every request behind a
  // predecode redirect. A block picked for fetch 3 in that cycle is dropped,
  // which keeps the late redirect off the pick.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_now[t] = flush_i[t] || (redirect_f3_i && (f3_thread_q == t[0]));
    end
  end

  // Report the slots that the request stage cannot take, and the room that
  // live requests and the block in fetch 3 still hold in the fetch queue
  always_comb begin
    logic [INSTRS_W-1:0] instrs;
    for (int t = 0; t < NUM_THREADS; t++) begin
      instrs = '0;
      for (int s = 0; s < IFETCH_SLOTS; s++) begin
        taken_o[t][s] = busy_q[t][s] || done_q[t][s];
        busy_o[t][s]  = busy_q[t][s];
        if ((busy_q[t][s] && !dropped_q[t][s]) || done_q[t][s]) begin
          instrs = instrs + INSTRS_W'(count_q[t][s]);
        end
      end
      if (f3_valid_q && (f3_thread_q == t[0]))
        instrs = instrs + INSTRS_W'(block_count(f3_req_q, 1'b1));
      inflight_o[t] = ROOM_W'(instrs);
    end
  end

  assign dropped_o = dropped_q;

  assign rsp_discard_o = rsp_valid_i && (dropped_q[rsp_thread][rsp_slot] || kill_now[rsp_thread]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
      dropped_q <= '0;
      predicted_q <= '0;
      count_q <= '0;
      req_q <= '0;
      next_block_q <= '0;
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
          if (kill_now[t]) begin
            dropped_q[t][s] <= busy_q[t][s];
            done_q[t][s] <= 1'b0;
          end

          // Kill a guessed request
          if (drop_i && (drop_thread_i == t[0]) && (drop_slot_i == SLOT_W'(s))) begin
            dropped_q[t][s] <= busy_q[t][s];
            done_q[t][s] <= 1'b0;
          end

          // Take the response, or discard it for a killed request
          if (rsp_valid_i && (rsp_thread == t[0]) && (rsp_slot == SLOT_W'(s))) begin
            busy_q[t][s] <= 1'b0;
            dropped_q[t][s] <= 1'b0;
            done_q[t][s] <= !(dropped_q[t][s] || kill_now[t]
                              || (drop_i && (drop_thread_i == t[0]) && (drop_slot_i == SLOT_W'(s))));
            data_q[t][s] <= rsp_data_i;
            error_q[t][s] <= rsp_error_i;
          end

          // Free the slot whose block moves to fetch 3
          if (take[t] && (pick_slot == SLOT_W'(s))) done_q[t][s] <= 1'b0;

          // Record the prediction of a request sent ahead of it
          if (predict_i && (predict_thread_i == t[0]) && (predict_slot_i == SLOT_W'(s))) begin
            req_q[t][s] <= add_prediction(req_q[t][s], predict_data_i);
            predicted_q[t][s] <= 1'b1;
            count_q[t][s] <= block_count(add_prediction(req_q[t][s], predict_data_i), 1'b1);
          end

          // Enter the loaded request
          if (load_i && (load_thread_i == t[0]) && (load_slot_i == SLOT_W'(s))) begin
            busy_q[t][s] <= 1'b1;
            done_q[t][s] <= 1'b0;
            dropped_q[t][s] <= load_dropped_i;
            predicted_q[t][s] <= load_predicted_i;
            count_q[t][s] <= block_count(load_req_i, load_predicted_i);
            req_q[t][s] <= load_req_i;
            req_q[t][s].valid <= 1'b1;
            req_q[t][s].thread <= load_thread_i;
            req_q[t][s].dropped <= load_dropped_i;
            next_block_q[t][s] <= load_next_i;
          end
        end

        // Keep the request order of live slots. A dropped guess is always the
        // youngest entry.
        begin
          logic [IFETCH_SLOTS-1:0][SLOT_W-1:0] order;
          logic [ORDER_CNT_W-1:0] count;
          order = order_q[t];
          count = order_count_q[t];
          if (kill_now[t]) begin
            count = '0;
          end else begin
            if (take[t]) begin
              for (int i = 0; i < IFETCH_SLOTS - 1; i++) order[i] = order[i+1];
              count = count - 1'b1;
            end
            if (drop_i && (drop_thread_i == t[0]) && (count != '0)) begin
              count = count - 1'b1;
            end
          end
          if (load_i && !load_dropped_i && (load_thread_i == t[0])) begin
            order[count] = load_slot_i;
            count = count + 1'b1;
          end
          order_q[t] <= order;
          order_count_q[t] <= count;
        end
      end
    end
  end

  // Fetch 3 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
      f3_thread_q <= 1'b0;
      f3_slot_q <= '0;
      f3_req_q <= '0;
      f3_data_q <= '0;
      f3_error_q <= 1'b0;
      f3_lane_q <= '0;
      f3_next_block_q <= '0;
    end else begin
      f3_valid_q <= pick_valid && !kill_now[pick_thread];
      if (pick_valid) begin
        f3_thread_q <= pick_thread;
        f3_slot_q <= pick_slot;
        f3_req_q <= pick_req;
        f3_data_q <= pick_data;
        f3_error_q <= pick_error;
        f3_lane_q <= pick_lane;
        f3_next_block_q <= pick_next_block;
      end
    end
  end

  assign valid_f3_o  = f3_valid_q;
  assign thread_f3_o = f3_thread_q;
  assign slot_f3_o   = f3_slot_q;
  assign req_f3_o    = f3_req_q;
  assign data_f3_o   = f3_data_q;
  assign error_f3_o  = f3_error_q;
  assign lane_f3_o   = f3_lane_q;
  assign next_block_f3_o = f3_next_block_q;

endmodule
