// Data port model

module bsm_dmem_model
  import bsm_pkg::*;
  import bsm_tb_mem_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    req_valid_i,
    output logic                                    req_ready_o,
    input  logic      [    DMEM_ID_W-1:0]           req_id_i,
    input  dmem_op_e                                req_op_i,
    input  amo_op_e                                 req_amo_i,
    input  logic                                    req_hart_i,
    input  logic                                    req_device_i,
    input  logic      [         XLEN-1:0]           req_addr_i,
    input  mem_size_e                               req_size_i,
    input  logic      [         XLEN-1:0]           req_wdata_i,
    input  logic      [  DMEM_STRB_W-1:0]           req_strb_i,
    output logic                                    rsp_valid_o,
    output logic      [    DMEM_ID_W-1:0]           rsp_id_o,
    output logic      [         XLEN-1:0]           rsp_rdata_o,
    output logic                                    rsp_error_o,
    // Device region side effects
    output logic      [  NUM_THREADS-1:0]           exit_valid_o,
    output logic      [  NUM_THREADS-1:0][XLEN-1:0] exit_code_o,
    output logic      [  NUM_THREADS-1:0]           mark_valid_o,
    output logic      [3*NUM_THREADS-1:0]           irq_level_o,
    // Interrupt lines that the testbench raises, applied at the next edge
    input  logic      [3*NUM_THREADS-1:0]           irq_raise_i
);

  localparam int unsigned NUM_MISS_REGS = 4;
  localparam int unsigned LINE_SHIFT = 6;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned MAX_SLOW = 8;

  typedef struct {
    logic [DMEM_ID_W-1:0] id;
    logic [XLEN-1:0] rdata;
    logic error;
    longint unsigned due;
    logic fixed;
    logic steered;
    longint unsigned accepted;
  } response_t;

  typedef struct {
    logic valid;
    logic [XLEN-1:0] line;
    longint unsigned due;
  } miss_reg_t;

  int unsigned miss_permille;
  int unsigned slow_count;
  logic slow_hart[MAX_SLOW];
  logic [XLEN-1:0] slow_dword[MAX_SLOW];
  int unsigned backpressure_permille;
  int unsigned miss_latency;
  int unsigned tick_period;
  logic trace;
  logic slow_exact;

  longint unsigned cycle;
  int unsigned seed;
  logic seeded;
  response_t pending[$];
  miss_reg_t miss_regs[NUM_MISS_REGS];
  logic [DMEM_IDS-1:0] id_busy;

  // Reservations, one per hart, on an aligned doubleword
  logic reservation_valid[NUM_THREADS];
  logic [XLEN-1:0] reservation_dword[NUM_THREADS];

  // Device state
  longint unsigned counter_ticks;
  int unsigned counter_reads[NUM_THREADS];
  logic [3*NUM_THREADS-1:0] irq_pending_level;
  int unsigned irq_delay;
  logic irq_update_pending;
  logic [NUM_THREADS-1:0] exit_seen;
  logic [NUM_THREADS-1:0][XLEN-1:0] exit_value;
  logic [NUM_THREADS-1:0] mark_seen;

  longint unsigned accesses;
  longint unsigned misses;
  longint unsigned merges;
  longint unsigned hart_accesses[NUM_THREADS];
  longint unsigned steered_answers;
  longint unsigned steered_late;
  longint unsigned steered_longest;

  // Throughput window, opened by the first mark of the last running hart
  typedef enum int {
    WINDOW_WAITING,
    WINDOW_OPEN,
    WINDOW_CLOSED
  } window_state_e;

  longint unsigned window_cycles;
  logic [NUM_THREADS-1:0] window_harts;
  logic [NUM_THREADS-1:0] window_marked;
  window_state_e window_state;
  longint unsigned window_end;

  // Other bus master, armed through the device registers
  logic master_armed;
  logic [XLEN-1:0] master_addr;
  logic [XLEN-1:0] master_data;
  longint unsigned master_countdown;
  longint unsigned other_writes;

  // Read knobs
  initial begin
    miss_permille = 50;
    backpressure_permille = 0;
    miss_latency = 30;
    tick_period = 4;
    void'($value$plusargs("DMISS=%d", miss_permille));
    void'($value$plusargs("DBACKPRESSURE=%d", backpressure_permille));
    if (!$test$plusargs("DBACKPRESSURE=")) begin
      void'($value$plusargs("BACKPRESSURE=%d", backpressure_permille));
    end
    void'($value$plusargs("DMISS_LATENCY=%d", miss_latency));
    void'($value$plusargs("TICK=%d", tick_period));
    trace = $test$plusargs("DMEM_TRACE");
    slow_exact = $test$plusargs("DSLOW_EXACT");
    if (miss_latency <= DMEM_HIT_LATENCY) miss_latency = DMEM_HIT_LATENCY + 1;
    if (tick_period == 0) tick_period = 1;
    read_slow_accesses();
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    seeded = 1'b0;
    cycle = 0;
    accesses = 0;
    misses = 0;
    merges = 0;
    for (int h = 0; h < NUM_THREADS; h++) hart_accesses[h] = 0;
    steered_answers = 0;
    steered_late = 0;
    steered_longest = 0;
    other_writes = 0;
    window_cycles = 0;
    window_harts = '1;
    void'($value$plusargs("WINDOW=%d", window_cycles));
    void'($value$plusargs("HARTS=%h", window_harts));
  end

  // Doublewords that one hart always misses on, as +DSLOW=hart:addr,... with
  // the address in hex
  function automatic void read_slow_accesses();
    string text;
    int position;
    logic [XLEN-1:0] address;
    slow_count = 0;
    if (!$value$plusargs("DSLOW=%s", text)) return;
    position = 0;
    while (position < text.len() && slow_count < MAX_SLOW) begin
      string item;
      int stop;
      stop = position;
      while (stop < text.len() && text.getc(stop) != ",") stop++;
      item = text.substr(position, stop - 1);
      if (item.len() < 3 || item.getc(1) != ":") $fatal(1, "+DSLOW item %s is not hart:addr", item);
      slow_hart[slow_count] = item.substr(0, 0).atoi() != 0;
      void'($sscanf(item.substr(2, item.len() - 1), "%h", address));
      slow_dword[slow_count] = address >> 3;
      $display("dmem: hart %0d misses on every access to %h", slow_hart[slow_count],
               slow_dword[slow_count] << 3);
      slow_count++;
      position = stop + 1;
    end
  endfunction

  function automatic logic slow_access(logic hart, logic [XLEN-1:0] addr);
    for (int i = 0; i < int'(slow_count); i++) begin
      if (slow_hart[i] == hart && slow_dword[i] == (addr >> 3)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic slot_held(longint unsigned due);
    foreach (pending[i]) if (pending[i].fixed && pending[i].due == due) return 1'b1;
    return 1'b0;
  endfunction

  // Count a steered answer that goes on the port in the next cycle. With
  // +DSLOW_EXACT one that comes later than its latency fails the run.
  function automatic void count_steered(response_t response);
    longint unsigned latency;
    latency = cycle + 1 - response.accepted;
    steered_answers++;
    if (latency > steered_longest) steered_longest = latency;
    if (cycle + 1 > response.due) begin
      steered_late++;
      if (slow_exact) begin
        $display("CHECK FAILED at cycle %0d: dmem: steered answer id %0d came %0d cycles %s",
                 cycle + 1, response.id, latency, "after acceptance, later than its latency");
      end
    end
  endfunction

  function automatic int unsigned report();
    $display("dmem: %0d steered answers, %0d late, longest %0d cycles after acceptance",
             steered_answers, steered_late, steered_longest);
    return slow_exact ? int'(steered_late) : 0;
  endfunction

  function automatic logic [DMEM_STRB_W-1:0] size_strb(logic [XLEN-1:0] addr, mem_size_e size);
    logic [DMEM_STRB_W-1:0] mask;
    mask = DMEM_STRB_W'((1 << (1 << size)) - 1);
    return mask << addr[2:0];
  endfunction

  function automatic logic misaligned(logic [XLEN-1:0] addr, mem_size_e size);
    return (addr & XLEN'((1 << size) - 1)) != '0;
  endfunction

  // Atomic update of one lane, returns the new doubleword
  function automatic logic [XLEN-1:0] amo_update(amo_op_e op, logic [XLEN-1:0] old_dword,
                                                 logic [XLEN-1:0] wdata, logic [XLEN-1:0] addr,
                                                 mem_size_e size);
    logic [XLEN-1:0] old_value;
    logic [XLEN-1:0] operand;
    logic [XLEN-1:0] result;
    logic [XLEN-1:0] updated;
    int shift;

    shift = (size == SIZE_W) ? 8 * int'(addr[2:0]) : 0;
    old_value = old_dword >> shift;
    operand = wdata >> shift;
    if (size == SIZE_W) begin
      old_value = {{32{old_value[31]}}, old_value[31:0]};
      operand   = {{32{operand[31]}}, operand[31:0]};
    end

    case (op)
      AMO_ADD:  result = old_value + operand;
      AMO_SWAP: result = operand;
      AMO_XOR:  result = old_value ^ operand;
      AMO_OR:   result = old_value | operand;
      AMO_AND:  result = old_value & operand;
      AMO_MIN:  result = ($signed(old_value) < $signed(operand)) ? old_value : operand;
      AMO_MAX:  result = ($signed(old_value) > $signed(operand)) ? old_value : operand;
      AMO_MINU: begin
        if (size == SIZE_W) result = (old_value[31:0] < operand[31:0]) ? old_value : operand;
        else result = (old_value < operand) ? old_value : operand;
      end
      AMO_MAXU: begin
        if (size == SIZE_W) result = (old_value[31:0] > operand[31:0]) ? old_value : operand;
        else result = (old_value > operand) ? old_value : operand;
      end
      default: begin
        $error("dmem: unknown AMO function %0d", op);
        result = old_value;
      end
    endcase

    updated = old_dword;
    if (size == SIZE_W) updated[shift+:32] = result[31:0];
    else updated = result;
    return updated;
  endfunction

  // Clear the reservations of other harts on a written doubleword
  function automatic void clear_other_reservations(logic hart, logic [XLEN-1:0] addr);
    for (int h = 0; h < NUM_THREADS; h++) begin
      if (h != int'(hart) && reservation_valid[h] && reservation_dword[h] == (addr >> 3)) begin
        reservation_valid[h] = 1'b0;
      end
    end
  endfunction

  // Device register access, performed at acceptance
  function automatic logic device_access(logic hart, dmem_op_e op, logic [XLEN-1:0] addr,
                                         logic [XLEN-1:0] wdata, logic [DMEM_STRB_W-1:0] strb,
                                         output logic [XLEN-1:0] rdata);
    logic [11:0] offset;
    logic [XLEN-1:0] value;
    logic [XLEN-1:0] store_value;
    int shift;

    offset = addr[11:0] & 12'hff8;
    shift  = 8 * int'(addr[2:0]);
    rdata  = '0;
    if (op != DOP_LOAD && op != DOP_STORE) return 1'b1;

    // Collect the stored bytes as a value of the access size
    store_value = '0;
    for (int i = 0; i < DMEM_STRB_W; i++) begin
      if (strb[i]) store_value[8*i+:8] = wdata[8*i+:8];
    end
    store_value = store_value >> shift;

    case (offset)
      DEV_EXIT0, DEV_EXIT1: begin
        if (op == DOP_STORE) begin
          int target;
          target = (offset == DEV_EXIT0) ? 0 : 1;
          if (target != int'(hart)) begin
            $error("dmem: hart %0d wrote the exit register of hart %0d", hart, target);
          end
          exit_seen[target]  = 1'b1;
          exit_value[target] = store_value;
        end
      end
      DEV_COUNTER: begin
        if (op == DOP_LOAD) begin
          counter_reads[hart]++;
          value = {32'(counter_reads[hart]), 32'(counter_ticks)};
          counter_ticks = 0;
          rdata = value;
          bsm_ref_pkg::sb.device_read(int'(hart), addr, rdata);
        end
      end
      DEV_IRQ: begin
        if (op == DOP_STORE) begin
          irq_pending_level = store_value[3*NUM_THREADS-1:0];
          irq_delay = int'(store_value[31:16]);
          irq_update_pending = 1'b1;
        end else begin
          rdata = XLEN'(irq_level_o);
          bsm_ref_pkg::sb.device_read(int'(hart), addr, rdata);
        end
      end
      DEV_MARK: begin
        if (op == DOP_STORE) begin
          mark_seen[hart] = 1'b1;
          window_marked[hart] = 1'b1;
        end
      end
      DEV_MASTER_ADDR: begin
        if (op == DOP_STORE) master_addr = store_value;
      end
      DEV_MASTER_DATA: begin
        if (op == DOP_STORE) master_data = store_value;
      end
      DEV_MASTER_DELAY: begin
        if (op == DOP_STORE) begin
          master_armed = 1'b1;
          master_countdown = store_value;
        end
      end
      DEV_WINDOW: begin
        if (op == DOP_LOAD) begin
          rdata = XLEN'(window_cycles == 0 || window_state == WINDOW_CLOSED);
          bsm_ref_pkg::sb.device_read(int'(hart), addr, rdata);
        end
      end
      bsm_apb_mailbox_pkg::DEV_APB_COMMAND: begin
        if (op == DOP_STORE) bsm_apb_mailbox_pkg::command(store_value);
      end
      bsm_apb_mailbox_pkg::DEV_APB_DATA: begin
        if (op == DOP_STORE) bsm_apb_mailbox_pkg::set_data(store_value);
      end
      bsm_apb_mailbox_pkg::DEV_APB_RESULT: begin
        if (op == DOP_LOAD) begin
          rdata = bsm_apb_mailbox_pkg::result();
          bsm_ref_pkg::sb.device_read(int'(hart), addr, rdata);
        end
      end
      bsm_ref_pkg::DEVICE_ERROR_ADDR[11:0]: begin
        if (op == DOP_LOAD) return 1'b1;
      end
      default: begin
        if (op == DOP_LOAD) bsm_ref_pkg::sb.device_read(int'(hart), addr, rdata);
      end
    endcase
    return 1'b0;
  endfunction

  // Memory access, performed at acceptance
  function automatic logic memory_access(
      logic hart, dmem_op_e op, amo_op_e amo, logic [XLEN-1:0] addr, mem_size_e size,
      logic [XLEN-1:0] wdata, logic [DMEM_STRB_W-1:0] strb, output logic [XLEN-1:0] rdata);
    logic [XLEN-1:0] old_dword;
    logic success;
    logic shared;

    rdata = '0;
    if (!is_ram(addr)) return 1'b1;
    old_dword = read_dword(addr);

    shared = bsm_ref_pkg::bsm_shared_memory::contains(addr);
    case (op)
      DOP_LOAD: rdata = old_dword;
      DOP_STORE: begin
        write_dword(addr, wdata, strb);
        clear_other_reservations(hart, addr);
        if (shared) bsm_ref_pkg::sb.shared_write(int'(hart), addr, strb, old_dword, read_dword(addr),
                                                 1'b0);
      end
      DOP_AMO: begin
        rdata = old_dword;
        write_dword(addr, amo_update(amo, old_dword, wdata, addr, size), '1);
        clear_other_reservations(hart, addr);
        if (shared) begin
          bsm_ref_pkg::sb.shared_write(int'(hart), addr, strb, old_dword, read_dword(addr), 1'b1);
          bsm_ref_pkg::sb.shared_atomic(int'(hart), bsm_ref_pkg::ATOMIC_AMO, addr, old_dword, 1'b1,
                                        1'b1);
        end
      end
      DOP_LR: begin
        rdata = old_dword;
        reservation_valid[hart] = 1'b1;
        reservation_dword[hart] = addr >> 3;
        if (shared) begin
          bsm_ref_pkg::sb.shared_atomic(int'(hart), bsm_ref_pkg::ATOMIC_LR, addr, old_dword, 1'b0,
                                        1'b1);
        end
      end
      DOP_SC: begin
        success = reservation_valid[hart] && reservation_dword[hart] == (addr >> 3);
        reservation_valid[hart] = 1'b0;
        if (success) begin
          write_dword(addr, wdata, strb);
          clear_other_reservations(hart, addr);
          if (shared) begin
            bsm_ref_pkg::sb.shared_write(int'(hart), addr, strb, old_dword, read_dword(addr),
                                         1'b1);
          end
        end
        if (shared) begin
          bsm_ref_pkg::sb.shared_atomic(int'(hart), bsm_ref_pkg::ATOMIC_SC, addr, old_dword, success,
                                        success);
        end
        rdata = XLEN'(!success);
      end
      default:  $error("dmem: unknown operation %0d", op);
    endcase
    return 1'b0;
  endfunction

  // Write of the other bus master, which clears every reservation on the
  // doubleword
  function automatic void other_master_write(logic [XLEN-1:0] addr, logic [XLEN-1:0] data);
    logic [XLEN-1:0] old_dword;
    old_dword = read_dword(addr);
    write_dword(addr, data, '1);
    for (int h = 0; h < NUM_THREADS; h++) begin
      if (reservation_valid[h] && reservation_dword[h] == (addr >> 3)) begin
        reservation_valid[h] = 1'b0;
      end
    end
    other_writes++;
    if (trace) $display("dmem %0d: other master writes %h to %h", cycle, data, addr);
    if (bsm_ref_pkg::bsm_shared_memory::contains(addr)) begin
      bsm_ref_pkg::sb.shared_write(bsm_ref_pkg::OTHER_MASTER, addr, '1, old_dword, data, 1'b0);
    end
  endfunction

  // Check one request against the port rules
  function automatic void check_request();
    if ($isunknown({req_id_i, req_op_i, req_hart_i, req_device_i, req_addr_i, req_size_i})) begin
      $error("dmem: request fields unknown at cycle %0d", cycle);
    end
    if (id_busy[req_id_i]) $error("dmem: id %0d reused while outstanding", req_id_i);
    if (pending.size() >= MAX_OUTSTANDING) begin
      $error("dmem: more than %0d requests outstanding at cycle %0d", MAX_OUTSTANDING, cycle);
    end
    if (misaligned(req_addr_i, req_size_i)) begin
      $error("dmem: misaligned access at %h size %0d", req_addr_i, req_size_i);
    end
    if (req_device_i != is_device(req_addr_i)) begin
      $error("dmem: device attribute %0d does not match address %h", req_device_i, req_addr_i);
    end
    if ((req_op_i == DOP_AMO || req_op_i == DOP_LR || req_op_i == DOP_SC) &&
        req_size_i != SIZE_W && req_size_i != SIZE_D) begin
      $error("dmem: atomic of size %0d", req_size_i);
    end
    if ((req_op_i == DOP_STORE || req_op_i == DOP_SC || req_op_i == DOP_AMO) &&
        req_strb_i != size_strb(
            req_addr_i, req_size_i
        )) begin
      $error("dmem: strobes %b do not match address %h size %0d", req_strb_i, req_addr_i,
             req_size_i);
    end
  endfunction

  // Accept requests, schedule responses. A hit returns exactly
  // DMEM_HIT_LATENCY cycles after acceptance and has the response slot. Misses
  // and accesses merged with them take the slots that hits leave free.
  always @(posedge clk_i or negedge rst_ni) begin
    // Seed this process from +SEED, so that a run repeats in any simulator
    if (!seeded) begin
      process::self().srandom(seed * 2 + 2);
      seeded = 1'b1;
    end

    if (!rst_ni) begin
      pending.delete();
      id_busy = '0;
      for (int m = 0; m < NUM_MISS_REGS; m++) miss_regs[m].valid = 1'b0;
      for (int h = 0; h < NUM_THREADS; h++) begin
        reservation_valid[h] = 1'b0;
        counter_reads[h] = 0;
      end
      master_armed = 1'b0;
      master_addr = '0;
      master_data = '0;
      master_countdown = 0;
      window_marked = '0;
      window_state = WINDOW_WAITING;
      window_end = 0;
      counter_ticks = 0;
      irq_pending_level = '0;
      irq_update_pending = 1'b0;
      irq_delay = 0;
      irq_level_o <= '0;
      req_ready_o <= 1'b1;
      rsp_valid_o <= 1'b0;
      rsp_id_o <= '0;
      rsp_rdata_o <= '0;
      rsp_error_o <= 1'b0;
      exit_valid_o <= '0;
      exit_code_o <= '0;
      mark_valid_o <= '0;
    end else begin
      cycle++;
      exit_seen  = '0;
      exit_value = '0;
      mark_seen  = '0;
      if (cycle % 64'(tick_period) == 0) counter_ticks++;

      // Release the id of the response that was on the port
      if (rsp_valid_o) id_busy[rsp_id_o] = 1'b0;

      // Free miss registers whose fill is done
      for (int m = 0; m < NUM_MISS_REGS; m++) begin
        if (miss_regs[m].valid && miss_regs[m].due <= cycle) miss_regs[m].valid = 1'b0;
      end

      // Write of the other master when its delay has run out
      if (master_armed) begin
        if (master_countdown == 0) begin
          other_master_write({master_addr[XLEN-1:3], 3'b000}, master_data);
          master_armed = 1'b0;
        end else begin
          master_countdown--;
        end
      end

      // Open and close the throughput window
      if (window_cycles != 0) begin
        if (window_state == WINDOW_WAITING && (window_marked & window_harts) == window_harts) begin
          window_state = WINDOW_OPEN;
          window_end   = cycle + window_cycles;
        end else if (window_state == WINDOW_OPEN && cycle >= window_end) begin
          window_state = WINDOW_CLOSED;
        end
      end

      // Apply a delayed interrupt control write and the raised lines
      if (irq_update_pending && irq_delay == 0) begin
        irq_level_o <= irq_pending_level | irq_raise_i;
        irq_update_pending = 1'b0;
      end else begin
        if (irq_update_pending) irq_delay--;
        if (irq_raise_i != '0) irq_level_o <= irq_level_o | irq_raise_i;
      end

      // Take a request
      if (req_valid_i && req_ready_o) begin
        response_t response;
        logic [XLEN-1:0] line;
        int merged_with;
        int free_reg;

        check_request();
        accesses++;
        hart_accesses[req_hart_i]++;
        response.id = req_id_i;
        response.fixed = 1'b1;
        response.steered = slow_access(req_hart_i, req_addr_i);
        response.accepted = cycle;
        response.due = cycle + 64'(DMEM_HIT_LATENCY);
        id_busy[req_id_i] = 1'b1;

        if (is_device(req_addr_i)) begin
          response.error = device_access(req_hart_i, req_op_i, req_addr_i, req_wdata_i, req_strb_i,
                                         response.rdata);

          // The error register and a steered device access answer as late as
          // a miss
          if ({req_addr_i[XLEN-1:3], 3'b000} == bsm_ref_pkg::DEVICE_ERROR_ADDR ||
              slow_access(req_hart_i, req_addr_i)) begin
            response.fixed = 1'b0;
            response.due = cycle + 64'(miss_latency);
          end
        end else begin
          response.error = memory_access(
            req_hart_i,
            req_op_i,
            req_amo_i,
            req_addr_i,
            req_size_i,
            req_wdata_i,
            req_strb_i,
            response.rdata
          );

          // A steered miss takes no miss register, so that the other hart's
          // accesses to the line still hit
          // A steered error answers as late as a miss too
          if (slow_access(req_hart_i, req_addr_i)) begin
            if (!response.error) misses++;
            response.fixed = 1'b0;
            response.due = cycle + 64'(miss_latency);
          end else if (!response.error) begin
            // Merge with an outstanding miss to the line, or miss at random
            line = req_addr_i >> LINE_SHIFT;
            merged_with = -1;
            free_reg = -1;
            for (int m = 0; m < NUM_MISS_REGS; m++) begin
              if (miss_regs[m].valid && miss_regs[m].line == line) merged_with = m;
              if (!miss_regs[m].valid && free_reg < 0) free_reg = m;
            end
            if (merged_with >= 0) begin
              // Answer no sooner than a hit, since the port allows no earlier
              // response and the fill may end in the next cycle
              merges++;
              response.fixed = 1'b0;
              response.due   = miss_regs[merged_with].due;
              if (response.due < cycle + 64'(DMEM_HIT_LATENCY)) begin
                response.due = cycle + 64'(DMEM_HIT_LATENCY);
              end
            end else if (free_reg >= 0 && $urandom_range(999) < miss_permille) begin
              misses++;
              response.fixed = 1'b0;
              response.due = cycle + 64'(miss_latency);
              miss_regs[free_reg] = '{valid: 1'b1, line: line, due: response.due};
            end
          end
        end

        // Keep a steered answer's cycle with +DSLOW_EXACT. A hit due in a
        // cycle that a steered answer holds waits for the next free cycle.
        if (slow_exact && response.steered) begin
          response.fixed = 1'b1;
        end else if (slow_exact && response.fixed && slot_held(response.due)) begin
          response.fixed = 1'b0;
        end
        pending.push_back(response);
        if (trace) begin
          $display("dmem %0d: accept id %0d %s %s hart %0d addr %h size %0d wdata %h strb %b",
                   cycle, req_id_i, req_op_i.name(), req_amo_i.name(), req_hart_i, req_addr_i,
                   req_size_i, req_wdata_i, req_strb_i);
          $display("dmem %0d: response id %0d rdata %h error %0d due %0d%s", cycle, response.id,
                   response.rdata, response.error, response.due, response.fixed ? "" : " (miss)");
        end
      end

      // Drive the next response, a hit due next cycle first
      begin
        int chosen;
        chosen = -1;
        for (int i = 0; i < pending.size(); i++) begin
          if (pending[i].fixed && pending[i].due == cycle + 1) chosen = i;
          if (pending[i].fixed && pending[i].due <= cycle) begin
            $error("dmem: hit response missed its slot at cycle %0d", cycle);
          end
        end
        if (chosen < 0) begin
          for (int i = pending.size() - 1; i >= 0; i--) begin
            if (!pending[i].fixed && pending[i].due <= cycle + 1) chosen = i;
          end
        end
        if (chosen >= 0) begin
          if (pending[chosen].steered) count_steered(pending[chosen]);
          rsp_valid_o <= 1'b1;
          rsp_id_o <= pending[chosen].id;
          rsp_rdata_o <= pending[chosen].rdata;
          rsp_error_o <= pending[chosen].error;
          pending.delete(chosen);
        end else begin
          rsp_valid_o <= 1'b0;
          rsp_id_o <= '0;
          rsp_rdata_o <= '0;
          rsp_error_o <= 1'b0;
        end
      end

      exit_valid_o <= exit_seen;
      exit_code_o  <= exit_value;
      mark_valid_o <= mark_seen;
      req_ready_o  <= $urandom_range(999) >= backpressure_permille;
    end
  end

endmodule
