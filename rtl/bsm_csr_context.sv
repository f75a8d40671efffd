// Machine and user context of one thread

module bsm_csr_context
  import bsm_pkg::*;
#(
    localparam int unsigned STATE_REGS = 12
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic      [       XLEN-1:0]           hartid_i,
    input  logic                                  count_enable_i,
    input  logic                                  irq_timer_i,
    input  logic                                  irq_software_i,
    input  logic                                  irq_external_i,
    input  logic                                  access_valid_i,
    input  csr_op_e                               access_op_i,
    input  logic      [           11:0]           access_addr_i,
    input  logic      [       XLEN-1:0]           access_operand_i,
    input  logic                                  access_writes_i,
    input  logic                                  sampled_valid_i,
    input  logic      [       XLEN-1:0]           sampled_rdata_i,
    input  logic                                  sampled_illegal_i,
    output logic      [       XLEN-1:0]           access_rdata_o,
    output logic                                  access_illegal_o,
    input  retire_t   [GROUP_WIDTH-1:0]           retire_i,
    input  logic                                  flush_i,
    input  trap_req_t                             trap_req_i,
    output logic      [       XLEN-1:0]           trap_vector_o,
    input  logic                                  mret_i,
    output logic      [       XLEN-1:0]           mepc_o,
    output priv_e                                 priv_o,
    output logic                                  irq_pending_o,
    output logic      [    CAUSE_W-1:0]           irq_cause_o,
    output logic                                  wfi_wake_o,
    output logic                                  wfi_legal_o,
    output logic      [ STATE_REGS-1:0][XLEN-1:0] state_o,
    input  logic                                  load_i,
    input  priv_e                                 load_priv_i,
    input  logic      [ STATE_REGS-1:0][XLEN-1:0] load_state_i,
    input  logic                                  reset_i
);

  // CSR addresses
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MENVCFG = 12'h30A;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MHPMEVENT3 = 12'h323;
  localparam logic [11:0] CSR_MHPMEVENT31 = 12'h33F;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MHPMCOUNTER3 = 12'hB03;
  localparam logic [11:0] CSR_MHPMCOUNTER31 = 12'hB1F;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_HPMCOUNTER3 = 12'hC03;
  localparam logic [11:0] CSR_HPMCOUNTER31 = 12'hC1F;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;

  // Register fields
  localparam int unsigned MSTATUS_MIE = 3;
  localparam int unsigned MSTATUS_MPIE = 7;
  localparam int unsigned MSTATUS_MPP_LSB = 11;
  localparam int unsigned MSTATUS_MPRV = 17;
  localparam int unsigned MSTATUS_TW = 21;
  localparam int unsigned MSTATUS_UXL_LSB = 32;
  localparam logic [1:0] XL_64 = 2'd2;
  localparam logic [1:0] MPP_M = 2'b11;
  localparam int unsigned IRQ_SOFTWARE_BIT = 3;
  localparam int unsigned IRQ_TIMER_BIT = 7;
  localparam int unsigned IRQ_EXTERNAL_BIT = 11;
  localparam logic [XLEN-1:0] IRQ_MASK = XLEN'((1 << IRQ_SOFTWARE_BIT) |
      (1 << IRQ_TIMER_BIT) | (1 << IRQ_EXTERNAL_BIT));
  localparam int unsigned COUNTER_CY = 0;
  localparam int unsigned COUNTER_IR = 2;
  localparam int unsigned NUM_USER_COUNTERS = 32;
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_USER_COUNTERS);
  localparam logic [XLEN-1:0] COUNTER_MASK = XLEN'((1 << COUNTER_CY) | (1 << COUNTER_IR));
  localparam logic [XLEN-1:0] MISA_VALUE = 64'h8000_0000_0010_1101;
  localparam int unsigned MTVEC_MODE_BIT = 0;
  localparam int unsigned MTVEC_RESERVED_BIT = 1;
  localparam int unsigned INSTR_ALIGN_BITS = 2;
  localparam int unsigned MENVCFG_FIOM = 0;

  // Registers carried by a context copy
  localparam int unsigned STATE_MSTATUS = 0;
  localparam int unsigned STATE_MIE = 1;
  localparam int unsigned STATE_MTVEC = 2;
  localparam int unsigned STATE_MSCRATCH = 3;
  localparam int unsigned STATE_MEPC = 4;
  localparam int unsigned STATE_MCAUSE = 5;
  localparam int unsigned STATE_MTVAL = 6;
  localparam int unsigned STATE_MCOUNTEREN = 7;
  localparam int unsigned STATE_MCOUNTINHIBIT = 8;
  localparam int unsigned STATE_MCYCLE = 9;
  localparam int unsigned STATE_MINSTRET = 10;
  localparam int unsigned STATE_MENVCFG = 11;

  // Counters and their parts
  localparam int unsigned NUM_COUNTERS = 2;
  localparam int unsigned COUNT_CYCLE = 0;
  localparam int unsigned COUNT_INSTRET = 1;
  localparam int unsigned COUNT_PART_W = 8;
  localparam int unsigned COUNT_PARTS = XLEN / COUNT_PART_W;

  priv_e                                     priv_q;
  logic                                      mie_bit_q;
  logic                                      mpie_q;
  priv_e                                     mpp_q;
  logic                                      mprv_q;
  logic                                      tw_q;
  logic                                      fiom_q;
  logic  [        XLEN-1:0]                  mie_q;
  logic  [        XLEN-1:0]                  mtvec_q;
  logic  [        XLEN-1:0]                  mscratch_q;
  logic  [        XLEN-1:0]                  mepc_q;
  logic  [        XLEN-1:0]                  mcause_q;
  logic  [        XLEN-1:0]                  mtval_q;
  logic  [        XLEN-1:0]                  mcounteren_q;
  logic  [        XLEN-1:0]                  mcountinhibit_q;
  logic  [        XLEN-1:0]                  mcycle;
  logic  [        XLEN-1:0]                  mcycle_sum;
  logic  [NUM_COUNTERS-1:0]                  count_load;
  logic  [NUM_COUNTERS-1:0][       XLEN-1:0] count_load_value;
  logic  [NUM_COUNTERS-1:0][GROUP_CNT_W-1:0] count_step;
  logic  [NUM_COUNTERS-1:0][       XLEN-1:0] count_value;
  logic  [NUM_COUNTERS-1:0][       XLEN-1:0] count_sum;
  logic  [ GROUP_CNT_W-1:0]                  instret_pending_q;
  logic  [        XLEN-1:0]                  minstret;
  logic                                      pending_valid_q;
  logic  [            11:0]                  pending_addr_q;
  logic  [        XLEN-1:0]                  pending_data_q;

  logic  [        XLEN-1:0]                  mstatus;
  logic  [        XLEN-1:0]                  menvcfg;
  logic  [        XLEN-1:0]                  mip_d;
  logic  [        XLEN-1:0]                  mip_q;
  priv_e                                     priv_d;
  logic                                      mie_bit_d;
  logic                                      tw_d;
  logic                                      wfi_legal_d;
  logic                                      wfi_legal_q;
  logic  [        XLEN-1:0]                  mie_d;
  logic  [        XLEN-1:0]                  irq_active;
  logic                                      irq_wake_d;
  logic                                      irq_pending_d;
  logic  [     CAUSE_W-1:0]                  irq_cause_d;
  logic                                      irq_wake_q;
  logic                                      irq_pending_q;
  logic  [     CAUSE_W-1:0]                  irq_cause_q;
  logic  [        XLEN-1:0]                  read_value;
  logic                                      implemented;
  logic                                      hpm_access;
  logic                                      denied;
  logic  [        XLEN-1:0]                  old_value;
  logic                                      access_illegal;
  logic  [        XLEN-1:0]                  write_value;
  logic  [        XLEN-1:0]                  load_mstatus;
  logic                                      cycle_write;
  logic                                      instret_write;
  logic                                      commit;
  logic  [ GROUP_CNT_W-1:0]                  retired;
  logic                                      flush_all;

  // Assemble read-only views
  always_comb begin
    mstatus = '0;
    mstatus[MSTATUS_MIE] = mie_bit_q;
    mstatus[MSTATUS_MPIE] = mpie_q;
    mstatus[MSTATUS_MPP_LSB+:2] = (mpp_q == PRIV_M) ? MPP_M : 2'b00;
    mstatus[MSTATUS_MPRV] = mprv_q;
    mstatus[MSTATUS_TW] = tw_q;
    mstatus[MSTATUS_UXL_LSB+:2] = XL_64;
    menvcfg = '0;
    menvcfg[MENVCFG_FIOM] = fiom_q;
    mip_d = '0;
    mip_d[IRQ_SOFTWARE_BIT] = irq_software_i;
    mip_d[IRQ_TIMER_BIT] = irq_timer_i;
    mip_d[IRQ_EXTERNAL_BIT] = irq_external_i;
  end

  // Find the performance counters and events, which read 0
  assign hpm_access = (access_addr_i >= CSR_MHPMCOUNTER3 && access_addr_i <= CSR_MHPMCOUNTER31) ||
      (access_addr_i >= CSR_MHPMEVENT3 && access_addr_i <= CSR_MHPMEVENT31) ||
      (access_addr_i >= CSR_HPMCOUNTER3 && access_addr_i <= CSR_HPMCOUNTER31);

  // Take the counter enables that U mode sees
  logic [NUM_USER_COUNTERS-1:0] user_counters;
  assign user_counters = mcounteren_q[NUM_USER_COUNTERS-1:0];

  // Read and check the addressed register
  always_comb begin
    read_value  = '0;
    implemented = 1'b1;
    case (access_addr_i)
      CSR_MSTATUS: read_value = mstatus;
      CSR_MISA: read_value = MISA_VALUE;
      CSR_MIE: read_value = mie_q;
      CSR_MTVEC: read_value = mtvec_q;
      CSR_MCOUNTEREN: read_value = mcounteren_q;
      CSR_MENVCFG: read_value = menvcfg;
      CSR_MCOUNTINHIBIT: read_value = mcountinhibit_q;
      CSR_MSCRATCH: read_value = mscratch_q;
      CSR_MEPC: read_value = mepc_q;
      CSR_MCAUSE: read_value = mcause_q;
      CSR_MTVAL: read_value = mtval_q;
      CSR_MIP: read_value = mip_q;
      CSR_MCYCLE, CSR_CYCLE: read_value = mcycle;
      CSR_MINSTRET, CSR_INSTRET: read_value = minstret;
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MCONFIGPTR: read_value = '0;
      CSR_MHARTID: read_value = hartid_i;
      default: implemented = hpm_access;
    endcase

    // Deny M registers in U mode, counters that mcounteren hides, and read-only writes
    denied = 1'b0;
    if (priv_q == PRIV_U) begin
      if (access_addr_i[9:8] != 2'b00) denied = 1'b1;
      if (access_addr_i[11:COUNTER_INDEX_W] == CSR_CYCLE[11:COUNTER_INDEX_W] &&
          !user_counters[access_addr_i[COUNTER_INDEX_W-1:0]])
        denied = 1'b1;
    end
    if (access_addr_i[11:10] == 2'b11 && access_writes_i) denied = 1'b1;

    // Build the write of a redundant pair's second copy on the value sampled by the first
    old_value = sampled_valid_i ? sampled_rdata_i : read_value;
    access_illegal = sampled_valid_i ? sampled_illegal_i : !implemented || denied;
    case (access_op_i)
      CSR_RW, CSR_RWI: write_value = access_operand_i;
      CSR_RS, CSR_RSI: write_value = old_value | access_operand_i;
      default: write_value = old_value & ~access_operand_i;
    endcase
  end

  assign access_rdata_o   = read_value;
  assign access_illegal_o = !implemented || denied;

  // Commit the pending write when its instruction retires
  always_comb begin
    commit  = 1'b0;
    retired = '0;
    for (int j = 0; j < GROUP_WIDTH; j++) begin
      if (retire_i[j].valid) begin
        retired = retired + 1'b1;
        if (retire_i[j].fu == FU_CSR) commit = pending_valid_q;
      end
    end
  end

  assign flush_all = flush_i || load_i || reset_i;

  // Hold the new value until retirement, and drop it with a flush of the thread
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_addr_q  <= '0;
      pending_data_q  <= '0;
    end else if (flush_all) begin
      pending_valid_q <= 1'b0;
    end else if (access_valid_i && access_writes_i && !access_illegal) begin
      pending_valid_q <= 1'b1;
      pending_addr_q  <= access_addr_i;
      pending_data_q  <= write_value;
    end else if (commit) begin
      pending_valid_q <= 1'b0;
    end
  end

  // Choose the next privilege, interrupt enables and wait timeout
  always_comb begin
    priv_d    = priv_q;
    mie_bit_d = mie_bit_q;
    tw_d      = tw_q;
    if (reset_i) begin
      priv_d    = PRIV_M;
      mie_bit_d = 1'b0;
      tw_d      = 1'b0;
    end else if (load_i) begin
      priv_d    = load_priv_i;
      mie_bit_d = load_mstatus[MSTATUS_MIE];
      tw_d      = load_mstatus[MSTATUS_TW];
    end else if (trap_req_i.valid) begin
      priv_d    = PRIV_M;
      mie_bit_d = 1'b0;
    end else if (mret_i) begin
      priv_d    = mpp_q;
      mie_bit_d = mpie_q;
    end else if (commit && pending_addr_q == CSR_MSTATUS) begin
      mie_bit_d = pending_data_q[MSTATUS_MIE];
      tw_d      = pending_data_q[MSTATUS_TW];
    end
    wfi_legal_d = priv_d == PRIV_M || !tw_d;

    mie_d = mie_q;
    if (reset_i) mie_d = '0;
    else if (load_i) mie_d = load_state_i[STATE_MIE];
    else if (commit && pending_addr_q == CSR_MIE) mie_d = pending_data_q & IRQ_MASK;
  end

  // Rank the interrupts of the next state, external first, then software, then timer
  always_comb begin
    irq_active = mip_d & mie_d;
    irq_wake_d = irq_active != '0;
    irq_pending_d = irq_wake_d && (priv_d == PRIV_U || mie_bit_d);
    if (irq_active[IRQ_EXTERNAL_BIT]) irq_cause_d = IRQ_M_EXTERNAL;
    else if (irq_active[IRQ_SOFTWARE_BIT]) irq_cause_d = IRQ_M_SOFTWARE;
    else irq_cause_d = IRQ_M_TIMER;
  end

  // Register the enables with the interrupt decision they give. The decision
  // is taken from the next state, so a write that disables interrupts closes
  // the window in the same cycle as the register it writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q        <= PRIV_M;
      mie_bit_q     <= 1'b0;
      tw_q          <= 1'b0;
      wfi_legal_q   <= 1'b1;
      mie_q         <= '0;
      mip_q         <= '0;
      irq_wake_q    <= 1'b0;
      irq_pending_q <= 1'b0;
      irq_cause_q   <= IRQ_M_TIMER;
    end else begin
      priv_q        <= priv_d;
      mie_bit_q     <= mie_bit_d;
      tw_q          <= tw_d;
      wfi_legal_q   <= wfi_legal_d;
      mie_q         <= mie_d;
      mip_q         <= mip_d;
      irq_wake_q    <= irq_wake_d;
      irq_pending_q <= irq_pending_d;
      irq_cause_q   <= irq_cause_d;
    end
  end

  // Update status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpie_q   <= 1'b0;
      mpp_q    <= PRIV_U;
      mprv_q   <= 1'b0;
      mepc_q   <= '0;
      mcause_q <= '0;
      mtval_q  <= '0;
    end else if (reset_i) begin
      mpie_q   <= 1'b0;
      mpp_q    <= PRIV_U;
      mprv_q   <= 1'b0;
      mepc_q   <= '0;
      mcause_q <= '0;
      mtval_q  <= '0;
    end else if (load_i) begin
      mpie_q   <= load_mstatus[MSTATUS_MPIE];
      mpp_q    <= (load_mstatus[MSTATUS_MPP_LSB+:2] == MPP_M) ? PRIV_M : PRIV_U;
      mprv_q   <= load_mstatus[MSTATUS_MPRV];
      mepc_q   <= load_state_i[STATE_MEPC];
      mcause_q <= load_state_i[STATE_MCAUSE];
      mtval_q  <= load_state_i[STATE_MTVAL];
    end else if (trap_req_i.valid) begin
      mpie_q   <= mie_bit_q;
      mpp_q    <= priv_q;
      mepc_q   <= {trap_req_i.epc[XLEN-1:INSTR_ALIGN_BITS], INSTR_ALIGN_BITS'(0)};
      mcause_q <= {trap_req_i.is_interrupt, (XLEN - 1 - CAUSE_W)'(0), trap_req_i.cause};
      mtval_q  <= trap_req_i.tval;
    end else if (mret_i) begin
      mpie_q <= 1'b1;
      mpp_q  <= PRIV_U;
      if (mpp_q != PRIV_M) mprv_q <= 1'b0;
    end else if (commit) begin
      case (pending_addr_q)
        CSR_MSTATUS: begin
          mpie_q <= pending_data_q[MSTATUS_MPIE];
          mpp_q  <= (pending_data_q[MSTATUS_MPP_LSB+:2] == MPP_M) ? PRIV_M : PRIV_U;
          mprv_q <= pending_data_q[MSTATUS_MPRV];
        end
        CSR_MEPC: mepc_q <= {pending_data_q[XLEN-1:INSTR_ALIGN_BITS], INSTR_ALIGN_BITS'(0)};
        CSR_MCAUSE: mcause_q <= pending_data_q;
        CSR_MTVAL: mtval_q <= pending_data_q;
        default: ;
      endcase
    end
  end

  // Update plain registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtvec_q         <= '0;
      mscratch_q      <= '0;
      mcounteren_q    <= '0;
      mcountinhibit_q <= '0;
      fiom_q          <= 1'b0;
    end else if (reset_i) begin
      mtvec_q         <= '0;
      mscratch_q      <= '0;
      mcounteren_q    <= '0;
      mcountinhibit_q <= '0;
      fiom_q          <= 1'b0;
    end else if (load_i) begin
      mtvec_q         <= load_state_i[STATE_MTVEC];
      mscratch_q      <= load_state_i[STATE_MSCRATCH];
      mcounteren_q    <= load_state_i[STATE_MCOUNTEREN];
      mcountinhibit_q <= load_state_i[STATE_MCOUNTINHIBIT];
      fiom_q          <= load_state_i[STATE_MENVCFG][MENVCFG_FIOM];
    end else if (commit) begin
      case (pending_addr_q)
        CSR_MTVEC: mtvec_q <= pending_data_q & ~(XLEN'(1) << MTVEC_RESERVED_BIT);
        CSR_MSCRATCH: mscratch_q <= pending_data_q;
        CSR_MCOUNTEREN: mcounteren_q <= pending_data_q & COUNTER_MASK;
        CSR_MCOUNTINHIBIT: mcountinhibit_q <= pending_data_q & COUNTER_MASK;
        CSR_MENVCFG: fiom_q <= pending_data_q[MENVCFG_FIOM];
        default: ;
      endcase
    end
  end

  // Count cycles and retirements
  assign cycle_write   = commit && pending_addr_q == CSR_MCYCLE;
  assign instret_write = commit && pending_addr_q == CSR_MINSTRET;

  // Add the retirements of one cycle in the next, which keeps the retirement
  // decision off the counter. Reads and the context copy see the sum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      instret_pending_q <= '0;
    end else if (reset_i || load_i || instret_write) begin
      instret_pending_q <= '0;
    end else if (mcountinhibit_q[COUNTER_IR]) begin
      instret_pending_q <= '0;
    end else begin
      instret_pending_q <= retired;
    end
  end

  // Split each counter into parts. A part above the low one takes the low
  // part's carry when every part between them is all ones, which a register
  // gives, so the carry never ripples through the upper parts and a read of
  // the sum is exact.
  assign count_load[COUNT_CYCLE] = load_i || cycle_write;
  assign count_load[COUNT_INSTRET] = load_i || instret_write;
  assign count_load_value[COUNT_CYCLE] = load_i ? load_state_i[STATE_MCYCLE] : pending_data_q;
  assign count_load_value[COUNT_INSTRET] = load_i ? load_state_i[STATE_MINSTRET] : pending_data_q;
  assign count_step[COUNT_CYCLE] = GROUP_CNT_W'(count_enable_i && !mcountinhibit_q[COUNTER_CY]);
  assign count_step[COUNT_INSTRET] = instret_pending_q;

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_q;
    logic [COUNT_PARTS-1:1]                   ones_below_q;
    logic [ COUNT_PART_W:0]                   low_sum;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_sum;
    logic [COUNT_PARTS-1:0][COUNT_PART_W-1:0] part_d;
    logic [COUNT_PARTS-1:1]                   ones_below_d;

    // Add the step
    assign low_sum = {1'b0, part_q[0]} + (COUNT_PART_W + 1)'(count_step[c]);

    always_comb begin
      part_sum[0] = low_sum[COUNT_PART_W-1:0];
      for (int k = 1; k < COUNT_PARTS; k++) begin
        part_sum[k] = (low_sum[COUNT_PART_W] && ones_below_q[k]) ? part_q[k] + 1'b1 : part_q[k];
      end
    end

    // Choose the next count and mark the parts with all ones below
    always_comb begin
      logic ones_run;
      if (reset_i) part_d = '0;
      else if (count_load[c]) part_d = count_load_value[c];
      else part_d = part_sum;
      ones_run = 1'b1;
      for (int k = 1; k < COUNT_PARTS; k++) begin
        ones_below_d[k] = ones_run;
        ones_run = ones_run && part_d[k] == '1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_q       <= '0;
        ones_below_q <= (COUNT_PARTS - 1)'(1);
      end else begin
        part_q       <= part_d;
        ones_below_q <= ones_below_d;
      end
    end

    assign count_value[c] = part_q;
    assign count_sum[c]   = part_sum;
  end

  assign mcycle = count_value[COUNT_CYCLE];
  assign mcycle_sum = count_sum[COUNT_CYCLE];
  assign minstret = count_sum[COUNT_INSTRET];

  // Pick the trap vector
  always_comb begin
    trap_vector_o = {mtvec_q[XLEN-1:INSTR_ALIGN_BITS], INSTR_ALIGN_BITS'(0)};
    if (mtvec_q[MTVEC_MODE_BIT] && trap_req_i.is_interrupt) begin
      trap_vector_o = trap_vector_o + (XLEN'(trap_req_i.cause) << INSTR_ALIGN_BITS);
    end
  end

  assign wfi_wake_o    = irq_wake_q;
  assign wfi_legal_o   = wfi_legal_q;
  assign irq_pending_o = irq_pending_q;
  assign irq_cause_o   = irq_cause_q;

  assign mepc_o = mepc_q;
  assign priv_o = priv_q;

  // Export the state for a context copy. The cycle count is the one after
  // this edge, so that the copy and its source stay equal.
  always_comb begin
    state_o = '0;
    state_o[STATE_MSTATUS] = mstatus;
    state_o[STATE_MIE] = mie_q;
    state_o[STATE_MTVEC] = mtvec_q;
    state_o[STATE_MSCRATCH] = mscratch_q;
    state_o[STATE_MEPC] = mepc_q;
    state_o[STATE_MCAUSE] = mcause_q;
    state_o[STATE_MTVAL] = mtval_q;
    state_o[STATE_MCOUNTEREN] = mcounteren_q;
    state_o[STATE_MCOUNTINHIBIT] = mcountinhibit_q;
    state_o[STATE_MCYCLE] = mcycle_sum;
    state_o[STATE_MINSTRET] = minstret;
    state_o[STATE_MENVCFG] = menvcfg;
  end

  assign load_mstatus = load_state_i[STATE_MSTATUS];

endmodule
