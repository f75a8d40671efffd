// Fetch block predecode and correction

module bsm_fetch_block
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
(
    input  logic        [FETCH_DATA_W-1:0] data_i,
    input  logic                           error_i,
    input  predecode_t  [FETCH_INSTRS-1:0] decode_i,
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

  logic        [FETCH_SLOT_W-1:0]           start;
  logic        [FETCH_INSTRS-1:0][ILEN-1:0] instr;
  ctrl_kind_e  [FETCH_INSTRS-1:0]           ctrl;
  logic        [FETCH_INSTRS-1:0]           ckpt;
  logic        [FETCH_INSTRS-1:0]           writes_rd;
  logic        [FETCH_INSTRS-1:0]           load;
  logic        [FETCH_INSTRS-1:0]           store;
  iq_sel_e     [FETCH_INSTRS-1:0]           iq;
  logic        [FETCH_INSTRS-1:0]           jal;
  logic        [FETCH_INSTRS-1:0][XLEN-1:0] slot_pc;
  logic        [FETCH_INSTRS-1:0][XLEN-1:0] next_pc;
  logic        [FETCH_INSTRS-1:0][XLEN-1:0] jal_target;
  logic        [FETCH_INSTRS-1:0]           fix;
  logic                                     fix_found;
  logic        [FETCH_SLOT_W-1:0]           fix_slot;
  logic        [FETCH_SLOT_W-1:0]           last;
  logic        [        XLEN-1:0]           target;
  logic        [ BLOCK_CNT_W-1:0]           write_count;
  fq_entry_t   [FETCH_INSTRS-1:0]           write_entry;
  btb_update_t                              btb_update;

  assign start = request_i.pc[BLOCK_W-1:2];

  // Take the predecode of every slot
  for (genvar j = 0; j < FETCH_INSTRS; j++) begin : g_slot
    assign instr[j] = data_i[j*ILEN+:ILEN];
    assign ctrl[j] = decode_i[j].ctrl;
    assign ckpt[j] = decode_i[j].needs_ckpt;
    assign writes_rd[j] = decode_i[j].writes_rd;
    assign load[j] = decode_i[j].is_load;
    assign store[j] = decode_i[j].is_store;
    assign iq[j] = decode_i[j].iq;
    assign jal[j] = decode_i[j].is_jal;
    assign jal_target[j] = decode_i[j].jal_target;
    assign slot_pc[j] = {request_i.pc[XLEN-1:BLOCK_W], FETCH_SLOT_W'(j), 2'b00};
  end

  // Fall-through addresses, the block increment made a cycle ahead
  always_comb begin
    for (int j = 0; j < FETCH_INSTRS; j++) begin
      if (j == FETCH_INSTRS - 1) next_pc[j] = next_block_i;
      else next_pc[j] = {request_i.pc[XLEN-1:BLOCK_W], FETCH_SLOT_W'(j + 1), 2'b00};
    end
  end

  // Find the first slot whose prediction predecode must correct
  always_comb begin
    logic in_range;
    logic predicted;
    for (int j = 0; j < FETCH_INSTRS; j++) begin
      in_range = (FETCH_SLOT_W'(j) >= start)
               && (!request_i.pred_taken || (FETCH_SLOT_W'(j) <= request_i.pred_slot));
      predicted = request_i.pred_taken && (request_i.pred_slot == FETCH_SLOT_W'(j));
      fix[j] = in_range && !error_i
                && ((jal[j] && !(predicted && (request_i.pred_target == jal_target[j])))
                    || (predicted && (ctrl[j] != request_i.pred_kind)));
    end
    fix_found = |fix;
    fix_slot  = '0;
    for (int j = FETCH_INSTRS - 1; j >= 0; j--) begin
      if (fix[j]) fix_slot = FETCH_SLOT_W'(j);
    end
    if (fix_found) last = fix_slot;
    else if (request_i.pred_taken) last = request_i.pred_slot;
    else last = FETCH_SLOT_W'(FETCH_INSTRS - 1);
    target = jal[fix_slot] ? jal_target[fix_slot] : next_pc[fix_slot];
    write_count = BLOCK_CNT_W'(last) - BLOCK_CNT_W'(start) + 1'b1;
  end

  // Build the queue entries, first fetched slot first
  always_comb begin
    fq_entry_t entry;
    logic [FETCH_SLOT_W-1:0] slot;
    for (int k = 0; k < FETCH_INSTRS; k++) begin
      slot = start + FETCH_SLOT_W'(k);
      entry = '0;
      entry.pc = slot_pc[slot];
      entry.instr = instr[slot];
      entry.fetch_error = error_i;
      entry.ftq_idx = request_i.ftq_idx;
      entry.pred_taken = 1'b0;
      entry.pred_target = next_pc[slot];
      if (fix_found && (slot == fix_slot)) begin
        if (jal[slot]) begin
          entry.pred_taken  = 1'b1;
          entry.pred_target = jal_target[slot];
        end
      end else if (request_i.pred_taken && (slot == request_i.pred_slot)) begin
        entry.pred_taken  = 1'b1;
        entry.pred_target = request_i.pred_target;
      end
      if (error_i) begin
        entry.ctrl = CTRL_NONE;
        entry.iq   = IQ_NONE;
      end else begin
        entry.ctrl = ctrl[slot];
        entry.needs_ckpt = ckpt[slot];
        entry.writes_rd = writes_rd[slot];
        entry.is_load = load[slot];
        entry.is_store = store[slot];
        entry.iq = iq[slot];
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
      if (jal[fix_slot]) begin
        btb_update.entry.valid = 1'b1;
        btb_update.entry.kind = ctrl[fix_slot];
        btb_update.entry.slot = fix_slot;
        btb_update.entry.tag = btb_tag(request_i.pc);
        btb_update.entry.target = jal_target[fix_slot][2+:BTB_TARGET_W];
      end else begin
        btb_update.way = request_i.pred_way;
      end
    end
  end

  assign fix_o = fix_found;
  assign target_o = target;
  assign call_o = jal[fix_slot] && (ctrl[fix_slot] == CTRL_CALL);
  assign return_addr_o = next_pc[fix_slot];
  assign count_o = write_count;
  assign entry_o = write_entry;
  assign btb_update_o = btb_update;

endmodule
