// Self-test of the redundant-mode scoreboard and the mode model

module bsm_mode_selftest;
  import bsm_pkg::*;

  localparam logic [63:0] BASE = 64'h8000_0000;
  localparam logic [63:0] VECTOR = 64'h8040_0000;

  int unsigned checks;
  int unsigned failed;

  function automatic void expect_errors(string what, int unsigned seen, int unsigned expected);
    checks++;
    if (seen != expected) begin
      failed++;
      $display("selftest FAILED: %s: %0d errors, expected %0d", what, seen, expected);
    end else begin
      $display("selftest: %s", what);
    end
  endfunction

  // Trace of the next instruction of hart 0, from a second model
  function automatic commit_trace_t next_trace(bsm_ref_pkg::bsm_ref_model generator, int thread);
    bsm_ref_pkg::ref_step_t r;
    commit_trace_t c;
    r = generator.step(0);
    c = '0;
    c.valid = 1'b1;
    c.thread = thread[0];
    c.pc = r.pc;
    c.instr = r.instr;
    c.rd_we = r.rd_we;
    c.rd = r.rd;
    c.rd_value = r.rd_value;
    c.store = r.store;
    c.store_addr = r.store_addr;
    c.store_size = mem_size_e'(r.store_size);
    c.store_data = r.store_data;
    return c;
  endfunction

  initial begin
    bsm_ref_pkg::bsm_scoreboard sb;
    bsm_ref_pkg::bsm_ref_model generator;
    bsm_mode_model_pkg::bsm_mode_model model;
    commit_trace_t first;
    commit_trace_t second;
    int unsigned earlier;
    logic [31:0] program_words[6];
    checks = 0;
    failed = 0;

    // addi x1,x0,5; addi x2,x1,3; lui x3,0x80200 (sign-extended); sd x2,0(x3);
    // addi x4,x2,1; addi x5,x4,1
    program_words = '{
        32'h0050_0093,
        32'h0030_8113,
        32'h8020_01b7,
        32'h0021_b023,
        32'h0011_0213,
        32'h0012_0293
    };
    sb = new();
    generator = new();
    sb.model.errors_to_simulator = 1'b0;
    generator.errors_to_simulator = 1'b0;
    foreach (program_words[i]) begin
      for (int b = 0; b < 4; b++) begin
        sb.model.mem[BASE+64'(4*i+b)]  = program_words[i][8*b+:8];
        generator.mem[BASE+64'(4*i+b)] = program_words[i][8*b+:8];
      end
    end
    sb.set_boot(0, BASE);
    sb.set_boot(1, VECTOR);
    generator.set_boot(0, BASE);

    // Equal pairs after a switch to redundant mode
    sb.set_redundant(1'b1);
    expect_errors("hart 1 takes the pc of hart 0", sb.model.pc[1] != BASE, 0);
    first = next_trace(generator, 0);
    second = first;
    second.thread = 1'b1;
    earlier = sb.errors();
    sb.check_pair(first, second);
    expect_errors("equal pair", sb.errors() - earlier, 0);

    // A pair whose values differ
    first = next_trace(generator, 0);
    second = first;
    second.thread = 1'b1;
    second.rd_value ^= 64'h1;
    earlier = sb.errors();
    sb.check_pair(first, second);
    expect_errors("pair with different values", sb.errors() - earlier, 1);

    // A copy that retires without its partner
    first   = next_trace(generator, 0);
    second  = '0;
    earlier = sb.errors();
    sb.check_pair(first, second);
    expect_errors("copy without partner", sb.errors() - earlier, 1);

    // A store sent once, then the same store sent again
    first = next_trace(generator, 0);
    second = first;
    second.thread = 1'b1;
    earlier = sb.errors();
    sb.check_pair(first, second);
    sb.store_sent(0, 64'hffff_ffff_8020_0000, 2'd3, 64'd8);
    expect_errors("store sent once", sb.errors() - earlier, 0);
    sb.store_sent(0, 64'hffff_ffff_8020_0000, 2'd3, 64'd8);
    sb.check_stores_final(1'b0);
    expect_errors("store sent twice", sb.errors() - earlier, 1);

    // Leaving redundant mode restarts hart 1
    sb.model.xreg[1][5] = 64'h55;
    sb.set_redundant(1'b0);
    expect_errors("hart 1 restarts at T1_VECTOR",
                  (sb.model.pc[1] != bsm_ref_pkg::T1_VECTOR_RESET) + (sb.model.xreg[1][5] != 0), 0);

    // Mode model predictions
    model = new();
    expect_errors("write with no switch pending is accepted", model.predict_write(100, 32'h3
                  ) != bsm_mode_model_pkg::PREDICT_ACCEPT, 0);
    model.mode_write(100, 32'h3, 1'b0);
    expect_errors("write during a switch is refused", model.predict_write(102, 32'h2
                  ) != bsm_mode_model_pkg::PREDICT_REFUSE, 0);
    model.mode_write(102, 32'h2, 1'b0);
    expect_errors("accepted write during a switch is an error", model.errors, 1);
    model.mode_changed(400, 2'b11);
    model.fault(bsm_mode_model_pkg::FAULT_TRANSIENT, 64'h8000_0010);
    model.fault(bsm_mode_model_pkg::FAULT_PERSISTENT, 64'h8000_0020);
    expect_errors("write before the stop is not predicted", model.predict_write(800, 32'h2
                  ) != bsm_mode_model_pkg::PREDICT_UNKNOWN, 0);
    model.stop_observed(850);
    expect_errors("write after a fatal stop is refused", model.predict_write(900, 32'h2
                  ) != bsm_mode_model_pkg::PREDICT_REFUSE, 0);
    earlier = model.errors;
    model.check_final(1'b1, 1'b1, 32'd3, 32'h2a, 64'h8000_0020, 3);
    expect_errors("three replays and cause 0x2A", model.errors - earlier, 0);
    earlier = model.errors;
    model.check_final(1'b0, 1'b1, 32'd2, 32'h0c, 64'h8000_0020, 3);
    expect_errors("wrong mode, count and cause", model.errors - earlier, 3);

    // A write just ahead of a divergence report allows one replay or none
    model = new();
    model.mode_write(100, 32'h3, 1'b0);
    model.mode_changed(200, 2'b11);
    model.fault(bsm_mode_model_pkg::FAULT_TRANSIENT, 64'h8000_0040);
    model.mode_write(300, 32'h2, 1'b0);
    model.mode_changed(400, 2'b10);
    earlier = model.errors;
    model.check_final(1'b0, 1'b0, 32'd0, 32'h0, 64'h0, 0);
    expect_errors("a divergence removed by the drain flush costs no replay", model.errors - earlier, 0);
    earlier = model.errors;
    model.check_final(1'b0, 1'b0, 32'd1, 32'h0, 64'h0, 1);
    expect_errors("a divergence found in the stop step costs one replay", model.errors - earlier, 0);
    earlier = model.errors;
    model.check_final(1'b0, 1'b0, 32'd2, 32'h0, 64'h0, 2);
    expect_errors("two replays of one transient fault", model.errors - earlier, 2);

    // A write ahead of the first report of a persistent divergence allows the
    // stop after two replays or no stop at all
    model = new();
    model.mode_write(100, 32'h3, 1'b0);
    model.mode_changed(200, 2'b11);
    model.fault(bsm_mode_model_pkg::FAULT_PERSISTENT, 64'h8000_0050);
    model.mode_write(300, 32'h2, 1'b0);
    model.mode_changed(400, 2'b10);
    earlier = model.errors;
    model.check_final(1'b0, 1'b0, 32'd0, 32'h0, 64'h0, 0);
    expect_errors("a persistent divergence removed by the drain flush", model.errors - earlier, 0);
    earlier = model.errors;
    model.check_final(1'b0, 1'b1, 32'd2, 32'h2a, 64'h8000_0050, 2);
    expect_errors("a persistent divergence found in the stop step", model.errors - earlier, 0);

    // Once the first report is seen, the stop is no longer optional
    model = new();
    model.mode_write(100, 32'h3, 1'b0);
    model.mode_changed(200, 2'b11);
    model.fault(bsm_mode_model_pkg::FAULT_PERSISTENT, 64'h8000_0060);
    model.replay_seen(250);
    model.mode_write(300, 32'h2, 1'b0);
    earlier = model.errors;
    model.check_final(1'b1, 1'b0, 32'd2, 32'h0, 64'h0, 2);
    expect_errors("no stop after a persistent divergence was reported", model.errors - earlier, 3);

    // A waiting switch restarts only after the replayed pair or a trap
    model = new();
    model.mode_write(100, 32'h3, 1'b0);
    model.mode_changed(200, 2'b11);
    model.fault(bsm_mode_model_pkg::FAULT_TRANSIENT, 64'h8000_0040);
    model.replay_seen(310);
    model.mode_write(311, 32'h2, 1'b0);
    model.retired(330, 64'h8000_003c);
    earlier = model.errors;
    model.left_redundant(340);
    expect_errors("redundant mode left before the replayed pair retired", model.errors - earlier, 1);
    model.fault(bsm_mode_model_pkg::FAULT_TRANSIENT, 64'h8000_0040);
    model.replay_seen(350);
    model.retired(360, 64'h8000_0040);
    earlier = model.errors;
    model.left_redundant(380);
    expect_errors("redundant mode left after the replayed pair retired", model.errors - earlier, 0);
    model.fault(bsm_mode_model_pkg::FAULT_TRANSIENT, 64'h8000_0040);
    model.replay_seen(410);
    model.left_waiting(420, "trapped");
    earlier = model.errors;
    model.left_redundant(430);
    expect_errors("redundant mode left after a trap of the replaying thread", model.errors - earlier, 0);

    $display("selftest: %0d checks, %0d failed", checks, failed);
    if (failed != 0) $fatal(1, "selftest failed");
    $finish;
  end

endmodule
