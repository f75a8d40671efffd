// Branch target buffer

module bsm_fetch_btb
  import bsm_pkg::*;
#(
    parameter int unsigned ENTRY_W = 64,
    parameter int unsigned NUM_PUSH = 3,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    output logic                                       busy_o,
    output logic                                       drain_o,
    input  logic                                       read_i,
    input  logic [BTB_SET_W-1:0]                       read_set_i,
    output logic [ BTB_WAYS-1:0][         ENTRY_W-1:0] read_data_o,
    input  logic [ NUM_PUSH-1:0]                       update_i,
    input  logic [ NUM_PUSH-1:0][       BTB_SET_W-1:0] update_set_i,
    input  logic [ NUM_PUSH-1:0][$clog2(BTB_WAYS)-1:0] update_way_i,
    input  logic [ NUM_PUSH-1:0][         ENTRY_W-1:0] update_data_i,
    output logic [ NUM_PUSH-1:0]                       update_dropped_o
);

  localparam int unsigned WAY_W = $clog2(BTB_WAYS);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DRAIN_LEVEL = QUEUE_DEPTH - 2 * NUM_PUSH;
  localparam int unsigned WAIT_W = 5;

  typedef struct packed {
    logic [BTB_SET_W-1:0] set;
    logic [WAY_W-1:0]     way;
    logic [ENTRY_W-1:0]   data;
  } update_t;

  update_t [ NUM_PUSH-1:0] push_data;
  update_t                 head;
  logic                    head_valid;
  logic    [  COUNT_W-1:0] count;
  logic    [   WAIT_W-1:0] wait_q;
  logic                    write;
  logic                    sweep_q;
  logic    [BTB_SET_W-1:0] sweep_set_q;

  for (genvar p = 0; p < NUM_PUSH; p++) begin : g_push
    assign push_data[p] = '{set: update_set_i[p], way: update_way_i[p], data: update_data_i[p]};
  end

  bsm_fetch_update_queue #(
      .WIDTH   ($bits(update_t)),
      .DEPTH   (QUEUE_DEPTH),
      .NUM_PUSH(NUM_PUSH)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .push_i     (update_i),
      .push_data_i(push_data),
      .pop_i      (write),
      .valid_o    (head_valid),
      .data_o     (head),
      .count_o    (count),
      .dropped_o  (update_dropped_o)
  );

  // Clear every set after reset, because the RAMs are not reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
    end else if (sweep_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == BTB_SET_W'(BTB_SETS - 1)) sweep_q <= 1'b0;
    end
  end

  // Write only in cycles without a fetch read
  assign write = head_valid && !read_i && !sweep_q;

  for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
    logic                 req;
    logic                 we;
    logic [BTB_SET_W-1:0] addr;
    logic [  ENTRY_W-1:0] wdata;

    always_comb begin
      req = 1'b0;
      we = 1'b0;
      addr = read_set_i;
      wdata = head.data;
      if (sweep_q) begin
        req = 1'b1;
        we = 1'b1;
        addr = sweep_set_q;
        wdata = '0;
      end else if (read_i) begin
        req = 1'b1;
      end else if (write && (head.way == WAY_W'(w))) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = head.set;
      end
    end

    bsm_ram_1rw #(
        .DEPTH(BTB_SETS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk_i,
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(read_data_o[w])
    );
  end

  // Count the cycles that the oldest update has waited for a free cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!head_valid || write) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Ask fetch for a cycle without a read once the queue could not take two
  // more cycles of pushes, or its oldest update has waited the longest count.
  // Below that, updates go in the cycles that fetch leaves free anyway.
  assign busy_o  = sweep_q;
  assign drain_o = head_valid && ((count >= COUNT_W'(DRAIN_LEVEL)) || (wait_q == '1));

endmodule
