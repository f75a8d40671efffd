// Store release proof harness

module bsm_store_release_formal
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input lsu_dispatch_t [GROUP_WIDTH-1:0]              dispatch_i,
    input exec_t                                        exec_i,
    input retire_t       [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input logic          [NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_head_i,
    input logic          [NUM_THREADS-1:0][     XLEN-1:0] arch_pc_i,
    input flush_t        [NUM_THREADS-1:0]              flush_i,
    input br_clear_t     [            1:0]              br_clear_i,
    input logic          [NUM_THREADS-1:0]              store_release_allow_i,
    input logic                                         head_words_agree_i,
    input logic                                         dmem_req_ready_i,
    input logic                                         dmem_rsp_valid_i,
    input logic          [DMEM_ID_W-1:0]                dmem_rsp_id_i,
    input logic          [     XLEN-1:0]                dmem_rsp_rdata_i,
    input logic                                         dmem_rsp_error_i
);

  localparam int unsigned LANE_W = $clog2(DMEM_STRB_W);
  localparam int unsigned AGREED_DEPTH = 4;
  localparam int unsigned AGREED_IDX_W = $clog2(AGREED_DEPTH);
  localparam int unsigned AGE_W = 3;
  localparam int unsigned FLUSH_GAP = 3;
  localparam int unsigned ADDR_W = 6;
  localparam int unsigned DATA_W = 8;
  localparam int unsigned PC_W = 8;
  localparam logic [XLEN-1:0] DEVICE_BASE = XLEN'(32);
  localparam logic [XLEN-1:0] DEVICE_MASK = ~XLEN'(31);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    mem_size_e         size;
    logic [DATA_W-1:0] data;
  } agreed_t;

  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][LQ_IDX_W-1:0] lq_alloc_idx;
  logic [NUM_THREADS-1:0][GROUP_WIDTH-1:0][SQ_IDX_W-1:0] sq_alloc_idx;
  logic [NUM_THREADS-1:0][LQ_CNT_W-1:0] lq_free;
  logic [NUM_THREADS-1:0][SQ_CNT_W-1:0] sq_free;
  store_view_t [NUM_THREADS-1:0][STORE_VIEWS-1:0] store_view;
  complete_t [1:0] complete;
  logic dmem_req_valid;
  logic [DMEM_ID_W-1:0] dmem_req_id;
  dmem_op_e dmem_req_op;
  logic dmem_req_hart;
  logic dmem_req_device;
  logic [XLEN-1:0] dmem_req_addr;
  mem_size_e dmem_req_size;
  logic [XLEN-1:0] dmem_req_wdata;
  logic [DMEM_STRB_W-1:0] dmem_req_strb;

  // Dispatch and retire one micro-op per group, and keep each thread's
  // reorder-buffer indices in its half of the buffer, as the redundant
  // configuration splits it. On the proof-size build the top index bit
  // names the half.
  lsu_dispatch_t [GROUP_WIDTH-1:0] dispatch;
  retire_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire;
  logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_head;

  always_comb begin
    dispatch = dispatch_i;
    retire = retire_i;
    rob_head = rob_head_i;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (k > 0) dispatch[k].valid = 1'b0;
      dispatch[k].rob_idx[ROB_IDX_W-1] = dispatch_i[k].thread;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_head[t][ROB_IDX_W-1] = t[0];
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (k > 0) retire[t][k].valid = 1'b0;
        retire[t][k].rob_idx[ROB_IDX_W-1] = t[0];
      end
    end
  end

  // Drive the upper address, data and PC bits to zero. A constant reaches
  // further into the unit than an assumption does, so the solver has fewer
  // bits to follow.
  exec_t exec;
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_pc;
  logic [XLEN-1:0] rsp_rdata;

  always_comb begin
    exec = exec_i;
    exec.src1 = XLEN'(exec_i.src1[ADDR_W-1:0]);
    exec.src2 = XLEN'(exec_i.src2[DATA_W-1:0]);
    exec.payload.imm = '0;
    exec.payload.pc = XLEN'(exec_i.payload.pc[PC_W-1:0]);
    exec.payload.rob_idx[ROB_IDX_W-1] = exec_i.payload.thread;
    for (int t = 0; t < NUM_THREADS; t++) arch_pc[t] = XLEN'(arch_pc_i[t][PC_W-1:0]);
    rsp_rdata = XLEN'(dmem_rsp_rdata_i[DATA_W-1:0]);
  end

  bsm_lsu u_lsu (
      .clk_i,
      .rst_ni,
      .cfg_i                (CFG_REDUNDANT),
      .dispatch_i           (dispatch),
      .lq_alloc_idx_o       (lq_alloc_idx),
      .sq_alloc_idx_o       (sq_alloc_idx),
      .lq_free_o            (lq_free),
      .sq_free_o            (sq_free),
      .exec_i               (exec),
      .ready_o              (),
      .wakeup_o             (),
      .load_confirm_o       (),
      .wb_o                 (),
      .complete_o           (complete),
      .refetch_o            (),
      .retire_i             (retire),
      .rob_head_i           (rob_head),
      .arch_pc_i            (arch_pc),
      .mark_pending_o       (),
      .flush_i,
      .br_clear_i,
      .store_release_allow_i,
      .head_words_agree_i,
      .halted_i             (1'b0),
      .access_stop_i        (1'b0),
      .dev_base_i           (DEVICE_BASE),
      .dev_mask_i           (DEVICE_MASK),
      .sq_drained_o         (),
      .idle_o               (),
      .performed_pending_o  (),
      .pending_preg_o       (),
      .store_view_o         (store_view),
      .store_err_addr_o     (),
      .err_o                (),
      .dmem_req_valid_o     (dmem_req_valid),
      .dmem_req_ready_i,
      .dmem_req_id_o        (dmem_req_id),
      .dmem_req_op_o        (dmem_req_op),
      .dmem_req_amo_o       (),
      .dmem_req_hart_o      (dmem_req_hart),
      .dmem_req_device_o    (dmem_req_device),
      .dmem_req_addr_o      (dmem_req_addr),
      .dmem_req_size_o      (dmem_req_size),
      .dmem_req_wdata_o     (dmem_req_wdata),
      .dmem_req_strb_o      (dmem_req_strb),
      .dmem_rsp_valid_i,
      .dmem_rsp_id_i,
      .dmem_rsp_rdata_i     (rsp_rdata),
      .dmem_rsp_error_i
  );

  // Read the queue entries for the allocation rule
  lq_entry_t [LQ_ENTRIES-1:0] lq_entry;
  sq_entry_t [SQ_ENTRIES-1:0] sq_entry;

  assign lq_entry = u_lsu.lq_entry;
  assign sq_entry = u_lsu.sq_entry;

  // Take the stored bytes of a lane-aligned write, right-aligned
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

  // Start from reset and stay out of it
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Dispatch one thread per group into the indices the queues offered, and an
  // AMO as a load, as bsm_thread_select does. The queues offer only free
  // entries, because a thread retires its loads and stores in the order of
  // their dispatch, but the harness does not order retirement, so it states
  // the rule on the entries (bsm_store_release_checker).
  always_comb begin
    int stores;
    int loads;
    logic thread;
    stores = 0;
    loads = 0;
    thread = dispatch[0].thread;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (dispatch[k].valid) begin
        assume (dispatch[k].thread == thread);
        assume (dispatch[k].is_load + dispatch[k].is_store <= 1);
        if (dispatch[k].is_amo) assume (dispatch[k].is_load);
        if (dispatch[k].is_store && !dispatch[k].is_amo) begin
          assume (dispatch[k].sq_idx == sq_alloc_idx[thread][stores]);
          if (!flush_i[thread].valid) assume (!sq_entry[dispatch[k].sq_idx].valid);
          stores++;
        end
        if (dispatch[k].is_load || dispatch[k].is_amo) begin
          assume (dispatch[k].lq_idx == lq_alloc_idx[thread][loads]);
          if (!flush_i[thread].valid) assume (!lq_entry[dispatch[k].lq_idx].valid);
          loads++;
        end
        for (int j = 0; j < k; j++) begin
          if (dispatch[j].valid) assume (dispatch[j].rob_idx != dispatch[k].rob_idx);
        end
      end
    end
    assume (SQ_CNT_W'(stores) <= sq_free[thread]);
    assume (LQ_CNT_W'(loads) <= lq_free[thread]);
  end

  // Remember the queue index of each dispatched store by its reorder-buffer
  // entry, and which entries are live and executed
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0][SQ_IDX_W-1:0] store_index_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0][LQ_IDX_W-1:0] load_index_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] live_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] executed_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] plain_store_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] store_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] amo_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] load_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] completed_q;
  logic [NUM_THREADS-1:0][FLUSH_GAP-1:0] flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_index_q <= '0;
      load_index_q <= '0;
      live_q <= '0;
      executed_q <= '0;
      plain_store_q <= '0;
      store_q <= '0;
      amo_q <= '0;
      load_q <= '0;
      completed_q <= '0;
      flushed_q <= {NUM_THREADS{FLUSH_GAP'(1) << (FLUSH_GAP - 1)}};
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        flushed_q[t] <= {flushed_q[t][FLUSH_GAP-2:0], flush_i[t].valid};
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (retire[t][k].valid) live_q[t][retire[t][k].rob_idx] <= 1'b0;
        end
        if (flush_i[t].valid) live_q[t] <= '0;
      end
      if (exec.valid) executed_q[exec.payload.thread][exec.payload.rob_idx] <= 1'b1;
      for (int p = 0; p < 2; p++) begin
        if (complete[p].valid) completed_q[complete[p].thread][complete[p].rob_idx] <= 1'b1;
      end
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (dispatch[k].valid && !flush_i[dispatch[k].thread].valid) begin
          live_q[dispatch[k].thread][dispatch[k].rob_idx] <= 1'b1;
          executed_q[dispatch[k].thread][dispatch[k].rob_idx] <= 1'b0;
          completed_q[dispatch[k].thread][dispatch[k].rob_idx] <= 1'b0;
          store_q[dispatch[k].thread][dispatch[k].rob_idx] <= dispatch[k].is_store;
          amo_q[dispatch[k].thread][dispatch[k].rob_idx] <= dispatch[k].is_amo;
          load_q[dispatch[k].thread][dispatch[k].rob_idx] <= dispatch[k].is_load;
          plain_store_q[dispatch[k].thread][dispatch[k].rob_idx]
              <= dispatch[k].is_store && !dispatch[k].is_amo;
          store_index_q[dispatch[k].thread][dispatch[k].rob_idx] <= dispatch[k].sq_idx;
          load_index_q[dispatch[k].thread][dispatch[k].rob_idx] <= dispatch[k].lq_idx;
        end
      end
    end
  end

  // Execute each live micro-op once, with the unit and queue entry of its
  // dispatch, which the issue queue carries in the payload (checked by
  // bsm_store_release_checker in the top-level runs). Use thread and recovery
  // flushes only. A flushed thread dispatches nothing for FLUSH_GAP cycles, the
  // time its next group takes from decode. After reset only the first cycle,
  // in which the unit takes its configuration, is kept free of dispatch. The
  // core waits longer, but the shorter wait lets the bounded check reach
  // stores on the data port. A store reaches the head of the reorder buffer
  // only as its thread's oldest uncommitted one.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (flush_i[t].valid) assume (flush_i[t].kind != FLUSH_BRANCH);
      assume (flush_i[t] == decode_flush(flush_i[t]));
    end
    for (int b = 0; b < 2; b++) assume (br_clear_i[b] == decode_clear(br_clear_i[b]));
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (dispatch[k].valid) begin
        assume (!live_q[dispatch[k].thread][dispatch[k].rob_idx]);
        assume (flushed_q[dispatch[k].thread] == '0);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (live_q[t][rob_head[t]] && plain_store_q[t][rob_head[t]]) begin
        assume (store_view[t][0].valid && (store_view[t][0].rob_idx == rob_head[t]));
      end
    end
    if (exec.valid) begin
      assume ((exec.src1 & ((XLEN'(1) << exec.payload.mem_size) - 1'b1)) == '0);
      assume (live_q[exec.payload.thread][exec.payload.rob_idx]);
      assume (!executed_q[exec.payload.thread][exec.payload.rob_idx]);
      assume ((exec.payload.fu == FU_STORE)
              == plain_store_q[exec.payload.thread][exec.payload.rob_idx]);
      assume ((exec.payload.fu == FU_AMO)
              == amo_q[exec.payload.thread][exec.payload.rob_idx]);
      assume ((exec.payload.fu == FU_LOAD)
              == (load_q[exec.payload.thread][exec.payload.rob_idx]
                  && !amo_q[exec.payload.thread][exec.payload.rob_idx]));
      if (exec.payload.fu == FU_STORE) begin
        assume (exec.payload.sq_idx
                == store_index_q[exec.payload.thread][exec.payload.rob_idx]);
      end
      if (exec.payload.fu inside {FU_LOAD, FU_AMO}) begin
        assume (exec.payload.lq_idx
                == load_index_q[exec.payload.thread][exec.payload.rob_idx]);
      end
    end
  end

  // Retire distinct entries from slot 0, as bsm_rob does (retire_order proof,
  // bsm_retire_order_checker). A live entry retires with the store and AMO kind
  // of its dispatch, a load or AMO with the load-queue index of its dispatch,
  // and a store or AMO only after this unit completed it,
  // because the reorder buffer keeps both from dispatch and retires only
  // complete entries (bsm_store_release_checker). An entry this unit does not
  // hold retires as an operation of another unit. Retire both copies of each
  // instruction together, a store pair only when both store views show it and
  // agree, at most one store per thread.
  logic pair_store;

  always_comb begin
    pair_store = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (retire[t][k].valid) begin
          if (k > 0) assume (retire[t][k-1].valid);
          for (int j = 0; j < k; j++) assume (retire[t][j].rob_idx != retire[t][k].rob_idx);
          if (live_q[t][retire[t][k].rob_idx]) begin
            assume (retire[t][k].is_store == store_q[t][retire[t][k].rob_idx]);
            assume ((retire[t][k].fu == FU_AMO) == amo_q[t][retire[t][k].rob_idx]);
            if (retire[t][k].is_load || (retire[t][k].fu == FU_AMO)) begin
              assume (load_q[t][retire[t][k].rob_idx]);
              assume (retire[t][k].lq_idx == load_index_q[t][retire[t][k].rob_idx]);
            end
            if (store_q[t][retire[t][k].rob_idx] || amo_q[t][retire[t][k].rob_idx]) begin
              assume (completed_q[t][retire[t][k].rob_idx]);
            end
          end else begin
            assume (!retire[t][k].is_store && !retire[t][k].is_load);
            assume (!(retire[t][k].fu inside {FU_LOAD, FU_STORE, FU_AMO}));
          end
        end
      end
    end
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      assume (retire[0][k].valid == retire[1][k].valid);
      assume (retire[0][k].is_store == retire[1][k].is_store);
      assume (retire[0][k].fu == retire[1][k].fu);
      if (retire[0][k].valid && retire[0][k].is_store && (retire[0][k].fu != FU_AMO)) begin
        pair_store = 1'b1;
        for (int j = 0; j < k; j++) begin
          assume (!(retire[0][j].valid && retire[0][j].is_store));
        end
        for (int t = 0; t < NUM_THREADS; t++) begin
          assume (store_view[t][0].valid && store_view[t][0].addr_valid);
          assume (retire[t][k].rob_idx == store_view[t][0].rob_idx);
          assume (live_q[t][store_view[t][0].rob_idx] && executed_q[t][store_view[t][0].rob_idx]);
          assume (retire[t][k].sq_idx == store_index_q[t][store_view[t][0].rob_idx]);
          assume (!flush_i[t].valid);
        end
      end
    end
  end

  // Answer only outstanding requests, none before the hit latency
  logic [DMEM_IDS-1:0] outstanding_q;
  logic [DMEM_IDS-1:0][AGE_W-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      age_q <= '0;
    end else begin
      for (int i = 0; i < DMEM_IDS; i++) begin
        if (outstanding_q[i] && (age_q[i] != '1)) age_q[i] <= age_q[i] + 1'b1;
      end
      if (dmem_rsp_valid_i) outstanding_q[dmem_rsp_id_i] <= 1'b0;
      if (dmem_req_valid && dmem_req_ready_i) begin
        outstanding_q[dmem_req_id] <= 1'b1;
        age_q[dmem_req_id] <= AGE_W'(1);
      end
    end
  end

  always_comb begin
    if (dmem_rsp_valid_i) begin
      assume (outstanding_q[dmem_rsp_id_i]);
      assume (age_q[dmem_rsp_id_i] >= AGE_W'(DMEM_HIT_LATENCY));
    end
  end

  // Queue the retired store of each copy in retirement order. The copies are
  // not assumed to agree, so the release gate must compare them.
  agreed_t [NUM_THREADS-1:0][AGREED_DEPTH-1:0] agreed_q;
  logic [AGREED_IDX_W:0] agreed_count_q;
  logic store_sent;
  logic write_on_port;
  agreed_t [NUM_THREADS-1:0] oldest;

  assign store_sent = dmem_req_valid && dmem_req_ready_i && (dmem_req_op == DOP_STORE)
                    && !dmem_req_device;
  assign write_on_port = dmem_req_valid && (dmem_req_op inside {DOP_STORE, DOP_AMO, DOP_SC});
  assign oldest[0] = agreed_q[0][0];
  assign oldest[1] = agreed_q[1][0];

  // Skip the retirement of a device store, which has already left
  logic device_retire;

  assign device_retire = (store_view[0][0].addr & DEVICE_MASK) == (DEVICE_BASE & DEVICE_MASK);

  // Retire a device store only after it was sent, with its response
  logic device_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) device_sent_q <= 1'b0;
    else if (dmem_req_valid && dmem_req_ready_i && (dmem_req_op == DOP_STORE) && dmem_req_device)
      device_sent_q <= 1'b1;
    else if (pair_store) device_sent_q <= 1'b0;
  end

  always_comb begin
    if (pair_store && device_retire) assume (device_sent_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agreed_q <= '0;
      agreed_count_q <= '0;
    end else begin
      agreed_t [NUM_THREADS-1:0][AGREED_DEPTH-1:0] queue;
      logic [AGREED_IDX_W:0] count;
      queue = agreed_q;
      count = agreed_count_q;
      if (store_sent && (count != '0)) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int i = 0; i < AGREED_DEPTH - 1; i++) queue[t][i] = queue[t][i+1];
        end
        count = count - 1'b1;
      end
      if (pair_store && !device_retire && (count != (AGREED_IDX_W + 1)'(AGREED_DEPTH))) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          queue[t][count[AGREED_IDX_W-1:0]].addr = store_view[t][0].addr[ADDR_W-1:0];
          queue[t][count[AGREED_IDX_W-1:0]].size = store_view[t][0].size;
          queue[t][count[AGREED_IDX_W-1:0]].data = store_view[t][0].data[DATA_W-1:0];
        end
        count = count + 1'b1;
      end
      agreed_q <= queue;
      agreed_count_q <= count;
    end
  end

  // Only thread 0's copy of a write leaves
  always_comb begin
    if (rst_ni && write_on_port) assert (!dmem_req_hart);
  end

  // Keep the operands of each executed micro-op by its reorder-buffer entry
  // until the next dispatch to the entry. They are kept through a flush,
  // because a head operation counts as performed once it enters the port
  // register and is then sent even if a flush follows.
  // Keep the data in its byte lanes, shifted as the address stage shifts it.
  // Comparing lanes under the byte mask states the same as comparing the
  // stored bytes, and it saves the solver from undoing a shift.
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    mem_size_e         size;
    logic [XLEN-1:0]   lane;
  } kept_t;

  kept_t [NUM_THREADS-1:0][ROB_ENTRIES-1:0] operands_q;
  logic [NUM_THREADS-1:0][ROB_ENTRIES-1:0] operands_valid_q;

  always_ff @(posedge clk_i) begin
    if (exec.valid) begin
      operands_q[exec.payload.thread][exec.payload.rob_idx].addr <= exec.src1[ADDR_W-1:0];
      operands_q[exec.payload.thread][exec.payload.rob_idx].size <= exec.payload.mem_size;
      operands_q[exec.payload.thread][exec.payload.rob_idx].lane
          <= exec.src2 << {exec.src1[LANE_W-1:0], 3'b000};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operands_valid_q <= '0;
    end else begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (dispatch[k].valid) operands_valid_q[dispatch[k].thread][dispatch[k].rob_idx] <= 1'b0;
      end
      if (exec.valid) operands_valid_q[exec.payload.thread][exec.payload.rob_idx] <= 1'b1;
    end
  end

  // A device store, AMO or SC leaves only when each copy holds an executed
  // micro-op with its address, size and stored bytes
  logic pair_write;
  logic [NUM_THREADS-1:0] copy_found;

  assign pair_write = dmem_req_valid && ((dmem_req_op inside {DOP_AMO, DOP_SC})
                                         || ((dmem_req_op == DOP_STORE) && dmem_req_device));

  function automatic logic operands_match(kept_t operands, logic valid, logic [XLEN-1:0] addr,
                                          mem_size_e size, logic [XLEN-1:0] lane);
    logic [XLEN-1:0] mask;
    mask = strb_bits(strb_of(addr[LANE_W-1:0], size));
    return valid && (XLEN'(operands.addr) == addr) && (operands.size == size)
        && ((lane & mask) == (operands.lane & mask));
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      copy_found[t] = 1'b0;
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        if (operands_match(operands_q[t][e], operands_valid_q[t][e], dmem_req_addr, dmem_req_size,
                           dmem_req_wdata)) begin
          copy_found[t] = 1'b1;
        end
      end
    end
  end

  // Check device stores and AMOs in one proof and SCs in another, each to the
  // depth that first reaches it, and plain stores in a third
`ifdef STORE_RELEASE_PAIR
  always_comb begin
    if (rst_ni && pair_write && (dmem_req_op != DOP_SC)) assert (copy_found == '1);
  end
`elsif STORE_RELEASE_SC
  always_comb begin
    if (rst_ni && pair_write && (dmem_req_op == DOP_SC)) assert (copy_found == '1);
  end
`endif

`ifndef STORE_RELEASE_PAIR
`ifndef STORE_RELEASE_SC
  // A store leaves only as the oldest retired pair not yet sent, and only
  // when both copies of it agree
  always_comb begin
    if (rst_ni && dmem_req_valid && (dmem_req_op == DOP_STORE) && !dmem_req_device) begin
      assert (agreed_count_q != '0);
      for (int t = 0; t < NUM_THREADS; t++) begin
        assert (dmem_req_addr == XLEN'(oldest[t].addr));
        assert (dmem_req_size == oldest[t].size);
        assert (stored_value(dmem_req_wdata, dmem_req_addr[LANE_W-1:0], dmem_req_size)
                == stored_value(XLEN'(oldest[t].data), '0, oldest[t].size));
      end
    end
  end

  // Never overflow the agreed queue
  always_comb begin
    if (rst_ni) assert (!(pair_store && !device_retire && !store_sent
                          && (agreed_count_q == (AGREED_IDX_W + 1)'(AGREED_DEPTH))));
  end
`endif
`endif

  // Reach each kind of write, for a cover run
  always_comb begin
    if (rst_ni) begin
      cover (store_sent);
      cover (pair_write && dmem_req_ready_i && (dmem_req_op == DOP_STORE));
      cover (pair_write && dmem_req_ready_i && (dmem_req_op == DOP_AMO));
      cover (pair_write && dmem_req_ready_i && (dmem_req_op == DOP_SC));
    end
  end

endmodule
