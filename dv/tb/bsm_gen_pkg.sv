// Random instruction streams

package bsm_gen_pkg;

  // Register use of generated code. x1 holds the return address, x2 the
  // stack, x3 the data window base and x4 the loop counter. x31 belongs to the
  // trap handler, which clobbers it.
  localparam int unsigned FIRST_FREE_REG = 5;
  localparam int unsigned LAST_FREE_REG = 30;
  localparam int unsigned BASE_REG = 3;
  localparam int unsigned LOOP_REG = 4;
  localparam int unsigned WINDOW_BYTES = 2048;
  localparam int unsigned LINK_REG = 5;
  localparam logic [63:0] DEVICE_COUNTER = 64'h1000_0010;

  typedef enum int {
    BLOCK_ALU,
    BLOCK_CHAIN,
    BLOCK_BRANCH,
    BLOCK_STORM,
    BLOCK_LOOP,
    BLOCK_MEMORY,
    BLOCK_MULDIV,
    BLOCK_CSR,
    BLOCK_TRAP,
    BLOCK_ATOMIC,
    BLOCK_CALL,
    BLOCK_DEVICE
  } block_kind_e;

  localparam int unsigned NUM_BLOCK_KINDS = 12;

  // Label numbers, unique across one program
  int unsigned label_count = 0;

  function automatic string new_label(string prefix);
    label_count++;
    return $sformatf(".L%s%0d", prefix, label_count);
  endfunction

  function automatic string xreg(int unsigned index);
    return $sformatf("x%0d", index);
  endfunction

  function automatic int unsigned free_reg();
    return $urandom_range(LAST_FREE_REG, FIRST_FREE_REG);
  endfunction

  // A source may also be x0
  function automatic int unsigned source_reg();
    if ($urandom_range(15) == 0) return 0;
    return free_reg();
  endfunction

  function automatic string random_alu(int unsigned rd, int unsigned rs1, int unsigned rs2);
    string ops[$] = '{
        "add",
        "sub",
        "sll",
        "slt",
        "sltu",
        "xor",
        "srl",
        "sra",
        "or",
        "and",
        "addw",
        "subw",
        "sllw",
        "srlw",
        "sraw"
    };
    string immediate_ops[$] = '{"addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"};
    string shift_ops[$] = '{"slli", "srli", "srai"};
    string word_shift_ops[$] = '{"slliw", "srliw", "sraiw"};
    int choice;
    choice = $urandom_range(99);
    if (choice < 45) begin
      return $sformatf("%s %s, %s, %s", ops[$urandom_range(ops.size()-1)], xreg(rd), xreg(rs1),
                       xreg(rs2));
    end
    if (choice < 75) begin
      return $sformatf(
          "%s %s, %s, %0d",
          immediate_ops[$urandom_range(
              immediate_ops.size()-1
          )],
          xreg(
              rd
          ),
          xreg(
              rs1
          ),
          $signed(
              $urandom_range(4095)
          ) - 2048
      );
    end
    if (choice < 85) begin
      return $sformatf(
          "%s %s, %s, %0d",
          shift_ops[$urandom_range(
              shift_ops.size()-1
          )],
          xreg(
              rd
          ),
          xreg(
              rs1
          ),
          $urandom_range(
              63
          )
      );
    end
    if (choice < 92) begin
      return $sformatf(
          "%s %s, %s, %0d",
          word_shift_ops[$urandom_range(
              word_shift_ops.size()-1
          )],
          xreg(
              rd
          ),
          xreg(
              rs1
          ),
          $urandom_range(
              31
          )
      );
    end
    if (choice < 96) return $sformatf("lui %s, 0x%0h", xreg(rd), $urandom_range(32'hfffff));
    return $sformatf("auipc %s, 0x%0h", xreg(rd), $urandom_range(32'hfffff));
  endfunction

  // One aligned load or store into the first slots of the data window
  function automatic string memory_access(int unsigned slots);
    string loads[4] = '{"lb", "lh", "lw", "ld"};
    string unsigned_loads[3] = '{"lbu", "lhu", "lwu"};
    string stores[4] = '{"sb", "sh", "sw", "sd"};
    int unsigned size;
    int unsigned offset;
    size   = $urandom_range(3);
    offset = 8 * $urandom_range(slots - 1) + ($urandom_range(7) & ~((1 << size) - 1));
    if ($urandom_range(1) == 1) begin
      return $sformatf("%s %s, %0d(%s)", stores[size], xreg(source_reg()), offset, xreg(BASE_REG));
    end
    if (size < 3 && $urandom_range(1) == 1) begin
      return $sformatf("%s %s, %0d(%s)", unsigned_loads[size], xreg(free_reg()), offset,
                       xreg(BASE_REG));
    end
    return $sformatf("%s %s, %0d(%s)", loads[size], xreg(free_reg()), offset, xreg(BASE_REG));
  endfunction

  // Base of every block
  virtual class bsm_block;
    string lines[$];
    int unsigned instructions;

    function void emit(string line);
      lines.push_back({"  ", line});
      instructions++;
    endfunction

    function void emit_label(string label);
      lines.push_back({label, ":"});
    endfunction

    pure virtual function void build();

    function void post_randomize();
      lines.delete();
      instructions = 0;
      build();
    endfunction
  endclass

  // Independent ALU operations
  class bsm_alu_block extends bsm_block;
    rand int unsigned length;
    rand bit with_fence;
    constraint c_length {
      length inside {[4 : 24]};
      with_fence dist {
        0 := 9,
        1 := 1
      };
    }

    virtual function void build();
      for (int i = 0; i < length; i++) emit(random_alu(free_reg(), source_reg(), source_reg()));
      if (with_fence) emit(($urandom_range(1) == 1) ? "fence" : "fence.i");
    endfunction
  endclass

  // Dependency chain through one register
  class bsm_chain_block extends bsm_block;
    rand int unsigned length;
    rand int unsigned chain_reg;
    constraint c_chain {
      length inside {[4 : 32]};
      chain_reg inside {[FIRST_FREE_REG : LAST_FREE_REG]};
    }

    virtual function void build();
      for (int i = 0; i < length; i++) emit(random_alu(chain_reg, chain_reg, source_reg()));
    endfunction
  endclass

  // Forward branches over short runs
  class bsm_branch_block extends bsm_block;
    rand int unsigned count;
    constraint c_count {count inside {[1 : 6]};}

    virtual function void build();
      string conditions[$] = '{"beq", "bne", "blt", "bge", "bltu", "bgeu"};
      for (int i = 0; i < count; i++) begin
        string label;
        label = new_label("skip");
        if ($urandom_range(7) == 0) begin
          emit($sformatf("jal x0, %s", label));
        end else begin
          emit($sformatf(
               "%s %s, %s, %s",
               conditions[$urandom_range(
                   conditions.size()-1
               )],
               xreg(
                   source_reg()
               ),
               xreg(
                   source_reg()
               ),
               label
               ));
        end
        repeat ($urandom_range(3, 1)) emit(random_alu(free_reg(), source_reg(), source_reg()));
        emit_label(label);
      end
    endfunction
  endclass

  // Branches on the bits of a shift register, mostly mispredicted
  class bsm_storm_block extends bsm_block;
    rand int unsigned iterations;
    rand int unsigned branches;
    rand int unsigned state_reg;
    rand int unsigned bit_reg;
    constraint c_storm {
      iterations inside {[8 : 64]};
      branches inside {[2 : 6]};
      state_reg inside {[FIRST_FREE_REG : LAST_FREE_REG]};
      bit_reg inside {[FIRST_FREE_REG : LAST_FREE_REG]};
      bit_reg != state_reg;
    }

    virtual function void build();
      string top;
      top = new_label("storm");
      emit($sformatf("li %s, %0d", xreg(LOOP_REG), iterations));
      emit($sformatf("ori %s, %s, 1", xreg(state_reg), xreg(state_reg)));
      emit_label(top);
      emit($sformatf("slli %s, %s, 13", xreg(bit_reg), xreg(state_reg)));
      emit($sformatf("xor %s, %s, %s", xreg(state_reg), xreg(state_reg), xreg(bit_reg)));
      emit($sformatf("srli %s, %s, 7", xreg(bit_reg), xreg(state_reg)));
      emit($sformatf("xor %s, %s, %s", xreg(state_reg), xreg(state_reg), xreg(bit_reg)));
      emit($sformatf("slli %s, %s, 17", xreg(bit_reg), xreg(state_reg)));
      emit($sformatf("xor %s, %s, %s", xreg(state_reg), xreg(state_reg), xreg(bit_reg)));
      for (int i = 0; i < branches; i++) begin
        string label;
        int unsigned target;
        label = new_label("storm_skip");
        emit($sformatf("andi %s, %s, %0d", xreg(bit_reg), xreg(state_reg), 1 << i));
        emit($sformatf("beqz %s, %s", xreg(bit_reg), label));
        target = free_reg();
        while (target == state_reg || target == bit_reg) target = free_reg();
        emit(random_alu(target, source_reg(), source_reg()));
        emit_label(label);
      end
      emit($sformatf("addi %s, %s, -1", xreg(LOOP_REG), xreg(LOOP_REG)));
      emit($sformatf("bnez %s, %s", xreg(LOOP_REG), top));
    endfunction
  endclass

  // Counted loop over ALU and memory work
  class bsm_loop_block extends bsm_block;
    rand int unsigned iterations;
    rand int unsigned body;
    constraint c_loop {
      iterations inside {[2 : 40]};
      body inside {[2 : 12]};
    }

    virtual function void build();
      string top;
      top = new_label("loop");
      emit($sformatf("li %s, %0d", xreg(LOOP_REG), iterations));
      emit_label(top);
      for (int i = 0; i < body; i++) begin
        if ($urandom_range(3) == 0) emit(memory_access(32));
        else emit(random_alu(free_reg(), source_reg(), source_reg()));
      end
      emit($sformatf("addi %s, %s, -1", xreg(LOOP_REG), xreg(LOOP_REG)));
      emit($sformatf("bnez %s, %s", xreg(LOOP_REG), top));
    endfunction
  endclass

  // Loads and stores that alias within a small window
  class bsm_memory_block extends bsm_block;
    rand int unsigned length;
    rand int unsigned slots;
    constraint c_memory {
      length inside {[2 : 16]};
      slots dist {
        [1 : 4] := 3,
        [5 : 64] := 2,
        [65 : WINDOW_BYTES / 8] := 1
      };
    }

    virtual function void build();
      for (int i = 0; i < length; i++) begin
        if ($urandom_range(4) == 0) emit(random_alu(free_reg(), source_reg(), source_reg()));
        else emit(memory_access(slots));
      end
    endfunction
  endclass

  // Multiplies and divides, with corner operands
  class bsm_muldiv_block extends bsm_block;
    rand int unsigned length;
    rand bit corners;
    constraint c_muldiv {length inside {[2 : 10]};}

    virtual function void build();
      string ops[$] = '{
          "mul",
          "mulh",
          "mulhsu",
          "mulhu",
          "div",
          "divu",
          "rem",
          "remu",
          "mulw",
          "divw",
          "divuw",
          "remw",
          "remuw"
      };
      string corner_values[$] = '{
          "0",
          "-1",
          "1",
          "0x8000000000000000",
          "0x80000000",
          "0x7fffffffffffffff"
      };
      if (corners) begin
        emit($sformatf(
             "li %s, %s", xreg(free_reg()), corner_values[$urandom_range(corner_values.size()-1)]));
        emit($sformatf(
             "li %s, %s", xreg(free_reg()), corner_values[$urandom_range(corner_values.size()-1)]));
      end
      for (int i = 0; i < length; i++) begin
        emit($sformatf(
             "%s %s, %s, %s",
             ops[$urandom_range(
                 ops.size()-1
             )],
             xreg(
                 free_reg()
             ),
             xreg(
                 source_reg()
             ),
             xreg(
                 source_reg()
             )
             ));
      end
    endfunction
  endclass

  // CSR reads and writes that leave the trap set-up intact
  class bsm_csr_block extends bsm_block;
    rand int unsigned length;
    constraint c_csr {length inside {[1 : 6]};}

    virtual function void build();
      string writable[$] = '{"mscratch", "mtval"};
      string readable[$] = '{"mscratch", "mtval", "mepc", "mcause", "mhartid", "misa", "mstatus"};
      string ops[$] = '{"csrrw", "csrrs", "csrrc"};
      string immediate_ops[$] = '{"csrrwi", "csrrsi", "csrrci"};
      for (int i = 0; i < length; i++) begin
        case ($urandom_range(
            4
        ))
          0: begin
            emit($sformatf(
                 "csrr %s, %s", xreg(free_reg()), readable[$urandom_range(readable.size()-1)]));
          end
          1: begin
            emit($sformatf(
                 "%s %s, %s, %0d",
                 immediate_ops[$urandom_range(
                     2
                 )],
                 xreg(
                     free_reg()
                 ),
                 writable[$urandom_range(
                     writable.size()-1
                 )],
                 $urandom_range(
                     31
                 )
                 ));
          end
          2: begin
            int unsigned value;
            value = free_reg();
            emit($sformatf("andi %s, %s, -4", xreg(value), xreg(source_reg())));
            emit($sformatf("csrrw %s, mepc, %s", xreg(free_reg()), xreg(value)));
          end
          default: begin
            emit($sformatf(
                 "%s %s, %s, %s",
                 ops[$urandom_range(
                     2
                 )],
                 xreg(
                     free_reg()
                 ),
                 writable[$urandom_range(
                     writable.size()-1
                 )],
                 xreg(
                     source_reg()
                 )
                 ));
          end
        endcase
      end
    endfunction
  endclass

  // One exception, which the handler skips
  class bsm_trap_block extends bsm_block;
    rand int unsigned cause;
    constraint c_cause {cause inside {[0 : 8]};}

    virtual function void build();
      int unsigned address;
      address = free_reg();
      case (cause)
        0: emit("ecall");
        1: emit("ebreak");
        2: emit(".word 0x00000000");
        3:
        emit($sformatf(
             "ld %s, %0d(%s)",
             xreg(
                 free_reg()
             ),
             8 * $urandom_range(
                 31
             ) + 1 + $urandom_range(
                 6
             ),
             xreg(
                 BASE_REG
             )
             ));
        4:
        emit($sformatf(
             "sw %s, %0d(%s)", xreg(source_reg()), 8 * $urandom_range(31) + 2, xreg(BASE_REG)));
        5:
        emit($sformatf(
             "lhu %s, %0d(%s)",
             xreg(
                 free_reg()
             ),
             8 * $urandom_range(
                 31
             ) + 2 * $urandom_range(
                 3
             ) + 1,
             xreg(
                 BASE_REG
             )
             ));
        6: emit($sformatf("csrw mhartid, %s", xreg(source_reg())));
        7: begin
          emit($sformatf(
               "addi %s, %s, %0d", xreg(address), xreg(BASE_REG), 8 * $urandom_range(31) + 4));
          emit($sformatf(
               "amoadd.d %s, %s, (%s)", xreg(free_reg()), xreg(source_reg()), xreg(address)));
        end
        default: begin
          string label;
          label = new_label("misaligned");
          emit($sformatf("la %s, %s", xreg(address), label));
          emit($sformatf("jalr x0, 2(%s)", xreg(address)));
          emit_label(label);
        end
      endcase
    endfunction
  endclass

  // LR/SC pairs and AMOs on the data window
  class bsm_atomic_block extends bsm_block;
    rand int unsigned length;
    rand int unsigned slots;
    constraint c_atomic {
      length inside {[1 : 6]};
      slots inside {[1 : 8]};
    }

    virtual function void build();
      string functions[$] = '{
          "amoswap",
          "amoadd",
          "amoxor",
          "amoand",
          "amoor",
          "amomin",
          "amomax",
          "amominu",
          "amomaxu"
      };
      string orderings[$] = '{"", ".aq", ".rl", ".aqrl"};
      for (int i = 0; i < length; i++) begin
        int unsigned address;
        string width;
        address = free_reg();
        width   = ($urandom_range(1) == 1) ? "d" : "w";
        emit($sformatf(
             "addi %s, %s, %0d",
             xreg(
                 address
             ),
             xreg(
                 BASE_REG
             ),
             8 * $urandom_range(
                 slots - 1
             ) + ((width == "w") ? 4 * $urandom_range(
                 1
             ) : 0)
             ));
        case ($urandom_range(
            3
        ))
          0: begin
            int unsigned value;
            value = free_reg();
            while (value == address) value = free_reg();
            emit($sformatf(
                 "lr.%s%s %s, (%s)", width, orderings[$urandom_range(3)], xreg(value), xreg(address)
                 ));
            emit($sformatf("addi %s, %s, 1", xreg(value), xreg(value)));
            emit($sformatf(
                 "sc.%s%s %s, %s, (%s)",
                 width,
                 orderings[$urandom_range(
                     3
                 )],
                 xreg(
                     free_reg()
                 ),
                 xreg(
                     value
                 ),
                 xreg(
                     address
                 )
                 ));
          end
          1: begin
            emit($sformatf(
                 "sc.%s %s, %s, (%s)", width, xreg(free_reg()), xreg(source_reg()), xreg(address)));
          end
          default: begin
            emit($sformatf(
                 "%s.%s%s %s, %s, (%s)",
                 functions[$urandom_range(
                     functions.size()-1
                 )],
                 width,
                 orderings[$urandom_range(
                     3
                 )],
                 xreg(
                     free_reg()
                 ),
                 xreg(
                     source_reg()
                 ),
                 xreg(
                     address
                 )
                 ));
          end
        endcase
      end
    endfunction
  endclass

  // Calls and returns through x5, which the return stack follows, and
  // indirect jumps
  class bsm_call_block extends bsm_block;
    rand int unsigned calls;
    rand int unsigned body;
    rand bit indirect;
    constraint c_call {
      calls inside {[1 : 4]};
      body inside {[1 : 8]};
    }

    function int unsigned body_reg();
      int unsigned index;
      index = free_reg();
      while (index == LINK_REG) index = free_reg();
      return index;
    endfunction

    virtual function void build();
      string callee;
      string after;
      callee = new_label("callee");
      after  = new_label("after");
      emit($sformatf("jal x0, %s", after));
      emit_label(callee);
      for (int i = 0; i < body; i++) emit(random_alu(body_reg(), source_reg(), source_reg()));
      emit($sformatf("jalr x0, 0(%s)", xreg(LINK_REG)));
      emit_label(after);
      for (int i = 0; i < calls; i++) begin
        if (indirect) begin
          int unsigned target;
          target = body_reg();
          emit($sformatf("la %s, %s", xreg(target), callee));
          emit($sformatf("jalr %s, 0(%s)", xreg(LINK_REG), xreg(target)));
        end else begin
          emit($sformatf("jal %s, %s", xreg(LINK_REG), callee));
        end
        emit(random_alu(body_reg(), source_reg(), source_reg()));
      end
    endfunction
  endclass

  // Reads of the device counter, which are performed once at the head
  class bsm_device_block extends bsm_block;
    rand int unsigned reads;
    constraint c_device {reads inside {[1 : 3]};}

    virtual function void build();
      int unsigned address;
      address = free_reg();
      emit($sformatf("li %s, 0x%0h", xreg(address), DEVICE_COUNTER));
      for (int i = 0; i < reads; i++) begin
        int unsigned value;
        int unsigned result;
        value = free_reg();
        while (value == address) value = free_reg();
        if ($urandom_range(1) == 1) emit($sformatf("ld %s, 0(%s)", xreg(value), xreg(address)));
        else emit($sformatf("lwu %s, 4(%s)", xreg(value), xreg(address)));
        result = free_reg();
        while (result == address) result = free_reg();
        emit(random_alu(result, value, source_reg()));
      end
    endfunction
  endclass

  // A whole program for one or both harts
  class bsm_program;
    rand int unsigned weights[NUM_BLOCK_KINDS];
    int unsigned length;
    int unsigned hart_mask;
    string excluded;
    string lines[$];
    int unsigned block_counts[NUM_BLOCK_KINDS];

    constraint c_weights {
      foreach (weights[k]) weights[k] inside {[0 : 10]};
      weights[BLOCK_ALU] >= 2;
      weights[BLOCK_MEMORY] >= 2;
      weights[BLOCK_TRAP] <= 2;
      weights[BLOCK_CSR] <= 3;
      weights[BLOCK_DEVICE] <= 2;
    }

    function new(int unsigned instructions, int unsigned harts);
      length = instructions;
      hart_mask = harts;
    endfunction

    function bsm_block new_block(block_kind_e kind);
      bsm_alu_block alu;
      bsm_chain_block chain;
      bsm_branch_block branch;
      bsm_storm_block storm;
      bsm_loop_block loop;
      bsm_memory_block memory;
      bsm_muldiv_block muldiv;
      bsm_csr_block csr;
      bsm_trap_block trap;
      bsm_atomic_block atomic;
      bsm_call_block call;
      bsm_device_block device;
      case (kind)
        BLOCK_CHAIN: begin
          chain = new();
          return chain;
        end
        BLOCK_BRANCH: begin
          branch = new();
          return branch;
        end
        BLOCK_STORM: begin
          storm = new();
          return storm;
        end
        BLOCK_LOOP: begin
          loop = new();
          return loop;
        end
        BLOCK_MEMORY: begin
          memory = new();
          return memory;
        end
        BLOCK_MULDIV: begin
          muldiv = new();
          return muldiv;
        end
        BLOCK_CSR: begin
          csr = new();
          return csr;
        end
        BLOCK_TRAP: begin
          trap = new();
          return trap;
        end
        BLOCK_ATOMIC: begin
          atomic = new();
          return atomic;
        end
        BLOCK_CALL: begin
          call = new();
          return call;
        end
        BLOCK_DEVICE: begin
          device = new();
          return device;
        end
        default: begin
          alu = new();
          return alu;
        end
      endcase
    endfunction

    // Leave out the kinds named in a comma-separated list (atomic,csr), to
    // isolate a failure to the other kinds
    function void exclude (string names);
      string list;
      list = {",", names.tolower(), ","};
      for (int k = 0; k < NUM_BLOCK_KINDS; k++) begin
        block_kind_e kind;
        string item;
        kind = block_kind_e'(k);
        item = {",", kind.name().substr(6, kind.name().len() - 1).tolower(), ","};
        for (int i = 0; i + item.len() <= list.len(); i++) begin
          if (list.substr(i, i + item.len() - 1) == item) weights[k] = 0;
        end
      end
      if (weights[BLOCK_ALU] == 0) weights[BLOCK_ALU] = 1;
    endfunction

    function block_kind_e pick_kind();
      int unsigned total;
      int unsigned choice;
      total = 0;
      foreach (weights[k]) total += weights[k];
      choice = $urandom_range(total - 1);
      foreach (weights[k]) begin
        if (choice < weights[k]) return block_kind_e'(k);
        choice -= weights[k];
      end
      return BLOCK_ALU;
    endfunction

    // Body of one hart: register set-up, blocks, return
    function void build_hart(int unsigned hart);
      int unsigned count;
      string section;
      section = (hart == 0) ? ".text" : ".hart1.text";
      lines.push_back($sformatf("  .section %s, \"ax\"", section));
      lines.push_back($sformatf("  .globl main%0d", hart));
      lines.push_back($sformatf("main%0d:", hart));
      lines.push_back($sformatf("  la x31, random_trap%0d", hart));
      lines.push_back("  csrw mtvec, x31");
      lines.push_back($sformatf("  la x%0d, random_data%0d", BASE_REG, hart));
      lines.push_back($sformatf("  li x%0d, 0", LOOP_REG));
      for (int r = FIRST_FREE_REG; r <= LAST_FREE_REG; r++) begin
        lines.push_back($sformatf("  li x%0d, 0x%0h", r, {$urandom(), $urandom()}));
      end
      lines.push_back("  li x31, 0");

      count = 0;
      while (count < length) begin
        bsm_block block;
        block_kind_e kind;
        kind  = pick_kind();
        block = new_block(kind);
        if (block.randomize() == 0) $fatal(1, "block randomization failed");
        block_counts[kind]++;
        lines.push_back($sformatf("  # %s", kind.name()));
        foreach (block.lines[i]) lines.push_back(block.lines[i]);
        count += block.instructions;
      end

      lines.push_back("  li x10, 0");
      lines.push_back("  ret");

      // Skip every exception, clobbering only x31
      lines.push_back("  .balign 4");
      lines.push_back($sformatf("random_trap%0d:", hart));
      lines.push_back("  csrr x31, mcause");
      lines.push_back($sformatf("  bltz x31, .Lrandom_trap_return%0d", hart));
      lines.push_back("  csrr x31, mepc");
      lines.push_back("  addi x31, x31, 4");
      lines.push_back("  csrw mepc, x31");
      lines.push_back($sformatf(".Lrandom_trap_return%0d:", hart));
      lines.push_back("  mret");
    endfunction

    function void post_randomize();
      exclude (excluded);
      lines.delete();
      foreach (block_counts[k]) block_counts[k] = 0;
      lines.push_back("# Generated random program");
      lines.push_back("  .option norelax");
      for (int h = 0; h < 2; h++) if (hart_mask[h]) build_hart(h);
    endfunction

    function void write(string path);
      int file;
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot write %s", path);
      foreach (lines[i]) $fdisplay(file, "%s", lines[i]);
      $fclose(file);
    endfunction
  endclass

endpackage
