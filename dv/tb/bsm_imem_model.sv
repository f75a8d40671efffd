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

  typedef struct {
    logic [XLEN-1:0] addr;
    logic [IFETCH_ID_W-1:0] id;
    longint unsigned due;
  } fetch_t;

  int unsigned miss_permille;
  int unsigned backpressure_permille;
  int unsigned hit_latency;
  int unsigned miss_latency;

  longint unsigned cycle;
  int unsigned seed;
  logic seeded;
  int unsigned outstanding;
  fetch_t pending[$];

  longint unsigned requests;
  longint unsigned misses;

  // Read knobs
  initial begin
    miss_permille = 20;
    backpressure_permille = 0;
    hit_latency = 1;
    miss_latency = 30;
    void'($value$plusargs("IMISS=%d", miss_permille));
    void'($value$plusargs("IBACKPRESSURE=%d", backpressure_permille));
    if (!$test$plusargs("IBACKPRESSURE=")) begin
      void'($value$plusargs("BACKPRESSURE=%d", backpressure_permille));
    end
    void'($value$plusargs("IHIT_LATENCY=%d", hit_latency));
    void'($value$plusargs("IMISS_LATENCY=%d", miss_latency));
    if (hit_latency < 1) hit_latency = 1;
    if (miss_latency < hit_latency) miss_latency = hit_latency;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    seeded = 1'b0;
    cycle = 0;
    requests = 0;
    misses = 0;
  end

  function automatic logic fetch_error(logic [XLEN-1:0] addr);
    return !is_ram(addr) || !is_ram(addr + XLEN'(FETCH_BYTES - 1));
  endfunction

  // Accept requests and return responses in order. Ready is held high in
  // reset, so a request in the first cycle after reset is accepted at once.
  always @(posedge clk_i or negedge rst_ni) begin
    // Seed this process from +SEED, so that a run repeats in any simulator
    if (!seeded) begin
      process::self().srandom(seed * 2 + 1);
      seeded = 1'b1;
    end

    if (!rst_ni) begin
      pending.delete();
      outstanding = 0;
      req_ready_o <= 1'b1;
      rsp_valid_o <= 1'b0;
      rsp_id_o    <= '0;
      rsp_data_o  <= '0;
      rsp_error_o <= 1'b0;
    end else begin
      cycle++;

      // Retire the response of the cycle that ended
      if (rsp_valid_o) outstanding--;

      // Take a request
      if (req_valid_i && req_ready_o) begin
        logic miss;
        if ($isunknown(req_addr_i)) $error("imem: request address unknown at cycle %0d", cycle);
        if (req_addr_i[$clog2(FETCH_BYTES)-1:0] != '0) begin
          $error("imem: request address %h not %0d-byte aligned", req_addr_i, FETCH_BYTES);
        end
        if (outstanding >= IFETCH_MAX_OUTSTANDING) begin
          $error("imem: more than %0d requests outstanding at cycle %0d", IFETCH_MAX_OUTSTANDING,
                 cycle);
        end
        miss = $urandom_range(999) < miss_permille;
        requests++;
        if (miss) misses++;
        pending.push_back('{addr: req_addr_i, id: req_id_i,
                            due: cycle + 64'(miss ? miss_latency : hit_latency)});
        outstanding++;
      end

      // Drive the next response
      if (pending.size() > 0 && pending[0].due <= cycle + 1) begin
        fetch_t head;
        head = pending.pop_front();
        rsp_valid_o <= 1'b1;
        rsp_id_o    <= head.id;
        rsp_error_o <= fetch_error(head.addr);
        if (fetch_error(head.addr)) begin
          rsp_data_o <= '0;
        end else begin
          rsp_data_o <= {read_dword(head.addr + 8), read_dword(head.addr)};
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
