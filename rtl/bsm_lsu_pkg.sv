// Load/store unit types

package bsm_lsu_pkg;

  import bsm_pkg::*;

  // Load-wait predictor
  localparam int unsigned LOAD_WAIT_ENTRIES = 64;
  localparam int unsigned LOAD_WAIT_IDX_W = $clog2(LOAD_WAIT_ENTRIES);
  localparam int unsigned LOAD_WAIT_CLEAR_W = 14;

  localparam int unsigned LANE_OFS_W = $clog2(DMEM_STRB_W);
  localparam int unsigned DWORD_W = XLEN - LANE_OFS_W;

  // Load-queue entry states
  typedef enum logic [2:0] {
    LQ_WAIT_EXEC = 3'd0,
    LQ_PIPE = 3'd1,
    LQ_RESEND = 3'd2,
    LQ_HOLD = 3'd3,
    LQ_HEAD = 3'd4,
    LQ_MISS = 3'd5,
    LQ_DONE = 3'd6,
    LQ_DATA = 3'd7
  } lq_state_e;

  typedef struct packed {
    logic                       valid;
    logic                       thread;
    logic [ROB_IDX_W-1:0]       rob_idx;
    br_mask_t                   br_mask;
    lq_state_e                  state;
    logic                       is_amo;
    logic [OP_W-1:0]            amo_op;
    logic                       device;
    logic                       executed;
    logic                       performed;
    logic [XLEN-1:0]            pc;
    logic [XLEN-1:0]            addr;
    mem_size_e                  size;
    logic                       is_unsigned;
    logic [DMEM_STRB_W-1:0]     strb;
    logic [XLEN-1:0]            wdata;
    logic                       rsp_error;
    logic                       rd_used;
    logic [PREG_W-1:0]          prd;
    logic [LOAD_WAIT_IDX_W-1:0] pc_idx;
    logic [SQ_ENTRIES-1:0]      older;
    logic [SQ_ENTRIES-1:0]      wait_free;
    logic [SQ_ENTRIES-1:0]      wait_addr;
  } lq_entry_t;

  typedef struct packed {
    logic                   valid;
    logic                   thread;
    logic [ROB_IDX_W-1:0]   rob_idx;
    br_mask_t               br_mask;
    logic                   addr_valid;
    logic [XLEN-1:0]        pc;
    logic [XLEN-1:0]        addr;
    mem_size_e              size;
    logic [XLEN-1:0]        data;
    logic [DMEM_STRB_W-1:0] strb;
    logic                   committed;
    logic                   dev_wait;
    logic                   performed;
  } sq_entry_t;

  // Outstanding request kinds
  typedef enum logic [1:0] {
    REQ_LOAD  = 2'd0,
    REQ_STORE = 2'd1,
    REQ_HEAD  = 2'd2
  } req_kind_e;

  typedef struct packed {
    logic                valid;
    req_kind_e           kind;
    logic                drop;
    logic                performed;
    logic                thread;
    br_mask_t            br_mask;
    logic                from_sq;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic [XLEN-1:0]     addr;
    logic                pair;
    logic [LQ_IDX_W-1:0] pair_lq_idx;
    logic [SQ_IDX_W-1:0] pair_sq_idx;
  } id_entry_t;

  // Load pipeline token, from the address stage to writeback
  typedef struct packed {
    logic                   valid;
    logic                   search;
    logic                   done;
    logic                   from_exec;
    logic                   thread;
    logic [ROB_IDX_W-1:0]   rob_idx;
    br_mask_t               br_mask;
    logic [LQ_IDX_W-1:0]    lq_idx;
    logic                   rd_used;
    logic [PREG_W-1:0]      prd;
    logic [XLEN-1:0]        addr;
    mem_size_e              size;
    logic                   is_unsigned;
    logic [DMEM_STRB_W-1:0] strb;
    logic                   sent;
    logic [DMEM_ID_W-1:0]   id;
    logic                   spec;
    logic                   exc_valid;
    exc_cause_e             exc_cause;
    logic [XLEN-1:0]        value;
  } token_t;

  // LR reservation of one thread
  typedef struct packed {
    logic               valid;
    logic [DWORD_W-1:0] dword;
  } reservation_t;

  // Store after the address stage
  typedef struct packed {
    logic                   valid;
    logic                   thread;
    logic [ROB_IDX_W-1:0]   rob_idx;
    br_mask_t               br_mask;
    logic [SQ_IDX_W-1:0]    sq_idx;
    logic [XLEN-1:0]        addr;
    logic [DMEM_STRB_W-1:0] strb;
    logic                   exc_valid;
    logic                   device;
  } store_stage_t;

  // Register write and completion in writeback
  typedef struct packed {
    logic                 valid;
    logic                 keep;
    logic                 thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    br_mask_t             br_mask;
    logic                 rd_used;
    logic [PREG_W-1:0]    prd;
    logic [XLEN-1:0]      value;
    logic                 exc_valid;
    exc_cause_e           exc_cause;
  } wb_slot_t;

  // Byte strobes of an access within its doubleword
  function automatic logic [DMEM_STRB_W-1:0] strb_of(logic [LANE_OFS_W-1:0] offset,
                                                     mem_size_e size);
    logic [DMEM_STRB_W-1:0] base;
    case (size)
      SIZE_B:  base = 8'h01;
      SIZE_H:  base = 8'h03;
      SIZE_W:  base = 8'h0f;
      default: base = 8'hff;
    endcase
    return base << offset;
  endfunction

  function automatic logic misaligned(logic [LANE_OFS_W-1:0] offset, mem_size_e size);
    case (size)
      SIZE_H:  return offset[0];
      SIZE_W:  return |offset[1:0];
      SIZE_D:  return |offset;
      default: return 1'b0;
    endcase
  endfunction

  // Pick a load result out of its lane and extend it
  function automatic logic [XLEN-1:0] extract(logic [XLEN-1:0] lane, logic [LANE_OFS_W-1:0] offset,
                                              mem_size_e size, logic is_unsigned);
    logic [XLEN-1:0] shifted;
    shifted = lane >> {offset, 3'b000};
    case (size)
      SIZE_B:  return is_unsigned ? {56'b0, shifted[7:0]} : {{56{shifted[7]}}, shifted[7:0]};
      SIZE_H:  return is_unsigned ? {48'b0, shifted[15:0]} : {{48{shifted[15]}}, shifted[15:0]};
      SIZE_W:  return is_unsigned ? {32'b0, shifted[31:0]} : {{32{shifted[31]}}, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

  // Wrap an index that ran past the end of its partition
  function automatic int unsigned ring_wrap(int unsigned index, int unsigned base,
                                            int unsigned share);
    if (index >= base + share) return index - share;
    return index;
  endfunction

  // Read one load-queue entry. The AND-OR select keeps an index above the last
  // entry inside the array, because the queue size is not a power of two.
  function automatic lq_entry_t lq_pick(lq_entry_t [LQ_ENTRIES-1:0] entries,
                                        logic [LQ_IDX_W-1:0] index);
    lq_entry_t result;
    result = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      result = result | (entries[e] & {$bits(lq_entry_t) {index == LQ_IDX_W'(e)}});
    end
    return result;
  endfunction

  // Bytes of a store or atomic that reach memory
  function automatic logic [XLEN-1:0] strb_bits(logic [DMEM_STRB_W-1:0] strb);
    logic [XLEN-1:0] bits;
    for (int b = 0; b < DMEM_STRB_W; b++) bits[8*b+:8] = {8{strb[b]}};
    return bits;
  endfunction

  // Keep a performed access through flushes until its response is in, and
  // after that through everything but the thread flush of a trap on it
  function automatic logic performed_kept(flush_t [NUM_THREADS-1:0] flush, logic thread,
                                          logic performed, logic responded);
    return performed && (!responded || flush[thread].kind != FLUSH_THREAD);
  endfunction

endpackage
