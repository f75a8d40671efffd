// Store release checker

module bsm_store_release_checker
  import bsm_pkg::*;
(
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input config_e                                             cfg_i,
    input retire_t     [NUM_THREADS-1:0][GROUP_WIDTH-1:0]      retire_i,
    input store_view_t [NUM_THREADS-1:0]                       store_view_o,
    input logic        [       XLEN-1:0]                       dev_base_i,
    input logic        [       XLEN-1:0]                       dev_mask_i,
    input logic                                                dmem_req_valid_o,
    input logic                                                dmem_req_ready_i,
    input dmem_op_e                                            dmem_req_op_o,
    input logic                                                dmem_req_hart_o,
    input logic                                                dmem_req_device_o,
    input logic        [       XLEN-1:0]                       dmem_req_addr_o,
    input mem_size_e                                           dmem_req_size_o,
    input logic        [       XLEN-1:0]                       dmem_req_wdata_o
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
    device_retire = (store_view_o[0].addr & dev_mask_i) == (dev_base_i & dev_mask_i);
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
        queue[count[AGREED_IDX_W-1:0]].addr = store_view_o[0].addr;
        queue[count[AGREED_IDX_W-1:0]].size = store_view_o[0].size;
        queue[count[AGREED_IDX_W-1:0]].data = store_view_o[0].data;
        count = count + 1'b1;
      end
      if (redundant != redundant_q) count = '0;
      agreed_q <= queue;
      agreed_count_q <= count;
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
                   pair_store |-> store_view_o[0].valid && store_view_o[1].valid
                                  && (store_view_o[0].addr == store_view_o[1].addr)
                                  && (store_view_o[0].size == store_view_o[1].size)
                                  && (store_view_o[0].data == store_view_o[1].data));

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

  cover property (@(posedge clk_i) disable iff (!rst_ni) redundant && store_sent);
  cover property (@(posedge clk_i) disable iff (!rst_ni) redundant && device_store);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  redundant && store_sent && (agreed_count_q > 1));

endmodule

bind bsm_lsu bsm_store_release_checker u_store_release_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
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
    .dmem_req_wdata_o
);
