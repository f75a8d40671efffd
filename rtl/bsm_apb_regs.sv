// Redundancy controller registers

module bsm_apb_regs
  import bsm_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic      [            APB_ADDR_W-1:0] paddr_i,
    input  logic      [            APB_DATA_W-1:0] pwdata_i,
    input  logic      [                       3:0] pstrb_i,
    input  logic      [                       2:0] pprot_i,
    output logic      [            APB_DATA_W-1:0] prdata_o,
    output logic                                   pready_o,
    output logic                                   pslverr_o,
    input  config_e                                mode_i,
    input  config_e                                mode_target_i,
    input  logic                                   switching_i,
    input  logic                                   mode_locked_i,
    input  logic                                   fatal_i,
    input  logic                                   rebuild_busy_i,
    input  logic      [(1<<$bits(err_kind_e))-1:0] err_seen_i,
    input  logic                                   syndrome_valid_i,
    input  err_t                                   syndrome_i,
    input  err_kind_e                              fatal_kind_i,
    input  logic                                   fatal_thread_i,
    input  logic                                   fatal_replay_i,
    input  logic      [                  XLEN-1:0] fatal_pc_i,
    input  logic      [                       3:0] corrected_inc_i,
    input  logic                                   recovery_inc_i,
    input  logic                                   replay_inc_i,
    input  logic                                   store_err_valid_i,
    input  logic      [                  XLEN-1:0] store_err_addr_i,
    output logic      [            WATCHDOG_W-1:0] watchdog_limit_o,
    output logic      [                  XLEN-1:0] dev_base_o,
    output logic      [                  XLEN-1:0] dev_mask_o,
    output logic      [                  XLEN-1:0] t1_vector_o,
    output logic                                   mode_request_o,
    output config_e                                mode_request_cfg_o
);

  localparam int unsigned NUM_ERR_KINDS = 1 << $bits(err_kind_e);
  localparam int unsigned HALF = APB_DATA_W;
  localparam int unsigned BYTES = APB_DATA_W / 8;
  localparam int unsigned KIND_W = $bits(err_kind_e);

  // ERR_SYNDROME and FATAL_CAUSE fields
  localparam int unsigned SYNDROME_KIND_LSB = 16;
  localparam int unsigned SYNDROME_THREAD_BIT = 20;
  localparam int unsigned SYNDROME_VALID_BIT = 31;
  localparam int unsigned FATAL_THREAD_BIT = 4;
  localparam int unsigned FATAL_REPLAY_BIT = 5;
  localparam int unsigned PPROT_PRIVILEGED_BIT = 0;

  // Merge a write under its byte strobes
  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] new_value, logic [BYTES-1:0] strobe);
    logic [APB_DATA_W-1:0] result;
    for (int b = 0; b < BYTES; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Event counters
  localparam int unsigned NUM_EVENTS = 3;
  localparam int unsigned COUNT_CORRECTED = 0;
  localparam int unsigned COUNT_RECOVERY = 1;
  localparam int unsigned COUNT_REPLAY = 2;
  localparam int unsigned EVENT_STEP_W = 4;
  localparam int unsigned EVENT_PART_W = 8;
  localparam int unsigned EVENT_PARTS = APB_DATA_W / EVENT_PART_W;

  logic [WATCHDOG_W-1:0] watchdog_q;
  logic [XLEN-1:0] dev_base_q;
  logic [XLEN-1:0] dev_mask_q;
  logic [XLEN-1:0] t1_vector_q;
  logic [NUM_ERR_KINDS-1:0] err_status_q;
  err_t syndrome_q;
  logic [NUM_EVENTS-1:0][EVENT_STEP_W-1:0] event_step;
  logic [NUM_EVENTS-1:0][EVENT_STEP_W-1:0] event_step_q;
  logic [NUM_EVENTS-1:0][APB_DATA_W-1:0] event_count;
  logic [XLEN-1:0] store_err_q;

  logic access;
  logic write;
  logic ready_d;
  logic ready_q;
  logic error_q;
  logic write_ok_q;
  logic mapped;
  logic writable;
  logic refused;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] mode_bits;
  logic [APB_DATA_W-1:0] status_bits;
  logic [APB_DATA_W-1:0] mode_written;
  config_e mode_requested;
  logic mode_refused;

  // Qualify the access phase
  assign access = rst_ni && psel_i && penable_i;

  // Decode the address
  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    refused = 1'b0;
    read_data = '0;
    case (paddr_i)
      REG_ID: read_data = BSM_ID_VALUE;
      REG_MODE: begin
        read_data = mode_bits;
        writable  = 1'b1;
        refused   = mode_refused;
      end
      REG_STATUS: read_data = status_bits;
      REG_ERR_STATUS: begin
        read_data = APB_DATA_W'(err_status_q);
        writable  = 1'b1;
      end
      REG_ERR_SYNDROME: begin
        read_data[SYNDROME_W-1:0] = syndrome_q.syndrome;
        read_data[SYNDROME_KIND_LSB+:KIND_W] = syndrome_q.kind;
        read_data[SYNDROME_THREAD_BIT] = syndrome_q.thread;
        read_data[SYNDROME_VALID_BIT] = syndrome_q.valid;
      end
      REG_FATAL_CAUSE: begin
        read_data[KIND_W-1:0] = fatal_kind_i;
        read_data[FATAL_THREAD_BIT] = fatal_thread_i;
        read_data[FATAL_REPLAY_BIT] = fatal_replay_i;
      end
      REG_FATAL_PC_LO: read_data = fatal_pc_i[HALF-1:0];
      REG_FATAL_PC_HI: read_data = fatal_pc_i[XLEN-1:HALF];
      REG_CNT_CORRECTED: read_data = event_count[COUNT_CORRECTED];
      REG_CNT_RECOVERY: read_data = event_count[COUNT_RECOVERY];
      REG_CNT_REPLAY: read_data = event_count[COUNT_REPLAY];
      REG_WATCHDOG: begin
        read_data[WATCHDOG_W-1:0] = watchdog_q;
        writable = 1'b1;
      end
      REG_DEV_BASE_LO: begin
        read_data = dev_base_q[HALF-1:0];
        writable  = 1'b1;
      end
      REG_DEV_BASE_HI: begin
        read_data = dev_base_q[XLEN-1:HALF];
        writable  = 1'b1;
      end
      REG_DEV_MASK_LO: begin
        read_data = dev_mask_q[HALF-1:0];
        writable  = 1'b1;
      end
      REG_DEV_MASK_HI: begin
        read_data = dev_mask_q[XLEN-1:HALF];
        writable  = 1'b1;
      end
      REG_T1_VECTOR_LO: begin
        read_data = t1_vector_q[HALF-1:0];
        writable  = 1'b1;
      end
      REG_T1_VECTOR_HI: begin
        read_data = t1_vector_q[XLEN-1:HALF];
        writable  = 1'b1;
      end
      REG_STORE_ERR_LO: read_data = store_err_q[HALF-1:0];
      REG_STORE_ERR_HI: read_data = store_err_q[XLEN-1:HALF];
      default: mapped = 1'b0;
    endcase
    if (!pprot_i[PPROT_PRIVILEGED_BIT]) refused = 1'b1;
  end

  // Decide the answer in the setup phase and give it from flops in the access
  // phase. The reset clears the flops, so a master that holds its access phase
  // across reset is answered one cycle after reset ends. Such a transfer is
  // decided with penable_i already high and fails, because the core it
  // addressed has been reset since its setup phase.
  assign ready_d = psel_i && !(penable_i && ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      write_ok_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
      error_q <= ready_d && (penable_i || !mapped || (pwrite_i && (refused || !writable)));
      write_ok_q <= ready_d && !penable_i && pwrite_i && mapped && writable && !refused;
    end
  end

  assign write = access && ready_q && write_ok_q;
  assign mode_request_o = write && (paddr_i == REG_MODE);
  assign pready_o = ready_q;
  assign pslverr_o = error_q;

  // Read data follows the address of the access phase, as APB allows
  assign prdata_o = (access && ready_q && !error_q && !pwrite_i) ? read_data : '0;
  assign mode_request_cfg_o = mode_requested;

  // Decode a MODE write under its strobes
  //
  // Redundant mode wins over the thread 1 bit, and a write that asks for the
  // configuration in effect is refused, so that software sees at once that no
  // switch will run.
  always_comb begin
    mode_bits = '0;
    mode_bits[MODE_REDUNDANT_BIT] = (mode_target_i == CFG_REDUNDANT);
    mode_bits[MODE_T1_RUN_BIT] = (mode_target_i != CFG_SPLIT_PARKED);
    mode_written = merge(mode_bits, pwdata_i, pstrb_i);
    if (mode_written[MODE_REDUNDANT_BIT]) mode_requested = CFG_REDUNDANT;
    else if (mode_written[MODE_T1_RUN_BIT]) mode_requested = CFG_SPLIT_BOTH;
    else mode_requested = CFG_SPLIT_PARKED;
    mode_refused = mode_locked_i || (mode_requested == mode_i);
  end

  // Report the configuration in effect
  always_comb begin
    status_bits = '0;
    status_bits[STATUS_REDUNDANT_BIT] = (mode_i == CFG_REDUNDANT);
    status_bits[STATUS_T1_RUN_BIT] = (mode_i != CFG_SPLIT_PARKED);
    status_bits[STATUS_SWITCHING_BIT] = switching_i;
    status_bits[STATUS_FATAL_BIT] = fatal_i;
    status_bits[STATUS_REBUILD_BIT] = rebuild_busy_i;
  end

  // Write the software registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_q  <= WATCHDOG_W'(WATCHDOG_RESET_LIMIT);
      dev_base_q  <= DEV_BASE_RESET;
      dev_mask_q  <= DEV_MASK_RESET;
      t1_vector_q <= T1_VECTOR_RESET;
    end else if (write) begin
      case (paddr_i)
        REG_WATCHDOG: begin
          watchdog_q <= WATCHDOG_W'(merge(APB_DATA_W'(watchdog_q), pwdata_i, pstrb_i));
        end
        REG_DEV_BASE_LO: dev_base_q[HALF-1:0] <= merge(dev_base_q[HALF-1:0], pwdata_i, pstrb_i);
        REG_DEV_BASE_HI: begin
          dev_base_q[XLEN-1:HALF] <= merge(dev_base_q[XLEN-1:HALF], pwdata_i, pstrb_i);
        end
        REG_DEV_MASK_LO: dev_mask_q[HALF-1:0] <= merge(dev_mask_q[HALF-1:0], pwdata_i, pstrb_i);
        REG_DEV_MASK_HI: begin
          dev_mask_q[XLEN-1:HALF] <= merge(dev_mask_q[XLEN-1:HALF], pwdata_i, pstrb_i);
        end
        REG_T1_VECTOR_LO: begin
          t1_vector_q[HALF-1:0] <= merge(t1_vector_q[HALF-1:0], pwdata_i, pstrb_i);
        end
        REG_T1_VECTOR_HI: begin
          t1_vector_q[XLEN-1:HALF] <= merge(t1_vector_q[XLEN-1:HALF], pwdata_i, pstrb_i);
        end
        default: ;
      endcase
    end
  end

  // Keep sticky error bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
    end else begin
      logic [NUM_ERR_KINDS-1:0] clear;
      logic [NUM_ERR_KINDS-1:0] report;
      clear = '0;
      if (write && (paddr_i == REG_ERR_STATUS)) begin
        clear = NUM_ERR_KINDS'(merge('0, pwdata_i, pstrb_i));
      end
      report = err_seen_i;
      report[ERR_NONE] = 1'b0;

      // A report wins over a clear of its bit in the same cycle, so that a
      // W1C write never hides an error that it did not see
      err_status_q <= (err_status_q & ~clear) | report;
    end
  end

  // Record the last syndrome and store error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q  <= '0;
      store_err_q <= '0;
    end else begin
      if (syndrome_valid_i) syndrome_q <= syndrome_i;
      if (store_err_valid_i) store_err_q <= store_err_addr_i;
    end
  end

  // Count events in parts, stopping at all ones. A part above the low one
  // takes the low part's carry when every part between them is all ones,
  // which a register gives, so the carry never ripples through the count.
  assign event_step[COUNT_CORRECTED] = corrected_inc_i;
  assign event_step[COUNT_RECOVERY] = EVENT_STEP_W'(recovery_inc_i);
  assign event_step[COUNT_REPLAY] = EVENT_STEP_W'(replay_inc_i);

  // Register the steps, because the corrected count arrives late from the
  // retire decision of the reorder buffer. A count therefore reads one cycle
  // after its fault event pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) event_step_q <= '0;
    else event_step_q <= event_step;
  end

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
    logic [EVENT_PARTS-1:0][EVENT_PART_W-1:0] part_q;
    logic [EVENT_PARTS-1:0][EVENT_PART_W-1:0] part_sum;
    logic [  EVENT_PARTS:1]                   ones_below_q;
    logic [  EVENT_PARTS:1]                   ones_below_d;
    logic [ EVENT_PART_W:0]                   low_sum;

    // Add the step, and saturate on a carry out of the top part
    assign low_sum = {1'b0, part_q[0]} + (EVENT_PART_W + 1)'(event_step_q[e]);

    always_comb begin
      logic ones_run;
      part_sum[0] = low_sum[EVENT_PART_W-1:0];
      for (int k = 1; k < EVENT_PARTS; k++) begin
        part_sum[k] = (low_sum[EVENT_PART_W] && ones_below_q[k]) ? part_q[k] + 1'b1 : part_q[k];
      end
      if (low_sum[EVENT_PART_W] && ones_below_q[EVENT_PARTS]) part_sum = '1;

      ones_run = 1'b1;
      for (int k = 1; k <= EVENT_PARTS; k++) begin
        ones_below_d[k] = ones_run;
        if (k < EVENT_PARTS) ones_run = ones_run && part_sum[k] == '1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_q       <= '0;
        ones_below_q <= EVENT_PARTS'(1);
      end else if (event_step_q[e] != '0) begin
        part_q       <= part_sum;
        ones_below_q <= ones_below_d;
      end
    end

    assign event_count[e] = part_q;
  end

  assign watchdog_limit_o = watchdog_q;
  assign dev_base_o = dev_base_q;
  assign dev_mask_o = dev_mask_q;
  assign t1_vector_o = t1_vector_q;

endmodule
