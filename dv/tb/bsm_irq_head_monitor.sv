// Interrupts pending while a refetching instruction waits at the head

module bsm_irq_head_monitor
  import bsm_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input config_e                       cfg_i,
    input logic                          mode_redundant_i,
    input trap_trace_t [NUM_THREADS-1:0] trap_trace_i
);

  typedef enum int unsigned {
    KIND_AMO,
    KIND_LR,
    KIND_SC,
    KIND_CSR,
    KIND_FENCE,
    KIND_MRET,
    NUM_KINDS
  } kind_e;

  localparam string KIND_NAMES[NUM_KINDS] = '{"amo", "lr", "sc", "csr", "fence", "mret"};
  localparam logic [ILEN-1:0] INSTR_MRET = 32'h3020_0073;
  localparam int unsigned MSTATUS_MIE_BIT = 3;
  localparam int unsigned MSTATUS_MPIE_BIT = 7;

  logic [NUM_KINDS-1:0] required;
  logic [NUM_THREADS-1:0][NUM_KINDS-1:0] episode;
  logic [NUM_THREADS-1:0] pending_before;
  int unsigned episodes[NUM_KINDS];
  int unsigned taken[NUM_KINDS];

  // Mirror of the reorder buffer's valid bits and pcs
  logic [ROB_ENTRIES-1:0] rob_valid;
  logic [ROB_ENTRIES-1:0][XLEN-1:0] rob_pc;

  for (genvar e = 0; e < ROB_ENTRIES; e++) begin : g_rob
    assign rob_valid[e] = u_rob.u_array.g_entry[e].valid_q;
    assign rob_pc[e] = u_rob.u_array.g_entry[e].entry_q.info.retire.pc;
  end

  initial begin
    string text;
    int position;
    required = '0;
    text = "";
    void'($value$plusargs("IRQ_AT_HEAD=%s", text));
    position = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        logic found;
        found = 1'b0;
        for (int k = 0; k < NUM_KINDS; k++) begin
          if (text.substr(position, i - 1) == KIND_NAMES[k]) begin
            required[k] = 1'b1;
            found = 1'b1;
          end
        end
        if (!found && i > position) begin
          $fatal(1, "+IRQ_AT_HEAD names no kind %s", text.substr(position, i - 1));
        end
        position = i + 1;
      end
    end
    episode = '0;
    pending_before = '0;
    for (int k = 0; k < NUM_KINDS; k++) begin
      episodes[k] = 0;
      taken[k] = 0;
    end
  end

  // Kind of an instruction that retires with a refetch
  function automatic int kind_of(logic [ILEN-1:0] instr);
    if (instr == INSTR_MRET) return KIND_MRET;
    if (instr[6:0] == 7'h2f) begin
      if (instr[31:27] == 5'h02) return KIND_LR;
      if (instr[31:27] == 5'h03) return KIND_SC;
      return KIND_AMO;
    end
    if (instr[6:0] == 7'h73 && instr[14:12] != 3'd0) return KIND_CSR;
    if (instr[6:0] == 7'h0f && instr[14:12] == 3'd0) return KIND_FENCE;
    return -1;
  endfunction

  // The thread's oldest instruction, as the reference model has it, is in
  // the thread's partition of the reorder buffer
  function automatic logic at_head(int unsigned thread, logic [XLEN-1:0] pc);
    int unsigned base;
    int unsigned share;
    base  = thread_base(cfg_i, thread[0], ROB_ENTRIES);
    share = thread_share(cfg_i, thread[0], ROB_ENTRIES);
    for (int e = base; e < base + share; e++) begin
      if (rob_valid[e] && rob_pc[e] == pc) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Interrupts are enabled once the instruction retires. An mret takes
  // global enable from MPIE, every other kind needs MIE already set.
  function automatic logic enabled_after(int unsigned thread, int kind);
    logic [XLEN-1:0] status;
    status = bsm_ref_pkg::sb.model.mstatus[thread];
    return kind == KIND_MRET ? status[MSTATUS_MPIE_BIT] : status[MSTATUS_MIE_BIT];
  endfunction

  // Note the kinds that waited at the head while an interrupt was pending in
  // mip and would be enabled at their retirement
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1 && required != '0 && bsm_ref_pkg::sb != null) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic pending;
        logic [XLEN-1:0] pc;
        int kind;
        if (mode_redundant_i === 1'b1 && t != 0) continue;
        if (!thread_runs(cfg_i, t[0])) continue;
        pending = (bsm_ref_pkg::sb.model.irq_now[t] & bsm_ref_pkg::sb.model.mie[t]) != '0;
        if (pending) begin
          pc   = bsm_ref_pkg::sb.model.pc[t];
          kind = kind_of(ILEN'(bsm_ref_pkg::sb.model.read_memory(pc, 4)));
          if (kind >= 0 && at_head(t, pc) && enabled_after(t, kind) && !episode[t][kind]) begin
            episode[t][kind] = 1'b1;
            $display("irq head: thread %0d has an interrupt pending while the %s at %h waits", t,
                     KIND_NAMES[kind], pc);
          end
        end

        // An episode ends when the interrupt is taken or no longer pending
        if (trap_trace_i[t].valid === 1'b1 && trap_trace_i[t].is_interrupt) begin
          for (int k = 0; k < NUM_KINDS; k++) if (episode[t][k]) taken[k]++;
        end
        if (!pending || trap_trace_i[t].valid === 1'b1 && trap_trace_i[t].is_interrupt) begin
          for (int k = 0; k < NUM_KINDS; k++) if (episode[t][k]) episodes[k]++;
          episode[t] = '0;
        end
      end
    end
  end

  // Print the count of each kind and fail for a required kind never met
  function automatic int unsigned report();
    int unsigned failed;
    failed = 0;
    if (required == '0) return 0;
    for (int k = 0; k < NUM_KINDS; k++) begin
      $display("irq head: %0d interrupts pending while a %s waited at the head, %0d taken",
               episodes[k], KIND_NAMES[k], taken[k]);
      if (required[k] && episodes[k] == 0) begin
        $display("CHECK FAILED: irq head: no interrupt was pending while a %s waited at the head",
                 KIND_NAMES[k]);
        failed++;
      end
    end
    return failed;
  endfunction

endmodule
