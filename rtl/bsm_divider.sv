// Radix-2 iterative divider

module bsm_divider
  import bsm_pkg::*;
#(
    parameter int unsigned COUNT_W = 7
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               operands_valid_i,
    input  logic               signed_i,
    input  logic               word_i,
    input  logic               remainder_i,
    input  logic [   XLEN-1:0] a_i,
    input  logic [   XLEN-1:0] b_i,
    input  logic               abort_i,
    output logic               busy_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               done_o,
    output logic [   XLEN-1:0] result_o
);

  localparam int unsigned WORD_W = 32;

  // The set-up cycle does the first step, so the count starts one short
  localparam logic [COUNT_W-1:0] STEPS_DOUBLE = COUNT_W'(XLEN - 1);
  localparam logic [COUNT_W-1:0] STEPS_WORD = COUNT_W'(WORD_W - 1);

  // Control
  logic               busy_q;
  logic               setup_q;
  logic               done_q;
  logic [COUNT_W-1:0] count_q;

  // Operands as issued
  logic [   XLEN-1:0] dividend_q;
  logic [   XLEN-1:0] divisor_raw_q;
  logic               dividend_negative_q;
  logic               divisor_negative_q;
  logic               divisor_zero_q;
  logic               divisor_one_q;
  logic               negate_result_q;
  logic               want_remainder_q;
  logic               word_q;

  // Iteration, with each result less one kept beside it
  logic [   XLEN-1:0] remainder_q;
  logic [   XLEN-1:0] remainder_less_taken_q;
  logic [   XLEN-1:0] remainder_less_kept_q;
  logic [   XLEN-1:0] quotient_q;
  logic [   XLEN-2:0] quotient_less_q;
  logic [   XLEN-1:0] divisor_q;

  logic [   XLEN-1:0] dividend_ext;
  logic [   XLEN-1:0] divisor_ext;
  logic               dividend_negative;
  logic               divisor_negative;
  logic [   XLEN-1:0] dividend_magnitude;
  logic [   XLEN-1:0] divisor_magnitude;
  logic [   XLEN-1:0] dividend_start;
  logic               first_bit;
  logic [     XLEN:0] shifted;
  logic [     XLEN:0] difference;
  logic [   XLEN-1:0] difference_less;
  logic [   XLEN-1:0] shifted_less;
  logic [   XLEN-1:0] remainder_less;
  logic [   XLEN-1:0] quotient_less;
  logic               quotient_bit;
  logic               stepping;

  // Add the inverse of b with a prefix carry tree, giving a - b with a carry
  // in and a - b - 1 without. The carry out (no borrow) is on top.
  function automatic logic [XLEN:0] prefix_subtract(logic [XLEN-1:0] a, logic [XLEN-1:0] b,
                                                    logic carry_in);
    logic [XLEN-1:0] generate_bits;
    logic [XLEN-1:0] propagate_bits;
    logic [XLEN-1:0] half_sum;
    half_sum = a ^ ~b;
    propagate_bits = half_sum;
    generate_bits = a & ~b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < XLEN; span = 2 * span) begin
      for (int i = XLEN - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return {generate_bits[XLEN-1], half_sum ^ {generate_bits[XLEN-2:0], carry_in}};
  endfunction

  // Negate when asked, as an inversion and a prefix increment
  function automatic logic [XLEN-1:0] negate_if(logic [XLEN-1:0] value, logic negate);
    logic [XLEN-1:0] inverted;
    logic [XLEN-1:0] all_ones;
    inverted = value ^ {XLEN{negate}};
    all_ones = inverted;
    for (int span = 1; span < XLEN; span = 2 * span) begin
      for (int i = XLEN - 1; i >= span; i--) all_ones[i] = all_ones[i] & all_ones[i-span];
    end
    return inverted ^ ({all_ones[XLEN-2:0], 1'b1} & {XLEN{negate}});
  endfunction

  // Extend word operands
  always_comb begin
    if (word_i) begin
      dividend_ext = signed_i ? {{(XLEN - WORD_W) {a_i[WORD_W-1]}}, a_i[WORD_W-1:0]} :
          {{(XLEN - WORD_W) {1'b0}}, a_i[WORD_W-1:0]};
      divisor_ext = signed_i ? {{(XLEN - WORD_W) {b_i[WORD_W-1]}}, b_i[WORD_W-1:0]} :
          {{(XLEN - WORD_W) {1'b0}}, b_i[WORD_W-1:0]};
    end else begin
      dividend_ext = a_i;
      divisor_ext  = b_i;
    end
    dividend_negative = signed_i && dividend_ext[XLEN-1];
    divisor_negative  = signed_i && divisor_ext[XLEN-1];
  end

  // Control and step count
  assign stepping = busy_q && !setup_q && count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      setup_q <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (abort_i) begin
      busy_q  <= 1'b0;
      setup_q <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      setup_q <= 1'b1;
      done_q  <= 1'b0;
      count_q <= word_i ? STEPS_WORD : STEPS_DOUBLE;
    end else if (setup_q) begin
      setup_q <= 1'b0;
    end else if (done_q) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (stepping) begin
      done_q  <= count_q == COUNT_W'(1);
      count_q <= count_q - 1'b1;
    end
  end

  // Keep the operands as issued, so that their negation gets a cycle of its own.
  // They load without the kill of start_i, which keeps the flush broadcast off
  // their enables. A division by zero needs no special case, because its
  // quotient magnitude comes out all ones. Only the quotient sign is kept positive.
  always_ff @(posedge clk_i) begin
    if (operands_valid_i && !busy_q) begin
      dividend_q <= dividend_ext;
      divisor_raw_q <= divisor_ext;
      dividend_negative_q <= dividend_negative;
      divisor_negative_q <= divisor_negative;
      divisor_zero_q <= divisor_ext == '0;
      divisor_one_q <= divisor_ext == XLEN'(1) || (divisor_negative && divisor_ext == '1);
      negate_result_q <= remainder_i ? dividend_negative :
          (dividend_negative ^ divisor_negative) && divisor_ext != '0;
      want_remainder_q <= remainder_i;
      word_q <= word_i;
    end
  end

  // Take magnitudes, word dividends in the upper half so that 32 steps consume them
  assign dividend_magnitude = negate_if(dividend_q, dividend_negative_q);
  assign divisor_magnitude = negate_if(divisor_raw_q, divisor_negative_q);
  assign dividend_start = word_q ? dividend_magnitude << WORD_W : dividend_magnitude;

  // Do the first step in the set-up cycle. The partial remainder is the top
  // dividend bit alone, so the divisor fits only when it is zero or one.
  assign first_bit = divisor_zero_q || (divisor_one_q && dividend_start[XLEN-1]);

  // Shift in one dividend bit and subtract where the divisor fits. A partial
  // remainder with its top bit set always holds the divisor.
  assign shifted = {remainder_q, quotient_q[XLEN-1]};
  assign difference = prefix_subtract(shifted[XLEN-1:0], divisor_q, 1'b1);
  assign quotient_bit = shifted[XLEN] || difference[XLEN];

  // Track the remainder less one with a second adder, and the quotient less
  // one by conversion on the fly, so that a negative result is the inverse of
  // registers and needs no adder in the final cycle. The bits of the quotient
  // less one above the steps taken are not valid until the last step.
  //
  // Keep the quotient bit off these registers, because its fanout would add
  // to the step. Both remainder candidates are held and the quotient less one
  // lags a step, and the last quotient bit (quotient_q[0]) picks among them.
  assign difference_less = XLEN'(prefix_subtract(shifted[XLEN-1:0], divisor_q, 1'b0));
  assign remainder_less = quotient_q[0] ? remainder_less_taken_q : remainder_less_kept_q;
  assign quotient_less = quotient_q[0] ? {quotient_q[XLEN-1:1], 1'b0} :
      {quotient_less_q[XLEN-2:0], 1'b1};
  assign shifted_less = quotient_q[XLEN-1] ? {remainder_q[XLEN-2:0], 1'b0} :
      {remainder_less[XLEN-2:0], 1'b1};

  always_ff @(posedge clk_i) begin
    if (setup_q) begin
      remainder_q            <= XLEN'(dividend_start[XLEN-1] && !divisor_one_q);
      remainder_less_taken_q <= (dividend_start[XLEN-1] && !divisor_one_q) ? '0 : '1;
      remainder_less_kept_q  <= (dividend_start[XLEN-1] && !divisor_one_q) ? '0 : '1;
      quotient_q             <= {dividend_start[XLEN-2:0], first_bit};
      quotient_less_q        <= '1;
      divisor_q              <= divisor_magnitude;
    end else if (stepping) begin
      remainder_q            <= quotient_bit ? difference[XLEN-1:0] : shifted[XLEN-1:0];
      remainder_less_taken_q <= difference_less;
      remainder_less_kept_q  <= shifted_less;
      quotient_q             <= {quotient_q[XLEN-2:0], quotient_bit};
      quotient_less_q        <= quotient_less[XLEN-2:0];
    end
  end

  // Pick the result and its sign
  always_comb begin
    logic [XLEN-1:0] value;
    case ({
      want_remainder_q, negate_result_q
    })
      2'b00:   value = quotient_q;
      2'b01:   value = ~quotient_less;
      2'b10:   value = remainder_q;
      default: value = ~remainder_less;
    endcase
    result_o = word_q ? {{(XLEN - WORD_W) {value[WORD_W-1]}}, value[WORD_W-1:0]} : value;
  end

  assign busy_o  = busy_q;
  assign count_o = count_q;
  assign done_o  = done_q;

endmodule
