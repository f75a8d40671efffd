// Mode, divergence and replay model

package bsm_mode_model_pkg;
  import bsm_pkg::*;

  // A switch cannot drain and reconfigure in fewer cycles than this, because
  // the drain flush and the configuration change each leave from a flop
  localparam int unsigned MIN_SWITCH_CYCLES = 4;

  // Detections at one instruction that end the run
  localparam int unsigned REPLAY_LIMIT = 3;

  typedef enum int {
    PREDICT_ACCEPT,
    PREDICT_REFUSE,
    PREDICT_UNKNOWN
  } prediction_e;

  typedef enum int {
    FAULT_TRANSIENT,
    FAULT_PERSISTENT,
    FAULT_STORE_RELEASE
  } fault_e;

  class bsm_mode_model;
    // Configuration in effect and the one requested
    logic [1:0] mode;
    logic [1:0] requested;
    bit switching;
    longint unsigned switch_cycle;
    int unsigned switches;
    logic [1:0] mode_history[$];

    // Faults and their outcome. A fatal stop is predicted at the injection
    // and seen later, after the replays.
    bit fatal;
    bit stopped;
    logic [APB_DATA_W-1:0] fatal_cause;
    bit fatal_pc_known;
    logic [XLEN-1:0] fatal_pc;
    int unsigned replays;
    bit any_replays;
    int unsigned refused;
    int unsigned injections;
    int unsigned errors;

    // A persistent divergence not yet detected, whose stop a drain flush may
    // prevent by removing the diverged pair before its compare
    bit persistent_unseen;
    bit fatal_optional;

    // Transient divergences not yet seen as a replay, and those that a drain
    // flush may remove before their compare
    int unsigned unseen_faults;
    int unsigned optional_replays;
    int unsigned replays_seen;
    logic [XLEN-1:0] fault_pc;

    // A replay whose thread has not yet retired the replayed pair, trapped or
    // waited in wfi holds a waiting switch
    bit divergence_pending;
    bit replay_open;
    longint unsigned replay_cycle;

    function new();
      reset();
    endfunction

    function void reset();
      mode = 2'b10;
      requested = 2'b10;
      switching = 1'b0;
      switch_cycle = 0;
      switches = 0;
      mode_history.delete();
      mode_history.push_back(mode);
      fatal = 1'b0;
      stopped = 1'b0;
      fatal_cause = '0;
      fatal_pc_known = 1'b0;
      fatal_pc = '0;
      replays = 0;
      any_replays = 1'b0;
      refused = 0;
      injections = 0;
      errors = 0;
      persistent_unseen = 1'b0;
      fatal_optional = 1'b0;
      unseen_faults = 0;
      optional_replays = 0;
      replays_seen = 0;
      fault_pc = '0;
      divergence_pending = 1'b0;
      replay_open = 1'b0;
      replay_cycle = 0;
    endfunction

    function void fail(string message);
      errors++;
      $display("[mode] error: %s", message);
    endfunction

    static function logic [1:0] normalize(logic [APB_DATA_W-1:0] value);
      // Thread 1 runs as the second copy in redundant mode
      if (value[MODE_REDUNDANT_BIT]) return 2'b11;
      return value[1:0];
    endfunction

    // Outcome of a MODE write
    function prediction_e predict_write(longint unsigned cycle, logic [APB_DATA_W-1:0] value);
      if (stopped) return PREDICT_REFUSE;
      if (fatal) return PREDICT_UNKNOWN;
      if (switching && cycle - switch_cycle < MIN_SWITCH_CYCLES) return PREDICT_REFUSE;
      if (!switching && normalize(value) == mode) return PREDICT_REFUSE;
      if (!switching) return PREDICT_ACCEPT;
      return PREDICT_UNKNOWN;
    endfunction

    // Record a write and its response. Where the model gave no prediction it
    // follows the response, so that later predictions stay in step.
    function void mode_write(longint unsigned cycle, logic [APB_DATA_W-1:0] value, logic error);
      prediction_e prediction;
      prediction = predict_write(cycle, value);
      $display("[mode] cycle %0d: MODE write %h %s, predicted %s", cycle, value,
               error ? "refused" : "accepted", prediction.name());
      if (prediction == PREDICT_ACCEPT && error)
        fail($sformatf("MODE write %h at cycle %0d refused, expected accepted", value, cycle));
      if (prediction == PREDICT_REFUSE && !error)
        fail($sformatf("MODE write %h at cycle %0d accepted, expected refused", value, cycle));
      if (error) begin
        refused++;
        return;
      end

      // Accept a drain flush that removes an unseen divergence
      if (mode[0] && unseen_faults > 0) begin
        $display("[mode] cycle %0d: %0d divergences not yet replayed, the drain may remove them",
                 cycle, unseen_faults);
        optional_replays += unseen_faults;
        unseen_faults = 0;
      end
      if (mode[0] && persistent_unseen) begin
        $display("[mode] cycle %0d: a persistent divergence not yet replayed, the drain may remove it",
                 cycle);
        optional_replays += REPLAY_LIMIT - 1;
        fatal_optional = 1'b1;
        persistent_unseen = 1'b0;
      end
      requested = normalize(value);
      switching = 1'b1;
      switch_cycle = cycle;
    endfunction

    // The design's configuration changed
    function void mode_changed(longint unsigned cycle, logic [1:0] seen);
      if (!switching) begin
        fail($sformatf("configuration %b at cycle %0d with no switch requested", seen, cycle));
      end else if (seen != requested) begin
        fail($sformatf("configuration %b at cycle %0d, requested %b", seen, cycle, requested));
      end else if (cycle - switch_cycle < MIN_SWITCH_CYCLES) begin
        fail($sformatf("switch took %0d cycles", cycle - switch_cycle));
      end
      if (stopped)
        fail($sformatf("configuration changed at cycle %0d after the fatal stop", cycle));
      mode = seen;
      switching = 1'b0;
      switches++;
      mode_history.push_back(seen);
      $display("[mode] cycle %0d: configuration %b after %0d cycles", cycle, seen,
               cycle - switch_cycle);
    endfunction

    // An injected fault of one copy. A transient costs one replay. A
    // persistent fault fails both replays and stops at the third detection.
    // A store changed after agreement is blocked at release and stops at once.
    function void fault(fault_e kind, logic [XLEN-1:0] pc);
      if (fatal) return;
      case (kind)
        FAULT_TRANSIENT: begin
          replays++;
          unseen_faults++;
          fault_pc = pc;
          divergence_pending = 1'b1;
        end
        FAULT_PERSISTENT: begin
          replays += REPLAY_LIMIT - 1;
          persistent_unseen = 1'b1;
          fatal = 1'b1;
          fatal_cause = '0;
          fatal_cause[3:0] = ERR_DIVERGENCE;
          fatal_cause[5] = 1'b1;
          fatal_pc_known = 1'b1;
          fatal_pc = pc;
        end
        default: begin
          fatal = 1'b1;
          fatal_cause = '0;
          fatal_cause[3:0] = ERR_STORE_RELEASE;
        end
      endcase
    endfunction

    // An upset that the core must stop on, such as a committed map entry bad
    // in both copies. The stop comes at the next rebuild, at a PC that the
    // testbench does not know.
    function void expect_fatal(err_kind_e kind, int thread);
      if (fatal) return;
      fatal = 1'b1;
      fatal_cause = '0;
      fatal_cause[3:0] = kind;
      fatal_cause[4] = thread[0];
      fatal_pc_known = 1'b0;
    endfunction

    // A replay event. A switch to split mode must not drain before the
    // replayed pair has been compared.
    function void replay_seen(longint unsigned cycle);
      replays_seen++;
      persistent_unseen = 1'b0;
      if (unseen_faults > 0) unseen_faults--;
      if (divergence_pending && mode[0] && !fatal) begin
        replay_open  = 1'b1;
        replay_cycle = cycle;
      end
      divergence_pending = 1'b0;
    endfunction

    // Retirement of thread 0 in redundant mode, its trap or its wait in wfi
    function void retired(longint unsigned cycle, logic [XLEN-1:0] pc);
      if (replay_open && pc == fault_pc) begin
        replay_open = 1'b0;
        $display("[mode] cycle %0d: replayed pair at %h retired", cycle, pc);
      end
    endfunction

    function void left_waiting(longint unsigned cycle, string how);
      if (replay_open) begin
        replay_open = 1'b0;
        $display("[mode] cycle %0d: thread 0 %s after the replay", cycle, how);
      end
    endfunction

    // Redundant mode ended, in the exact cycle of mode_redundant_o
    function void left_redundant(longint unsigned cycle);
      if (replay_open) begin
        fail($sformatf({"redundant mode left at cycle %0d before the pair replayed at cycle %0d ",
                        "retired, trapped or waited in wfi"}, cycle, replay_cycle));
        replay_open = 1'b0;
      end
    endfunction

    // The core stopped. A switch still pending never completes.
    function void stop_observed(longint unsigned cycle);
      if (!fatal) fail($sformatf("fatal stop at cycle %0d with no fatal fault injected", cycle));
      stopped = 1'b1;
    endfunction

    function bit redundant();
      return mode[0];
    endfunction

    function string history();
      string text;
      text = "";
      foreach (mode_history[i])
      text = {text, (i == 0) ? "" : " ", $sformatf("%b", mode_history[i])};
      return text;
    endfunction

    // Compare the end of the run with the prediction
    function void check_final(logic redundant_seen, logic fatal_seen,
                              logic [APB_DATA_W-1:0] cnt_replay,
                              logic [APB_DATA_W-1:0] fatal_cause_seen,
                              logic [XLEN-1:0] fatal_pc_seen, longint unsigned replay_events);
      bit stop;

      // Take the outcome without a stop where the drain removed the fault
      stop = fatal;
      if (fatal_optional && fatal_seen === 1'b0) begin
        $display("[mode] the drain flush removed the persistent divergence before its compare");
        stop = 1'b0;
      end
      if (switching && !stop)
        fail($sformatf("switch to %b requested at cycle %0d never ended", requested, switch_cycle));
      if (redundant_seen !== mode[0])
        fail($sformatf("mode_redundant_o %b at the end, expected %b", redundant_seen, mode[0]));
      if (fatal_seen !== stop)
        fail($sformatf("fatal output %b at the end, expected %b", fatal_seen, stop));
      // Upsets can make a pair diverge, so their runs take any replay count
      if (!any_replays && (cnt_replay > APB_DATA_W'(replays) ||
                           cnt_replay < APB_DATA_W'(replays - optional_replays)))
        fail($sformatf("CNT_REPLAY %0d, expected %0d to %0d", cnt_replay,
                       replays - optional_replays, replays));
      if (!any_replays && (replay_events > longint'(replays) ||
                           replay_events < longint'(replays - optional_replays)))
        fail($sformatf("%0d replay events, expected %0d to %0d", replay_events,
                       replays - optional_replays, replays));
      if (optional_replays > 0) begin
        $display("[mode] %0d of %0d divergences replayed, %0d removed by the drain flush",
                 replay_events - (replays - optional_replays), optional_replays,
                 longint'(replays) - replay_events);
      end
      if (stop && fatal_cause_seen !== fatal_cause)
        fail($sformatf("FATAL_CAUSE %h, expected %h", fatal_cause_seen, fatal_cause));
      if (stop && fatal_pc_known && fatal_pc_seen !== fatal_pc)
        fail($sformatf("FATAL_PC %h, expected %h", fatal_pc_seen, fatal_pc));
      $display("[mode] modes %s, %0d refused writes, %0d replays, fatal %0d cause %h, %0d errors",
               history(), refused, replays, fatal, fatal_cause, errors);
    endfunction
  endclass

  bsm_mode_model model;

endpackage
