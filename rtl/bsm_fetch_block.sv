// Fetch block predecode and correction

module bsm_fetch_block
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
(
    input  logic        [FETCH_DATA_W-1:0] data_i,
    input  logic                           error_i,
    input  lane_t       [FETCH_INSTRS-1:0] lane_i,
    input  logic        [        XLEN-1:0] next_block_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  request_t                       request_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           victim_i,
    output logic                           fix_o,
    output logic        [        XLEN-1:0] target_o,
    output logic                           call_o,
    output logic        [        XLEN-1:0] return_addr_o,
    output logic        [ BLOCK_CNT_W-1:0] count_o,
    output fq_entry_t   [FETCH_INSTRS-1:0] entry_o,
    output btb_update_t                    btb_update_o
);

  logic        [FETCH_INSTRS-1:0][FETCH_SLOT_W-1:0] slot;
  logic        [FETCH_INSTRS-1:0][        ILEN-1:0] instr;
  ctrl_kind_e  [FETCH_INSTRS-1:0]                   ctrl;
  logic        [FETCH_INSTRS-1:0]                   ckpt;
  logic        [FETCH_INSTRS-1:0]                   writes_rd;
  logic        [FETCH_INSTRS-1:0]                   load;
  logic        [FETCH_INSTRS-1:0]                   store;
  iq_sel_e     [FETCH_INSTRS-1:0]                   iq;
  logic        [FETCH_INSTRS-1:0]                   jal;
  logic        [FETCH_INSTRS-1:0][        XLEN-1:0] lane_pc;
  logic        [FETCH_INSTRS-1:0][        XLEN-1:0] next_pc;
  logic        [FETCH_INSTRS-1:0][        XLEN-1:0] jal_target;
  logic        [FETCH_INSTRS-1:0]                   predicted;
  logic        [FETCH_INSTRS-1:0]                   fix;
  logic        [FETCH_INSTRS-1:0]                   first_fix;
  logic                                             fix_found;
  logic        [FETCH_SLOT_W-1:0]                   fix_lane;
  logic        [FETCH_SLOT_W-1:0]                   fix_slot;
  logic        [        XLEN-1:0]                   target;
  logic        [ BLOCK_CNT_W-1:0]                   write_count;
  fq_entry_t   [FETCH_INSTRS-1:0]                   write_entry;
  btb_update_t                                      btb_update;

  // Take the instruction, predecode and slot of every lane
  for (genvar k = 0; k < FETCH_INSTRS; k++) begin : g_lane
    assign slot[k] = lane_i[k].slot;
    assign instr[k] = data_i[k*ILEN+:ILEN];
    assign ctrl[k] = lane_i[k].decode.ctrl;
    assign ckpt[k] = lane_i[k].decode.needs_ckpt;
    assign writes_rd[k] = lane_i[k].decode.writes_rd;
    assign load[k] = lane_i[k].decode.is_load;
    assign store[k] = lane_i[k].decode.is_store;
    assign iq[k] = lane_i[k].decode.iq;
    assign jal[k] = lane_i[k].decode.is_jal;
    assign jal_target[k] = lane_i[k].decode.jal_target;
    assign lane_pc[k] = {request_i.pc[XLEN-1:BLOCK_W], slot[k], 2'b00};

    // Fall through, with the block increment made a cycle ahead
    assign next_pc[k] = lane_i[k].block_end ? next_block_i
                      : {request_i.pc[XLEN-1:BLOCK_W], FETCH_SLOT_W'(slot[k] + 1'b1), 2'b00};

    assign predicted[k] = request_i.pred_taken && (request_i.pred_slot == slot[k]);
  end

  // Find the first lane whose prediction predecode must correct. Only the
  // fetched lanes can need it, and they hold their slots in order.
  always_comb begin
    logic in_range;
    for (int k = 0; k < FETCH_INSTRS; k++) begin
      in_range = lane_i[k].fetched
               && (!request_i.pred_taken || (slot[k] <= request_i.pred_slot));
      fix[k] = in_range && !error_i
                && ((jal[k] && !(predicted[k] && (request_i.pred_target == jal_target[k])))
                    || (predicted[k] && (ctrl[k] != request_i.pred_kind)));
    end
    fix_found = |fix;
    for (int k = 0; k < FETCH_INSTRS; k++) begin
      first_fix[k] = fix[k];
      for (int i = 0; i < k; i++) begin
        if (fix[i]) first_fix[k] = 1'b0;
      end
    end
    fix_lane = '0;
    for (int k = FETCH_INSTRS - 1; k >= 0; k--) begin
      if (fix[k]) fix_lane = FETCH_SLOT_W'(k);
    end
    fix_slot = slot[fix_lane];
    target = jal[fix_lane] ? jal_target[fix_lane] : next_pc[fix_lane];
  end

  // Count the lanes up to the block's exit
  always_comb begin
    logic [FETCH_SLOT_W-1:0] last;
    last = request_i.pred_taken ? request_i.pred_slot : FETCH_SLOT_W'(FETCH_INSTRS - 1);
    if (fix_found) write_count = BLOCK_CNT_W'(fix_lane) + 1'b1;
    else write_count = BLOCK_CNT_W'(last) - BLOCK_CNT_W'(slot[0]) + 1'b1;
  end

  // Build the queue entries, one a lane
  always_comb begin
    fq_entry_t entry;
    for (int k = 0; k < FETCH_INSTRS; k++) begin
      entry = '0;
      entry.pc = lane_pc[k];
      entry.instr = instr[k];
      entry.fetch_error = error_i;
      entry.ftq_idx = request_i.ftq_idx;
      entry.pred_taken = 1'b0;
      entry.pred_target = next_pc[k];
      if (first_fix[k]) begin
        if (jal[k]) begin
          entry.pred_taken  = 1'b1;
          entry.pred_target = jal_target[k];
        end
      end else if (predicted[k]) begin
        entry.pred_taken  = 1'b1;
        entry.pred_target = request_i.pred_target;
      end
      if (error_i) begin
        entry.ctrl = CTRL_NONE;
        entry.iq   = IQ_NONE;
      end else begin
        entry.ctrl = ctrl[k];
        entry.needs_ckpt = ckpt[k];
        entry.writes_rd = writes_rd[k];
        entry.is_load = load[k];
        entry.is_store = store[k];
        entry.iq = iq[k];
      end
      write_entry[k] = entry;
    end
  end

  // Teach the BTB a corrected jal, or forget an entry of the wrong kind
  always_comb begin
    btb_update = '0;
    btb_update.set = btb_set(request_i.pc);
    btb_update.way =
        btb_way(request_i.btb_match, request_i.btb_valid, request_i.btb_slot, fix_slot, victim_i);
    if (fix_found) begin
      if (jal[fix_lane]) begin
        btb_update.entry.valid = 1'b1;
        btb_update.entry.kind = ctrl[fix_lane];
        btb_update.entry.slot = fix_slot;
        btb_update.entry.tag = btb_tag(request_i.pc);
        btb_update.entry.target = jal_target[fix_lane][2+:BTB_TARGET_W];
      end else begin
        btb_update.way = request_i.pred_way;
      end
    end
  end

  assign fix_o = fix_found;
  assign target_o = target;
  assign call_o = jal[fix_lane] && (ctrl[fix_lane] == CTRL_CALL);
  assign return_addr_o = next_pc[fix_lane];
  assign count_o = write_count;
  assign entry_o = write_entry;
  assign btb_update_o = btb_update;

endmodule
