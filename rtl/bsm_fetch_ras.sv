// Return stack of one thread

module bsm_fetch_ras
  import bsm_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 restore_i,
    input  logic [RAS_PTR_W-1:0] restore_ptr_i,
    input  logic [     XLEN-1:0] restore_top_i,
    input  logic                 push_i,
    input  logic [     XLEN-1:0] push_addr_i,
    input  logic                 pop_i,
    output logic [RAS_PTR_W-1:0] ptr_o,
    output logic [     XLEN-1:0] top_o
);

  logic [RAS_DEPTH-1:0][XLEN-1:0] entry_q;
  logic [RAS_PTR_W-1:0] ptr_q;
  logic [RAS_PTR_W-1:0] base;
  logic [RAS_DEPTH-1:0] restore_en;
  logic [RAS_DEPTH-1:0] push_en;

  // Push and pop apply after a restore of the same cycle
  assign base = restore_i ? restore_ptr_i : ptr_q;

  // Decode the pushed entry from both bases, so that the restore, which comes
  // late from predecode, only picks one
  always_comb begin
    for (int e = 0; e < RAS_DEPTH; e++) begin
      restore_en[e] = restore_i && (restore_ptr_i == RAS_PTR_W'(e));
      push_en[e] = push_i && (restore_i ? (restore_ptr_i == RAS_PTR_W'(e - 1))
                                        : (ptr_q == RAS_PTR_W'(e - 1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      entry_q <= '0;
    end else if (clear_i) begin
      ptr_q <= '0;
    end else begin
      for (int e = 0; e < RAS_DEPTH; e++) begin
        if (push_en[e]) entry_q[e] <= push_addr_i;
        else if (restore_en[e]) entry_q[e] <= restore_top_i;
      end
      if (push_i) begin
        ptr_q <= base + 1'b1;
      end else if (pop_i) begin
        ptr_q <= base - 1'b1;
      end else begin
        ptr_q <= base;
      end
    end
  end

  assign ptr_o = ptr_q;
  assign top_o = entry_q[ptr_q];

endmodule
