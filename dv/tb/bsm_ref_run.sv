// Reference model run with a commit log

module bsm_ref_run;
  import bsm_ref_pkg::*;

  bsm_ref_model model;
  int hart;

  // Spike's reservation, kept beside the model's
  bit spike_resv_valid;
  bit [63:0] spike_resv_addr;
  longint unsigned sc_adjusted;

  // Data address of a load, LR, SC or AMO at the hart's pc
  function automatic bit data_access(output bit [63:0] addr, output bit [31:0] instr);
    instr = 32'(model.read_memory(model.pc[hart], 4));
    addr  = '0;
    if (instr[6:0] == OPC_LOAD) begin
      addr = model.xreg[hart][instr[19:15]] + {{52{instr[31]}}, instr[31:20]};
      return 1'b1;
    end
    if (instr[6:0] == OPC_AMO) begin
      addr = model.xreg[hart][instr[19:15]];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Answer a device load from the image, which holds the device region as
  // plain memory, the way Spike's run maps it
  function automatic void feed_device_load();
    bit [63:0] addr;
    bit [31:0] instr;
    if (!data_access(addr, instr) || instr[6:0] != OPC_LOAD || !model.is_device(addr)) return;
    model.device_read(hart, {addr[63:3], 3'b000}, model.read_memory({addr[63:3], 3'b000}, 8));
  endfunction

  // Give an SC the outcome of Spike's reservation rule. The model clears its
  // reservation at the refetch of a fence, fence.i, CSR instruction or mret
  // and matches any address in the doubleword, as the core does. Spike keeps
  // it across these and matches the exact address. Both are allowed, so an SC
  // where the rules part is counted and given Spike's outcome.
  function automatic void follow_spike_reservation();
    bit [63:0] addr;
    bit [31:0] instr;
    bit model_success;
    bit spike_success;
    if (!data_access(addr, instr) || instr[6:0] != OPC_AMO) return;
    if (instr[31:27] != bsm_pkg::AMO_SC) return;
    model_success = model.resv_valid[hart] && model.resv_addr[hart][63:3] == addr[63:3];
    spike_success = spike_resv_valid && spike_resv_addr == addr;
    if (model_success == spike_success) return;
    sc_adjusted++;
    $display("bsm_ref_run: SC at %h, reservation %s by Spike's rule", model.pc[hart],
             spike_success ? "held" : "lost");
    model.resv_valid[hart] = spike_success;
    model.resv_addr[hart]  = addr;
  endfunction

  // Track Spike's reservation after a retirement
  function automatic void retire_reservation(ref_step_t r);
    if (r.instr[6:0] != OPC_AMO) return;
    if (r.instr[31:27] == bsm_pkg::AMO_LR) begin
      spike_resv_valid = 1'b1;
      spike_resv_addr  = r.load_addr;
    end else if (r.instr[31:27] == bsm_pkg::AMO_SC) spike_resv_valid = 1'b0;
  endfunction

  initial begin
    ref_step_t r;
    string image;
    string log_path;
    bit [63:0] boot_pc;
    bit [63:0] tohost;
    bit tohost_given;
    bit tohost_written;
    longint unsigned steps;
    longint unsigned retired;
    longint unsigned traps;
    int fd;

    // Read the options
    if (!$value$plusargs("IMAGE=%s", image)) begin
      $error("bsm_ref_run: +IMAGE=file is required");
      $finish;
    end
    if (!$value$plusargs("HART=%d", hart)) hart = 0;
    if (!$value$plusargs("BOOT=%h", boot_pc)) boot_pc = 64'h8000_0000;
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

    // Load and boot the hart
    model = new();
    model.strict_device = 1'b1;
    model.load_image(image);
    if (model.error_count != 0) $finish;
    model.set_boot(hart, boot_pc);
    spike_resv_valid = 1'b0;
    sc_adjusted = 0;
    $display("bsm_ref_run: hart %0d boots at %h, at most %0d steps", hart, boot_pc, steps);

    // Step and log every retirement
    retired = 0;
    traps   = 0;
    tohost_written = 1'b0;
    for (longint unsigned n = 0; n < steps; n++) begin
      feed_device_load();
      follow_spike_reservation();
      r = model.step(hart);
      if (r.exc) begin
        traps++;
        spike_resv_valid = 1'b0;
        model.device_queue[hart].delete();
        model.take_trap(hart, 1'b0, r.cause, r.tval);
        continue;
      end
      retired++;
      retire_reservation(r);
      if (r.store && r.device) model.write_memory(r.store_addr, 1 << r.store_size, r.store_data);
      if (fd != 0) $fdisplay(fd, "%s", model.commit_line(hart, r));
      else $display("%s", model.commit_line(hart, r));
      if (tohost_given && r.store && r.store_addr == tohost) begin
        tohost_written = 1'b1;
        break;
      end
    end

    if (fd != 0) $fclose(fd);
    $display("bsm_ref_run: %0d retired, %0d traps, %0d SC outcomes by Spike's rule, final pc %h",
             retired, traps, sc_adjusted, model.pc[hart]);
    if (tohost_given)
      $display("bsm_ref_run: %s", tohost_written ? "stopped at the tohost write" :
               "step limit reached before the tohost write");
    $display("bsm_ref_run: %0d errors", model.error_count);
    $finish;
  end

endmodule
