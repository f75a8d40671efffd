// SECDED encoder

module bsm_secded_enc
  import bsm_pkg::*;
#(
    parameter int unsigned DATA_W = PREG_W,
    parameter int unsigned CODE_W = DATA_W + $clog2(DATA_W + $clog2(DATA_W) + 2) + 1
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  localparam int unsigned HAMMING_R = CODE_W - DATA_W - 1;
  localparam int unsigned HAMMING_N = CODE_W - 1;

  logic [HAMMING_N:1] hamming;

  always_comb begin
    int unsigned data_bit;
    hamming  = '0;
    data_bit = 0;

    // Place data bits at the positions that are not powers of two
    for (int unsigned pos = 1; pos <= HAMMING_N; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        hamming[pos] = data_i[data_bit];
        data_bit++;
      end
    end

    // Fill check bits
    for (int unsigned r = 0; r < HAMMING_R; r++) begin
      for (int unsigned pos = 1; pos <= HAMMING_N; pos++) begin
        if ((pos & (1 << r)) != 0 && pos != (1 << r)) begin
          hamming[1<<r] ^= hamming[pos];
        end
      end
    end
  end

  // Overall parity sits in bit 0
  assign code_o = {hamming, ^hamming};

endmodule
