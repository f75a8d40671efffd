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
  localparam int unsigned MERGE_DEPTH = FQ_DEPTH + MAX_POP;

  fq_entry_t [   FQ_DEPTH-1:0] entry_q;
  fq_entry_t [   FQ_DEPTH-1:0] entry_d;
  fq_entry_t [MERGE_DEPTH-1:0] merged;
  logic      [   FQ_DEPTH-1:0] entry_en;
  logic      [   FQ_CNT_W-1:0] count_q;
  logic      [   FQ_CNT_W-1:0] count_d;

  // Append the new block behind the stored entries, then shift by the pop.
  // The pop arrives late from thread select, so it drives only the last
  // multiplexer of each entry. Places past the new count are never read, so
  // the whole block is placed there whatever its length.
  always_comb begin
    logic [FQ_CNT_W:0] slot;
    for (int j = 0; j < MERGE_DEPTH; j++) begin
      slot = (FQ_CNT_W + 1)'(j) - (FQ_CNT_W + 1)'(count_q);
      merged[j] = (j < FQ_DEPTH) ? entry_q[j%FQ_DEPTH] : '0;
      if ((FQ_CNT_W + 1)'(j) >= (FQ_CNT_W + 1)'(count_q)) begin
        merged[j] = '0;
        for (int k = 0; k < FETCH_INSTRS; k++) begin
          if (slot == (FQ_CNT_W + 1)'(k)) merged[j] = write_entry_i[k];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < FQ_DEPTH; i++) begin
      entry_d[i] = merged[i];
      for (int p = 1; p <= MAX_POP; p++) begin
        if (int'(pop_i) == p) entry_d[i] = merged[i+p];
      end
      entry_en[i] = !clear_i && ((pop_i != '0) || (write_valid_i && (FQ_CNT_W'(i) >= count_q)));
    end
  end

  // Count the entries
  always_comb begin
    count_d = count_q - FQ_CNT_W'(pop_i);
    if (write_valid_i) count_d = count_d + FQ_CNT_W'(write_count_i);
    if (clear_i) count_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  for (genvar i = 0; i < FQ_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (entry_en[i]) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

  assign head_o  = entry_q[GROUP_WIDTH-1:0];
  assign count_o = count_q;

endmodule
