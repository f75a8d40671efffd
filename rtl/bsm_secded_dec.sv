// SECDED decoder

module bsm_secded_dec
  import bsm_pkg::*;
#(
    parameter int unsigned DATA_W = PREG_W,
    parameter int unsigned CODE_W = DATA_W + $clog2(DATA_W + $clog2(DATA_W) + 2) + 1
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  localparam int unsigned HAMMING_R = CODE_W - DATA_W - 1;
  localparam int unsigned HAMMING_N = CODE_W - 1;

  logic [HAMMING_R-1:0] syndrome;
  logic                 overall;
  logic [  HAMMING_N:1] fixed;

  always_comb begin
    int unsigned data_bit;

    // Compute syndrome and overall parity
    syndrome = '0;
    for (int unsigned r = 0; r < HAMMING_R; r++) begin
      for (int unsigned pos = 1; pos <= HAMMING_N; pos++) begin
        if ((pos & (1 << r)) != 0) syndrome[r] ^= code_i[pos];
      end
    end
    overall = ^code_i;

    // Flip the single bit in error
    fixed = code_i[HAMMING_N:1];
    corrected_o = 1'b0;
    uncorrectable_o = 1'b0;
    if (overall) begin
      corrected_o = 1'b1;
      if (syndrome != '0) begin
        if (int'(syndrome) > HAMMING_N) begin
          corrected_o = 1'b0;
          uncorrectable_o = 1'b1;
        end
        for (int unsigned pos = 1; pos <= HAMMING_N; pos++) begin
          if (int'(syndrome) == pos) fixed[pos] = ~fixed[pos];
        end
      end
    end else if (syndrome != '0) begin
      uncorrectable_o = 1'b1;
    end

    // Extract data
    data_o   = '0;
    data_bit = 0;
    for (int unsigned pos = 1; pos <= HAMMING_N; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        data_o[data_bit] = fixed[pos];
        data_bit++;
      end
    end
  end

endmodule
