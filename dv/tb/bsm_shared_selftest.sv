// Shared-region checker self-test

module bsm_shared_selftest;
  import bsm_pkg::*;
  import bsm_ref_pkg::*;

  localparam bit [63:0] DATA = SHARED_BASE;
  localparam bit [63:0] FLAG = SHARED_BASE + 64;

  int unsigned failures;
  int unsigned cases;

  // Compare one outcome with what the rules allow
  function automatic void expect_outcome(string name, string problem, bit allowed);
    cases++;
    if ((problem == "") == allowed) begin
      $display("selftest: %s, %s as expected", name, allowed ? "accepted" : "rejected");
    end else begin
      failures++;
      $display("CHECK FAILED: selftest %s: %s", name,
               allowed ? {"rejected: ", problem} : "accepted");
    end
  endfunction

  // Hart 1 writes data 1, then flag 1, both performed in that order
  function automatic bsm_shared_memory message_passing();
    bsm_shared_memory memory;
    memory = new();
    memory.retired_store(1, DATA, 8, 64'd1);
    memory.retired_fence(1);
    memory.retired_store(1, FLAG, 8, 64'd1);
    void'(memory.performed_write(1, DATA, 8'hff, 64'd0, 64'd1, 1'b0));
    void'(memory.performed_write(1, FLAG, 8'hff, 64'd0, 64'd1, 1'b0));
    return memory;
  endfunction

  initial begin
    bsm_shared_memory memory;
    bit [63:0] expected;
    failures = 0;
    cases = 0;

    // Message passing
    memory = message_passing();
    void'(memory.retired_load(0, FLAG, 8, 1'b1, 64'd1));
    memory.retired_fence(0);
    expect_outcome("new flag, fence, old data", memory.retired_load(0, DATA, 8, 1'b1, 64'd0), 1'b0);
    memory = message_passing();
    void'(memory.retired_load(0, FLAG, 8, 1'b1, 64'd1));
    memory.retired_fence(0);
    expect_outcome("new flag, fence, new data", memory.retired_load(0, DATA, 8, 1'b1, 64'd1), 1'b1);
    memory = message_passing();
    void'(memory.retired_load(0, FLAG, 8, 1'b1, 64'd1));
    expect_outcome("new flag, no fence, old data", memory.retired_load(0, DATA, 8, 1'b1, 64'd0),
                   1'b1);
    memory = message_passing();
    void'(memory.retired_load(0, FLAG, 8, 1'b1, 64'd0));
    memory.retired_fence(0);
    expect_outcome("old flag, fence, old data", memory.retired_load(0, DATA, 8, 1'b1, 64'd0), 1'b1);
    memory = message_passing();
    expect_outcome("value never written", memory.retired_load(0, DATA, 8, 1'b1, 64'd7), 1'b0);

    // Two loads of one address
    memory = message_passing();
    void'(memory.retired_load(0, DATA, 8, 1'b1, 64'd1));
    expect_outcome("new then old value of one address", memory.retired_load(0, DATA, 8, 1'b1,
                                                                             64'd0), 1'b0);
    memory = message_passing();
    void'(memory.retired_load(0, DATA, 8, 1'b1, 64'd0));
    expect_outcome("old then new value of one address", memory.retired_load(0, DATA, 8, 1'b1,
                                                                             64'd1), 1'b1);

    // Own retired store not yet in memory
    memory = new();
    memory.retired_store(0, DATA, 8, 64'd5);
    expect_outcome("own waiting store not forwarded", memory.retired_load(0, DATA, 8, 1'b1, 64'd0),
                   1'b0);
    memory = new();
    memory.retired_store(0, DATA + 4, 4, 64'hffff_fff0);
    expect_outcome("own waiting word forwarded, sign extended", memory.retired_load(
                   0, DATA + 4, 4, 1'b1, 64'hffff_ffff_ffff_fff0), 1'b1);

    // Store order across a fence
    memory = new();
    memory.retired_store(1, DATA, 8, 64'd1);
    memory.retired_fence(1);
    memory.retired_store(1, FLAG, 8, 64'd1);
    expect_outcome("store passes an older one across a fence", memory.performed_write(
                   1, FLAG, 8'hff, 64'd0, 64'd1, 1'b0), 1'b0);

    // LR and SC against a write of the other master
    memory = new();
    memory.performed_atomic(0, ATOMIC_LR, DATA, 64'd0, 1'b0, 1'b1);
    void'(memory.retired_atomic(0, AMO_LR, DATA, 8, 64'd0, expected));
    void'(memory.performed_write(OTHER_MASTER, DATA, 8'hff, 64'd0, 64'd9, 1'b0));
    void'(memory.performed_write(0, DATA, 8'hff, 64'd9, 64'd1, 1'b1));
    memory.performed_atomic(0, ATOMIC_SC, DATA, 64'd9, 1'b1, 1'b1);
    expect_outcome("sc succeeds after a write of the other master", memory.retired_atomic(
                   0, AMO_SC, DATA, 8, 64'd0, expected), 1'b0);
    memory = new();
    memory.performed_atomic(0, ATOMIC_LR, DATA, 64'd0, 1'b0, 1'b1);
    void'(memory.retired_atomic(0, AMO_LR, DATA, 8, 64'd0, expected));
    void'(memory.performed_write(0, DATA, 8'hff, 64'd0, 64'd1, 1'b1));
    memory.performed_atomic(0, ATOMIC_SC, DATA, 64'd0, 1'b1, 1'b1);
    expect_outcome("sc succeeds with no write in between", memory.retired_atomic(
                   0, AMO_SC, DATA, 8, 64'd0, expected), 1'b1);

    // SC that the core fails without a request
    memory = new();
    memory.performed_atomic(0, ATOMIC_LR, DATA, 64'd0, 1'b0, 1'b1);
    void'(memory.retired_atomic(0, AMO_LR, DATA, 8, 64'd0, expected));
    void'(memory.retired_atomic(0, AMO_SC, DATA, 8, 64'd1, expected));
    expect_outcome("sc fails without a request", expected == 64'd1 ? "" : "wrong", 1'b1);

    // AMO result comes from the value just before its write
    memory = new();
    void'(memory.performed_write(1, DATA, 8'hff, 64'd0, 64'd3, 1'b1));
    memory.performed_atomic(1, ATOMIC_AMO, DATA, 64'd0, 1'b1, 1'b1);
    void'(memory.retired_atomic(1, AMO_ADD, DATA, 8, 64'd0, expected));
    expect_outcome("amo returns the value before its write", expected == 64'd0 ? "" : "wrong",
                   1'b1);

    $display("selftest: %0d cases, %0d failed", cases, failures);
    if (failures != 0) $fatal(1, "shared-region checker self-test failed");
    $finish;
  end

endmodule
