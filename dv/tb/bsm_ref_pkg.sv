// Boyle-SMT reference model and scoreboard

package bsm_ref_pkg;
  import bsm_pkg::*;

  // Opcodes
  localparam bit [6:0] OPC_LOAD = 7'h03;
  localparam bit [6:0] OPC_MISC_MEM = 7'h0f;
  localparam bit [6:0] OPC_OP_IMM = 7'h13;
  localparam bit [6:0] OPC_AUIPC = 7'h17;
  localparam bit [6:0] OPC_OP_IMM_32 = 7'h1b;
  localparam bit [6:0] OPC_STORE = 7'h23;
  localparam bit [6:0] OPC_AMO = 7'h2f;
  localparam bit [6:0] OPC_OP = 7'h33;
  localparam bit [6:0] OPC_LUI = 7'h37;
  localparam bit [6:0] OPC_OP_32 = 7'h3b;
  localparam bit [6:0] OPC_BRANCH = 7'h63;
  localparam bit [6:0] OPC_JALR = 7'h67;
  localparam bit [6:0] OPC_JAL = 7'h6f;
  localparam bit [6:0] OPC_SYSTEM = 7'h73;

  // Whole-word system instructions
  localparam bit [31:0] INSTR_ECALL = 32'h0000_0073;
  localparam bit [31:0] INSTR_EBREAK = 32'h0010_0073;
  localparam bit [31:0] INSTR_MRET = 32'h3020_0073;
  localparam bit [31:0] INSTR_WFI = 32'h1050_0073;

  // CSR addresses
  localparam bit [11:0] ADDR_MSTATUS = 12'h300;
  localparam bit [11:0] ADDR_MISA = 12'h301;
  localparam bit [11:0] ADDR_MIE = 12'h304;
  localparam bit [11:0] ADDR_MTVEC = 12'h305;
  localparam bit [11:0] ADDR_MCOUNTEREN = 12'h306;
  localparam bit [11:0] ADDR_MENVCFG = 12'h30a;
  localparam bit [11:0] ADDR_MCOUNTINHIBIT = 12'h320;
  localparam bit [11:0] ADDR_MHPMEVENT3 = 12'h323;
  localparam bit [11:0] ADDR_MHPMEVENT31 = 12'h33f;
  localparam bit [11:0] ADDR_MSCRATCH = 12'h340;
  localparam bit [11:0] ADDR_MEPC = 12'h341;
  localparam bit [11:0] ADDR_MCAUSE = 12'h342;
  localparam bit [11:0] ADDR_MTVAL = 12'h343;
  localparam bit [11:0] ADDR_MIP = 12'h344;
  localparam bit [11:0] ADDR_MCYCLE = 12'hb00;
  localparam bit [11:0] ADDR_MINSTRET = 12'hb02;
  localparam bit [11:0] ADDR_MHPMCOUNTER3 = 12'hb03;
  localparam bit [11:0] ADDR_MHPMCOUNTER31 = 12'hb1f;
  localparam bit [11:0] ADDR_CYCLE = 12'hc00;
  localparam bit [11:0] ADDR_INSTRET = 12'hc02;
  localparam bit [11:0] ADDR_HPMCOUNTER3 = 12'hc03;
  localparam bit [11:0] ADDR_HPMCOUNTER31 = 12'hc1f;
  localparam bit [11:0] ADDR_MVENDORID = 12'hf11;
  localparam bit [11:0] ADDR_MARCHID = 12'hf12;
  localparam bit [11:0] ADDR_MIMPID = 12'hf13;
  localparam bit [11:0] ADDR_MHARTID = 12'hf14;
  localparam bit [11:0] ADDR_MCONFIGPTR = 12'hf15;

  // CSR fields
  localparam int unsigned MSTATUS_MIE = 3;
  localparam int unsigned MSTATUS_MPIE = 7;
  localparam int unsigned MSTATUS_MPP_LO = 11;
  localparam int unsigned MSTATUS_MPRV = 17;
  localparam int unsigned MSTATUS_TW = 21;
  localparam bit [63:0] MSTATUS_UXL_RV64 = 64'h0000_0002_0000_0000;
  localparam bit [63:0] MSTATUS_WRITE_MASK = 64'h0000_0000_0022_1888;
  localparam bit [63:0] MENVCFG_WRITE_MASK = 64'h0000_0000_0000_0001;
  localparam bit [63:0] MIE_WRITE_MASK = 64'h0000_0000_0000_0888;
  localparam bit [63:0] COUNTER_MASK = 64'h0000_0000_0000_0005;
  localparam int unsigned COUNTER_CY = 0;
  localparam int unsigned COUNTER_IR = 2;
  localparam bit [63:0] MISA_VALUE = 64'h8000_0000_0010_1101;

  // Interrupt lines are counted as recent for this many cycles, which covers
  // the two-flop synchronizers and the wait for a retirement boundary.
  localparam int unsigned IRQ_WINDOW = 8;

  // An interrupt pending in mip and enabled must be taken within this many
  // cycles. A level reaches mip two cycles after it changes.
  localparam int unsigned IRQ_SYNC_CYCLES = 2;
  localparam int unsigned IRQ_TAKE_BOUND = 64;

  localparam int IRQ_CAUSES[3] = '{IRQ_M_EXTERNAL, IRQ_M_SOFTWARE, IRQ_M_TIMER};

  // Memory of the environment, every other address outside the device
  // region answers with an error
  localparam bit [63:0] RAM_BASE = 64'h0000_0000_8000_0000;
  localparam bit [63:0] RAM_LAST = 64'h0000_0000_80ff_ffff;

  // Device register whose loads get an error response
  localparam bit [63:0] DEVICE_ERROR_ADDR = 64'h0000_0000_1000_0060;

  // Region that both harts share, checked against every allowed interleaving
  localparam bit [63:0] SHARED_BASE = 64'h0000_0000_8080_0000;
  localparam bit [63:0] SHARED_LAST = 64'h0000_0000_808f_ffff;

  // Writer number of the other bus master in the shared history
  localparam int unsigned OTHER_MASTER = NUM_THREADS;

  // Result of one instruction
  typedef struct {
    bit [63:0] pc;
    bit [31:0] instr;
    bit        priv_m;
    bit        exc;
    bit [5:0]  cause;
    bit [63:0] tval;
    bit        rd_we;
    bit [4:0]  rd;
    bit [63:0] rd_value;
    bit        unpredictable;
    bit        load;
    bit [63:0] load_addr;
    bit        store;
    bit        atomic;
    bit [63:0] store_addr;
    bit [1:0]  store_size;
    bit [63:0] store_data;
    bit        device;
    bit        wfi;
    bit [63:0] next_pc;
  } ref_step_t;

  typedef struct packed {
    bit [63:0] addr;
    bit [63:0] data;
  } device_read_t;

  // Sign extension helpers
  function automatic bit [63:0] sext32(bit [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic bit [63:0] sext_bytes(bit [63:0] value, int bytes);
    case (bytes)
      1: return {{56{value[7]}}, value[7:0]};
      2: return {{48{value[15]}}, value[15:0]};
      4: return {{32{value[31]}}, value[31:0]};
      default: return value;
    endcase
  endfunction

  function automatic bit [63:0] byte_mask(int bytes);
    return (bytes >= 8) ? '1 : ((64'd1 << (8 * bytes)) - 64'd1);
  endfunction

  // Multiply and divide
  function automatic bit [63:0] mul_high(bit [63:0] a, bit [63:0] b, bit a_signed, bit b_signed);
    bit [127:0] wide_a;
    bit [127:0] wide_b;
    bit [127:0] product;
    wide_a  = {(a_signed && a[63]) ? 64'hffff_ffff_ffff_ffff : 64'h0, a};
    wide_b  = {(b_signed && b[63]) ? 64'hffff_ffff_ffff_ffff : 64'h0, b};
    product = wide_a * wide_b;
    return product[127:64];
  endfunction

  function automatic bit [63:0] div64(bit [63:0] a, bit [63:0] b, bit is_signed, bit remainder);
    bit signed [63:0] sa;
    bit signed [63:0] sb;
    sa = a;
    sb = b;
    if (b == 0) return remainder ? a : '1;
    if (is_signed && a == 64'h8000_0000_0000_0000 && b == '1) return remainder ? 64'h0 : a;
    if (is_signed) return remainder ? 64'(sa % sb) : 64'(sa / sb);
    return remainder ? a % b : a / b;
  endfunction

  function automatic bit [63:0] div32(bit [31:0] a, bit [31:0] b, bit is_signed, bit remainder);
    bit signed [31:0] sa;
    bit signed [31:0] sb;
    sa = a;
    sb = b;
    if (b == 0) return remainder ? sext32(a) : '1;
    if (is_signed && a == 32'h8000_0000 && b == '1) return remainder ? 64'h0 : sext32(a);
    if (is_signed) return remainder ? sext32(32'(sa % sb)) : sext32(32'(sa / sb));
    return remainder ? sext32(a % b) : sext32(a / b);
  endfunction

  // Arithmetic shifts
  function automatic bit [63:0] sra64(bit [63:0] value, bit [5:0] amount);
    bit signed [63:0] signed_value;
    signed_value = value;
    return 64'(signed_value >>> amount);
  endfunction

  function automatic bit [63:0] sra32(bit [31:0] value, bit [4:0] amount);
    bit signed [31:0] signed_value;
    signed_value = value;
    return sext32(32'(signed_value >>> amount));
  endfunction

  function automatic bit less_signed(bit [63:0] a, bit [63:0] b);
    return (a[63] != b[63]) ? a[63] : (a < b);
  endfunction

  // Two harts, one shared memory
  class bsm_ref_model;
    bit [7:0] mem[bit [63:0]];
    bit [63:0] dev_base;
    bit [63:0] dev_mask;
    bit strict_device;

    bit booted[NUM_THREADS];
    bit [63:0] xreg[NUM_THREADS][NUM_AREGS];
    bit [63:0] pc[NUM_THREADS];
    bit priv_m[NUM_THREADS];
    bit [63:0] mstatus[NUM_THREADS];
    bit [63:0] mie[NUM_THREADS];
    bit [63:0] mtvec[NUM_THREADS];
    bit [63:0] mscratch[NUM_THREADS];
    bit [63:0] mepc[NUM_THREADS];
    bit [63:0] mcause[NUM_THREADS];
    bit [63:0] mtval[NUM_THREADS];
    bit [63:0] mcycle[NUM_THREADS];
    bit [63:0] minstret[NUM_THREADS];
    bit [63:0] mcounteren[NUM_THREADS];
    bit [63:0] mcountinhibit[NUM_THREADS];
    bit [63:0] menvcfg[NUM_THREADS];
    bit resv_valid[NUM_THREADS];
    bit [63:0] resv_addr[NUM_THREADS];

    // Interrupt lines with their recent history
    longint unsigned cycle;
    bit [63:0] irq_now[NUM_THREADS];
    longint unsigned irq_last_high[NUM_THREADS][64];
    longint unsigned irq_last_change[NUM_THREADS];
    bit irq_seen[NUM_THREADS][64];

    device_read_t device_queue[NUM_THREADS][$];

    int unsigned error_count;
    int unsigned note_count;
    bit errors_to_simulator;

    function new();
      dev_base = DEV_BASE_RESET;
      dev_mask = DEV_MASK_RESET;
      strict_device = 1'b1;
      errors_to_simulator = 1'b1;
      cycle = 0;
      error_count = 0;
      note_count = 0;
      for (int h = 0; h < NUM_THREADS; h++) begin
        booted[h] = 1'b0;
        irq_now[h] = '0;
        irq_last_change[h] = 0;
        for (int b = 0; b < 64; b++) begin
          irq_seen[h][b] = 1'b0;
          irq_last_high[h][b] = 0;
        end
        reset_hart(h, 64'h0);
      end
    endfunction

    // A self-test of the checks clears errors_to_simulator, so that an
    // expected mismatch is counted without failing the run
    function void fail(string message);
      error_count++;
      if (errors_to_simulator) $error("[ref] %s", message);
      else $display("[ref] error: %s", message);
    endfunction

    function void note(string message);
      note_count++;
      $display("[ref] note: %s", message);
    endfunction

    // Reset one hart
    function void reset_hart(int h, bit [63:0] boot_pc);
      for (int r = 0; r < NUM_AREGS; r++) xreg[h][r] = '0;
      pc[h] = boot_pc;
      priv_m[h] = 1'b1;
      mstatus[h] = MSTATUS_UXL_RV64;
      mie[h] = '0;
      mtvec[h] = '0;
      mscratch[h] = '0;
      mepc[h] = '0;
      mcause[h] = '0;
      mtval[h] = '0;
      mcycle[h] = '0;
      minstret[h] = '0;
      mcounteren[h] = '0;
      mcountinhibit[h] = '0;
      menvcfg[h] = '0;
      resv_valid[h] = 1'b0;
      resv_addr[h] = '0;
      device_queue[h].delete();
    endfunction

    function void set_boot(int h, bit [63:0] boot_pc);
      reset_hart(h, boot_pc);
      booted[h] = 1'b1;
    endfunction

    // Give one hart the architectural state of another, as a switch to
    // redundant mode does. mhartid reads 0 through the hart number of hart 0.
    function void copy_hart(int from, int to);
      for (int r = 0; r < NUM_AREGS; r++) xreg[to][r] = xreg[from][r];
      pc[to] = pc[from];
      priv_m[to] = priv_m[from];
      mstatus[to] = mstatus[from];
      mie[to] = mie[from];
      mtvec[to] = mtvec[from];
      mscratch[to] = mscratch[from];
      mepc[to] = mepc[from];
      mcause[to] = mcause[from];
      mtval[to] = mtval[from];
      mcycle[to] = mcycle[from];
      minstret[to] = minstret[from];
      mcounteren[to] = mcounteren[from];
      mcountinhibit[to] = mcountinhibit[from];
      menvcfg[to] = menvcfg[from];
      resv_valid[to] = 1'b0;
      resv_valid[from] = 1'b0;
      booted[to] = booted[from];
      device_queue[to].delete();
    endfunction

    // Memory image in objcopy's verilog format
    function void load_image(string path);
      int fd;
      string line;
      bit [63:0] addr;
      int unsigned loaded;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open image %s", path));
        return;
      end
      addr   = '0;
      loaded = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        int position;
        position = 0;
        while (position < line.len()) begin
          byte character;
          character = line.getc(position);
          if (character == "@") begin
            addr = '0;
            position++;
            while (position < line.len() && hex_digit(
                line.getc(position)
            ) >= 0) begin
              addr = (addr << 4) | 64'(hex_digit(line.getc(position)));
              position++;
            end
          end else if (hex_digit(character) >= 0) begin
            bit [7:0] value;
            value = '0;
            while (position < line.len() && hex_digit(
                line.getc(position)
            ) >= 0) begin
              value = (value << 4) | 8'(hex_digit(line.getc(position)));
              position++;
            end
            mem[addr] = value;
            addr++;
            loaded++;
          end else begin
            position++;
          end
        end
      end
      $fclose(fd);
      $display("[ref] loaded %0d bytes from %s", loaded, path);
    endfunction

    static function int hex_digit(byte character);
      if (character >= "0" && character <= "9") return int'(character) - int'("0");
      if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
      if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
      return -1;
    endfunction

    function bit [63:0] read_memory(bit [63:0] addr, int bytes);
      bit [63:0] value;
      value = '0;
      for (int i = 0; i < bytes; i++) begin
        bit [63:0] byte_addr;
        byte_addr = addr + 64'(i);
        if (mem.exists(byte_addr)) value[8*i+:8] = mem[byte_addr];
      end
      return value;
    endfunction

    function void write_memory(bit [63:0] addr, int bytes, bit [63:0] value);
      for (int i = 0; i < bytes; i++) mem[addr+64'(i)] = value[8*i+:8];
    endfunction

    function bit is_device(bit [63:0] addr);
      return (addr & dev_mask) == (dev_base & dev_mask);
    endfunction

    function bit is_ram(bit [63:0] addr);
      return addr >= RAM_BASE && addr <= RAM_LAST;
    endfunction

    // Access fault of the instruction at the hart's pc, from the memory map.
    // Misaligned and illegal forms are left to step, which ranks them first.
    // Stores are not included, because their error response comes after
    // retirement as an event.
    function bit access_fault(int h, output bit [5:0] cause, output bit [63:0] tval);
      bit [31:0] instr;
      bit [2:0] funct3;
      bit [4:0] funct5;
      bit [63:0] addr;
      int bytes;
      cause = '0;
      tval = '0;
      if (!is_ram(pc[h])) begin
        cause = EXC_INSTR_ACCESS;
        tval  = pc[h];
        return 1'b1;
      end
      instr = 32'(read_memory(pc[h], 4));
      funct3 = instr[14:12];
      funct5 = instr[31:27];
      if (instr[6:0] == OPC_LOAD && funct3 != 3'd7) begin
        addr  = xreg[h][instr[19:15]] + {{52{instr[31]}}, instr[31:20]};
        bytes = 1 << funct3[1:0];
        if ((addr & 64'(bytes - 1)) != 0 || is_ram(addr)) return 1'b0;
        if (is_device(addr) && addr[63:3] != DEVICE_ERROR_ADDR[63:3]) return 1'b0;
        cause = EXC_LOAD_ACCESS;
        tval  = addr;
        return 1'b1;
      end
      if (instr[6:0] == OPC_AMO && (funct3 == 3'd2 || funct3 == 3'd3)) begin
        addr  = xreg[h][instr[19:15]];
        bytes = (funct3 == 3'd3) ? 8 : 4;
        if ((addr & 64'(bytes - 1)) != 0 || (is_ram(addr) && !is_device(addr))) return 1'b0;
        case (funct5)
          AMO_LR: begin
            if (instr[24:20] != 5'd0) return 1'b0;
            cause = EXC_LOAD_ACCESS;
          end
          AMO_SC: begin
            if (!resv_valid[h]) return 1'b0;
            cause = EXC_STORE_ACCESS;
          end
          AMO_ADD, AMO_SWAP, AMO_XOR, AMO_OR, AMO_AND, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU:
          cause = EXC_STORE_ACCESS;
          default: return 1'b0;
        endcase
        tval = addr;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Interrupt lines, with a history so that synchronizer delay is tolerated
    function void set_irq(int h, bit timer, bit software, bit external);
      bit [63:0] level;
      level = '0;
      level[IRQ_M_TIMER] = timer;
      level[IRQ_M_SOFTWARE] = software;
      level[IRQ_M_EXTERNAL] = external;
      if (level != irq_now[h]) irq_last_change[h] = cycle;
      for (int b = 0; b < 64; b++) begin
        if (level[b] || irq_now[h][b]) begin
          irq_last_high[h][b] = cycle;
          irq_seen[h][b] = 1'b1;
        end
      end
      irq_now[h] = level;
    endfunction

    function void tick();
      cycle++;
    endfunction

    function bit irq_recent(int h, int b);
      if (irq_now[h][b]) return 1'b1;
      return irq_seen[h][b] && (cycle - irq_last_high[h][b] <= 64'(IRQ_WINDOW));
    endfunction

    function bit irq_stable(int h);
      return (cycle - irq_last_change[h]) > 64'(IRQ_WINDOW);
    endfunction

    function bit irq_enabled(int h, int b);
      return mie[h][b] && (!priv_m[h] || mstatus[h][MSTATUS_MIE]);
    endfunction

    // Device reads as reported by the data-cache model
    function void device_read(int h, bit [63:0] addr, bit [63:0] data);
      device_read_t entry;
      entry.addr = addr;
      entry.data = data;
      device_queue[h].push_back(entry);
    endfunction

    // The reported data holds the aligned doubleword in its byte lanes.
    function bit [63:0] device_load(int h, bit [63:0] addr, int bytes);
      device_read_t entry;
      if (device_queue[h].size() == 0) begin
        if (strict_device)
          fail($sformatf(
               "hart %0d pc %h: device load at %h, no device read reported", h, pc[h], addr));
        else note($sformatf("hart %0d pc %h: device load at %h reads 0", h, pc[h], addr));
        return '0;
      end
      entry = device_queue[h].pop_front();
      if (entry.addr != addr && entry.addr != {addr[63:3], 3'b000})
        fail(
            $sformatf(
            "hart %0d pc %h: device read expected at %h, reported at %h", h, pc[h], addr, entry.addr
            ));
      return (entry.data >> (8 * addr[2:0])) & byte_mask(bytes);
    endfunction

    function bit [63:0] load_value(int h, bit [63:0] addr, int bytes, ref ref_step_t r);
      r.load = 1'b1;
      r.load_addr = addr;
      if (is_device(addr)) begin
        r.device = 1'b1;
        return device_load(h, addr, bytes);
      end
      return read_memory(addr, bytes);
    endfunction

    // A write into another hart's reserved doubleword clears that reservation
    function void store_value(int h, bit [63:0] addr, int bytes, bit [63:0] value,
                              ref ref_step_t r);
      r.store = 1'b1;
      r.store_addr = addr;
      r.store_size = (bytes == 1) ? 2'd0 : (bytes == 2) ? 2'd1 : (bytes == 4) ? 2'd2 : 2'd3;
      r.store_data = value & byte_mask(bytes);
      if (is_device(addr)) r.device = 1'b1;
      else write_memory(addr, bytes, value);
      for (int o = 0; o < NUM_THREADS; o++) begin
        if (o != h && resv_valid[o] && resv_addr[o][63:3] == addr[63:3]) resv_valid[o] = 1'b0;
      end
    endfunction

    // Trap entry
    function void take_trap(int h, bit is_interrupt, bit [5:0] cause, bit [63:0] tval);
      bit [63:0] base;
      mepc[h] = pc[h];
      mcause[h] = {is_interrupt, 57'h0, cause};
      mtval[h] = tval;
      mstatus[h][MSTATUS_MPIE] = mstatus[h][MSTATUS_MIE];
      mstatus[h][MSTATUS_MIE] = 1'b0;
      mstatus[h][MSTATUS_MPP_LO+:2] = priv_m[h] ? 2'b11 : 2'b00;
      priv_m[h] = 1'b1;
      resv_valid[h] = 1'b0;
      base = {mtvec[h][63:2], 2'b00};
      pc[h] = (is_interrupt && mtvec[h][0]) ? base + {56'h0, cause, 2'b00} : base;
    endfunction

    // CSR access rules
    function bit csr_exists(bit [11:0] addr);
      case (addr)
        ADDR_MSTATUS, ADDR_MISA, ADDR_MIE, ADDR_MTVEC, ADDR_MCOUNTEREN, ADDR_MENVCFG,
        ADDR_MCOUNTINHIBIT, ADDR_MSCRATCH, ADDR_MEPC, ADDR_MCAUSE, ADDR_MTVAL, ADDR_MIP,
        ADDR_MCYCLE, ADDR_MINSTRET, ADDR_CYCLE, ADDR_INSTRET, ADDR_MVENDORID, ADDR_MARCHID,
        ADDR_MIMPID, ADDR_MHARTID, ADDR_MCONFIGPTR:
        return 1'b1;
        default: return is_hpm_csr(addr);
      endcase
    endfunction

    // mhpmevent3-31, mhpmcounter3-31 and hpmcounter3-31, which read 0
    function bit is_hpm_csr(bit [11:0] addr);
      return (addr >= ADDR_MHPMEVENT3 && addr <= ADDR_MHPMEVENT31)
          || (addr >= ADDR_MHPMCOUNTER3 && addr <= ADDR_MHPMCOUNTER31)
          || (addr >= ADDR_HPMCOUNTER3 && addr <= ADDR_HPMCOUNTER31);
    endfunction

    // A U-mode counter read needs its mcounteren bit, and only CY and IR can
    // be set, so hpmcounter3-31 are illegal in U mode
    function bit csr_allowed(int h, bit [11:0] addr, bit writes);
      if (!csr_exists(addr)) return 1'b0;
      if (!priv_m[h] && addr[9:8] != 2'b00) return 1'b0;
      if (writes && addr[11:10] == 2'b11) return 1'b0;
      if (!priv_m[h] && addr >= ADDR_CYCLE && addr <= ADDR_HPMCOUNTER31
          && !mcounteren[h][addr[4:0]])
        return 1'b0;
      return 1'b1;
    endfunction

    function bit [63:0] csr_read(int h, bit [11:0] addr, ref bit unpredictable);
      unpredictable = 1'b0;
      case (addr)
        ADDR_MSTATUS: return mstatus[h];
        ADDR_MISA: return MISA_VALUE;
        ADDR_MIE: return mie[h];
        ADDR_MTVEC: return mtvec[h];
        ADDR_MCOUNTEREN: return mcounteren[h];
        ADDR_MENVCFG: return menvcfg[h];
        ADDR_MCOUNTINHIBIT: return mcountinhibit[h];
        ADDR_MSCRATCH: return mscratch[h];
        ADDR_MEPC: return mepc[h];
        ADDR_MCAUSE: return mcause[h];
        ADDR_MTVAL: return mtval[h];
        ADDR_MIP: begin
          unpredictable = !irq_stable(h);
          return irq_now[h];
        end
        ADDR_MCYCLE, ADDR_CYCLE: begin
          unpredictable = 1'b1;
          return mcycle[h];
        end
        ADDR_MINSTRET, ADDR_INSTRET: return minstret[h];
        ADDR_MHARTID: return 64'(h);
        default: return '0;
      endcase
    endfunction

    function void csr_write(int h, bit [11:0] addr, bit [63:0] value, ref bit minstret_written);
      case (addr)
        ADDR_MSTATUS: begin
          mstatus[h] = MSTATUS_UXL_RV64 | (value & MSTATUS_WRITE_MASK);
          if (mstatus[h][MSTATUS_MPP_LO+:2] != 2'b11) mstatus[h][MSTATUS_MPP_LO+:2] = 2'b00;
        end
        ADDR_MIE: mie[h] = value & MIE_WRITE_MASK;
        ADDR_MTVEC: mtvec[h] = {value[63:2], 1'b0, value[0]};
        ADDR_MCOUNTEREN: mcounteren[h] = value & COUNTER_MASK;
        ADDR_MENVCFG: menvcfg[h] = value & MENVCFG_WRITE_MASK;
        ADDR_MCOUNTINHIBIT: mcountinhibit[h] = value & COUNTER_MASK;
        ADDR_MSCRATCH: mscratch[h] = value;
        ADDR_MEPC: mepc[h] = {value[63:2], 2'b00};
        ADDR_MCAUSE: mcause[h] = value;
        ADDR_MTVAL: mtval[h] = value;
        ADDR_MCYCLE: mcycle[h] = value;
        ADDR_MINSTRET: begin
          minstret[h] = value;
          minstret_written = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // Execute the instruction at the hart's pc. An exception leaves every
    // architectural state unchanged, and the caller takes the trap.
    function ref_step_t step(int h);
      ref_step_t r;
      bit [31:0] instr;
      bit [6:0] opcode;
      bit [2:0] funct3;
      bit [6:0] funct7;
      bit [4:0] rd;
      bit [4:0] rs1;
      bit [4:0] rs2;
      bit [63:0] a;
      bit [63:0] b;
      bit [63:0] imm_i;
      bit [63:0] imm_s;
      bit [63:0] imm_b;
      bit [63:0] imm_u;
      bit [63:0] imm_j;
      bit [63:0] next_pc;
      bit [63:0] result;
      bit writes_rd;
      bit minstret_written;
      bit [63:0] inhibit;

      // Count with the inhibit bits from before the instruction
      inhibit = mcountinhibit[h];
      r = '{default: 0};
      r.pc = pc[h];
      r.priv_m = priv_m[h];

      // Fetch outside memory, then the data access faults of the map. A
      // misaligned or illegal form is found first by the decode below.
      if (!is_ram(pc[h])) begin
        raise(r, EXC_INSTR_ACCESS, pc[h]);
        return r;
      end
      begin
        bit [5:0] fault_cause;
        bit [63:0] fault_tval;
        if (access_fault(h, fault_cause, fault_tval)) begin
          r.instr = 32'(read_memory(pc[h], 4));
          raise(r, fault_cause, fault_tval);
          return r;
        end
      end
      instr = 32'(read_memory(pc[h], 4));
      r.instr = instr;
      opcode = instr[6:0];
      funct3 = instr[14:12];
      funct7 = instr[31:25];
      rd = instr[11:7];
      rs1 = instr[19:15];
      rs2 = instr[24:20];
      a = xreg[h][rs1];
      b = xreg[h][rs2];
      imm_i = {{52{instr[31]}}, instr[31:20]};
      imm_s = {{52{instr[31]}}, instr[31:25], instr[11:7]};
      imm_b = {{52{instr[31]}}, instr[7], instr[30:25], instr[11:8], 1'b0};
      imm_u = {{32{instr[31]}}, instr[31:12], 12'h000};
      imm_j = {{44{instr[31]}}, instr[19:12], instr[20], instr[30:21], 1'b0};
      next_pc = pc[h] + 64'd4;
      result = '0;
      writes_rd = 1'b0;
      minstret_written = 1'b0;

      case (opcode)
        OPC_LUI: begin
          result = imm_u;
          writes_rd = 1'b1;
        end

        OPC_AUIPC: begin
          result = pc[h] + imm_u;
          writes_rd = 1'b1;
        end

        OPC_JAL: begin
          next_pc = pc[h] + imm_j;
          result = pc[h] + 64'd4;
          writes_rd = 1'b1;
          if (next_pc[1]) raise(r, EXC_INSTR_MISALIGNED, next_pc);
        end

        OPC_JALR: begin
          if (funct3 != 3'd0) raise(r, EXC_ILLEGAL, 64'(instr));
          else begin
            next_pc = (a + imm_i) & ~64'd1;
            result = pc[h] + 64'd4;
            writes_rd = 1'b1;
            if (next_pc[1]) raise(r, EXC_INSTR_MISALIGNED, next_pc);
          end
        end

        OPC_BRANCH: begin
          bit taken;
          taken = 1'b0;
          case (funct3)
            3'd0: taken = (a == b);
            3'd1: taken = (a != b);
            3'd4: taken = less_signed(a, b);
            3'd5: taken = !less_signed(a, b);
            3'd6: taken = (a < b);
            3'd7: taken = (a >= b);
            default: raise(r, EXC_ILLEGAL, 64'(instr));
          endcase
          if (!r.exc && taken) begin
            next_pc = pc[h] + imm_b;
            if (next_pc[1]) raise(r, EXC_INSTR_MISALIGNED, next_pc);
          end
        end

        OPC_LOAD: begin
          bit [63:0] addr;
          int bytes;
          addr  = a + imm_i;
          bytes = 1 << funct3[1:0];
          if (funct3 == 3'd7) raise(r, EXC_ILLEGAL, 64'(instr));
          else if ((addr & 64'(bytes - 1)) != 0) raise(r, EXC_LOAD_MISALIGNED, addr);
          else begin
            result = load_value(h, addr, bytes, r);
            if (!funct3[2]) result = sext_bytes(result, bytes);
            writes_rd = 1'b1;
          end
        end

        OPC_STORE: begin
          bit [63:0] addr;
          int bytes;
          addr  = a + imm_s;
          bytes = 1 << funct3[1:0];
          if (funct3[2]) raise(r, EXC_ILLEGAL, 64'(instr));
          else if ((addr & 64'(bytes - 1)) != 0) raise(r, EXC_STORE_MISALIGNED, addr);
          else store_value(h, addr, bytes, b, r);
        end

        OPC_OP_IMM: begin
          writes_rd = 1'b1;
          case (funct3)
            3'd0: result = a + imm_i;
            3'd2: result = 64'(less_signed(a, imm_i));
            3'd3: result = 64'(a < imm_i);
            3'd4: result = a ^ imm_i;
            3'd6: result = a | imm_i;
            3'd7: result = a & imm_i;
            3'd1: begin
              if (instr[31:26] != 6'd0) raise(r, EXC_ILLEGAL, 64'(instr));
              result = a << instr[25:20];
            end
            default: begin
              if (instr[31:26] == 6'b000000) result = a >> instr[25:20];
              else if (instr[31:26] == 6'b010000) result = sra64(a, instr[25:20]);
              else raise(r, EXC_ILLEGAL, 64'(instr));
            end
          endcase
        end

        OPC_OP_IMM_32: begin
          writes_rd = 1'b1;
          case (funct3)
            3'd0: result = sext32(32'(a + imm_i));
            3'd1: begin
              if (funct7 != 7'd0) raise(r, EXC_ILLEGAL, 64'(instr));
              result = sext32(a[31:0] << instr[24:20]);
            end
            3'd5: begin
              if (funct7 == 7'h00) result = sext32(a[31:0] >> instr[24:20]);
              else if (funct7 == 7'h20) result = sra32(a[31:0], instr[24:20]);
              else raise(r, EXC_ILLEGAL, 64'(instr));
            end
            default: raise(r, EXC_ILLEGAL, 64'(instr));
          endcase
        end

        OPC_OP: begin
          writes_rd = 1'b1;
          case ({
            funct7, funct3
          })
            {7'h00, 3'd0} : result = a + b;
            {7'h20, 3'd0} : result = a - b;
            {7'h00, 3'd1} : result = a << b[5:0];
            {7'h00, 3'd2} : result = 64'(less_signed(a, b));
            {7'h00, 3'd3} : result = 64'(a < b);
            {7'h00, 3'd4} : result = a ^ b;
            {7'h00, 3'd5} : result = a >> b[5:0];
            {7'h20, 3'd5} : result = sra64(a, b[5:0]);
            {7'h00, 3'd6} : result = a | b;
            {7'h00, 3'd7} : result = a & b;
            {7'h01, 3'd0} : result = a * b;
            {7'h01, 3'd1} : result = mul_high(a, b, 1'b1, 1'b1);
            {7'h01, 3'd2} : result = mul_high(a, b, 1'b1, 1'b0);
            {7'h01, 3'd3} : result = mul_high(a, b, 1'b0, 1'b0);
            {7'h01, 3'd4} : result = div64(a, b, 1'b1, 1'b0);
            {7'h01, 3'd5} : result = div64(a, b, 1'b0, 1'b0);
            {7'h01, 3'd6} : result = div64(a, b, 1'b1, 1'b1);
            {7'h01, 3'd7} : result = div64(a, b, 1'b0, 1'b1);
            default: raise(r, EXC_ILLEGAL, 64'(instr));
          endcase
        end

        OPC_OP_32: begin
          writes_rd = 1'b1;
          case ({
            funct7, funct3
          })
            {7'h00, 3'd0} : result = sext32(32'(a + b));
            {7'h20, 3'd0} : result = sext32(32'(a - b));
            {7'h00, 3'd1} : result = sext32(a[31:0] << b[4:0]);
            {7'h00, 3'd5} : result = sext32(a[31:0] >> b[4:0]);
            {7'h20, 3'd5} : result = sra32(a[31:0], b[4:0]);
            {7'h01, 3'd0} : result = sext32(32'(a * b));
            {7'h01, 3'd4} : result = div32(a[31:0], b[31:0], 1'b1, 1'b0);
            {7'h01, 3'd5} : result = div32(a[31:0], b[31:0], 1'b0, 1'b0);
            {7'h01, 3'd6} : result = div32(a[31:0], b[31:0], 1'b1, 1'b1);
            {7'h01, 3'd7} : result = div32(a[31:0], b[31:0], 1'b0, 1'b1);
            default: raise(r, EXC_ILLEGAL, 64'(instr));
          endcase
        end

        OPC_MISC_MEM: begin
          if (funct3 > 3'd1) raise(r, EXC_ILLEGAL, 64'(instr));
        end

        OPC_AMO: begin
          bit [63:0] addr;
          int bytes;
          bit [4:0] funct5;
          bit legal;
          addr   = a;
          bytes  = (funct3 == 3'd3) ? 8 : 4;
          funct5 = instr[31:27];
          legal  = (funct3 == 3'd2 || funct3 == 3'd3);
          case (funct5)
            AMO_LR: legal = legal && (rs2 == 5'd0);
            AMO_SC, AMO_ADD, AMO_SWAP, AMO_XOR, AMO_OR, AMO_AND, AMO_MIN, AMO_MAX, AMO_MINU,
            AMO_MAXU:
            ;
            default: legal = 1'b0;
          endcase
          r.atomic = 1'b1;
          if (!legal) raise(r, EXC_ILLEGAL, 64'(instr));
          else if ((addr & 64'(bytes - 1)) != 0)
            raise(r, (funct5 == AMO_LR) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED, addr);
          else begin
            writes_rd = 1'b1;
            if (funct5 == AMO_LR) begin
              result = sext_bytes(load_value(h, addr, bytes, r), bytes);
              resv_valid[h] = 1'b1;
              resv_addr[h] = addr;
            end else if (funct5 == AMO_SC) begin
              if (resv_valid[h] && resv_addr[h][63:3] == addr[63:3]) begin
                store_value(h, addr, bytes, b, r);
                result = 64'd0;
              end else result = 64'd1;
              resv_valid[h] = 1'b0;
            end else begin
              bit [63:0] old_value;
              bit [63:0] operand;
              bit [63:0] new_value;
              old_value = sext_bytes(load_value(h, addr, bytes, r), bytes);
              operand   = sext_bytes(b, bytes);
              case (funct5)
                AMO_ADD:  new_value = old_value + operand;
                AMO_SWAP: new_value = operand;
                AMO_XOR:  new_value = old_value ^ operand;
                AMO_OR:   new_value = old_value | operand;
                AMO_AND:  new_value = old_value & operand;
                AMO_MIN:  new_value = less_signed(old_value, operand) ? old_value : operand;
                AMO_MAX:  new_value = less_signed(old_value, operand) ? operand : old_value;
                AMO_MINU: new_value = (old_value < operand) ? old_value : operand;
                default:  new_value = (old_value < operand) ? operand : old_value;
              endcase
              store_value(h, addr, bytes, new_value, r);
              result = old_value;
            end
          end
        end

        OPC_SYSTEM: begin
          if (funct3 == 3'd0) begin
            case (instr)
              INSTR_ECALL: raise(r, priv_m[h] ? EXC_ECALL_M : EXC_ECALL_U, 64'h0);
              INSTR_EBREAK: raise(r, EXC_BREAKPOINT, pc[h]);
              INSTR_MRET: begin
                if (!priv_m[h]) raise(r, EXC_ILLEGAL, 64'(instr));
                else begin
                  next_pc = mepc[h];
                  priv_m[h] = (mstatus[h][MSTATUS_MPP_LO+:2] == 2'b11);
                  if (!priv_m[h]) mstatus[h][MSTATUS_MPRV] = 1'b0;
                  mstatus[h][MSTATUS_MIE] = mstatus[h][MSTATUS_MPIE];
                  mstatus[h][MSTATUS_MPIE] = 1'b1;
                  mstatus[h][MSTATUS_MPP_LO+:2] = 2'b00;
                end
              end
              INSTR_WFI: begin
                if (!priv_m[h] && mstatus[h][MSTATUS_TW]) raise(r, EXC_ILLEGAL, 64'(instr));
                else r.wfi = 1'b1;
              end
              default: raise(r, EXC_ILLEGAL, 64'(instr));
            endcase
          end else if (funct3 == 3'd4) begin
            raise(r, EXC_ILLEGAL, 64'(instr));
          end else begin
            bit [11:0] csr_addr;
            bit csr_writes;
            bit [63:0] operand;
            bit [63:0] old_value;
            bit [63:0] new_value;
            bit unpredictable;
            csr_addr = instr[31:20];
            csr_writes = (funct3[1:0] == 2'b01) || (rs1 != 5'd0);
            operand = funct3[2] ? 64'(rs1) : a;
            if (!csr_allowed(h, csr_addr, csr_writes)) raise(r, EXC_ILLEGAL, 64'(instr));
            else begin
              old_value = csr_read(h, csr_addr, unpredictable);
              case (funct3[1:0])
                2'b01:   new_value = operand;
                2'b10:   new_value = old_value | operand;
                default: new_value = old_value & ~operand;
              endcase
              if (csr_writes) csr_write(h, csr_addr, new_value, minstret_written);
              result = old_value;
              writes_rd = 1'b1;
              r.unpredictable = unpredictable;
            end
          end
        end

        default: raise(r, EXC_ILLEGAL, 64'(instr));
      endcase

      if (r.exc) return r;

      // The refetch of a fence, fence.i, CSR instruction or mret clears the
      // reservation, as the core's own does. Only an atomic's refetch keeps it.
      if (opcode == OPC_MISC_MEM || (opcode == OPC_SYSTEM && funct3 != 3'd0) ||
          instr == INSTR_MRET) begin
        resv_valid[h] = 1'b0;
      end

      // Retire
      r.rd = rd;
      r.rd_we = writes_rd && (rd != 5'd0);
      r.rd_value = result;
      if (r.rd_we) xreg[h][rd] = result;
      r.next_pc = next_pc;
      pc[h] = next_pc;
      if (!minstret_written && !inhibit[COUNTER_IR]) minstret[h]++;
      if (!inhibit[COUNTER_CY]) mcycle[h]++;
      return r;
    endfunction

    // Mark an exception. Only the first one of an instruction counts.
    function void raise(ref ref_step_t r, input bit [5:0] cause, input bit [63:0] tval);
      if (r.exc) return;
      r.exc   = 1'b1;
      r.cause = cause;
      r.tval  = tval;
    endfunction

    // One line in the form of Spike's commit log
    function string commit_line(int h, ref_step_t r);
      string line;
      line = $sformatf("core %3d: %0d 0x%016h (0x%08h)", h, r.priv_m ? 3 : 0, r.pc, r.instr);
      if (r.rd_we)
        line = {line, $sformatf(" x%0d%s0x%016h", r.rd, (r.rd < 10) ? "  " : " ", r.rd_value)};
      if (r.load) line = {line, $sformatf(" mem 0x%016h", r.load_addr)};
      if (r.store) begin
        case (r.store_size)
          2'd0: line = {line, $sformatf(" mem 0x%016h 0x%02h", r.store_addr, r.store_data[7:0])};
          2'd1: line = {line, $sformatf(" mem 0x%016h 0x%04h", r.store_addr, r.store_data[15:0])};
          2'd2: line = {line, $sformatf(" mem 0x%016h 0x%08h", r.store_addr, r.store_data[31:0])};
          default: line = {line, $sformatf(" mem 0x%016h 0x%016h", r.store_addr, r.store_data)};
        endcase
      end
      return line;
    endfunction
  endclass

  typedef struct {
    bit [63:0] pc;
    bit [63:0] addr;
    bit [1:0]  size;
    bit [63:0] data;
  } store_record_t;

  // Commit and trap checker around the model

  // Shared region ordering
  //
  // The data model reports every write to the shared region in the order in
  // which memory performed it, which gives each doubleword a history of
  // values. A load that retires may return any value of that history that is
  // not older than what its hart must already see: the newest value it read
  // or wrote to the same doubleword (coherence), and after a fence, every
  // write that came before a value the hart had read (message passing). A
  // hart's own stores that have retired but not reached memory must be
  // forwarded. AMO, LR and SC are matched with the access that memory
  // performed, so their results are exact.
  typedef struct {
    bit [63:0] value;
    longint unsigned seq;
    int writer;
  } shared_write_t;

  typedef struct {
    bit [63:0] key;
    bit [7:0] strb;
    bit [63:0] data;
    int unsigned epoch;
  } shared_store_t;

  typedef enum int {
    ATOMIC_AMO,
    ATOMIC_LR,
    ATOMIC_SC
  } atomic_kind_e;

  typedef struct {
    atomic_kind_e kind;
    bit [63:0] key;
    int index;
    bit written;
    bit success;
  } shared_atomic_t;

  class bsm_shared_memory;
    shared_write_t history[bit [63:0]][$];
    bit [7:0] image[bit [63:0]];
    longint unsigned seq;
    longint unsigned observed[NUM_THREADS];
    longint unsigned visible[NUM_THREADS];
    int coherent[NUM_THREADS][bit [63:0]];
    int reserved_index[NUM_THREADS];
    bit [63:0] reserved_key[NUM_THREADS];
    shared_store_t own_pending[NUM_THREADS][$];
    shared_atomic_t atomics[NUM_THREADS][$];
    int unsigned fence_epoch[NUM_THREADS];
    longint unsigned loads_checked;
    longint unsigned stale_loads;
    longint unsigned writes;

    function new();
      seq = 0;
      loads_checked = 0;
      stale_loads = 0;
      writes = 0;
      for (int h = 0; h < NUM_THREADS; h++) begin
        observed[h] = 0;
        visible[h] = 0;
        fence_epoch[h] = 0;
        reserved_index[h] = -1;
        reserved_key[h] = '0;
      end
    endfunction

    static function bit contains(bit [63:0] addr);
      return addr >= SHARED_BASE && addr <= SHARED_LAST;
    endfunction

    // Keep the loaded image of the region, the value of every doubleword
    // before its first write
    function void capture_image(ref bit [7:0] mem[bit [63:0]]);
      bit [63:0] addr;
      if (mem.first(addr)) begin
        do begin
          if (contains(addr)) image[addr] = mem[addr];
        end while (mem.next(addr));
      end
    endfunction

    function bit [63:0] image_dword(bit [63:0] key);
      bit [63:0] value;
      value = '0;
      for (int i = 0; i < 8; i++) begin
        bit [63:0] addr;
        addr = (key << 3) + 64'(i);
        if (image.exists(addr)) value[8*i+:8] = image[addr];
      end
      return value;
    endfunction

    // Start a doubleword's history with its value before any write
    function void touch(bit [63:0] key);
      shared_write_t first;
      if (history.exists(key)) return;
      first.value = image_dword(key);
      first.seq = 0;
      first.writer = -1;
      history[key].push_back(first);
    endfunction

    // Oldest index a load of the hart may read, from coherence and fences
    function int floor_index(int h, bit [63:0] key);
      int index;
      index = coherent[h].exists(key) ? coherent[h][key] : 0;
      for (int i = history[key].size() - 1; i > index; i--) begin
        if (history[key][i].seq <= visible[h]) begin
          index = i;
          break;
        end
      end
      return index;
    endfunction

    // Write performed by memory, from a hart or the other master
    function string performed_write(int writer, bit [63:0] addr, bit [7:0] strb,
                                    bit [63:0] old_dword, bit [63:0] new_dword, bit atomic);
      shared_write_t entry;
      bit [63:0] key;
      string problem;
      problem = "";
      key = addr >> 3;
      touch(key);
      if (history[key][$].value != old_dword) begin
        problem = $sformatf("shared %h: memory held %h, history %h", addr, old_dword,
                            history[key][$].value);
      end
      seq++;
      writes++;
      entry.value = new_dword;
      entry.seq = seq;
      entry.writer = writer;
      history[key].push_back(entry);
      if (writer < NUM_THREADS) begin
        coherent[writer][key] = history[key].size() - 1;
        if (!atomic) begin
          int found;
          found = -1;
          for (int i = 0; i < own_pending[writer].size(); i++) begin
            if (found < 0 && own_pending[writer][i].key == key &&
                own_pending[writer][i].strb == strb) begin
              found = i;
            end
          end
          if (found < 0) begin
            problem = $sformatf("hart %0d: shared store at %h reached memory before it retired",
                                writer, addr);
          end else begin
            for (int i = 0; i < found; i++) begin
              if (own_pending[writer][i].epoch < own_pending[writer][found].epoch) begin
                problem = $sformatf(
                    "hart %0d: shared store at %h passed an older store across a fence", writer,
                    addr);
              end
            end
            own_pending[writer].delete(found);
          end
        end
      end
      return problem;
    endfunction

    // Atomic access performed by memory, matched with its retirement later
    function void performed_atomic(int h, atomic_kind_e kind, bit [63:0] addr,
                                   bit [63:0] old_dword, bit written, bit success);
      shared_atomic_t record;
      record.kind = kind;
      record.key = addr >> 3;
      touch(record.key);
      record.index = history[record.key].size() - 1;
      record.written = written;
      record.success = success;
      if (written) record.index--;
      atomics[h].push_back(record);
    endfunction

    // A retired store waits for memory
    function void retired_store(int h, bit [63:0] addr, int bytes, bit [63:0] value);
      shared_store_t store;
      store.key = addr >> 3;
      store.strb = 8'(((1 << bytes) - 1) << addr[2:0]);
      store.data = value << (8 * addr[2:0]);
      store.epoch = fence_epoch[h];
      own_pending[h].push_back(store);
    endfunction

    function void retired_fence(int h);
      visible[h] = observed[h];
      fence_epoch[h]++;
    endfunction

    static function bit [63:0] extract(bit [63:0] dword, bit [63:0] addr, int bytes,
                                       bit is_signed);
      bit [63:0] value;
      value = (dword >> (8 * addr[2:0])) & byte_mask(bytes);
      return is_signed ? sext_bytes(value, bytes) : value;
    endfunction

    // Check a retired load, returns an empty string when the value is allowed
    function string retired_load(int h, bit [63:0] addr, int bytes, bit is_signed,
                                 bit [63:0] seen);
      bit [63:0] key;
      bit [7:0] strb;
      int lowest;
      string allowed;
      key = addr >> 3;
      strb = 8'(((1 << bytes) - 1) << addr[2:0]);
      touch(key);
      loads_checked++;

      // The newest own store still waiting for memory must be forwarded
      for (int i = own_pending[h].size() - 1; i >= 0; i--) begin
        if (own_pending[h][i].key == key && (own_pending[h][i].strb & strb) != 0) begin
          bit [63:0] forwarded;
          if ((own_pending[h][i].strb & strb) != strb) return "";
          forwarded = extract(own_pending[h][i].data, addr, bytes, is_signed);
          if (forwarded == seen) return "";
          return $sformatf("shared load at %h: %h seen, own retired store %h must be forwarded",
                           addr, seen, forwarded);
        end
      end

      lowest = floor_index(h, key);
      for (int i = lowest; i < history[key].size(); i++) begin
        if (extract(history[key][i].value, addr, bytes, is_signed) == seen) begin
          if (i < history[key].size() - 1) stale_loads++;
          coherent[h][key] = i;
          if (history[key][i].seq > observed[h]) observed[h] = history[key][i].seq;
          return "";
        end
      end
      allowed = "";
      for (int i = lowest; i < history[key].size(); i++) begin
        allowed = {allowed, $sformatf(" %h", extract(history[key][i].value, addr, bytes, is_signed))};
      end
      return $sformatf("shared load at %h: %h seen, allowed%s", addr, seen, allowed);
    endfunction

    // Check a retired AMO, LR or SC against the access memory performed
    function string retired_atomic(int h, bit [4:0] funct5, bit [63:0] addr, int bytes,
                                   bit [63:0] seen, ref bit [63:0] expected);
      shared_atomic_t record;
      bit [63:0] prior;
      // Atomics run only at the head, so the newest access is this one, and
      // any older one belongs to an LR that a flush removed. An SC whose
      // reservation the core has already lost fails without a request.
      if (funct5 == AMO_SC && (atomics[h].size() == 0 || atomics[h][$].kind != ATOMIC_SC)) begin
        atomics[h].delete();
        reserved_index[h] = -1;
        expected = 64'd1;
        return "";
      end
      if (atomics[h].size() == 0) return $sformatf("atomic at %h retired, memory saw none", addr);
      record = atomics[h][$];
      atomics[h].delete();
      if (record.key != addr >> 3) begin
        return $sformatf("atomic at %h retired, memory performed one at %h", addr,
                         record.key << 3);
      end
      prior = history[record.key][record.index].value;
      if (funct5 == AMO_SC) begin
        expected = record.success ? 64'd0 : 64'd1;
        if (record.success &&
            (reserved_index[h] != record.index || reserved_key[h] != record.key)) begin
          reserved_index[h] = -1;
          return $sformatf("sc at %h succeeded after another write to the reserved doubleword",
                           addr);
        end
        reserved_index[h] = -1;
        return "";
      end
      expected = extract(prior, addr, bytes, 1'b1);
      if (funct5 == AMO_LR) begin
        reserved_index[h] = record.index;
        reserved_key[h] = record.key;
      end
      coherent[h][record.key] = record.written ? record.index + 1 : record.index;
      if (history[record.key][record.index].seq > observed[h]) begin
        observed[h] = history[record.key][record.index].seq;
      end
      return "";
    endfunction

    function void report();
      if (writes == 0 && loads_checked == 0) return;
      $display("[ref] shared region: %0d writes, %0d loads checked, %0d returned an older value",
               writes, loads_checked, stale_loads);
      for (int h = 0; h < NUM_THREADS; h++) begin
        if (own_pending[h].size() != 0)
          $display("[ref] hart %0d: %0d retired shared stores never reached memory", h,
                   own_pending[h].size());
      end
    endfunction
  endclass

  class bsm_scoreboard;
    bsm_ref_model model;
    bsm_shared_memory shared;
    bit allow_access_faults;
    longint unsigned commit_count[NUM_THREADS];
    longint unsigned trap_count[NUM_THREADS];
    longint unsigned interrupt_count[NUM_THREADS];
    longint unsigned irq_waiting_since[NUM_THREADS];
    bit irq_late[NUM_THREADS];
    longint unsigned irq_longest;
    bit irq_hold;

    // An SC that the data port accepted and that has not retired or trapped
    bit sc_performed[NUM_THREADS];

    // Redundant mode and the configuration changes seen so far
    bit redundant;
    bit [63:0] t1_vector;
    longint unsigned pair_count;
    int unsigned switch_count;

    // Plain stores as retired and as sent on the data port, matched in order
    store_record_t stores_retired[NUM_THREADS][$];
    store_record_t stores_sent[NUM_THREADS][$];
    longint unsigned stores_matched[NUM_THREADS];

    function new();
      model = new();
      shared = new();
      allow_access_faults = 1'b0;
      redundant = 1'b0;
      t1_vector = T1_VECTOR_RESET;
      pair_count = 0;
      switch_count = 0;
      for (int h = 0; h < NUM_THREADS; h++) stores_matched[h] = 0;
      for (int h = 0; h < NUM_THREADS; h++) begin
        commit_count[h] = 0;
        trap_count[h] = 0;
        interrupt_count[h] = 0;
        irq_waiting_since[h] = 0;
        irq_late[h] = 1'b0;
        sc_performed[h] = 1'b0;
      end
      irq_longest = 0;
      irq_hold = 1'b0;
    endfunction

    function void load_image(string path);
      model.load_image(path);
      shared.capture_image(model.mem);
    endfunction

    // Shared region accesses as memory performed them
    function void shared_write(int writer, bit [63:0] addr, bit [7:0] strb, bit [63:0] old_dword,
                               bit [63:0] new_dword, bit atomic);
      string problem;
      problem = shared.performed_write(writer, addr, strb, old_dword, new_dword, atomic);
      if (problem != "") model.fail(problem);
    endfunction

    function void shared_atomic(int hart, atomic_kind_e kind, bit [63:0] addr,
                                bit [63:0] old_dword, bit written, bit success);
      shared.performed_atomic(hart, kind, addr, old_dword, written, success);
    endfunction

    // Replace the model's result of a shared access by the design's when it
    // is one that some allowed interleaving gives
    function void check_shared(int h, bsm_pkg::commit_trace_t c, ref ref_step_t r);
      bit [6:0] opcode;
      bit [2:0] funct3;
      string problem;
      bit [63:0] expected;
      opcode = r.instr[6:0];
      funct3 = r.instr[14:12];
      problem = "";
      expected = c.rd_value;

      if (opcode == OPC_MISC_MEM && funct3 == 3'd0) begin
        shared.retired_fence(h);
      end else if (r.atomic && (r.load || r.store)) begin
        bit [63:0] addr;
        addr = r.load ? r.load_addr : r.store_addr;
        if (!bsm_shared_memory::contains(addr)) return;
        problem = shared.retired_atomic(h, r.instr[31:27], addr, (funct3 == 3'd3) ? 8 : 4,
                                        c.rd_value, expected);
        r.store = 1'b1;
        r.store_addr = addr;
      end else if (r.load && bsm_shared_memory::contains(r.load_addr)) begin
        if (!r.rd_we) return;
        problem = shared.retired_load(h, r.load_addr, 1 << funct3[1:0], !funct3[2], c.rd_value);
      end else if (r.store && bsm_shared_memory::contains(r.store_addr)) begin
        shared.retired_store(h, r.store_addr, 1 << r.store_size, r.store_data);
        return;
      end else begin
        return;
      end

      if (problem != "") model.fail($sformatf("hart %0d pc %h: %s", h, c.pc, problem));
      if (r.rd_we) begin
        if (problem != "") expected = c.rd_value;
        r.rd_value = expected;
        model.xreg[h][r.rd] = expected;
      end
    endfunction

    function void set_boot(int hart, bit [63:0] pc);
      model.set_boot(hart, pc);
    endfunction

    function void set_irq(int hart, bit timer, bit software, bit external);
      model.set_irq(hart, timer, software, external);
    endfunction

    function void device_read(int hart, bit [63:0] addr, bit [63:0] data);
      model.device_read(hart, addr, data);
    endfunction

    function void clock_tick();
      model.tick();
      check_interrupt_bound();
    endfunction

    // Suspend the interrupt bound while the core holds interrupts on
    // purpose, as it does during a mode switch
    function void hold_interrupts(bit hold);
      irq_hold = hold;
    endfunction

    // Fail once per episode when an interrupt stays pending in mip and
    // enabled for longer than the bound
    function void check_interrupt_bound();
      for (int h = 0; h < NUM_THREADS; h++) begin
        bit waiting;
        waiting = 1'b0;
        if (model.booted[h] && !irq_hold) begin
          foreach (IRQ_CAUSES[i]) begin
            if (model.irq_now[h][IRQ_CAUSES[i]] && model.irq_enabled(h, IRQ_CAUSES[i])) begin
              waiting = 1'b1;
            end
          end
        end
        if (irq_waiting_since[h] != 0 && model.cycle - irq_waiting_since[h] > irq_longest) begin
          irq_longest = model.cycle - irq_waiting_since[h];
        end
        if (!waiting) begin
          irq_waiting_since[h] = 0;
          irq_late[h] = 1'b0;
        end else if (irq_waiting_since[h] == 0) begin
          irq_waiting_since[h] = model.cycle;
        end else if (!irq_late[h] &&
                     model.cycle - irq_waiting_since[h] > 64'(IRQ_TAKE_BOUND + IRQ_SYNC_CYCLES)) begin
          irq_late[h] = 1'b1;
          model.fail($sformatf(
                     "hart %0d pc %h: interrupt pending and enabled (mip %h mie %h) since cycle %0d not taken in %0d cycles",
                     h, model.pc[h], model.irq_now[h], model.mie[h], irq_waiting_since[h],
                     IRQ_TAKE_BOUND));
        end
      end
    endfunction

    // Bring the model to the design's pc after a reported mismatch
    function bit check_pc(int h, bit [63:0] seen, string what);
      if (!model.booted[h]) begin
        model.fail($sformatf("hart %0d pc %h: %s before the hart was booted", h, seen, what));
        model.booted[h] = 1'b1;
        model.pc[h] = seen;
        return 1'b0;
      end
      if (seen != model.pc[h]) begin
        model.fail($sformatf("hart %0d pc %h: %s, expected pc %h", h, seen, what, model.pc[h]));
        model.pc[h] = seen;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // Stored bytes may come right-aligned or in their byte lanes
    function bit store_data_match(bit [63:0] seen, bit [63:0] expected, bit [63:0] addr,
                                  bit [1:0] size);
      bit [63:0] mask;
      mask = byte_mask(1 << size);
      if ((seen & mask) == (expected & mask)) return 1'b1;
      return ((seen >> (8 * addr[2:0])) & mask) == (expected & mask);
    endfunction

    function void check_commit(bsm_pkg::commit_trace_t c);
      int h;
      ref_step_t r;
      h = int'(c.thread);
      if (c.instr[6:0] == OPC_AMO && c.instr[31:27] == AMO_SC) sc_performed[h] = 1'b0;
      void'(check_pc(h, c.pc, "retired out of order"));
      r = model.step(h);
      commit_count[h]++;

      if (r.exc) begin
        model.fail($sformatf(
                   "hart %0d pc %h: design retired %h, model traps with cause %0d tval %h",
                   h,
                   c.pc,
                   c.instr,
                   r.cause,
                   r.tval
                   ));
        model.pc[h] = c.pc + 64'd4;
        return;
      end

      if (c.instr != r.instr)
        model.fail($sformatf("hart %0d pc %h: instr expected %h, seen %h", h, c.pc, r.instr, c.instr
                   ));
      check_shared(h, c, r);

      if (c.rd_we != r.rd_we) begin
        model.fail($sformatf(
                   "hart %0d pc %h: rd_we expected %0d (x%0d), seen %0d (x%0d)",
                   h,
                   c.pc,
                   r.rd_we,
                   r.rd,
                   c.rd_we,
                   c.rd
                   ));
      end else if (r.rd_we) begin
        if (c.rd != r.rd)
          model.fail($sformatf("hart %0d pc %h: rd expected x%0d, seen x%0d", h, c.pc, r.rd, c.rd));
        else if (r.unpredictable) begin
          if (c.rd_value != r.rd_value)
            model.note($sformatf(
                       "hart %0d pc %h: csr %h read %h taken from the design",
                       h,
                       c.pc,
                       r.instr[31:20],
                       c.rd_value
                       ));
          model.xreg[h][r.rd] = c.rd_value;
        end else if (c.rd_value != r.rd_value)
          model.fail(
              $sformatf(
              "hart %0d pc %h: x%0d expected %h, seen %h", h, c.pc, r.rd, r.rd_value, c.rd_value));
      end

      if (r.atomic) begin
        if (c.store && !(r.store || r.load))
          model.fail($sformatf(
                     "hart %0d pc %h: store on the trace for an atomic without access", h, c.pc));
        else if (c.store && c.store_addr != (r.store ? r.store_addr : r.load_addr))
          model.fail($sformatf(
                     "hart %0d pc %h: atomic address expected %h, seen %h",
                     h,
                     c.pc,
                     r.store ? r.store_addr : r.load_addr,
                     c.store_addr
                     ));
      end else if (c.store != r.store) begin
        model.fail($sformatf(
                   "hart %0d pc %h: store expected %0d, seen %0d", h, c.pc, r.store, c.store));
      end else if (r.store) begin
        if (c.store_addr != r.store_addr)
          model.fail($sformatf(
                     "hart %0d pc %h: store address expected %h, seen %h",
                     h,
                     c.pc,
                     r.store_addr,
                     c.store_addr
                     ));
        if (c.store_size != r.store_size)
          model.fail($sformatf(
                     "hart %0d pc %h: store size expected %0d, seen %0d",
                     h,
                     c.pc,
                     r.store_size,
                     c.store_size
                     ));
        else if (!store_data_match(c.store_data, r.store_data, r.store_addr, r.store_size))
          model.fail(
              $sformatf(
              "hart %0d pc %h: store data expected %h, seen %h", h, c.pc, r.store_data, c.store_data
              ));
      end

      if (r.store && !r.atomic) begin
        store_record_t record;
        record.pc   = r.pc;
        record.addr = r.store_addr;
        record.size = r.store_size;
        record.data = r.store_data;
        stores_retired[h].push_back(record);
        match_stores(h);
      end

      if (r.wfi) begin
        bit woken;
        woken = 1'b0;
        for (int b = 0; b < 64; b++) if (model.mie[h][b] && model.irq_recent(h, b)) woken = 1'b1;
        if (!woken)
          model.fail($sformatf(
                     "hart %0d pc %h: wfi retired with no interrupt pending in mie", h, c.pc));
      end
    endfunction

    function void check_trap(bsm_pkg::trap_trace_t t);
      int h;
      h = int'(t.thread);
      sc_performed[h] = 1'b0;
      trap_count[h]++;
      if (t.is_interrupt) check_interrupt(h, t);
      else check_exception(h, t);
    endfunction

    function void check_interrupt(int h, bsm_pkg::trap_trace_t t);
      bit [5:0] cause;
      cause = t.cause;
      interrupt_count[h]++;
      void'(check_pc(h, t.epc, "interrupt taken"));
      if (cause != IRQ_M_EXTERNAL && cause != IRQ_M_SOFTWARE && cause != IRQ_M_TIMER) begin
        model.fail($sformatf(
                   "hart %0d pc %h: interrupt cause %0d is not implemented", h, t.epc, cause));
      end else begin
        if (!model.irq_recent(h, int'(cause)))
          model.fail($sformatf(
                     "hart %0d pc %h: interrupt %0d taken while its line is low", h, t.epc, cause));
        if (!model.irq_enabled(h, int'(cause)))
          model.fail($sformatf(
                     "hart %0d pc %h: interrupt %0d taken while disabled (mie %h mstatus %h)",
                     h,
                     t.epc,
                     cause,
                     model.mie[h],
                     model.mstatus[h]
                     ));
        if (model.irq_stable(h)) begin
          bit [5:0] higher[$];
          if (cause == IRQ_M_TIMER) higher = '{IRQ_M_EXTERNAL, IRQ_M_SOFTWARE};
          if (cause == IRQ_M_SOFTWARE) higher = '{IRQ_M_EXTERNAL};
          foreach (higher[i])
          if (model.irq_now[h][higher[i]] && model.irq_enabled(h, int'(higher[i])))
            model.fail(
                $sformatf(
                "hart %0d pc %h: interrupt %0d taken ahead of %0d", h, t.epc, cause, higher[i]));
        end
      end
      if (t.tval != 0)
        model.fail($sformatf("hart %0d pc %h: interrupt tval expected 0, seen %h", h, t.epc, t.tval
                   ));
      model.take_trap(h, 1'b1, t.cause, 64'h0);
    endfunction

    function bit predicted_fault(int h, bsm_pkg::trap_trace_t t);
      bit [5:0] cause;
      bit [63:0] tval;
      if (!model.access_fault(h, cause, tval)) return 1'b0;
      return cause == t.cause && tval == t.tval;
    endfunction

    function void check_exception(int h, bsm_pkg::trap_trace_t t);
      ref_step_t r;
      void'(check_pc(h, t.epc, "exception taken"));

      // An access fault the memory map does not explain is taken as reported
      // only where faults are injected
      if ((t.cause == EXC_INSTR_ACCESS || t.cause == EXC_LOAD_ACCESS
          || t.cause == EXC_STORE_ACCESS) && !predicted_fault(h, t)) begin
        if (allow_access_faults)
          model.note($sformatf(
                     "hart %0d pc %h: access fault %0d tval %h taken from the design",
                     h,
                     t.epc,
                     t.cause,
                     t.tval
                     ));
        else
          model.fail(
              $sformatf(
              "hart %0d pc %h: access fault %0d tval %h not expected", h, t.epc, t.cause, t.tval));
        model.take_trap(h, 1'b0, t.cause, t.tval);
        return;
      end

      r = model.step(h);
      if (!r.exc) begin
        model.fail($sformatf(
                   "hart %0d pc %h: design traps with cause %0d tval %h, model retires %h",
                   h,
                   t.epc,
                   t.cause,
                   t.tval,
                   r.instr
                   ));
        model.pc[h] = t.epc;
      end else if (r.cause != t.cause || r.tval != t.tval) begin
        model.fail($sformatf(
                   "hart %0d pc %h: trap expected cause %0d tval %h, seen cause %0d tval %h",
                   h,
                   t.epc,
                   r.cause,
                   r.tval,
                   t.cause,
                   t.tval
                   ));
      end
      model.take_trap(h, 1'b0, t.cause, t.tval);
    endfunction

    // Configuration seen by the commit monitor. Entering redundant mode
    // copies hart 0 into hart 1, leaving it restarts hart 1 at T1_VECTOR.
    function void set_redundant(bit on);
      if (on == redundant) return;
      switch_count++;
      if (on) begin
        model.copy_hart(0, 1);
        $display("[ref] redundant mode from cycle %0d, hart 1 copies hart 0 at pc %h", model.cycle,
                 model.pc[0]);
      end else begin
        clear_reservations();
        model.set_boot(1, t1_vector);
        $display("[ref] split mode from cycle %0d, hart 1 restarts at %h", model.cycle, t1_vector);
      end
      redundant = on;
    endfunction

    // Every switch clears the LR reservations, so an SC after it fails. Hart
    // 0 retires nothing from the drain flush until the rebuild after the
    // resume, so the clear can come at any point of that gap.
    function void clear_reservations();
      for (int h = 0; h < NUM_THREADS; h++) model.resv_valid[h] = 1'b0;
    endfunction

    // A switch between split and parked, seen by the STATUS poll
    function void start_hart1();
      clear_reservations();
      model.set_boot(1, t1_vector);
      $display("[ref] hart 1 starts again at %h at cycle %0d", t1_vector, model.cycle);
    endfunction

    function void park_hart1();
      clear_reservations();
      $display("[ref] hart 1 parked at cycle %0d", model.cycle);
    endfunction

    // Both copies of a pair retire in one cycle and slot with equal traces.
    // Thread 0's copy is then checked against the model as hart 0.
    function void check_pair(bsm_pkg::commit_trace_t first, bsm_pkg::commit_trace_t second);
      if (first.valid !== second.valid) begin
        model.fail($sformatf(
                   "pair at pc %h / %h: thread 0 valid %0d, thread 1 valid %0d",
                   first.pc,
                   second.pc,
                   first.valid,
                   second.valid
                   ));
      end else if (first.pc !== second.pc || first.instr !== second.instr
                   || first.rd_we !== second.rd_we || (first.rd_we && (first.rd !== second.rd
                   || first.rd_value !== second.rd_value)) || first.store !== second.store
                   || (first.store && (first.store_addr !== second.store_addr
                   || first.store_size !== second.store_size
                   || first.store_data !== second.store_data))) begin
        model.fail($sformatf(
                   "pair retired unequal: thread 0 pc %h x%0d=%h store %0d %h, thread 1 pc %h x%0d=%h store %0d %h",
                   first.pc,
                   first.rd,
                   first.rd_value,
                   first.store,
                   first.store_data,
                   second.pc,
                   second.rd,
                   second.rd_value,
                   second.store,
                   second.store_data
                   ));
      end
      if (first.valid) begin
        pair_count++;
        check_commit(first);
      end else if (second.valid) begin
        check_commit_as_hart0(second);
      end
    endfunction

    // A lone thread 1 retirement is still checked, as hart 0, so that the
    // model stays in step
    function void check_commit_as_hart0(bsm_pkg::commit_trace_t c);
      c.thread = 1'b0;
      check_commit(c);
    endfunction

    function void check_trap_pair(bsm_pkg::trap_trace_t first, bsm_pkg::trap_trace_t second);
      if (first.valid !== second.valid || (first.valid && (first.is_interrupt !== second.is_interrupt
          || first.cause !== second.cause || first.epc !== second.epc
          || first.tval !== second.tval))) begin
        model.fail($sformatf(
                   "pair trapped unequal: thread 0 valid %0d cause %0d epc %h, thread 1 valid %0d cause %0d epc %h",
                   first.valid,
                   first.cause,
                   first.epc,
                   second.valid,
                   second.cause,
                   second.epc
                   ));
      end
      if (first.valid) check_trap(first);
      else if (second.valid) begin
        second.thread = 1'b0;
        check_trap(second);
      end
    endfunction

    // A plain store accepted by the data port. wdata is lane-aligned.
    function void store_sent(int h, bit [63:0] addr, bit [1:0] size, bit [63:0] wdata);
      store_record_t record;
      record.pc   = '0;
      record.addr = addr;
      record.size = size;
      record.data = (wdata >> (8 * addr[2:0])) & byte_mask(1 << size);
      stores_sent[h].push_back(record);
      match_stores(h);
    endfunction

    function void match_stores(int h);
      while (stores_retired[h].size() != 0 && stores_sent[h].size() != 0) begin
        store_record_t retired;
        store_record_t sent;
        retired = stores_retired[h].pop_front();
        sent = stores_sent[h].pop_front();
        stores_matched[h]++;
        if (retired.addr != sent.addr || retired.size != sent.size || retired.data != sent.data)
          model.fail($sformatf(
                     "hart %0d: store of pc %h sent as %h size %0d data %h, expected %h size %0d data %h",
                     h,
                     retired.pc,
                     sent.addr,
                     sent.size,
                     sent.data,
                     retired.addr,
                     retired.size,
                     retired.data
                     ));
      end
    endfunction

    // Every store sent must have retired, and every retired store must be
    // sent unless the run stopped on a fatal fault
    function void check_stores_final(bit fatal);
      for (int h = 0; h < NUM_THREADS; h++) begin
        if (stores_sent[h].size() != 0)
          model.fail($sformatf(
                     "hart %0d: %0d stores sent that never retired, first at %h",
                     h,
                     stores_sent[h].size(),
                     stores_sent[h][0].addr
                     ));
        if (stores_retired[h].size() != 0) begin
          if (fatal)
            model.note($sformatf(
                       "hart %0d: %0d retired stores held after the fatal stop",
                       h,
                       stores_retired[h].size()
                       ));
          else
            model.fail($sformatf(
                       "hart %0d: %0d retired stores never sent, first at pc %h",
                       h,
                       stores_retired[h].size(),
                       stores_retired[h][0].pc
                       ));
        end
      end
    endfunction

    // A recovery flush or replay clears every LR reservation. An SC that
    // memory has already performed is kept by the flush and retires with
    // memory's result, so its hart keeps the reservation until then.
    function void recovery();
      for (int h = 0; h < NUM_THREADS; h++) if (!sc_performed[h]) model.resv_valid[h] = 1'b0;
    endfunction

    function void sc_sent(int h);
      sc_performed[h] = 1'b1;
    endfunction

    function int unsigned errors();
      return model.error_count;
    endfunction

    function longint unsigned commits(int hart);
      return commit_count[hart];
    endfunction

    function void final_report();
      for (int h = 0; h < NUM_THREADS; h++) begin
        $display("[ref] hart %0d: %0d commits, %0d traps (%0d interrupts), pc %h", h,
                 commit_count[h], trap_count[h], interrupt_count[h], model.pc[h]);
        if (model.device_queue[h].size() != 0)
          $display(
              "[ref] hart %0d: %0d device reads never consumed", h, model.device_queue[h].size()
          );
      end
      if (irq_longest != 0) begin
        $display("[ref] longest wait for an enabled, pending interrupt: %0d cycles", irq_longest);
      end
      shared.report();
      $display("[ref] %0d pairs, %0d switches, stores matched %0d / %0d", pair_count, switch_count,
               stores_matched[0], stores_matched[1]);
      $display("[ref] %0d notes, %0d errors", model.note_count, model.error_count);
    endfunction
  endclass

  bsm_scoreboard sb;

endpackage
