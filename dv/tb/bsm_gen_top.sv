// Random program generator

module bsm_gen_top;
  import bsm_gen_pkg::*;

  initial begin
    int unsigned seed;
    int unsigned length;
    int unsigned hart_mask;
    string path;
    bsm_program program_text;

    seed = 1;
    length = 1000;
    hart_mask = 1;
    path = "random.S";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("LEN=%d", length));
    void'($value$plusargs("HARTS=%d", hart_mask));
    void'($value$plusargs("OUT=%s", path));

    // Seed this thread, the program object takes its seed from it
    void'($urandom(seed));
    program_text = new(length, hart_mask);
    void'($value$plusargs("EXCLUDE=%s", program_text.excluded));
    program_text.srandom(seed);
    if (program_text.randomize() == 0) $fatal(1, "program randomization failed");
    program_text.write(path);

    $display("wrote %s: seed %0d, %0d lines, harts %0d", path, seed, program_text.lines.size(),
             hart_mask);
    foreach (program_text.block_counts[k]) begin
      block_kind_e kind;
      kind = block_kind_e'(k);
      $display("  %s: %0d blocks", kind.name(), program_text.block_counts[k]);
    end
    $finish;
  end

endmodule
