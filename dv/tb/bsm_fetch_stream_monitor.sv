// Fetch stream of each copy in redundant mode

module bsm_fetch_stream_monitor
  import bsm_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              mode_redundant_i,
    input logic                                              ifetch_req_valid_i,
    input logic                                              ifetch_req_ready_i,
    input logic          [        XLEN-1:0]                  ifetch_req_addr_i,
    input logic          [ IFETCH_ID_W-1:0]                  ifetch_req_id_i,
    input logic                                              ifetch_rsp_valid_i,
    input logic          [ IFETCH_ID_W-1:0]                  ifetch_rsp_id_i,
    input logic          [FETCH_DATA_W-1:0]                  ifetch_rsp_data_i,
    input logic                                              ifetch_rsp_error_i,
    input commit_trace_t [ NUM_THREADS-1:0][GROUP_WIDTH-1:0] commit_trace_i
);

  localparam int unsigned FETCH_IDS = 1 << IFETCH_ID_W;
  localparam int unsigned OFFSET_W = $clog2(FETCH_BYTES);
  localparam int unsigned REPORT_LIMIT = 10;

  logic enabled;
  logic need_switch_miss;

  // Address of each outstanding identifier, and the last block each thread
  // was answered in redundant mode
  logic [XLEN-1:0] id_addr[FETCH_IDS];
  logic [FETCH_DATA_W-1:0] answered[NUM_THREADS][logic [XLEN-1:0]];
  logic was_redundant;
  logic [FETCH_IDS-1:0] id_busy;

  // Counts
  longint unsigned responses[NUM_THREADS];
  longint unsigned checked[NUM_THREADS];
  int unsigned not_fetched;
  int unsigned wrong_word;
  int unsigned switches;
  int unsigned switches_outstanding;

  initial begin
    enabled = $test$plusargs("FETCH_STREAM");
    need_switch_miss = $test$plusargs("SWITCH_FETCH_MISS");
    was_redundant = 1'b0;
    id_busy = '0;
    switches = 0;
    switches_outstanding = 0;
    not_fetched = 0;
    wrong_word = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      responses[t] = 0;
      checked[t]   = 0;
    end
    if (enabled) begin
      $display("fetch stream: every redundant-mode retirement of each copy from its own fetch");
    end
  end

  function automatic logic [XLEN-1:0] block_of(logic [XLEN-1:0] pc);
    return {pc[XLEN-1:OFFSET_W], {OFFSET_W{1'b0}}};
  endfunction

  function automatic void failed(string message);
    if (not_fetched + wrong_word <= REPORT_LIMIT)
      $display("CHECK FAILED: fetch stream: %s", message);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      was_redundant = 1'b0;
      id_busy = '0;
    end else if (enabled) begin
      // Count mode changes that meet fetch requests still outstanding, and
      // forget the blocks of an earlier redundant period
      if ((mode_redundant_i === 1'b1) != was_redundant) begin
        switches++;
        if (id_busy != '0) switches_outstanding++;
        $display("fetch stream: mode change to %s with fetch identifiers %b outstanding",
                 mode_redundant_i === 1'b1 ? "redundant" : "split", id_busy);
      end
      if (mode_redundant_i === 1'b1 && !was_redundant) begin
        for (int t = 0; t < NUM_THREADS; t++) answered[t].delete();
      end
      was_redundant = mode_redundant_i === 1'b1;

      // Record each answer under its thread
      if (ifetch_rsp_valid_i === 1'b1 && ifetch_rsp_error_i !== 1'b1 && was_redundant) begin
        int thread;
        thread = int'(ifetch_rsp_id_i[IFETCH_ID_W-1]);
        answered[thread][id_addr[ifetch_rsp_id_i]] = ifetch_rsp_data_i;
        responses[thread]++;
      end
      if (ifetch_rsp_valid_i === 1'b1) id_busy[ifetch_rsp_id_i] = 1'b0;
      if (ifetch_req_valid_i === 1'b1 && ifetch_req_ready_i === 1'b1) begin
        id_addr[ifetch_req_id_i] = ifetch_req_addr_i;
        id_busy[ifetch_req_id_i] = 1'b1;
      end

      // Check each retirement of each copy against its own answers
      if (was_redundant) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int s = 0; s < GROUP_WIDTH; s++) begin
            commit_trace_t entry;
            logic [XLEN-1:0] block;
            logic [ILEN-1:0] word;
            entry = commit_trace_i[t][s];
            if (entry.valid !== 1'b1) continue;
            block = block_of(entry.pc);
            checked[t]++;
            if (!answered[t].exists(block)) begin
              not_fetched++;
              failed($sformatf(
                     "thread %0d retired %h, whose block %h it never fetched", t, entry.pc, block));
              continue;
            end
            word = answered[t][block][ILEN*entry.pc[OFFSET_W-1:2]+:ILEN];
            if (word != entry.instr) begin
              wrong_word++;
              failed($sformatf(
                     "thread %0d retired %h as %h, its fetch answered %h",
                     t,
                     entry.pc,
                     entry.instr,
                     word
                     ));
            end
          end
        end
      end
    end
  end

  // Print the figures and return the number of failed checks
  function automatic int unsigned report();
    int unsigned failures;
    if (!enabled) return 0;
    failures = not_fetched + wrong_word;
    $display(
        "fetch stream: %0d and %0d answers, %0d and %0d retirements checked, %0d not fetched by their copy, %0d with another word",
        responses[0], responses[1], checked[0], checked[1], not_fetched, wrong_word);
    $display("fetch stream: %0d mode changes, %0d with fetch requests outstanding", switches,
             switches_outstanding);
    if (need_switch_miss && switches_outstanding == 0) begin
      $display("CHECK FAILED: fetch stream: no mode change met an outstanding fetch request");
      failures++;
    end
    if (checked[0] == 0 || checked[1] == 0) begin
      $display("CHECK FAILED: fetch stream: no redundant-mode retirement of both copies to check");
      failures++;
    end
    return failures;
  endfunction

endmodule
