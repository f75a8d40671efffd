// Reorder buffer entry layout

package bsm_rob_pkg;

  import bsm_pkg::*;

  // Fields written once at dispatch, the branch mask included
  typedef struct packed {
    logic [XLEN-1:0]      pc;
    logic [ILEN-1:0]      instr;
    fu_e                  fu;
    logic [OP_W-1:0]      op;
    logic                 rd_used;
    logic [AREG_W-1:0]    rd;
    logic [PREG_W-1:0]    prd;
    logic [PREG_W-1:0]    old_prd;
    logic                 is_load;
    logic                 is_store;
    logic [LQ_IDX_W-1:0]  lq_idx;
    logic [SQ_IDX_W-1:0]  sq_idx;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic                 head_only;
    br_mask_t             br_mask;
  } rob_info_t;

  // Fields written at dispatch and again at completion
  typedef struct packed {
    logic            complete;
    logic            refetch;
    logic            exc_valid;
    exc_cause_e      exc_cause;
    logic [XLEN-1:0] value;
  } rob_result_t;

  // One stored entry with a parity bit per write group
  typedef struct packed {
    rob_info_t       info;
    logic            info_parity;
    logic [XLEN-1:0] next_pc;
    logic            next_pc_parity;
    rob_result_t     result;
    logic            result_parity;
  } rob_entry_t;

  // Entry as read for retirement
  typedef struct packed {
    logic                 valid;
    logic [ROB_IDX_W-1:0] idx;
    rob_entry_t           entry;
  } rob_read_t;

  // Field groups of a pair comparison, in the order of the divergence syndrome
  localparam int unsigned PAIR_DIFF_PC = 0;
  localparam int unsigned PAIR_DIFF_NEXT_PC = 1;
  localparam int unsigned PAIR_DIFF_DEST = 2;
  localparam int unsigned PAIR_DIFF_EXCEPTION = 3;
  localparam int unsigned PAIR_DIFF_W = 4;

  // Divergence syndrome: pair entry in the low bits, then the store, slot and field groups
  localparam int unsigned SYND_DIV_STORE_BIT = 9;
  localparam int unsigned SYND_DIV_SLOT_LSB = 10;
  localparam int unsigned SYND_DIV_GROUP_LSB = 12;

  // Check the three parity groups of an entry
  function automatic logic rob_parity_error(rob_entry_t entry);
    return (^{entry.info, entry.info_parity}) | (^{entry.next_pc, entry.next_pc_parity}) |
        (^{entry.result, entry.result_parity});
  endfunction

  // Step an index inside a partition
  function automatic logic [ROB_IDX_W-1:0] rob_wrap_add(
      logic [ROB_IDX_W-1:0] idx, logic [ROB_CNT_W-1:0] step, logic [ROB_IDX_W-1:0] base,
      logic [ROB_CNT_W-1:0] share);
    logic [ROB_CNT_W:0] offset;
    offset = (ROB_CNT_W + 1)'(idx - base) + (ROB_CNT_W + 1)'(step);
    if (offset >= (ROB_CNT_W + 1)'(share)) offset = offset - (ROB_CNT_W + 1)'(share);
    return base + ROB_IDX_W'(offset);
  endfunction

  function automatic logic [ROB_IDX_W-1:0] rob_wrap_sub(
      logic [ROB_IDX_W-1:0] idx, logic [ROB_CNT_W-1:0] step, logic [ROB_IDX_W-1:0] base,
      logic [ROB_CNT_W-1:0] share);
    logic [ROB_CNT_W:0] offset;
    offset = (ROB_CNT_W + 1)'(idx - base) + (ROB_CNT_W + 1)'(share) - (ROB_CNT_W + 1)'(step);
    if (offset >= (ROB_CNT_W + 1)'(share)) offset = offset - (ROB_CNT_W + 1)'(share);
    return base + ROB_IDX_W'(offset);
  endfunction

endpackage
