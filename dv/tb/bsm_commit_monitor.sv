// Commit monitor

module bsm_commit_monitor
  import bsm_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input commit_trace_t [NUM_THREADS-1:0][GROUP_WIDTH-1:0] commit_trace_i,
    input trap_trace_t   [NUM_THREADS-1:0]                  trap_trace_i,
    input logic                                             mode_redundant_i
);

  bit missing_reported;

  // Check every retirement and trap against the reference model
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (bsm_ref_pkg::sb == null) begin
        if (!missing_reported) $error("commit monitor: no scoreboard was created");
        missing_reported = 1'b1;
      end else begin
        bsm_ref_pkg::sb.clock_tick();
        bsm_ref_pkg::sb.set_redundant(mode_redundant_i === 1'b1);
        if (mode_redundant_i === 1'b1) begin
          for (int s = 0; s < GROUP_WIDTH; s++) begin
            if (commit_trace_i[0][s].valid || commit_trace_i[1][s].valid)
              bsm_ref_pkg::sb.check_pair(commit_trace_i[0][s], commit_trace_i[1][s]);
          end
          if (trap_trace_i[0].valid || trap_trace_i[1].valid)
            bsm_ref_pkg::sb.check_trap_pair(trap_trace_i[0], trap_trace_i[1]);
        end else begin
          for (int t = 0; t < NUM_THREADS; t++) begin
            for (int s = 0; s < GROUP_WIDTH; s++) begin
              if (commit_trace_i[t][s].valid) bsm_ref_pkg::sb.check_commit(commit_trace_i[t][s]);
            end
            if (trap_trace_i[t].valid) bsm_ref_pkg::sb.check_trap(trap_trace_i[t]);
          end
        end
      end
    end
  end

  // Trace shape
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar s = 0; s < GROUP_WIDTH; s++) begin : g_slot
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       commit_trace_i[t][s].valid |-> commit_trace_i[t][s].thread == THREAD_W'(t))
      else
        $error(
            "commit trace slot %0d of thread %0d carries thread %0d",
            s,
            t,
            commit_trace_i[t][s].thread
        );

      if (s > 0) begin : g_packed
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         commit_trace_i[t][s].valid |-> commit_trace_i[t][s-1].valid)
        else $error("commit trace of thread %0d has slot %0d valid after an empty slot", t, s);
      end

      for (genvar o = s + 1; o < GROUP_WIDTH; o++) begin : g_other
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         !(commit_trace_i[t][s].valid && commit_trace_i[t][s].store &&
                           commit_trace_i[t][o].valid && commit_trace_i[t][o].store))
        else $error("thread %0d retires two stores in one cycle", t);
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     trap_trace_i[t].valid |-> trap_trace_i[t].thread == THREAD_W'(t))
    else $error("trap trace of thread %0d carries thread %0d", t, trap_trace_i[t].thread);
  end

endmodule
