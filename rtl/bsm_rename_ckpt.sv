// Rename checkpoint store

module bsm_rename_ckpt
  import bsm_pkg::*;
  import bsm_rename_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  flush_t    [NUM_THREADS-1:0]                 flush_i,
    input  logic      [NUM_THREADS-1:0]                 branch_flush_i,
    input  logic      [NUM_THREADS-1:0]                 thread_flush_i,
    input  br_clear_t [            1:0]                 br_clear_i,
    input  logic                                        clear_i,
    input  logic                                        rn1_thread_i,
    input  rn2_slot_t [GROUP_WIDTH-1:0]                 rn1_slot_i,
    input  br_mask_t                                    rn1_new_i,
    input  rn2_slot_t [GROUP_WIDTH-1:0]                 rn2_slot_i,
    input  logic      [GROUP_WIDTH-1:0]                 rn2_live_i,
    input  logic                                        rn2_thread_i,
    input  map_t      [GROUP_WIDTH-1:0]                 rn2_image_a_i,
    input  map_t      [GROUP_WIDTH-1:0]                 rn2_image_b_i,
    output br_mask_t  [NUM_THREADS-1:0]                 busy_o,
    output br_mask_t  [NUM_THREADS-1:0]                 clear_mask_o,
    output br_mask_t  [NUM_THREADS-1:0]                 release_mask_o,
    output map_t      [NUM_THREADS-1:0]                 restore_a_o,
    output map_t      [NUM_THREADS-1:0]                 restore_b_o,
    output fl_ptr_t   [NUM_THREADS-1:0]                 restore_ptr_o,
    output logic      [NUM_THREADS-1:0][CKPT_CNT_W-1:0] free_o
);

  map_t     [NUM_THREADS-1:0][ NUM_CKPTS-1:0] map_a_q;
  map_t     [NUM_THREADS-1:0][ NUM_CKPTS-1:0] map_b_q;
  fl_ptr_t  [NUM_THREADS-1:0][ NUM_CKPTS-1:0] ptr_q;
  br_mask_t [NUM_THREADS-1:0]                 busy_q;
  br_mask_t [NUM_THREADS-1:0]                 busy_d;
  br_mask_t [NUM_THREADS-1:0][ NUM_CKPTS-1:0] older_q;
  logic     [NUM_THREADS-1:0][CKPT_CNT_W-1:0] free_q;
  br_mask_t [NUM_THREADS-1:0]                 clear_mask;
  br_mask_t [NUM_THREADS-1:0]                 release_mask;

  // Release the checkpoints of correct branches, killed branches and flushes
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_mask[t] = '0;
      for (int b = 0; b < 2; b++) begin
        if (br_clear_i[b].valid && br_clear_i[b].thread == t[0]) begin
          clear_mask[t][br_clear_i[b].ckpt_id] = 1'b1;
        end
      end
      release_mask[t] = clear_mask[t];
      if (branch_flush_i[t]) begin
        release_mask[t][flush_i[t].ckpt_id] = 1'b1;
        for (int c = 0; c < NUM_CKPTS; c++) begin
          if (ckpt_held(older_q[t][c], flush_i[t].ckpt_id)) release_mask[t][c] = 1'b1;
        end
      end
      if (thread_flush_i[t]) release_mask[t] = '1;
    end
  end

  assign busy_o         = busy_q;
  assign clear_mask_o   = clear_mask;
  assign release_mask_o = release_mask;
  assign free_o         = free_q;

  // Read the checkpoint of each thread's branch flush
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      restore_a_o[t]   = '0;
      restore_b_o[t]   = '0;
      restore_ptr_o[t] = '0;
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (flush_i[t].ckpt_id == CKPT_ID_W'(c)) begin
          restore_a_o[t]   = map_a_q[t][c];
          restore_b_o[t]   = map_b_q[t][c];
          restore_ptr_o[t] = ptr_q[t][c];
        end
      end
    end
  end

  // Take checkpoints in rename 2
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (rn2_live_i[k] && rn2_slot_i[k].ckpt_valid) begin
        map_a_q[rn2_thread_i][rn2_slot_i[k].ckpt_id] <= rn2_image_a_i[k];
        map_b_q[rn2_thread_i][rn2_slot_i[k].ckpt_id] <= rn2_image_b_i[k];
        ptr_q[rn2_thread_i][rn2_slot_i[k].ckpt_id]   <= rn2_slot_i[k].ckpt_ptr;
      end
    end
  end

  // Allocate in rename 1 and release
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      busy_d[t] = busy_q[t] & ~release_mask[t];
      if (rn1_thread_i == t[0]) busy_d[t] = busy_d[t] | rn1_new_i;
      if (clear_i) busy_d[t] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      older_q <= '0;
      free_q  <= '0;
    end else begin
      busy_q <= busy_d;
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic [CKPT_CNT_W-1:0] free_count;
        free_count = '0;
        for (int c = 0; c < NUM_CKPTS; c++) begin
          older_q[t][c] <= older_q[t][c] & ~release_mask[t];
          if (!busy_d[t][c]) free_count = free_count + 1'b1;
        end
        free_q[t] <= free_count;
      end
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        if (rn1_slot_i[k].ckpt_valid) begin
          older_q[rn1_thread_i][rn1_slot_i[k].ckpt_id] <= rn1_slot_i[k].br_mask;
        end
      end
    end
  end

endmodule
