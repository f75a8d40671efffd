// Flush arbiter unit test

module tb_flush;
  import bsm_pkg::*;

  localparam time PERIOD = 10ns;

  logic clk;
  logic rst_n;
  config_e cfg;
  br_resolve_t [1:0] resolve;
  tflush_req_t [NUM_THREADS-1:0] tflush_req;
  logic [NUM_THREADS-1:0][XLEN-1:0] arch_pc;
  logic recovery;
  logic fatal;
  logic halted;
  logic drain_flush;
  logic resume;
  logic [NUM_THREADS-1:0][XLEN-1:0] resume_pc;
  flush_t [NUM_THREADS-1:0] flush;
  logic [NUM_THREADS-1:0] keep;
  logic [NUM_THREADS-1:0] keep_out;
  br_clear_t [1:0] br_clear;

  int passed;
  int failed;

  bsm_redundancy_flush u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .resolve_i    (resolve),
      .tflush_req_i (tflush_req),
      .arch_pc_i    (arch_pc),
      .recovery_i   (recovery),
      .keep_i       (keep),
      .fatal_i      (fatal),
      .halted_i     (halted),
      .drain_flush_i(drain_flush),
      .resume_i     (resume),
      .resume_pc_i  (resume_pc),
      .flush_o      (flush),
      .keep_o       (keep_out),
      .br_clear_o   (br_clear)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Count a check
  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  task automatic idle_inputs();
    keep = '0;
    resolve = '0;
    tflush_req = '0;
    recovery = 1'b0;
    fatal = 1'b0;
    halted = 1'b0;
    drain_flush = 1'b0;
    resume = 1'b0;
  endtask

  // Let the inputs set since the last falling edge be registered
  task automatic cycle();
    @(negedge clk);
  endtask

  function automatic br_mask_t mask_of(input int ckpt);
    return br_mask_t'(1) << ckpt;
  endfunction

  function automatic br_resolve_t branch(input logic thread, input logic mispredict, input int ckpt,
                                         input br_mask_t mask, input logic taken,
                                         input logic [XLEN-1:0] pc);
    br_resolve_t resolution;
    resolution = '0;
    resolution.valid = 1'b1;
    resolution.thread = thread;
    resolution.pc = pc;
    resolution.ctrl = CTRL_BRANCH;
    resolution.taken = taken;
    resolution.target = pc + 64'h80;
    resolution.mispredict = mispredict;
    resolution.ftq_idx = FTQ_IDX_W'(ckpt + 1);
    resolution.ckpt_valid = 1'b1;
    resolution.ckpt_id = CKPT_ID_W'(ckpt);
    resolution.br_mask = mask;
    return resolution;
  endfunction

  function automatic tflush_req_t trap(input logic [XLEN-1:0] target);
    tflush_req_t request;
    request.valid  = 1'b1;
    request.reason = TFLUSH_TRAP;
    request.target = target;
    return request;
  endfunction

  function automatic logic is_kill(input flush_t channel, input int ckpt,
                                   input logic [XLEN-1:0] target);
    return channel.valid && channel.kind == FLUSH_BRANCH && channel.ckpt_id == CKPT_ID_W'(ckpt)
        && channel.redirect && channel.target == target && !channel.clear_predictor;
  endfunction

  function automatic logic is_thread_flush(input flush_t channel, input logic redirect,
                                           input logic [XLEN-1:0] target,
                                           input logic clear_predictor);
    return channel.valid && channel.kind == FLUSH_THREAD && channel.redirect == redirect
        && (!redirect || channel.target == target) && channel.clear_predictor == clear_predictor;
  endfunction

  task automatic do_reset();
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check(!flush[0].valid && !flush[1].valid && !br_clear[0].valid && !br_clear[1].valid,
          "reset clears the broadcast");
    rst_n = 1'b1;
    cycle();
  endtask

  // Each cause leaves from the register one cycle later
  task automatic test_registered();
    $display("test: broadcast one cycle after its cause");
    resolve[0] = branch(1'b0, 1'b1, 2, '0, 1'b1, 64'h1000);
    resolve[1] = branch(1'b1, 1'b0, 4, '0, 1'b0, 64'h2000);
    #1;
    check(!flush[0].valid && !br_clear[1].valid, "nothing leaves in the cycle of the cause");
    cycle();
    idle_inputs();
    check(is_kill(flush[0], 2, 64'h1080
          ) && flush[0].taken && flush[0].ftq_idx == 3 && !flush[1].valid,
          "taken mispredict is a kill in the next cycle");
    check(br_clear[1].valid && br_clear[1].thread && br_clear[1].ckpt_id == 4 && !br_clear[0].valid,
          "correct branch is released in the next cycle");
    cycle();
    check(!flush[0].valid && !flush[1].valid && !br_clear[0].valid && !br_clear[1].valid,
          "a broadcast lasts one cycle");

    resolve[1] = branch(1'b1, 1'b1, 0, '0, 1'b0, 64'h3000);
    cycle();
    idle_inputs();
    check(is_kill(flush[1], 0, 64'h3004) && !flush[1].taken && !flush[0].valid,
          "not-taken mispredict restarts after the branch");
    cycle();
  endtask

  // Two mispredicts of one thread in consecutive cycles
  task automatic test_back_to_back();
    $display("test: mispredicts of one thread in consecutive cycles");

    // Younger first: two broadcasts, the older checkpoint last
    resolve[0] = branch(1'b0, 1'b1, 3, mask_of(1), 1'b1, 64'h4000);
    cycle();
    resolve[0] = branch(1'b0, 1'b1, 1, '0, 1'b0, 64'h3f00);
    check(is_kill(flush[0], 3, 64'h4080), "younger first: younger kill first");
    cycle();
    idle_inputs();
    check(is_kill(flush[0], 1, 64'h3f04), "younger first: older kill last");
    cycle();
    check(!flush[0].valid, "younger first: two broadcasts only");

    // Older first: the younger one is killed by the broadcast of its cycle
    resolve[1] = branch(1'b0, 1'b1, 1, '0, 1'b1, 64'h5000);
    cycle();
    resolve[1] = branch(1'b0, 1'b1, 3, mask_of(1), 1'b1, 64'h5100);
    resolve[0] = branch(1'b0, 1'b0, 4, mask_of(1) | mask_of(3), 1'b0, 64'h5200);
    check(is_kill(flush[0], 1, 64'h5080), "older first: older kill");
    cycle();
    idle_inputs();
    check(!flush[0].valid && !flush[1].valid, "older first: killed mispredict is ignored");
    check(!br_clear[0].valid && !br_clear[1].valid,
          "older first: killed branch keeps its checkpoint");

    // A resolution outside the killed checkpoint still counts
    resolve[0] = branch(1'b0, 1'b1, 2, mask_of(0), 1'b1, 64'h6000);
    cycle();
    resolve[0] = branch(1'b0, 1'b0, 0, '0, 1'b0, 64'h5f00);
    resolve[1] = branch(1'b1, 1'b1, 5, mask_of(2), 1'b0, 64'h6100);
    check(is_kill(flush[0], 2, 64'h6080), "kill of checkpoint 2");
    cycle();
    idle_inputs();
    check(br_clear[0].valid && br_clear[0].ckpt_id == 0 && !br_clear[0].thread,
          "older correct branch is released beside the kill");
    check(is_kill(flush[1], 5, 64'h6104) && !flush[0].valid,
          "the kill of one thread spares the other thread's resolution");
    cycle();

    // Two mispredicts of one thread in one cycle, older on either ALU
    resolve[0] = branch(1'b0, 1'b1, 4, mask_of(2), 1'b1, 64'h7000);
    resolve[1] = branch(1'b0, 1'b1, 2, '0, 1'b1, 64'h6f00);
    cycle();
    resolve[0] = branch(1'b1, 1'b1, 2, '0, 1'b0, 64'h7100);
    resolve[1] = branch(1'b1, 1'b1, 4, mask_of(2), 1'b0, 64'h7200);
    check(is_kill(flush[0], 2, 64'h6f80) && !flush[1].valid, "older mispredict on ALU 1 wins");
    cycle();
    idle_inputs();
    check(is_kill(flush[1], 2, 64'h7104) && !flush[0].valid, "older mispredict on ALU 0 wins");
    cycle();
  endtask

  // A thread flush and a mispredict of the same thread
  task automatic test_thread_flush();
    $display("test: thread flush against a mispredict");

    // In the same cycle the thread flush wins and the kill is dropped
    tflush_req[0] = trap(64'h8000_0400);
    resolve[0] = branch(1'b0, 1'b1, 1, '0, 1'b1, 64'h8000);
    resolve[1] = branch(1'b0, 1'b0, 2, '0, 1'b1, 64'h8100);
    cycle();
    idle_inputs();
    check(is_thread_flush(flush[0], 1'b1, 64'h8000_0400, 1'b0) && !flush[1].valid,
          "thread flush beats a kill of its thread");
    check(!br_clear[0].valid && !br_clear[1].valid, "no release in a thread flushed that cycle");
    cycle();
    check(!flush[0].valid, "the dropped mispredict never leaves");

    // In the cycle the thread flush is broadcast the mispredict is ignored
    tflush_req[1] = trap(64'h8000_0800);
    cycle();
    idle_inputs();
    resolve[0] = branch(1'b1, 1'b1, 0, '0, 1'b1, 64'h9000);
    resolve[1] = branch(1'b1, 1'b0, 3, '0, 1'b1, 64'h9100);
    check(is_thread_flush(flush[1], 1'b1, 64'h8000_0800, 1'b0), "registered thread flush");
    cycle();
    idle_inputs();
    check(!flush[1].valid && !br_clear[0].valid && !br_clear[1].valid,
          "mispredict killed by the thread flush broadcast is ignored");
    cycle();

    // A trap of one thread never drops the other thread's kill
    tflush_req[1] = trap(64'h8000_0c00);
    resolve[1] = branch(1'b0, 1'b1, 5, '0, 1'b0, 64'ha000);
    resolve[0] = branch(1'b1, 1'b0, 2, '0, 1'b0, 64'ha100);
    cycle();
    idle_inputs();
    check(is_kill(flush[0], 5, 64'ha004), "kill of thread 0 beside a trap of thread 1");
    check(is_thread_flush(flush[1], 1'b1, 64'h8000_0c00, 1'b0), "trap of thread 1");
    check(!br_clear[0].valid, "no release in the trapping thread");
    cycle();
    tflush_req[0] = trap(64'h8000_1000);
    resolve[0] = branch(1'b1, 1'b1, 1, '0, 1'b1, 64'hb000);
    cycle();
    idle_inputs();
    check(is_kill(flush[1], 1, 64'hb080) && is_thread_flush(flush[0], 1'b1, 64'h8000_1000, 1'b0),
          "kill of thread 1 beside a trap of thread 0");
    cycle();
  endtask

  // Recovery and fatal against every other cause
  task automatic load_everything();
    resolve[0] = branch(1'b0, 1'b1, 1, '0, 1'b1, 64'hc000);
    resolve[1] = branch(1'b1, 1'b0, 2, '0, 1'b1, 64'hc100);
    tflush_req[0] = trap(64'h8000_1400);
    tflush_req[1] = trap(64'h8000_1800);
    drain_flush = 1'b1;
    resume = 1'b1;
  endtask

  task automatic test_recovery_fatal();
    $display("test: recovery and fatal against every cause");
    arch_pc[0] = 64'h8000_2000;
    arch_pc[1] = 64'h8000_3000;

    load_everything();
    recovery = 1'b1;
    cycle();
    idle_inputs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(
          flush[t].valid && flush[t].kind == FLUSH_RECOVERY && flush[t].redirect
            && flush[t].target == arch_pc[t] && !flush[t].clear_predictor,
          $sformatf("recovery fills channel %0d", t));
    end
    check(!br_clear[0].valid && !br_clear[1].valid, "no release beside a recovery");
    check(keep_out == '0, "a recovery without a performed access keeps nothing");
    cycle();

    load_everything();
    recovery = 1'b1;
    keep[1] = 1'b1;
    cycle();
    idle_inputs();
    check(flush[0].target == arch_pc[0] && flush[1].target == arch_pc[1] + 64'd4,
          "a kept access restarts its thread after it");
    check(keep_out == 2'b10, "the kept thread is announced with the broadcast");
    cycle();
    check(keep_out == '0, "the keep lasts one broadcast");

    cfg = CFG_SPLIT_PARKED;
    recovery = 1'b1;
    cycle();
    idle_inputs();
    check(flush[0].redirect && flush[1].valid && !flush[1].redirect,
          "recovery restarts only the running thread");
    cfg = CFG_SPLIT_BOTH;
    cycle();

    load_everything();
    recovery = 1'b1;
    fatal = 1'b1;
    cycle();
    idle_inputs();
    halted = 1'b1;
    load_everything();
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(flush[t].valid && flush[t].kind == FLUSH_RECOVERY && !flush[t].redirect, $sformatf(
            "fatal fills channel %0d without a restart", t));
    end
    check(!br_clear[0].valid && !br_clear[1].valid, "no release beside a fatal flush");
    cycle();
    check(!flush[0].valid && !flush[1].valid && !br_clear[0].valid && !br_clear[1].valid,
          "nothing leaves after the stop");
    idle_inputs();
    cycle();
  endtask

  // Drain flush and resume of a mode switch
  task automatic test_switch();
    $display("test: drain flush and resume");
    resume_pc[0] = 64'h8000_4000;
    resume_pc[1] = 64'h8000_5000;

    drain_flush = 1'b1;
    tflush_req[0] = trap(64'h8000_1c00);
    resolve[0] = branch(1'b1, 1'b1, 1, '0, 1'b1, 64'hd000);
    resolve[1] = branch(1'b0, 1'b0, 2, '0, 1'b1, 64'hd100);
    cycle();
    idle_inputs();
    for (int t = 0; t < NUM_THREADS; t++) begin
      check(is_thread_flush(flush[t], 1'b0, '0, 1'b0), $sformatf(
            "drain flushes thread %0d without a restart", t));
    end
    check(!br_clear[0].valid && !br_clear[1].valid, "no release beside a drain flush");
    cycle();

    for (int c = 0; c < 3; c++) begin
      config_e mode;
      mode = (c == 0) ? CFG_SPLIT_BOTH : ((c == 1) ? CFG_REDUNDANT : CFG_SPLIT_PARKED);
      cfg = mode;
      resume = 1'b1;
      tflush_req[0] = trap(64'h8000_2400);
      resolve[0] = branch(1'b0, 1'b1, 1, '0, 1'b1, 64'he000);
      cycle();
      idle_inputs();
      check(is_thread_flush(flush[0], 1'b1, resume_pc[0], 1'b1), $sformatf(
            "resume restarts thread 0 in %s", mode.name()));
      if (mode == CFG_SPLIT_PARKED) begin
        check(!flush[1].valid, "resume leaves a parked thread alone");
      end else begin
        check(is_thread_flush(flush[1], 1'b1, resume_pc[1], 1'b1), $sformatf(
              "resume restarts thread 1 in %s", mode.name()));
      end
      cycle();
    end
    cfg = CFG_SPLIT_BOTH;
  endtask

  // Random causes against a model of the priority and the kill rule
  task automatic test_random(input int cycles);
    flush_t [NUM_THREADS-1:0] expect_flush;
    $display("test: random causes, %0d cycles", cycles);
    expect_flush = flush;
    for (int n = 0; n < cycles; n++) begin
      logic [1:0] live;
      logic [NUM_THREADS-1:0] taken_by_higher;
      flush_t [NUM_THREADS-1:0] next_flush;
      br_clear_t [1:0] next_clear;

      // Draw this cycle's causes
      for (int i = 0; i < 2; i++) begin
        int ckpt;
        ckpt = $urandom_range(0, NUM_CKPTS - 1);
        resolve[i] = $urandom_range(
            0, 2
        ) != 0 ? branch(
            1'($urandom),
            $urandom_range(
                0, 2
            ) == 0,
            ckpt,
            br_mask_t'($urandom) & ~mask_of(
                ckpt
            ),
            1'($urandom),
            {$urandom, $urandom}
        ) : '0;
      end
      if (resolve[0].valid && resolve[1].valid && resolve[0].thread == resolve[1].thread) begin
        // Keep one of the pair older, as the checkpoints of one thread are ordered
        resolve[1].ckpt_id = CKPT_ID_W'((resolve[0].ckpt_id + 1) % NUM_CKPTS);
        resolve[1].br_mask = resolve[0].br_mask & ~mask_of(resolve[1].ckpt_id);
        if ($urandom_range(0, 1) == 0) resolve[1].br_mask |= mask_of(resolve[0].ckpt_id);
        else resolve[0].br_mask |= mask_of(resolve[1].ckpt_id);
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        tflush_req[t] = $urandom_range(0, 9) == 0 ? trap({$urandom, $urandom}) : '0;
      end
      recovery = $urandom_range(0, 49) == 0;
      drain_flush = $urandom_range(0, 49) == 0;
      resume = $urandom_range(0, 49) == 0;
      cfg = $urandom_range(0, 3) == 0 ? CFG_SPLIT_PARKED : CFG_SPLIT_BOTH;
      #1;

      // Model the register input
      for (int i = 0; i < 2; i++) begin
        logic thread;
        thread = resolve[i].thread;
        live[i] = resolve[i].valid && !(expect_flush[thread].valid
            && (expect_flush[thread].kind != FLUSH_BRANCH
                || resolve[i].br_mask[expect_flush[thread].ckpt_id]));
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic resumes;
        resumes = resume && !(cfg == CFG_SPLIT_PARKED && t == 1);
        taken_by_higher[t] = recovery || drain_flush || resumes || tflush_req[t].valid;
        next_flush[t] = '0;
        if (recovery) begin
          next_flush[t] = '{
              valid: 1'b1,
              kind: FLUSH_RECOVERY,
              target: arch_pc[t],
              redirect: !(cfg == CFG_SPLIT_PARKED && t == 1),
              default: '0
          };
        end else if (drain_flush) begin
          next_flush[t] = '{valid: 1'b1, kind: FLUSH_THREAD, default: '0};
        end else if (resumes) begin
          next_flush[t] = '{
              valid: 1'b1,
              kind: FLUSH_THREAD,
              redirect: 1'b1,
              target: resume_pc[t],
              clear_predictor: 1'b1,
              default: '0
          };
        end else if (tflush_req[t].valid) begin
          next_flush[t] = '{
              valid: 1'b1,
              kind: FLUSH_THREAD,
              redirect: 1'b1,
              target: tflush_req[t].target,
              default: '0
          };
        end else begin
          int winner;
          winner = -1;
          for (int i = 0; i < 2; i++) begin
            if (live[i] && resolve[i].mispredict && resolve[i].thread == t) begin
              if (winner < 0 || resolve[winner].br_mask[resolve[i].ckpt_id]) winner = i;
            end
          end
          if (winner >= 0) begin
            next_flush[t] = '{
                valid: 1'b1,
                kind: FLUSH_BRANCH,
                ckpt_id: resolve[winner].ckpt_id,
                redirect: 1'b1,
                ftq_idx: resolve[winner].ftq_idx,
                taken: resolve[winner].taken,
                target:
                resolve[winner].taken
                ?
                resolve[winner].target
                :
                resolve[winner].pc
                + 64'd4,
                default: '0
            };
          end
        end
      end
      for (int j = 0; j < 2; j++) begin
        logic other_kills;
        other_kills = live[1-j] && resolve[1-j].mispredict
                    && resolve[1-j].thread == resolve[j].thread
                    && resolve[j].br_mask[resolve[1-j].ckpt_id];
        next_clear[j].valid = live[j] && !resolve[j].mispredict && resolve[j].ckpt_valid
                            && !taken_by_higher[resolve[j].thread] && !other_kills;
        next_clear[j].thread = resolve[j].thread;
        next_clear[j].ckpt_id = resolve[j].ckpt_id;
      end

      // Expect the decoded kill of each channel
      for (int t = 0; t < NUM_THREADS; t++) begin
        next_flush[t].kill_all = next_flush[t].valid && next_flush[t].kind != FLUSH_BRANCH;
        next_flush[t].kill_mask = '0;
        if (next_flush[t].valid && next_flush[t].kind == FLUSH_BRANCH) begin
          next_flush[t].kill_mask[next_flush[t].ckpt_id] = 1'b1;
        end
      end

      cycle();
      check(flush == next_flush, $sformatf("random: broadcast of cycle %0d", n));
      for (int j = 0; j < 2; j++) begin
        check(
            br_clear[j].valid == next_clear[j].valid
              && (!next_clear[j].valid || (br_clear[j].thread == next_clear[j].thread
                                           && br_clear[j].ckpt_id == next_clear[j].ckpt_id
                                           && br_clear[j].mask == (1 << next_clear[j].ckpt_id)))
              && (next_clear[j].valid || br_clear[j].mask == '0),
            $sformatf("random: release %0d of cycle %0d", j, n));
      end
      expect_flush = next_flush;
    end
    idle_inputs();
    cycle();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cfg = CFG_SPLIT_BOTH;
    arch_pc = '0;
    resume_pc = '0;
    do_reset();
    test_registered();
    test_back_to_back();
    test_thread_flush();
    test_recovery_fatal();
    do_reset();
    test_switch();
    test_random(4000);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("flush unit test failed");
    $finish;
  end

endmodule
