// Reference model run with a commit log

module bsm_ref_run;
  import bsm_ref_pkg::*;

  initial begin
    bsm_ref_model model;
    ref_step_t r;
    string image;
    string log_path;
    bit [63:0] boot_pc;
    bit [63:0] tohost;
    bit tohost_given;
    longint unsigned steps;
    longint unsigned retired;
    longint unsigned traps;
    int fd;

    // Read the options
    if (!$value$plusargs("IMAGE=%s", image)) begin
      $error("bsm_ref_run: +IMAGE=file is required");
      $finish;
    end
    if (!$value$plusargs("BOOT0=%h", boot_pc)) boot_pc = 64'h8000_0000;
    if (!$value$plusargs("STEPS=%d", steps)) steps = 10000;
    tohost_given = $value$plusargs("TOHOST=%h", tohost);
    fd = 0;
    if ($value$plusargs("LOG=%s", log_path)) begin
      fd = $fopen(log_path, "w");
      if (fd == 0) begin
        $error("bsm_ref_run: cannot write %s", log_path);
        $finish;
      end
    end

    // Load and boot hart 0
    model = new();
    model.strict_device = 1'b0;
    model.load_image(image);
    if (model.error_count != 0) $finish;
    model.set_boot(0, boot_pc);
    $display("bsm_ref_run: boot at %h, at most %0d steps", boot_pc, steps);

    // Step and log every retirement
    retired = 0;
    traps   = 0;
    for (longint unsigned n = 0; n < steps; n++) begin
      r = model.step(0);
      if (r.exc) begin
        traps++;
        model.take_trap(0, 1'b0, r.cause, r.tval);
        continue;
      end
      retired++;
      if (fd != 0) $fdisplay(fd, "%s", model.commit_line(0, r));
      else $display("%s", model.commit_line(0, r));
      if (tohost_given && r.store && r.store_addr == tohost) break;
    end

    if (fd != 0) $fclose(fd);
    $display("bsm_ref_run: %0d retired, %0d traps, final pc %h", retired, traps, model.pc[0]);
    $finish;
  end

endmodule
