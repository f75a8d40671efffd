// Predictor update queue

module bsm_fetch_update_queue #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned NUM_PUSH = 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [       NUM_PUSH-1:0]            push_i,
    input  logic [       NUM_PUSH-1:0][WIDTH-1:0] push_data_i,
    input  logic                                  pop_i,
    output logic                                  valid_o,
    output logic [          WIDTH-1:0]            data_o,
    output logic [$clog2(DEPTH+1)-1:0]            count_o,
    output logic [       NUM_PUSH-1:0]            dropped_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [IDX_W-1:0] head_q;
  logic [IDX_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] count_d;
  logic [IDX_W-1:0] tail_d;
  logic [DEPTH-1:0] write_en;
  logic [DEPTH-1:0][WIDTH-1:0] write_data;
  logic pop;

  assign pop = pop_i && (count_q != '0);

  // Take pushes while there is room, drop the rest
  always_comb begin
    logic [CNT_W-1:0] used;
    logic [IDX_W-1:0] slot;
    used = count_q;
    tail_d = tail_q;
    write_en = '0;
    write_data = entry_q;
    dropped_o = '0;
    for (int p = 0; p < NUM_PUSH; p++) begin
      slot = tail_d;
      if (push_i[p] && (used < CNT_W'(DEPTH))) begin
        write_en[slot] = 1'b1;
        write_data[slot] = push_data_i[p];
        used = used + 1'b1;
        tail_d = (slot == IDX_W'(DEPTH - 1)) ? '0 : slot + 1'b1;
      end else begin
        dropped_o[p] = push_i[p];
      end
    end
    count_d = used - CNT_W'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (write_en[i]) entry_q[i] <= write_data[i];
      end
      if (pop) head_q <= (head_q == IDX_W'(DEPTH - 1)) ? '0 : head_q + 1'b1;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  assign valid_o = (count_q != '0);
  assign data_o  = entry_q[head_q];
  assign count_o = count_q;

endmodule
