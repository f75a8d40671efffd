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
    input  logic                                    fatal_i,
    input  logic                                    halted_i,
    input  logic                                    drain_flush_i,
    input  logic                                    resume_i,
    input  logic        [NUM_THREADS-1:0][XLEN-1:0] resume_pc_i,
    output flush_t      [NUM_THREADS-1:0]           flush_o,
    output br_clear_t   [            1:0]           br_clear_o
);

  localparam logic [XLEN-1:0] INSTR_BYTES = XLEN'(4);

  // Test a checkpoint bit. The shift gives 0 for an identifier past the last
  // checkpoint instead of an out-of-range select.
  function automatic logic holds(br_mask_t mask, logic [CKPT_ID_W-1:0] ckpt_id);
    return |(mask & (br_mask_t'(1) << ckpt_id));
  endfunction

  logic [1:0] mispredict;
  logic [1:0] kill_wins;
  logic same_thread;
  logic one_older;
  logic [NUM_THREADS-1:0] higher_flush;

  // Pick the older mispredict of a thread
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      mispredict[i] = resolve_i[i].valid && resolve_i[i].mispredict;
    end
    same_thread = resolve_i[0].thread == resolve_i[1].thread;
    one_older = holds(resolve_i[0].br_mask, resolve_i[1].ckpt_id);
    kill_wins[0] = mispredict[0] && !(mispredict[1] && same_thread && one_older);
    kill_wins[1] = mispredict[1] && !(mispredict[0] && same_thread && !one_older);
  end

  // Merge the flush kinds per thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_o[t] = '0;
      higher_flush[t] = halted_i || fatal_i || recovery_i || tflush_req_i[t].valid;
      if (halted_i) begin
        flush_o[t] = '0;
      end else if (fatal_i) begin
        flush_o[t].valid = 1'b1;
        flush_o[t].kind  = FLUSH_RECOVERY;
      end else if (recovery_i) begin
        flush_o[t].valid = 1'b1;
        flush_o[t].kind = FLUSH_RECOVERY;
        flush_o[t].redirect = thread_runs(cfg_i, t[0]);
        flush_o[t].target = arch_pc_i[t];
      end else if (tflush_req_i[t].valid) begin
        flush_o[t].valid = 1'b1;
        flush_o[t].kind = FLUSH_THREAD;
        flush_o[t].redirect = 1'b1;
        flush_o[t].target = tflush_req_i[t].target;
      end else begin
        for (int i = 0; i < 2; i++) begin
          if (kill_wins[i] && (resolve_i[i].thread == t[0])) begin
            flush_o[t].valid = 1'b1;
            flush_o[t].kind = FLUSH_BRANCH;
            flush_o[t].ckpt_id = resolve_i[i].ckpt_id;
            flush_o[t].redirect = 1'b1;
            flush_o[t].ftq_idx = resolve_i[i].ftq_idx;
            flush_o[t].taken = resolve_i[i].taken;
            flush_o[t].target = resolve_i[i].taken ? resolve_i[i].target
                                                   : resolve_i[i].pc + INSTR_BYTES;
          end
        end
      end
    end
  end

  // Release checkpoints of correct branches that survive this cycle
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      br_clear_o[j].valid = resolve_i[j].valid && !resolve_i[j].mispredict
                          && resolve_i[j].ckpt_valid
                          && !higher_flush[resolve_i[j].thread]
                          && !(mispredict[1-j] && same_thread
                               && holds(resolve_i[j].br_mask, resolve_i[1-j].ckpt_id));
      br_clear_o[j].thread = resolve_i[j].thread;
      br_clear_o[j].ckpt_id = resolve_i[j].ckpt_id;
    end
  end

  // Mode switches and the flush register are not built yet
  logic switch_unused;
  assign switch_unused = ^{clk_i, rst_ni, drain_flush_i, resume_i, resume_pc_i};

endmodule
