// Issue queue

module bsm_issue_queue
  import bsm_pkg::*;
#(
    parameter iq_sel_e QUEUE = IQ_A
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  config_e                                          cfg_i,
    input  iq_write_t     [  GROUP_WIDTH-1:0]                write_i,
    output logic          [  NUM_THREADS-1:0][ IQ_CNT_W-1:0] count_o,
    input  wakeup_t       [   NUM_WAKEUP-1:0]                wakeup_i,
    input  load_confirm_t                                    load_confirm_i,
    output wakeup_t       [NUM_IQ_WAKEUP-1:0]                wakeup_o,
    output issue_t        [              1:0]                issue_o,
    output logic          [              1:0]                cancel_o,
    input  logic                                             port0_ready_i,
    input  logic                                             mul_ready_i,
    input  logic                                             div_ready_i,
    input  flush_t        [  NUM_THREADS-1:0]                flush_i,
    input  br_clear_t     [              1:0]                br_clear_i,
    input  logic          [  NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_head_i,
    input  logic          [  NUM_THREADS-1:0]                sq_drained_i,
    output err_t                                             err_o
);

  localparam int unsigned NUM_PORTS = (QUEUE == IQ_B) ? 2 : 1;
  localparam int unsigned NUM_SRCS = 2;
  localparam bit WAKES_AT_SELECT = (QUEUE == IQ_A) || (QUEUE == IQ_B);
  localparam int unsigned SYNDROME_PORT_BIT = 8;
  localparam int unsigned SYNDROME_RF_BIT = 12;
  localparam int unsigned SYNDROME_QUEUE_LSB = 14;

  // Operand readiness. A speculative ready bit is usable only in the cycle
  // after the load's wakeup, because a consumer selected later would miss the
  // load's confirm in execute.
  typedef struct packed {
    logic ready;
    logic spec;
    logic spec_old;
  } src_state_t;

  typedef logic [NUM_SRCS-1:0][PREG_W-1:0] src_pregs_t;

  // Entry state
  logic        [ IQ_ENTRIES-1:0]                 valid_q;
  logic        [ IQ_ENTRIES-1:0]                 valid_d;
  iq_payload_t [ IQ_ENTRIES-1:0]                 entry_payload_q;
  iq_payload_t [ IQ_ENTRIES-1:0]                 entry_payload_d;
  logic        [ IQ_ENTRIES-1:0]                 entry_parity_q;
  logic        [ IQ_ENTRIES-1:0]                 entry_parity_d;
  src_state_t  [ IQ_ENTRIES-1:0][  NUM_SRCS-1:0] src_q;
  src_state_t  [ IQ_ENTRIES-1:0][  NUM_SRCS-1:0] src_d;
  logic        [ IQ_ENTRIES-1:0]                 parity_err_q;
  logic        [ IQ_ENTRIES-1:0]                 parity_err_d;
  logic        [ IQ_ENTRIES-1:0]                 err_reported_q;
  logic        [ IQ_ENTRIES-1:0]                 err_reported_d;

  // Per-entry decode
  logic        [ IQ_ENTRIES-1:0]                 entry_killed;
  logic        [ IQ_ENTRIES-1:0]                 entry_ready;
  logic        [ IQ_ENTRIES-1:0]                 entry_spec;
  logic        [ IQ_ENTRIES-1:0]                 entry_csr;
  logic        [ IQ_ENTRIES-1:0]                 head_ok_q;
  logic        [ IQ_ENTRIES-1:0]                 head_ok_d;
  logic        [ IQ_ENTRIES-1:0]                 parity_mismatch;

  // Allocation
  logic        [GROUP_WIDTH-1:0]                 write_request;
  logic        [GROUP_WIDTH-1:0]                 write_live;
  logic        [ IQ_ENTRIES-1:0]                 entry_granted;
  logic        [GROUP_WIDTH-1:0][IQ_ENTRIES-1:0] write_grant;
  iq_payload_t [GROUP_WIDTH-1:0]                 write_payload;
  logic        [GROUP_WIDTH-1:0]                 write_parity;

  // Select
  logic        [  NUM_PORTS-1:0][IQ_ENTRIES-1:0] select_request;
  logic        [  NUM_PORTS-1:0][IQ_ENTRIES-1:0] select_grant;
  logic        [  NUM_PORTS-1:0][IQ_ENTRIES-1:0] select_live;
  logic        [  NUM_PORTS-1:0][  IQ_IDX_W-1:0] select_index;

  // Register read stage
  logic        [  NUM_PORTS-1:0]                 rf_valid_q;
  logic        [  NUM_PORTS-1:0][  IQ_IDX_W-1:0] rf_index_q;
  logic        [  NUM_PORTS-1:0]                 rf_spec_q;
  logic        [     PREG_W-1:0]                 rf_prd_q;
  logic                                          rf_rd_used_q;
  logic        [  NUM_PORTS-1:0]                 rf_div_q;
  logic                                          rf_csr_q;
  logic        [  NUM_PORTS-1:0][    PREG_W-1:0] select_prd;
  logic        [  NUM_PORTS-1:0]                 select_rd_used;
  logic        [  NUM_PORTS-1:0]                 select_div;
  src_pregs_t  [  NUM_PORTS-1:0]                 select_prs;
  src_pregs_t  [  NUM_PORTS-1:0]                 rf_prs_q;
  iq_payload_t [  NUM_PORTS-1:0]                 rf_payload;
  logic        [  NUM_PORTS-1:0]                 rf_parity_ok;
  logic        [  NUM_PORTS-1:0]                 rf_killed;

  // Execute stage of speculative issues
  logic        [  NUM_PORTS-1:0]                 ex_spec_q;
  logic        [  NUM_PORTS-1:0][  IQ_IDX_W-1:0] ex_index_q;
  logic                                          ex_thread_q;
  br_mask_t                                      ex_mask_q;
  logic        [     PREG_W-1:0]                 ex_prd_q;
  logic                                          ex_rd_used_q;
  logic                                          ex_csr_q;
  logic                                          ex_confirm_hit;
  logic                                          ex_killed;

  logic        [NUM_THREADS-1:0]                 thread_clear;
  br_mask_t    [NUM_THREADS-1:0]                 clear_mask;
  logic        [NUM_THREADS-1:0][  IQ_CNT_W-1:0] count_q;
  logic        [NUM_THREADS-1:0][  IQ_CNT_W-1:0] count_d;
  err_t                                          err_q;
  err_t                                          err_d;

  // Next state of one source from the wakeup buses and the load confirm
  function automatic src_state_t update_src(src_state_t state, logic [PREG_W-1:0] preg,
                                            wakeup_t [NUM_WAKEUP-1:0] wakeup,
                                            load_confirm_t confirm);
    src_state_t next;
    logic       wake_firm;
    logic       wake_spec;
    logic       confirm_match;

    wake_firm = 1'b0;
    wake_spec = 1'b0;
    for (int bus = 0; bus < NUM_WAKEUP; bus++) begin
      if (wakeup[bus].valid && wakeup[bus].preg == preg) begin
        if (wakeup[bus].speculative) wake_spec = 1'b1;
        else wake_firm = 1'b1;
      end
    end
    confirm_match = confirm.valid && confirm.preg == preg;

    next = state;
    if (state.spec) next.spec_old = 1'b1;
    if (wake_firm || (confirm_match && confirm.hit)) begin
      next = '{ready: 1'b1, spec: 1'b0, spec_old: 1'b0};
    end else if (wake_spec && !(state.ready && !state.spec)) begin
      next = '{ready: 1'b1, spec: 1'b1, spec_old: 1'b0};
    end else if (confirm_match) begin
      next = '0;
    end
    return next;
  endfunction

  // Collect checkpoint releases per thread
  always_comb begin
    for (int thread = 0; thread < NUM_THREADS; thread++) begin
      clear_mask[thread]   = ~mask_cleared(br_clear_i, thread[0], '1);
      thread_clear[thread] = |clear_mask[thread];
    end
  end

  // Decode every entry
  always_comb begin
    for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
      iq_payload_t payload;
      logic [NUM_SRCS-1:0] used;
      logic [NUM_SRCS-1:0] src_ok;

      payload = entry_payload_q[entry];
      used = {payload.rs2_used, payload.rs1_used};
      for (int src = 0; src < NUM_SRCS; src++) begin
        src_ok[src] = !used[src] || (src_q[entry][src].ready && !src_q[entry][src].spec_old);
      end
      entry_ready[entry] = &src_ok;
      entry_spec[entry] = (used[0] && src_q[entry][0].spec) || (used[1] && src_q[entry][1].spec);
      entry_csr[entry] = QUEUE == IQ_B && payload.fu == FU_CSR;
      entry_killed[entry] = valid_q[entry] && is_killed(flush_i, payload.thread, payload.br_mask);
      parity_mismatch[entry] = valid_q[entry] && ((^payload) != entry_parity_q[entry]);
    end
  end

  // Build select requests per port
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
        fu_e  fu;
        logic port_ok;
        fu = entry_payload_q[entry].fu;
        if (QUEUE == IQ_B && port == 1) begin
          port_ok = (fu == FU_MUL && mul_ready_i) || (fu == FU_DIV && div_ready_i && !(|rf_div_q));
        end else if (QUEUE == IQ_B) begin
          // Keep the cycle after a CSR select free for its late writeback
          port_ok = port0_ready_i && !(fu inside {FU_MUL, FU_DIV}) && !rf_csr_q;
        end else begin
          port_ok = port0_ready_i;
        end
        select_request[port][entry] = valid_q[entry] &&
            !parity_err_q[entry] && entry_ready[entry] && head_ok_q[entry] && port_ok;
      end
    end
  end

  bsm_iq_age #(
      .NUM_PORTS(NUM_PORTS)
  ) u_age (
      .clk_i,
      .rst_ni,
      .write_i  (write_grant),
      .request_i(select_request),
      .grant_o  (select_grant)
  );

  // Drop grants of killed entries and pick the fields register read needs early
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      select_live[port] = select_grant[port] & ~entry_killed;
      select_index[port] = '0;
      select_prd[port] = '0;
      select_rd_used[port] = 1'b0;
      select_div[port] = 1'b0;
      select_prs[port] = '0;
      for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
        if (select_grant[port][entry]) begin
          select_index[port] = select_index[port] | IQ_IDX_W'(entry);
          select_prd[port] = select_prd[port] | entry_payload_q[entry].prd;
          select_rd_used[port] = select_rd_used[port] | entry_payload_q[entry].rd_used;
          select_div[port] = select_div[port] | (entry_payload_q[entry].fu == FU_DIV);
          select_prs[port] = select_prs[port] |
              {entry_payload_q[entry].prs2, entry_payload_q[entry].prs1};
        end
      end
    end
  end

  // Settle speculative issues in execute. The confirm in this cycle belongs to
  // the load whose wakeup the consumer was selected on, because wakeups and
  // confirms of the single load port are three cycles apart, so its register
  // is not compared here.
  assign ex_confirm_hit = load_confirm_i.valid && load_confirm_i.hit;
  assign ex_killed = is_killed(flush_i, ex_thread_q, ex_mask_q);

  always_comb begin
    cancel_o = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cancel_o[port] = ex_spec_q[port] && !ex_confirm_hit;
    end
  end

  // Broadcast single-cycle results at select, and those of confirmed load
  // consumers and of CSR instructions in execute. ALU 1 completes a CSR
  // instruction a cycle late, so its wakeup moves to execute.
  always_comb begin
    wakeup_o = '0;
    if (WAKES_AT_SELECT) begin
      for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
        if (select_live[0][entry] && !entry_spec[entry] && !entry_csr[entry] &&
            entry_payload_q[entry].rd_used) begin
          wakeup_o[0].valid = 1'b1;
        end
      end
    end
    if (WAKES_AT_SELECT) wakeup_o[0].preg = select_prd[0];
    if (WAKES_AT_SELECT && ((ex_spec_q[0] && ex_confirm_hit) || ex_csr_q) && ex_rd_used_q &&
        !ex_killed) begin
      wakeup_o[1].valid = 1'b1;
    end
    if (WAKES_AT_SELECT) wakeup_o[1].preg = ex_prd_q;
  end

  // Read the selected payload in register read and check it again. The
  // source registers come from flops set at select, which takes the payload
  // read off the register-file address.
  always_comb begin
    issue_o = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      iq_payload_t raw;
      raw = entry_payload_q[rf_index_q[port]];
      rf_parity_ok[port] = (^raw) == entry_parity_q[rf_index_q[port]];
      rf_killed[port] = is_killed(flush_i, raw.thread, raw.br_mask);
      rf_payload[port] = raw;
      rf_payload[port].br_mask = raw.br_mask & ~clear_mask[raw.thread];
      rf_payload[port].prs1 = rf_prs_q[port][0];
      rf_payload[port].prs2 = rf_prs_q[port][1];
      issue_o[port].valid = rf_valid_q[port] && !rf_killed[port] && rf_parity_ok[port];
      issue_o[port].payload = rf_payload[port];
    end
  end

  // Take writes from dispatch. A write that this cycle's flush removes still
  // takes an entry but leaves it free, which keeps the flush out of the
  // allocation and age paths.
  always_comb begin
    for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
      write_payload[slot] = write_i[slot].payload;
      write_payload[slot].br_mask = write_i[slot].payload.br_mask &
          ~clear_mask[write_i[slot].payload.thread];
      write_parity[slot] = (^write_i[slot].payload) ^
          (^(write_i[slot].payload.br_mask & clear_mask[write_i[slot].payload.thread]));
      write_request[slot] = write_i[slot].valid;
      write_live[slot] = write_i[slot].valid &&
          !is_killed(flush_i, write_i[slot].payload.thread, write_i[slot].payload.br_mask);
    end
  end

  bsm_iq_alloc u_alloc (
      .free_i   (~valid_q),
      .request_i(write_request),
      .grant_o  (write_grant)
  );

  // Compute the next state of every entry
  always_comb begin
    iq_payload_t payload;
    br_mask_t cleared;
    src_state_t ready1;
    src_state_t ready2;
    src_state_t [NUM_SRCS-1:0] current_src;

    ready1 = '0;
    ready2 = '0;
    for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
      payload = entry_payload_q[entry];
      cleared = payload.br_mask & clear_mask[payload.thread];
      valid_d[entry] = valid_q[entry];
      entry_granted[entry] = 1'b0;
      entry_payload_d[entry] = payload;
      entry_payload_d[entry].br_mask = payload.br_mask & ~cleared;
      entry_parity_d[entry] = entry_parity_q[entry] ^ (^cleared);
      current_src = src_q[entry];

      // Free at select. A speculative issue keeps its entry, and its operand,
      // aged by then, blocks a second select until the load confirm.
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (select_grant[port][entry] && !entry_spec[entry]) valid_d[entry] = 1'b0;
      end

      // Free or reopen speculative issues in execute. A cancelled entry drops
      // its speculative operands before this cycle's wakeups are applied, so a
      // data return in the same cycle is kept.
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ex_spec_q[port] && ex_index_q[port] == IQ_IDX_W'(entry)) begin
          if (ex_confirm_hit) begin
            valid_d[entry] = 1'b0;
          end else begin
            for (int src = 0; src < NUM_SRCS; src++) begin
              if (current_src[src].spec) current_src[src] = '0;
            end
          end
        end
      end

      src_d[entry][0] = update_src(current_src[0], payload.prs1, wakeup_i, load_confirm_i);
      src_d[entry][1] = update_src(current_src[1], payload.prs2, wakeup_i, load_confirm_i);

      if (entry_killed[entry]) valid_d[entry] = 1'b0;

      // Write a new micro-op, seeing this cycle's wakeups
      for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
        if (write_grant[slot][entry]) begin
          ready1 = '{ready: write_i[slot].prs1_ready, spec: 1'b0, spec_old: 1'b0};
          ready2 = '{ready: write_i[slot].prs2_ready, spec: 1'b0, spec_old: 1'b0};
          entry_granted[entry] = 1'b1;
          valid_d[entry] = write_live[slot];
          entry_payload_d[entry] = write_payload[slot];
          entry_parity_d[entry] = write_parity[slot];
          src_d[entry][0] = update_src(ready1, write_payload[slot].prs1, wakeup_i, load_confirm_i);
          src_d[entry][1] = update_src(ready2, write_payload[slot].prs2, wakeup_i, load_confirm_i);
        end
      end
    end
  end

  // Check the reorder-buffer head for the next cycle's select. A head-only
  // micro-op stays at the head, and its thread's store queue stays drained,
  // until it issues or is killed, so a check a cycle old is still true. This
  // keeps the head comparison out of the select and wakeup loop. A written
  // entry takes the check of its write slot, which keeps allocation out of
  // the comparison.
  function automatic logic at_head(logic head_only, logic thread, logic [ROB_IDX_W-1:0] rob_idx,
                                   fu_e fu, logic [NUM_THREADS-1:0][ROB_IDX_W-1:0] rob_head,
                                   logic [NUM_THREADS-1:0] sq_drained);
    logic is_mem;
    is_mem = fu inside {FU_LOAD, FU_STORE, FU_AMO};
    return !head_only || (rob_idx == rob_head[thread] && (!is_mem || sq_drained[thread]));
  endfunction

  always_comb begin
    logic [GROUP_WIDTH-1:0] write_head_ok;
    for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
      write_head_ok[slot] = at_head(
        write_i[slot].payload.head_only,
        write_i[slot].payload.thread,
        write_i[slot].payload.rob_idx,
        write_i[slot].payload.fu,
        rob_head_i,
        sq_drained_i
      );
    end
    for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
      head_ok_d[entry] = at_head(
        entry_payload_q[entry].head_only,
        entry_payload_q[entry].thread,
        entry_payload_q[entry].rob_idx,
        entry_payload_q[entry].fu,
        rob_head_i,
        sq_drained_i
      );
      for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
        if (write_grant[slot][entry]) head_ok_d[entry] = write_head_ok[slot];
      end
    end
  end

  // Block an entry from the cycle after its parity error is seen. The error
  // bit of an entry that leaves in this cycle stays set for one more cycle,
  // and every use tests it with the entry's valid, which keeps select and
  // kills out of the check.
  assign parity_err_d   = (valid_q & parity_err_q) | parity_mismatch;
  assign err_reported_d = parity_err_d & err_reported_q;

  // Count entries per thread. Entries freed in this cycle are still counted,
  // which keeps select and kills out of the count path. Dispatch only waits a
  // cycle longer for them.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [ IQ_ENTRIES-1:0] held;
      logic [GROUP_WIDTH-1:0] written;
      for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
        held[entry] = valid_q[entry] && (entry_payload_q[entry].thread == t[0]);
      end
      for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
        written[slot] = write_live[slot] && (write_i[slot].payload.thread == t[0]);
      end
      count_d[t] = IQ_CNT_W'($countones(held)) + IQ_CNT_W'($countones(written));
    end
  end

  // Report one parity error per cycle, register-read checks first
  always_comb begin
    err_d = '0;
    for (int entry = IQ_ENTRIES - 1; entry >= 0; entry--) begin
      if (valid_q[entry] && parity_err_q[entry] && !err_reported_q[entry]) begin
        err_d.valid = 1'b1;
        err_d.kind = ERR_IQ_PARITY;
        err_d.thread = entry_payload_q[entry].thread;
        err_d.syndrome = '0;
        err_d.syndrome[SYNDROME_QUEUE_LSB+:2] = QUEUE;
        err_d.syndrome[IQ_IDX_W-1:0] = IQ_IDX_W'(entry);
      end
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (rf_valid_q[port] && !rf_parity_ok[port] && !rf_killed[port]) begin
        err_d.valid = 1'b1;
        err_d.kind = ERR_IQ_PARITY;
        err_d.thread = rf_payload[port].thread;
        err_d.syndrome = '0;
        err_d.syndrome[SYNDROME_QUEUE_LSB+:2] = QUEUE;
        err_d.syndrome[SYNDROME_RF_BIT] = 1'b1;
        err_d.syndrome[SYNDROME_PORT_BIT] = port[0];
        err_d.syndrome[IQ_IDX_W-1:0] = rf_index_q[port];
      end
    end
  end

  // Mark the background error that is reported this cycle
  logic [IQ_ENTRIES-1:0] report_now;
  always_comb begin
    report_now = '0;
    if (!(|(rf_valid_q & ~rf_parity_ok & ~rf_killed))) begin
      for (int entry = IQ_ENTRIES - 1; entry >= 0; entry--) begin
        if (valid_q[entry] && parity_err_q[entry] && !err_reported_q[entry]) begin
          report_now = IQ_ENTRIES'(1) << entry;
        end
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_ok_q <= '0;
      src_q <= '0;
      parity_err_q <= '0;
      err_reported_q <= '0;
      rf_valid_q <= '0;
      rf_index_q <= '0;
      rf_prs_q <= '0;
      rf_spec_q <= '0;
      rf_prd_q <= '0;
      rf_rd_used_q <= '0;
      rf_div_q <= '0;
      rf_csr_q <= 1'b0;
      ex_spec_q <= '0;
      ex_index_q <= '0;
      ex_thread_q <= '0;
      ex_mask_q <= '0;
      ex_prd_q <= '0;
      ex_rd_used_q <= '0;
      ex_csr_q <= 1'b0;
      count_q <= '0;
      err_q <= '0;
    end else begin
      valid_q <= valid_d;
      head_ok_q <= head_ok_d;
      src_q <= src_d;
      parity_err_q <= parity_err_d;
      err_reported_q <= err_reported_d | (report_now & parity_err_d);
      for (int port = 0; port < NUM_PORTS; port++) begin
        rf_valid_q[port] <= |select_live[port];
        rf_spec_q[port]  <= |(select_grant[port] & entry_spec);
        rf_div_q[port]   <= |select_live[port] && select_div[port];
        if (|select_grant[port]) begin
          rf_index_q[port] <= select_index[port];
          rf_prs_q[port]   <= select_prs[port];
        end
      end
      rf_csr_q <= |(select_live[0] & entry_csr);
      if (|select_grant[0]) begin
        rf_prd_q <= select_prd[0];
        rf_rd_used_q <= select_rd_used[0];
      end

      // Carry speculative issues into execute for the confirm
      ex_spec_q <= rf_valid_q & rf_spec_q & ~rf_killed & rf_parity_ok;
      ex_csr_q  <= rf_csr_q && !rf_spec_q[0] && !rf_killed[0] && rf_parity_ok[0];
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rf_valid_q[port]) ex_index_q[port] <= rf_index_q[port];
      end
      if (rf_valid_q[0]) begin
        ex_thread_q <= rf_payload[0].thread;
        ex_mask_q <= rf_payload[0].br_mask;
        ex_prd_q <= rf_prd_q;
        ex_rd_used_q <= rf_rd_used_q;
      end
      count_q <= count_d;
      err_q   <= err_d;
    end
  end

  // Payload storage, written at dispatch and on checkpoint releases
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
      if (entry_granted[entry] || (|thread_clear)) begin
        entry_payload_q[entry] <= entry_payload_d[entry];
        entry_parity_q[entry]  <= entry_parity_d[entry];
      end
    end
  end

  assign count_o = count_q;
  assign err_o   = err_q;

  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

endmodule
