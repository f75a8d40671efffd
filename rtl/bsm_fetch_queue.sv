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

  fq_entry_t [FQ_DEPTH-1:0] entry_q;
  fq_entry_t [FQ_DEPTH-1:0] entry_d;
  logic      [FQ_DEPTH-1:0] entry_en;
  logic      [FQ_CNT_W-1:0] count_q;
  logic      [FQ_CNT_W-1:0] count_d;
  logic      [FQ_CNT_W-1:0] kept;

  // Shift the survivors to the front and append the new block. Every slot of
  // the block is written behind the survivors, because places past the new
  // count are never read, so the late block length reaches only the count.
  always_comb begin
    logic [FQ_CNT_W-1:0] slot;
    kept = count_q - FQ_CNT_W'(pop_i);
    count_d = kept;
    if (write_valid_i) count_d = kept + FQ_CNT_W'(write_count_i);
    if (clear_i) count_d = '0;
    for (int i = 0; i < FQ_DEPTH; i++) begin
      entry_d[i] = entry_q[i];
      entry_en[i] = 1'b0;
      slot = FQ_CNT_W'(i) - kept;
      if (FQ_CNT_W'(i) < kept) begin
        entry_en[i] = (pop_i != '0);
        for (int p = 1; p <= MAX_POP; p++) begin
          if ((int'(pop_i) == p) && (i + p < FQ_DEPTH)) entry_d[i] = entry_q[i+p];
        end
      end else if (write_valid_i && (slot < FQ_CNT_W'(FETCH_INSTRS))) begin
        entry_en[i] = 1'b1;
        for (int j = 0; j < FETCH_INSTRS; j++) begin
          if (slot == FQ_CNT_W'(j)) entry_d[i] = write_entry_i[j];
        end
      end
      if (clear_i) entry_en[i] = 1'b0;
    end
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
