// Rename free list of one thread

module bsm_rename_freelist
  import bsm_pkg::*;
#(
    localparam int unsigned PTR_W = PREG_W + 1,
    localparam int unsigned DEPTH = 1 << PREG_W
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic [GROUP_CNT_W-1:0]             pop_count_i,
    output logic [GROUP_WIDTH-1:0][  PREG_W:0] head_o,
    output logic [        PTR_W:0]             spec_ptr_o,
    output logic                               spec_ptr_err_o,
    output logic                               commit_ptr_err_o,
    output logic                               tail_ptr_err_o,
    input  logic                               restore_i,
    input  logic [        PTR_W:0]             restore_ptr_i,
    input  logic                               thread_flush_i,
    input  logic [GROUP_CNT_W-1:0]             commit_count_i,
    input  logic [GROUP_WIDTH-1:0]             push_valid_i,
    input  logic [GROUP_WIDTH-1:0][PREG_W-1:0] push_preg_i,
    output logic [ PREG_CNT_W-1:0]             count_o
);

  // Pointers keep their parity in the top bit
  logic [      DEPTH-1:0][PREG_W:0] entry_q;
  logic [        PTR_W:0]           spec_q;
  logic [        PTR_W:0]           spec_d;
  logic [        PTR_W:0]           commit_q;
  logic [        PTR_W:0]           commit_d;
  logic [        PTR_W:0]           tail_q;
  logic [        PTR_W:0]           tail_d;
  logic [GROUP_WIDTH-1:0][PREG_W:0] write_index_q;
  logic [GROUP_WIDTH-1:0]           write_index_err;
  logic [      PTR_W-1:0]           commit_next;
  logic [      PTR_W-1:0]           push_offset     [GROUP_WIDTH];
  logic [      PTR_W-1:0]           push_total;
  logic [      PTR_W-1:0]           free_count;

  function automatic logic [PTR_W:0] with_parity(logic [PTR_W-1:0] ptr);
    return {^ptr, ptr};
  endfunction

  // Read the next entries
  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_head
    logic [PREG_W-1:0] index;
    assign index     = spec_q[PREG_W-1:0] + PREG_W'(k);
    assign head_o[k] = entry_q[index];
  end

  assign spec_ptr_o = spec_q;
  assign spec_ptr_err_o = ^spec_q;
  assign commit_ptr_err_o = ^commit_q;
  assign tail_ptr_err_o = ^tail_q || |write_index_err;

  // Compact pushes behind the tail
  always_comb begin
    push_total = '0;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      push_offset[k] = push_total;
      if (push_valid_i[k]) push_total = push_total + 1'b1;
    end
  end

  // Advance pointers
  assign commit_next = commit_q[PTR_W-1:0] + PTR_W'(commit_count_i);

  always_comb begin
    spec_d   = with_parity(spec_q[PTR_W-1:0] + PTR_W'(pop_count_i));
    commit_d = with_parity(commit_next);
    tail_d   = with_parity(tail_q[PTR_W-1:0] + push_total);
    if (pop_count_i == '0) spec_d = spec_q;
    if (commit_count_i == '0) commit_d = commit_q;
    if (push_total == '0) tail_d = tail_q;
    if (thread_flush_i) begin
      spec_d = commit_d;
    end else if (restore_i) begin
      spec_d = restore_ptr_i;
    end
    if (clear_i) begin
      spec_d   = '0;
      commit_d = '0;
      tail_d   = '0;
    end
  end

  assign free_count = tail_d[PTR_W-1:0] - spec_d[PTR_W-1:0];

  // Keep the next write indices in registers, so that no adder sits before
  // the entries' write decode. They carry parity like the tail they copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < GROUP_WIDTH; k++) write_index_q[k] <= {^PREG_W'(k), PREG_W'(k)};
    end else begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        logic [PREG_W-1:0] index;
        index = tail_d[PREG_W-1:0] + PREG_W'(k);
        write_index_q[k] <= {^index, index};
      end
    end
  end

  for (genvar k = 0; k < GROUP_WIDTH; k++) begin : g_write_index
    assign write_index_err[k] = ^write_index_q[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q   <= '0;
      commit_q <= '0;
      tail_q   <= '0;
      count_o  <= '0;
    end else begin
      spec_q   <= spec_d;
      commit_q <= commit_d;
      tail_q   <= tail_d;
      count_o  <= PREG_CNT_W'(free_count);
    end
  end

  // Write pushed entries with parity
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      for (int j = 0; j < GROUP_WIDTH; j++) begin
        if (push_valid_i[k] && push_offset[k] == PTR_W'(j)) begin
          entry_q[write_index_q[j][PREG_W-1:0]] <= {^push_preg_i[k], push_preg_i[k]};
        end
      end
    end
  end

endmodule
