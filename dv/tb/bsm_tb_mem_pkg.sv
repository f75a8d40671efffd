// Testbench memory store

package bsm_tb_mem_pkg;

  // Memory map
  localparam logic [63:0] RAM_BASE = 64'h0000_0000_8000_0000;
  localparam logic [63:0] RAM_LAST = 64'h0000_0000_80ff_ffff;
  localparam logic [63:0] DEVICE_BASE = 64'h0000_0000_1000_0000;
  localparam logic [63:0] DEVICE_LAST = 64'h0000_0000_1000_0fff;
  localparam logic [63:0] ERROR_BASE = 64'h0000_0000_2000_0000;
  localparam logic [63:0] ERROR_LAST = 64'h0000_0000_2000_0fff;

  // Device registers, offsets in the device region
  localparam logic [11:0] DEV_EXIT0 = 12'h000;
  localparam logic [11:0] DEV_EXIT1 = 12'h008;
  localparam logic [11:0] DEV_COUNTER = 12'h010;
  localparam logic [11:0] DEV_IRQ = 12'h018;
  localparam logic [11:0] DEV_MARK = 12'h020;
  localparam logic [11:0] DEV_WINDOW = 12'h040;
  localparam logic [11:0] DEV_MASTER_ADDR = 12'h048;
  localparam logic [11:0] DEV_MASTER_DATA = 12'h050;
  localparam logic [11:0] DEV_MASTER_DELAY = 12'h058;

  // Doublewords keyed by address bits 63:3, zero where never written
  logic [63:0] dwords[logic [63:0]];

  function automatic logic is_ram(logic [63:0] addr);
    return addr >= RAM_BASE && addr <= RAM_LAST;
  endfunction

  function automatic logic is_device(logic [63:0] addr);
    return addr >= DEVICE_BASE && addr <= DEVICE_LAST;
  endfunction

  function automatic logic [63:0] read_dword(logic [63:0] addr);
    logic [63:0] key;
    key = addr >> 3;
    if (dwords.exists(key)) return dwords[key];
    return '0;
  endfunction

  function automatic void write_dword(logic [63:0] addr, logic [63:0] data, logic [7:0] strb);
    logic [63:0] merged;
    merged = read_dword(addr);
    for (int i = 0; i < 8; i++) begin
      if (strb[i]) merged[8*i+:8] = data[8*i+:8];
    end
    dwords[addr>>3] = merged;
  endfunction

  function automatic void write_byte(logic [63:0] addr, logic [7:0] data);
    write_dword(addr, {8{data}}, 8'(1 << addr[2:0]));
  endfunction

  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - "0";
    if (character >= "a" && character <= "f") return int'(character) - "a" + 10;
    if (character >= "A" && character <= "F") return int'(character) - "A" + 10;
    return -1;
  endfunction

  // Read an image in the byte-wide hex format of objcopy -O verilog and
  // return the number of bytes loaded, or -1 if the file cannot be opened
  function automatic int load_image(string path);
    int file;
    string line;
    logic [63:0] addr;
    logic [63:0] value;
    int digits;
    int loaded;
    int digit;
    logic address_token;

    file = $fopen(path, "r");
    if (file == 0) return -1;
    dwords.delete();
    addr   = '0;
    loaded = 0;

    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) break;
      digits = 0;
      value = '0;
      address_token = 1'b0;

      // Scan tokens, an address token starts with @
      for (int i = 0; i <= line.len(); i++) begin
        byte character;
        character = (i < line.len()) ? line[i] : " ";
        digit = hex_digit(character);
        if (character == "@") begin
          address_token = 1'b1;
        end else if (digit >= 0) begin
          value = (value << 4) | 64'(digit);
          digits++;
        end else begin
          if (digits > 0) begin
            if (address_token) begin
              addr = value;
            end else begin
              write_byte(addr, value[7:0]);
              addr++;
              loaded++;
            end
          end
          digits = 0;
          value = '0;
          address_token = 1'b0;
        end
      end
    end

    $fclose(file);
    return loaded;
  endfunction

endpackage
