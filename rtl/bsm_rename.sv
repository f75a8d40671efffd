// Rename unit

module bsm_rename
  import bsm_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  config_e                                           cfg_i,
    input  uop_t          [ GROUP_WIDTH-1:0]                  rn1_uop_i,
    input  logic          [ GROUP_WIDTH-1:0]                  rn1_valid_i,
    input  logic                                              rn1_thread_i,
    output rn_uop_t       [ GROUP_WIDTH-1:0]                  ds_uop_o,
    output logic          [ GROUP_WIDTH-1:0]                  ds_valid_o,
    output logic                                              ds_thread_o,
    output logic          [ NUM_THREADS-1:0][ PREG_CNT_W-1:0] freelist_count_o,
    output logic          [ NUM_THREADS-1:0][ CKPT_CNT_W-1:0] ckpt_free_o,
    input  flush_t        [ NUM_THREADS-1:0]                  flush_i,
    input  br_clear_t     [             1:0]                  br_clear_i,
    input  retire_t       [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] retire_i,
    input  wakeup_t       [  NUM_WAKEUP-1:0]                  wakeup_i,
    input  load_confirm_t                                     load_confirm_i,
    input  pending_preg_t [ NUM_THREADS-1:0]                  pending_preg_i,
    input  logic                                              rebuild_start_i,
    input  switch_t                                           switch_i,
    output rf_copy_t      [NUM_WB_PORTS-1:0]                  rf_copy_o,
    output logic                                              busy_o,
    output err_t                                              err_o
);

  localparam int unsigned FL_PTR_W = PREG_W + 1;
  localparam int unsigned NUM_LOOKUPS = 3;
  localparam int unsigned LOOKUP_RS1 = 0;
  localparam int unsigned LOOKUP_RS2 = 1;
  localparam int unsigned LOOKUP_RD = 2;
  localparam int unsigned LOOKUP_W = 2;
  localparam int unsigned NUM_SET = 2;
  localparam int unsigned SLOT_W = 2;

  typedef logic [MAP_CODE_W-1:0] code_t;
  typedef code_t [NUM_AREGS-1:1] map_t;
  typedef logic [FL_PTR_W:0] fl_ptr_t;

  // Map error syndrome fields
  localparam int unsigned SYN_AREG = 0;
  localparam int unsigned SYN_A_CORRECTED = 5;
  localparam int unsigned SYN_B_CORRECTED = 6;
  localparam int unsigned SYN_A_BAD = 7;
  localparam int unsigned SYN_B_BAD = 8;
  localparam int unsigned SYN_DISAGREE = 9;
  localparam int unsigned SYN_DOUBLE_MAP = 10;
  localparam int unsigned SYN_SLOT = 11;
  localparam int unsigned SYN_LOOKUP = 13;

  // Free-list error syndrome fields
  localparam int unsigned SYN_PREG = 0;
  localparam int unsigned SYN_ENTRY_PARITY = 7;
  localparam int unsigned SYN_PTR_PARITY = 8;
  localparam int unsigned SYN_ALLOC = 9;
  localparam int unsigned SYN_AT_FREE = 10;

  typedef struct packed {
    uop_t                               uop;
    logic                               writes;
    logic [PREG_W-1:0]                  prd;
    logic [NUM_LOOKUPS-1:0]             map_read;
    logic [NUM_LOOKUPS-1:0][PREG_W-1:0] fwd_value;
    code_t [NUM_LOOKUPS-1:0]            code_a;
    code_t [NUM_LOOKUPS-1:0]            code_b;
    logic                               ckpt_valid;
    logic [CKPT_ID_W-1:0]               ckpt_id;
    br_mask_t                           br_mask;
    fl_ptr_t                            ckpt_ptr;
    logic                               entry_err;
    logic                               ptr_err;
    logic                               alloc_err;
  } rn2_slot_t;

  // Map tables, copies A and B
  map_t      [NUM_THREADS-1:0]                              spec_a_q;
  map_t      [NUM_THREADS-1:0]                              spec_b_q;
  map_t      [NUM_THREADS-1:0]                              comm_a_q;
  map_t      [NUM_THREADS-1:0]                              comm_b_q;
  map_t      [NUM_THREADS-1:0]                              comm_a_next;
  map_t      [NUM_THREADS-1:0]                              comm_b_next;

  // Checkpoints
  map_t      [NUM_THREADS-1:0][  NUM_CKPTS-1:0]             ckpt_a_q;
  map_t      [NUM_THREADS-1:0][  NUM_CKPTS-1:0]             ckpt_b_q;
  fl_ptr_t   [NUM_THREADS-1:0][  NUM_CKPTS-1:0]             ckpt_ptr_q;
  br_mask_t  [NUM_THREADS-1:0]                              ckpt_busy_q;
  br_mask_t  [NUM_THREADS-1:0]                              ckpt_busy_d;
  br_mask_t  [NUM_THREADS-1:0][  NUM_CKPTS-1:0]             ckpt_older_q;
  br_mask_t  [NUM_THREADS-1:0]                              clear_mask;
  br_mask_t  [NUM_THREADS-1:0]                              release_mask;
  logic      [NUM_THREADS-1:0]                              branch_flush;
  logic      [NUM_THREADS-1:0]                              thread_flush;
  logic                                                     rebuild_start;

  // Free lists
  logic      [NUM_THREADS-1:0][GROUP_CNT_W-1:0]             fl_pop_count;
  logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0][  PREG_W:0] fl_head;
  fl_ptr_t   [NUM_THREADS-1:0]                              fl_spec_ptr;
  logic      [NUM_THREADS-1:0]                              fl_spec_err;
  logic      [NUM_THREADS-1:0]                              fl_commit_err;
  logic      [NUM_THREADS-1:0]                              fl_tail_err;
  fl_ptr_t   [NUM_THREADS-1:0]                              fl_restore_ptr;
  logic      [NUM_THREADS-1:0][GROUP_CNT_W-1:0]             fl_commit_count;
  logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             fl_push_valid;
  logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] fl_push_preg;

  // Register state
  logic      [  NUM_PREGS-1:0]                              alloc;
  logic      [  NUM_PREGS-1:0]                              ready;
  logic      [  NUM_PREGS-1:0]                              wake;
  logic      [    NUM_SET-1:0]                              set_valid;
  logic      [    NUM_SET-1:0][     PREG_W-1:0]             set_preg;
  logic      [    NUM_SET-1:0]                              set_ready;

  // Rename 1
  logic                                                     rn1_kill;
  logic      [GROUP_WIDTH-1:0]                              rn1_live;
  logic      [GROUP_WIDTH-1:0]                              rn1_writes;
  logic      [GROUP_WIDTH-1:0][     PREG_W-1:0]             rn1_prd;
  br_mask_t  [GROUP_WIDTH-1:0]                              rn1_mask;
  br_mask_t                                                 rn1_new_ckpts;
  logic      [GROUP_CNT_W-1:0]                              rn1_pop_total;
  rn2_slot_t [GROUP_WIDTH-1:0]                              rn1_slot;

  // Rename 2
  rn2_slot_t [GROUP_WIDTH-1:0]                              rn2_q;
  logic      [GROUP_WIDTH-1:0]                              rn2_valid_q;
  logic                                                     rn2_thread_q;
  logic                                                     rn2_kill;
  logic      [GROUP_WIDTH-1:0]                              rn2_live;
  logic      [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][PREG_W-1:0] rn2_value;
  logic      [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][PREG_W-1:0] rn2_map_value;
  logic      [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_fix;
  logic      [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_bad;
  logic      [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][       4:0] rn2_flags;
  logic      [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0][AREG_W-1:0] rn2_areg;
  code_t     [GROUP_WIDTH-1:0][NUM_LOOKUPS-1:0]             rn2_fix_code;
  code_t     [GROUP_WIDTH-1:0]                              rn2_prd_code;
  logic      [GROUP_WIDTH-1:0]                              rn2_hold;
  map_t      [GROUP_WIDTH-1:0]                              rn2_image_a;
  map_t      [GROUP_WIDTH-1:0]                              rn2_image_b;
  logic      [  NUM_AREGS-1:1]                              rn2_fixed;
  logic      [  NUM_AREGS-1:1]                              ds_fixed_q;
  logic                                                     ds_fixed_thread_q;

  // Dispatch
  rn_uop_t   [GROUP_WIDTH-1:0]                              ds_q;
  logic      [GROUP_WIDTH-1:0]                              ds_valid_q;
  logic                                                     ds_thread_q;

  // Retirement
  logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             ret_writes;
  code_t     [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             ret_code;
  logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             ret_alloc_err;
  logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] ret_prd;
  logic      [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] ret_old_prd;

  // Rebuild engine
  logic                                                     rebuild_busy;
  logic                                                     rebuild_we;
  logic                                                     rebuild_thread;
  logic      [     AREG_W-1:0]                              rebuild_areg;
  code_t                                                    rebuild_code;
  logic      [NUM_THREADS-1:0]                              rebuild_fill;
  logic      [     PREG_W-1:0]                              rebuild_fill_preg;
  err_t                                                     rebuild_err;

  // Errors
  err_t                                                     err_d;
  err_t                                                     err_q;
  logic      [NUM_THREADS-1:0][ CKPT_CNT_W-1:0]             ckpt_free_q;

  function automatic int unsigned severity(err_kind_e kind);
    case (kind)
      ERR_MAP_COMMITTED:   return 5;
      ERR_MAP_SPECULATIVE: return 4;
      ERR_FREELIST:        return 3;
      ERR_ALLOCATION:      return 2;
      ERR_MAP_CORRECTED:   return 1;
      default:             return 0;
    endcase
  endfunction

  function automatic br_mask_t lowest_one(br_mask_t mask);
    br_mask_t result;
    result = '0;
    for (int c = NUM_CKPTS - 1; c >= 0; c--) begin
      if (mask[c]) result = br_mask_t'(1) << c;
    end
    return result;
  endfunction

  function automatic logic [CKPT_ID_W-1:0] onehot_to_id(br_mask_t onehot);
    logic [CKPT_ID_W-1:0] id;
    id = '0;
    for (int c = 0; c < NUM_CKPTS; c++) begin
      if (onehot[c]) id = id | CKPT_ID_W'(c);
    end
    return id;
  endfunction

  function automatic logic [SYNDROME_W-1:0] map_syndrome(logic [AREG_W-1:0] areg, logic [4:0] flags,
                                                         logic double_map, logic [SLOT_W-1:0] slot,
                                                         logic [LOOKUP_W-1:0] lookup);
    logic [SYNDROME_W-1:0] syndrome;
    syndrome = '0;
    syndrome[SYN_AREG+:AREG_W] = areg;
    syndrome[SYN_A_CORRECTED] = flags[0];
    syndrome[SYN_B_CORRECTED] = flags[1];
    syndrome[SYN_A_BAD] = flags[2];
    syndrome[SYN_B_BAD] = flags[3];
    syndrome[SYN_DISAGREE] = flags[4];
    syndrome[SYN_DOUBLE_MAP] = double_map;
    syndrome[SYN_SLOT+:SLOT_W] = slot;
    syndrome[SYN_LOOKUP+:LOOKUP_W] = lookup;
    return syndrome;
  endfunction

  // Indexed reads that cannot leave their arrays, whose sizes are not powers of two
  function automatic code_t map_entry(map_t map, logic [AREG_W-1:0] areg);
    code_t code;
    code = '0;
    for (int a = 1; a < NUM_AREGS; a++) begin
      if (areg == AREG_W'(a)) code = map[a];
    end
    return code;
  endfunction

  function automatic logic areg_bit(logic [NUM_AREGS-1:1] bits, logic [AREG_W-1:0] areg);
    logic value;
    value = 1'b0;
    for (int a = 1; a < NUM_AREGS; a++) begin
      if (areg == AREG_W'(a)) value = bits[a];
    end
    return value;
  endfunction

  function automatic map_t ckpt_map(map_t [NUM_CKPTS-1:0] maps, logic [CKPT_ID_W-1:0] id);
    map_t map;
    map = '0;
    for (int c = 0; c < NUM_CKPTS; c++) begin
      if (id == CKPT_ID_W'(c)) map = maps[c];
    end
    return map;
  endfunction

  function automatic fl_ptr_t ckpt_ptr(fl_ptr_t [NUM_CKPTS-1:0] ptrs, logic [CKPT_ID_W-1:0] id);
    fl_ptr_t ptr;
    ptr = '0;
    for (int c = 0; c < NUM_CKPTS; c++) begin
      if (id == CKPT_ID_W'(c)) ptr = ptrs[c];
    end
    return ptr;
  endfunction

  // Decode flushes and checkpoint releases
  assign rebuild_start = rebuild_start_i || switch_i.valid
      || (flush_i[0].valid && flush_i[0].kind == FLUSH_RECOVERY)
      || (flush_i[1].valid && flush_i[1].kind == FLUSH_RECOVERY);

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      branch_flush[t] = flush_i[t].valid && flush_i[t].kind == FLUSH_BRANCH;
      thread_flush[t] = flush_i[t].valid && flush_i[t].kind != FLUSH_BRANCH;
      clear_mask[t]   = '0;
      for (int b = 0; b < 2; b++) begin
        if (br_clear_i[b].valid && br_clear_i[b].thread == t[0]) begin
          clear_mask[t][br_clear_i[b].ckpt_id] = 1'b1;
        end
      end
      release_mask[t] = clear_mask[t];
      if (branch_flush[t]) begin
        release_mask[t][flush_i[t].ckpt_id] = 1'b1;
        for (int c = 0; c < NUM_CKPTS; c++) begin
          if (ckpt_held(ckpt_older_q[t][c], flush_i[t].ckpt_id)) release_mask[t][c] = 1'b1;
        end
      end
      if (thread_flush[t]) release_mask[t] = '1;
    end
  end

  // Rename 1: pops, checkpoint choice and in-group dependence
  assign rn1_kill = flush_i[rn1_thread_i].valid || rebuild_start || rebuild_busy;

  always_comb begin
    logic     [GROUP_CNT_W-1:0] pops;
    br_mask_t                   free;
    br_mask_t                   group_ckpts;
    logic     [   FL_PTR_W-1:0] spec_ptr;
    logic     [       PREG_W:0] entry;

    spec_ptr      = fl_spec_ptr[rn1_thread_i][FL_PTR_W-1:0];
    free          = ~ckpt_busy_q[rn1_thread_i];
    group_ckpts   = '0;
    pops          = '0;
    rn1_new_ckpts = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      rn1_live[k]        = rn1_valid_i[k] && !rn1_kill;
      rn1_writes[k]      = rn1_live[k] && rn1_uop_i[k].rd_used && rn1_uop_i[k].rd != '0;
      rn1_slot[k]        = '0;
      rn1_slot[k].uop    = rn1_uop_i[k];
      rn1_slot[k].writes = rn1_writes[k];

      // Pop the next free register
      entry              = fl_head[rn1_thread_i][pops];
      rn1_prd[k]         = rn1_writes[k] ? entry[PREG_W-1:0] : '0;
      rn1_slot[k].prd    = rn1_prd[k];
      if (rn1_writes[k]) begin
        rn1_slot[k].entry_err = ^entry;
        rn1_slot[k].ptr_err   = fl_spec_err[rn1_thread_i];
        rn1_slot[k].alloc_err = 32'(rn1_prd[k]) >= NUM_PREGS || alloc[rn1_prd[k]];
        for (int j = 0; j < k; j++) begin
          if (rn1_writes[j] && rn1_prd[j] == rn1_prd[k]) rn1_slot[k].alloc_err = 1'b1;
        end
        pops = pops + 1'b1;
      end

      // Mask of older unresolved checkpoints
      rn1_mask[k] = (ckpt_busy_q[rn1_thread_i] & ~clear_mask[rn1_thread_i]) | group_ckpts;
      rn1_slot[k].br_mask = rn1_mask[k];

      // Take the lowest free checkpoint
      if (rn1_live[k] && rn1_uop_i[k].needs_ckpt) begin
        rn1_slot[k].ckpt_valid = 1'b1;
        rn1_slot[k].ckpt_id = onehot_to_id(lowest_one(free));
        rn1_slot[k].ckpt_ptr = {^(spec_ptr + FL_PTR_W'(pops)), spec_ptr + FL_PTR_W'(pops)};
        group_ckpts = group_ckpts | lowest_one(free);
        free = free & ~lowest_one(free);
      end

      // Resolve sources against older writers, else read both map copies
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        logic [AREG_W-1:0] areg;
        logic              used;
        logic              forward;
        logic [PREG_W-1:0] value;

        case (l)
          LOOKUP_RS1: begin
            areg = rn1_uop_i[k].rs1;
            used = rn1_uop_i[k].rs1_used;
          end
          LOOKUP_RS2: begin
            areg = rn1_uop_i[k].rs2;
            used = rn1_uop_i[k].rs2_used;
          end
          default: begin
            areg = rn1_uop_i[k].rd;
            used = rn1_uop_i[k].rd_used;
          end
        endcase
        used    = used && areg != '0;
        forward = 1'b0;
        value   = '0;

        // Previous group of the same thread writes the map at this edge
        if (rn2_thread_q == rn1_thread_i) begin
          for (int j = 0; j < GROUP_WIDTH; j++) begin
            if (rn2_valid_q[j] && rn2_q[j].writes && rn2_q[j].uop.rd == areg) begin
              forward = 1'b1;
              value   = rn2_q[j].prd;
            end
          end
        end
        for (int j = 0; j < k; j++) begin
          if (rn1_writes[j] && rn1_uop_i[j].rd == areg) begin
            forward = 1'b1;
            value   = rn1_prd[j];
          end
        end

        rn1_slot[k].map_read[l]  = used && !forward;
        rn1_slot[k].fwd_value[l] = used ? value : '0;
        rn1_slot[k].code_a[l]    = map_entry(spec_a_q[rn1_thread_i], areg);
        rn1_slot[k].code_b[l]    = map_entry(spec_b_q[rn1_thread_i], areg);
      end
    end
    rn1_new_ckpts = group_ckpts;
    rn1_pop_total = pops;
  end

  // Pop from the renaming thread only
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      fl_pop_count[t] = rn1_thread_i == t[0] ? rn1_pop_total : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn2_valid_q  <= '0;
      rn2_thread_q <= 1'b0;
    end else begin
      rn2_valid_q  <= rn1_live;
      rn2_thread_q <= rn1_thread_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rn2_q <= rn1_slot;
  end

  // Rename 2: correct and compare both copies
  assign rn2_kill = flush_i[rn2_thread_q].valid || rebuild_start;

  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_rn2_slot
    assign rn2_areg[k][LOOKUP_RS1] = rn2_q[k].uop.rs1;
    assign rn2_areg[k][LOOKUP_RS2] = rn2_q[k].uop.rs2;
    assign rn2_areg[k][LOOKUP_RD]  = rn2_q[k].uop.rd;

    for (genvar l = 0; l < NUM_LOOKUPS; l++) begin : g_lookup
      logic fix;
      logic bad;

      bsm_rename_lookup u_lookup (
          .code_a_i         (rn2_q[k].code_a[l]),
          .code_b_i         (rn2_q[k].code_b[l]),
          .value_o          (rn2_map_value[k][l]),
          .corrected_o      (fix),
          .bad_o            (bad),
          .a_corrected_o    (rn2_flags[k][l][0]),
          .b_corrected_o    (rn2_flags[k][l][1]),
          .a_uncorrectable_o(rn2_flags[k][l][2]),
          .b_uncorrectable_o(rn2_flags[k][l][3]),
          .disagree_o       (rn2_flags[k][l][4])
      );

      assign rn2_fix[k][l]   = rn2_q[k].map_read[l] && fix;
      assign rn2_bad[k][l]   = rn2_q[k].map_read[l] && bad;
      assign rn2_value[k][l] = rn2_q[k].map_read[l] ? rn2_map_value[k][l] : rn2_q[k].fwd_value[l];

      bsm_secded_enc u_fix_enc (
          .data_i(rn2_map_value[k][l]),
          .code_o(rn2_fix_code[k][l])
      );
    end

    bsm_secded_enc u_prd_enc (
        .data_i(rn2_q[k].prd),
        .code_o(rn2_prd_code[k])
    );

    assign rn2_live[k] = rn2_valid_q[k] && !rn2_kill;
    assign rn2_hold[k] = rn2_q[k].entry_err || rn2_q[k].ptr_err || rn2_q[k].alloc_err || |rn2_bad[k];
  end

  // Collect corrected entries so that the next group, which read them before
  // the write-back, does not count the same upset again
  always_comb begin
    rn2_fixed = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        if (rn2_live[k] && rn2_fix[k][l] && rn2_areg[k][l] != '0) rn2_fixed[rn2_areg[k][l]] = 1'b1;
      end
    end
  end

  // Build the map image after each slot, with corrected entries written back.
  // Rename writes go on top of the write-backs, so a write-back never undoes a
  // newer mapping. A lookup that forwarded from the older group has no
  // write-back at all, because its map read predates that group's write.
  always_comb begin
    map_t base_a;
    map_t base_b;

    base_a = spec_a_q[rn2_thread_q];
    base_b = spec_b_q[rn2_thread_q];
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        if (rn2_live[k] && rn2_fix[k][l]) begin
          base_a[rn2_areg[k][l]] = rn2_fix_code[k][l];
          base_b[rn2_areg[k][l]] = rn2_fix_code[k][l];
        end
      end
    end
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (rn2_live[k] && rn2_q[k].writes) begin
        base_a[rn2_q[k].uop.rd] = rn2_prd_code[k];
        base_b[rn2_q[k].uop.rd] = rn2_prd_code[k];
      end
      rn2_image_a[k] = base_a;
      rn2_image_b[k] = base_b;
    end
  end

  // Dispatch register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_valid_q <= '0;
      ds_fixed_q <= '0;
      ds_fixed_thread_q <= 1'b0;
      ds_thread_q <= 1'b0;
    end else begin
      ds_valid_q <= rn2_live;
      ds_fixed_q <= rn2_fixed;
      ds_fixed_thread_q <= rn2_thread_q;
      ds_thread_q <= rn2_thread_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      ds_q[k].uop        <= rn2_q[k].uop;
      ds_q[k].thread     <= rn2_thread_q;
      ds_q[k].prs1       <= rn2_value[k][LOOKUP_RS1];
      ds_q[k].prs2       <= rn2_value[k][LOOKUP_RS2];
      ds_q[k].prd        <= rn2_q[k].prd;
      ds_q[k].old_prd    <= rn2_value[k][LOOKUP_RD];
      ds_q[k].prs1_ready <= 1'b0;
      ds_q[k].prs2_ready <= 1'b0;
      ds_q[k].ckpt_valid <= rn2_q[k].ckpt_valid;
      ds_q[k].ckpt_id    <= rn2_q[k].ckpt_id;
      ds_q[k].br_mask    <= rn2_q[k].br_mask & ~clear_mask[rn2_thread_q];
      ds_q[k].hold       <= rn2_hold[k];
    end
  end

  // Read the ready table in dispatch, with this cycle's wakeups
  always_comb begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      ds_uop_o[k] = ds_q[k];
      ds_uop_o[k].prs1_ready = !ds_q[k].uop.rs1_used || ready[ds_q[k].prs1] || wake[ds_q[k].prs1];
      ds_uop_o[k].prs2_ready = !ds_q[k].uop.rs2_used || ready[ds_q[k].prs2] || wake[ds_q[k].prs2];
    end
  end

  assign ds_valid_o  = ds_valid_q;
  assign ds_thread_o = ds_thread_q;

  // Retirement: committed map update and frees
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [GROUP_CNT_W-1:0] commits;

      comm_a_next[t] = comm_a_q[t];
      comm_b_next[t] = comm_b_q[t];
      commits = '0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        ret_writes[t][k] = retire_i[t][k].valid && retire_i[t][k].rd_used
            && retire_i[t][k].rd != '0;
        ret_prd[t][k] = retire_i[t][k].prd;
        ret_old_prd[t][k] = retire_i[t][k].old_prd;
        if (ret_writes[t][k]) begin
          comm_a_next[t][retire_i[t][k].rd] = ret_code[t][k];
          comm_b_next[t][retire_i[t][k].rd] = ret_code[t][k];
          commits = commits + 1'b1;
        end
        ret_alloc_err[t][k] = ret_writes[t][k] && (32'(retire_i[t][k].old_prd) >= NUM_PREGS
            || !alloc[retire_i[t][k].old_prd]);
        for (int j = 0; j < k; j++) begin
          if (ret_writes[t][j] && ret_writes[t][k]
              && retire_i[t][j].old_prd == retire_i[t][k].old_prd) begin
            ret_alloc_err[t][k] = 1'b1;
          end
        end
      end
      fl_commit_count[t] = commits;
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_ret_thread
    for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_ret_slot
      bsm_secded_enc u_ret_enc (
          .data_i(retire_i[t][k].prd),
          .code_o(ret_code[t][k])
      );
    end
  end

  // Rebuild engine
  bsm_rename_rebuild u_rebuild (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .start_i     (rebuild_start),
      .comm_a_i    (comm_a_q),
      .comm_b_i    (comm_b_q),
      .alloc_i     (alloc),
      .pending_preg_i,
      .switch_i,
      .busy_o      (rebuild_busy),
      .map_we_o    (rebuild_we),
      .map_thread_o(rebuild_thread),
      .map_areg_o  (rebuild_areg),
      .map_code_o  (rebuild_code),
      .set_valid_o (set_valid),
      .set_preg_o  (set_preg),
      .set_ready_o (set_ready),
      .fill_o      (rebuild_fill),
      .fill_preg_o (rebuild_fill_preg),
      .copy_o      (rf_copy_o),
      .err_o       (rebuild_err)
  );

  assign busy_o = rebuild_busy;

  // Map table writes
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      comm_a_q[t] <= comm_a_next[t];
      comm_b_q[t] <= comm_b_next[t];

      if (thread_flush[t]) begin
        spec_a_q[t] <= comm_a_next[t];
        spec_b_q[t] <= comm_b_next[t];
      end else if (branch_flush[t]) begin
        spec_a_q[t] <= ckpt_map(ckpt_a_q[t], flush_i[t].ckpt_id);
        spec_b_q[t] <= ckpt_map(ckpt_b_q[t], flush_i[t].ckpt_id);
      end else if (rn2_thread_q == t[0] && |rn2_live) begin
        spec_a_q[t] <= rn2_image_a[GROUP_WIDTH-1];
        spec_b_q[t] <= rn2_image_b[GROUP_WIDTH-1];
      end

      // Scrub or assign during the rebuild
      if (rebuild_we && rebuild_thread == t[0]) begin
        comm_a_q[t][rebuild_areg] <= rebuild_code;
        comm_b_q[t][rebuild_areg] <= rebuild_code;
        spec_a_q[t][rebuild_areg] <= rebuild_code;
        spec_b_q[t][rebuild_areg] <= rebuild_code;
      end

      // Take checkpoints in rename 2
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (rn2_thread_q == t[0] && rn2_live[k] && rn2_q[k].ckpt_valid) begin
          ckpt_a_q[t][rn2_q[k].ckpt_id]   <= rn2_image_a[k];
          ckpt_b_q[t][rn2_q[k].ckpt_id]   <= rn2_image_b[k];
          ckpt_ptr_q[t][rn2_q[k].ckpt_id] <= rn2_q[k].ckpt_ptr;
        end
      end
    end
  end

  // Checkpoint allocation and release
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ckpt_busy_d[t] = ckpt_busy_q[t] & ~release_mask[t];
      if (rn1_thread_i == t[0]) ckpt_busy_d[t] = ckpt_busy_d[t] | rn1_new_ckpts;
      if (rebuild_start || rebuild_busy) ckpt_busy_d[t] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_busy_q  <= '0;
      ckpt_older_q <= '0;
      ckpt_free_q  <= '0;
    end else begin
      ckpt_busy_q <= ckpt_busy_d;
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic [CKPT_CNT_W-1:0] free_count;
        free_count = '0;
        for (int c = 0; c < NUM_CKPTS; c++) begin
          ckpt_older_q[t][c] <= ckpt_older_q[t][c] & ~release_mask[t];
          if (!ckpt_busy_d[t][c]) free_count = free_count + 1'b1;
        end
        ckpt_free_q[t] <= free_count;
      end
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (rn1_slot[k].ckpt_valid) begin
          ckpt_older_q[rn1_thread_i][rn1_slot[k].ckpt_id] <= rn1_mask[k];
        end
      end
    end
  end

  assign ckpt_free_o = ckpt_free_q;

  // Free lists
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      fl_restore_ptr[t] = ckpt_ptr(ckpt_ptr_q[t], flush_i[t].ckpt_id);
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        fl_push_valid[t][k] = ret_writes[t][k];
        fl_push_preg[t][k]  = retire_i[t][k].old_prd;
      end
      if (rebuild_busy) begin
        fl_push_valid[t]    = '0;
        fl_push_valid[t][0] = rebuild_fill[t];
        fl_push_preg[t][0]  = rebuild_fill_preg;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_freelist
    bsm_rename_freelist u_freelist (
        .clk_i,
        .rst_ni,
        .clear_i         (rebuild_start),
        .pop_count_i     (fl_pop_count[t]),
        .head_o          (fl_head[t]),
        .spec_ptr_o      (fl_spec_ptr[t]),
        .spec_ptr_err_o  (fl_spec_err[t]),
        .commit_ptr_err_o(fl_commit_err[t]),
        .tail_ptr_err_o  (fl_tail_err[t]),
        .restore_i       (branch_flush[t]),
        .restore_ptr_i   (fl_restore_ptr[t]),
        .thread_flush_i  (thread_flush[t]),
        .commit_count_i  (fl_commit_count[t]),
        .push_valid_i    (fl_push_valid[t]),
        .push_preg_i     (fl_push_preg[t]),
        .count_o         (freelist_count_o[t])
    );
  end

  // Allocated and ready bits
  bsm_rename_regstate #(
      .NUM_SET(NUM_SET)
  ) u_regstate (
      .clk_i,
      .rst_ni,
      .clear_i       (rebuild_start),
      .pop_valid_i   (rn1_writes),
      .pop_preg_i    (rn1_prd),
      .pop_mask_i    (rn1_mask),
      .pop_thread_i  (rn1_thread_i),
      .free_valid_i  (ret_writes),
      .free_preg_i   (ret_old_prd),
      .retire_valid_i(ret_writes),
      .retire_preg_i (ret_prd),
      .restore_i     (branch_flush),
      .restore_ckpt_i({flush_i[1].ckpt_id, flush_i[0].ckpt_id}),
      .thread_flush_i(thread_flush),
      .release_i     (release_mask),
      .set_valid_i   (set_valid),
      .set_preg_i    (set_preg),
      .set_ready_i   (set_ready),
      .wakeup_i,
      .load_confirm_i,
      .alloc_o       (alloc),
      .ready_o       (ready),
      .wake_o        (wake)
  );

  // Choose the most severe error of the cycle
  always_comb begin
    err_t candidate;

    err_d = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int l = 0; l < NUM_LOOKUPS; l++) begin
        candidate = '0;
        candidate.thread = rn2_thread_q;
        candidate.syndrome =
            map_syndrome(rn2_areg[k][l], rn2_flags[k][l], 1'b0, SLOT_W'(k), LOOKUP_W'(l));
        if (rn2_live[k] && rn2_bad[k][l]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_MAP_SPECULATIVE;
        end else if (rn2_live[k] && rn2_fix[k][l] && !(ds_fixed_thread_q == rn2_thread_q
                     && areg_bit(
                ds_fixed_q, rn2_areg[k][l]
            ))) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_MAP_CORRECTED;
        end
        if (severity(candidate.kind) > severity(err_d.kind)) err_d = candidate;
      end

      candidate = '0;
      candidate.thread = rn2_thread_q;
      candidate.syndrome[SYN_PREG+:PREG_W] = rn2_q[k].prd;
      candidate.syndrome[SYN_ENTRY_PARITY] = rn2_q[k].entry_err;
      candidate.syndrome[SYN_PTR_PARITY] = rn2_q[k].ptr_err;
      candidate.syndrome[SYN_ALLOC] = rn2_q[k].alloc_err;
      candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
      if (rn2_live[k] && (rn2_q[k].entry_err || rn2_q[k].ptr_err)) begin
        candidate.valid = 1'b1;
        candidate.kind  = ERR_FREELIST;
      end else if (rn2_live[k] && rn2_q[k].alloc_err) begin
        candidate.valid = 1'b1;
        candidate.kind  = ERR_ALLOCATION;
      end
      if (severity(candidate.kind) > severity(err_d.kind)) err_d = candidate;
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        candidate = '0;
        candidate.thread = t[0];
        candidate.syndrome[SYN_PREG+:PREG_W] = retire_i[t][k].old_prd;
        candidate.syndrome[SYN_PTR_PARITY] = fl_commit_err[t] || fl_tail_err[t];
        candidate.syndrome[SYN_ALLOC] = ret_alloc_err[t][k];
        candidate.syndrome[SYN_AT_FREE] = 1'b1;
        candidate.syndrome[SYN_SLOT+:SLOT_W] = SLOT_W'(k);
        if (ret_writes[t][k] && (fl_commit_err[t] || fl_tail_err[t])) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_FREELIST;
        end else if (ret_alloc_err[t][k]) begin
          candidate.valid = 1'b1;
          candidate.kind  = ERR_ALLOCATION;
        end
        if (severity(candidate.kind) > severity(err_d.kind)) err_d = candidate;
      end

    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (rebuild_err.valid) begin
      err_q <= rebuild_err;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

endmodule
