// Multiplier and divider

module bsm_muldiv
  import bsm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  exec_t                       exec_i,
    input  flush_t    [NUM_THREADS-1:0] flush_i,
    input  br_clear_t [            1:0] br_clear_i,
    output logic                        mul_ready_o,
    output logic                        div_ready_o,
    output wakeup_t                     wakeup_o,
    output wb_t                         wb_o,
    output complete_t                   complete_o
);

  localparam int unsigned MUL_STAGES = 4;
  localparam int unsigned DIV_COUNT_W = 7;

  // A multiply selected now writes back in the same cycle as a divide whose
  // count is at this value, so such a multiply is held in its queue
  localparam logic [DIV_COUNT_W-1:0] DIV_COUNT_MUL_BLOCK = DIV_COUNT_W'(5);

  // The divide wakes its consumers three cycles before its writeback
  localparam logic [DIV_COUNT_W-1:0] DIV_COUNT_WAKEUP = DIV_COUNT_W'(2);

  typedef struct packed {
    logic                 thread;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [PREG_W-1:0]    prd;
    logic                 rd_used;
    br_mask_t             br_mask;
  } tag_t;

  // Memory and prediction fields of the payload are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  iq_payload_t                   payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          mul_request;
  logic                          mul_start;
  logic                          div_request;
  logic                          div_start;
  tag_t                          tag_ex;

  // Multiply stages two to four
  logic        [ MUL_STAGES-1:1] mul_valid_q;
  tag_t        [ MUL_STAGES-1:1] mul_tag_q;
  logic        [ MUL_STAGES-1:1] mul_live;
  logic        [       XLEN-1:0] mul_result;

  // Divide in flight
  tag_t                          div_tag_q;
  logic                          div_busy;
  logic        [DIV_COUNT_W-1:0] div_count;
  logic                          div_done;
  logic        [       XLEN-1:0] div_result;
  logic                          div_killed;

  // Writeback
  logic                          wb_valid_q;
  tag_t                          wb_tag_q;
  logic        [       XLEN-1:0] wb_value_q;

  // Release this cycle's checkpoints from a tag
  function automatic tag_t cleared(tag_t tag, br_clear_t [1:0] clear);
    tag_t result;
    result = tag;
    result.br_mask = mask_cleared(clear, tag.thread, tag.br_mask);
    return result;
  endfunction

  // Accept from execute
  assign payload = exec_i.payload;
  assign tag_ex = '{
          thread: payload.thread,
          rob_idx: payload.rob_idx,
          prd: payload.prd,
          rd_used: payload.rd_used,
          br_mask: payload.br_mask
      };
  assign mul_request = exec_i.valid && payload.fu == FU_MUL;
  assign mul_start = mul_request && !is_killed(flush_i, tag_ex.thread, tag_ex.br_mask);
  assign div_request = exec_i.valid && payload.fu == FU_DIV;
  assign div_start = div_request && !is_killed(flush_i, tag_ex.thread, tag_ex.br_mask);

  // Multiply pipeline
  bsm_multiplier u_multiplier (
      .clk_i,
      .valid_ex1_i   (mul_request),
      .valid_ex2_i   (mul_valid_q[1]),
      .valid_ex3_i   (mul_valid_q[2]),
      .a_ex1_i       (exec_i.src1),
      .b_ex1_i       (exec_i.src2),
      .a_signed_ex1_i(md_op_e'(payload.op) inside {MD_MULH, MD_MULHSU}),
      .b_signed_ex1_i(md_op_e'(payload.op) == MD_MULH),
      .high_ex1_i    (md_op_e'(payload.op) != MD_MUL),
      .word_ex1_i    (payload.word),
      .result_ex4_o  (mul_result)
  );

  always_comb begin
    for (int stage = 1; stage < MUL_STAGES; stage++) begin
      mul_live[stage] = mul_valid_q[stage] &&
          !is_killed(flush_i, mul_tag_q[stage].thread, mul_tag_q[stage].br_mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= '0;
    end else begin
      mul_valid_q[1] <= mul_start;
      for (int stage = 2; stage < MUL_STAGES; stage++) begin
        mul_valid_q[stage] <= mul_live[stage-1];
      end
    end
  end

  // Load the tags without the kill, which only the valid flops need
  always_ff @(posedge clk_i) begin
    if (mul_request) mul_tag_q[1] <= cleared(tag_ex, br_clear_i);
    for (int stage = 2; stage < MUL_STAGES; stage++) begin
      if (mul_valid_q[stage-1]) mul_tag_q[stage] <= cleared(mul_tag_q[stage-1], br_clear_i);
    end
  end

  // Divider
  assign div_killed = div_busy && is_killed(flush_i, div_tag_q.thread, div_tag_q.br_mask);

  bsm_divider #(
      .COUNT_W(DIV_COUNT_W)
  ) u_divider (
      .clk_i,
      .rst_ni,
      .start_i         (div_start),
      .operands_valid_i(div_request),
      .signed_i        (md_op_e'(payload.op) inside {MD_DIV, MD_REM}),
      .word_i          (payload.word),
      .remainder_i     (md_op_e'(payload.op) inside {MD_REM, MD_REMU}),
      .a_i             (exec_i.src1),
      .b_i             (exec_i.src2),
      .abort_i         (div_killed),
      .busy_o          (div_busy),
      .count_o         (div_count),
      .done_o          (div_done),
      .result_o        (div_result)
  );

  always_ff @(posedge clk_i) begin
    if (div_request && !div_busy) div_tag_q <= cleared(tag_ex, br_clear_i);
    else if (div_busy) div_tag_q <= cleared(div_tag_q, br_clear_i);
  end

  // Hold multiplies off the divider's writeback slot and block a second divide
  assign mul_ready_o = !(div_busy && div_count == DIV_COUNT_MUL_BLOCK);
  assign div_ready_o = !div_busy && !div_request;

  // Wake consumers
  always_comb begin
    wakeup_o = '0;
    if (mul_live[1] && mul_tag_q[1].rd_used) begin
      wakeup_o.valid = 1'b1;
      wakeup_o.preg  = mul_tag_q[1].prd;
    end else if (div_busy && !div_killed && div_count == DIV_COUNT_WAKEUP &&
                 div_tag_q.rd_used) begin
      wakeup_o.valid = 1'b1;
      wakeup_o.preg  = div_tag_q.prd;
    end
  end

  // Register the result for writeback
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= mul_live[MUL_STAGES-1] || (div_done && !div_killed);
    end
  end

  // A multiply never finishes in the divider's writeback cycle, so the
  // kill can stay out of the data enables here too
  always_ff @(posedge clk_i) begin
    if (mul_valid_q[MUL_STAGES-1]) begin
      wb_tag_q   <= cleared(mul_tag_q[MUL_STAGES-1], br_clear_i);
      wb_value_q <= mul_result;
    end else if (div_done) begin
      wb_tag_q   <= cleared(div_tag_q, br_clear_i);
      wb_value_q <= div_result;
    end
  end

  // Drop completions killed in writeback. The register write is kept, as in
  // the ALU, to keep the kill off the bypass path.
  always_comb begin
    logic live;
    live = wb_valid_q && !is_killed(flush_i, wb_tag_q.thread, wb_tag_q.br_mask);
    wb_o = '0;
    wb_o.valid = wb_valid_q && wb_tag_q.rd_used;
    wb_o.prd = wb_tag_q.prd;
    wb_o.value = wb_value_q;
    complete_o = '0;
    complete_o.valid = live;
    complete_o.thread = wb_tag_q.thread;
    complete_o.rob_idx = wb_tag_q.rob_idx;
    complete_o.value = wb_value_q;
  end

endmodule
