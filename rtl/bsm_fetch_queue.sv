// Fetch queue of one thread

module bsm_fetch_queue
  import bsm_pkg::*;
#(
    parameter int unsigned WRITE_W = $clog2(FETCH_INSTRS + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         write_valid_i,
    input  logic      [     WRITE_W-1:0] write_count_i,
    input  fq_entry_t [FETCH_INSTRS-1:0] write_entry_i,
    input  logic      [ GROUP_CNT_W-1:0] pop_i,
    output fq_entry_t [ GROUP_WIDTH-1:0] head_o,
    output logic      [    FQ_CNT_W-1:0] count_o
);

  localparam int unsigned MAX_POP = (1 << GROUP_CNT_W) - 1;
  localparam int unsigned HEAD_DEPTH = GROUP_WIDTH;
  localparam int unsigned BODY_DEPTH = FQ_DEPTH - HEAD_DEPTH;
  localparam int unsigned BODY_IDX_W = $clog2(BODY_DEPTH);
  localparam int unsigned CANDIDATES = HEAD_DEPTH + MAX_POP;
  localparam int unsigned POS_W = FQ_CNT_W + 1;

  fq_entry_t [HEAD_DEPTH-1:0] head_q;
  fq_entry_t [HEAD_DEPTH-1:0] head_stay;
  fq_entry_t [HEAD_DEPTH-1:0] head_d;
  fq_entry_t [BODY_DEPTH-1:0] body_q;
  fq_entry_t [BODY_DEPTH-1:0] body_d;
  logic      [BODY_DEPTH-1:0] body_en;
  logic      [BODY_IDX_W-1:0] read_q;
  logic      [BODY_IDX_W-1:0] read_d;
  logic      [  FQ_CNT_W-1:0] count_q;
  logic      [  FQ_CNT_W-1:0] count_d;
  fq_entry_t [CANDIDATES-1:0] candidate;

  function automatic logic [BODY_IDX_W-1:0] body_wrap(input logic [BODY_IDX_W:0] index);
    return (index >= (BODY_IDX_W + 1)'(BODY_DEPTH)) ?
        BODY_IDX_W'(index - (BODY_IDX_W + 1)'(BODY_DEPTH)) : BODY_IDX_W'(index);
  endfunction

  // The oldest HEAD_DEPTH entries sit in head_q and the rest in the circular
  // body, whose entry read_q always stands for queue position HEAD_DEPTH, so
  // a pop only adds to read_q. The late pop then selects among the few
  // candidates below, which come from flops and the new block alone.
  always_comb begin
    logic [BODY_IDX_W-1:0] index;
    for (int j = 0; j < CANDIDATES; j++) begin
      index = body_wrap({1'b0, read_q} + (BODY_IDX_W + 1)'(j) - (BODY_IDX_W + 1)'(HEAD_DEPTH));
      candidate[j] = '0;
      if (FQ_CNT_W'(j) >= count_q) begin
        for (int k = 0; k < FETCH_INSTRS; k++) begin
          if (FQ_CNT_W'(j) == count_q + FQ_CNT_W'(k)) candidate[j] = write_entry_i[k];
        end
      end else if (j < HEAD_DEPTH) begin
        candidate[j] = head_q[j%HEAD_DEPTH];
      end else begin
        for (int e = 0; e < BODY_DEPTH; e++) begin
          if (index == BODY_IDX_W'(e)) candidate[j] = body_q[e];
        end
      end
    end
  end

  // Shift the head by the pop. A head without a pop or a write keeps its
  // entries through the same select instead of a load enable, so the pop
  // passes one multiplexer on its way to the head.
  always_comb begin
    for (int i = 0; i < HEAD_DEPTH; i++) begin
      head_stay[i] = write_valid_i ? candidate[i] : head_q[i];
      head_d[i] = head_stay[i];
      for (int p = 1; p <= MAX_POP; p++) begin
        if (int'(pop_i) == p) head_d[i] = candidate[i+p];
      end
    end
  end

  // Write the new entries that fall behind the head into the body. An entry
  // that the same pop takes into the head is written as well, and read_d
  // passes over it.
  always_comb begin
    logic [BODY_IDX_W:0] distance;
    logic [   POS_W-1:0] slot;
    for (int e = 0; e < BODY_DEPTH; e++) begin
      distance = (BODY_IDX_W + 1)'(e) - (BODY_IDX_W + 1)'(read_q);
      if (e < int'(read_q)) distance = distance + (BODY_IDX_W + 1)'(BODY_DEPTH);
      slot = POS_W'(distance) + POS_W'(HEAD_DEPTH) - POS_W'(count_q);
      body_d[e] = '0;
      for (int k = 0; k < FETCH_INSTRS; k++) begin
        if (slot == POS_W'(k)) body_d[e] = write_entry_i[k];
      end
      body_en[e] = write_valid_i && (slot < POS_W'(write_count_i));
    end
  end

  // Advance the body and count the entries
  always_comb begin
    read_d  = body_wrap({1'b0, read_q} + (BODY_IDX_W + 1)'(pop_i));
    count_d = count_q - FQ_CNT_W'(pop_i);
    if (write_valid_i) count_d = count_d + FQ_CNT_W'(write_count_i);
    if (clear_i) count_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      read_q  <= '0;
    end else begin
      count_q <= count_d;
      read_q  <= read_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q <= head_d;
    end
  end

  for (genvar e = 0; e < BODY_DEPTH; e++) begin : g_body
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        body_q[e] <= '0;
      end else if (body_en[e]) begin
        body_q[e] <= body_d[e];
      end
    end
  end

  assign head_o  = head_q;
  assign count_o = count_q;

endmodule
