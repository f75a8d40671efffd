// Rename types and error syndromes

package bsm_rename_pkg;

  import bsm_pkg::*;

  localparam int unsigned FL_PTR_W = PREG_W + 1;
  localparam int unsigned SLOT_W = 2;

  // Map lookups of one micro-op
  localparam int unsigned NUM_LOOKUPS = 3;
  localparam int unsigned LOOKUP_RS1 = 0;
  localparam int unsigned LOOKUP_RS2 = 1;
  localparam int unsigned LOOKUP_RD = 2;
  localparam int unsigned LOOKUP_W = 2;
  localparam int unsigned LOOKUP_FLAGS_W = 5;

  // Map error syndrome fields, the lookup flags in bsm_rename_lookup's order
  localparam int unsigned SYN_AREG = 0;
  localparam int unsigned SYN_FLAGS = 5;
  localparam int unsigned SYN_DOUBLE_MAP = 10;
  localparam int unsigned SYN_SLOT = 11;
  localparam int unsigned SYN_LOOKUP = 13;
  localparam logic [LOOKUP_W-1:0] SYN_LOOKUP_SCRUB = 2'd3;

  // Free-list error syndrome fields
  localparam int unsigned SYN_PREG = 0;
  localparam int unsigned SYN_ENTRY_PARITY = 7;
  localparam int unsigned SYN_PTR_PARITY = 8;
  localparam int unsigned SYN_ALLOC = 9;
  localparam int unsigned SYN_AT_FREE = 10;

  typedef logic [MAP_CODE_W-1:0] code_t;
  typedef code_t [RENAMED_AREGS:1] map_t;
  typedef logic [FL_PTR_W:0] fl_ptr_t;
  typedef logic [LOOKUP_FLAGS_W-1:0] lookup_flags_t;

  // Micro-op held from rename 1 to rename 2
  typedef struct packed {
    uop_t                               uop;
    logic                               writes;
    logic [PREG_W-1:0]                  prd;
    logic [NUM_LOOKUPS-1:0]             map_read;
    logic [NUM_LOOKUPS-1:0][PREG_W-1:0] fwd_value;
    code_t [NUM_LOOKUPS-1:0]            code_a;
    code_t [NUM_LOOKUPS-1:0]            code_b;
    logic                               ckpt_valid;
    logic [CKPT_ID_W-1:0]               ckpt_id;
    br_mask_t                           br_mask;
    fl_ptr_t                            ckpt_ptr;
    logic                               entry_err;
    logic                               ptr_err;
    logic                               alloc_err;
  } rn2_slot_t;

  // Select one map entry without reading past either end of the map
  function automatic code_t map_entry(map_t map, logic [AREG_W-1:0] areg);
    code_t code;
    code = '0;
    for (int a = 1; a <= RENAMED_AREGS; a++) begin
      if (areg == AREG_W'(a)) code = map[a];
    end
    return code;
  endfunction

endpackage
