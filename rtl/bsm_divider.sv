// Radix-2 iterative divider

module bsm_divider
  import bsm_pkg::*;
#(
    parameter int unsigned COUNT_W = 7
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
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
  localparam logic [COUNT_W-1:0] STEPS_DOUBLE = COUNT_W'(XLEN);
  localparam logic [COUNT_W-1:0] STEPS_WORD = COUNT_W'(WORD_W);

  logic               busy_q;
  logic [COUNT_W-1:0] count_q;
  logic [   XLEN-1:0] remainder_q;
  logic [   XLEN-1:0] quotient_q;
  logic [   XLEN-1:0] divisor_q;
  logic               negate_quotient_q;
  logic               negate_remainder_q;
  logic               want_remainder_q;
  logic               word_q;

  logic [   XLEN-1:0] dividend_ext;
  logic [   XLEN-1:0] divisor_ext;
  logic               dividend_negative;
  logic               divisor_negative;
  logic [   XLEN-1:0] dividend_magnitude;
  logic [   XLEN-1:0] divisor_magnitude;
  logic [     XLEN:0] shifted;
  logic [   XLEN+1:0] difference;
  logic               quotient_bit;

  // Extend word operands and take magnitudes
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
    dividend_negative  = signed_i && dividend_ext[XLEN-1];
    divisor_negative   = signed_i && divisor_ext[XLEN-1];
    dividend_magnitude = dividend_negative ? -dividend_ext : dividend_ext;
    divisor_magnitude  = divisor_negative ? -divisor_ext : divisor_ext;
  end

  // Shift in one dividend bit and subtract where the divisor fits
  assign shifted = {remainder_q, quotient_q[XLEN-1]};
  assign difference = {1'b0, shifted} - {2'b00, divisor_q};
  assign quotient_bit = !difference[XLEN+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (abort_i) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      count_q <= word_i ? STEPS_WORD : STEPS_DOUBLE;
    end else if (busy_q && count_q == '0) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Word dividends start in the upper half, so that 32 steps consume them.
  // A division by zero needs no special case, because its quotient magnitude
  // comes out all ones. Only the quotient sign is kept positive.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      remainder_q <= '0;
      quotient_q <= word_i ? dividend_magnitude << WORD_W : dividend_magnitude;
      divisor_q <= divisor_magnitude;
      negate_quotient_q <= (dividend_negative ^ divisor_negative) && divisor_ext != '0;
      negate_remainder_q <= dividend_negative;
      want_remainder_q <= remainder_i;
      word_q <= word_i;
    end else if (busy_q && count_q != '0) begin
      remainder_q <= quotient_bit ? difference[XLEN-1:0] : shifted[XLEN-1:0];
      quotient_q  <= {quotient_q[XLEN-2:0], quotient_bit};
    end
  end

  // Fix signs in the final cycle
  always_comb begin
    logic [XLEN-1:0] value;
    if (want_remainder_q) value = negate_remainder_q ? -remainder_q : remainder_q;
    else value = negate_quotient_q ? -quotient_q : quotient_q;
    result_o = word_q ? {{(XLEN - WORD_W) {value[WORD_W-1]}}, value[WORD_W-1:0]} : value;
  end

  assign busy_o  = busy_q;
  assign count_o = count_q;
  assign done_o  = busy_q && count_q == '0;

endmodule
