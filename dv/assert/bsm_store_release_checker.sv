// Store release checker

module bsm_store_release_checker
  import bsm_pkg::*;
(
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input config_e                                             cfg_i,
    input lsu_dispatch_t [GROUP_WIDTH-1:0]                     dispatch_i,
    input exec_t                                               exec_i,
    input flush_t      [NUM_THREADS-1:0]                       flush_i,
    input complete_t   [            1:0]                       complete_o,
    input retire_t     [NUM_THREADS-1:0][GROUP_WIDTH-1:0]      retire_i,
    input store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0]      store_view_o,
    input logic        [       XLEN-1:0]                       dev_base_i,
    input logic        [       XLEN-1:0]                       dev_mask_i,
    input logic                                                dmem_req_valid_o,
    input logic                                                dmem_req_ready_i,
    input dmem_op_e                                            dmem_req_op_o,
    input logic                                                dmem_req_hart_o,
    input logic                                                dmem_req_device_o,
    input logic        [       XLEN-1:0]                       dmem_req_addr_o,
    input mem_size_e                                           dmem_req_size_o,
    input logic        [       XLEN-1:0]                       dmem_req_wdata_o,
    input bsm_lsu_pkg::lq_entry_t [LQ_ENTRIES-1:0]             lq_entry,
    input bsm_lsu_pkg::sq_entry_t [SQ_ENTRIES-1:0]             sq_entry
);

  localparam int unsigned LANE_W = $clog2(DMEM_STRB_W);
  localparam int unsigned AGREED_DEPTH = SQ_ENTRIES;
  localparam int unsigned AGREED_IDX_W = $clog2(AGREED_DEPTH);

  typedef struct packed {
    logic [XLEN-1:0] addr;
    mem_size_e       size;
    logic [XLEN-1:0] data;
  } agreed_t;

  function automatic logic [XLEN-1:0] stored_value(logic [XLEN-1:0] lane,
                                                   logic [LANE_W-1:0] offset, mem_size_e size);
    logic [XLEN-1:0] shifted;
    shifted = lane >> {offset, 3'b000};
    case (size)
      SIZE_B:  return {56'b0, shifted[7:0]};
      SIZE_H:  return {48'b0, shifted[15:0]};
      SIZE_W:  return {32'b0, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

  logic redundant;
  logic redundant_q;
  logic pair_store;
  logic store_sent;
  logic device_store;
  logic normal_store;
  logic device_retire;
  agreed_t [AGREED_DEPTH-1:0] agreed_q;
  logic [AGREED_IDX_W:0] agreed_count_q;
  agreed_t oldest;
  agreed_t [NUM_THREADS-1:0][ROB_ENTRIES-1:0] operands_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] operands_valid_q;
  logic pair_write;
  logic [NUM_THREADS-1:0] copy_found;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] load_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] store_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] amo_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] completed_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0][LQ_IDX_W-1:0] load_index_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0][SQ_IDX_W-1:0] store_index_q;

  // Find the store pairs that retire
  always_comb begin
    redundant = cfg_i == CFG_REDUNDANT;
    pair_store = 1'b0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (retire_i[0][k].valid && retire_i[0][k].is_store && (retire_i[0][k].fu != FU_AMO)) begin
        pair_store = redundant;
      end
    end
    normal_store = dmem_req_valid_o && (dmem_req_op_o == DOP_STORE) && !dmem_req_device_o;
    device_store = dmem_req_valid_o && (dmem_req_op_o == DOP_STORE) && dmem_req_device_o;
    store_sent = normal_store && dmem_req_ready_i;
    device_retire = (store_view_o[0][0].addr & dev_mask_i) == (dev_base_i & dev_mask_i);
    oldest = agreed_q[0];
  end

  // Queue the agreed stores in retirement order. A device store has left
  // before it retires, so it is not queued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redundant_q <= 1'b0;
      agreed_q <= '0;
      agreed_count_q <= '0;
    end else begin
      agreed_t [AGREED_DEPTH-1:0] queue;
      logic [AGREED_IDX_W:0] count;
      queue = agreed_q;
      count = agreed_count_q;
      redundant_q <= redundant;
      if (store_sent && (count != '0)) begin
        for (int i = 0; i < AGREED_DEPTH - 1; i++) queue[i] = queue[i+1];
        count = count - 1'b1;
      end
      if (pair_store && !device_retire && (count != (AGREED_IDX_W + 1)'(AGREED_DEPTH))) begin
        queue[count[AGREED_IDX_W-1:0]].addr = store_view_o[0][0].addr;
        queue[count[AGREED_IDX_W-1:0]].size = store_view_o[0][0].size;
        queue[count[AGREED_IDX_W-1:0]].data = store_view_o[0][0].data;
        count = count + 1'b1;
      end
      if (redundant != redundant_q) count = '0;
      agreed_q <= queue;
      agreed_count_q <= count;
    end
  end

  // Keep the kind, queue index and completion of each dispatched micro-op
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
      store_q <= '0;
      amo_q <= '0;
      completed_q <= '0;
      load_index_q <= '0;
      store_index_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (complete_o[p].valid) completed_q[complete_o[p].thread][complete_o[p].rob_idx] <= 1'b1;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (retire_i[t][k].valid) begin
            store_q[t][retire_i[t][k].rob_idx] <= 1'b0;
            amo_q[t][retire_i[t][k].rob_idx] <= 1'b0;
            completed_q[t][retire_i[t][k].rob_idx] <= 1'b0;
          end
        end
      end
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (dispatch_i[k].valid) begin
          load_q[dispatch_i[k].thread][dispatch_i[k].rob_idx] <= dispatch_i[k].is_load;
          store_q[dispatch_i[k].thread][dispatch_i[k].rob_idx] <= dispatch_i[k].is_store;
          amo_q[dispatch_i[k].thread][dispatch_i[k].rob_idx] <= dispatch_i[k].is_amo;
          completed_q[dispatch_i[k].thread][dispatch_i[k].rob_idx] <= 1'b0;
          load_index_q[dispatch_i[k].thread][dispatch_i[k].rob_idx] <= dispatch_i[k].lq_idx;
          store_index_q[dispatch_i[k].thread][dispatch_i[k].rob_idx] <= dispatch_i[k].sq_idx;
        end
      end
    end
  end

  // Keep the operands of each executed micro-op by its reorder-buffer entry
  // until the next dispatch to it, through a flush, because a head operation
  // that entered the port register is sent even if a flush follows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operands_q <= '0;
      operands_valid_q <= '0;
    end else begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (dispatch_i[k].valid) begin
          operands_valid_q[dispatch_i[k].thread][dispatch_i[k].rob_idx] <= 1'b0;
        end
      end
      if (exec_i.valid && !is_killed(flush_i, exec_i.payload.thread, exec_i.payload.br_mask)) begin
        operands_q[exec_i.payload.thread][exec_i.payload.rob_idx].addr
            <= exec_i.src1 + {{(XLEN - 32) {exec_i.payload.imm[31]}}, exec_i.payload.imm};
        operands_q[exec_i.payload.thread][exec_i.payload.rob_idx].size <= exec_i.payload.mem_size;
        operands_q[exec_i.payload.thread][exec_i.payload.rob_idx].data <= exec_i.src2;
        operands_valid_q[exec_i.payload.thread][exec_i.payload.rob_idx] <= 1'b1;
      end
    end
  end

  // Find a matching executed operation in each copy
  always_comb begin
    pair_write = dmem_req_valid_o && ((dmem_req_op_o inside {DOP_AMO, DOP_SC})
                                      || ((dmem_req_op_o == DOP_STORE) && dmem_req_device_o));
    for (int t = 0; t < NUM_THREADS; t++) begin
      copy_found[t] = 1'b0;
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        if (operands_valid_q[t][e] && (operands_q[t][e].addr == dmem_req_addr_o)
            && (operands_q[t][e].size == dmem_req_size_o)
            && (stored_value(dmem_req_wdata_o, dmem_req_addr_o[LANE_W-1:0], dmem_req_size_o)
                == stored_value(operands_q[t][e].data, '0, dmem_req_size_o))) begin
          copy_found[t] = 1'b1;
        end
      end
    end
  end

  // An executed micro-op uses the unit and queue entry of its dispatch
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   exec_i.valid |->
                   ((exec_i.payload.fu == FU_STORE)
                    == store_q[exec_i.payload.thread][exec_i.payload.rob_idx])
                   && ((exec_i.payload.fu == FU_AMO)
                       == amo_q[exec_i.payload.thread][exec_i.payload.rob_idx])
                   && ((exec_i.payload.fu == FU_LOAD)
                       == (load_q[exec_i.payload.thread][exec_i.payload.rob_idx]
                           && !amo_q[exec_i.payload.thread][exec_i.payload.rob_idx])));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   exec_i.valid && (exec_i.payload.fu == FU_STORE) |->
                   exec_i.payload.sq_idx
                   == store_index_q[exec_i.payload.thread][exec_i.payload.rob_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   exec_i.valid && (exec_i.payload.fu inside {FU_LOAD, FU_AMO}) |->
                   exec_i.payload.lq_idx
                   == load_index_q[exec_i.payload.thread][exec_i.payload.rob_idx]);

  // Dispatch writes only free queue entries
  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_alloc
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dispatch_i[k].valid && !flush_i[dispatch_i[k].thread].valid
                     && (dispatch_i[k].is_load || dispatch_i[k].is_amo) |->
                     !lq_entry[dispatch_i[k].lq_idx].valid);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dispatch_i[k].valid && !flush_i[dispatch_i[k].thread].valid
                     && dispatch_i[k].is_store && !dispatch_i[k].is_amo |->
                     !sq_entry[dispatch_i[k].sq_idx].valid);
  end

  // A store or AMO retires only as one dispatched to this unit, once the unit
  // has completed it, and a load or AMO with the load-queue index of its
  // dispatch. Retirement clears the store and AMO kinds, so that a later
  // micro-op of another unit in the same entry is not taken for one.
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_retire_thread
    for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_retire_slot
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       retire_i[t][k].valid && retire_i[t][k].is_store |->
                       store_q[t][retire_i[t][k].rob_idx]
                       && completed_q[t][retire_i[t][k].rob_idx]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       retire_i[t][k].valid && (retire_i[t][k].fu == FU_AMO) |->
                       amo_q[t][retire_i[t][k].rob_idx]
                       && completed_q[t][retire_i[t][k].rob_idx]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       retire_i[t][k].valid
                       && (retire_i[t][k].is_load || (retire_i[t][k].fu == FU_AMO)) |->
                       load_q[t][retire_i[t][k].rob_idx]
                       && (retire_i[t][k].lq_idx == load_index_q[t][retire_i[t][k].rob_idx]));
    end
  end

  // Both copies retire together, a store pair only when both views agree
  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     redundant |-> (retire_i[0][k].valid == retire_i[1][k].valid)
                                   && (!retire_i[0][k].valid
                                       || (retire_i[0][k].is_store == retire_i[1][k].is_store)));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pair_store |-> store_view_o[0][0].valid && store_view_o[1][0].valid
                                  && (store_view_o[0][0].addr == store_view_o[1][0].addr)
                                  && (store_view_o[0][0].size == store_view_o[1][0].size)
                                  && (store_view_o[0][0].data == store_view_o[1][0].data));

  // Only thread 0's copy of a write leaves
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   redundant && dmem_req_valid_o
                   && (dmem_req_op_o inside {DOP_STORE, DOP_AMO, DOP_SC}) |-> !dmem_req_hart_o);

  // A store leaves only as the oldest agreed pair not yet sent
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   redundant && redundant_q && normal_store
                   |-> (agreed_count_q != '0) && (dmem_req_addr_o == oldest.addr)
                       && (dmem_req_size_o == oldest.size)
                       && (stored_value(dmem_req_wdata_o, dmem_req_addr_o[LANE_W-1:0],
                                        dmem_req_size_o)
                           == stored_value(oldest.data, '0, oldest.size)));

  // A device store, AMO or SC leaves only while each copy holds an executed
  // operation with its address, size and stored bytes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   redundant && redundant_q && pair_write |-> copy_found == '1);

  cover property (@(posedge clk_i) disable iff (!rst_ni) redundant && store_sent);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  redundant && pair_write && (dmem_req_op_o inside {DOP_AMO, DOP_SC}));
  cover property (@(posedge clk_i) disable iff (!rst_ni) redundant && device_store);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  redundant && store_sent && (agreed_count_q > 1));

endmodule

bind bsm_lsu bsm_store_release_checker u_store_release_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .dispatch_i,
    .exec_i,
    .flush_i,
    .complete_o,
    .retire_i,
    .store_view_o,
    .dev_base_i,
    .dev_mask_i,
    .dmem_req_valid_o,
    .dmem_req_ready_i,
    .dmem_req_op_o,
    .dmem_req_hart_o,
    .dmem_req_device_o,
    .dmem_req_addr_o,
    .dmem_req_size_o,
    .dmem_req_wdata_o,
    .lq_entry,
    .sq_entry
);
