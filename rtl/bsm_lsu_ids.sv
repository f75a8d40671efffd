// Data request id tracking

module bsm_lsu_ids
  import bsm_pkg::*;
  import bsm_lsu_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic                        free_valid_next_o,
    output logic      [  DMEM_ID_W-1:0] free_id_o,
    input  logic                        alloc_i,
    input  id_entry_t                   alloc_entry_i,
    input  logic                        rsp_valid_i,
    input  logic      [  DMEM_ID_W-1:0] rsp_id_i,
    output id_entry_t                   rsp_entry_o,
    input  logic      [   DMEM_IDS-1:0] drop_i,
    input  flush_t    [NUM_THREADS-1:0] flush_i,
    input  br_clear_t [            1:0] br_clear_i,
    output logic      [NUM_THREADS-1:0] busy_next_o,
    output logic      [NUM_THREADS-1:0] store_busy_next_o
);

  id_entry_t [DMEM_IDS-1:0] entry_q, entry_d;
  logic free_valid_d;
  logic [DMEM_ID_W-1:0] free_id_q, free_id_d;

  // Choose next cycle's lowest free id, so that the port's id and valid leave flops
  always_comb begin
    free_valid_d = 1'b0;
    free_id_d = '0;
    for (int i = DMEM_IDS - 1; i >= 0; i--) begin
      if (!entry_d[i].valid) begin
        free_valid_d = 1'b1;
        free_id_d = DMEM_ID_W'(i);
      end
    end
  end

  assign free_valid_next_o = free_valid_d;
  assign free_id_o = free_id_q;

  assign rsp_entry_o = entry_q[rsp_id_i];

  always_comb begin
    entry_d = entry_q;

    // Drop responses of removed loads
    for (int i = 0; i < DMEM_IDS; i++) begin
      if (entry_q[i].valid && entry_q[i].kind != REQ_STORE && !entry_q[i].performed && is_killed(
              flush_i, entry_q[i].thread, entry_q[i].br_mask
          )) begin
        entry_d[i].drop = 1'b1;
      end
      entry_d[i].br_mask = mask_cleared(br_clear_i, entry_q[i].thread, entry_q[i].br_mask);
    end

    for (int i = 0; i < DMEM_IDS; i++) begin
      if (drop_i[i]) entry_d[i].drop = 1'b1;
    end

    if (rsp_valid_i) entry_d[rsp_id_i].valid = 1'b0;

    if (alloc_i) begin
      entry_d[free_id_o] = alloc_entry_i;
      entry_d[free_id_o].valid = 1'b1;
      entry_d[free_id_o].br_mask =
          mask_cleared(br_clear_i, alloc_entry_i.thread, alloc_entry_i.br_mask);
      if (alloc_entry_i.kind != REQ_STORE && !alloc_entry_i.performed && is_killed(
              flush_i, alloc_entry_i.thread, alloc_entry_i.br_mask
          )) begin
        entry_d[free_id_o].drop = 1'b1;
      end
    end
  end

  // Report the threads with requests outstanding in the next cycle
  always_comb begin
    busy_next_o = '0;
    store_busy_next_o = '0;
    for (int i = 0; i < DMEM_IDS; i++) begin
      if (entry_d[i].valid) begin
        busy_next_o[entry_d[i].thread] = 1'b1;
        if (entry_d[i].kind == REQ_STORE || entry_d[i].from_sq) begin
          store_busy_next_o[entry_d[i].thread] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q   <= '0;
      free_id_q <= '0;
    end else begin
      entry_q   <= entry_d;
      free_id_q <= free_id_d;
    end
  end


endmodule
