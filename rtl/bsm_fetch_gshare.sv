// Gshare counter table

module bsm_fetch_gshare
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
#(
    parameter int unsigned NUM_PUSH = 2,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    output logic                                   busy_o,
    input  logic                                   read_i,
    input  logic [   PHT_ROW_W-1:0]                read_row_i,
    output logic [PHT_ROW_BITS-1:0]                read_data_o,
    input  logic [    NUM_PUSH-1:0]                update_i,
    input  logic [    NUM_PUSH-1:0][PHT_ROW_W-1:0] update_row_i,
    input  logic [    NUM_PUSH-1:0][PHT_COL_W-1:0] update_col_i,
    input  logic [    NUM_PUSH-1:0][          1:0] update_counter_i,
    output logic [    NUM_PUSH-1:0]                update_dropped_o
);

  // Two table rows share one RAM line
  localparam int unsigned ROWS_PER_LINE = PHT_RAM_WIDTH / PHT_ROW_BITS;
  localparam int unsigned HALF_W = $clog2(ROWS_PER_LINE);
  localparam int unsigned LINES = PHT_ROWS / ROWS_PER_LINE;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned INDEX_W = HALF_W + PHT_COL_W;

  // Every counter starts weakly not taken
  localparam logic [PHT_RAM_WIDTH-1:0] LINE_INIT = {(PHT_RAM_WIDTH / 2) {2'b01}};

  typedef struct packed {
    logic [LINE_W-1:0]  line;
    logic [INDEX_W-1:0] index;
    logic [1:0]         counter;
  } update_t;

  update_t [     NUM_PUSH-1:0] push_data;
  update_t                     head;
  logic                        head_valid;
  logic                        sweep_q;
  logic    [       LINE_W-1:0] sweep_line_q;
  logic    [       HALF_W-1:0] read_half_q;
  logic    [PHT_RAM_WIDTH-1:0] line_data;
  logic                        write;
  logic    [       LINE_W-1:0] write_line;
  logic    [PHT_RAM_WIDTH-1:0] write_data;
  logic    [PHT_RAM_WIDTH-1:0] write_mask;
  logic                        write_q;
  logic                        write_sweep_q;
  logic    [       LINE_W-1:0] write_line_q;
  logic    [PHT_RAM_WIDTH-1:0] write_data_q;
  logic    [PHT_RAM_WIDTH-1:0] write_mask_q;
  logic                        bypass_q;
  logic    [PHT_RAM_WIDTH-1:0] bypass_data_q;
  logic    [PHT_RAM_WIDTH-1:0] bypass_mask_q;
  logic    [PHT_RAM_WIDTH-1:0] read_line;

  for (genvar p = 0; p < NUM_PUSH; p++) begin : g_push
    assign push_data[p] = '{
            line: update_row_i[p][PHT_ROW_W-1:HALF_W],
            index: {update_row_i[p][HALF_W-1:0], update_col_i[p]},
            counter: update_counter_i[p]
        };
  end

  // Queue training, one write a cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bsm_fetch_update_queue #(
      .WIDTH   ($bits(update_t)),
      .DEPTH   (QUEUE_DEPTH),
      .NUM_PUSH(NUM_PUSH)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .push_i     (update_i),
      .push_data_i(push_data),
      .pop_i      (!sweep_q),
      .valid_o    (head_valid),
      .data_o     (head),
      .count_o    (queue_count),
      .dropped_o  (update_dropped_o)
  );

  // Initialize every line after reset, because the RAM is not reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_line_q <= '0;
    end else if (sweep_q) begin
      sweep_line_q <= sweep_line_q + 1'b1;
      if (sweep_line_q == LINE_W'(LINES - 1)) sweep_q <= 1'b0;
    end
  end

  // Write one counter through the mask, or a whole line while sweeping.
  // Data bits outside the mask are cleared, so that no two data flops below
  // hold the same value and synthesis cannot merge them into one wide driver.
  always_comb begin
    write = sweep_q || head_valid;
    write_line = head.line;
    write_mask = PHT_RAM_WIDTH'(2'b11) << (2 * head.index);
    write_data = {(PHT_RAM_WIDTH / 2) {head.counter}} & write_mask;
    if (sweep_q) begin
      write_line = sweep_line_q;
      write_data = LINE_INIT;
      write_mask = '1;
    end
  end

  // Drive the macro's write pins from flops. The write lands a cycle later,
  // and a read of the line in that cycle gets the registered write merged in
  // below, so reads see training as if the RAM were written directly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_sweep_q <= 1'b0;
      write_line_q <= '0;
      write_data_q <= '0;
      write_mask_q <= '0;
    end else begin
      write_q <= write;
      write_sweep_q <= sweep_q;
      if (write) begin
        write_line_q <= write_line;
        write_data_q <= write_data;
        write_mask_q <= write_mask;
      end
    end
  end

  bsm_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(PHT_RAM_WIDTH)
  ) u_ram (
      .clk_i,
      .read_i      (read_i),
      .read_addr_i (read_row_i[PHT_ROW_W-1:HALF_W]),
      .read_data_o (line_data),
      .write_i     (write_q),
      .write_addr_i(write_line_q),
      .write_data_i(write_data_q),
      .write_mask_i(write_mask_q)
  );

  // Pick the half of the line read in the cycle before, and keep the write
  // that the RAM takes at the same edge when it hits the line read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q <= '0;
      bypass_q <= 1'b0;
      bypass_data_q <= '0;
      bypass_mask_q <= '0;
    end else if (read_i) begin
      read_half_q <= read_row_i[HALF_W-1:0];
      bypass_q <= write_q && (write_line_q == read_row_i[PHT_ROW_W-1:HALF_W]);
      bypass_data_q <= write_data_q;
      bypass_mask_q <= write_mask_q;
    end
  end

  assign read_line = bypass_q ? ((line_data & ~bypass_mask_q) | (bypass_data_q & bypass_mask_q))
                              : line_data;
  assign read_data_o = read_line[read_half_q*PHT_ROW_BITS+:PHT_ROW_BITS];
  // Stay busy until the last sweep write has reached the RAM
  assign busy_o = sweep_q || write_sweep_q;

endmodule
