// Instruction fetch port model

module bsm_imem_model
  import bsm_pkg::*;
  import bsm_tb_mem_pkg::*;
#(
    parameter int unsigned LONGEST_ANSWER = 46
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  logic [        XLEN-1:0] req_addr_i,
    input  logic [ IFETCH_ID_W-1:0] req_id_i,
    output logic                    rsp_valid_o,
    output logic [ IFETCH_ID_W-1:0] rsp_id_o,
    output logic [FETCH_DATA_W-1:0] rsp_data_o,
    output logic                    rsp_error_o
);

  localparam int unsigned FETCH_IDS = 1 << IFETCH_ID_W;
  localparam int unsigned SEQUENTIAL_SLOTS = IFETCH_RESTART_SLOT;
  localparam int unsigned OFFSET_W = $clog2(FETCH_BYTES);

  typedef struct {
    logic [XLEN-1:0] addr;
    logic [IFETCH_ID_W-1:0] id;
    longint unsigned accepted;
    int thread;
    logic patch;
  } fetch_t;

  // Settings
  int unsigned miss_permille;
  int unsigned thread_miss_permille[NUM_THREADS];
  int unsigned backpressure_permille;
  int unsigned hit_latency;
  int unsigned miss_latency;
  int unsigned miss_spread;
  logic out_of_order;
  logic trace;

  // Outstanding requests, each held under the cycle of its response
  longint unsigned cycle;
  int unsigned seed;
  logic seeded;
  fetch_t scheduled[longint unsigned];
  longint unsigned last_scheduled;
  logic [FETCH_IDS-1:0] id_busy;
  int unsigned outstanding;
  int unsigned thread_outstanding[NUM_THREADS];
  int unsigned thread_sequential[NUM_THREADS];
  longint unsigned restart_answered[NUM_THREADS];
  int response_thread;
  logic held;
  logic [XLEN-1:0] held_addr;
  logic [IFETCH_ID_W-1:0] held_id;

  // Counts
  longint unsigned requests;
  longint unsigned misses;
  longint unsigned thread_requests[NUM_THREADS];
  longint unsigned thread_responses[NUM_THREADS];
  longint unsigned restart_requests[NUM_THREADS];
  longint unsigned recovery_requests[NUM_THREADS];
  longint unsigned overtakes;
  int unsigned peak_outstanding[NUM_THREADS];
  int unsigned peak_sequential[NUM_THREADS];
  longint unsigned sequential_full[NUM_THREADS];
  longint unsigned longest;
  int unsigned protocol_errors;
  int unsigned model_errors;

  // Patched word of one thread's answers, armed by the testbench
  logic patch_given;
  logic patch_once;
  logic patch_first;
  logic patch_claimed;
  logic patch_enabled;
  logic patch_ended;
  int patch_thread;
  logic [XLEN-1:0] patch_addr;
  logic [31:0] patch_word;
  longint unsigned patch_hits;

  // Read knobs
  initial begin
    miss_permille = 20;
    backpressure_permille = 0;
    hit_latency = 1;
    miss_latency = 30;
    miss_spread = 0;
    void'($value$plusargs("IMISS=%d", miss_permille));
    thread_miss_permille[0] = miss_permille;
    thread_miss_permille[1] = miss_permille;
    void'($value$plusargs("IMISS_T0=%d", thread_miss_permille[0]));
    void'($value$plusargs("IMISS_T1=%d", thread_miss_permille[1]));
    void'($value$plusargs("IBACKPRESSURE=%d", backpressure_permille));
    if (!$test$plusargs("IBACKPRESSURE=")) begin
      void'($value$plusargs("BACKPRESSURE=%d", backpressure_permille));
    end
    void'($value$plusargs("IHIT_LATENCY=%d", hit_latency));
    void'($value$plusargs("IMISS_LATENCY=%d", miss_latency));
    out_of_order = $test$plusargs("IFETCH_OOO") && !$test$plusargs("IFETCH_IN_ORDER");
    if (out_of_order) miss_spread = LONGEST_ANSWER - miss_latency;
    void'($value$plusargs("IMISS_SPREAD=%d", miss_spread));
    trace = $test$plusargs("IFETCH_TRACE");
    if (hit_latency < 1) hit_latency = 1;
    if (miss_latency < hit_latency) miss_latency = hit_latency;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    seeded = 1'b0;
    cycle = 0;
    last_scheduled = 0;
    requests = 0;
    misses = 0;
    overtakes = 0;
    longest = 0;
    protocol_errors = 0;
    model_errors = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_requests[t]   = 0;
      thread_responses[t]  = 0;
      restart_requests[t]  = 0;
      recovery_requests[t] = 0;
      restart_answered[t]  = 0;
      peak_outstanding[t]  = 0;
      peak_sequential[t]   = 0;
      sequential_full[t]   = 0;
    end

    read_patch();

    // Refuse settings that break the port's latency limit
    if (miss_latency + miss_spread > LONGEST_ANSWER) begin
      model_errors++;
      $error("imem: miss latency %0d to %0d cycles exceeds the port limit of %0d", miss_latency,
             miss_latency + miss_spread, LONGEST_ANSWER);
    end
    $display(
        "imem: %s responses, miss %0d and %0d permille, hit %0d, miss %0d to %0d cycles, %0d identifiers, %0d sequential slots per thread",
        out_of_order ? "out-of-order" : "in-order", thread_miss_permille[0],
        thread_miss_permille[1], hit_latency, miss_latency, miss_latency + miss_spread, FETCH_IDS,
        SEQUENTIAL_SLOTS);
  end

  // Read +IFETCH_PATCH=thread:address:word[:once|:first], address and word in
  // hex
  function automatic void read_patch();
    string text;
    string fields[$];
    int start;
    patch_given = 1'b0;
    patch_once = 1'b0;
    patch_first = 1'b0;
    patch_claimed = 1'b0;
    patch_enabled = 1'b0;
    patch_ended = 1'b0;
    patch_hits = 0;
    if (!$value$plusargs("IFETCH_PATCH=%s", text)) return;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ":") begin
        fields.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
    if (fields.size() < 3 || fields.size() > 4 ||
        fields.size() == 4 && fields[3] != "once" && fields[3] != "first") begin
      $fatal(1, "+IFETCH_PATCH=%s is not thread:address:word[:once|:first]", text);
    end
    patch_thread = fields[0].atoi();
    void'($sscanf(fields[1], "%h", patch_addr));
    void'($sscanf(fields[2], "%h", patch_word));
    patch_once = fields.size() == 4;
    patch_first = fields.size() == 4 && fields[3] == "first";
    patch_given = 1'b1;
    if (patch_thread >= NUM_THREADS || patch_addr[1:0] != 2'b00) begin
      $fatal(1, "+IFETCH_PATCH=%s names no thread or no instruction", text);
    end
    $display("imem: thread %0d answers at %h patched with %h, %s", patch_thread, patch_addr,
             patch_word, patch_first ? "at the first fetch of the block only" :
             patch_once ? "until a replay" : "every time");
  endfunction

  function automatic logic patched(int thread, logic [XLEN-1:0] addr);
    return patch_given && patch_enabled && !patch_ended && !patch_claimed &&
        thread == patch_thread && addr[XLEN-1:OFFSET_W] == patch_addr[XLEN-1:OFFSET_W];
  endfunction

  // Arm the patch, which the testbench does in redundant mode only
  function automatic void patch_enable(logic enable);
    patch_enabled = enable;
  endfunction

  // End a patch given once at the first replay after a patched answer
  function automatic void patch_replayed();
    if (patch_once && patch_hits != 0 && !patch_ended) begin
      patch_ended = 1'b1;
      $display("imem %0d: patch at %h ended by the replay", cycle, patch_addr);
    end
  endfunction

  function automatic logic fetch_error(logic [XLEN-1:0] addr);
    return !is_ram(addr) || !is_ram(addr + XLEN'(FETCH_BYTES - 1));
  endfunction

  function automatic int id_thread(logic [IFETCH_ID_W-1:0] id);
    return int'(id[IFETCH_ID_W-1]);
  endfunction

  function automatic int unsigned id_slot(logic [IFETCH_ID_W-1:0] id);
    return int'(id[IFETCH_SLOT_W-1:0]);
  endfunction

  function automatic logic [IFETCH_ID_W-1:0] make_id(int thread, int unsigned slot);
    return {thread[0], IFETCH_SLOT_W'(slot)};
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    $error("imem: %s at cycle %0d", message, cycle);
  endfunction

  // Check a request in the first cycle it is offered. The recovery slot
  // needs the restart slot outstanding in that cycle or answered in the one
  // before, because a core that loads its request register a cycle ahead of
  // the port chooses the slot then.
  function automatic void check_offer();
    int   thread;
    logic restart_busy;
    if ($isunknown(req_addr_i)) protocol_error("request address unknown");
    if (req_addr_i[OFFSET_W-1:0] != '0) begin
      protocol_error($sformatf("request address %h not %0d-byte aligned", req_addr_i, FETCH_BYTES));
    end
    if ($isunknown(req_id_i)) begin
      protocol_error("request identifier unknown");
      return;
    end
    if (id_slot(req_id_i) >= IFETCH_SLOTS) begin
      protocol_error($sformatf("request slot %0d does not exist", id_slot(req_id_i)));
    end
    thread = id_thread(req_id_i);
    restart_busy = id_busy[make_id(thread, IFETCH_RESTART_SLOT)] ||
        restart_answered[thread] != 0 && restart_answered[thread] + 1 == cycle;
    if (id_slot(req_id_i) == IFETCH_RECOVERY_SLOT && !restart_busy) begin
      protocol_error($sformatf(
                     "thread %0d takes recovery slot %0d while restart slot %0d is free",
                     thread,
                     IFETCH_RECOVERY_SLOT,
                     IFETCH_RESTART_SLOT
                     ));
    end
  endfunction

  // Check a request held on a stalled port
  function automatic void check_held();
    if (req_valid_i !== 1'b1) begin
      protocol_error($sformatf(
                     "request id %b addr %h withdrawn before acceptance", held_id, held_addr));
    end else if (req_addr_i !== held_addr || req_id_i !== held_id) begin
      protocol_error($sformatf(
                     "request id %b addr %h changed to id %b addr %h before acceptance",
                     held_id,
                     held_addr,
                     req_id_i,
                     req_addr_i
                     ));
    end
  endfunction

  // Check an accepted request against the limits
  function automatic void check_accept();
    int thread;
    if ($isunknown(req_id_i)) return;
    thread = id_thread(req_id_i);
    if (id_busy[req_id_i]) begin
      protocol_error($sformatf(
                     "identifier %b (thread %0d slot %0d) reused while outstanding",
                     req_id_i,
                     thread,
                     id_slot(
                         req_id_i
                     )
                     ));
    end
    if (outstanding >= IFETCH_MAX_OUTSTANDING) begin
      protocol_error($sformatf("more than %0d requests outstanding", IFETCH_MAX_OUTSTANDING));
    end
    if (thread_outstanding[thread] >= IFETCH_SLOTS) begin
      protocol_error($sformatf(
                     "thread %0d has more than %0d requests outstanding", thread, IFETCH_SLOTS));
    end
    if (id_slot(req_id_i) < SEQUENTIAL_SLOTS && thread_sequential[thread] >= SEQUENTIAL_SLOTS) begin
      protocol_error(
          $sformatf(
          "thread %0d has more than %0d sequential requests outstanding", thread, SEQUENTIAL_SLOTS
          ));
    end
  endfunction

  // Book the response cycle of a request. Out of order, a response takes the
  // first free cycle from its latency on, or the last free one before it, so
  // it never comes later than the limit and a hit overtakes older misses. In
  // order, it comes after the last booked response.
  function automatic longint unsigned book(int unsigned latency);
    longint unsigned at;
    if (!out_of_order) begin
      at = cycle + 64'(latency);
      if (at <= last_scheduled) at = last_scheduled + 1;
      if (at > cycle + 64'(LONGEST_ANSWER)) begin
        model_errors++;
        $error("imem: in-order response %0d cycles after acceptance, over the limit of %0d",
               at - cycle, LONGEST_ANSWER);
      end
      last_scheduled = at;
      return at;
    end
    for (longint unsigned l = 64'(latency); l <= 64'(LONGEST_ANSWER); l++) begin
      if (!scheduled.exists(cycle + l)) return cycle + l;
    end
    for (longint unsigned l = 64'(latency) - 1; l >= 1; l--) begin
      if (!scheduled.exists(cycle + l)) return cycle + l;
    end
    model_errors++;
    $error("imem: no free response cycle within %0d cycles", LONGEST_ANSWER);
    return cycle + 64'(LONGEST_ANSWER) + 64'(scheduled.size());
  endfunction

  // Accept requests and return responses. Ready is held high in reset, so a
  // request in the first cycle after reset is accepted at once.
  always @(posedge clk_i or negedge rst_ni) begin
    // Seed this process from +SEED, so that a run repeats in any simulator
    if (!seeded) begin
      process::self().srandom(seed * 2 + 1);
      seeded = 1'b1;
    end

    if (!rst_ni) begin
      scheduled.delete();
      last_scheduled = cycle;
      outstanding = 0;
      id_busy = '0;
      held = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        thread_outstanding[t] = 0;
        thread_sequential[t]  = 0;
      end
      req_ready_o <= 1'b1;
      rsp_valid_o <= 1'b0;
      rsp_id_o    <= '0;
      rsp_data_o  <= '0;
      rsp_error_o <= 1'b0;
    end else begin
      cycle++;

      // Check the offer of the cycle that ended
      if (held) check_held();
      else if (req_valid_i === 1'b1) check_offer();
      held = req_valid_i === 1'b1 && req_ready_o !== 1'b1;
      held_addr = req_addr_i;
      held_id = req_id_i;

      // Retire the response of the cycle that ended
      if (rsp_valid_o) begin
        int thread;
        thread = id_thread(rsp_id_o);
        outstanding--;
        id_busy[rsp_id_o] = 1'b0;
        thread_outstanding[thread]--;
        if (id_slot(rsp_id_o) < SEQUENTIAL_SLOTS) thread_sequential[thread]--;
        if (id_slot(rsp_id_o) == IFETCH_RESTART_SLOT) restart_answered[thread] = cycle;
        thread_responses[response_thread]++;
      end

      // Take a request
      if (req_valid_i === 1'b1 && req_ready_o) begin
        logic miss;
        logic patch;
        int thread;
        int unsigned latency;
        longint unsigned at;
        check_accept();
        thread = $isunknown(req_id_i) ? 0 : id_thread(req_id_i);
        miss = $urandom_range(999) < thread_miss_permille[thread];

        // Serve a patched block as a miss. Its answer to the restart then
        // comes well after the replay event, which ends a patch given once.
        // A patch given at the first fetch is claimed by this request, and
        // later requests for the block are answered as usual.
        patch = patched(thread, req_addr_i);
        if (patch) miss = 1'b1;
        if (patch && patch_first) begin
          patch_claimed = 1'b1;
          $display("imem %0d: thread %0d request id %b at %h takes the patch", cycle, thread,
                   req_id_i, req_addr_i);
        end
        latency = miss ? miss_latency + $urandom_range(miss_spread) : hit_latency;
        at = book(latency);
        scheduled[at] = '{
            addr: req_addr_i,
            id: req_id_i,
            accepted: cycle,
            thread: thread,
            patch: patch
        };
        requests++;
        if (miss) misses++;
        thread_requests[thread]++;
        if (!$isunknown(req_id_i)) begin
          if (id_slot(req_id_i) >= IFETCH_RESTART_SLOT) restart_requests[thread]++;
          if (id_slot(req_id_i) == IFETCH_RECOVERY_SLOT) recovery_requests[thread]++;
          id_busy[req_id_i] = 1'b1;
          if (id_slot(req_id_i) < SEQUENTIAL_SLOTS) thread_sequential[thread]++;
        end
        outstanding++;
        thread_outstanding[thread]++;

        // Count the requests that fill a thread's slots
        if (thread_outstanding[thread] > peak_outstanding[thread]) begin
          peak_outstanding[thread] = thread_outstanding[thread];
        end
        if (thread_sequential[thread] > peak_sequential[thread]) begin
          peak_sequential[thread] = thread_sequential[thread];
        end
        if (thread_sequential[thread] == SEQUENTIAL_SLOTS) sequential_full[thread]++;
        if (trace) begin
          $display("imem %0d: accept id %b addr %h %s due %0d", cycle, req_id_i, req_addr_i,
                   miss ? "miss" : "hit", at);
        end
      end

      // Drive the response booked for the next cycle
      if (scheduled.exists(cycle + 1)) begin
        fetch_t head;
        head = scheduled[cycle+1];
        scheduled.delete(cycle + 1);
        foreach (scheduled[at]) begin
          if (scheduled[at].accepted < head.accepted) begin
            overtakes++;
            break;
          end
        end
        if (cycle + 1 - head.accepted > longest) longest = cycle + 1 - head.accepted;
        response_thread = head.thread;
        rsp_valid_o <= 1'b1;
        rsp_id_o    <= head.id;
        rsp_error_o <= fetch_error(head.addr);
        if (fetch_error(head.addr)) begin
          rsp_data_o <= '0;
        end else if (patch_first ? head.patch : patched(head.thread, head.addr)) begin
          logic [FETCH_DATA_W-1:0] data;
          data = {read_dword(head.addr + 8), read_dword(head.addr)};
          data[32*patch_addr[OFFSET_W-1:2]+:32] = patch_word;
          rsp_data_o <= data;
          patch_hits++;
          $display("imem %0d: thread %0d answer id %b at %h patched with %h", cycle, head.thread,
                   head.id, patch_addr, patch_word);
        end else begin
          rsp_data_o <= {read_dword(head.addr + 8), read_dword(head.addr)};
        end
        if (trace) begin
          $display("imem %0d: respond id %b addr %h after %0d cycles", cycle, head.id, head.addr,
                   cycle + 1 - head.accepted);
        end
      end else begin
        rsp_valid_o <= 1'b0;
        rsp_error_o <= 1'b0;
        rsp_data_o  <= '0;
      end

      req_ready_o <= $urandom_range(999) >= backpressure_permille;
    end
  end

  // Print the figures and return the number of failed checks
  function automatic int unsigned report();
    for (int t = 0; t < NUM_THREADS; t++) begin
      $display(
          "imem thread %0d: at most %0d requests and %0d sequential outstanding, all %0d sequential slots filled %0d times, %0d restart and %0d recovery-slot requests",
          t, peak_outstanding[t], peak_sequential[t], SEQUENTIAL_SLOTS, sequential_full[t],
          restart_requests[t], recovery_requests[t]);
    end
    $display("imem: longest answer %0d cycles, limit %0d, %0d protocol errors", longest,
             LONGEST_ANSWER, protocol_errors);
    if (patch_given) begin
      $display("imem: %0d answers of thread %0d patched at %h", patch_hits, patch_thread,
               patch_addr);
      if (patch_hits == 0) begin
        $display("CHECK FAILED: no answer of thread %0d was patched at %h", patch_thread,
                 patch_addr);
        model_errors++;
      end
    end
    return protocol_errors + model_errors;
  endfunction

endmodule
