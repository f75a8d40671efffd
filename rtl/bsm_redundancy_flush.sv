// Flush arbiter

module bsm_redundancy_flush
  import bsm_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  config_e                                 cfg_i,
    input  br_resolve_t [            1:0]           resolve_i,
    input  tflush_req_t [NUM_THREADS-1:0]           tflush_req_i,
    input  logic        [NUM_THREADS-1:0][XLEN-1:0] arch_pc_i,
    input  logic                                    recovery_i,
    input  logic        [NUM_THREADS-1:0]           keep_i,
    input  logic                                    fatal_i,
    input  logic                                    halted_i,
    input  logic                                    drain_flush_i,
    input  logic                                    resume_i,
    input  logic        [NUM_THREADS-1:0][XLEN-1:0] resume_pc_i,
    output flush_t      [NUM_THREADS-1:0]           flush_o,
    output logic        [NUM_THREADS-1:0]           keep_o,
    output br_clear_t   [            1:0]           br_clear_o
);

  localparam logic [XLEN-1:0] INSTR_BYTES = XLEN'(4);

  flush_t    [NUM_THREADS-1:0]           higher_d;
  flush_t    [NUM_THREADS-1:0]           higher_decoded;
  flush_t    [            1:0]           branch_decoded;
  flush_t    [NUM_THREADS-1:0]           flush_decoded;
  flush_t    [NUM_THREADS-1:0]           flush_q;
  logic      [NUM_THREADS-1:0]           keep_d;
  logic      [NUM_THREADS-1:0]           keep_q;
  logic      [NUM_THREADS-1:0][XLEN-1:0] next_pc;
  br_clear_t [            1:0]           clear_d;
  br_clear_t [            1:0]           clear_q;

  logic      [            1:0]           live;
  logic      [            1:0]           mispredict;
  logic      [            1:0]           kill_wins;
  logic                                  same_thread;
  logic                                  one_older;
  logic      [NUM_THREADS-1:0]           higher_flush;

  // Drop resolutions killed by the broadcast of their own cycle
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic thread;
      thread = resolve_i[i].thread;
      live[i] = resolve_i[i].valid && !is_killed(flush_q, thread, resolve_i[i].br_mask);
      mispredict[i] = live[i] && resolve_i[i].mispredict;
    end
  end

  // Pick the older mispredict of a thread
  always_comb begin
    same_thread = resolve_i[0].thread == resolve_i[1].thread;
    one_older = ckpt_held(resolve_i[0].br_mask, resolve_i[1].ckpt_id);
    kill_wins[0] = mispredict[0] && !(mispredict[1] && same_thread && one_older);
    kill_wins[1] = mispredict[1] && !(mispredict[0] && same_thread && !one_older);
  end

  // Build each resolution's branch flush with its kill mask decoded
  //
  // Only the kill test and the older pick depend on this cycle's broadcast,
  // so the fields, the checkpoint decode and the other flush kinds are ready
  // before them and the last step is a select.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      branch_decoded[i] = '0;
      branch_decoded[i].valid = 1'b1;
      branch_decoded[i].kind = FLUSH_BRANCH;
      branch_decoded[i].ckpt_id = resolve_i[i].ckpt_id;
      branch_decoded[i].redirect = 1'b1;
      branch_decoded[i].ftq_idx = resolve_i[i].ftq_idx;
      branch_decoded[i].taken = resolve_i[i].taken;
      branch_decoded[i].target = resolve_i[i].taken ? resolve_i[i].target :
          prefix_add(resolve_i[i].pc, INSTR_BYTES);
      branch_decoded[i] = decode_flush(branch_decoded[i]);
    end
  end

  // Restart a thread after its performed access, which the recovery keeps
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) next_pc[t] = prefix_add(arch_pc_i[t], INSTR_BYTES);
  end

  // Rank the flushes above a branch
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      higher_d[t] = '0;
      keep_d[t] = 1'b0;
      higher_flush[t] = halted_i || fatal_i || recovery_i || drain_flush_i
                      || (resume_i && thread_runs(cfg_i, t[0])) || tflush_req_i[t].valid;
      if (halted_i) begin
        higher_d[t] = '0;
      end else if (fatal_i) begin
        higher_d[t].valid = 1'b1;
        higher_d[t].kind  = FLUSH_RECOVERY;
      end else if (recovery_i) begin
        higher_d[t].valid = 1'b1;
        higher_d[t].kind = FLUSH_RECOVERY;
        higher_d[t].redirect = thread_runs(cfg_i, t[0]);
        higher_d[t].target = keep_i[t] ? next_pc[t] : arch_pc_i[t];
        keep_d[t] = keep_i[t];
      end else if (drain_flush_i) begin
        higher_d[t].valid = 1'b1;
        higher_d[t].kind  = FLUSH_THREAD;
      end else if (resume_i && thread_runs(cfg_i, t[0])) begin
        higher_d[t].valid = 1'b1;
        higher_d[t].kind = FLUSH_THREAD;
        higher_d[t].redirect = 1'b1;
        higher_d[t].target = resume_pc_i[t];
        higher_d[t].clear_predictor = 1'b1;
      end else if (tflush_req_i[t].valid) begin
        higher_d[t].valid = 1'b1;
        higher_d[t].kind = FLUSH_THREAD;
        higher_d[t].redirect = 1'b1;
        higher_d[t].target = tflush_req_i[t].target;
      end
      higher_decoded[t] = decode_flush(higher_d[t]);
    end
  end

  // Select the broadcast of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_decoded[t] = '0;
      if (higher_flush[t]) begin
        flush_decoded[t] = higher_decoded[t];
      end else begin
        for (int i = 0; i < 2; i++) begin
          if (kill_wins[i] && (resolve_i[i].thread == t[0])) flush_decoded[t] = branch_decoded[i];
        end
      end
    end
  end

  // Release checkpoints of correct branches that survive this cycle
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      clear_d[j].valid = live[j] && !resolve_i[j].mispredict
                       && resolve_i[j].ckpt_valid
                       && !higher_flush[resolve_i[j].thread]
                       && !(mispredict[1-j] && same_thread
                            && ckpt_held(resolve_i[j].br_mask, resolve_i[1-j].ckpt_id));
      clear_d[j].thread = resolve_i[j].thread;
      clear_d[j].ckpt_id = resolve_i[j].ckpt_id;
      clear_d[j].mask = '0;
    end
  end

  // Register the broadcast. Every field is loaded and reset, so an idle
  // channel reads as zero, as the units expect of a flush without valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
      clear_q <= '0;
      keep_q  <= '0;
    end else begin
      flush_q <= flush_decoded;
      keep_q  <= keep_d;
      clear_q <= {decode_clear(clear_d[1]), decode_clear(clear_d[0])};
    end
  end

  assign flush_o = flush_q;
  assign keep_o = keep_q;
  assign br_clear_o = clear_q;

endmodule
