// Thread select and dispersal

module bsm_thread_select
  import bsm_pkg::*;
(
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  config_e                                                         cfg_i,
    input  logic          [NUM_THREADS-1:0]                                 dispatch_stop_i,
    input  logic                                                            rename_busy_i,
    input  flush_t        [NUM_THREADS-1:0]                                 flush_i,
    input  br_clear_t     [            1:0]                                 br_clear_i,
    input  fq_entry_t     [NUM_THREADS-1:0][GROUP_WIDTH-1:0]                fq_head_i,
    input  logic          [NUM_THREADS-1:0][   FQ_CNT_W-1:0]                fq_count_i,
    output logic          [NUM_THREADS-1:0][GROUP_CNT_W-1:0]                fq_pop_o,
    output fq_entry_t     [GROUP_WIDTH-1:0]                                 de_entry_o,
    output logic          [GROUP_WIDTH-1:0]                                 de_valid_o,
    output logic                                                            de_thread_o,
    output logic          [NUM_THREADS-1:0][   ICOUNT_W-1:0]                fetch_icount_o,
    input  rn_uop_t       [GROUP_WIDTH-1:0]                                 ds_uop_i,
    input  logic          [GROUP_WIDTH-1:0]                                 ds_valid_i,
    input  logic                                                            ds_thread_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ROB_IDX_W-1:0] rob_alloc_idx_i,
    input  logic          [NUM_THREADS-1:0][  ROB_CNT_W-1:0]                rob_free_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ LQ_IDX_W-1:0] lq_alloc_idx_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][ SQ_IDX_W-1:0] sq_alloc_idx_i,
    input  logic          [NUM_THREADS-1:0][   LQ_CNT_W-1:0]                lq_free_i,
    input  logic          [NUM_THREADS-1:0][   SQ_CNT_W-1:0]                sq_free_i,
    input  logic          [    NUM_IQS-1:0][NUM_THREADS-1:0][ IQ_CNT_W-1:0] iq_count_i,
    input  logic          [NUM_THREADS-1:0][ PREG_CNT_W-1:0]                freelist_count_i,
    input  logic          [NUM_THREADS-1:0][ CKPT_CNT_W-1:0]                ckpt_free_i,
    output rob_dispatch_t [GROUP_WIDTH-1:0]                                 rob_dispatch_o,
    output lsu_dispatch_t [GROUP_WIDTH-1:0]                                 lsu_dispatch_o,
    output iq_write_t     [    NUM_IQS-1:0][GROUP_WIDTH-1:0]                iq_write_o
);

  // Arithmetic widths
  localparam int unsigned SUM_W = PREG_CNT_W + 2;
  localparam int unsigned ROOM_W = IQ_CNT_W + 2;
  localparam int unsigned NUM_STAGES = 3;
  localparam int unsigned STAGE_RN1 = 0;
  localparam int unsigned STAGE_DS = 2;

  typedef enum logic [1:0] {
    CLASS_NONE = 2'd0,
    CLASS_ALU  = 2'd1,
    CLASS_B    = 2'd2,
    CLASS_M    = 2'd3
  } queue_class_e;

  typedef struct packed {
    logic         load;
    logic         store;
    logic         preg;
    logic         ckpt;
    logic         head_only;
    queue_class_e queue_class;
  } entry_need_t;

  // What a group in flight still takes
  typedef struct packed {
    logic                                valid;
    logic                                thread;
    logic [GROUP_CNT_W-1:0]              uops;
    logic [GROUP_CNT_W-1:0]              loads;
    logic [GROUP_CNT_W-1:0]              stores;
    logic [GROUP_CNT_W-1:0]              pregs;
    logic [GROUP_CNT_W-1:0]              ckpts;
    logic [NUM_IQS-1:0][GROUP_CNT_W-1:0] iq_uops;
    iq_sel_e [GROUP_WIDTH-1:0]           slot_iq;
  } group_take_t;

  // Classify one fetch-queue entry. Predecode marks ALU work for queue A, and
  // either ALU queue may take it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_need_t need_of(fq_entry_t entry);
    entry_need_t need;
    logic [6:0] opcode;
    opcode = entry.instr[6:0];
    need = '0;
    need.preg = entry.writes_rd;
    need.ckpt = entry.needs_ckpt;
    if (!entry.fetch_error) begin
      need.head_only = (opcode == OPC_MISC_MEM) || (opcode == OPC_AMO) || (opcode == OPC_SYSTEM);
      need.load = entry.is_load;
      need.store = entry.is_store;
      case (entry.iq)
        IQ_A: need.queue_class = CLASS_ALU;
        IQ_B: need.queue_class = CLASS_B;
        IQ_M: need.queue_class = CLASS_M;
        default: need.queue_class = CLASS_NONE;
      endcase
    end
    return need;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SUM_W-1:0] widen(logic [GROUP_CNT_W-1:0] value);
    return SUM_W'(value);
  endfunction

  function automatic logic signed [ROOM_W-1:0] room_of(logic [SUM_W-1:0] limit,
                                                       logic [SUM_W-1:0] used);
    if (used >= limit) return '0;
    return ROOM_W'(limit - used);
  endfunction

  function automatic logic [SUM_W-1:0] left_of(logic [SUM_W-1:0] limit, logic [SUM_W-1:0] used);
    return (used >= limit) ? '0 : limit - used;
  endfunction

  // Work out the room left after every count that a group can take, so that
  // the late choice of the group only selects one
  function automatic logic [SUM_W-1:0] left_after(logic [SUM_W-1:0] room,
                                                 logic [GROUP_CNT_W-1:0] taken);
    logic [GROUP_WIDTH:0][SUM_W-1:0] rooms;
    for (int n = 0; n <= GROUP_WIDTH; n++) rooms[n] = left_of(room, SUM_W'(n));
    return rooms[taken];
  endfunction

  group_take_t [NUM_STAGES-1:0] shadow_q;
  group_take_t [NUM_STAGES-1:0] shadow_d;
  group_take_t [NUM_THREADS-1:0] candidate;
  logic [NUM_THREADS-1:0][GROUP_CNT_W-1:0] group_len;
  logic [NUM_THREADS-1:0] eligible;
  logic [NUM_THREADS-1:0] alu_pref_out;
  logic last_thread_q;
  logic alu_pref_q;
  logic pick_valid;
  logic pick_thread;

  // Sum what the groups in flight still take
  logic [NUM_THREADS-1:0][SUM_W-1:0] flight_rob;
  logic [NUM_THREADS-1:0][SUM_W-1:0] flight_lq;
  logic [NUM_THREADS-1:0][SUM_W-1:0] flight_sq;
  logic [NUM_THREADS-1:0][SUM_W-1:0] flight_preg;
  logic [NUM_THREADS-1:0][SUM_W-1:0] flight_ckpt;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][SUM_W-1:0] flight_iq;

  // Free lists pop in _rn1 and checkpoints are taken in _rn2, so their owners'
  // counts already include a group once it has left that stage.
  always_comb begin
    flight_rob  = '0;
    flight_lq   = '0;
    flight_sq   = '0;
    flight_preg = '0;
    flight_ckpt = '0;
    flight_iq   = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (shadow_q[s].valid && (shadow_q[s].thread == t[0])) begin
          flight_rob[t] += widen(shadow_q[s].uops);
          flight_lq[t] += widen(shadow_q[s].loads);
          flight_sq[t] += widen(shadow_q[s].stores);
          if (s == STAGE_RN1) flight_preg[t] += widen(shadow_q[s].pregs);
          if (s == STAGE_RN1) flight_ckpt[t] += widen(shadow_q[s].ckpts);
          for (int q = 0; q < NUM_IQS; q++) begin
            flight_iq[q][t] += widen(shadow_q[s].iq_uops[q]);
          end
        end
      end
    end
  end

  // Room left by the owners' counts, the groups in flight and the group chosen
  // in this cycle. The chosen group is taken off before the room registers, so
  // the checks of the next cycle compare against flops. A take shows at once,
  // and a release one cycle after the owner's count shows it.
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_rob_d;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_lq_d;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_sq_d;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_preg_d;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_ckpt_d;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][ROOM_W-1:0] iq_room_d;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_rob_q;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_lq_q;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_sq_q;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_preg_q;
  logic [NUM_THREADS-1:0][SUM_W-1:0] room_ckpt_q;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][ROOM_W-1:0] iq_room_q;

  // Work out the room for every size of the chosen group beside the choice,
  // which then only selects one
  always_comb begin
    logic [SUM_W-1:0] total;
    logic [SUM_W-1:0] own;
    logic [GROUP_WIDTH:0][ROOM_W-1:0] cap_room;
    logic [GROUP_WIDTH:0][ROOM_W-1:0] queue_room;
    logic [GROUP_WIDTH:0][ROOM_W-1:0] room_own;
    logic [GROUP_WIDTH:0][ROOM_W-1:0] room_other;
    logic chosen_own;
    logic [GROUP_CNT_W-1:0] take;
    for (int t = 0; t < NUM_THREADS; t++) begin
      chosen_own = shadow_d[STAGE_RN1].valid && (shadow_d[STAGE_RN1].thread == t[0]);
      room_rob_d[t] = left_of(SUM_W'(rob_free_i[t]), flight_rob[t]);
      room_lq_d[t] = left_of(SUM_W'(lq_free_i[t]), flight_lq[t]);
      room_sq_d[t] = left_of(SUM_W'(sq_free_i[t]), flight_sq[t]);
      room_preg_d[t] = left_of(SUM_W'(freelist_count_i[t]), flight_preg[t]);
      room_ckpt_d[t] = left_of(SUM_W'(ckpt_free_i[t]), flight_ckpt[t]);
      room_rob_d[t] = left_after(room_rob_d[t], chosen_own ? shadow_d[STAGE_RN1].uops : '0);
      room_lq_d[t] = left_after(room_lq_d[t], chosen_own ? shadow_d[STAGE_RN1].loads : '0);
      room_sq_d[t] = left_after(room_sq_d[t], chosen_own ? shadow_d[STAGE_RN1].stores : '0);
      room_preg_d[t] = left_after(room_preg_d[t], chosen_own ? shadow_d[STAGE_RN1].pregs : '0);
      room_ckpt_d[t] = left_after(room_ckpt_d[t], chosen_own ? shadow_d[STAGE_RN1].ckpts : '0);
    end
    for (int q = 0; q < NUM_IQS; q++) begin
      total = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        total += SUM_W'(iq_count_i[q][t]) + flight_iq[q][t];
      end
      take = shadow_d[STAGE_RN1].valid ? shadow_d[STAGE_RN1].iq_uops[q] : '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        chosen_own = shadow_d[STAGE_RN1].valid && (shadow_d[STAGE_RN1].thread == t[0]);
        own = SUM_W'(iq_count_i[q][t]) + flight_iq[q][t];
        for (int n = 0; n <= GROUP_WIDTH; n++) begin
          cap_room[n]   = room_of(SUM_W'(iq_cap(cfg_i, t[0])), own + SUM_W'(n));
          queue_room[n] = room_of(SUM_W'(IQ_ENTRIES), total + SUM_W'(n));
        end
        for (int n = 0; n <= GROUP_WIDTH; n++) begin
          room_own[n]   = (cap_room[n] < queue_room[n]) ? cap_room[n] : queue_room[n];
          room_other[n] = (cap_room[0] < queue_room[n]) ? cap_room[0] : queue_room[n];
        end
        iq_room_d[q][t] = chosen_own ? room_own[take] : room_other[take];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_rob_q  <= '0;
      room_lq_q   <= '0;
      room_sq_q   <= '0;
      room_preg_q <= '0;
      room_ckpt_q <= '0;
      iq_room_q   <= '0;
    end else begin
      room_rob_q  <= room_rob_d;
      room_lq_q   <= room_lq_d;
      room_sq_q   <= room_sq_d;
      room_preg_q <= room_preg_d;
      room_ckpt_q <= room_ckpt_d;
      iq_room_q   <= iq_room_d;
    end
  end

  // Test, from the room registers alone, whether n more of each resource fit
  // and how queue A's room compares with queue B's less an offset. The group
  // builder below then only picks among these flags.
  localparam int unsigned OFFSETS = 2 * GROUP_WIDTH + 1;
  localparam int unsigned OFFSET_W = $clog2(OFFSETS);

  logic [NUM_THREADS-1:0][GROUP_WIDTH:0] fits_rob;
  logic [NUM_THREADS-1:0][GROUP_WIDTH:0] fits_lq;
  logic [NUM_THREADS-1:0][GROUP_WIDTH:0] fits_sq;
  logic [NUM_THREADS-1:0][GROUP_WIDTH:0] fits_preg;
  logic [NUM_THREADS-1:0][GROUP_WIDTH:0] fits_ckpt;
  logic [NUM_IQS-1:0][NUM_THREADS-1:0][GROUP_WIDTH:0] fits_iq;
  logic [NUM_THREADS-1:0][OFFSETS-1:0] a_above;
  logic [NUM_THREADS-1:0][OFFSETS-1:0] a_below;

  always_comb begin
    int room_a;
    int room_b;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int n = 0; n <= GROUP_WIDTH; n++) begin
        fits_rob[t][n]  = room_rob_q[t] >= SUM_W'(n);
        fits_lq[t][n]   = room_lq_q[t] >= SUM_W'(n);
        fits_sq[t][n]   = room_sq_q[t] >= SUM_W'(n);
        fits_preg[t][n] = room_preg_q[t] >= SUM_W'(n);
        fits_ckpt[t][n] = room_ckpt_q[t] >= SUM_W'(n);
        for (int q = 0; q < NUM_IQS; q++) fits_iq[q][t][n] = iq_room_q[q][t] >= ROOM_W'(n);
      end
      room_a = int'(iq_room_q[IQ_A][t]);
      room_b = int'(iq_room_q[IQ_B][t]);
      for (int x = 0; x < OFFSETS; x++) begin
        a_above[t][x] = (room_a - room_b) > (x - int'(GROUP_WIDTH));
        a_below[t][x] = (room_a - room_b) < (x - int'(GROUP_WIDTH));
      end
    end
  end

  // Build the largest group that fits, per thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_candidate
    always_comb begin
      entry_need_t need;
      logic [GROUP_CNT_W-1:0] used_iq[NUM_IQS];
      logic [GROUP_CNT_W-1:0] loads;
      logic [GROUP_CNT_W-1:0] stores;
      logic [GROUP_CNT_W-1:0] pregs;
      logic [GROUP_CNT_W-1:0] ckpts;
      logic [1:0] head_only_seen;
      logic prefix_ok;
      logic pref;
      logic [OFFSET_W-1:0] offset;
      iq_sel_e queue;

      for (int q = 0; q < NUM_IQS; q++) used_iq[q] = '0;
      loads = '0;
      stores = '0;
      pregs = '0;
      ckpts = '0;
      head_only_seen = '0;
      prefix_ok = thread_runs(cfg_i, t[0]);
      pref = alu_pref_q;
      alu_pref_out[t] = alu_pref_q;
      candidate[t] = '0;
      candidate[t].thread = t[0];
      group_len[t] = '0;

      for (int k = 0; k < GROUP_WIDTH; k++) begin
        need   = need_of(fq_head_i[t][k]);

        // Steer ALU work to the roomier of queues A and B
        offset = OFFSET_W'(GROUP_WIDTH) + OFFSET_W'(used_iq[IQ_A]) - OFFSET_W'(used_iq[IQ_B]);
        queue  = IQ_NONE;
        case (need.queue_class)
          CLASS_M: queue = IQ_M;
          CLASS_B: queue = IQ_B;
          CLASS_ALU: begin
            if (a_above[t][offset]) queue = IQ_A;
            else if (a_below[t][offset]) queue = IQ_B;
            else begin
              queue = pref ? IQ_B : IQ_A;
              pref  = !pref;
            end
          end
          default: queue = IQ_NONE;
        endcase

        // Take this entry's resources
        loads += GROUP_CNT_W'(need.load);
        stores += GROUP_CNT_W'(need.store);
        pregs += GROUP_CNT_W'(need.preg);
        ckpts += GROUP_CNT_W'(need.ckpt);
        for (int q = 0; q < NUM_IQS; q++) begin
          if (queue == iq_sel_e'(q)) used_iq[q] += GROUP_CNT_W'(1);
        end
        head_only_seen += 2'(need.head_only);

        prefix_ok = prefix_ok
                  && (k < int'(fq_count_i[t]))
                  && fits_rob[t][k+1]
                  && fits_lq[t][loads]
                  && fits_sq[t][stores]
                  && fits_preg[t][pregs]
                  && fits_ckpt[t][ckpts]
                  && fits_iq[IQ_A][t][used_iq[IQ_A]]
                  && fits_iq[IQ_B][t][used_iq[IQ_B]]
                  && fits_iq[IQ_M][t][used_iq[IQ_M]]
                  && (head_only_seen < 2'd2);

        if (prefix_ok) begin
          group_len[t] = GROUP_CNT_W'(k + 1);
          candidate[t].uops = GROUP_CNT_W'(k + 1);
          candidate[t].loads = loads;
          candidate[t].stores = stores;
          candidate[t].pregs = pregs;
          candidate[t].ckpts = ckpts;
          for (int q = 0; q < NUM_IQS; q++) candidate[t].iq_uops[q] = used_iq[q];
          candidate[t].slot_iq[k] = queue;
          alu_pref_out[t] = pref;
        end
      end

      candidate[t].valid = (group_len[t] != '0);
      eligible[t] = candidate[t].valid && !dispatch_stop_i[t] && !rename_busy_i
                  && !flush_i[t].valid;
    end
  end

  // Choose a thread round-robin
  always_comb begin
    pick_valid = |eligible;
    if (eligible[0] && eligible[1]) pick_thread = !last_thread_q;
    else pick_thread = eligible[1];
  end

  // Drive decode and the fetch-queue pops
  always_comb begin
    de_thread_o = pick_thread;
    de_entry_o  = fq_head_i[pick_thread];
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      de_valid_o[k] = pick_valid && (k < int'(group_len[pick_thread]));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      fq_pop_o[t] = (pick_valid && (pick_thread == t[0])) ? group_len[t] : '0;
    end
  end

  // Advance the shadow pipeline, killed with the real groups
  always_comb begin
    shadow_d[STAGE_RN1] = pick_valid ? candidate[pick_thread] : '0;
    for (int s = 1; s < NUM_STAGES; s++) begin
      shadow_d[s] = shadow_q[s-1];
      if (flush_i[shadow_q[s-1].thread].valid) shadow_d[s].valid = 1'b0;
    end
    if (!shadow_d[STAGE_RN1].valid) shadow_d[STAGE_RN1] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      last_thread_q <= 1'b1;
      alu_pref_q <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      if (pick_valid) begin
        last_thread_q <= pick_thread;
        alu_pref_q <= alu_pref_out[pick_thread];
      end
    end
  end

  // Count micro-ops in flight and queued, for fetch. The count leaves a flop,
  // so fetch sees it one cycle late.
  logic [NUM_THREADS-1:0][ICOUNT_W-1:0] icount_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      icount_d[t] = '0;
      for (int s = 0; s < NUM_STAGES; s++) begin
        if (shadow_q[s].valid && (shadow_q[s].thread == t[0])) begin
          icount_d[t] += ICOUNT_W'(shadow_q[s].uops);
        end
      end
      for (int q = 0; q < NUM_IQS; q++) begin
        icount_d[t] += ICOUNT_W'(iq_count_i[q][t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_icount_o <= '0;
    end else begin
      fetch_icount_o <= icount_d;
    end
  end

  // Dispersal
  logic ds_kill;
  logic [GROUP_WIDTH-1:0] ds_go;
  logic [GROUP_WIDTH-1:0] ds_rob_only;
  logic [GROUP_WIDTH-1:0] ds_load;
  logic [GROUP_WIDTH-1:0] ds_store;
  iq_sel_e [GROUP_WIDTH-1:0] ds_queue;
  br_mask_t ds_clear_mask;

  // Collect same-cycle checkpoint releases of the dispatching thread
  assign ds_clear_mask = ~mask_cleared(br_clear_i, ds_thread_i, '1);

  // Gate on flush and hold, and pick each target
  always_comb begin
    logic held;
    fu_e  fu;
    ds_kill = flush_i[ds_thread_i].valid;
    held = 1'b0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      fu = ds_uop_i[k].uop.fu;
      held = held || ds_uop_i[k].hold;
      ds_go[k] = ds_valid_i[k] && !ds_kill && !held;
      ds_rob_only[k] = uop_rob_only(fu, ds_uop_i[k].uop.exc_valid);
      ds_load[k] = uop_is_load(fu, ds_uop_i[k].uop.exc_valid);
      ds_store[k] = uop_is_store(fu, ds_uop_i[k].uop.exc_valid);
      case (fu)
        FU_MUL, FU_DIV, FU_CSR: ds_queue[k] = IQ_B;
        FU_LOAD, FU_STORE, FU_AMO: ds_queue[k] = IQ_M;
        FU_ALU, FU_BRANCH: ds_queue[k] = (shadow_q[STAGE_DS].slot_iq[k] == IQ_B) ? IQ_B : IQ_A;
        default: ds_queue[k] = IQ_NONE;
      endcase
      if (ds_rob_only[k]) ds_queue[k] = IQ_NONE;
    end
  end

  // Fill the dispatch writes
  always_comb begin
    logic [GROUP_CNT_W-1:0] lq_rank;
    logic [GROUP_CNT_W-1:0] sq_rank;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    br_mask_t mask;
    // Source register numbers are no longer needed after rename
    /* verilator lint_off UNUSEDSIGNAL */
    uop_t uop;
    /* verilator lint_on UNUSEDSIGNAL */
    lq_rank = '0;
    sq_rank = '0;
    rob_dispatch_o = '0;
    lsu_dispatch_o = '0;
    iq_write_o = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      uop = ds_uop_i[k].uop;
      rob_idx = rob_alloc_idx_i[ds_thread_i][k];
      lq_idx = lq_alloc_idx_i[ds_thread_i][lq_rank];
      sq_idx = sq_alloc_idx_i[ds_thread_i][sq_rank];
      mask = ds_uop_i[k].br_mask & ~ds_clear_mask;

      rob_dispatch_o[k].valid = ds_go[k];
      rob_dispatch_o[k].thread = ds_thread_i;
      rob_dispatch_o[k].rob_idx = rob_idx;
      rob_dispatch_o[k].pc = uop.pc;
      rob_dispatch_o[k].instr = uop.instr;
      rob_dispatch_o[k].fu = uop.fu;
      rob_dispatch_o[k].op = uop.op;
      rob_dispatch_o[k].rd_used = uop.rd_used;
      rob_dispatch_o[k].rd = uop.rd;
      rob_dispatch_o[k].prd = ds_uop_i[k].prd;
      rob_dispatch_o[k].old_prd = ds_uop_i[k].old_prd;
      rob_dispatch_o[k].is_load = ds_load[k];
      rob_dispatch_o[k].is_store = ds_store[k];
      rob_dispatch_o[k].lq_idx = lq_idx;
      rob_dispatch_o[k].sq_idx = sq_idx;
      rob_dispatch_o[k].ftq_idx = uop.ftq_idx;
      rob_dispatch_o[k].head_only = uop.head_only;
      rob_dispatch_o[k].complete = ds_rob_only[k];
      rob_dispatch_o[k].exc_valid = uop.exc_valid;
      rob_dispatch_o[k].exc_cause = uop.exc_cause;
      rob_dispatch_o[k].br_mask = mask;
      rob_dispatch_o[k].next_pc = ds_uop_i[k].rob.next_pc;
      rob_dispatch_o[k].next_pc_parity = ds_uop_i[k].rob.next_pc_parity;
      rob_dispatch_o[k].value = ds_uop_i[k].rob.value;
      rob_dispatch_o[k].result_parity = ds_uop_i[k].rob.result_parity;

      // Add the queue indices and this cycle's releases to the parities from rename
      rob_dispatch_o[k].info_parity = ds_uop_i[k].rob.info_parity ^ (^lq_idx) ^ (^sq_idx);
      rob_dispatch_o[k].br_mask_parity = ds_uop_i[k].rob.br_mask_parity ^
          (^(ds_uop_i[k].br_mask & ds_clear_mask));

      lsu_dispatch_o[k].valid = ds_go[k] && (ds_load[k] || ds_store[k]);
      lsu_dispatch_o[k].thread = ds_thread_i;
      lsu_dispatch_o[k].rob_idx = rob_idx;
      lsu_dispatch_o[k].is_load = ds_load[k];
      lsu_dispatch_o[k].is_store = ds_store[k];
      lsu_dispatch_o[k].is_amo = ds_load[k] && (uop.fu == FU_AMO);
      lsu_dispatch_o[k].lq_idx = lq_idx;
      lsu_dispatch_o[k].sq_idx = sq_idx;
      lsu_dispatch_o[k].mem_size = uop.mem_size;
      lsu_dispatch_o[k].br_mask = mask;

      for (int q = 0; q < NUM_IQS; q++) begin
        iq_write_o[q][k].valid = ds_go[k] && (ds_queue[k] == iq_sel_e'(q));
        iq_write_o[q][k].prs1_ready = ds_uop_i[k].prs1_ready;
        iq_write_o[q][k].prs2_ready = ds_uop_i[k].prs2_ready;
        iq_write_o[q][k].payload.thread = ds_thread_i;
        iq_write_o[q][k].payload.rob_idx = rob_idx;
        iq_write_o[q][k].payload.fu = uop.fu;
        iq_write_o[q][k].payload.op = uop.op;
        iq_write_o[q][k].payload.word = uop.word;
        iq_write_o[q][k].payload.prs1 = ds_uop_i[k].prs1;
        iq_write_o[q][k].payload.prs2 = ds_uop_i[k].prs2;
        iq_write_o[q][k].payload.prd = ds_uop_i[k].prd;
        iq_write_o[q][k].payload.rs1_used = uop.rs1_used;
        iq_write_o[q][k].payload.rs2_used = uop.rs2_used;
        iq_write_o[q][k].payload.rd_used = uop.rd_used;
        iq_write_o[q][k].payload.src1_pc = uop.src1_pc;
        iq_write_o[q][k].payload.src2_imm = uop.src2_imm;
        iq_write_o[q][k].payload.imm = uop.imm;
        iq_write_o[q][k].payload.pc = uop.pc;
        iq_write_o[q][k].payload.ctrl = uop.ctrl;
        iq_write_o[q][k].payload.pred_taken = uop.pred_taken;
        iq_write_o[q][k].payload.pred_target = uop.pred_target;
        iq_write_o[q][k].payload.ftq_idx = uop.ftq_idx;
        iq_write_o[q][k].payload.ckpt_valid = ds_uop_i[k].ckpt_valid;
        iq_write_o[q][k].payload.ckpt_id = ds_uop_i[k].ckpt_id;
        iq_write_o[q][k].payload.br_mask = mask;
        iq_write_o[q][k].payload.lq_idx = lq_idx;
        iq_write_o[q][k].payload.sq_idx = sq_idx;
        iq_write_o[q][k].payload.mem_size = uop.mem_size;
        iq_write_o[q][k].payload.mem_unsigned = uop.mem_unsigned;
        iq_write_o[q][k].payload.aq = uop.aq;
        iq_write_o[q][k].payload.rl = uop.rl;
        iq_write_o[q][k].payload.head_only = uop.head_only;
      end

      if (ds_go[k] && ds_load[k]) lq_rank += GROUP_CNT_W'(1);
      if (ds_go[k] && ds_store[k]) sq_rank += GROUP_CNT_W'(1);
    end
  end

endmodule
