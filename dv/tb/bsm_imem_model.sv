// Instruction fetch port model

module bsm_imem_model
  import bsm_pkg::*;
  import bsm_tb_mem_pkg::*;
(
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

  // Requests a thread may have outstanding in the identifier protocol
  localparam int unsigned THREAD_MAX_OUTSTANDING = IFETCH_SLOTS;

  typedef struct {
    logic [XLEN-1:0] addr;
    logic [IFETCH_ID_W-1:0] id;
    longint unsigned due;
    int thread;
  } fetch_t;

  int unsigned miss_permille;
  int unsigned thread_miss_permille[NUM_THREADS];
  int unsigned backpressure_permille;
  int unsigned hit_latency;
  int unsigned miss_latency;
  int unsigned miss_spread;
  logic out_of_order;
  logic trace;

  longint unsigned cycle;
  int unsigned seed;
  logic seeded;
  int unsigned outstanding;
  int unsigned thread_outstanding[NUM_THREADS];
  logic [(1<<IFETCH_ID_W)-1:0] id_busy;
  fetch_t pending[$];
  int response_thread;

  longint unsigned requests;
  longint unsigned misses;
  longint unsigned thread_requests[NUM_THREADS];
  longint unsigned thread_responses[NUM_THREADS];
  longint unsigned restart_requests[NUM_THREADS];
  longint unsigned overtakes;
  int unsigned protocol_errors;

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
    if (out_of_order) miss_spread = 16;
    void'($value$plusargs("IMISS_SPREAD=%d", miss_spread));
    trace = $test$plusargs("IFETCH_TRACE");
    if (hit_latency < 1) hit_latency = 1;
    if (miss_latency < hit_latency) miss_latency = hit_latency;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    seeded = 1'b0;
    cycle = 0;
    requests = 0;
    misses = 0;
    overtakes = 0;
    protocol_errors = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_requests[t]  = 0;
      thread_responses[t] = 0;
      restart_requests[t] = 0;
    end
    $display("imem: %s responses, miss %0d and %0d permille, hit %0d, miss %0d to %0d cycles",
             out_of_order ? "out-of-order" : "in-order", thread_miss_permille[0],
             thread_miss_permille[1], hit_latency, miss_latency, miss_latency + miss_spread);
  end

  function automatic logic fetch_error(logic [XLEN-1:0] addr);
    return !is_ram(addr) || !is_ram(addr + XLEN'(FETCH_BYTES - 1));
  endfunction

  function automatic int id_thread(logic [IFETCH_ID_W-1:0] id);
    return int'(id[IFETCH_ID_W-1]);
  endfunction

  // Thread of a request for the counters. The in-order core drives a constant
  // identifier, so there the thread is taken from the hart code region.
  function automatic int request_thread(logic [XLEN-1:0] addr, logic [IFETCH_ID_W-1:0] id);
    if (out_of_order && !$isunknown(id)) return id_thread(id);
    return int'(addr[22]);
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    $error("imem: %s at cycle %0d", message, cycle);
  endfunction

  // Check one request against the port rules. The identifier rules apply
  // only to the out-of-order protocol, because the in-order core drives a
  // constant identifier.
  function automatic void check_request();
    int thread;
    int unsigned slot;
    if ($isunknown(req_addr_i)) protocol_error("request address unknown");
    if (req_addr_i[$clog2(FETCH_BYTES)-1:0] != '0) begin
      protocol_error($sformatf("request address %h not %0d-byte aligned", req_addr_i, FETCH_BYTES));
    end
    if (!out_of_order) begin
      if (outstanding >= IFETCH_MAX_OUTSTANDING) begin
        protocol_error($sformatf("more than %0d requests outstanding", IFETCH_MAX_OUTSTANDING));
      end
      return;
    end

    if ($isunknown(req_id_i)) begin
      protocol_error("request identifier unknown");
      return;
    end
    thread = id_thread(req_id_i);
    slot = int'(req_id_i[IFETCH_SLOT_W-1:0]);
    if (slot >= IFETCH_SLOTS) protocol_error($sformatf("request slot %0d does not exist", slot));
    if (id_busy[req_id_i]) begin
      protocol_error($sformatf("identifier %b (thread %0d slot %0d) reused while outstanding",
                               req_id_i, thread, slot));
    end
    if (thread_outstanding[thread] >= THREAD_MAX_OUTSTANDING) begin
      protocol_error($sformatf("thread %0d has more than %0d requests outstanding", thread,
                               THREAD_MAX_OUTSTANDING));
    end
  endfunction

  // Pick the response for the next cycle. In order, only the oldest request
  // may return. Out of order, the oldest request that is due returns, so a hit
  // overtakes an older miss.
  function automatic int choose_response();
    if (pending.size() == 0) return -1;
    if (!out_of_order) return (pending[0].due <= cycle + 1) ? 0 : -1;
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].due <= cycle + 1) return i;
    end
    return -1;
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
      pending.delete();
      outstanding = 0;
      id_busy = '0;
      for (int t = 0; t < NUM_THREADS; t++) thread_outstanding[t] = 0;
      req_ready_o <= 1'b1;
      rsp_valid_o <= 1'b0;
      rsp_id_o    <= '0;
      rsp_data_o  <= '0;
      rsp_error_o <= 1'b0;
    end else begin
      int chosen;
      cycle++;

      // Retire the response of the cycle that ended
      if (rsp_valid_o) begin
        outstanding--;
        if (out_of_order) begin
          id_busy[rsp_id_o] = 1'b0;
          thread_outstanding[id_thread(rsp_id_o)]--;
        end
        thread_responses[response_thread]++;
      end

      // Take a request
      if (req_valid_i && req_ready_o) begin
        logic miss;
        int unsigned latency;
        check_request();
        miss = $urandom_range(999) < thread_miss_permille[request_thread(req_addr_i, req_id_i)];
        latency = miss ? miss_latency + $urandom_range(miss_spread) : hit_latency;
        requests++;
        if (miss) misses++;
        thread_requests[request_thread(req_addr_i, req_id_i)]++;
        if (!$isunknown(req_id_i)) begin
          if (req_id_i[IFETCH_SLOT_W-1:0] >= IFETCH_SLOT_W'(IFETCH_RESTART_SLOT)) begin
            restart_requests[id_thread(req_id_i)]++;
          end
          if (out_of_order) begin
            id_busy[req_id_i] = 1'b1;
            thread_outstanding[id_thread(req_id_i)]++;
          end
        end
        pending.push_back('{addr: req_addr_i, id: req_id_i, due: cycle + 64'(latency),
                            thread: request_thread(req_addr_i, req_id_i)});
        outstanding++;
        if (trace) begin
          $display("imem %0d: accept id %b addr %h %s due %0d", cycle, req_id_i, req_addr_i,
                   miss ? "miss" : "hit", cycle + 64'(latency));
        end
      end

      // Drive the next response
      chosen = choose_response();
      if (chosen >= 0) begin
        fetch_t head;
        head = pending[chosen];
        if (chosen > 0) overtakes++;
        pending.delete(chosen);
        response_thread = head.thread;
        rsp_valid_o <= 1'b1;
        rsp_id_o    <= head.id;
        rsp_error_o <= fetch_error(head.addr);
        if (fetch_error(head.addr)) begin
          rsp_data_o <= '0;
        end else begin
          rsp_data_o <= {read_dword(head.addr + 8), read_dword(head.addr)};
        end
        if (trace) begin
          $display("imem %0d: respond id %b addr %h%s", cycle, head.id, head.addr,
                   chosen > 0 ? " ahead of an older request" : "");
        end
      end else begin
        rsp_valid_o <= 1'b0;
        rsp_error_o <= 1'b0;
        rsp_data_o  <= '0;
      end

      req_ready_o <= $urandom_range(999) >= backpressure_permille;
    end
  end

endmodule
