// Flush race coverage

module bsm_flush_cover
  import bsm_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input br_resolve_t [               1:0]     resolve_i,
    input tflush_req_t [   NUM_THREADS-1:0]     tflush_req_i
);

  typedef enum int {
    COVER_SAME_CYCLE,
    COVER_LOWER_FIRST,
    COVER_HIGHER_FIRST,
    COVER_WITH_TFLUSH,
    COVER_CROSS_TRAP,
    COVER_POINTS
  } cover_point_e;

  localparam string COVER_NAMES[COVER_POINTS] = '{
      "two mispredicts of one thread in one cycle",
      "mispredicts of one thread in consecutive cycles, lower PC first",
      "mispredicts of one thread in consecutive cycles, higher PC first",
      "mispredict in the cycle of a thread flush of its thread",
      "trap of one hart in the cycle of a mispredict of the other"
  };

  longint unsigned hits[COVER_POINTS];
  logic [NUM_THREADS-1:0] mispredict_last;
  logic [XLEN-1:0] pc_last[NUM_THREADS];
  int unsigned required;
  logic trace;
  longint unsigned cycle;

  initial begin
    for (int p = 0; p < COVER_POINTS; p++) hits[p] = 0;
    required = 0;
    cycle = 0;
    trace = $test$plusargs("FLUSH_TRACE");
    void'($value$plusargs("FLUSH_COVER=%h", required));
  end

  // Count the races of each cycle
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      mispredict_last = '0;
    end else begin
      int unsigned count[NUM_THREADS];
      logic [NUM_THREADS-1:0] mispredict;
      logic [XLEN-1:0] pc[NUM_THREADS];
      cycle++;
      for (int t = 0; t < NUM_THREADS; t++) count[t] = 0;
      for (int r = 0; r < 2; r++) begin
        if (resolve_i[r].valid === 1'b1 && resolve_i[r].mispredict === 1'b1) begin
          count[resolve_i[r].thread]++;
          pc[resolve_i[r].thread] = resolve_i[r].pc;
          if (trace) begin
            $display("flush %0d: mispredict port %0d thread %0d pc %h", cycle, r,
                     resolve_i[r].thread, resolve_i[r].pc);
          end
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (trace && tflush_req_i[t].valid === 1'b1) begin
          $display("flush %0d: thread flush thread %0d reason %s", cycle, t,
                   tflush_req_i[t].reason.name());
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        mispredict[t] = count[t] > 0;
        if (count[t] > 1) hits[COVER_SAME_CYCLE]++;
        if (mispredict[t] && mispredict_last[t]) begin
          if (pc[t] > pc_last[t]) hits[COVER_LOWER_FIRST]++;
          else hits[COVER_HIGHER_FIRST]++;
        end
        if (mispredict[t] && tflush_req_i[t].valid === 1'b1) hits[COVER_WITH_TFLUSH]++;
        if (mispredict[t] && tflush_req_i[1-t].valid === 1'b1 &&
            tflush_req_i[1-t].reason == TFLUSH_TRAP) begin
          hits[COVER_CROSS_TRAP]++;
        end
      end
      mispredict_last = mispredict;
      for (int t = 0; t < NUM_THREADS; t++) if (mispredict[t]) pc_last[t] = pc[t];
    end
  end

  // Print the counts and fail on a required point that was never hit
  function automatic int unsigned report();
    int unsigned missed;
    missed = 0;
    for (int p = 0; p < COVER_POINTS; p++) begin
      $display("flush cover: %0d x %s%s", hits[p], COVER_NAMES[p],
               required[p] ? " (required)" : "");
      if (required[p] && hits[p] == 0) begin
        $display("CHECK FAILED: flush race never hit: %s", COVER_NAMES[p]);
        missed++;
      end
    end
    return missed;
  endfunction

endmodule
