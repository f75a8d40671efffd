// APB mailbox of the device region

package bsm_apb_mailbox_pkg;

  // Device offsets
  localparam logic [11:0] DEV_APB_COMMAND = 12'h028;
  localparam logic [11:0] DEV_APB_DATA = 12'h030;
  localparam logic [11:0] DEV_APB_RESULT = 12'h038;

  // Command and result fields
  localparam int unsigned COMMAND_WRITE_BIT = 12;
  localparam int unsigned RESULT_ERROR_BIT = 32;
  localparam int unsigned RESULT_PENDING_BIT = 33;
  localparam int unsigned RESULT_COUNT_LO = 48;

  typedef struct {
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } request_t;

  logic [31:0] data_register;
  request_t requests[$];
  logic busy;
  logic [31:0] last_rdata;
  logic last_error;
  logic [15:0] completed;

  function automatic void reset();
    data_register = '0;
    requests.delete();
    busy = 1'b0;
    last_rdata = '0;
    last_error = 1'b0;
    completed = '0;
  endfunction

  // Queue one transfer with the data written last
  function automatic void command(logic [63:0] value);
    request_t request;
    request.write = value[COMMAND_WRITE_BIT];
    request.addr  = value[11:0];
    request.wdata = data_register;
    requests.push_back(request);
  endfunction

  function automatic void set_data(logic [63:0] value);
    data_register = value[31:0];
  endfunction

  function automatic logic [63:0] result();
    logic [63:0] value;
    value = '0;
    value[31:0] = last_rdata;
    value[RESULT_ERROR_BIT] = last_error;
    value[RESULT_PENDING_BIT] = busy || requests.size() != 0;
    value[RESULT_COUNT_LO+:16] = completed;
    return value;
  endfunction

  // The testbench takes the next request and reports its end
  function automatic logic next(output request_t request);
    if (requests.size() == 0) return 1'b0;
    request = requests.pop_front();
    busy = 1'b1;
    return 1'b1;
  endfunction

  function automatic void done(logic [31:0] rdata, logic error);
    last_rdata = rdata;
    last_error = error;
    completed++;
    busy = 1'b0;
  endfunction

endpackage
