// Interrupt pacing and latency monitor

module bsm_irq_monitor
  import bsm_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [3*NUM_THREADS-1:0] irq_level_i,
    input  logic                     ifetch_req_valid_i,
    input  logic                     ifetch_req_ready_i,
    input  logic [         XLEN-1:0] ifetch_req_addr_i,
    input  logic [  IFETCH_ID_W-1:0] ifetch_req_id_i,
    input  logic                     mode_redundant_i,
    input  logic                     fault_fatal_i,
    input  logic                     fault_event_valid_i,
    input  event_class_e             fault_event_class_i,
    input  logic        [  NUM_THREADS-1:0] mark_valid_i,
    input  trap_trace_t [  NUM_THREADS-1:0] trap_trace_i,
    output logic        [3*NUM_THREADS-1:0] irq_raise_o
);

  localparam int unsigned LINES = 3;
  localparam int unsigned BLOCK_SHIFT = $clog2(FETCH_DATA_W / 8);
  localparam int unsigned MSTATUS_MIE_BIT = 3;
  localparam string LINE_NAMES[LINES] = '{"timer", "software", "external"};
  localparam logic [CAUSE_W-1:0] LINE_CAUSES[LINES] = '{
      IRQ_M_TIMER, IRQ_M_SOFTWARE, IRQ_M_EXTERNAL
  };

  // Gap between a handler's return and the next paced line, in cycles
  localparam int unsigned PACE_GAP_MIN = 16;
  localparam int unsigned PACE_GAP_MAX = 600;

  // Settings
  int unsigned bound;
  int unsigned pace_count;
  int unsigned seed;
  logic seeded;
  logic mode_raise_set;
  logic mode_raise_armed;
  logic [1:0] mode_raise_config;
  logic [3*NUM_THREADS-1:0] mode_raise_lines;
  logic replay_raise_set;
  logic replay_raise_armed;
  int unsigned replay_delay;
  logic [3*NUM_THREADS-1:0] replay_raise_lines;

  // Run state
  longint unsigned cycle;
  logic [NUM_THREADS-1:0] waiting;
  logic [NUM_THREADS-1:0] late;
  logic [NUM_THREADS-1:0] rearmed;
  logic [NUM_THREADS-1:0] trapped;
  longint unsigned wait_start[NUM_THREADS];
  longint unsigned latencies[$];
  longint unsigned worst;
  int unsigned failures;
  int unsigned marks;
  int unsigned paced;
  int unsigned gap_left;
  longint unsigned last_switch_cycle;
  longint unsigned hold_start;
  logic mode_at_write;
  logic mode_changed;
  logic holding;
  logic fetch_waiting;
  longint unsigned replay_cycle;

  initial begin
    string text;
    int colon;
    bound = 0;
    pace_count = 0;
    void'($value$plusargs("IRQ_BOUND=%d", bound));
    void'($value$plusargs("IRQ_PACE=%d", pace_count));
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    seeded = 1'b0;
    failures = 0;
    mode_raise_set = $value$plusargs("IRQ_AT_MODE_WRITE=%s", text);
    if (mode_raise_set) begin
      colon = -1;
      for (int i = 0; i < text.len(); i++) if (text.getc(i) == ":") colon = i;
      if (colon <= 0) $fatal(1, "+IRQ_AT_MODE_WRITE=%s is not value:lines", text);
      mode_raise_config = bsm_mode_model_pkg::bsm_mode_model::normalize(
          APB_DATA_W'(text.substr(0, colon - 1).atohex()));
      mode_raise_lines = (3 * NUM_THREADS)'(text.substr(colon + 1, text.len() - 1).atohex());
    end
    replay_raise_set = $value$plusargs("IRQ_AT_REPLAY=%s", text);
    if (replay_raise_set) begin
      colon = -1;
      for (int i = 0; i < text.len(); i++) if (text.getc(i) == ":") colon = i;
      if (colon <= 0) $fatal(1, "+IRQ_AT_REPLAY=%s is not cycles:lines", text);
      replay_delay = text.substr(0, colon - 1).atoi();
      replay_raise_lines = (3 * NUM_THREADS)'(text.substr(colon + 1, text.len() - 1).atohex());
    end
    clear();
  end

  function automatic void clear();
    cycle = 0;
    waiting = '0;
    late = '0;
    rearmed = '1;
    trapped = '0;
    for (int h = 0; h < NUM_THREADS; h++) wait_start[h] = 0;
    latencies.delete();
    worst = 0;
    marks = 0;
    paced = 0;
    gap_left = PACE_GAP_MIN;
    last_switch_cycle = 0;
    hold_start = 0;
    mode_at_write = 1'b0;
    mode_changed = 1'b0;
    holding = 1'b0;
    fetch_waiting = 1'b0;
    mode_raise_armed = mode_raise_set;
    replay_raise_armed = replay_raise_set;
    replay_cycle = 0;
    irq_raise_o = '0;
  endfunction

  function automatic void fail(string message);
    failures++;
    $display("CHECK FAILED at cycle %0d: irq monitor: %s", cycle, message);
  endfunction

  // Count cycles as the testbench does
  always @(posedge clk_i) begin
    if (!seeded) begin
      process::self().srandom(seed * 2 + 3);
      seeded = 1'b1;
    end
    if (rst_ni === 1'b1) cycle++;
  end

  // Highest-priority line of a hart that is pending and enabled in the
  // reference model, or -1
  function automatic int pending_line(int h);
    logic [LINES-1:0] lines;
    lines = irq_level_i[LINES*h+:LINES];
    for (int l = LINES - 1; l >= 0; l--) begin
      if (lines[l] && bsm_ref_pkg::sb.model.irq_enabled(h, int'(LINE_CAUSES[l]))) return l;
    end
    return -1;
  endfunction

  // An interrupt trap of the hart, thread 0's for the pair
  function automatic logic interrupt_trap(int h);
    return trap_trace_i[h].valid === 1'b1 && trap_trace_i[h].is_interrupt === 1'b1;
  endfunction

  // A fetch request of the block that holds the hart's trap vector. In
  // redundant mode either copy's request counts.
  function automatic logic vector_fetch(int h, int line);
    logic [XLEN-1:0] mtvec;
    logic [XLEN-1:0] target;
    if (ifetch_req_valid_i !== 1'b1) return 1'b0;
    if (mode_redundant_i !== 1'b1 && ifetch_req_id_i[IFETCH_ID_W-1] !== h[0]) return 1'b0;
    mtvec  = bsm_ref_pkg::sb.model.mtvec[h];
    target = {mtvec[XLEN-1:2], 2'b00};
    if (mtvec[0] && line >= 0) target += XLEN'({LINE_CAUSES[line], 2'b00});
    return ifetch_req_addr_i[XLEN-1:BLOCK_SHIFT] == target[XLEN-1:BLOCK_SHIFT];
  endfunction

  // Sample after the edge, when the reference model has taken the edge's
  // retirements and the lines hold what the core samples at the next edge
  always @(negedge clk_i) begin
    irq_raise_o <= '0;
    if (rst_ni !== 1'b1) begin
      if (cycle != 0) clear();
    end else if (bsm_ref_pkg::sb != null && bsm_mode_model_pkg::model != null) begin
      track_switch();
      if (replay_raise_armed) raise_after_replay();
      if (bound != 0 && fault_fatal_i !== 1'b1) measure();
      if (pace_count != 0) pace();
    end
  end

  // Follow accepted MODE writes. A switch holds interrupts until
  // mode_redundant_o changes. A switch between split and parked leaves it
  // unchanged, so its hold ends at the first fetch request loaded after the
  // stop, which the resume sends, or when the mode model sees the new
  // configuration. Interrupts run again from the cycle after the resume.
  task automatic track_switch();
    bsm_mode_model_pkg::bsm_mode_model model;
    logic fetch_new;
    model = bsm_mode_model_pkg::model;
    fetch_new = ifetch_req_valid_i === 1'b1 && !fetch_waiting;
    fetch_waiting = ifetch_req_valid_i === 1'b1 && ifetch_req_ready_i !== 1'b1;
    if (model.switching && model.switch_cycle != last_switch_cycle) begin
      last_switch_cycle = model.switch_cycle;
      hold_start = cycle;
      mode_at_write = mode_redundant_i;
      mode_changed = 1'b0;
      if (mode_raise_armed && model.requested == mode_raise_config) begin
        irq_raise_o <= mode_raise_lines;
        mode_raise_armed = 1'b0;
        $display("irq monitor: lines %h raised after the MODE write of cycle %0d", mode_raise_lines,
                 model.switch_cycle);
      end
    end
    if (mode_redundant_i !== mode_at_write) mode_changed = 1'b1;

    // Take fetch from the second cycle of the switch, because a request
    // loaded in the access phase of the write is still new in the first
    if (model.switching && fetch_new && cycle > hold_start) mode_changed = 1'b1;
    holding = model.switching && !mode_changed && !model.stopped;
  endtask

  // Raise lines a given number of cycles after the first replay event
  task automatic raise_after_replay();
    if (replay_cycle == 0 && fault_event_valid_i === 1'b1 && fault_event_class_i == EVENT_REPLAY)
      replay_cycle = cycle;
    if (replay_cycle != 0 && cycle >= replay_cycle + replay_delay) begin
      irq_raise_o <= replay_raise_lines;
      replay_raise_armed = 1'b0;
      $display("irq monitor: lines %h raised at cycle %0d, %0d cycles after the replay event",
               replay_raise_lines, cycle + 1, cycle + 1 - replay_cycle);
    end
  endtask

  // Cycles from an interrupt pending and enabled to the first fetch request
  // of its vector. The count starts at the line's rise, at the enable or at
  // the end of a switch, whichever comes last. The next count waits until
  // the interrupt is no longer pending and enabled, because the line stays
  // high until the handler clears it.
  task automatic measure();
    for (int h = 0; h < NUM_THREADS; h++) begin
      int line;
      if (!bsm_ref_pkg::sb.model.booted[h]) continue;
      if (mode_redundant_i === 1'b1 && h != 0) continue;
      line = pending_line(h);

      // Check that a switch holds interrupts from the cycle after its write
      if (holding) begin
        if (cycle > hold_start && interrupt_trap(h)) begin
          fail($sformatf("hart %0d took an interrupt during a mode switch", h));
        end
        waiting[h] = 1'b0;
        continue;
      end

      // The vector's block can also be fetched on a wrong path that reaches
      // the code in front of the handler, so only a request after the
      // interrupt trap counts.
      if (waiting[h]) begin
        if (interrupt_trap(h)) trapped[h] = 1'b1;
        if (trapped[h] && vector_fetch(h, line)) begin
          longint unsigned latency;
          latency = cycle - wait_start[h];
          latencies.push_back(latency);
          if (latency > worst) worst = latency;
          waiting[h] = 1'b0;
          rearmed[h] = 1'b0;
          $display("irq monitor: hart %0d interrupt pending from cycle %0d, %s %0d, %0d cycles", h,
                   wait_start[h], "vector fetched at cycle", cycle, latency);
        end else if (irq_level_i[LINES*h+:LINES] == '0) begin
          waiting[h] = 1'b0;
          fail($sformatf("hart %0d interrupt pending from cycle %0d %s", h, wait_start[h],
                         "ended with no fetch of its vector"));
        end else if (!late[h] && cycle - wait_start[h] > longint'(bound)) begin
          late[h] = 1'b1;
          fail($sformatf("hart %0d interrupt pending from cycle %0d, %s within %0d cycles", h,
                         wait_start[h], "no fetch of its vector", bound));
        end
      end else if (line < 0) begin
        rearmed[h] = 1'b1;
      end else if (rearmed[h]) begin
        waiting[h] = 1'b1;
        trapped[h] = interrupt_trap(h);
        late[h] = 1'b0;
        wait_start[h] = cycle;
      end
    end
  endtask

  // Raise hart 0's timer, software and external lines in turn, from hart 0's
  // first region mark. Each waits until the previous handler has returned and
  // the program has enabled interrupts again, then for a random gap.
  task automatic pace();
    logic idle;
    if (mark_valid_i[0] === 1'b1) marks++;
    if (marks != 1 || paced >= pace_count) return;
    idle = irq_level_i[LINES-1:0] == '0 && !waiting[0] &&
        bsm_ref_pkg::sb.model.mstatus[0][MSTATUS_MIE_BIT];
    if (!idle) return;
    if (gap_left != 0) begin
      gap_left--;
      return;
    end
    irq_raise_o[paced % LINES] <= 1'b1;
    $display("irq monitor: %s line of hart 0 raised at cycle %0d (%0d of %0d)",
             LINE_NAMES[paced%LINES], cycle + 1, paced + 1, pace_count);
    paced++;
    gap_left = $urandom_range(PACE_GAP_MAX, PACE_GAP_MIN);
  endtask

  // Print the figures and fail for lines not raised or interrupts not measured
  function automatic int unsigned report();
    string text;
    if (bound == 0 && pace_count == 0 && !mode_raise_set && !replay_raise_set) return 0;
    text = "";
    foreach (latencies[i]) text = {text, $sformatf(" %0d", latencies[i])};
    $display("irq monitor: %0d interrupts measured, worst %0d cycles, bound %0d, latencies:%s",
             latencies.size(), worst, bound, text);
    if (pace_count != 0 && paced < pace_count) begin
      $display("CHECK FAILED: irq monitor: %0d of %0d paced lines raised", paced, pace_count);
      failures++;
    end
    if (bound != 0 && pace_count != 0 && latencies.size() < pace_count) begin
      $display("CHECK FAILED: irq monitor: %0d of %0d paced interrupts measured", latencies.size(),
               pace_count);
      failures++;
    end
    if (mode_raise_armed) begin
      $display("CHECK FAILED: irq monitor: no accepted MODE write raised lines %h",
               mode_raise_lines);
      failures++;
    end
    if (replay_raise_armed) begin
      $display("CHECK FAILED: irq monitor: no replay event raised lines %h", replay_raise_lines);
      failures++;
    end
    if (bound != 0 && (mode_raise_set || replay_raise_set) && latencies.size() == 0) begin
      $display("CHECK FAILED: irq monitor: the raised lines were never taken");
      failures++;
    end
    return failures;
  endfunction

endmodule
