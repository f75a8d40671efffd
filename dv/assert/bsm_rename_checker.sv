// Rename assertions

// verilator coverage_off
module bsm_rename_checker
  import bsm_pkg::*;
  import bsm_rename_pkg::*;
#(
    localparam int unsigned FL_PTR_W = PREG_W + 1,
    localparam int unsigned FL_DEPTH = 1 << PREG_W,
    localparam int unsigned MAP_BITS = (NUM_AREGS - 1) * MAP_CODE_W
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input config_e                                                 cfg_i,
    input logic                                                    busy_o,
    input logic      [ GROUP_WIDTH-1:0]                            ds_valid_o,
    input rn_uop_t   [ GROUP_WIDTH-1:0]                            ds_uop_o,
    input err_t                                                    err_o,
    input retire_t   [ NUM_THREADS-1:0][GROUP_WIDTH-1:0]           retire_i,
    input logic      [ NUM_THREADS-1:0][ PREG_CNT_W-1:0]           freelist_count_o,
    input logic      [ NUM_THREADS-1:0][ CKPT_CNT_W-1:0]           ckpt_free_o,
    input logic      [ NUM_THREADS-1:0][   MAP_BITS-1:0]           spec_a,
    input logic      [ NUM_THREADS-1:0][   MAP_BITS-1:0]           spec_b,
    input logic      [ NUM_THREADS-1:0][   MAP_BITS-1:0]           comm_a,
    input logic      [ NUM_THREADS-1:0][   MAP_BITS-1:0]           comm_b,
    input logic      [ NUM_THREADS-1:0][   FL_DEPTH-1:0][PREG_W:0] fl_entry,
    input logic      [ NUM_THREADS-1:0][     FL_PTR_W:0]           fl_spec,
    input logic      [ NUM_THREADS-1:0][     FL_PTR_W:0]           fl_commit,
    input logic      [ NUM_THREADS-1:0][     FL_PTR_W:0]           fl_tail,
    input logic      [   NUM_PREGS-1:0]                            alloc,
    input rf_copy_t  [NUM_WB_PORTS-1:0]                            rf_copy_o,
    input switch_t                                                 switch_i,
    input logic                                                    rebuild_start_i,
    input flush_t    [ NUM_THREADS-1:0]                            flush_i,
    input logic                                                    rn1_thread_i,
    input logic      [ GROUP_WIDTH-1:0]                            rn1_writes,
    input logic      [ GROUP_WIDTH-1:0][     PREG_W-1:0]           rn1_prd,
    input logic                                                    rn2_thread_q,
    input rn2_slot_t [ GROUP_WIDTH-1:0]                            rn2_q,
    input logic      [ GROUP_WIDTH-1:0]                            rn2_valid_q,
    input logic      [ GROUP_WIDTH-1:0]                            rn2_live,
    input logic      [ GROUP_WIDTH-1:0]                            rn2_hold
);

  // Cleared by the testbench while an upset sits in a structure this checks
  bit check_enable = 1'b1;
  int unsigned checks_done = 0;

  // Configuration the last rebuild used
  config_e built_cfg = CFG_SPLIT_BOTH;
  always @(negedge clk_i) if (busy_o) built_cfg <= cfg_i;

  // Decode one map entry, correcting a single flipped bit
  function automatic int map_value(logic [MAP_CODE_W-1:0] code);
    int syndrome;
    int data;
    int bit_index;
    logic [MAP_CODE_W-1:0] fixed;
    syndrome = 0;
    for (int pos = 1; pos < MAP_CODE_W; pos++) begin
      if (code[pos]) syndrome = syndrome ^ pos;
    end
    fixed = code;
    if (^code && syndrome != 0 && syndrome < MAP_CODE_W) fixed[syndrome] = ~fixed[syndrome];
    data = 0;
    bit_index = 0;
    for (int pos = 1; pos < MAP_CODE_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        data = data | (int'(fixed[pos]) << bit_index);
        bit_index++;
      end
    end
    return data;
  endfunction

  // Tell whether one map entry decodes, with at most one flipped bit
  function automatic logic map_decodes(logic [MAP_CODE_W-1:0] code);
    int syndrome;
    syndrome = 0;
    for (int pos = 1; pos < MAP_CODE_W; pos++) begin
      if (code[pos]) syndrome = syndrome ^ pos;
    end
    if (^code) return syndrome < MAP_CODE_W;
    return syndrome == 0;
  endfunction

  function automatic int entry_of(logic [MAP_BITS-1:0] map, int areg);
    return map_value(map[(areg-1)*MAP_CODE_W+:MAP_CODE_W]);
  endfunction

  function automatic logic entry_decodes(logic [MAP_BITS-1:0] map, int areg);
    return map_decodes(map[(areg-1)*MAP_CODE_W+:MAP_CODE_W]);
  endfunction

  // Check register ownership across maps, free lists and in-flight micro-ops
  always @(negedge clk_i) begin
    if (rst_ni && check_enable && !busy_o) begin
      int owner_count[  NUM_PREGS];
      bit in_flight  [NUM_THREADS] [NUM_PREGS];
      bit committed  [NUM_THREADS] [NUM_PREGS];
      int held_by    [NUM_THREADS];
      int total;

      total = 0;
      for (int p = 0; p < NUM_PREGS; p++) owner_count[p] = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        held_by[t] = 0;
        for (int p = 0; p < NUM_PREGS; p++) begin
          in_flight[t][p] = 1'b0;
          committed[t][p] = 1'b0;
        end

        // A parked thread holds no register, not even on its free list
        if (!thread_runs(built_cfg, t[0])) begin
          assert (freelist_count_o[t] == '0)
          else $error("parked thread %0d has %0d free registers", t, freelist_count_o[t]);
        end
        if (thread_runs(built_cfg, t[0])) begin
          int unsigned commit_ptr;
          int unsigned spec_ptr;
          int unsigned tail_ptr;
          int unsigned spec_offset;
          int unsigned tail_offset;

          for (int a = 1; a < NUM_AREGS; a++) begin
            int value;
            value = entry_of(comm_a[t], a);
            assert (value == entry_of(comm_b[t], a))
            else $error("thread %0d x%0d: committed copies differ", t, a);
            assert (value < NUM_PREGS)
            else $error("thread %0d x%0d: committed register %0d out of range", t, a, value);
            if (value < NUM_PREGS) begin
              owner_count[value]++;
              committed[t][value] = 1'b1;
            end
            total++;
            held_by[t]++;
          end

          commit_ptr = fl_commit[t][FL_PTR_W-1:0];
          spec_ptr = fl_spec[t][FL_PTR_W-1:0];
          tail_ptr = fl_tail[t][FL_PTR_W-1:0];
          spec_offset = (spec_ptr - commit_ptr) & ((1 << FL_PTR_W) - 1);
          tail_offset = (tail_ptr - commit_ptr) & ((1 << FL_PTR_W) - 1);
          assert (spec_offset <= tail_offset)
          else $error("thread %0d: speculative pointer beyond the tail", t);
          assert (!fl_spec[t][FL_PTR_W] == !(^fl_spec[t][FL_PTR_W-1:0]))
          else $error("thread %0d: speculative pointer parity", t);
          for (int unsigned i = 0; i < tail_offset; i++) begin
            logic [PREG_W:0] entry;
            entry = fl_entry[t][(commit_ptr+i)%FL_DEPTH];
            assert (^entry == 1'b0)
            else $error("thread %0d: free-list entry parity", t);
            if (entry[PREG_W-1:0] < NUM_PREGS) begin
              owner_count[entry[PREG_W-1:0]]++;
              if (i < spec_offset) in_flight[t][entry[PREG_W-1:0]] = 1'b1;
            end
            total++;
            held_by[t]++;
          end

          // Each thread holds exactly the share of the configuration it was built for
          assert (held_by[t] == int'(preg_share(built_cfg, t[0])))
          else
            $error(
                "thread %0d holds %0d registers, its %s share is %0d",
                t,
                held_by[t],
                built_cfg.name(),
                preg_share(
                    built_cfg, t[0]
                )
            );

          // Every speculative mapping is committed or in flight. Skip an entry whose copies are
          // both uncorrectable or decode to different values, because the lookup holds it. A
          // checkpoint restore can bring back a flipped bit that a write-back had already
          // corrected, and a later upset of the same entry then leaves it uncorrectable until
          // its next lookup starts the recovery.
          for (int a = 1; a < NUM_AREGS; a++) begin
            int   value;
            logic a_decodes;
            logic b_decodes;
            a_decodes = entry_decodes(spec_a[t], a);
            b_decodes = entry_decodes(spec_b[t], a);
            value = a_decodes ? entry_of(spec_a[t], a) : entry_of(spec_b[t], a);
            if (a_decodes && b_decodes && value != entry_of(spec_b[t], a)) begin
              a_decodes = 1'b0;
              b_decodes = 1'b0;
            end
            if (a_decodes || b_decodes) begin
              assert (value < NUM_PREGS && (committed[t][value] || in_flight[t][value]))
              else $error("thread %0d x%0d: speculative map holds free register %0d", t, a, value);
            end
          end
        end
      end

      // No register is lost or held twice
      assert (total == NUM_PREGS)
      else $error("%0d registers accounted for, %0d expected", total, NUM_PREGS);
      for (int p = 0; p < NUM_PREGS; p++) begin
        bit held;
        assert (owner_count[p] == 1)
        else $error("register %0d held %0d times", p, owner_count[p]);
        held = 1'b0;
        for (int t = 0; t < NUM_THREADS; t++) held = held | committed[t][p] | in_flight[t][p];
        assert (alloc[p] == held)
        else $error("register %0d allocated bit %0d, held %0d", p, alloc[p], held);
      end
      checks_done++;
    end
  end

  // Interface rules
  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_i.valid |=> busy_o)
  else $error("mode switch did not start the rebuild");

  // Start the rebuild when the controller asks for it
  assert property (@(posedge clk_i) disable iff (!rst_ni) rebuild_start_i |=> busy_o)
  else $error("rebuild start did not start the rebuild");

  for (genvar k = 0; k < NUM_WB_PORTS; k++) begin : g_copy_port
    assert property (@(posedge clk_i) disable iff (!rst_ni) rf_copy_o[k].valid |-> busy_o)
    else $error("register copy on port %0d outside the rebuild", k);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rf_copy_o[k].valid |-> rf_copy_o[k].src != rf_copy_o[k].dst)
    else $error("register copy on port %0d onto its own source", k);
  end

  // Mark the registers that micro-ops younger than an erroneous lookup write. The erroneous
  // micro-op stops dispatch, and its report reaches the controller two cycles later, so only
  // the retirement hold keeps the younger ones of the thread from retiring before the
  // recovery. The marks end at the recovery, or at any flush of the thread, after which the
  // flushed registers may be renamed again.
  logic [NUM_THREADS-1:0] lookup_error_q;
  logic [NUM_THREADS-1:0][NUM_PREGS-1:0] younger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_error_q <= '0;
      younger_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic detected;
        logic [NUM_PREGS-1:0] marks;
        detected = 1'b0;
        marks = younger_q[t];

        // Take the later slots of a group with an erroneous lookup
        if (rn2_thread_q == t[0]) begin
          for (int k = 0; k < GROUP_WIDTH; k++) begin
            if (detected && rn2_valid_q[k] && rn2_q[k].writes) marks[rn2_q[k].prd] = 1'b1;
            if (rn2_live[k] && rn2_hold[k]) detected = 1'b1;
          end
        end

        // Take every later group of the thread from its pops in rename 1
        if ((lookup_error_q[t] || detected) && rn1_thread_i == t[0]) begin
          for (int k = 0; k < GROUP_WIDTH; k++) begin
            if (rn1_writes[k]) marks[rn1_prd[k]] = 1'b1;
          end
        end

        if (flush_i[t].valid || flush_i[0].kind == FLUSH_RECOVERY && flush_i[0].valid ||
            flush_i[1].kind == FLUSH_RECOVERY && flush_i[1].valid || switch_i.valid) begin
          lookup_error_q[t] <= 1'b0;
          younger_q[t] <= '0;
        end else begin
          lookup_error_q[t] <= lookup_error_q[t] || detected;
          younger_q[t] <= marks;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_younger
    for (genvar j = 0; j < GROUP_WIDTH; j++) begin : g_slot
      a_younger_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lookup_error_q[t] && retire_i[t][j].valid && retire_i[t][j].rd_used &&
          retire_i[t][j].rd != '0 |-> !younger_q[t][retire_i[t][j].prd])
      else
        $error(
            "thread %0d retired physical register %0d of a micro-op younger than an erroneous lookup",
            t,
            retire_i[t][j].prd
        );
    end
  end

  property no_dispatch_while_busy;
    @(posedge clk_i) disable iff (!rst_ni) busy_o |-> ds_valid_o == '0;
  endproperty
  assert property (no_dispatch_while_busy)
  else $error("group left rename during the rebuild");

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_slot
      assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> !retire_i[t][k].valid)
      else $error("retirement during the rebuild");
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) freelist_count_o[t] <= NUM_PREGS)
    else $error("free count out of range");

    assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_free_o[t] <= NUM_CKPTS)
    else $error("checkpoint count out of range");
  end

  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_ds_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ds_valid_o[k] && ds_uop_o[k].uop.rd_used && !ds_uop_o[k].hold
        |-> ds_uop_o[k].prd != ds_uop_o[k].old_prd)
    else $error("slot %0d renamed onto its previous mapping", k);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_o.valid |-> err_o.kind inside {ERR_MAP_CORRECTED, ERR_MAP_SPECULATIVE, ERR_MAP_COMMITTED,
      ERR_FREELIST, ERR_ALLOCATION})
  else $error("rename reported a foreign error kind");

endmodule

bind bsm_rename bsm_rename_checker u_checker (
    .clk_i,
    .rst_ni,
    .cfg_i,
    .busy_o,
    .ds_valid_o,
    .ds_uop_o,
    .err_o,
    .retire_i,
    .freelist_count_o,
    .ckpt_free_o,
    .spec_a   (u_maps.spec_a_q),
    .spec_b   (u_maps.spec_b_q),
    .comm_a   (u_maps.comm_a_q),
    .comm_b   (u_maps.comm_b_q),
    .fl_entry ({g_freelist[1].u_freelist.entry_q, g_freelist[0].u_freelist.entry_q}),
    .fl_spec  (fl_spec_ptr),
    .fl_commit({g_freelist[1].u_freelist.commit_q, g_freelist[0].u_freelist.commit_q}),
    .fl_tail  ({g_freelist[1].u_freelist.tail_q, g_freelist[0].u_freelist.tail_q}),
    .alloc    (alloc),
    .rf_copy_o,
    .switch_i,
    .rebuild_start_i,
    .flush_i,
    .rn1_thread_i,
    .rn1_writes,
    .rn1_prd,
    .rn2_thread_q,
    .rn2_q,
    .rn2_valid_q,
    .rn2_live,
    .rn2_hold
);

// verilator coverage_on
