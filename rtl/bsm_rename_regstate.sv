// Allocated and ready bits of the physical registers

module bsm_rename_regstate
  import bsm_pkg::*;
#(
    parameter int unsigned NUM_SET = 3
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         clear_i,
    input  logic          [GROUP_WIDTH-1:0]                              pop_valid_i,
    input  logic          [GROUP_WIDTH-1:0][     PREG_W-1:0]             pop_preg_i,
    input  br_mask_t      [GROUP_WIDTH-1:0]                              pop_mask_i,
    input  logic                                                         pop_thread_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             free_valid_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] free_preg_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0]             retire_valid_i,
    input  logic          [NUM_THREADS-1:0][GROUP_WIDTH-1:0][PREG_W-1:0] retire_preg_i,
    input  logic          [NUM_THREADS-1:0]                              restore_i,
    input  logic          [NUM_THREADS-1:0][  CKPT_ID_W-1:0]             restore_ckpt_i,
    input  logic          [NUM_THREADS-1:0]                              thread_flush_i,
    input  br_mask_t      [NUM_THREADS-1:0]                              release_i,
    input  logic          [    NUM_SET-1:0]                              set_valid_i,
    input  logic          [    NUM_SET-1:0][     PREG_W-1:0]             set_preg_i,
    input  logic          [    NUM_SET-1:0]                              set_ready_i,
    input  wakeup_t       [ NUM_WAKEUP-1:0]                              wakeup_i,
    input  load_confirm_t                                                load_confirm_i,
    output logic          [  NUM_PREGS-1:0]                              alloc_o,
    output logic          [  NUM_PREGS-1:0]                              ready_o,
    output logic          [  NUM_PREGS-1:0]                              wake_o
);

  // Owner thread, in-flight flag and popping micro-op's branch mask
  logic     [  NUM_PREGS-1:0]             alloc_q;
  logic     [  NUM_PREGS-1:0]             ready_q;
  logic     [  NUM_PREGS-1:0]             inflight_q;
  logic     [  NUM_PREGS-1:0]             owner_q;
  br_mask_t [  NUM_PREGS-1:0]             tag_q;

  // Pops of the last cycle, whose masks reach tag_q one cycle late
  logic     [GROUP_WIDTH-1:0]             late_valid_q;
  logic     [GROUP_WIDTH-1:0][PREG_W-1:0] late_preg_q;
  br_mask_t [GROUP_WIDTH-1:0]             late_mask_q;

  assign alloc_o = alloc_q;
  assign ready_o = ready_q;

  // Delay the mask write of a pop by a cycle. The popped register comes from
  // the free list's head read, and its decode into the tags would otherwise
  // follow that read in the same cycle. Until the write, the squash and the
  // release use the registered mask.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= '0;
      late_preg_q  <= '0;
      late_mask_q  <= '0;
    end else begin
      late_valid_q <= clear_i ? '0 : pop_valid_i;
      late_preg_q  <= pop_preg_i;
      late_mask_q  <= pop_mask_i;
    end
  end

  // Decode same-cycle wakeups
  always_comb begin
    wake_o = '0;
    for (int w = 0; w < NUM_WAKEUP; w++) begin
      if (wakeup_i[w].valid && !wakeup_i[w].speculative && 32'(wakeup_i[w].preg) < NUM_PREGS) begin
        wake_o[wakeup_i[w].preg] = 1'b1;
      end
    end
    if (load_confirm_i.valid && load_confirm_i.hit && 32'(load_confirm_i.preg) < NUM_PREGS) begin
      wake_o[load_confirm_i.preg] = 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PREGS; p++) begin : g_preg
    logic     pop_hit;
    br_mask_t tag;
    logic     free_hit;
    logic     retire_hit;
    logic     squash_hit;
    logic     set_hit;
    logic     set_ready;

    always_comb begin
      pop_hit = 1'b0;
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (pop_valid_i[k] && pop_preg_i[k] == PREG_W'(p)) pop_hit = 1'b1;
      end

      // Take the mask of last cycle's pop
      tag = tag_q[p];
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (late_valid_q[k] && late_preg_q[k] == PREG_W'(p)) tag = late_mask_q[k];
      end

      free_hit   = 1'b0;
      retire_hit = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < GROUP_WIDTH; k++) begin
          if (free_valid_i[t][k] && free_preg_i[t][k] == PREG_W'(p)) free_hit = 1'b1;
          if (retire_valid_i[t][k] && retire_preg_i[t][k] == PREG_W'(p)) retire_hit = 1'b1;
        end
      end

      // Return registers of killed micro-ops
      squash_hit = 1'b0;
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (restore_i[owner_q[p]] && restore_ckpt_i[owner_q[p]] == CKPT_ID_W'(c) && tag[c]) begin
          squash_hit = 1'b1;
        end
      end
      if (thread_flush_i[owner_q[p]] && inflight_q[p] && !retire_hit) squash_hit = 1'b1;

      set_hit   = 1'b0;
      set_ready = 1'b0;
      for (int s = 0; s < NUM_SET; s++) begin
        if (set_valid_i[s] && set_preg_i[s] == PREG_W'(p)) begin
          set_hit   = 1'b1;
          set_ready = set_ready_i[s];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_q[p]    <= 1'b0;
        ready_q[p]    <= 1'b0;
        inflight_q[p] <= 1'b0;
        owner_q[p]    <= 1'b0;
        tag_q[p]      <= '0;
      end else if (clear_i) begin
        alloc_q[p]    <= 1'b0;
        inflight_q[p] <= 1'b0;
        tag_q[p]      <= '0;
        if (wake_o[p]) ready_q[p] <= 1'b1;
      end else if (set_hit) begin
        alloc_q[p] <= 1'b1;
        ready_q[p] <= set_ready || wake_o[p];
      end else if (pop_hit) begin
        alloc_q[p]    <= 1'b1;
        ready_q[p]    <= 1'b0;
        inflight_q[p] <= 1'b1;
        owner_q[p]    <= pop_thread_i;
        tag_q[p]      <= '0;
      end else begin
        if (wake_o[p]) ready_q[p] <= 1'b1;
        if (free_hit || squash_hit) alloc_q[p] <= 1'b0;
        if (retire_hit || squash_hit) inflight_q[p] <= 1'b0;
        if (squash_hit) tag_q[p] <= '0;
        else tag_q[p] <= tag & ~release_i[owner_q[p]];
      end
    end
  end

endmodule
