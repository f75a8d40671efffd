// Register ownership assertions

// verilator coverage_off
module bsm_ownership_checker
  import bsm_pkg::*;
#(
    localparam int unsigned PTR_W = PREG_W + 1,
    localparam int unsigned DEPTH = 1 << PREG_W,
    localparam int unsigned ARCH_REGS = NUM_AREGS - 1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input config_e                                          cfg_i,
    input logic                                             busy_o,
    input logic     [NUM_THREADS-1:0][DEPTH-1:0][PREG_W:0]  fl_entry,
    input logic     [NUM_THREADS-1:0][    PTR_W:0]          fl_commit,
    input logic     [NUM_THREADS-1:0][    PTR_W:0]          fl_spec,
    input logic     [NUM_THREADS-1:0][    PTR_W:0]          fl_tail,
    input logic     [  NUM_PREGS-1:0]                       alloc,
    input logic     [  NUM_PREGS-1:0]                       inflight,
    input logic     [  NUM_PREGS-1:0]                       owner
);

  // Configuration the last rebuild used
  config_e built_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) built_cfg_q <= CFG_SPLIT_BOTH;
    else if (busy_o) built_cfg_q <= cfg_i;
  end

  // Evaluate the free-list windows once per cycle, between the edges
  logic windows_distinct;
  logic free_unallocated;
  logic flight_owned;
  logic none_lost;
  logic windows_sized;
  logic committed_counted;

  always @(negedge clk_i) begin
    int unsigned held[NUM_PREGS];
    int unsigned in_flight;
    int unsigned committed;
    int unsigned runs;

    windows_distinct <= 1'b1;
    free_unallocated <= 1'b1;
    flight_owned <= 1'b1;
    none_lost <= 1'b1;
    windows_sized <= 1'b1;
    for (int p = 0; p < NUM_PREGS; p++) held[p] = 0;
    in_flight = 0;
    runs = 0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [PTR_W-1:0] size;
      logic [PTR_W-1:0] popped;
      int unsigned share;

      size = fl_tail[t][PTR_W-1:0] - fl_commit[t][PTR_W-1:0];
      popped = fl_spec[t][PTR_W-1:0] - fl_commit[t][PTR_W-1:0];
      share = thread_runs(built_cfg_q, t[0]) ? int'(preg_share(built_cfg_q, t[0])) - ARCH_REGS : 0;
      if (thread_runs(built_cfg_q, t[0])) runs++;
      if (int'(size) != share || popped > size) windows_sized <= 1'b0;

      // Walk the window from the committed pointer: in flight first, then free
      for (int i = 0; i < DEPTH; i++) begin
        if (i < int'(size)) begin
          logic [PREG_W-1:0] preg;
          preg = fl_entry[t][(int'(fl_commit[t][PREG_W-1:0]) + i) % DEPTH][PREG_W-1:0];
          if (int'(preg) >= NUM_PREGS) begin
            windows_distinct <= 1'b0;
          end else begin
            held[preg]++;
            if (i < int'(popped)) begin
              in_flight++;
              if (!(alloc[preg] && inflight[preg] && owner[preg] == t[0])) flight_owned <= 1'b0;
            end else if (alloc[preg]) begin
              free_unallocated <= 1'b0;
            end
          end
        end
      end
    end

    committed = 0;
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (held[p] > 1) windows_distinct <= 1'b0;
      if (held[p] == 0 && !alloc[p]) none_lost <= 1'b0;
      if (alloc[p] && !inflight[p]) committed++;
    end
    committed_counted <= committed == runs * ARCH_REGS && $countones(inflight) == in_flight;
  end

  // Ownership properties, outside the rebuild
  property owned(logic holds);
    @(posedge clk_i) disable iff (!rst_ni) !busy_o |-> holds;
  endproperty

  assert property (owned(windows_distinct))
  else $error("a register is on the free lists twice or out of range");

  assert property (owned(free_unallocated))
  else $error("a free register is allocated");

  assert property (owned(flight_owned))
  else $error("a register popped by rename is not in flight for its thread");

  assert property (owned(none_lost))
  else $error("a register is neither free nor allocated");

  assert property (owned(windows_sized))
  else $error("a free list does not hold its thread's share");

  assert property (owned(committed_counted))
  else $error("committed or in-flight registers do not add up");

endmodule

bind bsm_rename bsm_ownership_checker u_ownership_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .busy_o,
    .fl_entry ({g_freelist[1].u_freelist.entry_q, g_freelist[0].u_freelist.entry_q}),
    .fl_commit({g_freelist[1].u_freelist.commit_q, g_freelist[0].u_freelist.commit_q}),
    .fl_spec  ({g_freelist[1].u_freelist.spec_ptr_o, g_freelist[0].u_freelist.spec_ptr_o}),
    .fl_tail  ({g_freelist[1].u_freelist.tail_q, g_freelist[0].u_freelist.tail_q}),
    .alloc    (u_regstate.alloc_o),
    .inflight (u_regstate.inflight_q),
    .owner    (u_regstate.owner_q)
);

// verilator coverage_on
