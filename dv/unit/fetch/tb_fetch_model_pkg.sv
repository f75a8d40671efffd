// Front-end transaction model

package tb_fetch_model_pkg;
  import bsm_pkg::*;

  localparam logic [XLEN-1:0] BLOCK_MASK = ~XLEN'(FETCH_BYTES - 1);
  localparam int unsigned IDS = 1 << IFETCH_ID_W;
  localparam int unsigned LONGEST_ANSWER = 46;

  // Slots of one thread, from the identifier width of the port
  localparam bit DECOUPLED = IFETCH_SLOT_W == 3;
  localparam int unsigned SEQUENTIAL_SLOTS = DECOUPLED ? 4 : 2;
  localparam int unsigned RESTART_SLOT = DECOUPLED ? 4 : 2;
  localparam int unsigned RECOVERY_SLOT = DECOUPLED ? 5 : 3;
  localparam int unsigned SENT_SLOTS = DECOUPLED ? 6 : 4;
  localparam int unsigned SLOT_COUNT = 1 << IFETCH_SLOT_W;

  // Cycles from a flush broadcast to its restart request on the port, when
  // the request register is free and the other thread restarts too
  localparam int unsigned RESTART_CYCLES = 2;

  typedef struct {
    int unsigned            serial;
    int                     thread;
    logic [IFETCH_ID_W-1:0] id;
    logic [XLEN-1:0]        addr;
    longint                 sent;
    longint                 answered;
    bit                     error;
    bit                     dead;
    longint                 killed;
    bit                     restart;
    longint                 delivered;
    int                     instrs;
  } request_t;

  // Room seen by a request when it was accepted
  typedef struct {
    int unsigned serial;
    int          thread;
    longint      cycle;
    int          held;
    int unsigned ahead[$];
  } room_t;

  typedef struct {
    longint cycle;
    int     serial;
  } arrival_t;

  function automatic int id_thread(logic [IFETCH_ID_W-1:0] id);
    return int'(id[IFETCH_ID_W-1]);
  endfunction

  function automatic int id_slot(logic [IFETCH_ID_W-1:0] id);
    return int'(id[IFETCH_SLOT_W-1:0]);
  endfunction

  class front_end_model;
    string messages[$];
    int errors;

    // Requests by identifier, and every request by serial number
    int unsigned next_serial;
    bit outstanding[IDS];
    bit outstanding_start[IDS];
    bit outstanding_load[IDS];
    bit accepted_now;
    bit register_valid;
    logic [IFETCH_ID_W-1:0] register_id;
    logic [IFETCH_ID_W-1:0] accepted_id;
    int unsigned outstanding_serial[IDS];
    int unsigned last_user[int];
    request_t requests[int unsigned];

    // Requests of each thread since its last flush, oldest first
    int unsigned order[NUM_THREADS][$];

    // Delivery cycle and request of each queued instruction, oldest first
    arrival_t arrivals[NUM_THREADS][$];

    // Pop matching of each thread
    bit skip_allowed[NUM_THREADS];
    bit idle[NUM_THREADS];
    int unsigned last_matched[NUM_THREADS];
    bit head_started[NUM_THREADS];
    longint last_delivery[NUM_THREADS];

    // First request after a flush
    bit awaiting_first[NUM_THREADS];
    flush_kind_e first_kind[NUM_THREADS];
    logic [XLEN-1:0] first_block[NUM_THREADS];
    bit first_redirect[NUM_THREADS];
    longint first_flush_cycle[NUM_THREADS];
    bit restart_timed[NUM_THREADS];
    int restart_free[NUM_THREADS];
    bit check_restart_time;
    int restart_thread;

    // Held request of a stalled port
    bit held_valid;
    logic [IFETCH_ID_W-1:0] held_id;
    logic [XLEN-1:0] held_addr;
    longint held_since;
    bit held_flushed[NUM_THREADS];

    room_t rooms[$];

    // Figures for the cases
    int sent[NUM_THREADS];
    int restarts[NUM_THREADS];
    longint restart_worst;
    int restart_slot_uses[SLOT_COUNT];
    int answered_dead;
    int answered_out_of_order;
    int max_thread_outstanding[NUM_THREADS];
    int max_sequential[NUM_THREADS];
    int delivered_blocks[NUM_THREADS];
    int cut_blocks[NUM_THREADS];
    int silent_kills[NUM_THREADS];
    int both_delivered_cycles;
    int room_checked;
    int held_cycles;
    int held_killed_sent;
    request_t finished[$];
    longint cycle_now;

    function new();
      reset();
    endfunction

    function void fail(string message);
      errors++;
      messages.push_back(message);
    endfunction

    function void reset();
      next_serial = 0;
      requests.delete();
      last_user.delete();
      rooms.delete();
      held_valid = 0;
      for (int id = 0; id < IDS; id++) begin
        outstanding[id] = 0;
        outstanding_start[id] = 0;
        outstanding_load[id] = 0;
      end
      accepted_now   = 0;
      register_valid = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        order[t].delete();
        arrivals[t].delete();
        skip_allowed[t] = 1;
        head_started[t] = 0;
        last_delivery[t] = -1;
        awaiting_first[t] = 0;
        held_flushed[t] = 0;
        idle[t] = 0;
      end
    endfunction

    function void clear_figures();
      for (int t = 0; t < NUM_THREADS; t++) begin
        sent[t] = 0;
        restarts[t] = 0;
        max_thread_outstanding[t] = 0;
        max_sequential[t] = 0;
        delivered_blocks[t] = 0;
        cut_blocks[t] = 0;
        silent_kills[t] = 0;
      end
      for (int s = 0; s < SLOT_COUNT; s++) restart_slot_uses[s] = 0;
      restart_worst = 0;
      answered_dead = 0;
      answered_out_of_order = 0;
      both_delivered_cycles = 0;
      room_checked = 0;
      held_cycles = 0;
      held_killed_sent = 0;
      finished.delete();
    endfunction

    function int thread_outstanding(int t, bit sequential_only);
      int n;
      n = 0;
      for (int id = 0; id < IDS; id++) begin
        if (outstanding[id] && id_thread(
                IFETCH_ID_W'(id)
            ) == t && (!sequential_only || id_slot(
                IFETCH_ID_W'(id)
            ) < RESTART_SLOT))
          n++;
      end
      return n;
    endfunction

    // Sequential requests of a thread outstanding that were sent after a cycle
    function int sequential_since(int t, longint from);
      int n;
      n = 0;
      for (int id = 0; id < IDS; id++) begin
        if (outstanding[id] && id_thread(
                IFETCH_ID_W'(id)
            ) == t && id_slot(
                IFETCH_ID_W'(id)
            ) < RESTART_SLOT && requests[outstanding_serial[id]].sent > from)
          n++;
      end
      return n;
    endfunction

    function bit slot_busy(int t, int slot);
      return outstanding[{t[0], IFETCH_SLOT_W'(slot)}];
    endfunction

    // The request stage decides from registered slot bits: a request on the
    // port in cycle n was loaded in n-1 and saw the slots at the start of n-1,
    // with the slot of the request then in the register taken
    function void begin_cycle();
      outstanding_load = outstanding_start;
      if (accepted_now) outstanding_load[accepted_id] = 1;
      outstanding_start = outstanding;
      accepted_now = 0;
    endfunction

    // A slot is surely free at a load when its last request was answered
    // and then killed or delivered before that cycle. An answered live block
    // holds its slot until it is delivered, which the model learns only when
    // the block is popped, so a slot may also be free when this says no.
    function bit slot_free_at(int t, int slot, longint load_cycle);
      int id;
      request_t last;
      id = int'({t[0], IFETCH_SLOT_W'(slot)});
      if (outstanding_load[id]) return 0;
      if (!last_user.exists(id)) return 1;
      last = requests[last_user[id]];
      if (last.answered < 0 || last.answered >= load_cycle) return 0;
      if (last.dead) return last.killed >= 0 && last.killed < load_cycle;
      return last.delivered >= 0 && last.delivered <= load_cycle;
    endfunction

    // A restart loaded in the cycle of its flush sees the slot of the request
    // then in the register as taken, even when that request was loaded in the
    // cycle before and is accepted only in the flush cycle
    function bit restart_slot_free(int t, int slot, longint cycle);
      if (register_valid && register_id == {t[0], IFETCH_SLOT_W'(slot)}) return 0;
      return slot_free_at(t, slot, cycle);
    endfunction

    // Request in the port register in the current cycle, told before flushes
    function void note_register(bit valid, logic [IFETCH_ID_W-1:0] id);
      register_valid = valid;
      register_id = id;
    endfunction

    // Flush broadcast of one thread
    function void flush(longint cycle, int t, flush_kind_e kind, bit redirect,
                        logic [XLEN-1:0] target);
      for (int i = 0; i < order[t].size(); i++) begin
        requests[order[t][i]].dead   = 1;
        requests[order[t][i]].killed = cycle;
        if (requests[order[t][i]].answered >= 0 && requests[order[t][i]].delivered < 0)
          requests[order[t][i]].instrs = 0;
      end
      order[t].delete();
      arrivals[t].delete();
      skip_allowed[t] = 0;
      head_started[t] = 0;
      last_delivery[t] = -1;
      awaiting_first[t] = redirect;
      first_kind[t] = kind;
      first_block[t] = target & BLOCK_MASK;
      first_redirect[t] = redirect;
      first_flush_cycle[t] = cycle;
      idle[t] = !redirect;
      restart_free[t] = 0;
      restart_timed[t] = 0;
      if (redirect && kind == FLUSH_RECOVERY)
        restart_timed[t] = restart_slot_free(
            t, RESTART_SLOT, cycle
        ) || restart_slot_free(
            t, RECOVERY_SLOT, cycle
        );
      if (redirect && kind == FLUSH_THREAD) begin
        restart_timed[t] = restart_slot_free(t, RESTART_SLOT, cycle);
        for (int slot = 0; slot < SEQUENTIAL_SLOTS; slot++)
        if (restart_slot_free(t, slot, cycle)) restart_timed[t] = 1;
      end
      if (held_valid && id_thread(held_id) == t) held_flushed[t] = 1;
    endfunction

    // A stopped thread sends no restart
    function void stop(int t);
      restart_timed[t] = 0;
    endfunction

    // Restart requests wait only for the request register. Each cycle in
    // which the register is free to load is one chance, and the other
    // thread's restart may take one of them.
    function void time_restarts(longint cycle, bit register_free);
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!awaiting_first[t] || !restart_timed[t]) continue;

        // Give back the chance that a restart of the other thread took
        if (restart_thread >= 0 && restart_thread != t && restart_free[t] > 0) restart_free[t]--;
        if (restart_free[t] >= RESTART_CYCLES) begin
          if (check_restart_time)
            fail($sformatf(
                 "thread %0d restart request not on the port after %0d free cycles of the register since the %s",
                 t,
                 restart_free[t],
                 first_kind[t].name()
                 ));
          restart_timed[t] = 0;
        end else if (register_free) begin
          restart_free[t]++;
        end
      end
    endfunction

    // Identifier rules for the first request after a flush
    function void check_first(int t, int slot);
      int restart_first;
      int recovery;
      restart_first = RESTART_SLOT;
      recovery = RECOVERY_SLOT;
      if (first_kind[t] == FLUSH_BRANCH) begin
        if (slot >= RESTART_SLOT)
          fail($sformatf(
               "thread %0d first request after a branch kill took restart slot %0d", t, slot));
        return;
      end
      if (slot_free_at(t, restart_first, cycle_now - 1) && slot != restart_first)
        fail($sformatf(
             "thread %0d first request after a %s took slot %0d with slot %0d free",
             t,
             first_kind[t].name(),
             slot,
             restart_first
             ));
      if (first_kind[t] == FLUSH_RECOVERY && slot_busy(
              t, restart_first
          ) && slot_free_at(
              t, recovery, cycle_now - 1
          ) && slot != recovery)
        fail($sformatf(
             "thread %0d recovery restart took slot %0d with slot %0d free", t, slot, recovery));
      if (first_kind[t] != FLUSH_RECOVERY && slot == recovery)
        fail($sformatf("thread %0d restart of a %s took the recovery slot", t, first_kind[t].name()
             ));
    endfunction

    // Port outputs of one cycle, after every input has settled
    function void port(longint cycle, bit valid, bit ready, logic [IFETCH_ID_W-1:0] id,
                       logic [XLEN-1:0] addr, int held_instrs[NUM_THREADS], int pops[NUM_THREADS]);
      restart_thread = -1;
      port_body(cycle, valid, ready, id, addr, held_instrs, pops);
      time_restarts(cycle, !(valid && !ready));
    endfunction

    function void port_body(longint cycle, bit valid, bit ready, logic [IFETCH_ID_W-1:0] id,
                            logic [XLEN-1:0] addr, int held_instrs[NUM_THREADS],
                            int pops[NUM_THREADS]);
      int t;
      int slot;
      bit same_held;
      bit stale;
      cycle_now = cycle;
      t = id_thread(id);
      slot = id_slot(id);

      // Check the held request
      same_held = held_valid && valid && id == held_id && addr == held_addr;
      stale = same_held && held_flushed[t];
      if (held_valid && !same_held)
        fail($sformatf(
             "held request %h id %0d changed to valid %0b %h id %0d",
             held_addr,
             held_id,
             valid,
             addr,
             id
             ));
      if (stale && ready) held_killed_sent++;
      held_valid = 0;
      if (!valid) begin
        for (int i = 0; i < NUM_THREADS; i++) held_flushed[i] = 0;
        return;
      end
      if (!same_held && (slot >= RESTART_SLOT || (awaiting_first[t] && first_kind[t] != FLUSH_BRANCH)))
        restart_thread = t;

      // A request on the port in the cycle of a flush of its thread is dead,
      // because the register loads the redirect in that cycle
      if (awaiting_first[t] && cycle == first_flush_cycle[t]
          && (DECOUPLED || (addr & BLOCK_MASK) != first_block[t]))
        stale = 1;
      if (!stale && idle[t] && cycle > first_flush_cycle[t])
        fail($sformatf("thread %0d sent %h after a flush without a redirect", t, addr));
      if (!stale && idle[t] && cycle == first_flush_cycle[t]) stale = 1;

      // Check the first request after a flush
      if (awaiting_first[t] && !stale) begin
        if ((addr & BLOCK_MASK) != first_block[t]) begin
          fail($sformatf(
               "thread %0d first request after a %s is %h, expected %h",
               t,
               first_kind[t].name(),
               addr,
               first_block[t]
               ));
          stale = 1;
        end else if (!same_held || !held_flushed[t]) begin
          check_first(t, slot);
          restarts[t]++;
          if (cycle - first_flush_cycle[t] > restart_worst)
            restart_worst = cycle - first_flush_cycle[t];
          if (first_kind[t] != FLUSH_BRANCH) restart_slot_uses[slot]++;
          awaiting_first[t] = 0;
        end
      end

      if (!ready) begin
        held_valid = 1;
        held_id = id;
        held_addr = addr;
        if (!same_held) held_since = cycle;
        held_cycles++;
        if (!stale) for (int i = 0; i < NUM_THREADS; i++) held_flushed[i] = 0;
        else held_flushed[t] = 1;
        return;
      end
      for (int i = 0; i < NUM_THREADS; i++) held_flushed[i] = 0;
      accept(cycle, id, addr, stale, held_instrs, pops);
    endfunction

    function void accept(longint cycle, logic [IFETCH_ID_W-1:0] id, logic [XLEN-1:0] addr,
                         bit stale, int held_instrs[NUM_THREADS], int pops[NUM_THREADS]);
      request_t request;
      room_t room;
      int t;
      int slot;
      t = id_thread(id);
      slot = id_slot(id);
      if (addr[3:0] != 0) fail($sformatf("unaligned fetch address %h", addr));
      if (slot >= SENT_SLOTS) fail($sformatf("identifier %0d names no slot", id));
      if (outstanding[id]) fail($sformatf("identifier %0d sent while outstanding", id));

      request = '{
          serial: next_serial,
          thread: t,
          id: id,
          addr: addr,
          sent: cycle,
          answered: -1,
          error: 0,
          dead: stale,
          killed: stale ? cycle : -1,
          restart: slot >= RESTART_SLOT,
          delivered: -1,
          instrs: stale ? 0 : -1
      };
      last_user[id] = next_serial;
      requests[next_serial] = request;
      outstanding[id] = 1;
      accepted_now = 1;
      accepted_id = id;
      outstanding_serial[id] = next_serial;

      if (!stale) begin
        // Keep the room snapshot for the check once its requests are known
        room.serial = next_serial;
        room.thread = t;
        room.cycle  = cycle;
        room.held   = held_instrs[t] - pops[t];
        for (int i = 0; i < order[t].size(); i++) room.ahead.push_back(order[t][i]);
        rooms.push_back(room);
        order[t].push_back(next_serial);
      end
      next_serial++;
      sent[t]++;
      if (thread_outstanding(t, 0) > max_thread_outstanding[t])
        max_thread_outstanding[t] = thread_outstanding(t, 0);
      if (thread_outstanding(t, 1) > max_sequential[t])
        max_sequential[t] = thread_outstanding(t, 1);
      if (thread_outstanding(t, 1) > SEQUENTIAL_SLOTS)
        fail($sformatf(
             "%0d sequential requests of thread %0d outstanding", thread_outstanding(t, 1), t));
    endfunction

    // Response driven by the fetch memory model
    function void answer(longint cycle, logic [IFETCH_ID_W-1:0] id, bit error);
      int unsigned serial;
      if (!outstanding[id]) begin
        fail($sformatf("response for identifier %0d, which is not outstanding", id));
        return;
      end
      serial = outstanding_serial[id];
      outstanding[id] = 0;
      requests[serial].answered = cycle;
      requests[serial].error = error;
      if (requests[serial].dead) begin
        answered_dead++;
        requests[serial].instrs = 0;
      end
      for (int i = 0; i < IDS; i++) begin
        if (outstanding[i] && id_thread(
                IFETCH_ID_W'(i)
            ) == requests[serial].thread &&
                requests[outstanding_serial[i]].sent < requests[serial].sent) begin
          answered_out_of_order++;
          break;
        end
      end
    endfunction

    // Instructions written into a thread's queue at the last clock edge
    function void queue(longint cycle, int t, int delivered);
      if (delivered < 0) begin
        fail($sformatf("thread %0d queue lost %0d instructions", t, -delivered));
        return;
      end
      if (delivered > FETCH_INSTRS)
        fail($sformatf("thread %0d took %0d instructions in one cycle", t, delivered));
      for (int i = 0; i < delivered; i++) arrivals[t].push_back('{cycle: cycle, serial: -1});
    endfunction

    // Match a popped entry to the oldest live request of its thread
    function void pop(int t, fq_entry_t entry);
      logic [XLEN-1:0] block;
      arrival_t arrival;
      int unsigned serial;
      bit block_end;
      block = entry.pc & BLOCK_MASK;
      if (arrivals[t].size() == 0) begin
        fail($sformatf("thread %0d popped %h, which never arrived", t, entry.pc));
        arrival = '{cycle: cycle_now, serial: -1};
      end else begin
        arrival = arrivals[t].pop_front();
      end

      // A block whose entries stop short of a taken exit and of its last slot
      // was cut by a predecode redirect that found no transfer there. The
      // rest comes from the redirect request, and the requests in between
      // were killed.
      if (head_started[t] && arrival.cycle != requests[order[t][0]].delivered) begin
        finished.push_back(requests[order[t][0]]);
        void'(order[t].pop_front());
        head_started[t] = 0;
        skip_allowed[t] = 1;
        cut_blocks[t]++;
      end

      // Skip requests that a redirect killed. A predecode correction at the
      // end of a block kills the requests behind it without a visible mark,
      // so every skip is allowed here, and the path check of the testbench
      // catches a block that was lost.
      while (order[t].size() > 0 && requests[order[t][0]].addr != block) begin
        if (!skip_allowed[t]) silent_kills[t]++;
        kill_head(t);
      end
      if (order[t].size() == 0) begin
        fail($sformatf("thread %0d popped %h with no request for its block", t, entry.pc));
        return;
      end

      // A killed request and the one that replaced it can name one block.
      // Take the oldest of them that was answered before the block arrived.
      if (!head_started[t]) begin
        int pick;
        pick = -1;
        for (int i = 0; i < order[t].size() && pick < 0; i++) begin
          if (requests[order[t][i]].addr == block && requests[order[t][i]].answered >= 0
              && requests[order[t][i]].answered < arrival.cycle)
            pick = i;
        end
        for (int i = 0; i < pick; i++) kill_head(t);
      end

      serial = order[t][0];

      // Check the delivery of a block
      if (!head_started[t]) begin
        if (requests[serial].answered < 0 || requests[serial].answered >= arrival.cycle)
          fail($sformatf(
               "thread %0d block %h delivered in cycle %0d, answered in %0d",
               t,
               block,
               arrival.cycle,
               requests[serial].answered
               ));
        if (arrival.cycle <= last_delivery[t])
          fail($sformatf(
               "thread %0d block %h delivered in cycle %0d with the block before it",
               t,
               block,
               arrival.cycle
               ));
        requests[serial].delivered = arrival.cycle;
        requests[serial].instrs = 0;
        last_delivery[t] = arrival.cycle;
        head_started[t] = 1;
        delivered_blocks[t]++;
      end
      if (entry.fetch_error !== requests[serial].error)
        fail($sformatf(
             "thread %0d pc %h error %0b, response error %0b",
             t,
             entry.pc,
             entry.fetch_error,
             requests[serial].error
             ));
      requests[serial].instrs++;

      // Close the block at its last slot or its predicted exit
      block_end = entry.pred_taken || (entry.pc[3:2] == 2'(FETCH_INSTRS - 1));
      if (block_end) begin
        finished.push_back(requests[serial]);
        void'(order[t].pop_front());
        head_started[t] = 0;

        // A block sent on the guess that this one falls through is killed when it exits taken
        skip_allowed[t] = entry.pred_taken;
      end else begin
        skip_allowed[t] = 0;
      end
    endfunction

    function void kill_head(int t);
      requests[order[t][0]].dead   = 1;
      requests[order[t][0]].killed = cycle_now;
      if (requests[order[t][0]].answered >= 0) requests[order[t][0]].instrs = 0;
      void'(order[t].pop_front());
      head_started[t] = 0;
    endfunction

    // Count cycles in which both threads took a block
    function void deliveries(int delivered[NUM_THREADS]);
      if (delivered[0] > 0 && delivered[1] > 0) both_delivered_cycles++;
    endfunction

    // Check the room of every request once the blocks ahead of it are known.
    // Only blocks that reached the queue after the request count, and a
    // killed block counts nothing, so the check never asks for more than
    // the rule does.
    function void check_rooms(bit final_pass);
      while (rooms.size() > 0) begin
        int ahead;
        bit known;
        room_t room;
        room  = rooms[0];
        known = 1;
        ahead = 0;
        foreach (room.ahead[i]) begin
          request_t older;
          older = requests[room.ahead[i]];
          if (older.delivered >= 0 && older.delivered <= room.cycle) continue;
          if (older.dead && older.delivered < 0) continue;
          if (older.delivered < 0 || order_holds(room.ahead[i])) known = 0;
          else ahead += older.instrs;
        end
        if (!known && !final_pass) return;
        if (known && room.held + ahead > FQ_DEPTH - FETCH_INSTRS) begin
          fail($sformatf(
               "thread %0d request %h sent in cycle %0d with %0d queued and %0d on the way",
               room.thread,
               requests[room.serial].addr,
               room.cycle,
               room.held,
               ahead
               ));
        end
        if (known) room_checked++;
        void'(rooms.pop_front());
      end
    endfunction

    // A block still being popped has not given its whole count yet
    function bit order_holds(int unsigned serial);
      int t;
      t = requests[serial].thread;
      return order[t].size() > 0 && order[t][0] == serial;
    endfunction

    function void drop_rooms();
      rooms.delete();
    endfunction
  endclass

endpackage
