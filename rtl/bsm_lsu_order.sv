// Memory ordering marks

module bsm_lsu_order
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  flush_t    [    NUM_THREADS-1:0]               flush_i,
    input  lq_entry_t [     LQ_ENTRIES-1:0]               lq_entry_i,
    input  logic      [    NUM_THREADS-1:0][LQ_IDX_W-1:0] lq_head_i,
    input  logic                                          store_valid_i,
    input  logic                                          store_thread_i,
    input  logic      [       SQ_IDX_W-1:0]               store_sq_idx_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [           XLEN-1:0]               store_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [    DMEM_STRB_W-1:0]               store_strb_i,
    input  logic                                          load_valid_i,
    input  logic                                          load_thread_i,
    input  logic      [       LQ_IDX_W-1:0]               load_lq_idx_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [           XLEN-1:0]               load_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [    DMEM_STRB_W-1:0]               load_strb_i,
    input  logic                                          atomic_valid_i,
    input  logic                                          atomic_thread_i,
    input  logic      [       LQ_IDX_W-1:0]               atomic_lq_idx_i,
    input  logic      [           XLEN-1:0]               atomic_addr_i,
    input  logic      [    DMEM_STRB_W-1:0]               atomic_strb_i,
    input  logic                                          atomic_pair_i,
    input  logic      [       LQ_IDX_W-1:0]               atomic_twin_lq_idx_i,
    output refetch_t                                      refetch_o,
    output logic      [    NUM_THREADS-1:0]               mark_pending_o,
    output logic                                          train_o,
    output logic      [LOAD_WAIT_IDX_W-1:0]               train_idx_o
);

  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq_idx;
  } mark_t;

  // Hit vectors of one search, registered between compare and pick
  typedef struct packed {
    logic [LQ_ENTRIES-1:0] hits;
    logic                  thread;
  } search_t;

  mark_t [NUM_THREADS-1:0] mark_q, mark_d;
  logic turn_q;
  logic pick;
  logic delivered;
  struct packed {
    logic                   valid;
    logic                   thread;
    logic [LQ_IDX_W-1:0]    lq_idx;
    logic [XLEN-1:0]        addr;
    logic [DMEM_STRB_W-1:0] strb;
    logic                   pair;
    logic [LQ_IDX_W-1:0]    twin_lq_idx;
  } atomic_q;
  search_t store_d, store_q;
  search_t load_d, load_q;
  search_t atomic_d, atomic_hits_q;
  logic [LQ_ENTRIES-1:0] twin_d, twin_q;
  logic [NUM_THREADS-1:0] searching;
  logic [NUM_THREADS-1:0] pending_q;

  // Oldest entry of a load-queue vector, entries at or above the head first
  function automatic logic [LQ_IDX_W:0] oldest_of(logic [LQ_ENTRIES-1:0] vec,
                                                  logic [LQ_IDX_W-1:0] head);
    logic found;
    logic [LQ_IDX_W-1:0] index;
    found = 1'b0;
    index = '0;
    for (int e = LQ_ENTRIES - 1; e >= 0; e--) begin
      if (vec[e] && LQ_IDX_W'(e) < head) begin
        found = 1'b1;
        index = LQ_IDX_W'(e);
      end
    end
    for (int e = LQ_ENTRIES - 1; e >= 0; e--) begin
      if (vec[e] && LQ_IDX_W'(e) >= head) begin
        found = 1'b1;
        index = LQ_IDX_W'(e);
      end
    end
    return {found, index};
  endfunction

  function automatic logic lq_older(logic [LQ_IDX_W-1:0] a, logic [LQ_IDX_W-1:0] b,
                                    logic [LQ_IDX_W-1:0] head);
    if ((a >= head) != (b >= head)) return a >= head;
    return a < b;
  endfunction

  // Compare the store, load and atomic addresses with every load-queue entry
  always_comb begin
    store_d.thread  = store_thread_i;
    load_d.thread   = load_thread_i;
    atomic_d.thread = atomic_q.thread;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      logic same_bytes_store;
      logic same_bytes_load;
      logic same_bytes_atomic;
      same_bytes_atomic = lq_entry_i[e].addr[XLEN-1:LANE_OFS_W] == atomic_q.addr[XLEN-1:LANE_OFS_W] &&
          (lq_entry_i[e].strb & atomic_q.strb) != '0;
      atomic_d.hits[e] = atomic_q.valid && lq_entry_i[e].valid &&
          lq_entry_i[e].thread == atomic_q.thread && lq_entry_i[e].executed &&
          LQ_IDX_W'(e) != atomic_q.lq_idx && same_bytes_atomic;
      twin_d[e] = atomic_q.valid && atomic_q.pair && lq_entry_i[e].valid &&
          lq_entry_i[e].thread && lq_entry_i[e].executed && LQ_IDX_W'(e) != atomic_q.twin_lq_idx &&
          same_bytes_atomic;
      same_bytes_store = lq_entry_i[e].addr[XLEN-1:LANE_OFS_W] == store_addr_i[XLEN-1:LANE_OFS_W] &&
          (lq_entry_i[e].strb & store_strb_i) != '0;
      same_bytes_load = lq_entry_i[e].addr[XLEN-1:LANE_OFS_W] == load_addr_i[XLEN-1:LANE_OFS_W] &&
          (lq_entry_i[e].strb & load_strb_i) != '0;
      store_d.hits[e] = store_valid_i &&
          lq_entry_i[e].valid && lq_entry_i[e].thread == store_thread_i && lq_entry_i[e].executed &&
          lq_entry_i[e].older[store_sq_idx_i] && same_bytes_store;
      load_d.hits[e] = load_valid_i && lq_entry_i[e].valid &&
          lq_entry_i[e].thread == load_thread_i && lq_entry_i[e].executed &&
          LQ_IDX_W'(e) != load_lq_idx_i &&
          lq_older(load_lq_idx_i, LQ_IDX_W'(e), lq_head_i[load_thread_i]) && same_bytes_load;
    end

    // Note the threads whose marks are on the way
    searching = '0;
    if (store_d.hits != '0) searching[store_d.thread] = 1'b1;
    if (load_d.hits != '0) searching[load_d.thread] = 1'b1;
    if (atomic_d.hits != '0) searching[atomic_d.thread] = 1'b1;
    if (twin_d != '0) searching[1] = 1'b1;
  end

  // Pick the oldest of each thread's registered hits and waiting mark. The
  // vectors of a thread are merged first, so one search finds the oldest.
  always_comb begin
    logic [LQ_ENTRIES-1:0] live;
    logic [LQ_IDX_W:0] store_oldest;
    logic [NUM_THREADS-1:0][LQ_ENTRIES-1:0] merged;
    logic [NUM_THREADS-1:0][LQ_IDX_W:0] oldest;
    for (int e = 0; e < LQ_ENTRIES; e++) live[e] = lq_entry_i[e].valid;

    // Train on the oldest load that a store overtook
    store_oldest = oldest_of(store_q.hits & live, lq_head_i[store_q.thread]);
    train_o = store_oldest[LQ_IDX_W];
    train_idx_o = lq_pick(lq_entry_i, store_oldest[LQ_IDX_W-1:0]).pc_idx;

    // Drop a mark whose load is gone or that leaves in this cycle, also when
    // this cycle's broadcast kills its load, which keeps the broadcast off
    // the mark registers
    for (int t = 0; t < NUM_THREADS; t++) begin
      merged[t] = '0;
      if (mark_q[t].valid && !(delivered && pick == t[0])) merged[t][mark_q[t].lq_idx] = 1'b1;
      if (store_q.thread == t[0]) merged[t] = merged[t] | store_q.hits;
      if (load_q.thread == t[0]) merged[t] = merged[t] | load_q.hits;
      if (atomic_hits_q.thread == t[0]) merged[t] = merged[t] | atomic_hits_q.hits;
      if (t == 1) merged[t] = merged[t] | twin_q;
    end

    // Keep only the oldest mark of a thread, since its refetch also covers younger loads
    for (int t = 0; t < NUM_THREADS; t++) begin
      oldest[t] = oldest_of(merged[t] & live, lq_head_i[t]);
      mark_d[t].valid = oldest[t][LQ_IDX_W];
      mark_d[t].lq_idx = oldest[t][LQ_IDX_W-1:0];
    end
  end

  // Deliver one mark per cycle, taking turns when both threads have one
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    lq_entry_t marked;
    // verilator lint_on UNUSEDSIGNAL
    if (mark_q[0].valid && mark_q[1].valid) pick = turn_q;
    else pick = mark_q[1].valid;
    marked = lq_pick(lq_entry_i, mark_q[pick].lq_idx);
    delivered = mark_q[pick].valid && marked.valid;
    refetch_o = '0;
    refetch_o.valid = delivered && !is_killed(flush_i, pick, marked.br_mask);
    refetch_o.thread = pick;
    refetch_o.rob_idx = marked.rob_idx;
  end

  // Hold retirement of a thread's loads while a hit vector or a mark of the
  // thread waits. The flop is set from the compare, so the gate also covers
  // the cycle in which the vector is registered and not yet picked.
  assign mark_pending_o = pending_q;

  // Remember a performed atomic, whose younger loads may have read the old value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q        <= '0;
      atomic_q      <= '0;
      turn_q        <= 1'b0;
      store_q       <= '0;
      load_q        <= '0;
      atomic_hits_q <= '0;
      twin_q        <= '0;
      pending_q     <= '0;
    end else begin
      mark_q <= mark_d;
      store_q <= store_d;
      load_q <= load_d;
      atomic_hits_q <= atomic_d;
      twin_q <= twin_d;
      for (int t = 0; t < NUM_THREADS; t++) pending_q[t] <= mark_d[t].valid || searching[t];
      if (delivered) turn_q <= !pick;
      atomic_q.valid <= atomic_valid_i;
      atomic_q.thread <= atomic_thread_i;
      atomic_q.lq_idx <= atomic_lq_idx_i;
      atomic_q.addr <= atomic_addr_i;
      atomic_q.strb <= atomic_strb_i;
      atomic_q.pair <= atomic_pair_i;
      atomic_q.twin_lq_idx <= atomic_twin_lq_idx_i;
    end
  end

endmodule
