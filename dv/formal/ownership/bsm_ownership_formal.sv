// Register ownership proof harness

module bsm_ownership_formal
  import bsm_pkg::*;
#(
    localparam int unsigned ARCH_REGS = RENAMED_AREGS,
    localparam int unsigned SPARE = NUM_PREGS / 2 - ARCH_REGS,
    localparam int unsigned PTR_W = PREG_W + 1,
    localparam int unsigned POS_W = $clog2(SPARE + 1),
    localparam int unsigned MAPPED = NUM_THREADS * ARCH_REGS,
    localparam int unsigned LOAD_CYCLES = (SPARE + GROUP_WIDTH - 1) / GROUP_WIDTH,
    localparam int unsigned INIT_W = $clog2(LOAD_CYCLES + 1),
    localparam int unsigned VALUES = NUM_THREADS * (ARCH_REGS + SPARE)
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        pop_thread_i,
    input logic      [GROUP_WIDTH-1:0]                 pop_write_i,
    input logic      [GROUP_WIDTH-1:0]                 pop_ckpt_i,
    input logic      [GROUP_WIDTH-1:0][    AREG_W-1:0] pop_rd_i,
    input logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_write_i,
    input logic      [NUM_THREADS-1:0]                 kill_i,
    input logic      [NUM_THREADS-1:0][ CKPT_ID_W-1:0] kill_ckpt_i,
    input logic      [NUM_THREADS-1:0]                 thread_flush_i,
    input br_clear_t [            1:0]                 br_clear_i
);

  typedef logic [PTR_W:0] ptr_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ARCH_REGS:1][PREG_W-1:0] map_t;

  // Start in reset, then run
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Rename model state
  logic     [     INIT_W-1:0]                           init_q;
  map_t     [NUM_THREADS-1:0]                           comm_q;
  logic     [NUM_THREADS-1:0][      SPARE-1:0][AREG_W-1:0] rd_q;
  pos_t     [NUM_THREADS-1:0]                           count_q;
  br_mask_t [NUM_THREADS-1:0]                           busy_q;
  pos_t     [NUM_THREADS-1:0][  NUM_CKPTS-1:0]          ckpt_pos_q;
  ptr_t     [NUM_THREADS-1:0][  NUM_CKPTS-1:0]          ckpt_ptr_q;
  br_mask_t [NUM_THREADS-1:0][  NUM_CKPTS-1:0]          older_q;
  logic                                                 ready;

  // Free-list and register-state ports
  logic     [NUM_THREADS-1:0][GROUP_CNT_W-1:0]          fl_pop_count;
  logic     [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W:0] fl_head;
  ptr_t     [NUM_THREADS-1:0]                           fl_spec_ptr;
  logic     [NUM_THREADS-1:0]                           fl_restore;
  ptr_t     [NUM_THREADS-1:0]                           fl_restore_ptr;
  logic     [NUM_THREADS-1:0]                           fl_thread_flush;
  logic     [NUM_THREADS-1:0][GROUP_CNT_W-1:0]          fl_commit_count;
  logic     [NUM_THREADS-1:0][GROUP_WIDTH-1:0]          fl_push_valid;
  logic     [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] fl_push_preg;
  logic     [GROUP_WIDTH-1:0]                           pop_valid;
  logic     [GROUP_WIDTH-1:0][PREG_W-1:0]               pop_preg;
  br_mask_t [GROUP_WIDTH-1:0]                           pop_mask;
  logic     [NUM_THREADS-1:0][GROUP_WIDTH-1:0]          ret_valid;
  logic     [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] ret_prd;
  logic     [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] ret_old;
  br_mask_t [NUM_THREADS-1:0]                           release_mask;
  logic     [     MAPPED-1:0]                           set_valid;
  logic     [     MAPPED-1:0][PREG_W-1:0]               set_preg;
  logic     [  NUM_PREGS-1:0]                           alloc;

  // Next model state
  map_t     [NUM_THREADS-1:0]                           comm_d;
  logic     [NUM_THREADS-1:0][      SPARE-1:0][AREG_W-1:0] rd_d;
  pos_t     [NUM_THREADS-1:0]                           count_d;
  br_mask_t [NUM_THREADS-1:0]                           busy_d;
  pos_t     [NUM_THREADS-1:0][  NUM_CKPTS-1:0]          ckpt_pos_d;
  ptr_t     [NUM_THREADS-1:0][  NUM_CKPTS-1:0]          ckpt_ptr_d;
  br_mask_t [NUM_THREADS-1:0][  NUM_CKPTS-1:0]          older_d;
  br_mask_t [NUM_THREADS-1:0]                           clear_mask;
  logic     [NUM_THREADS-1:0]                           flushed;

  assign ready = init_q == INIT_W'(LOAD_CYCLES);

  // Free-list and register state
  logic [NUM_THREADS-1:0][PTR_W-1:0] commit;
  logic [NUM_THREADS-1:0][PTR_W-1:0] spec;
  logic [NUM_THREADS-1:0][PTR_W-1:0] tail;
  logic [NUM_THREADS-1:0][(1 << PREG_W)-1:0][PREG_W:0] entries;
  logic [NUM_PREGS-1:0] inflight;
  logic [NUM_PREGS-1:0] owner;
  br_mask_t [NUM_PREGS-1:0] tag;

  assign commit[0] = g_freelist[0].u_freelist.commit_q[PTR_W-1:0];
  assign commit[1] = g_freelist[1].u_freelist.commit_q[PTR_W-1:0];
  assign spec[0] = g_freelist[0].u_freelist.spec_q[PTR_W-1:0];
  assign spec[1] = g_freelist[1].u_freelist.spec_q[PTR_W-1:0];
  assign tail[0] = g_freelist[0].u_freelist.tail_q[PTR_W-1:0];
  assign tail[1] = g_freelist[1].u_freelist.tail_q[PTR_W-1:0];
  assign entries[0] = g_freelist[0].u_freelist.entry_q;
  assign entries[1] = g_freelist[1].u_freelist.entry_q;
  assign inflight = u_regstate.inflight_q;
  assign owner = u_regstate.owner_q;
  // Check the tag that squash and release use, including a pop's late mask
  for (genvar p = 0; p < NUM_PREGS; p++) begin : g_tag
    assign tag[p] = u_regstate.g_preg[p].tag;
  end

  function automatic logic [PREG_W-1:0] window_entry(int t, logic [PTR_W-1:0] index);
    logic [PREG_W:0] entry;
    entry = entries[t][index[PREG_W-1:0]];
    return entry[PREG_W-1:0];
  endfunction

  function automatic ptr_t with_parity(logic [PTR_W-1:0] value);
    return {^value, value};
  endfunction

  function automatic logic [CKPT_ID_W-1:0] lowest_free(br_mask_t busy);
    logic [CKPT_ID_W-1:0] id;
    id = '0;
    for (int c = NUM_CKPTS - 1; c >= 0; c--) begin
      if (!busy[c]) id = CKPT_ID_W'(c);
    end
    return id;
  endfunction

  // Rename model
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_mask[t] = '0;
      for (int b = 0; b < 2; b++) begin
        if (br_clear_i[b].valid && br_clear_i[b].thread == t[0]) begin
          clear_mask[t][br_clear_i[b].ckpt_id] = 1'b1;
        end
      end
      flushed[t] = kill_i[t] || thread_flush_i[t];
    end

    pop_valid = '0;
    pop_preg = '0;
    pop_mask = '0;
    fl_pop_count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      map_t comm;
      pos_t retired;

      comm_d[t] = comm_q[t];
      rd_d[t] = rd_q[t];
      count_d[t] = count_q[t];
      busy_d[t] = busy_q[t] & ~clear_mask[t];
      ckpt_pos_d[t] = ckpt_pos_q[t];
      ckpt_ptr_d[t] = ckpt_ptr_q[t];
      older_d[t] = older_q[t];
      release_mask[t] = clear_mask[t];
      fl_restore[t] = 1'b0;
      fl_restore_ptr[t] = '0;
      fl_thread_flush[t] = 1'b0;

      // Retire the oldest writers, each freeing its old mapping. Slots without a
      // writer stand for retiring micro-ops that write no register.
      comm = comm_q[t];
      retired = '0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        logic [PREG_W-1:0] prd;
        logic [AREG_W-1:0] rd;
        prd = window_entry(t, commit[t] + PTR_W'(retired));
        rd = rd_q[t][retired];
        ret_valid[t][k] = ready && retire_write_i[t][k];
        ret_prd[t][k] = prd;
        ret_old[t][k] = comm[rd];
        if (ret_valid[t][k]) begin
          comm[rd] = prd;
          retired = retired + 1'b1;
        end
      end
      fl_commit_count[t] = GROUP_CNT_W'(retired);
      comm_d[t] = comm;
      for (int i = 0; i < SPARE; i++) begin
        rd_d[t][i] = (i + int'(retired) < SPARE) ? rd_q[t][i+int'(retired)] : '0;
      end
      count_d[t] = count_q[t] - retired;
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (busy_q[t][c]) ckpt_pos_d[t][c] = ckpt_pos_q[t][c] - retired;
      end
      fl_push_valid[t] = ret_valid[t];
      fl_push_preg[t] = ret_old[t];

      // Kill the writers behind a checkpoint and release it and younger ones
      if (ready && kill_i[t]) begin
        fl_restore[t] = 1'b1;
        fl_restore_ptr[t] = ckpt_ptr_q[t][kill_ckpt_i[t]];
        count_d[t] = ckpt_pos_q[t][kill_ckpt_i[t]] - retired;
        release_mask[t][kill_ckpt_i[t]] = 1'b1;
        for (int c = 0; c < NUM_CKPTS; c++) begin
          if (older_q[t][kill_ckpt_i[t]][c]) release_mask[t][c] = 1'b1;
        end
        busy_d[t] = busy_q[t] & ~release_mask[t];
      end

      // Squash every writer that did not retire
      if (ready && thread_flush_i[t]) begin
        fl_thread_flush[t] = 1'b1;
        count_d[t] = '0;
        release_mask[t] = '1;
        busy_d[t] = '0;
      end

      for (int c = 0; c < NUM_CKPTS; c++) begin
        for (int d = 0; d < NUM_CKPTS; d++) begin
          if (!busy_d[t][c] || !busy_d[t][d]) older_d[t][c][d] = 1'b0;
        end
      end
    end

    // Pop one group of the renaming thread
    if (ready && !flushed[pop_thread_i]) begin
      logic [GROUP_CNT_W-1:0] pops;
      br_mask_t group_ckpts;
      br_mask_t taken;
      logic [PTR_W-1:0] spec;
      pos_t position;

      pops = '0;
      group_ckpts = '0;
      taken = busy_q[pop_thread_i];
      spec = fl_spec_ptr[pop_thread_i][PTR_W-1:0];
      position = count_d[pop_thread_i];
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        pop_mask[k] = (busy_q[pop_thread_i] & ~clear_mask[pop_thread_i]) | group_ckpts;
        if (pop_write_i[k]) begin
          logic [PREG_W:0] entry;
          entry = fl_head[pop_thread_i][pops];
          pop_valid[k] = 1'b1;
          pop_preg[k] = entry[PREG_W-1:0];
          rd_d[pop_thread_i][position] = pop_rd_i[k];
          position = position + 1'b1;
          pops = pops + 1'b1;
        end
        if (pop_ckpt_i[k]) begin
          logic [CKPT_ID_W-1:0] id;
          id = lowest_free(taken);
          taken[id] = 1'b1;
          busy_d[pop_thread_i][id] = 1'b1;
          ckpt_pos_d[pop_thread_i][id] = position;
          ckpt_ptr_d[pop_thread_i][id] = with_parity(spec + PTR_W'(pops));
          older_d[pop_thread_i][id] = '0;
          for (int c = 0; c < NUM_CKPTS; c++) begin
            older_d[pop_thread_i][c][id] = busy_q[pop_thread_i][c] & ~clear_mask[pop_thread_i][c]
                | group_ckpts[c];
          end
          group_ckpts[id] = 1'b1;
        end
      end
      fl_pop_count[pop_thread_i] = pops;
      count_d[pop_thread_i] = position;
    end

    // Load the reset mappings at once and the free lists three registers per cycle
    set_valid = '0;
    set_preg = '0;
    if (!ready) begin
      if (init_q == '0) set_valid = '1;
      for (int v = 0; v < MAPPED; v++) set_preg[v] = PREG_W'(v);
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (int'(init_q) * GROUP_WIDTH < SPARE) begin
          for (int k = 0; k < GROUP_WIDTH; k++) begin
            fl_push_valid[t][k] = int'(init_q) * GROUP_WIDTH + k < SPARE;
            fl_push_preg[t][k] = PREG_W'(MAPPED + t * SPARE + int'(init_q) * GROUP_WIDTH + k);
          end
        end
      end
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int a = 1; a <= ARCH_REGS; a++) comm_q[t][a] <= PREG_W'(t * ARCH_REGS + a - 1);
      end
      rd_q <= '0;
      count_q <= '0;
      busy_q <= '0;
      ckpt_pos_q <= '0;
      ckpt_ptr_q <= '0;
      older_q <= '0;
    end else begin
      if (!ready) init_q <= init_q + 1'b1;
      comm_q <= comm_d;
      rd_q <= rd_d;
      count_q <= count_d;
      busy_q <= busy_d;
      ckpt_pos_q <= ckpt_pos_d;
      ckpt_ptr_q <= ckpt_ptr_d;
      older_q <= older_d;
    end
  end

  // Units under proof
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_freelist
    bsm_rename_freelist u_freelist (
        .clk_i,
        .rst_ni,
        .clear_i         (1'b0),
        .pop_count_i     (fl_pop_count[t]),
        .head_o          (fl_head[t]),
        .spec_ptr_o      (fl_spec_ptr[t]),
        .spec_ptr_err_o  (),
        .commit_ptr_err_o(),
        .tail_ptr_err_o  (),
        .restore_i       (fl_restore[t]),
        .restore_ptr_i   (fl_restore_ptr[t]),
        .thread_flush_i  (fl_thread_flush[t]),
        .commit_count_i  (fl_commit_count[t]),
        .push_valid_i    (fl_push_valid[t]),
        .push_preg_i     (fl_push_preg[t]),
        .count_o         ()
    );
  end

  bsm_rename_regstate #(
      .NUM_SET(MAPPED)
  ) u_regstate (
      .clk_i,
      .rst_ni,
      .clear_i       (1'b0),
      .pop_valid_i   (pop_valid),
      .pop_preg_i    (pop_preg),
      .pop_mask_i    (pop_mask),
      .pop_thread_i  (pop_thread_i),
      .free_valid_i  (ret_valid),
      .free_preg_i   (ret_old),
      .retire_valid_i(ret_valid),
      .retire_preg_i (ret_prd),
      .restore_i     (fl_restore),
      .restore_ckpt_i(kill_ckpt_i),
      .thread_flush_i(fl_thread_flush),
      .release_i     (release_mask),
      .set_valid_i   (set_valid),
      .set_preg_i    (set_preg),
      .set_ready_i   ('1),
      .wakeup_i      ('0),
      .load_confirm_i('0),
      .alloc_o       (alloc),
      .ready_o       (),
      .wake_o        ()
  );

  // Environment rules of rename's interface
  always_comb begin
    if (ready) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        // Retire in order, only writers whose checkpoints have all resolved
        assume ($countones(retire_write_i[t]) <= int'(count_q[t]));
        for (int c = 0; c < NUM_CKPTS; c++) begin
          if (busy_q[t][c] && !clear_mask[t][c]) begin
            assume ($countones(retire_write_i[t]) <= int'(ckpt_pos_q[t][c]));
          end
        end

        // Kill and release only checkpoints in use, never with a flush of the thread
        if (kill_i[t]) assume (busy_q[t][kill_ckpt_i[t]] && !thread_flush_i[t]);
        if (flushed[t]) assume (clear_mask[t] == '0);
        assume ((clear_mask[t] & ~busy_q[t]) == '0);
      end

      // Rename only within the free registers and checkpoints of the thread
      assume ($countones(pop_write_i) <= SPARE - int'(count_q[pop_thread_i]));
      assume ($countones(pop_ckpt_i) <= NUM_CKPTS - $countones(busy_q[pop_thread_i]));
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (pop_write_i[k]) assume (pop_rd_i[k] != '0 && 32'(pop_rd_i[k]) <= ARCH_REGS);
      end
    end
  end

  // Window of each thread, oldest first: writers in flight, then free registers
  logic [NUM_THREADS-1:0][SPARE-1:0][PREG_W-1:0] window;
  logic [VALUES-1:0][PREG_W-1:0] held;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < SPARE; i++) window[t][i] = window_entry(t, commit[t] + PTR_W'(i));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 1; a <= ARCH_REGS; a++) held[t*ARCH_REGS+a-1] = comm_q[t][a];
      for (int i = 0; i < SPARE; i++) held[NUM_THREADS*ARCH_REGS+t*SPARE+i] = window[t][i];
    end
  end

  // Ownership properties
  logic windows_distinct;
  logic free_unallocated;
  logic flight_owned;
  logic none_lost;
  logic windows_sized;

  always_comb begin
    windows_distinct = 1'b1;
    for (int v = NUM_THREADS * ARCH_REGS; v < VALUES; v++) begin
      if (32'(held[v]) >= NUM_PREGS) windows_distinct = 1'b0;
      for (int w = NUM_THREADS * ARCH_REGS; w < v; w++) begin
        if (held[v] == held[w]) windows_distinct = 1'b0;
      end
    end

    free_unallocated = 1'b1;
    flight_owned = 1'b1;
    windows_sized = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < SPARE; i++) begin
        if (i >= int'(count_q[t]) && alloc[window[t][i]]) free_unallocated = 1'b0;
        if (i < int'(count_q[t]) && !(alloc[window[t][i]] && inflight[window[t][i]]
            && owner[window[t][i]] == t[0])) begin
          flight_owned = 1'b0;
        end
      end
      if (tail[t] - commit[t] != PTR_W'(SPARE)) windows_sized = 1'b0;
      if (spec[t] - commit[t] != PTR_W'(count_q[t])) windows_sized = 1'b0;
    end

    none_lost = 1'b1;
    for (int p = 0; p < NUM_PREGS; p++) begin
      logic found;
      found = alloc[p];
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int i = 0; i < SPARE; i++) begin
          if (i >= int'(count_q[t]) && window[t][i] == PREG_W'(p)) found = 1'b1;
        end
      end
      if (!found) none_lost = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && ready) begin
      assert (windows_distinct);
      assert (free_unallocated);
      assert (flight_owned);
      assert (none_lost);
      assert (windows_sized);
    end
  end

  // Induction strengthening: committed maps, tags and checkpoints
  //
  // Define OWNERSHIP_INDUCTION to add these for a run in prove mode. They are
  // left out of the bounded check, which they slow past its time budget.
`ifdef OWNERSHIP_INDUCTION
  logic maps_distinct;
  logic maps_committed;
  logic tags_match;
  logic ckpts_match;
  logic model_sane;
  logic committed_mapped;
  logic inflight_placed;
  logic write_index_match;

  // Each free list writes its pushes at the registered copies of tail + k
  always_comb begin
    write_index_match = 1'b1;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (g_freelist[0].u_freelist.write_index_q[k][PREG_W-1:0] != tail[0][PREG_W-1:0] + PREG_W'(k)
          || g_freelist[1].u_freelist.write_index_q[k][PREG_W-1:0]
          != tail[1][PREG_W-1:0] + PREG_W'(k)) begin
        write_index_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) assert (write_index_match);
  end

  always_comb begin
    committed_mapped = 1'b1;
    inflight_placed = 1'b1;
    for (int p = 0; p < NUM_PREGS; p++) begin
      logic mapped;
      logic placed;
      mapped = 1'b0;
      placed = 1'b0;
      for (int v = 0; v < NUM_THREADS * ARCH_REGS; v++) begin
        if (held[v] == PREG_W'(p)) mapped = 1'b1;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int i = 0; i < SPARE; i++) begin
          if (i < int'(count_q[t]) && owner[p] == t[0] && window[t][i] == PREG_W'(p)) placed = 1'b1;
        end
      end
      if (alloc[p] && !inflight[p] && !mapped) committed_mapped = 1'b0;
      if (inflight[p] && !placed) inflight_placed = 1'b0;
    end
  end

  always_comb begin
    maps_distinct = 1'b1;
    maps_committed = 1'b1;
    for (int v = 0; v < VALUES; v++) begin
      if (32'(held[v]) >= NUM_PREGS) maps_distinct = 1'b0;
      for (int w = 0; w < v; w++) begin
        if (held[v] == held[w]) maps_distinct = 1'b0;
      end
    end
    for (int v = 0; v < NUM_THREADS * ARCH_REGS; v++) begin
      if (!alloc[held[v]] || inflight[held[v]]) maps_committed = 1'b0;
    end

    tags_match = 1'b1;
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (!inflight[p] && tag[p] != '0) tags_match = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < SPARE; i++) begin
        br_mask_t mask;
        mask = '0;
        for (int c = 0; c < NUM_CKPTS; c++) begin
          mask[c] = busy_q[t][c] && i >= int'(ckpt_pos_q[t][c]);
        end
        if (i < int'(count_q[t]) && tag[window[t][i]] != mask) tags_match = 1'b0;
      end
    end

    ckpts_match = 1'b1;
    model_sane = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (int'(count_q[t]) > SPARE) model_sane = 1'b0;
      for (int i = 0; i < SPARE; i++) begin
        if (i < int'(count_q[t]) && (rd_q[t][i] == '0 || 32'(rd_q[t][i]) > ARCH_REGS)) begin
          model_sane = 1'b0;
        end
      end
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (busy_q[t][c]) begin
          if (int'(ckpt_pos_q[t][c]) > int'(count_q[t])) ckpts_match = 1'b0;
          if (ckpt_ptr_q[t][c] != with_parity(commit[t] + PTR_W'(ckpt_pos_q[t][c]))) begin
            ckpts_match = 1'b0;
          end
        end
        if (older_q[t][c][c]) ckpts_match = 1'b0;
        for (int d = 0; d < NUM_CKPTS; d++) begin
          if (c != d && busy_q[t][c] && busy_q[t][d]) begin
            if (older_q[t][c][d] == older_q[t][d][c]) ckpts_match = 1'b0;
            if (older_q[t][c][d] && ckpt_pos_q[t][c] > ckpt_pos_q[t][d]) ckpts_match = 1'b0;
          end
          if (older_q[t][c][d] && !(busy_q[t][c] && busy_q[t][d])) ckpts_match = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && ready) begin
      assert (maps_distinct);
      assert (maps_committed);
      assert (tags_match);
      assert (ckpts_match);
      assert (model_sane);
      assert (committed_mapped);
      assert (inflight_placed);
    end
  end
`endif

  // Induction strengthening while the reset mappings load
  logic loading_sane;

  always_comb begin
    loading_sane = 1'b1;
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (alloc[p] != (init_q != '0 && p < MAPPED)) loading_sane = 1'b0;
      if (inflight[p] || u_regstate.tag_q[p] != '0) loading_sane = 1'b0;
    end
    if (u_regstate.late_valid_q != '0) loading_sane = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int loaded;
      loaded = int'(init_q) * GROUP_WIDTH < SPARE ? int'(init_q) * GROUP_WIDTH : SPARE;
      if (commit[t] != '0 || spec[t] != '0 || tail[t] != PTR_W'(loaded)) loading_sane = 1'b0;
      for (int i = 0; i < SPARE; i++) begin
        if (i < loaded && window[t][i] != PREG_W'(MAPPED + t * SPARE + i)) begin
          loading_sane = 1'b0;
        end
      end
      if (count_q[t] != '0 || busy_q[t] != '0) loading_sane = 1'b0;
      for (int a = 1; a <= ARCH_REGS; a++) begin
        if (comm_q[t][a] != PREG_W'(t * ARCH_REGS + a - 1)) loading_sane = 1'b0;
      end
    end
    if (int'(init_q) > LOAD_CYCLES) loading_sane = 1'b0;
  end

  always_comb begin
    if (rst_ni && !ready) assert (loading_sane);
  end

endmodule
