// Boyle-SMT shared definitions

package bsm_pkg;

  // Core sizes
  //
  // Every structure size below can be reduced for unit tests and proofs by
  // compiling with BSM_SMALL defined. The full-size build leaves it undefined.
  localparam int unsigned XLEN = 64;
  localparam int unsigned ILEN = 32;
  localparam int unsigned NUM_THREADS = 2;
  localparam int unsigned THREAD_W = 1;
  localparam int unsigned NUM_AREGS = 32;
  localparam int unsigned AREG_W = 5;

  localparam int unsigned FETCH_BYTES = 16;
  localparam int unsigned FETCH_DATA_W = 8 * FETCH_BYTES;
  localparam int unsigned FETCH_INSTRS = FETCH_BYTES / 4;
  localparam int unsigned FETCH_SLOT_W = $clog2(FETCH_INSTRS);
  localparam int unsigned IFETCH_MAX_SEQUENTIAL = 4;

  // Fetch request identifier: thread in the top bit, then the slot. Slots 0
  // to 3 carry sequential fetch. Slots 4 and 5 are the thread's restart
  // identifiers: slot 4 takes the first request after a thread or recovery
  // flush, and slot 5 a recovery's first request while slot 4 is outstanding.
  // Slots 6 and 7 are never sent.
  localparam int unsigned IFETCH_SLOT_W = 3;
  localparam int unsigned IFETCH_RESTART_SLOT = IFETCH_MAX_SEQUENTIAL;
  localparam int unsigned IFETCH_RECOVERY_SLOT = IFETCH_RESTART_SLOT + 1;
  localparam int unsigned IFETCH_SLOTS = IFETCH_RECOVERY_SLOT + 1;
  localparam int unsigned IFETCH_RESTART_IDS = IFETCH_SLOTS - IFETCH_RESTART_SLOT;
  localparam int unsigned IFETCH_ID_W = THREAD_W + IFETCH_SLOT_W;
  localparam int unsigned IFETCH_MAX_OUTSTANDING = NUM_THREADS * IFETCH_SLOTS;

  localparam int unsigned GROUP_WIDTH = 3;
  localparam int unsigned GROUP_CNT_W = 2;

  localparam int unsigned GHIST_W = 12;
  localparam int unsigned RAS_DEPTH = 8;
  localparam int unsigned RAS_PTR_W = $clog2(RAS_DEPTH);

  localparam int unsigned NUM_ISSUE_PORTS = 4;
  localparam int unsigned NUM_RF_READ = 2 * NUM_ISSUE_PORTS;
  localparam int unsigned NUM_WB_PORTS = 4;
  localparam int unsigned NUM_IQ_WAKEUP = 2;
  localparam int unsigned NUM_WAKEUP = 6;
  localparam int unsigned NUM_COMPLETE = 5;

  localparam int unsigned DMEM_ID_W = 3;
  localparam int unsigned DMEM_IDS = 1 << DMEM_ID_W;
  localparam int unsigned DMEM_HIT_LATENCY = 3;
  localparam int unsigned DMEM_STRB_W = XLEN / 8;

  localparam int unsigned REPLAY_BOUND = 24;
  localparam int unsigned REPLAY_FAIL_LIMIT = 2;
  localparam int unsigned WATCHDOG_W = 20;
  localparam int unsigned WATCHDOG_RESET_LIMIT = 16384;

`ifdef BSM_TINY
  // Proof size. Rename maps only x1 to x4 of each thread, so the 12 physical
  // registers leave each thread two free ones. This build runs no programs.
  localparam int unsigned RENAMED_AREGS = 4;
  localparam int unsigned NUM_PREGS = 12;
  localparam int unsigned ROB_ENTRIES = 8;
  localparam int unsigned LQ_ENTRIES = 4;
  localparam int unsigned SQ_ENTRIES = 4;
  localparam int unsigned IQ_ENTRIES = 8;
  localparam int unsigned NUM_CKPTS = 2;
  localparam int unsigned FQ_DEPTH = 8;
  localparam int unsigned FTQ_DEPTH = 8;
  localparam int unsigned BTB_SETS = 16;
  localparam int unsigned PHT_ROWS = 16;
`elsif BSM_SMALL
  localparam int unsigned RENAMED_AREGS = NUM_AREGS - 1;
  localparam int unsigned NUM_PREGS = 80;
  localparam int unsigned ROB_ENTRIES = 16;
  localparam int unsigned LQ_ENTRIES = 8;
  localparam int unsigned SQ_ENTRIES = 4;
  localparam int unsigned IQ_ENTRIES = 8;
  localparam int unsigned NUM_CKPTS = 2;
  localparam int unsigned FQ_DEPTH = 8;
  localparam int unsigned FTQ_DEPTH = 8;
  localparam int unsigned BTB_SETS = 16;
  localparam int unsigned PHT_ROWS = 16;
`else
  localparam int unsigned RENAMED_AREGS = NUM_AREGS - 1;
  localparam int unsigned NUM_PREGS = 128;
  localparam int unsigned ROB_ENTRIES = 96;
  localparam int unsigned LQ_ENTRIES = 24;
  localparam int unsigned SQ_ENTRIES = 16;
  localparam int unsigned IQ_ENTRIES = 16;
  localparam int unsigned NUM_CKPTS = 6;
  localparam int unsigned FQ_DEPTH = 32;
  localparam int unsigned FTQ_DEPTH = 32;
  localparam int unsigned BTB_SETS = 256;
  localparam int unsigned PHT_ROWS = 256;
`endif

  localparam int unsigned PREG_W = $clog2(NUM_PREGS);
  localparam int unsigned PREG_CNT_W = $clog2(NUM_PREGS + 1);
  localparam int unsigned ROB_IDX_W = $clog2(ROB_ENTRIES);
  localparam int unsigned ROB_CNT_W = $clog2(ROB_ENTRIES + 1);
  localparam int unsigned LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam int unsigned LQ_CNT_W = $clog2(LQ_ENTRIES + 1);
  localparam int unsigned SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam int unsigned SQ_CNT_W = $clog2(SQ_ENTRIES + 1);
  localparam int unsigned IQ_IDX_W = $clog2(IQ_ENTRIES);
  localparam int unsigned IQ_CNT_W = $clog2(IQ_ENTRIES + 1);
  localparam int unsigned CKPT_ID_W = $clog2(NUM_CKPTS);
  localparam int unsigned CKPT_CNT_W = $clog2(NUM_CKPTS + 1);
  localparam int unsigned FQ_CNT_W = $clog2(FQ_DEPTH + 1);
  localparam int unsigned FTQ_IDX_W = $clog2(FTQ_DEPTH);
  localparam int unsigned ICOUNT_W = 8;

  // Two BTB ways of BTB_SETS rows each, one RAM per way
  localparam int unsigned BTB_WAYS = 2;
  localparam int unsigned BTB_SET_W = $clog2(BTB_SETS);
  localparam int unsigned PHT_ROW_W = $clog2(PHT_ROWS);
  localparam int unsigned PHT_COUNTERS_PER_ROW = 16;
  localparam int unsigned PHT_ROW_BITS = 2 * PHT_COUNTERS_PER_ROW;

  // SECDED codeword of one map entry: Hamming over PREG_W data bits plus an
  // overall parity bit, which corrects one flipped bit and detects two
  localparam int unsigned MAP_CHECK_W = $clog2(PREG_W + $clog2(PREG_W) + 2) + 1;
  localparam int unsigned MAP_CODE_W = PREG_W + MAP_CHECK_W;

  // Thread configurations
  typedef enum logic [1:0] {
    CFG_SPLIT_BOTH = 2'd0,
    CFG_SPLIT_PARKED = 2'd1,
    CFG_REDUNDANT = 2'd2
  } config_e;

  // Entries of a halved structure that a thread owns, and the first of them.
  // Thread 1's share goes to thread 0 while it is parked.
  function automatic int unsigned thread_share(config_e cfg, logic thread, int unsigned entries);
    if (cfg == CFG_SPLIT_PARKED) return thread ? 0 : entries;
    return entries >> 1;
  endfunction

  function automatic int unsigned thread_base(config_e cfg, logic thread, int unsigned entries);
    if (cfg == CFG_SPLIT_PARKED || !thread) return 0;
    return entries >> 1;
  endfunction

  // Per-thread shares of each configuration
  function automatic logic [ROB_CNT_W-1:0] rob_share(config_e cfg, logic thread);
    return ROB_CNT_W'(thread_share(cfg, thread, ROB_ENTRIES));
  endfunction

  function automatic logic [ROB_IDX_W-1:0] rob_base(config_e cfg, logic thread);
    return ROB_IDX_W'(thread_base(cfg, thread, ROB_ENTRIES));
  endfunction

  function automatic logic [LQ_CNT_W-1:0] lq_share(config_e cfg, logic thread);
    return LQ_CNT_W'(thread_share(cfg, thread, LQ_ENTRIES));
  endfunction

  function automatic logic [LQ_IDX_W-1:0] lq_base(config_e cfg, logic thread);
    return LQ_IDX_W'(thread_base(cfg, thread, LQ_ENTRIES));
  endfunction

  function automatic logic [SQ_CNT_W-1:0] sq_share(config_e cfg, logic thread);
    return SQ_CNT_W'(thread_share(cfg, thread, SQ_ENTRIES));
  endfunction

  function automatic logic [SQ_IDX_W-1:0] sq_base(config_e cfg, logic thread);
    return SQ_IDX_W'(thread_base(cfg, thread, SQ_ENTRIES));
  endfunction

  // Physical registers a thread owns, its RENAMED_AREGS mapped ones included
  function automatic logic [PREG_CNT_W-1:0] preg_share(config_e cfg, logic thread);
    return PREG_CNT_W'(thread_share(cfg, thread, NUM_PREGS));
  endfunction

  function automatic logic [IQ_CNT_W-1:0] iq_cap(config_e cfg, logic thread);
    case (cfg)
      CFG_SPLIT_PARKED: return thread ? '0 : IQ_CNT_W'(IQ_ENTRIES);
      CFG_REDUNDANT: return IQ_CNT_W'(IQ_ENTRIES / 2);
      default: return IQ_CNT_W'((IQ_ENTRIES * 3) / 4);
    endcase
  endfunction

  function automatic logic thread_runs(config_e cfg, logic thread);
    return !(cfg == CFG_SPLIT_PARKED && thread);
  endfunction

  // State thread 1 takes when a new configuration takes effect
  typedef enum logic [1:0] {
    T1_KEEP  = 2'd0,
    T1_COPY  = 2'd1,
    T1_RESET = 2'd2,
    T1_PARK  = 2'd3
  } t1_init_e;

  // Configuration change, one cycle, in the first cycle of the new cfg
  typedef struct packed {
    logic     valid;
    t1_init_e t1_init;
  } switch_t;

  // Exception causes (mcause codes)
  localparam int unsigned CAUSE_W = 6;
  typedef enum logic [CAUSE_W-1:0] {
    EXC_INSTR_MISALIGNED = 6'd0,
    EXC_INSTR_ACCESS = 6'd1,
    EXC_ILLEGAL = 6'd2,
    EXC_BREAKPOINT = 6'd3,
    EXC_LOAD_MISALIGNED = 6'd4,
    EXC_LOAD_ACCESS = 6'd5,
    EXC_STORE_MISALIGNED = 6'd6,
    EXC_STORE_ACCESS = 6'd7,
    EXC_ECALL_U = 6'd8,
    EXC_ECALL_M = 6'd11
  } exc_cause_e;

  localparam logic [CAUSE_W-1:0] IRQ_M_SOFTWARE = 6'd3;
  localparam logic [CAUSE_W-1:0] IRQ_M_TIMER = 6'd7;
  localparam logic [CAUSE_W-1:0] IRQ_M_EXTERNAL = 6'd11;

  typedef enum logic {
    PRIV_U = 1'b0,
    PRIV_M = 1'b1
  } priv_e;

  // Functional unit classes
  typedef enum logic [3:0] {
    FU_NONE = 4'd0,
    FU_ALU = 4'd1,
    FU_BRANCH = 4'd2,
    FU_MUL = 4'd3,
    FU_DIV = 4'd4,
    FU_LOAD = 4'd5,
    FU_STORE = 4'd6,
    FU_AMO = 4'd7,
    FU_CSR = 4'd8,
    FU_SYSTEM = 4'd9
  } fu_e;

  typedef enum logic [1:0] {
    IQ_A = 2'd0,
    IQ_B = 2'd1,
    IQ_M = 2'd2,
    IQ_NONE = 2'd3
  } iq_sel_e;

  localparam int unsigned NUM_IQS = 3;
  localparam int unsigned OP_W = 5;

  // ALU operations, W forms are marked by the micro-op's word bit
  typedef enum logic [OP_W-1:0] {
    ALU_ADD = 5'd0,
    ALU_SUB = 5'd1,
    ALU_SLL = 5'd2,
    ALU_SLT = 5'd3,
    ALU_SLTU = 5'd4,
    ALU_XOR = 5'd5,
    ALU_SRL = 5'd6,
    ALU_SRA = 5'd7,
    ALU_OR = 5'd8,
    ALU_AND = 5'd9,
    ALU_LUI = 5'd10
  } alu_op_e;

  typedef enum logic [OP_W-1:0] {
    BR_BEQ = 5'd0,
    BR_BNE = 5'd1,
    BR_BLT = 5'd4,
    BR_BGE = 5'd5,
    BR_BLTU = 5'd6,
    BR_BGEU = 5'd7,
    BR_JAL = 5'd8,
    BR_JALR = 5'd9
  } br_op_e;

  typedef enum logic [OP_W-1:0] {
    MD_MUL = 5'd0,
    MD_MULH = 5'd1,
    MD_MULHSU = 5'd2,
    MD_MULHU = 5'd3,
    MD_DIV = 5'd4,
    MD_DIVU = 5'd5,
    MD_REM = 5'd6,
    MD_REMU = 5'd7
  } md_op_e;

  // AMO functions, encoded as instruction bits 31:27
  typedef enum logic [OP_W-1:0] {
    AMO_ADD = 5'b00000,
    AMO_SWAP = 5'b00001,
    AMO_LR = 5'b00010,
    AMO_SC = 5'b00011,
    AMO_XOR = 5'b00100,
    AMO_OR = 5'b01000,
    AMO_AND = 5'b01100,
    AMO_MIN = 5'b10000,
    AMO_MAX = 5'b10100,
    AMO_MINU = 5'b11000,
    AMO_MAXU = 5'b11100
  } amo_op_e;

  // CSR operations, the immediate forms take zimm from the rs1 field
  typedef enum logic [OP_W-1:0] {
    CSR_RW = 5'd1,
    CSR_RS = 5'd2,
    CSR_RC = 5'd3,
    CSR_RWI = 5'd5,
    CSR_RSI = 5'd6,
    CSR_RCI = 5'd7
  } csr_op_e;

  // Operations completed at retirement by the reorder buffer
  typedef enum logic [OP_W-1:0] {
    SYS_ECALL = 5'd0,
    SYS_EBREAK = 5'd1,
    SYS_MRET = 5'd2,
    SYS_WFI = 5'd3,
    SYS_FENCE = 5'd4,
    SYS_FENCE_I = 5'd5
  } sys_op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  // Control transfer kind, as the predictor sees it
  typedef enum logic [2:0] {
    CTRL_NONE = 3'd0,
    CTRL_BRANCH = 3'd1,
    CTRL_JUMP = 3'd2,
    CTRL_CALL = 3'd3,
    CTRL_RETURN = 3'd4,
    CTRL_INDIRECT = 3'd5
  } ctrl_kind_e;

  // Fetch queue entry with predecode
  typedef struct packed {
    logic [XLEN-1:0] pc;
    logic [ILEN-1:0] instr;
    logic            fetch_error;
    logic            pred_taken;
    logic [XLEN-1:0] pred_target;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    ctrl_kind_e      ctrl;
    logic            needs_ckpt;
    logic            writes_rd;
    logic            is_load;
    logic            is_store;
    iq_sel_e         iq;
  } fq_entry_t;

  // Decoded micro-op
  typedef struct packed {
    logic [XLEN-1:0] pc;
    logic [ILEN-1:0] instr;
    fu_e             fu;
    logic [OP_W-1:0] op;
    logic            word;
    iq_sel_e         iq;
    logic [AREG_W-1:0] rs1;
    logic [AREG_W-1:0] rs2;
    logic [AREG_W-1:0] rd;
    logic            rs1_used;
    logic            rs2_used;
    logic            rd_used;
    logic            src1_pc;
    logic            src2_imm;
    logic [31:0]     imm;
    mem_size_e       mem_size;
    logic            mem_unsigned;
    logic            aq;
    logic            rl;
    logic            head_only;
    ctrl_kind_e      ctrl;
    logic            needs_ckpt;
    logic            pred_taken;
    logic [XLEN-1:0] pred_target;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic            exc_valid;
    exc_cause_e      exc_cause;
  } uop_t;

  typedef logic [NUM_CKPTS-1:0] br_mask_t;

  // Reorder-buffer fields that rename 2 forms a stage ahead of the write. The
  // info parity leaves out the queue indices, which dispersal adds.
  typedef struct packed {
    logic [XLEN-1:0] next_pc;
    logic            next_pc_parity;
    logic            info_parity;
    logic            br_mask_parity;
    logic [XLEN-1:0] value;
    logic            result_parity;
  } rob_early_t;

  // Renamed micro-op as it leaves rename for dispatch
  typedef struct packed {
    rob_early_t      rob;
    uop_t            uop;
    logic            thread;
    logic [PREG_W-1:0] prs1;
    logic [PREG_W-1:0] prs2;
    logic [PREG_W-1:0] prd;
    logic [PREG_W-1:0] old_prd;
    logic            prs1_ready;
    logic            prs2_ready;
    logic            ckpt_valid;
    logic [CKPT_ID_W-1:0] ckpt_id;
    br_mask_t        br_mask;
    logic            hold;
  } rn_uop_t;

  // Issue-queue payload, protected by one parity bit in the queue
  typedef struct packed {
    logic            thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    fu_e             fu;
    logic [OP_W-1:0] op;
    logic            word;
    logic [PREG_W-1:0] prs1;
    logic [PREG_W-1:0] prs2;
    logic [PREG_W-1:0] prd;
    logic            rs1_used;
    logic            rs2_used;
    logic            rd_used;
    logic            src1_pc;
    logic            src2_imm;
    logic [31:0]     imm;
    logic [XLEN-1:0] pc;
    ctrl_kind_e      ctrl;
    logic            pred_taken;
    logic [XLEN-1:0] pred_target;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic            ckpt_valid;
    logic [CKPT_ID_W-1:0] ckpt_id;
    br_mask_t        br_mask;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    mem_size_e       mem_size;
    logic            mem_unsigned;
    logic            aq;
    logic            rl;
    logic            head_only;
  } iq_payload_t;

  // Issue-queue write from dispatch
  typedef struct packed {
    logic        valid;
    iq_payload_t payload;
    logic        prs1_ready;
    logic        prs2_ready;
  } iq_write_t;

  // Tag broadcast that wakes waiting operands
  typedef struct packed {
    logic        valid;
    logic [PREG_W-1:0] preg;
    logic        speculative;
  } wakeup_t;

  // Load hit confirmation, three cycles after the speculative wakeup, while
  // the consumers selected on it are in execute
  typedef struct packed {
    logic        valid;
    logic [PREG_W-1:0] preg;
    logic        hit;
  } load_confirm_t;

  // Micro-op in register read, then in execute with its operands
  typedef struct packed {
    logic        valid;
    iq_payload_t payload;
  } issue_t;

  typedef struct packed {
    logic        valid;
    iq_payload_t payload;
    logic [XLEN-1:0] src1;
    logic [XLEN-1:0] src2;
  } exec_t;

  // Register write and bypass source
  typedef struct packed {
    logic        valid;
    logic [PREG_W-1:0] prd;
    logic [XLEN-1:0] value;
  } wb_t;

  // Register copy of a mode switch, from the rebuild engine: dst takes the
  // value of src, or zero
  typedef struct packed {
    logic        valid;
    logic        zero;
    logic [PREG_W-1:0] src;
    logic [PREG_W-1:0] dst;
  } rf_copy_t;

  // Reorder-buffer completion
  typedef struct packed {
    logic        valid;
    logic        thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [XLEN-1:0] value;
    logic        next_pc_valid;
    logic [XLEN-1:0] next_pc;
    logic        exc_valid;
    exc_cause_e  exc_cause;
  } complete_t;

  // Branch and jump resolution, registered in writeback
  typedef struct packed {
    logic        valid;
    logic        thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [XLEN-1:0] pc;
    ctrl_kind_e  ctrl;
    logic        taken;
    logic [XLEN-1:0] target;
    logic        mispredict;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic        ckpt_valid;
    logic [CKPT_ID_W-1:0] ckpt_id;
    br_mask_t    br_mask;
  } br_resolve_t;

  // Checkpoint release by a correctly predicted branch
  typedef struct packed {
    logic        valid;
    logic        thread;
    logic [CKPT_ID_W-1:0] ckpt_id;
    br_mask_t    mask;
  } br_clear_t;

  typedef enum logic [1:0] {
    FLUSH_BRANCH = 2'd0,
    FLUSH_THREAD = 2'd1,
    FLUSH_RECOVERY = 2'd2
  } flush_kind_e;

  // Flush of one thread, as broadcast to every unit. A mode switch restarts
  // a thread with clear_predictor set, which clears its global history and
  // return stack. The kill is decoded before the broadcast register, so a
  // unit tests a micro-op with one AND-OR: kill_all for a thread or recovery
  // flush, kill_mask holding the checkpoint bit of a branch kill.
  typedef struct packed {
    logic        valid;
    flush_kind_e kind;
    logic [CKPT_ID_W-1:0] ckpt_id;
    logic [XLEN-1:0] target;
    logic        redirect;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic        taken;
    logic        clear_predictor;
    logic        kill_all;
    br_mask_t    kill_mask;
  } flush_t;

  // Sum with a prefix carry tree. Synthesis builds a plain sum as a ripple
  // chain, which is far too slow for 64 bits. Constant operand bits fold away.
  function automatic logic [XLEN-1:0] prefix_add(logic [XLEN-1:0] a, logic [XLEN-1:0] b);
    logic [XLEN-1:0] carry_out;
    logic [XLEN-1:0] carry_run;
    carry_out = a & b;
    carry_run = a ^ b;
    for (int span = 1; span < XLEN; span = 2 * span) begin
      for (int i = XLEN - 1; i >= span; i--) begin
        carry_out[i] = carry_out[i] | (carry_run[i] & carry_out[i-span]);
        carry_run[i] = carry_run[i] & carry_run[i-span];
      end
    end
    return a ^ b ^ {carry_out[XLEN-2:0], 1'b0};
  endfunction

  // Reorder-buffer marks of a micro-op
  function automatic logic uop_rob_only(fu_e fu, logic exc_valid);
    return exc_valid || (fu == FU_SYSTEM) || (fu == FU_NONE);
  endfunction

  function automatic logic uop_is_load(fu_e fu, logic exc_valid);
    return !uop_rob_only(fu, exc_valid) && ((fu == FU_LOAD) || (fu == FU_AMO));
  endfunction

  function automatic logic uop_is_store(fu_e fu, logic exc_valid);
    return !uop_rob_only(fu, exc_valid) && (fu == FU_STORE);
  endfunction

  // Form the reorder-buffer fields of a renamed micro-op. Fetch and decode
  // exceptions take their mtval here, because no unit completes them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rob_early_t rob_early(uop_t uop, logic [PREG_W-1:0] prd,
                                           logic [PREG_W-1:0] old_prd, br_mask_t br_mask);
    rob_early_t early;
    early.next_pc = prefix_add(uop.pc, XLEN'(4));
    early.next_pc_parity = ^early.next_pc;
    early.info_parity = ^{
        uop.pc,
        uop.instr,
        uop.fu,
        uop.op,
        uop.rd_used,
        uop.rd,
        prd,
        old_prd,
        uop_is_load(uop.fu, uop.exc_valid),
        uop_is_store(uop.fu, uop.exc_valid),
        uop.ftq_idx,
        uop.head_only
    };
    early.br_mask_parity = ^br_mask;
    early.value = '0;
    if (uop.exc_valid) begin
      case (uop.exc_cause)
        EXC_ILLEGAL: early.value = XLEN'(uop.instr);
        EXC_INSTR_ACCESS, EXC_INSTR_MISALIGNED, EXC_BREAKPOINT: early.value = uop.pc;
        default: early.value = '0;
      endcase
    end
    early.result_parity = ^{
        uop_rob_only(uop.fu, uop.exc_valid), 1'b0, uop.exc_valid, uop.exc_cause, early.value
    };
    return early;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One-hot mask bit of a checkpoint, zero past the last checkpoint
  function automatic br_mask_t ckpt_bit(logic [CKPT_ID_W-1:0] ckpt_id);
    br_mask_t bits;
    for (int ckpt = 0; ckpt < NUM_CKPTS; ckpt++) bits[ckpt] = ckpt_id == CKPT_ID_W'(ckpt);
    return bits;
  endfunction

  // Test one checkpoint bit of a mask
  function automatic logic ckpt_held(br_mask_t mask, logic [CKPT_ID_W-1:0] ckpt_id);
    return |(mask & ckpt_bit(ckpt_id));
  endfunction

  // Kill test against this cycle's flushes
  function automatic logic is_killed(flush_t [NUM_THREADS-1:0] flush, logic thread, br_mask_t mask);
    return flush[thread].kill_all || |(mask & flush[thread].kill_mask);
  endfunction

  // Kill fields of a flush, set where the broadcast is registered
  function automatic flush_t decode_flush(flush_t flush);
    flush_t result;
    result = flush;
    result.kill_all = flush.valid && flush.kind != FLUSH_BRANCH;
    result.kill_mask = (flush.valid && flush.kind == FLUSH_BRANCH) ? ckpt_bit(flush.ckpt_id) : '0;
    return result;
  endfunction

  // Mask field of a checkpoint release
  function automatic br_clear_t decode_clear(br_clear_t clear);
    br_clear_t result;
    result = clear;
    result.mask = clear.valid ? ckpt_bit(clear.ckpt_id) : '0;
    return result;
  endfunction

  // Release this cycle's checkpoints from a mask
  function automatic br_mask_t mask_cleared(br_clear_t [1:0] br_clear, logic thread,
                                            br_mask_t mask);
    br_mask_t result;
    result = mask;
    for (int clear = 0; clear < 2; clear++) begin
      if (br_clear[clear].thread == thread) result = result & ~br_clear[clear].mask;
    end
    return result;
  endfunction

  // Thread flush request from retirement
  typedef enum logic [1:0] {
    TFLUSH_TRAP = 2'd0,
    TFLUSH_REFETCH = 2'd1,
    TFLUSH_MRET = 2'd2
  } tflush_reason_e;

  typedef struct packed {
    logic        valid;
    tflush_reason_e reason;
    logic [XLEN-1:0] target;
  } tflush_req_t;

  // Dispatch write into the reorder buffer
  typedef struct packed {
    logic        valid;
    logic        thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [XLEN-1:0] pc;
    logic [ILEN-1:0] instr;
    fu_e         fu;
    logic [OP_W-1:0] op;
    logic        rd_used;
    logic [AREG_W-1:0] rd;
    logic [PREG_W-1:0] prd;
    logic [PREG_W-1:0] old_prd;
    logic        is_load;
    logic        is_store;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    logic        head_only;
    logic        complete;
    logic        exc_valid;
    exc_cause_e  exc_cause;
    br_mask_t    br_mask;
    logic [XLEN-1:0] next_pc;
    logic        next_pc_parity;
    logic        info_parity;
    logic        br_mask_parity;
    logic [XLEN-1:0] value;
    logic        result_parity;
  } rob_dispatch_t;

  // Dispatch write into the load or store queue
  typedef struct packed {
    logic        valid;
    logic        thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic        is_load;
    logic        is_store;
    logic        is_amo;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    mem_size_e   mem_size;
    br_mask_t    br_mask;
  } lsu_dispatch_t;

  // Stores not yet retired that a thread shows the comparator, oldest first
  localparam int unsigned STORE_VIEWS = 2;

  // One store not yet retired, for the trace and comparator
  typedef struct packed {
    logic        valid;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic        addr_valid;
    logic [XLEN-1:0] addr;
    mem_size_e   size;
    logic [XLEN-1:0] data;
  } store_view_t;

  // Retirement of one instruction
  typedef struct packed {
    logic        valid;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [XLEN-1:0] pc;
    logic [ILEN-1:0] instr;
    logic [XLEN-1:0] next_pc;
    logic        rd_used;
    logic [AREG_W-1:0] rd;
    logic [PREG_W-1:0] prd;
    logic [PREG_W-1:0] old_prd;
    logic [XLEN-1:0] value;
    logic        is_load;
    logic        is_store;
    logic [LQ_IDX_W-1:0] lq_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic [FTQ_IDX_W-1:0] ftq_idx;
    fu_e         fu;
    logic [OP_W-1:0] op;
  } retire_t;

  // Trap taken at retirement
  typedef struct packed {
    logic        valid;
    logic        is_interrupt;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0] epc;
    logic [XLEN-1:0] tval;
  } trap_req_t;

  // Architectural commit trace, observed by the bound commit monitor
  typedef struct packed {
    logic        valid;
    logic        thread;
    logic [XLEN-1:0] pc;
    logic [ILEN-1:0] instr;
    logic        rd_we;
    logic [AREG_W-1:0] rd;
    logic [XLEN-1:0] rd_value;
    logic        store;
    logic [XLEN-1:0] store_addr;
    mem_size_e   store_size;
    logic [XLEN-1:0] store_data;
  } commit_trace_t;

  typedef struct packed {
    logic        valid;
    logic        thread;
    logic        is_interrupt;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0] epc;
    logic [XLEN-1:0] tval;
  } trap_trace_t;

  // CSR instruction from ALU 1 in execute
  typedef struct packed {
    logic        valid;
    logic        thread;
    csr_op_e     op;
    logic [11:0] addr;
    logic [XLEN-1:0] operand;
    logic        writes;
  } csr_access_t;

  typedef struct packed {
    logic [XLEN-1:0] rdata;
    logic        illegal;
  } csr_result_t;

  // Data port operations
  typedef enum logic [2:0] {
    DOP_LOAD = 3'd0,
    DOP_STORE = 3'd1,
    DOP_AMO = 3'd2,
    DOP_LR = 3'd3,
    DOP_SC = 3'd4
  } dmem_op_e;

  // Error reports to the redundancy controller
  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_MAP_CORRECTED = 4'd1,
    ERR_MAP_SPECULATIVE = 4'd2,
    ERR_MAP_COMMITTED = 4'd3,
    ERR_FREELIST = 4'd4,
    ERR_ALLOCATION = 4'd5,
    ERR_ROB_PARITY = 4'd6,
    ERR_RETIRE_PC = 4'd7,
    ERR_IQ_PARITY = 4'd8,
    ERR_STORE_RESPONSE = 4'd9,
    ERR_DIVERGENCE = 4'd10,
    ERR_WATCHDOG = 4'd11,
    ERR_STORE_RELEASE = 4'd12
  } err_kind_e;

  localparam int unsigned SYNDROME_W = 16;

  typedef struct packed {
    logic        valid;
    err_kind_e   kind;
    logic        thread;
    logic [SYNDROME_W-1:0] syndrome;
  } err_t;

  // Event classes on the fault report port
  typedef enum logic [1:0] {
    EVENT_CORRECTED = 2'd0,
    EVENT_RECOVERY = 2'd1,
    EVENT_REPLAY = 2'd2,
    EVENT_STORE_ERROR = 2'd3
  } event_class_e;

  // APB register map, byte addresses
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_MODE = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_SYNDROME = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FATAL_CAUSE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_FATAL_PC_LO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_FATAL_PC_HI = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CORRECTED = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RECOVERY = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REPLAY = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_WATCHDOG = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_MASK_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_MASK_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_T1_VECTOR_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_T1_VECTOR_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_STORE_ERR_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_STORE_ERR_HI = 12'h04C;

  localparam logic [APB_DATA_W-1:0] BSM_ID_VALUE = 32'h4253_4d01;
  localparam logic [XLEN-1:0] DEV_BASE_RESET = 64'h0000_0000_1000_0000;
  localparam logic [XLEN-1:0] DEV_MASK_RESET = 64'hffff_ffff_ffff_f000;
  localparam logic [XLEN-1:0] T1_VECTOR_RESET = 64'h0000_0000_8000_0000;

  // MODE register fields
  localparam int unsigned MODE_REDUNDANT_BIT = 0;
  localparam int unsigned MODE_T1_RUN_BIT = 1;

  // STATUS register fields
  localparam int unsigned STATUS_REDUNDANT_BIT = 0;
  localparam int unsigned STATUS_T1_RUN_BIT = 1;
  localparam int unsigned STATUS_SWITCHING_BIT = 2;
  localparam int unsigned STATUS_FATAL_BIT = 3;
  localparam int unsigned STATUS_REBUILD_BIT = 4;

  // Ordering-violation mark on an executed load
  typedef struct packed {
    logic        valid;
    logic        thread;
    logic [ROB_IDX_W-1:0] rob_idx;
  } refetch_t;

  // Destination of an access that was performed and still waits for data
  typedef struct packed {
    logic        valid;
    logic [PREG_W-1:0] preg;
  } pending_preg_t;

  // Base opcodes and function codes
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  localparam logic [6:0] FUNCT7_BASE = 7'b0000000;
  localparam logic [6:0] FUNCT7_ALT = 7'b0100000;
  localparam logic [6:0] FUNCT7_MULDIV = 7'b0000001;

  // Whole instruction words of the system instructions without operands
  localparam logic [ILEN-1:0] ECALL_WORD = 32'h0000_0073;
  localparam logic [ILEN-1:0] EBREAK_WORD = 32'h0010_0073;
  localparam logic [ILEN-1:0] MRET_WORD = 32'h3020_0073;
  localparam logic [ILEN-1:0] WFI_WORD = 32'h1050_0073;

  // Legal encodings of the core's instruction set, for decode and predecode
  function automatic logic instr_legal(logic [ILEN-1:0] instr);
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic       legal;

    funct3 = instr[14:12];
    funct7 = instr[31:25];
    legal  = 1'b0;
    if (instr[1:0] == 2'b11) begin
      case (instr[6:0])
        OPC_LUI, OPC_AUIPC, OPC_JAL: legal = 1'b1;
        OPC_JALR: legal = (funct3 == 3'd0);
        OPC_BRANCH: legal = (funct3 != 3'd2) && (funct3 != 3'd3);
        OPC_LOAD: legal = (funct3 != 3'd7);
        OPC_STORE: legal = (funct3[2] == 1'b0);
        OPC_AMO: begin
          case (instr[31:27])
            AMO_ADD, AMO_SWAP, AMO_SC, AMO_XOR, AMO_OR, AMO_AND, AMO_MIN, AMO_MAX, AMO_MINU,
                AMO_MAXU:
            legal = 1'b1;
            AMO_LR: legal = (instr[24:20] == '0);
            default: legal = 1'b0;
          endcase
          if (funct3 != 3'd2 && funct3 != 3'd3) legal = 1'b0;
        end
        OPC_OP_IMM: begin
          case (funct3)
            3'd1: legal = (instr[31:26] == 6'b000000);
            3'd5: legal = (instr[31:26] == 6'b000000) || (instr[31:26] == 6'b010000);
            default: legal = 1'b1;
          endcase
        end
        OPC_OP_IMM_32: begin
          case (funct3)
            3'd0: legal = 1'b1;
            3'd1: legal = (funct7 == FUNCT7_BASE);
            3'd5: legal = (funct7 == FUNCT7_BASE) || (funct7 == FUNCT7_ALT);
            default: legal = 1'b0;
          endcase
        end
        OPC_OP: begin
          legal = (funct7 == FUNCT7_BASE) || (funct7 == FUNCT7_MULDIV)
                || ((funct7 == FUNCT7_ALT) && (funct3 == 3'd0 || funct3 == 3'd5));
        end
        OPC_OP_32: begin
          case (funct7)
            FUNCT7_BASE: legal = (funct3 == 3'd0) || (funct3 == 3'd1) || (funct3 == 3'd5);
            FUNCT7_ALT: legal = (funct3 == 3'd0) || (funct3 == 3'd5);
            FUNCT7_MULDIV: legal = (funct3 == 3'd0) || funct3[2];
            default: legal = 1'b0;
          endcase
        end
        OPC_MISC_MEM: legal = (funct3 == 3'd0) || (funct3 == 3'd1);
        OPC_SYSTEM: begin
          if (funct3 == 3'd0) begin
            legal = (instr == ECALL_WORD) || (instr == EBREAK_WORD) || (instr == MRET_WORD)
                  || (instr == WFI_WORD);
          end else begin
            legal = (funct3 != 3'd4);
          end
        end
        default: legal = 1'b0;
      endcase
    end
    return legal;
  endfunction

endpackage
