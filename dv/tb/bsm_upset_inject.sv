// Upset injection and recovery bound

module bsm_upset_inject
  import bsm_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             ifetch_req_valid_i,
    input logic          [       XLEN-1:0]                  ifetch_req_addr_i,
    input logic          [IFETCH_ID_W-1:0]                  ifetch_req_id_i,
    input logic                                             fault_fatal_i,
    input logic                                             fault_event_valid_i,
    input event_class_e                                     fault_event_class_i,
    input commit_trace_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] commit_trace_i,
    input err_t                                             rename_err_i,
    input err_t                                             rob_err_i,
    input err_t          [    NUM_IQS-1:0]                  iq_err_i,
    input err_t                                             lsu_err_i,
    input flush_t        [NUM_THREADS-1:0]                  flush_i,
    input logic          [NUM_THREADS-1:0]                  performed_pending_i
);

  // Stored layouts of the injected arrays
  localparam int unsigned MAP_ENTRIES = NUM_AREGS - 1;
  localparam int unsigned MAP_BITS = NUM_THREADS * MAP_ENTRIES * MAP_CODE_W;
  localparam int unsigned CKPT_MAP_BITS = NUM_CKPTS * MAP_BITS;
  localparam int unsigned FL_DEPTH = 1 << PREG_W;
  localparam int unsigned FL_ENTRY_W = PREG_W + 1;
  localparam int unsigned FL_PTR_W = PREG_W + 2;
  localparam int unsigned FL_BITS = FL_DEPTH * FL_ENTRY_W;
  localparam int unsigned ROB_ENTRY_W = $bits(bsm_rob_pkg::rob_entry_t);
  localparam int unsigned IQ_PAYLOAD_W = $bits(iq_payload_t);
  localparam int unsigned IQ_BITS = IQ_ENTRIES * IQ_PAYLOAD_W;
  localparam int unsigned WORD_W = ROB_ENTRY_W > IQ_PAYLOAD_W ? ROB_ENTRY_W : IQ_PAYLOAD_W + 1;

  // Run limits
  localparam longint unsigned DEFAULT_GAP = 1000;
  localparam longint unsigned DEFAULT_START = 1000;
  localparam longint unsigned RECOVERY_WAIT = 2000;
  localparam longint unsigned RESTART_WAIT = 1000;
  localparam longint unsigned HANG_CYCLES = 3 * WATCHDOG_RESET_LIMIT;
  localparam longint unsigned PICK_TRIES = 64;
  localparam int unsigned TARGET_DRAWS = 4;
  localparam longint unsigned EVENT_SLACK = 16;
  localparam longint unsigned FATAL_DRAIN = 1000;

  typedef enum int unsigned {
    TARGET_MAP,
    TARGET_FREELIST,
    TARGET_ROB,
    TARGET_IQ,
    NUM_TARGETS
  } target_e;

  // Map arrays
  typedef enum int unsigned {
    MAP_SPEC_A,
    MAP_SPEC_B,
    MAP_COMM_A,
    MAP_COMM_B,
    MAP_CKPT_A,
    MAP_CKPT_B
  } map_array_e;

  // Free-list storage
  typedef enum int unsigned {
    FL_ENTRY,
    FL_SPEC_PTR,
    FL_COMMIT_PTR,
    FL_TAIL_PTR
  } fl_array_e;

  typedef enum int unsigned {
    OUTCOME_OPEN,
    OUTCOME_LATENT_OPEN,
    OUTCOME_DETECTED,
    OUTCOME_MASKED,
    OUTCOME_LATENT,
    OUTCOME_FAILED
  } outcome_e;

  typedef struct {
    target_e           target;
    int unsigned       array;
    int unsigned       thread;
    int unsigned       index;
    int unsigned       slot;
    int unsigned       bit_index;
    longint unsigned   cycle;
    outcome_e          outcome;
    string             reason;
    logic [WORD_W-1:0] corrupted;
    logic              changed;
    longint unsigned   changed_cycle;
    logic              late;
    event_class_e      detect_class;
  } upset_t;

  typedef struct {
    longint unsigned cycle;
    event_class_e    class_seen;
  } event_t;

  // Settings
  int unsigned upsets_requested;
  longint unsigned gap;
  int unsigned burst;
  logic both_copies;
  logic speculative_only;
  logic committed_only;
  int unsigned map_entry;
  longint unsigned start_cycle;
  logic [NUM_TARGETS-1:0] enabled;
  logic verbose;
  longint unsigned rng_state;

  // Run state
  longint unsigned cycle;
  longint unsigned last_retire_cycle;
  upset_t history[$];
  event_t events[$];
  int open_upset;
  int unsigned unattributed_failures;
  int unsigned skipped;
  int unsigned last_sb_errors;
  logic fatal_seen;
  longint unsigned fatal_cycle;
  logic injection_stopped;
  logic summary_printed;

  // Recovery bound state
  logic detect_pending;
  longint unsigned detect_cycle;
  longint unsigned bound_start_cycle;
  logic recovery_active;
  longint unsigned recovery_cycle;
  logic [NUM_THREADS-1:0] restart_seen;
  logic first_restart_seen;
  int unsigned recoveries;
  int unsigned bound_violations;
  int unsigned restarts_missing;
  longint unsigned worst_first_restart;
  longint unsigned worst_thread_restart;
  longint unsigned worst_flush;

  // Flip requests. Only processes that wake on these events force the design,
  // each from a value that it alone writes, because Verilator evaluates the
  // fan-out of a forced variable at every trigger of the process that forces
  // it and of the one that writes its value. A force behind a clock edge or a
  // delay would slow down every run, including one that injects nothing.
  event rob_flip;
  event freelist_flip;
  event map_flip;
  event iq_flip;
  event keep_flip;
  event flip_release;
  int unsigned flip_index;
  int unsigned flip_thread;
  int unsigned flip_array;
  int unsigned flip_slot;
  logic [WORD_W-1:0] flip_mask;

  // Values held during a forced flip
  logic [MAP_BITS-1:0] map_a_value;
  logic [MAP_BITS-1:0] map_b_value;
  logic [CKPT_MAP_BITS-1:0] ckpt_a_value;
  logic [CKPT_MAP_BITS-1:0] ckpt_b_value;
  logic [IQ_BITS-1:0] iq_value;
  logic [IQ_ENTRIES-1:0] iq_parity_value;

  // Release every flip one time step after it
  always @(rob_flip or freelist_flip or map_flip or iq_flip or keep_flip) #1 ->flip_release;

  // Mirrors of the arrays behind generate blocks
  logic [ROB_ENTRIES-1:0] rob_valid;
  logic [ROB_ENTRIES-1:0][ROB_ENTRY_W-1:0] rob_entry;
  logic [NUM_THREADS-1:0][FL_BITS-1:0] fl_entry;
  logic [NUM_THREADS-1:0][FL_PTR_W-1:0] fl_spec;
  logic [NUM_THREADS-1:0][FL_PTR_W-1:0] fl_commit;
  logic [NUM_THREADS-1:0][FL_PTR_W-1:0] fl_tail;

  for (genvar e = 0; e < ROB_ENTRIES; e++) begin : g_rob
    bsm_rob_pkg::rob_entry_t flipped;

    assign rob_valid[e] = u_rob.u_array.g_entry[e].valid_q;
    assign rob_entry[e] = u_rob.u_array.g_entry[e].entry_q;

    // Flip the masked bits of this entry for one time step
    always @(rob_flip) begin
      if (flip_index == e) begin
        flipped = u_rob.u_array.g_entry[e].entry_q ^ flip_mask[ROB_ENTRY_W-1:0];
        force u_rob.u_array.g_entry[e].entry_q = flipped;
        @(flip_release) release u_rob.u_array.g_entry[e].entry_q;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_freelist
    logic [ FL_BITS-1:0] entries;
    logic [FL_PTR_W-1:0] pointer;

    assign fl_entry[t]  = u_rename.g_freelist[t].u_freelist.entry_q;
    assign fl_spec[t]   = u_rename.g_freelist[t].u_freelist.spec_q;
    assign fl_commit[t] = u_rename.g_freelist[t].u_freelist.commit_q;
    assign fl_tail[t]   = u_rename.g_freelist[t].u_freelist.tail_q;

    // Flip the masked bits of an entry or a pointer of this thread
    always @(freelist_flip) begin
      if (flip_thread == t) begin
        case (flip_array)
          FL_ENTRY: begin
            entries = u_rename.g_freelist[t].u_freelist.entry_q;
            entries[flip_index*FL_ENTRY_W+:FL_ENTRY_W] ^= flip_mask[FL_ENTRY_W-1:0];
            force u_rename.g_freelist[t].u_freelist.entry_q = entries;
            @(flip_release) release u_rename.g_freelist[t].u_freelist.entry_q;
          end
          FL_SPEC_PTR: begin
            pointer = u_rename.g_freelist[t].u_freelist.spec_q;
            pointer ^= flip_mask[FL_PTR_W-1:0];
            force u_rename.g_freelist[t].u_freelist.spec_q = pointer;
            @(flip_release) release u_rename.g_freelist[t].u_freelist.spec_q;
          end
          FL_COMMIT_PTR: begin
            pointer = u_rename.g_freelist[t].u_freelist.commit_q;
            pointer ^= flip_mask[FL_PTR_W-1:0];
            force u_rename.g_freelist[t].u_freelist.commit_q = pointer;
            @(flip_release) release u_rename.g_freelist[t].u_freelist.commit_q;
          end
          default: begin
            pointer = u_rename.g_freelist[t].u_freelist.tail_q;
            pointer ^= flip_mask[FL_PTR_W-1:0];
            force u_rename.g_freelist[t].u_freelist.tail_q = pointer;
            @(flip_release) release u_rename.g_freelist[t].u_freelist.tail_q;
          end
        endcase
      end
    end
  end

  // Flip the masked bits of one map entry, in copy A and copy B at once
  // with +UPSET_BOTH_COPIES
  always @(map_flip) begin
    int unsigned base;
    logic copy_a;
    logic copy_b;
    copy_a = both_copies || flip_array % 2 == 0;
    copy_b = both_copies || flip_array % 2 == 1;
    if (flip_array >= MAP_CKPT_A) begin
      base = ((flip_thread * NUM_CKPTS + flip_slot) * MAP_ENTRIES + (flip_index - 1)) * MAP_CODE_W;
      ckpt_a_value = u_rename.u_ckpt.map_a_q;
      ckpt_b_value = u_rename.u_ckpt.map_b_q;
      ckpt_a_value[base+:MAP_CODE_W] ^= flip_mask[MAP_CODE_W-1:0];
      ckpt_b_value[base+:MAP_CODE_W] ^= flip_mask[MAP_CODE_W-1:0];
      if (copy_a) force u_rename.u_ckpt.map_a_q = ckpt_a_value;
      if (copy_b) force u_rename.u_ckpt.map_b_q = ckpt_b_value;
      @(flip_release);
      if (copy_a) release u_rename.u_ckpt.map_a_q;
      if (copy_b) release u_rename.u_ckpt.map_b_q;
    end else if (flip_array <= MAP_SPEC_B) begin
      base = (flip_thread * MAP_ENTRIES + (flip_index - 1)) * MAP_CODE_W;
      map_a_value = u_rename.u_maps.spec_a_q;
      map_b_value = u_rename.u_maps.spec_b_q;
      map_a_value[base+:MAP_CODE_W] ^= flip_mask[MAP_CODE_W-1:0];
      map_b_value[base+:MAP_CODE_W] ^= flip_mask[MAP_CODE_W-1:0];
      if (copy_a) force u_rename.u_maps.spec_a_q = map_a_value;
      if (copy_b) force u_rename.u_maps.spec_b_q = map_b_value;
      @(flip_release);
      if (copy_a) release u_rename.u_maps.spec_a_q;
      if (copy_b) release u_rename.u_maps.spec_b_q;
    end else begin
      base = (flip_thread * MAP_ENTRIES + (flip_index - 1)) * MAP_CODE_W;
      map_a_value = u_rename.u_maps.comm_a_q;
      map_b_value = u_rename.u_maps.comm_b_q;
      map_a_value[base+:MAP_CODE_W] ^= flip_mask[MAP_CODE_W-1:0];
      map_b_value[base+:MAP_CODE_W] ^= flip_mask[MAP_CODE_W-1:0];
      if (copy_a) force u_rename.u_maps.comm_a_q = map_a_value;
      if (copy_b) force u_rename.u_maps.comm_b_q = map_b_value;
      @(flip_release);
      if (copy_a) release u_rename.u_maps.comm_a_q;
      if (copy_b) release u_rename.u_maps.comm_b_q;
    end
  end

  // Flip the masked bits of one issue-queue entry, the parity bit on top
  always @(iq_flip) begin
    iq_value = iq_payloads(flip_array);
    iq_value[flip_index*IQ_PAYLOAD_W+:IQ_PAYLOAD_W] ^= flip_mask[IQ_PAYLOAD_W-1:0];
    iq_parity_value = iq_parities(flip_array);
    iq_parity_value[flip_index] ^= flip_mask[IQ_PAYLOAD_W];
    case (iq_sel_e'(flip_array))
      IQ_A: begin
        force u_iq_a.entry_payload_q = iq_value;
        force u_iq_a.entry_parity_q = iq_parity_value;
        @(flip_release);
        release u_iq_a.entry_payload_q;
        release u_iq_a.entry_parity_q;
      end
      IQ_B: begin
        force u_iq_b.entry_payload_q = iq_value;
        force u_iq_b.entry_parity_q = iq_parity_value;
        @(flip_release);
        release u_iq_b.entry_payload_q;
        release u_iq_b.entry_parity_q;
      end
      default: begin
        force u_iq_m.entry_payload_q = iq_value;
        force u_iq_m.entry_parity_q = iq_parity_value;
        @(flip_release);
        release u_iq_m.entry_payload_q;
        release u_iq_m.entry_parity_q;
      end
    endcase
  end

  // Random numbers from a seeded xorshift, the same in every simulator
  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(int unsigned count);
    return int'(next_random() % 64'(count));
  endfunction

  // Names for the reports
  function automatic string map_name(int unsigned array);
    case (array)
      MAP_SPEC_A: return "spec_a";
      MAP_SPEC_B: return "spec_b";
      MAP_COMM_A: return "comm_a";
      MAP_COMM_B: return "comm_b";
      MAP_CKPT_A: return "ckpt_a";
      default: return "ckpt_b";
    endcase
  endfunction

  function automatic string describe(upset_t u);
    case (u.target)
      TARGET_MAP: begin
        if (u.array >= MAP_CKPT_A) begin
          return $sformatf(
              "map %s thread %0d ckpt %0d x%0d bit %0d",
              map_name(
                  u.array
              ),
              u.thread,
              u.slot,
              u.index,
              u.bit_index
          );
        end
        return $sformatf(
            "map %s thread %0d x%0d bit %0d", map_name(u.array), u.thread, u.index, u.bit_index
        );
      end
      TARGET_FREELIST: begin
        case (u.array)
          FL_ENTRY:
          return $sformatf("freelist thread %0d entry %0d bit %0d", u.thread, u.index, u.bit_index);
          FL_SPEC_PTR:
          return $sformatf("freelist thread %0d spec_ptr bit %0d", u.thread, u.bit_index);
          FL_COMMIT_PTR:
          return $sformatf("freelist thread %0d commit_ptr bit %0d", u.thread, u.bit_index);
          default: return $sformatf("freelist thread %0d tail_ptr bit %0d", u.thread, u.bit_index);
        endcase
      end
      TARGET_ROB: return $sformatf("rob entry %0d bit %0d", u.index, u.bit_index);
      default: begin
        return $sformatf(
            "iq_%s entry %0d %s bit %0d",
            iq_sel_e'(u.array) == IQ_A ? "a" : iq_sel_e'(u.array) == IQ_B ? "b" : "m",
            u.index,
            u.bit_index == IQ_PAYLOAD_W ? "parity" : "payload",
            u.bit_index
        );
      end
    endcase
  endfunction

  function automatic string target_name(target_e target);
    case (target)
      TARGET_MAP: return "map";
      TARGET_FREELIST: return "freelist";
      TARGET_ROB: return "rob";
      default: return "iq";
    endcase
  endfunction

  // Parse +UPSET_TARGETS=map,freelist,rob,iq
  function automatic logic [NUM_TARGETS-1:0] parse_targets(string text);
    logic [NUM_TARGETS-1:0] result;
    string word;
    result = '0;
    word   = "";
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        case (word)
          "map": result[TARGET_MAP] = 1'b1;
          "freelist": result[TARGET_FREELIST] = 1'b1;
          "rob": result[TARGET_ROB] = 1'b1;
          "iq": result[TARGET_IQ] = 1'b1;
          "": ;
          default: $fatal(1, "upset: unknown target %s", word);
        endcase
        word = "";
      end else begin
        word = {word, text.substr(i, i)};
      end
    end
    return result;
  endfunction

  // Same location as an upset that still sits in storage
  function automatic logic same_location(upset_t a, upset_t b);
    logic same_array;
    same_array = a.array == b.array;

    // Count copy A and copy B of a map entry as one location when every
    // upset flips both, so a second upset never lands on a latent one
    if (a.target == TARGET_MAP && both_copies) same_array = a.array / 2 == b.array / 2;
    if (a.target != b.target || !same_array || a.thread != b.thread || a.index != b.index)
      return 1'b0;
    if (a.target == TARGET_MAP && a.array >= MAP_CKPT_A) return a.slot == b.slot;
    return 1'b1;
  endfunction

  function automatic logic location_blocked(upset_t u);
    foreach (history[i]) begin
      if (history[i].outcome == OUTCOME_LATENT_OPEN && same_location(history[i], u)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stored word of a location, with the parity bit of an issue-queue entry on top
  function automatic logic [WORD_W-1:0] stored_word(upset_t u);
    logic [IQ_BITS-1:0] payloads;
    logic [IQ_ENTRIES-1:0] parities;
    case (u.target)
      TARGET_MAP: begin
        case (u.array)
          MAP_SPEC_A: return WORD_W'(u_rename.u_maps.spec_a_q[u.thread][u.index]);
          MAP_SPEC_B: return WORD_W'(u_rename.u_maps.spec_b_q[u.thread][u.index]);
          MAP_COMM_A: return WORD_W'(u_rename.u_maps.comm_a_q[u.thread][u.index]);
          MAP_COMM_B: return WORD_W'(u_rename.u_maps.comm_b_q[u.thread][u.index]);
          MAP_CKPT_A: return WORD_W'(u_rename.u_ckpt.map_a_q[u.thread][u.slot][u.index]);
          default: return WORD_W'(u_rename.u_ckpt.map_b_q[u.thread][u.slot][u.index]);
        endcase
      end
      TARGET_FREELIST: begin
        case (u.array)
          FL_ENTRY: return WORD_W'(fl_entry[u.thread][u.index*FL_ENTRY_W+:FL_ENTRY_W]);
          FL_SPEC_PTR: return WORD_W'(fl_spec[u.thread]);
          FL_COMMIT_PTR: return WORD_W'(fl_commit[u.thread]);
          default: return WORD_W'(fl_tail[u.thread]);
        endcase
      end
      TARGET_ROB: return WORD_W'(rob_entry[u.index]);
      default: begin
        payloads = iq_payloads(u.array);
        parities = iq_parities(u.array);
        return WORD_W'({parities[u.index], payloads[u.index*IQ_PAYLOAD_W+:IQ_PAYLOAD_W]});
      end
    endcase
  endfunction

  // Whether a location still holds live state
  function automatic logic location_live(upset_t u);
    logic [PREG_W:0] offset;
    logic [PREG_W:0] count;
    logic [IQ_ENTRIES-1:0] valid;
    case (u.target)
      TARGET_MAP: return u.array < MAP_CKPT_A || u_rename.u_ckpt.busy_q[u.thread][u.slot];
      TARGET_FREELIST: begin
        if (u.array != FL_ENTRY) return 1'b1;
        count = fl_tail[u.thread][PREG_W:0] - fl_commit[u.thread][PREG_W:0];
        offset = (PREG_W + 1)'(u.index) - (PREG_W + 1)'(fl_commit[u.thread][PREG_W-1:0]);
        offset[PREG_W] = 1'b0;
        return offset < count;
      end
      TARGET_ROB: return rob_valid[u.index];
      default: begin
        valid = iq_valids(u.array);
        return valid[u.index];
      end
    endcase
  endfunction

  function automatic logic [IQ_BITS-1:0] iq_payloads(int unsigned queue);
    case (iq_sel_e'(queue))
      IQ_A: return u_iq_a.entry_payload_q;
      IQ_B: return u_iq_b.entry_payload_q;
      default: return u_iq_m.entry_payload_q;
    endcase
  endfunction

  function automatic logic [IQ_ENTRIES-1:0] iq_parities(int unsigned queue);
    case (iq_sel_e'(queue))
      IQ_A: return u_iq_a.entry_parity_q;
      IQ_B: return u_iq_b.entry_parity_q;
      default: return u_iq_m.entry_parity_q;
    endcase
  endfunction

  function automatic logic [IQ_ENTRIES-1:0] iq_valids(int unsigned queue);
    case (iq_sel_e'(queue))
      IQ_A: return u_iq_a.valid_q;
      IQ_B: return u_iq_b.valid_q;
      default: return u_iq_m.valid_q;
    endcase
  endfunction

  // Candidate locations of one target
  function automatic void candidates(target_e target, ref upset_t list[$]);
    upset_t u;
    list.delete();
    u.target = target;
    u.slot = 0;
    u.bit_index = 0;
    u.outcome = OUTCOME_OPEN;
    case (target)
      TARGET_MAP: begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int r = 1; r <= MAP_ENTRIES; r++) begin
            u.thread = t;
            u.index  = r;
            if (map_entry != 0 && r != int'(map_entry)) continue;
            if (committed_only && t != 0) continue;
            for (int a = committed_only ? MAP_COMM_A : MAP_SPEC_A;
                 a <= (speculative_only ? MAP_SPEC_B : MAP_COMM_B); a++) begin
              u.array = a;
              list.push_back(u);
            end
            for (int c = 0; c < NUM_CKPTS; c++) begin
              if (u_rename.u_ckpt.busy_q[t][c] && !speculative_only && !committed_only) begin
                u.slot  = c;
                u.array = MAP_CKPT_A;
                list.push_back(u);
                u.array = MAP_CKPT_B;
                list.push_back(u);
              end
            end
            u.slot = 0;
          end
        end
      end
      TARGET_FREELIST: begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          logic [PREG_W:0] count;
          count = fl_tail[t][PREG_W:0] - fl_commit[t][PREG_W:0];
          u.thread = t;
          u.array = FL_ENTRY;
          for (int k = 0; k < int'(count) && k < FL_DEPTH; k++) begin
            u.index = (int'(fl_commit[t][PREG_W-1:0]) + k) % FL_DEPTH;
            list.push_back(u);
          end
          u.index = 0;
          for (int a = FL_SPEC_PTR; a <= FL_TAIL_PTR; a++) begin
            u.array = a;
            list.push_back(u);
          end
        end
      end
      TARGET_ROB: begin
        u.array  = 0;
        u.thread = 0;
        for (int e = 0; e < ROB_ENTRIES; e++) begin
          if (rob_valid[e]) begin
            u.index = e;
            list.push_back(u);
          end
        end
      end
      default: begin
        u.thread = 0;
        for (int q = 0; q < NUM_IQS; q++) begin
          logic [IQ_ENTRIES-1:0] valid;
          valid   = iq_valids(q);
          u.array = q;
          for (int e = 0; e < IQ_ENTRIES; e++) begin
            if (valid[e]) begin
              u.index = e;
              list.push_back(u);
            end
          end
        end
      end
    endcase
  endfunction

  // Width of the stored word at a location
  function automatic int unsigned location_width(upset_t u);
    case (u.target)
      TARGET_MAP: return MAP_CODE_W;
      TARGET_FREELIST: return u.array == FL_ENTRY ? FL_ENTRY_W : FL_PTR_W;
      TARGET_ROB: return ROB_ENTRY_W;
      default: return IQ_PAYLOAD_W + 1;
    endcase
  endfunction

  // Choose a target with at least one enabled bit
  function automatic target_e choose_target();
    target_e order[$];
    for (int t = 0; t < NUM_TARGETS; t++) begin
      if (enabled[t]) order.push_back(target_e'(t));
    end
    return order[pick(order.size())];
  endfunction

  // Choose a valid location of a target, or report that none is valid now
  function automatic logic choose_location(target_e target, output upset_t chosen);
    upset_t list[$];
    candidates(target, list);
    for (int i = list.size() - 1; i >= 0; i--) begin
      if (location_blocked(list[i])) list.delete(i);
    end
    if (list.size() == 0) return 1'b0;
    chosen = list[pick(list.size())];
    chosen.bit_index = pick(location_width(chosen));
    return 1'b1;
  endfunction

  // Bits flipped at a location, which is one unless +UPSET_BITS asks for a
  // burst of neighbours
  function automatic logic [WORD_W-1:0] upset_mask(upset_t u);
    logic [WORD_W-1:0] mask;
    mask = '0;
    for (int j = 0; j < int'(burst); j++) begin
      if (u.bit_index + j < location_width(u)) mask[u.bit_index+j] = 1'b1;
    end
    return mask;
  endfunction

  // Two bits in both copies of a committed entry cannot be corrected, so the
  // next rebuild stops the core with a fatal fault
  function automatic logic committed_fatal(upset_t u);
    return u.target == TARGET_MAP && both_copies && burst >= 2 &&
        (u.array == MAP_COMM_A || u.array == MAP_COMM_B);
  endfunction

  // Start a rebuild at once with a parity error in the thread's speculative
  // free-list pointer, before a retirement can rewrite the entry, and tell the
  // mode model to expect the fatal stop
  task automatic force_rebuild(upset_t u);
    upset_t pointer;
    pointer = u;
    pointer.target = TARGET_FREELIST;
    pointer.array = FL_SPEC_PTR;
    pointer.index = 0;
    pointer.bit_index = 0;
    bsm_mode_model_pkg::model.expect_fatal(ERR_MAP_COMMITTED, u.thread);
    @(negedge clk_i);
    flip_single(pointer);
    $display("upset: free-list pointer of thread %0d flipped at cycle %0d to start a rebuild",
             u.thread, cycle);
  endtask

  // Flip one bit whatever the burst, because a parity-protected pointer
  // hides an even number of flipped bits
  task automatic flip_single(upset_t u);
    int unsigned saved;
    saved = burst;
    burst = 1;
    flip(u);
    burst = saved;
  endtask

  // Flip the chosen bits after the falling edge, so that the next rising
  // edge stores normally. The force lasts one time step and the variable
  // keeps the flipped value until the design writes it again.
  task automatic flip(upset_t u);
    flip_thread = u.thread;
    flip_array  = u.array;
    flip_index  = u.index;
    flip_slot   = u.slot;
    flip_mask   = upset_mask(u);
    case (u.target)
      TARGET_MAP: ->map_flip;
      TARGET_FREELIST: ->freelist_flip;
      TARGET_ROB: ->rob_flip;
      default: ->iq_flip;
    endcase
    #1;
  endtask

  // Event near the cycle in which an upset left its location
  function automatic logic event_near(longint unsigned changed_cycle, output event_class_e found);
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].cycle + EVENT_SLACK < changed_cycle) break;
      if (events[i].cycle <= changed_cycle + EVENT_SLACK) begin
        found = events[i].class_seen;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Note when an upset leaves its location: rewritten, corrected, freed or
  // flushed. It counts as detected when an event comes within a few cycles of
  // that, otherwise as masked.
  function automatic void watch_upset(int index);
    upset_t u;
    event_class_e found;
    u = history[index];
    if (u.outcome != OUTCOME_OPEN && u.outcome != OUTCOME_LATENT_OPEN) return;
    if (!u.changed && (!location_live(u) || stored_word(u) !== u.corrupted)) begin
      u.changed = 1'b1;
      u.changed_cycle = cycle;
    end
    if (u.changed && cycle > u.changed_cycle + EVENT_SLACK && u.outcome == OUTCOME_LATENT_OPEN) begin
      u.late = 1'b1;
      u.outcome = event_near(u.changed_cycle, found) ? OUTCOME_DETECTED : OUTCOME_MASKED;
      u.detect_class = found;
      if (verbose) begin
        $display("upset %0d left its location late at cycle %0d: %s", index, u.changed_cycle,
                 u.outcome.name());
      end
    end
    history[index] = u;
  endfunction

  // Close the window of the open upset
  function automatic void close_upset();
    upset_t u;
    event_class_e found;
    if (open_upset < 0) return;
    u = history[open_upset];
    if (u.outcome == OUTCOME_OPEN) begin
      if (!u.changed) u.outcome = OUTCOME_LATENT_OPEN;
      else if (event_near(u.changed_cycle, found)) u.outcome = OUTCOME_DETECTED;
      else u.outcome = OUTCOME_MASKED;
      u.detect_class = found;
    end
    history[open_upset] = u;
    if (verbose) begin
      $display("upset %0d closed at cycle %0d: %s%s", open_upset, cycle, u.outcome.name(),
               u.outcome == OUTCOME_DETECTED ? $sformatf(" by %s", u.detect_class.name()) : "");
    end
    open_upset = -1;
  endfunction

  // Mark the open upset failed and stop injecting
  function automatic void fail_upset(string reason);
    if (open_upset >= 0 && history[open_upset].outcome == OUTCOME_OPEN) begin
      history[open_upset].outcome = OUTCOME_FAILED;
      history[open_upset].reason  = reason;
      $display("upset %0d failed at cycle %0d (%s): %s", open_upset, cycle, reason, describe(
               history[open_upset]));
    end else if (open_upset < 0 && upsets_requested != 0) begin
      unattributed_failures++;
      $display("upset: %s at cycle %0d outside any upset window", reason, cycle);
    end
    foreach (history[i]) begin
      if (history[i].outcome == OUTCOME_LATENT_OPEN) begin
        $display("upset: still latent from cycle %0d: %s", history[i].cycle, describe(history[i]));
      end
    end
    injection_stopped = 1'b1;
  endfunction

  // Summary, printed once at the end of the run
  function automatic void print_summary();
    int unsigned count[OUTCOME_FAILED+1];
    int unsigned per_target[NUM_TARGETS][OUTCOME_FAILED+1];
    int unsigned injected[NUM_TARGETS];
    if (summary_printed || upsets_requested == 0) return;
    summary_printed = 1'b1;
    $display(
        "recovery bound: %0d recoveries, worst first restart %0d cycles, worst restart of a thread %0d cycles, worst flush %0d cycles, bound %0d, %0d over, %0d without restart",
        recoveries, worst_first_restart, worst_thread_restart, worst_flush, REPLAY_BOUND,
        bound_violations, restarts_missing);
    foreach (count[i]) count[i] = 0;
    foreach (per_target[t, i]) per_target[t][i] = 0;
    foreach (injected[t]) injected[t] = 0;
    foreach (history[i]) begin
      outcome_e outcome;
      outcome = history[i].outcome;
      if (outcome == OUTCOME_OPEN) outcome = history[i].changed ? OUTCOME_MASKED : OUTCOME_LATENT;
      if (outcome == OUTCOME_LATENT_OPEN) outcome = OUTCOME_LATENT;
      count[outcome]++;
      per_target[history[i].target][outcome]++;
      injected[history[i].target]++;
    end
    for (int t = 0; t < NUM_TARGETS; t++) begin
      $display("upset target %s: injected %0d detected %0d masked %0d latent %0d failed %0d",
               target_name(target_e'(t)), injected[t], per_target[t][OUTCOME_DETECTED],
               per_target[t][OUTCOME_MASKED], per_target[t][OUTCOME_LATENT],
               per_target[t][OUTCOME_FAILED]);
    end
    foreach (history[i]) begin
      if (history[i].outcome == OUTCOME_FAILED) begin
        $display("upset miss: %s, cycle %0d, %s", describe(history[i]), history[i].cycle,
                 history[i].reason);
      end
    end
    foreach (history[i]) begin
      if (history[i].outcome == OUTCOME_LATENT_OPEN) begin
        $display("upset latent: %s, cycle %0d", describe(history[i]), history[i].cycle);
      end
    end
    $display(
        "upset result: requested %0d injected %0d skipped %0d detected %0d masked %0d latent %0d failed %0d unattributed %0d",
        upsets_requested, history.size(), skipped, count[OUTCOME_DETECTED], count[OUTCOME_MASKED],
        count[OUTCOME_LATENT], count[OUTCOME_FAILED], unattributed_failures);
  endfunction

  function automatic logic recovery_error(err_t err);
    if (err.valid !== 1'b1) return 1'b0;
    case (err.kind)
      ERR_MAP_SPECULATIVE, ERR_FREELIST, ERR_ALLOCATION, ERR_ROB_PARITY, ERR_RETIRE_PC,
          ERR_IQ_PARITY, ERR_DIVERGENCE, ERR_WATCHDOG:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [XLEN-1:0] restart_block(int unsigned thread);
    logic [XLEN-1:0] pc;
    int unsigned hart;

    // Both copies of a redundant pair restart at hart 0's pc
    hart = bsm_ref_pkg::sb.redundant ? 0 : thread;
    pc   = bsm_ref_pkg::sb.model.pc[hart];
    return {pc[XLEN-1:$clog2(FETCH_BYTES)], {$clog2(FETCH_BYTES) {1'b0}}};
  endfunction

  // Count cycles and watch events, mismatches, the fatal outputs and progress.
  // The injector is bound in every run and watches only when asked to inject.
  always @(posedge clk_i) begin
    int unsigned errors;
    if (rst_ni === 1'b1 && upsets_requested != 0) begin
      cycle++;

      if (fault_event_valid_i === 1'b1)
        events.push_back('{cycle: cycle, class_seen: fault_event_class_i});
      foreach (history[i]) watch_upset(i);

      if (bsm_ref_pkg::sb != null) begin
        errors = bsm_ref_pkg::sb.errors();
        if (errors > last_sb_errors) fail_upset("scoreboard mismatch");
        last_sb_errors = errors;
      end

      if (fault_fatal_i === 1'b1 && !fatal_seen) begin
        fatal_seen  = 1'b1;
        fatal_cycle = cycle;
        if (open_upset >= 0 && committed_fatal(history[open_upset])) begin
          history[open_upset].outcome = OUTCOME_DETECTED;
          injection_stopped = 1'b1;
          $display("upset %0d detected by the fatal stop at cycle %0d, as expected", open_upset,
                   cycle);
        end else begin
          fail_upset("fatal fault");
        end
      end

      for (int t = 0; t < NUM_THREADS; t++) begin
        if (commit_trace_i[t][0].valid === 1'b1) last_retire_cycle = cycle;
      end
      // End the run once the core has stopped for good, instead of waiting
      // for the cycle limit of the testbench
      if (upsets_requested != 0 && fatal_seen && cycle - fatal_cycle > FATAL_DRAIN) begin
        print_summary();
        $fatal(1, "upset: the core stopped after a fatal fault");
      end
      if (upsets_requested != 0 && !fatal_seen && cycle - last_retire_cycle > HANG_CYCLES) begin
        fail_upset($sformatf("hang, no retirement in %0d cycles", HANG_CYCLES));
        print_summary();
        $fatal(1, "upset: the core stopped retiring");
      end
    end
  end

  // Measure each recovery flush from the detection to the restart fetch. A
  // detection that waits for a performed access counts from its response.
  always @(posedge clk_i) begin
    logic detected;
    logic recovery_flush;
    longint unsigned latency;
    if (rst_ni !== 1'b1) begin
      detect_pending  = 1'b0;
      recovery_active = 1'b0;
    end else if (upsets_requested != 0) begin
      detected = recovery_error(rename_err_i) || recovery_error(rob_err_i) ||
          recovery_error(lsu_err_i);
      for (int q = 0; q < NUM_IQS; q++) detected |= recovery_error(iq_err_i[q]);
      recovery_flush = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (flush_i[t].valid === 1'b1 && flush_i[t].kind == FLUSH_RECOVERY) recovery_flush = 1'b1;
      end

      // Detection
      if (detected && !detect_pending && !recovery_active) begin
        detect_pending = 1'b1;
        detect_cycle = cycle;
        bound_start_cycle = cycle;
      end
      if (detect_pending && performed_pending_i != '0) bound_start_cycle = cycle + 1;

      // Flush
      if (recovery_flush && !recovery_active) begin
        if (!detect_pending) begin
          detect_cycle = cycle;
          bound_start_cycle = cycle;
        end
        detect_pending = 1'b0;
        recovery_active = 1'b1;
        recovery_cycle = cycle;
        restart_seen = '0;
        first_restart_seen = 1'b0;
        recoveries++;
        if (cycle - bound_start_cycle > worst_flush) worst_flush = cycle - bound_start_cycle;
        if (verbose) begin
          $display("recovery flush at cycle %0d, detected at %0d", cycle, detect_cycle);
        end
      end

      // The flush leaves from a register, so fetch can send the restart request
      // in the cycle of the flush itself
      if (recovery_active && cycle >= recovery_cycle && ifetch_req_valid_i === 1'b1) begin
        if (verbose) begin
          $display("recovery fetch at cycle %0d: %h, restart blocks %h %h", cycle,
                   ifetch_req_addr_i, restart_block(0), restart_block(1));
        end
        // Restart fetch of each thread
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (!restart_seen[t] && ifetch_req_id_i[IFETCH_ID_W-1] == t[0] &&
              ifetch_req_addr_i == restart_block(t)) begin
            restart_seen[t] = 1'b1;
            latency = cycle - bound_start_cycle;
            if (latency > worst_thread_restart) worst_thread_restart = latency;
            if (!first_restart_seen) begin
              first_restart_seen = 1'b1;
              if (latency > worst_first_restart) worst_first_restart = latency;
            end

            // The bound holds for the restart of every thread
            if (latency > 64'(REPLAY_BOUND)) begin
              bound_violations++;
              $error(
                  "recovery bound: restart fetch of thread %0d at %h %0d cycles after the detection at cycle %0d, bound %0d",
                  t, ifetch_req_addr_i, latency, detect_cycle, REPLAY_BOUND);
            end else if (verbose) begin
              $display("recovery restart of thread %0d at %h after %0d cycles", t,
                       ifetch_req_addr_i, latency);
            end
          end
        end
        if (restart_seen == '1) recovery_active = 1'b0;
      end

      if (recovery_active && !fatal_seen && cycle - recovery_cycle > RESTART_WAIT) begin
        recovery_active = 1'b0;
        restarts_missing++;
        $error(
            "recovery bound: no restart fetch at the architectural pc of every thread within %0d cycles of the flush at cycle %0d (seen %b)",
            RESTART_WAIT, recovery_cycle, restart_seen);
      end
      if (detect_pending && !fatal_seen && cycle - detect_cycle > RESTART_WAIT) begin
        detect_pending = 1'b0;
        $error("recovery bound: no recovery flush within %0d cycles of the detection at cycle %0d",
               RESTART_WAIT, detect_cycle);
      end
    end
  end

  // Settings and the injection sequence
  initial begin
    string targets;
    longint unsigned seed;
    target_e target;
    upset_t chosen;
    longint unsigned tries;
    logic found;

    upsets_requested = 0;
    void'($value$plusargs("UPSETS=%d", upsets_requested));
    seed = 1;
    void'($value$plusargs("UPSET_SEED=%d", seed));
    gap = DEFAULT_GAP;
    void'($value$plusargs("UPSET_GAP=%d", gap));
    start_cycle = DEFAULT_START;
    void'($value$plusargs("UPSET_START=%d", start_cycle));
    burst = 1;
    void'($value$plusargs("UPSET_BITS=%d", burst));
    both_copies = $test$plusargs("UPSET_BOTH_COPIES");
    speculative_only = $test$plusargs("UPSET_SPECULATIVE_MAP");
    committed_only = $test$plusargs("UPSET_COMMITTED_MAP");
    map_entry = 0;
    void'($value$plusargs("UPSET_MAP_ENTRY=%d", map_entry));
    targets = "map,freelist,rob,iq";
    void'($value$plusargs("UPSET_TARGETS=%s", targets));
    enabled   = parse_targets(targets);
    verbose   = $test$plusargs("UPSET_VERBOSE");
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (seed * 64'hbf58_476d_1ce4_e5b9);
    if (rng_state == 0) rng_state = 1;

    cycle = 0;
    last_retire_cycle = 0;
    open_upset = -1;
    unattributed_failures = 0;
    skipped = 0;
    last_sb_errors = 0;
    fatal_seen = 1'b0;
    injection_stopped = 1'b0;
    summary_printed = 1'b0;
    detect_pending = 1'b0;
    recovery_active = 1'b0;
    recoveries = 0;
    bound_violations = 0;
    restarts_missing = 0;
    worst_first_restart = 0;
    worst_thread_restart = 0;
    worst_flush = 0;

    if (upsets_requested != 0) begin
      if (enabled == '0) $fatal(1, "upset: no target enabled");
      $display(
          "upset: %0d upsets, %0d bits each, seed %0d, targets %s, gap %0d cycles, start at cycle %0d",
          upsets_requested, burst, seed, targets, gap, start_cycle);
      wait (rst_ni === 1'b1 && cycle >= start_cycle);

      for (int n = 0; n < upsets_requested && !injection_stopped; n++) begin
        // Wait until no recovery is running
        tries = 0;
        while ((recovery_active || detect_pending) && tries < RECOVERY_WAIT) begin
          @(posedge clk_i);
          tries++;
        end

        // Pick a target, then wait for a valid location in it. A target that
        // stays empty, such as the issue queues of two idle threads, is
        // replaced by another draw.
        found = 1'b0;
        for (int draw = 0; draw < TARGET_DRAWS && !found && !injection_stopped; draw++) begin
          target = choose_target();
          tries  = 0;
          do begin
            @(negedge clk_i);
            found = choose_location(target, chosen);
            tries++;
          end while (!found && tries < PICK_TRIES && !injection_stopped);
        end
        if (injection_stopped) break;
        if (!found) begin
          $display("upset: no valid location at cycle %0d, skipped", cycle);
          skipped++;
          continue;
        end

        // Flip and check that the flip took
        chosen.cycle = cycle;
        chosen.outcome = OUTCOME_OPEN;
        chosen.reason = "";
        chosen.changed = 1'b0;
        chosen.late = 1'b0;
        chosen.corrupted = stored_word(chosen);
        chosen.corrupted ^= upset_mask(chosen);
        flip(chosen);
        #1;
        if (stored_word(chosen) !== chosen.corrupted) begin
          $error("upset: the flip did not take: %s", describe(chosen));
        end
        history.push_back(chosen);
        open_upset = history.size() - 1;
        $display("upset %0d at cycle %0d: %s", open_upset, cycle, describe(chosen));
        if (committed_fatal(chosen)) force_rebuild(chosen);

        // Hold the window for the gap and for any recovery in it
        repeat (int'(gap)) @(posedge clk_i);
        while (history[open_upset].changed &&
               cycle <= history[open_upset].changed_cycle + EVENT_SLACK) begin
          @(posedge clk_i);
        end
        tries = 0;
        while ((recovery_active || detect_pending) && tries < RECOVERY_WAIT) begin
          @(posedge clk_i);
          tries++;
        end
        close_upset();
      end
      if (!injection_stopped) $display("upset: injection done at cycle %0d", cycle);
    end
  end

  final print_summary();

  // Upsets of the reorder-buffer entry of an AMO whose request was accepted
  // and whose response has not come (+UPSET_KEPT_AMO=cycles after the
  // acceptance). In redundant mode the copies take turns.
  int unsigned kept_delay;
  int unsigned kept_flips;
  int unsigned kept_answered;
  int unsigned kept_not_found;

  // One retirement field per AMO in turn: freed mapping, physical
  // destination, destination and pc
  function automatic logic [ROB_ENTRY_W-1:0] kept_mask(int unsigned round);
    bsm_rob_pkg::rob_entry_t mask;
    mask = '0;
    case (round % 4)
      0: mask.info.retire.old_prd[0] = 1'b1;
      1: mask.info.retire.prd[0] = 1'b1;
      2: mask.info.retire.rd[0] = 1'b1;
      default: mask.info.retire.pc[2] = 1'b1;
    endcase
    return mask;
  endfunction

  // Entry of an outstanding access in a thread's partition, or -1
  function automatic int kept_entry(logic thread, logic [XLEN-1:0] pc);
    int unsigned base;
    int unsigned share;
    bsm_rob_pkg::rob_entry_t entry;
    base  = thread_base(bsm_core.cfg, thread, ROB_ENTRIES);
    share = thread_share(bsm_core.cfg, thread, ROB_ENTRIES);
    for (int e = base; e < base + share; e++) begin
      entry = rob_entry[e];
      if (rob_valid[e] && entry.info.retire.pc == pc && entry.info.retire.head_only) return e;
    end
    return -1;
  endfunction

  initial begin
    logic [DMEM_ID_W-1:0] id;
    logic thread;
    logic answered;
    logic [XLEN-1:0] pc;
    int entry;
    kept_flips = 0;
    kept_answered = 0;
    kept_not_found = 0;
    if ($value$plusargs("UPSET_KEPT_AMO=%d", kept_delay)) begin
      $display("upset: reorder-buffer entry of each AMO %0d cycles after its acceptance",
               kept_delay);
      forever begin
        @(negedge clk_i);
        if (rst_ni === 1'b1 && bsm_core.dmem_req_valid_o === 1'b1 &&
            bsm_core.dmem_req_ready_i === 1'b1 && bsm_core.dmem_req_op_o == DOP_AMO) begin
          id = bsm_core.dmem_req_id_o;
          thread = bsm_core.mode_redundant_o === 1'b1 ? 1'(kept_flips % 2) :
              bsm_core.dmem_req_hart_o;
          pc = bsm_ref_pkg::sb.model.pc[bsm_ref_pkg::sb.redundant ? 0 : int'(thread)];
          answered = 1'b0;
          repeat (kept_delay) begin
            @(posedge clk_i);
            if (bsm_core.dmem_rsp_valid_i === 1'b1 && bsm_core.dmem_rsp_id_i == id) begin
              answered = 1'b1;
            end
          end
          @(negedge clk_i);
          entry = kept_entry(thread, pc);
          if (answered) begin
            kept_answered++;
            $display("upset: AMO at %h answered within %0d cycles, not flipped", pc, kept_delay);
          end else if (entry < 0) begin
            kept_not_found++;
            $display("CHECK FAILED: upset: no entry of thread %0d holds the outstanding AMO at %h",
                     thread, pc);
          end else begin
            flip_index = entry;
            flip_mask  = WORD_W'(kept_mask(kept_flips));
            $display("upset: reorder-buffer entry %0d of thread %0d (AMO at %h) flipped, mask %h",
                     entry, thread, pc, flip_mask);
            kept_flips++;
            ->rob_flip;
          end
        end
      end
    end
  end

  // Count the failed checks of the entry upsets
  function automatic int unsigned kept_report();
    if (!$test$plusargs("UPSET_KEPT_AMO=")) return 0;
    $display("upset: %0d AMO entries flipped, %0d answered first, %0d not found", kept_flips,
             kept_answered, kept_not_found);
    if (kept_flips == 0) begin
      $display("CHECK FAILED: upset: no entry of an outstanding AMO was flipped");
      return kept_not_found + 1;
    end
    return kept_not_found;
  endfunction

  // Upsets of the SECDED copy that the reorder buffer keeps of a performed
  // AMO's retirement fields (+UPSET_KEPT_COPY=cycles after the acceptance).
  // +UPSET_KEPT_BITS gives the bits flipped in the codeword, 1 or 2, and
  // +UPSET_KEPT_SKIP the kept AMOs left alone first. Only an AMO that a
  // recovery flush has kept, and whose response has not come, is flipped.
  localparam int unsigned KEEP_DATA_W = $bits(bsm_rob_pkg::rob_keep_t);
  localparam longint unsigned CORRECTED_DELAY = 2;
  localparam longint unsigned COPY_WAIT = 2000;

  // Hamming check bits for the kept fields, plus the overall parity bit
  function automatic int unsigned keep_code_width();
    int unsigned check;
    check = 0;
    while ((1 << check) < KEEP_DATA_W + check + 1) check++;
    return KEEP_DATA_W + check + 1;
  endfunction

  localparam int unsigned KEEP_CODE_W = keep_code_width();

  logic copy_enabled;
  int unsigned copy_delay;
  int unsigned copy_bits;
  int unsigned copy_skip;
  longint unsigned copy_cycle;
  int unsigned copy_kept;
  int unsigned copy_flips;
  int unsigned copy_retired;
  int unsigned copy_corrected;
  int unsigned copy_stops;
  int unsigned copy_failures;
  int unsigned copy_reads;
  logic copy_read_due;
  logic copy_thread_known;
  logic copy_thread;
  logic [NUM_THREADS-1:0][KEEP_CODE_W-1:0] keep_value;
  logic keep_thread;
  logic [KEEP_CODE_W-1:0] keep_mask;

  // Flip a thread's codeword, which keeps the value until the next head is copied
  always @(keep_flip) begin
    keep_value = u_rob.u_keep.code_q;
    keep_value[keep_thread] ^= keep_mask;
    force u_rob.u_keep.code_q = keep_value;
    @(flip_release) release u_rob.u_keep.code_q;
  end

  function automatic void copy_failed(string message);
    copy_failures++;
    $display("CHECK FAILED: upset kept copy %0d: %s", copy_cycle, message);
  endfunction

  // Spread the flipped bits over the codeword, check bits included
  function automatic logic [KEEP_CODE_W-1:0] copy_mask(int unsigned round, int unsigned bits);
    logic [KEEP_CODE_W-1:0] mask;
    int unsigned first;
    first = (round * 37 + 11) % KEEP_CODE_W;
    mask = '0;
    mask[first] = 1'b1;
    if (bits > 1) mask[(first + 1 + (round * 53) % (KEEP_CODE_W - 1)) % KEEP_CODE_W] = 1'b1;
    return mask;
  endfunction

  always @(posedge clk_i) begin
    if (copy_enabled && rst_ni === 1'b1) copy_cycle++;
  end

  initial begin
    logic [DMEM_ID_W-1:0] id;
    logic thread;
    logic kept;
    logic answered;
    logic retired;
    logic corrected;
    logic [XLEN-1:0] pc;
    logic [KEEP_CODE_W-1:0] mask;
    longint unsigned response_cycle;
    longint unsigned waited;
    copy_cycle = 0;
    copy_kept = 0;
    copy_flips = 0;
    copy_retired = 0;
    copy_corrected = 0;
    copy_stops = 0;
    copy_failures = 0;
    copy_reads = 0;
    copy_read_due = 1'b0;
    copy_thread_known = 1'b0;
    copy_bits = 1;
    copy_skip = 0;
    copy_enabled = $value$plusargs("UPSET_KEPT_COPY=%d", copy_delay);
    void'($value$plusargs("UPSET_KEPT_BITS=%d", copy_bits));
    void'($value$plusargs("UPSET_KEPT_SKIP=%d", copy_skip));
    if (copy_enabled) begin
      $display("upset: %0d bits of the kept copy of each kept AMO %0d cycles after %s",
               copy_bits, copy_delay, $sformatf("its acceptance, %0d left alone first", copy_skip));
      if ($bits(u_rob.u_keep.code_q) != NUM_THREADS * KEEP_CODE_W) begin
        copy_failed($sformatf("the kept copy has %0d bits, %0d expected for %0d-bit fields",
                              $bits(u_rob.u_keep.code_q), NUM_THREADS * KEEP_CODE_W, KEEP_DATA_W));
      end else if (copy_bits < 1 || copy_bits > 2) begin
        copy_failed($sformatf("+UPSET_KEPT_BITS=%0d, 1 or 2 expected", copy_bits));
      end else begin
        forever begin
          @(negedge clk_i);
          if (rst_ni !== 1'b1 || bsm_core.dmem_req_valid_o !== 1'b1 ||
              bsm_core.dmem_req_ready_i !== 1'b1 || bsm_core.dmem_req_op_o != DOP_AMO) begin
            continue;
          end

          // Wait for the recovery flush that keeps the AMO
          id = bsm_core.dmem_req_id_o;
          if (bsm_core.mode_redundant_o !== 1'b1) thread = bsm_core.dmem_req_hart_o;
          else thread = copy_bits == 1 ? 1'(copy_flips % 2) : 1'b0;
          pc = bsm_ref_pkg::sb.model.pc[bsm_ref_pkg::sb.redundant ? 0 : int'(thread)];
          kept = 1'b0;
          answered = 1'b0;
          repeat (copy_delay) begin
            @(posedge clk_i);
            if (bsm_core.dmem_rsp_valid_i === 1'b1 && bsm_core.dmem_rsp_id_i == id) begin
              answered = 1'b1;
            end
            if (flush_i[thread].valid === 1'b1 && flush_i[thread].kind == FLUSH_RECOVERY &&
                bsm_core.flush_keep != '0) begin
              kept = 1'b1;
            end
          end
          @(negedge clk_i);
          if (!kept || answered) begin
            $display("upset: AMO at %h %s within %0d cycles, copy not flipped", pc,
                     answered ? "answered" : "not kept", copy_delay);
            continue;
          end
          copy_kept++;
          if (copy_kept <= copy_skip) begin
            $display("upset: kept AMO at %h left alone", pc);
            continue;
          end

          // Flip the thread's codeword
          mask = copy_mask(copy_flips, copy_bits);
          keep_thread = thread;
          keep_mask = mask;
          ->keep_flip;
          #1;
          copy_flips++;
          $display("upset kept copy %0d: thread %0d, AMO at %h, mask %h", copy_cycle, thread, pc,
                   mask);
          if (copy_bits == 2) begin
            bsm_mode_model_pkg::model.expect_fatal(ERR_MAP_COMMITTED, int'(thread));
            bsm_mode_model_pkg::model.fatal_pc_known = 1'b1;
            bsm_mode_model_pkg::model.fatal_pc = pc;
            copy_thread = thread;
            copy_thread_known = 1'b1;
          end else begin
            copy_thread = thread;
            copy_thread_known = bsm_core.mode_redundant_o !== 1'b1;
          end

          // Follow the access to its retirement or to the fatal stop
          retired = 1'b0;
          response_cycle = 0;
          waited = 0;
          while (waited < COPY_WAIT) begin
            @(posedge clk_i);
            waited++;
            if (bsm_core.dmem_rsp_valid_i === 1'b1 && bsm_core.dmem_rsp_id_i == id) begin
              response_cycle = copy_cycle;
            end
            if (commit_trace_i[thread][0].valid === 1'b1 &&
                commit_trace_i[thread][0].pc == pc) begin
              retired = 1'b1;
              break;
            end
            if (fault_fatal_i === 1'b1) break;
            if (fault_event_valid_i === 1'b1 && fault_event_class_i == EVENT_CORRECTED) begin
              copy_failed($sformatf("corrected event before the AMO at %h retired", pc));
            end
          end

          if (copy_bits == 1) begin
            if (!retired) begin
              copy_failed($sformatf("AMO at %h did not retire from its corrected copy%s", pc,
                                    fault_fatal_i === 1'b1 ? ", fatal stop" : ""));
              continue;
            end
            copy_retired++;
            $display("upset kept copy %0d: AMO at %h retired, response at cycle %0d", copy_cycle,
                     pc, response_cycle);

            // Take the first event after the retirement. The interface gives two
            // cycles from the detection, which may be the compare read or the
            // retirement itself.
            copy_read_due = 1'b1;
            corrected = 1'b0;
            for (longint unsigned after = 1; after <= CORRECTED_DELAY; after++) begin
              @(posedge clk_i);
              if (fault_event_valid_i === 1'b1) begin
                if (fault_event_class_i == EVENT_CORRECTED) begin
                  corrected = 1'b1;
                  copy_corrected++;
                  $display("upset kept copy %0d: corrected event %0d cycles after the retirement",
                           copy_cycle, after);
                end else begin
                  copy_failed($sformatf("event %s %0d cycles after the retirement",
                                        fault_event_class_i.name(), after));
                end
                break;
              end
            end
            if (!corrected) begin
              copy_failed($sformatf("no corrected event within %0d cycles of the AMO at %h",
                                    CORRECTED_DELAY, pc));
            end
          end else begin
            // The stop may come before the response, because nothing says when the
            // copy is checked
            if (retired) begin
              copy_failed($sformatf("AMO at %h retired from an uncorrectable copy", pc));
            end else if (fault_fatal_i !== 1'b1) begin
              copy_failed($sformatf("no fatal stop within %0d cycles of the flip", COPY_WAIT));
            end else begin
              copy_stops++;
              $display("upset kept copy %0d: fatal stop %0d cycles after the flip, %s", copy_cycle,
                       waited, response_cycle == 0 ? "before the response" : $sformatf(
                       "%0d cycles after the response", copy_cycle - response_cycle));
            end
            break;
          end
        end
      end
    end
  end

  // Error registers read after an event. The read after a corrected copy
  // must show a corrected map error, of the access's thread in split mode.
  function automatic void copy_registers(logic [APB_DATA_W-1:0] err_status,
                                         logic [APB_DATA_W-1:0] syndrome);
    if (!copy_enabled || !copy_read_due) return;
    copy_read_due = 1'b0;
    copy_reads++;
    if (!err_status[ERR_MAP_CORRECTED]) begin
      copy_failed($sformatf("ERR_STATUS %h after a corrected copy", err_status));
    end
    if (!syndrome[31] || syndrome[19:16] != 4'(ERR_MAP_CORRECTED) ||
        (copy_thread_known && syndrome[20] != copy_thread)) begin
      copy_failed($sformatf("ERR_SYNDROME %h after a corrected copy of thread %0d", syndrome,
                            copy_thread));
    end
  endfunction

  // Counts and the registers at the end of the run
  function automatic int unsigned copy_report(logic [APB_DATA_W-1:0] status,
                                              logic [APB_DATA_W-1:0] err_status,
                                              logic [APB_DATA_W-1:0] syndrome,
                                              logic [APB_DATA_W-1:0] cnt_corrected);
    if (!copy_enabled) return 0;
    $display("upset: %0d kept AMOs, %0d copies flipped, %0d retired, %0d corrected events",
             copy_kept, copy_flips, copy_retired, copy_corrected);
    $display("upset: %0d fatal stops, %0d register reads", copy_stops, copy_reads);
    $display("upset: STATUS %h ERR_STATUS %h ERR_SYNDROME %h CNT_CORRECTED %0d", status,
             err_status, syndrome, cnt_corrected);
    if (copy_flips == 0) copy_failed("no kept copy was flipped");
    if (copy_bits == 1) begin
      if (copy_reads != copy_flips) begin
        copy_failed($sformatf("%0d of %0d corrected reports read back", copy_reads, copy_flips));
      end
      if (cnt_corrected != APB_DATA_W'(copy_corrected)) begin
        copy_failed($sformatf("CNT_CORRECTED %0d for %0d corrected copies", cnt_corrected,
                              copy_corrected));
      end
    end else begin
      if (copy_stops != 1) copy_failed("the uncorrectable copy did not end in a fatal stop");
      if (!status[3]) copy_failed($sformatf("STATUS %h without the fatal bit", status));
      if (!err_status[ERR_MAP_COMMITTED]) begin
        copy_failed($sformatf("ERR_STATUS %h without a committed-map error", err_status));
      end
      if (!syndrome[31] || syndrome[19:16] != 4'(ERR_MAP_COMMITTED) ||
          syndrome[20] != copy_thread) begin
        copy_failed($sformatf("ERR_SYNDROME %h, a committed-map error of thread %0d expected",
                              syndrome, copy_thread));
      end
      if (copy_corrected != 0) copy_failed("corrected event for an uncorrectable copy");
    end
    return copy_failures;
  endfunction

endmodule
