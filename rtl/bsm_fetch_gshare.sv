// Gshare counter table

module bsm_fetch_gshare
  import bsm_pkg::*;
#(
    parameter int unsigned NUM_PUSH = 2,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    output logic                                      busy_o,
    input  logic                                      read_i,
    input  logic [   PHT_ROW_W-1:0]                   read_row_i,
    output logic [PHT_ROW_BITS-1:0]                   read_data_o,
    input  logic [    NUM_PUSH-1:0]                   update_i,
    input  logic [    NUM_PUSH-1:0][   PHT_ROW_W-1:0] update_row_i,
    input  logic [    NUM_PUSH-1:0][PHT_ROW_BITS-1:0] update_data_i
);

  // Every counter starts weakly not taken
  localparam logic [PHT_ROW_BITS-1:0] ROW_INIT = {PHT_COUNTERS_PER_ROW{2'b01}};

  typedef struct packed {
    logic [PHT_ROW_W-1:0]    row;
    logic [PHT_ROW_BITS-1:0] data;
  } update_t;

  update_t [    NUM_PUSH-1:0] push_data;
  update_t                    head;
  logic                       head_valid;
  logic                       write;
  logic                       sweep_q;
  logic    [   PHT_ROW_W-1:0] sweep_row_q;
  logic                       req;
  logic                       we;
  logic    [   PHT_ROW_W-1:0] addr;
  logic    [PHT_ROW_BITS-1:0] wdata;

  for (genvar p = 0; p < NUM_PUSH; p++) begin : g_push
    assign push_data[p] = '{row: update_row_i[p], data: update_data_i[p]};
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
      .data_o     (head)
  );

  // Initialize every row after reset, because the RAM is not reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == PHT_ROW_W'(PHT_ROWS - 1)) sweep_q <= 1'b0;
    end
  end

  // Write only in cycles without a fetch read
  assign write = head_valid && !read_i && !sweep_q;

  always_comb begin
    req = read_i || write || sweep_q;
    we = sweep_q || !read_i;
    addr = read_row_i;
    wdata = head.data;
    if (sweep_q) begin
      addr  = sweep_row_q;
      wdata = ROW_INIT;
    end else if (!read_i) begin
      addr = head.row;
    end
  end

  bsm_ram_1rw #(
      .DEPTH(PHT_ROWS),
      .WIDTH(PHT_ROW_BITS)
  ) u_ram (
      .clk_i,
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(read_data_o)
  );

  assign busy_o = sweep_q;

endmodule
