// Held accesses during a mode switch

module bsm_switch_access_monitor
  import bsm_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input longint unsigned                    cycle_i,
    input logic                               psel_i,
    input logic                               penable_i,
    input logic                               pwrite_i,
    input logic             [APB_ADDR_W-1:0]  paddr_i,
    input logic             [APB_DATA_W-1:0]  pwdata_i,
    input logic             [APB_DATA_W-1:0]  prdata_i,
    input logic                               pready_i,
    input logic                               pslverr_i,
    input logic                               ifetch_req_valid_i,
    input logic                               ifetch_req_ready_i,
    input logic                               req_valid_i,
    input logic                               req_ready_i,
    input logic             [ DMEM_ID_W-1:0]  req_id_i,
    input dmem_op_e                           req_op_i,
    input logic                               req_hart_i,
    input logic                               req_device_i,
    input logic             [      XLEN-1:0]  req_addr_i,
    input logic                               rsp_valid_i,
    input logic             [ DMEM_ID_W-1:0]  rsp_id_i,
    input logic             [      XLEN-1:0]  rsp_rdata_i,
    input logic                               rsp_error_i,
    input logic                               fault_fatal_i,
    input logic                               fault_event_valid_i,
    input event_class_e                       fault_event_class_i,
    input logic                               mode_redundant_i
);

  localparam int unsigned IDS = 1 << DMEM_ID_W;
  localparam int unsigned PRINTED_FAILURES = 10;
  localparam int unsigned MAX_PENDING = 16;

  // A RECOVERY or REPLAY pulse comes three cycles after the detection, four
  // for rename. The sequencer may let accesses go from the detection on, so
  // a request sent in the three cycles before a pulse, or in its cycle, is
  // taken as part of the recovery wait.
  localparam int unsigned RECOVERY_GRACE = 3;

  localparam logic [XLEN-1:0] COUNTER_DWORD = 64'h1000_0010;
  localparam logic [XLEN-1:0] SCRATCH_BASE = 64'h1000_0100;
  localparam logic [XLEN-1:0] SCRATCH_END = 64'h1000_0200;

  logic enabled;
  logic counting;
  logic [XLEN-1:0] count_addr;
  int unsigned met_required;

  // Switch window
  logic checking;
  logic window_open;
  logic window_redundant;
  logic mode_last;
  int unsigned switches;
  int unsigned recovered;
  int unsigned met;
  longint unsigned window_start;
  logic [APB_DATA_W-1:0] window_value;
  int unsigned window_outstanding;
  int unsigned window_offers;
  int unsigned window_sends;

  // Request offered in the first cycle of a switch, exempt until accepted
  logic first_offered;
  dmem_op_e first_op;
  logic first_hart;
  logic [XLEN-1:0] first_addr;
  int unsigned exempted;

  // Fetch requests loaded after the stop
  logic fetch_waiting;

  // Held violations, confirmed once no recovery pulse can excuse them
  longint unsigned pending_cycle[$];
  string pending_text[$];
  int unsigned dismissed;

  // Requests outstanding at the port
  logic outstanding[IDS];
  logic held_kind[IDS];
  logic hart0_sc[IDS];

  // Accepted requests of hart 0, for the program's counts
  int unsigned counter_loads;
  int unsigned scratch_stores;
  int unsigned amos;
  int unsigned sc_successes;

  int unsigned failures;

  initial begin
    enabled = $test$plusargs("SWITCH_ACCESS");
    counting = $value$plusargs("SWITCH_ACCESS_COUNT=%h", count_addr);
    met_required = 0;
    void'($value$plusargs("SWITCH_ACCESS_MET=%d", met_required));
    if (enabled) begin
      $display("switch access: no AMO, SC or device request, nor a redundant LR, %s",
               "from a MODE write to the new configuration");
    end
    if (counting) $display("switch access: counts of hart 0 checked against %h", count_addr);
    checking = 1'b0;
    window_open = 1'b0;
    window_redundant = 1'b0;
    first_offered = 1'b0;
    exempted = 0;
    fetch_waiting = 1'b0;
    mode_last = 1'b0;
    switches = 0;
    recovered = 0;
    met = 0;
    dismissed = 0;
    counter_loads = 0;
    scratch_stores = 0;
    amos = 0;
    sc_successes = 0;
    failures = 0;
    for (int i = 0; i < IDS; i++) begin
      outstanding[i] = 1'b0;
      held_kind[i] = 1'b0;
      hart0_sc[i] = 1'b0;
    end
  end

  function automatic void fail(string message);
    failures++;
    if (failures <= PRINTED_FAILURES) begin
      $display("CHECK FAILED at cycle %0d: switch access: %s", cycle_i, message);
    end
  endfunction

  // A request that the stop must hold back. An LR is held only for a
  // redundant pair.
  function automatic logic held(dmem_op_e op, logic device, logic redundant);
    return device || op == DOP_AMO || op == DOP_SC || (redundant && op == DOP_LR);
  endfunction

  // The same access as the one offered in the first cycle. The identifier
  // is left out, because a waiting request can take another one, as seen
  // when an earlier identifier is freed while it waits.
  function automatic logic first_request();
    return req_op_i == first_op && req_hart_i == first_hart && req_addr_i == first_addr;
  endfunction

  function automatic string describe();
    return $sformatf("%s hart %0d id %0d addr %h%s", req_op_i.name(), req_hart_i, req_id_i,
                     req_addr_i, req_device_i ? " device" : "");
  endfunction

  function automatic int unsigned held_outstanding();
    int unsigned count;
    count = 0;
    for (int i = 0; i < IDS; i++) if (outstanding[i] && held_kind[i]) count++;
    return count;
  endfunction

  function automatic void close_window(string how);
    $display("switch access: switch %0d (MODE %h) from cycle %0d to %0d, %s: %0d held %s, %0d %s, %0d sent",
             switches, window_value, window_start, cycle_i, how, window_outstanding,
             "outstanding at the start", window_offers, "cycles offered", window_sends);
    window_open = 1'b0;
    checking = 1'b0;
    first_offered = 1'b0;
  endfunction

  // Sample in the middle of each cycle, when the ports and the testbench's
  // cycle count are settled
  always @(negedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      for (int i = 0; i < IDS; i++) outstanding[i] = 1'b0;
      if (window_open) close_window("cut off by reset");
      pending_cycle.delete();
      pending_text.delete();
      mode_last = 1'b0;
      fetch_waiting = 1'b0;
    end else begin
      logic sent;
      logic status_clear;
      logic fetch_new;
      logic exempt;

      sent = req_valid_i === 1'b1 && req_ready_i === 1'b1;
      status_clear = psel_i && penable_i && pready_i && !pwrite_i && !pslverr_i &&
          paddr_i == REG_STATUS && !prdata_i[STATUS_SWITCHING_BIT];
      fetch_new = ifetch_req_valid_i === 1'b1 && !fetch_waiting;

      // End the window once the configuration has changed. A switch that
      // keeps mode_redundant_o shows its end only by the first fetch request
      // loaded after the stop, which the resume sends, or by a STATUS read
      // with bit 2 clear. A fetch request loaded in the access phase of the
      // MODE write is still new on the port in the first cycle, so fetch
      // counts from the second cycle on.
      if (window_open && mode_redundant_i !== mode_last) begin
        close_window("mode output changed");
      end else if (window_open && checking && fetch_new && cycle_i >= window_start + 2) begin
        close_window("fetch restarted");
      end else if (window_open && status_clear) begin
        close_window("STATUS read clear");
      end
      if (window_open && fault_fatal_i === 1'b1) close_window("fatal stop");

      // Follow a held request offered in the first cycle until it is
      // accepted. Other requests may change or be withdrawn as usual.
      exempt = 1'b0;
      if (window_open && checking && first_offered) begin
        if (req_valid_i !== 1'b1 || !first_request()) begin
          fail($sformatf("%s offered in the first cycle of switch %0d was withdrawn before %s",
                         first_op.name(), switches, "it was accepted"));
          first_offered = 1'b0;
        end else begin
          exempt = 1'b1;
          if (sent) first_offered = 1'b0;
        end
      end else if (window_open && checking && cycle_i == window_start + 1 &&
                   req_valid_i === 1'b1 && held(req_op_i, req_device_i, window_redundant)) begin
        exempt = 1'b1;
        exempted++;
        first_offered = !sent;
        first_op = req_op_i;
        first_hart = req_hart_i;
        first_addr = req_addr_i;
        $display("switch access: %s offered in the first cycle of switch %0d, exempt until accepted",
                 describe(), switches);
      end

      // Check the request of this cycle against an open window
      if (window_open && !exempt && req_valid_i === 1'b1 &&
          held(req_op_i, req_device_i, window_redundant)) begin
        window_offers++;
        if (sent) window_sends++;
        if (checking && sent) begin
          if (pending_cycle.size() < MAX_PENDING) begin
            pending_cycle.push_back(cycle_i);
            pending_text.push_back($sformatf("%s sent in cycle %0d of switch %0d, %0d %s", describe(),
                                             cycle_i, switches, cycle_i - window_start,
                                             "cycles after the access phase of its MODE write"));
          end else begin
            fail($sformatf("%s sent in cycle %0d of switch %0d", describe(), cycle_i, switches));
          end
        end
      end

      // Excuse requests just ahead of a recovery, then stop for this switch
      if (fault_event_valid_i === 1'b1 &&
          (fault_event_class_i == EVENT_RECOVERY || fault_event_class_i == EVENT_REPLAY)) begin
        while (pending_cycle.size() > 0 && pending_cycle[0] + RECOVERY_GRACE >= cycle_i) begin
          $display("switch access: %s, taken as part of the recovery at cycle %0d", pending_text[0],
                   cycle_i);
          void'(pending_cycle.pop_front());
          void'(pending_text.pop_front());
          dismissed++;
        end
        if (window_open && checking) begin
          recovered++;
          checking = 1'b0;
          first_offered = 1'b0;
          $display("switch access: switch %0d waits for a recovery at cycle %0d, not checked further",
                   switches, cycle_i);
        end
      end
      while (pending_cycle.size() > 0 && pending_cycle[0] + RECOVERY_GRACE < cycle_i) begin
        fail(pending_text[0]);
        void'(pending_cycle.pop_front());
        void'(pending_text.pop_front());
      end

      // Open a window after the access phase of an accepted MODE write
      if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i && paddr_i == REG_MODE) begin
        if (window_open) fail("MODE write accepted while a switch is still open");
        switches++;
        window_open = enabled;
        checking = enabled;
        window_redundant = mode_redundant_i === 1'b1;
        window_start = cycle_i;
        window_value = pwdata_i;
        window_outstanding = held_outstanding();
        window_offers = 0;
        window_sends = 0;
        first_offered = 1'b0;
        if (window_outstanding != 0) met++;
      end
      mode_last = mode_redundant_i;
      fetch_waiting = ifetch_req_valid_i === 1'b1 && ifetch_req_ready_i !== 1'b1;

      // Follow requests to their responses
      if (rsp_valid_i === 1'b1) begin
        if (hart0_sc[rsp_id_i] && outstanding[rsp_id_i] && !rsp_error_i && rsp_rdata_i == '0) begin
          sc_successes++;
        end
        outstanding[rsp_id_i] = 1'b0;
        hart0_sc[rsp_id_i] = 1'b0;
      end
      if (sent) begin
        outstanding[req_id_i] = 1'b1;
        held_kind[req_id_i] = held(req_op_i, req_device_i, 1'b1);
        hart0_sc[req_id_i] = req_op_i == DOP_SC && !req_hart_i;
        if (!req_hart_i) begin
          if (req_device_i && req_op_i == DOP_LOAD && (req_addr_i >> 3) == (COUNTER_DWORD >> 3)) begin
            counter_loads++;
          end
          if (req_device_i && req_op_i == DOP_STORE && req_addr_i >= SCRATCH_BASE &&
              req_addr_i < SCRATCH_END) begin
            scratch_stores++;
          end
          if (req_op_i == DOP_AMO) amos++;
        end
      end
    end
  end

  // Compare with the program's counts and report the switches met
  function automatic int unsigned report();
    logic [XLEN-1:0] expected[4];
    if (!enabled && !counting) return 0;
    while (pending_cycle.size() > 0) begin
      fail(pending_text[0]);
      void'(pending_cycle.pop_front());
      void'(pending_text.pop_front());
    end
    if (window_open) $display("switch access: switch %0d still open at the end", switches);
    $display("switch access: %0d switches, %0d with a held access outstanding at the start, %0d %s",
             switches, met, recovered, "waited for a recovery");
    $display("switch access: %0d requests excused by a recovery, %0d %s", dismissed, exempted,
             "exempt as offered in the first cycle of a switch");
    if (enabled && met < met_required) begin
      fail($sformatf("%0d switches met an outstanding access, at least %0d required", met,
                     met_required));
    end
    if (counting) begin
      for (int i = 0; i < 4; i++) expected[i] = bsm_tb_mem_pkg::read_dword(count_addr + 8 * i);
      $display("switch access: hart 0 sent %0d counter loads, %0d device stores, %0d AMOs, %0d %s",
               counter_loads, scratch_stores, amos, sc_successes, "successful SCs");
      $display("switch access: the program counted %0d, %0d, %0d and %0d", expected[0], expected[1],
               expected[2], expected[3]);
      if (counter_loads != expected[0]) fail("counter loads differ from the program's count");
      if (scratch_stores != expected[1]) fail("device stores differ from the program's count");
      if (amos != expected[2]) fail("AMOs differ from the program's count");
      if (sc_successes != expected[3]) fail("successful SCs differ from the program's count");
      if (expected[0] + expected[1] + expected[2] + expected[3] == 0) begin
        fail("the program counted no access");
      end
    end
    return failures;
  endfunction

endmodule
