// Rename checkpoint store

module bsm_rename_ckpt
  import bsm_pkg::*;
  import bsm_rename_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  flush_t    [NUM_THREADS-1:0]                 flush_i,
    input  logic      [NUM_THREADS-1:0]                 thread_flush_i,
    input  br_clear_t [            1:0]                 br_clear_i,
    input  logic                                        clear_i,
    input  logic                                        rn1_thread_i,
    input  rn2_slot_t [GROUP_WIDTH-1:0]                 rn1_slot_i,
    input  br_mask_t                                    rn1_new_i,
    input  rn2_slot_t [GROUP_WIDTH-1:0]                 rn2_slot_i,
    input  logic      [GROUP_WIDTH-1:0]                 rn2_live_i,
    input  logic                                        rn2_thread_i,
    input  code_t     [GROUP_WIDTH-1:0]                 rn2_old_code_i,
    input  map_t      [NUM_THREADS-1:0]                 spec_a_i,
    input  map_t      [NUM_THREADS-1:0]                 spec_b_i,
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

  // Checkpoints taken in rename 2, written a cycle later
  logic     [GROUP_WIDTH-1:0]                 take_q;
  logic     [GROUP_WIDTH-1:0][ CKPT_ID_W-1:0] take_id_q;
  fl_ptr_t  [GROUP_WIDTH-1:0]                 take_ptr_q;
  logic                                       take_thread_q;
  logic     [GROUP_WIDTH-1:0]                 undo_q;
  logic     [GROUP_WIDTH-1:0][    AREG_W-1:0] undo_areg_q;
  code_t    [GROUP_WIDTH-1:0]                 undo_code_q;
  map_t     [GROUP_WIDTH-1:0]                 image_a;
  map_t     [GROUP_WIDTH-1:0]                 image_b;

  // Release the checkpoints of correct branches, killed branches and flushes
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_mask[t] = '0;
      for (int b = 0; b < 2; b++) begin
        if (br_clear_i[b].thread == t[0]) clear_mask[t] = clear_mask[t] | br_clear_i[b].mask;
      end
      release_mask[t] = clear_mask[t] | flush_i[t].kill_mask;
      for (int c = 0; c < NUM_CKPTS; c++) begin
        if (|(older_q[t][c] & flush_i[t].kill_mask)) release_mask[t][c] = 1'b1;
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
        if (flush_i[t].kill_mask[c]) begin
          restore_a_o[t]   = map_a_q[t][c];
          restore_b_o[t]   = map_b_q[t][c];
          restore_ptr_o[t] = ptr_q[t][c];
        end
      end
    end
  end

  // Record the checkpoints of rename 2 with each slot's destination and the
  // mapping it had before the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
    end else begin
      for (int k = 0; k < GROUP_WIDTH; k++) begin
        take_q[k] <= rn2_live_i[k] && rn2_slot_i[k].ckpt_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    take_thread_q <= rn2_thread_i;
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      take_id_q[k]   <= rn2_slot_i[k].ckpt_id;
      take_ptr_q[k]  <= rn2_slot_i[k].ckpt_ptr;
      undo_q[k]      <= rn2_live_i[k] && rn2_slot_i[k].writes;
      undo_areg_q[k] <= rn2_slot_i[k].uop.rd;
      undo_code_q[k] <= rn2_old_code_i[k];
    end
  end

  // Rebuild each slot's image from the speculative map, which now holds the
  // whole group, by taking back the writes of the younger slots. The oldest
  // younger writer of an entry goes last, so its old mapping wins. The write
  // lands a cycle after rename 2, while the branch is in dispatch, so no
  // restore can read the checkpoint before it is written.
  always_comb begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      image_a[k] = spec_a_i[take_thread_q];
      image_b[k] = spec_b_i[take_thread_q];
      for (int j = GROUP_WIDTH - 1; j > k; j--) begin
        if (undo_q[j]) begin
          image_a[k][undo_areg_q[j]] = undo_code_q[j];
          image_b[k][undo_areg_q[j]] = undo_code_q[j];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < GROUP_WIDTH; k++) begin
      if (take_q[k]) begin
        map_a_q[take_thread_q][take_id_q[k]] <= image_a[k];
        map_b_q[take_thread_q][take_id_q[k]] <= image_b[k];
        ptr_q[take_thread_q][take_id_q[k]]   <= take_ptr_q[k];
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
