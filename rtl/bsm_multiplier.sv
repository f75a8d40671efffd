// Four-stage 64 x 64 multiplier

module bsm_multiplier
  import bsm_pkg::*;
(
    input  logic            clk_i,
    input  logic            valid_ex1_i,
    input  logic            valid_ex2_i,
    input  logic            valid_ex3_i,
    input  logic [XLEN-1:0] a_ex1_i,
    input  logic [XLEN-1:0] b_ex1_i,
    input  logic            a_signed_ex1_i,
    input  logic            b_signed_ex1_i,
    input  logic            high_ex1_i,
    input  logic            word_ex1_i,
    output logic [XLEN-1:0] result_ex4_o
);

  localparam int unsigned DIGIT_W = 8;
  localparam int unsigned NUM_DIGITS = XLEN / DIGIT_W;
  localparam int unsigned NUM_PARTIALS = NUM_DIGITS * NUM_DIGITS;
  localparam int unsigned PARTIAL_W = 2 * DIGIT_W;
  localparam int unsigned PRODUCT_W = 2 * XLEN;
  localparam int unsigned WORD_W = 32;

  // Partial products, two sign corrections and the constant that completes
  // their two's complement
  localparam int unsigned NUM_TERMS = NUM_PARTIALS + 3;

  function automatic int unsigned terms_after(int unsigned terms);
    return 2 * (terms / 3) + (terms % 3);
  endfunction

  function automatic int unsigned tree_levels(int unsigned terms);
    int unsigned levels;
    levels = 0;
    while (terms > 2) begin
      terms = terms_after(terms);
      levels++;
    end
    return levels;
  endfunction

  function automatic int unsigned terms_at(int unsigned level);
    int unsigned terms;
    terms = NUM_TERMS;
    for (int unsigned step = 0; step < level; step++) terms = terms_after(terms);
    return terms;
  endfunction

  localparam int unsigned TREE_LEVELS = tree_levels(NUM_TERMS);

  // Stage registers
  logic [NUM_PARTIALS-1:0][PARTIAL_W-1:0]                partial_ex2_q;
  logic [        XLEN-1:0]                               correct_a_ex2_q;
  logic [        XLEN-1:0]                               correct_b_ex2_q;
  logic                                                  high_ex2_q;
  logic                                                  word_ex2_q;
  logic [   PRODUCT_W-1:0]                               sum_ex3_q;
  logic [   PRODUCT_W-1:0]                               carry_ex3_q;
  logic                                                  high_ex3_q;
  logic                                                  word_ex3_q;
  logic [        XLEN-1:0]                               low_ex4_q;
  logic                                                  low_carry_ex4_q;
  logic [        XLEN-1:0]                               sum_high_ex4_q;
  logic [        XLEN-1:0]                               carry_high_ex4_q;
  logic                                                  high_ex4_q;
  logic                                                  word_ex4_q;

  logic [NUM_PARTIALS-1:0][PARTIAL_W-1:0]                partial_ex1;
  logic [   NUM_TERMS-1:0][PRODUCT_W-1:0]                terms_ex2;
  logic [          XLEN:0]                               low_sum_ex3;
  // The carry out of the product's top bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          XLEN:0]                               high_sum_ex4;
  /* verilator lint_on UNUSEDSIGNAL */

  // Add with a prefix carry tree, returning the carry out on top
  function automatic logic [XLEN:0] prefix_add_carry(logic [XLEN-1:0] a, logic [XLEN-1:0] b,
                                                     logic carry_in);
    logic [XLEN-1:0] generate_bits;
    logic [XLEN-1:0] propagate_bits;
    logic [XLEN-1:0] half_sum;
    half_sum = a ^ b;
    propagate_bits = half_sum;
    generate_bits = a & b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < XLEN; span = 2 * span) begin
      for (int i = XLEN - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return {generate_bits[XLEN-1], half_sum ^ {generate_bits[XLEN-2:0], carry_in}};
  endfunction

  // Form 8 x 8 partial products
  always_comb begin
    for (int row = 0; row < NUM_DIGITS; row++) begin
      for (int col = 0; col < NUM_DIGITS; col++) begin
        partial_ex1[row*NUM_DIGITS+col] = a_ex1_i[row*DIGIT_W+:DIGIT_W] *
            b_ex1_i[col*DIGIT_W+:DIGIT_W];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_ex1_i) begin
      partial_ex2_q <= partial_ex1;
      correct_a_ex2_q <= (a_signed_ex1_i && a_ex1_i[XLEN-1]) ? b_ex1_i : '0;
      correct_b_ex2_q <= (b_signed_ex1_i && b_ex1_i[XLEN-1]) ? a_ex1_i : '0;
      high_ex2_q <= high_ex1_i;
      word_ex2_q <= word_ex1_i;
    end
  end

  // Place the terms. A signed operand's top bit weighs -2^63, so the other
  // operand times 2^64 is subtracted from the unsigned product.
  always_comb begin
    for (int term = 0; term < NUM_TERMS; term++) terms_ex2[term] = '0;
    for (int row = 0; row < NUM_DIGITS; row++) begin
      for (int col = 0; col < NUM_DIGITS; col++) begin
        terms_ex2[row*NUM_DIGITS+col] = PRODUCT_W'(partial_ex2_q[row*NUM_DIGITS+col]) <<
            ((row + col) * DIGIT_W);
      end
    end
    terms_ex2[NUM_PARTIALS]   = {~correct_a_ex2_q, {XLEN{1'b0}}};
    terms_ex2[NUM_PARTIALS+1] = {~correct_b_ex2_q, {XLEN{1'b0}}};
    terms_ex2[NUM_PARTIALS+2] = PRODUCT_W'(2) << XLEN;
  end

  // Reduce the terms to two with carry-save adders, one signal per level
  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_level
    localparam int unsigned IN_TERMS = terms_at(level);
    localparam int unsigned GROUPS = IN_TERMS / 3;
    localparam int unsigned OUT_TERMS = terms_after(IN_TERMS);
    logic [IN_TERMS-1:0][PRODUCT_W-1:0] in_terms;
    logic [OUT_TERMS-1:0][PRODUCT_W-1:0] out_terms;
    if (level == 0) begin : g_first
      assign in_terms = terms_ex2[IN_TERMS-1:0];
    end else begin : g_next
      assign in_terms = g_level[level-1].out_terms;
    end
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [PRODUCT_W-1:0] x;
      logic [PRODUCT_W-1:0] y;
      logic [PRODUCT_W-1:0] z;
      assign x = in_terms[3*group];
      assign y = in_terms[3*group+1];
      assign z = in_terms[3*group+2];
      assign out_terms[2*group] = x ^ y ^ z;
      assign out_terms[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    for (genvar rest = 0; rest < IN_TERMS - 3 * GROUPS; rest++) begin : g_rest
      assign out_terms[2*GROUPS+rest] = in_terms[3*GROUPS+rest];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_ex2_i) begin
      sum_ex3_q   <= g_level[TREE_LEVELS-1].out_terms[0];
      carry_ex3_q <= g_level[TREE_LEVELS-1].out_terms[1];
      high_ex3_q  <= high_ex2_q;
      word_ex3_q  <= word_ex2_q;
    end
  end

  // Add the low half
  assign low_sum_ex3 = prefix_add_carry(sum_ex3_q[XLEN-1:0], carry_ex3_q[XLEN-1:0], 1'b0);

  always_ff @(posedge clk_i) begin
    if (valid_ex3_i) begin
      low_ex4_q <= low_sum_ex3[XLEN-1:0];
      low_carry_ex4_q <= low_sum_ex3[XLEN];
      sum_high_ex4_q <= sum_ex3_q[PRODUCT_W-1:XLEN];
      carry_high_ex4_q <= carry_ex3_q[PRODUCT_W-1:XLEN];
      high_ex4_q <= high_ex3_q;
      word_ex4_q <= word_ex3_q;
    end
  end

  // Add the high half and select the result
  assign high_sum_ex4 = prefix_add_carry(sum_high_ex4_q, carry_high_ex4_q, low_carry_ex4_q);

  always_comb begin
    if (high_ex4_q) result_ex4_o = high_sum_ex4[XLEN-1:0];
    else if (word_ex4_q)
      result_ex4_o = {{(XLEN - WORD_W) {low_ex4_q[WORD_W-1]}}, low_ex4_q[WORD_W-1:0]};
    else result_ex4_o = low_ex4_q;
  end

endmodule
