// Fetch unit types

package bsm_fetch_pkg;
  import bsm_pkg::*;

  localparam int unsigned BLOCK_W = $clog2(FETCH_BYTES);
  localparam int unsigned BLOCK_CNT_W = $clog2(FETCH_INSTRS + 1);
  localparam int unsigned PHT_COL_W = $clog2(PHT_COUNTERS_PER_ROW);
  localparam int unsigned BTB_WAY_W = $clog2(BTB_WAYS);
  localparam int unsigned BTB_ENTRY_W = 64;
  localparam int unsigned BTB_TAG_W = 16;
  localparam int unsigned BTB_TARGET_W = BTB_ENTRY_W - 1 - $bits(
      ctrl_kind_e
  ) - FETCH_SLOT_W - BTB_TAG_W;
  localparam int unsigned NUM_RESOLVE = 2;
  localparam int unsigned PHT_RAM_WIDTH = 64;

  // Fetch port slots of one thread. Slots below IFETCH_RESTART_SLOT carry
  // sequential fetch.
  localparam int unsigned SEQ_SLOTS = IFETCH_RESTART_SLOT;
  localparam int unsigned SLOT_W = IFETCH_SLOT_W;

  // Slot arrays have an entry for every slot number, so that every read by
  // identifier stays in range
  localparam int unsigned SLOT_COUNT = 1 << SLOT_W;

  // BTB row of one way
  typedef struct packed {
    logic                    valid;
    ctrl_kind_e              kind;
    logic [FETCH_SLOT_W-1:0] slot;
    logic [BTB_TAG_W-1:0]    tag;
    logic [BTB_TARGET_W-1:0] target;
  } btb_entry_t;

  // Outstanding fetch request with its prediction
  typedef struct packed {
    logic                                  valid;
    logic                                  thread;
    logic [XLEN-1:0]                       pc;
    logic                                  dropped;
    logic                                  restart;
    logic                                  pred_taken;
    logic [FETCH_SLOT_W-1:0]               pred_slot;
    ctrl_kind_e                            pred_kind;
    logic [XLEN-1:0]                       pred_target;
    logic [FTQ_IDX_W-1:0]                  ftq_idx;
    logic [GHIST_W-1:0]                    ghist;
    logic [RAS_PTR_W-1:0]                  ras_ptr;
    logic [XLEN-1:0]                       ras_top;
    logic [BTB_WAYS-1:0]                   btb_match;
    logic [BTB_WAYS-1:0]                   btb_valid;
    logic [BTB_WAYS-1:0][FETCH_SLOT_W-1:0] btb_slot;
    logic [BTB_WAY_W-1:0]                  pred_way;
  } request_t;

  // Predecode of one instruction of a block, made before fetch 3
  typedef struct packed {
    ctrl_kind_e      ctrl;
    logic            needs_ckpt;
    logic            writes_rd;
    logic            is_load;
    logic            is_store;
    iq_sel_e         iq;
    logic            is_jal;
    logic [XLEN-1:0] jal_target;
  } predecode_t;

  // Lane of the block in fetch 3. Lane k holds slot start + k, so lane 0 is
  // the slot of the fetch PC and the lanes past slot 3 wrap to the slots
  // ahead of it, which are not fetched.
  typedef struct packed {
    predecode_t              decode;
    logic [FETCH_SLOT_W-1:0] slot;
    logic                    fetched;
    logic                    block_end;
  } lane_t;

  // Fetch block in the target queue, with its prediction state
  typedef struct packed {
    logic [XLEN-1:0]                       pc;
    logic                                  pred_taken;
    logic [FETCH_SLOT_W-1:0]               pred_slot;
    ctrl_kind_e                            pred_kind;
    logic [XLEN-1:0]                       pred_target;
    logic [BTB_WAYS-1:0]                   btb_match;
    logic [BTB_WAY_W-1:0]                  pred_way;
    logic [GHIST_W-1:0]                    ghist;
    logic [PHT_ROW_W-1:0]                  row_addr;
    logic [PHT_ROW_BITS-1:0]               row;
    logic [RAS_PTR_W-1:0]                  ras_ptr;
    logic [XLEN-1:0]                       ras_top;
    logic [BTB_WAYS-1:0]                   btb_usable;
    logic [BTB_WAYS-1:0]                   btb_valid;
    logic [BTB_WAYS-1:0][FETCH_SLOT_W-1:0] btb_slot;
  } ftq_entry_t;

  // Instructions that a block can write into the fetch queue, up to its
  // predicted exit once the prediction is known
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BLOCK_CNT_W-1:0] block_count(request_t request, logic predicted);
    logic [FETCH_SLOT_W-1:0] last;
    last = (predicted && request.pred_taken) ? request.pred_slot : FETCH_SLOT_W'(FETCH_INSTRS - 1);
    return BLOCK_CNT_W'(last) - BLOCK_CNT_W'(request.pc[BLOCK_W-1:2]) + 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Request of a block taken from the target queue
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic request_t block_request(ftq_entry_t entry, logic [FTQ_IDX_W-1:0] idx);
    request_t request;
    request = '0;
    request.pc = entry.pc;
    request.pred_taken = entry.pred_taken;
    request.pred_slot = entry.pred_slot;
    request.pred_kind = entry.pred_kind;
    request.pred_target = entry.pred_target;
    request.ftq_idx = idx;
    request.ghist = entry.ghist;
    request.ras_ptr = entry.ras_ptr;
    request.ras_top = entry.ras_top;
    request.btb_match = entry.btb_match;
    request.btb_valid = entry.btb_valid;
    request.btb_slot = entry.btb_slot;
    request.pred_way = entry.pred_way;
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BTB write of one way
  typedef struct packed {
    logic [BTB_SET_W-1:0] set;
    logic [BTB_WAY_W-1:0] way;
    btb_entry_t           entry;
  } btb_update_t;

  // Gshare row and counter of an instruction. The helpers below read a few
  // bits of wide arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PHT_ROW_W-1:0] pht_row(logic [GHIST_W-1:0] ghist, logic [XLEN-1:0] pc);
    return ghist[PHT_COL_W+:PHT_ROW_W] ^ pc[2+PHT_COL_W+:PHT_ROW_W];
  endfunction

  function automatic logic [PHT_COL_W-1:0] pht_col(logic [GHIST_W-1:0] ghist, logic [XLEN-1:0] pc);
    return ghist[PHT_COL_W-1:0] ^ pc[2+:PHT_COL_W];
  endfunction

  // BTB set, tag and target. The top set bit takes the parity of the tag
  // bits as well. Both harts' code usually lies at the same offsets of
  // regions whose tags differ in one bit, and their loops then fall into
  // different halves of the sets. The target's upper bits come from the
  // block.
  function automatic logic [BTB_SET_W-1:0] btb_set(logic [XLEN-1:0] pc);
    return pc[BLOCK_W+:BTB_SET_W] ^ {^pc[BLOCK_W+BTB_SET_W+:BTB_TAG_W], (BTB_SET_W - 1)'(0)};
  endfunction

  function automatic logic [BTB_TAG_W-1:0] btb_tag(logic [XLEN-1:0] pc);
    return pc[BLOCK_W+BTB_SET_W+:BTB_TAG_W];
  endfunction

  function automatic logic [XLEN-1:0] btb_target(logic [XLEN-1:0] pc, btb_entry_t entry);
    return {pc[XLEN-1:BTB_TARGET_W+2], entry.target, 2'b00};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Way for a transfer: its own entry, else a free way, else the victim. A block
  // can hold one entry in each way, so two taken transfers of a block both fit.
  function automatic logic [BTB_WAY_W-1:0] btb_way(
      logic [BTB_WAYS-1:0] match, logic [BTB_WAYS-1:0] valid,
      logic [BTB_WAYS-1:0][FETCH_SLOT_W-1:0] slots, logic [FETCH_SLOT_W-1:0] slot, logic victim);
    for (int w = 0; w < BTB_WAYS; w++) begin
      if (match[w] && (slots[w] == slot)) return BTB_WAY_W'(w);
    end
    for (int w = 0; w < BTB_WAYS; w++) begin
      if (!valid[w]) return BTB_WAY_W'(w);
    end
    return victim;
  endfunction

endpackage
