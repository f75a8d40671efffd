// Reorder buffer entry layout

package bsm_rob_pkg;

  import bsm_pkg::*;

  // Fields written once at dispatch that retirement reads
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
  } rob_retire_info_t;

  // Fields written once at dispatch, the branch mask included
  typedef struct packed {
    rob_retire_info_t retire;
    br_mask_t         br_mask;
  } rob_info_t;

  // Fields written at dispatch and again at completion
  typedef struct packed {
    logic            complete;
    logic            refetch;
    logic            exc_valid;
    exc_cause_e      exc_cause;
    logic [XLEN-1:0] value;
  } rob_result_t;

  // One stored entry with a parity bit per write group. The branch mask has a bit of its own,
  // so that a checkpoint release at dispatch does not hold up the parity of the other fields.
  typedef struct packed {
    rob_info_t       info;
    logic            info_parity;
    logic            br_mask_parity;
    logic [XLEN-1:0] next_pc;
    logic            next_pc_parity;
    rob_result_t     result;
    logic            result_parity;
  } rob_entry_t;

  // Entry as a bank port reads it, with the branch mask already checked
  typedef struct packed {
    rob_retire_info_t info;
    logic             info_parity;
    logic             br_mask_fail;
    logic [XLEN-1:0]  next_pc;
    logic             next_pc_parity;
    rob_result_t      result;
    logic             result_parity;
  } rob_view_t;

  // Entry as retirement keeps it
  typedef struct packed {
    rob_retire_info_t info;
    logic [XLEN-1:0]  next_pc;
    rob_result_t      result;
  } rob_slot_t;

  // Parity groups, in the order of the error syndrome
  localparam int unsigned PARITY_INFO = 0;
  localparam int unsigned PARITY_NEXT_PC = 1;
  localparam int unsigned PARITY_RESULT = 2;
  localparam int unsigned PARITY_GROUPS = 3;

  // Slot of the retirement window as read
  typedef struct packed {
    logic                     valid;
    logic [ROB_IDX_W-1:0]     idx;
    rob_slot_t                entry;
    logic [PARITY_GROUPS-1:0] parity_fail;
  } rob_read_t;

  // Banks by index modulo the group width. Every partition must start and end on a bank
  // boundary, or slot k would not stay on bank (head + k) mod 3 across the wrap, so a size
  // without that property keeps one bank.
  localparam int unsigned ROB_BANKS = (ROB_ENTRIES % (2 * GROUP_WIDTH) == 0) ? GROUP_WIDTH : 1;
  localparam int unsigned ROB_BANK_W = 2;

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

  // Check the three parity groups of a read
  function automatic logic [PARITY_GROUPS-1:0] rob_parity_fail(rob_view_t view);
    logic [PARITY_GROUPS-1:0] fail;
    fail[PARITY_INFO] = (^{view.info, view.info_parity}) | view.br_mask_fail;
    fail[PARITY_NEXT_PC] = ^{view.next_pc, view.next_pc_parity};
    fail[PARITY_RESULT] = ^{view.result, view.result_parity};
    return fail;
  endfunction

  // Count the entries from one index up to another inside a partition
  function automatic logic [ROB_CNT_W-1:0] rob_wrap_distance(
      logic [ROB_IDX_W-1:0] from, logic [ROB_IDX_W-1:0] to, logic [ROB_CNT_W-1:0] share);
    logic [ROB_CNT_W:0] distance;
    distance = (ROB_CNT_W + 1)'(to) - (ROB_CNT_W + 1)'(from);
    if (to < from) distance = distance + (ROB_CNT_W + 1)'(share);
    return ROB_CNT_W'(distance);
  endfunction

  // Find the bank of an index. Bit b weighs 2^b, which is 1 or 2 modulo 3 as b is even or odd.
  function automatic logic [ROB_BANK_W-1:0] rob_bank(logic [ROB_IDX_W-1:0] idx);
    logic [ROB_IDX_W+1:0] sum;
    if (ROB_BANKS == 1) return '0;
    sum = '0;
    for (int b = 0; b < ROB_IDX_W; b++) begin
      if (idx[b]) sum = sum + ((b % 2 == 0) ? (ROB_IDX_W + 2)'(1) : (ROB_IDX_W + 2)'(2));
    end
    for (int step = 0; step < ROB_IDX_W; step++) begin
      if (sum >= (ROB_IDX_W + 2)'(ROB_BANKS)) sum = sum - (ROB_IDX_W + 2)'(ROB_BANKS);
    end
    return ROB_BANK_W'(sum);
  endfunction

  // Step a bank by up to one group
  function automatic logic [ROB_BANK_W-1:0] rob_bank_step(logic [ROB_BANK_W-1:0] bank,
                                                          logic [GROUP_CNT_W-1:0] step);
    logic [ROB_BANK_W:0] sum;
    if (ROB_BANKS == 1) return '0;
    sum = (ROB_BANK_W + 1)'(bank) + (ROB_BANK_W + 1)'(step);
    if (sum >= (ROB_BANK_W + 1)'(ROB_BANKS)) sum = sum - (ROB_BANK_W + 1)'(ROB_BANKS);
    return ROB_BANK_W'(sum);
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

  // Registered comparison of one store pair, named by both copies' indices
  typedef struct packed {
    logic                                  valid;
    logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_idx;
    logic [NUM_THREADS-1:0][SQ_IDX_W-1:0]  sq_idx;
    logic                                  equal;
  } store_outcome_t;

  // Retirement fields of a head entry, kept for a performed access
  typedef struct packed {
    rob_retire_info_t info;
    logic [XLEN-1:0]  next_pc;
  } rob_keep_t;

endpackage
