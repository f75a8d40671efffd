// Register ownership assertions

// verilator coverage_off
module bsm_ownership_checker
  import bsm_pkg::*;
#(
    localparam int unsigned PTR_W = PREG_W + 1,
    localparam int unsigned DEPTH = 1 << PREG_W,
    localparam int unsigned ARCH_REGS = NUM_AREGS - 1
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input config_e                                              cfg_i,
    input logic                                                 busy_o,
    input logic    [NUM_THREADS-1:0][      DEPTH-1:0][PREG_W:0] fl_entry,
    input logic    [NUM_THREADS-1:0][        PTR_W:0]           fl_commit,
    input logic    [NUM_THREADS-1:0][        PTR_W:0]           fl_spec,
    input logic    [NUM_THREADS-1:0][        PTR_W:0]           fl_tail,
    input logic    [  NUM_PREGS-1:0]                            alloc,
    input logic    [  NUM_PREGS-1:0]                            inflight,
    input logic    [  NUM_PREGS-1:0]                            owner,
    input logic    [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W:0] fl_write_index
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

  // The walk covers only each window's own entries and keeps bit vectors
  // instead of per-register counts, because this block runs in every cycle of
  // every top-level run and was the largest share of their simulation time.
  always @(negedge clk_i) begin
    logic        [NUM_PREGS-1:0] held;
    logic        [NUM_PREGS-1:0] free;
    logic        [NUM_PREGS-1:0] flight_bad;
    logic                        distinct;
    logic                        sized;
    int unsigned                 in_flight;
    int unsigned                 runs;

    held = '0;
    free = '0;
    flight_bad = '0;
    distinct = 1'b1;
    sized = 1'b1;
    in_flight = 0;
    runs = 0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [PTR_W-1:0] size;
      logic [PTR_W-1:0] popped;
      logic [NUM_PREGS-1:0] mine;
      int unsigned share;
      int unsigned walk;

      size   = fl_tail[t][PTR_W-1:0] - fl_commit[t][PTR_W-1:0];
      popped = fl_spec[t][PTR_W-1:0] - fl_commit[t][PTR_W-1:0];
      share  = thread_runs(built_cfg_q, t[0]) ? int'(preg_share(built_cfg_q, t[0])) - ARCH_REGS : 0;
      if (thread_runs(built_cfg_q, t[0])) runs++;
      if (int'(size) != share || popped > size) sized = 1'b0;
      mine = alloc & inflight & (t[0] ? owner : ~owner);

      // Walk the window from the committed pointer: in flight first, then free
      walk = (int'(size) < DEPTH) ? int'(size) : DEPTH;
      for (int i = 0; i < walk; i++) begin
        logic [PREG_W-1:0] preg;
        preg = fl_entry[t][(int'(fl_commit[t][PREG_W-1:0])+i)%DEPTH][PREG_W-1:0];
        if (int'(preg) >= NUM_PREGS) begin
          distinct = 1'b0;
        end else begin
          if (held[preg]) distinct = 1'b0;
          held[preg] = 1'b1;
          if (i < int'(popped)) begin
            in_flight++;
            if (!mine[preg]) flight_bad[preg] = 1'b1;
          end else begin
            free[preg] = 1'b1;
          end
        end
      end
    end

    windows_distinct <= distinct;
    free_unallocated <= (free & alloc) == '0;
    flight_owned <= flight_bad == '0;
    none_lost <= (held | alloc) == '1;
    windows_sized <= sized;
    committed_counted <= $countones(
        alloc & ~inflight
    ) == runs * ARCH_REGS && $countones(
        inflight
    ) == in_flight;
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

  // Each free list writes its pushes behind its tail, in every cycle
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_write_index
    for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_slot
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          fl_write_index[t][k][PREG_W-1:0] == fl_tail[t][PREG_W-1:0] + PREG_W'(k))
      else $error("free list %0d write index %0d is not its tail plus %0d", t, k, k);
    end
  end

endmodule

bind bsm_rename bsm_ownership_checker u_ownership_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .busy_o,
    .fl_entry({g_freelist[1].u_freelist.entry_q, g_freelist[0].u_freelist.entry_q}),
    .fl_commit({g_freelist[1].u_freelist.commit_q, g_freelist[0].u_freelist.commit_q}),
    .fl_spec({g_freelist[1].u_freelist.spec_ptr_o, g_freelist[0].u_freelist.spec_ptr_o}),
    .fl_tail({g_freelist[1].u_freelist.tail_q, g_freelist[0].u_freelist.tail_q}),
    .alloc(u_regstate.alloc_o),
    .inflight(u_regstate.inflight_q),
    .owner(u_regstate.owner_q),
    .fl_write_index({
      g_freelist[1].u_freelist.write_index_q, g_freelist[0].u_freelist.write_index_q
    })
);

// verilator coverage_on
