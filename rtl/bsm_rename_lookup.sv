// Map entry copy comparison

module bsm_rename_lookup
  import bsm_pkg::*;
(
    input  logic [MAP_CODE_W-1:0] code_a_i,
    input  logic [MAP_CODE_W-1:0] code_b_i,
    output logic [    PREG_W-1:0] value_o,
    output logic                  corrected_o,
    output logic                  bad_o,
    output logic                  a_corrected_o,
    output logic                  b_corrected_o,
    output logic                  a_uncorrectable_o,
    output logic                  b_uncorrectable_o,
    output logic                  disagree_o
);

  logic [PREG_W-1:0] data_a;
  logic [PREG_W-1:0] data_b;

  bsm_secded_dec u_dec_a (
      .code_i         (code_a_i),
      .data_o         (data_a),
      .corrected_o    (a_corrected_o),
      .uncorrectable_o(a_uncorrectable_o)
  );

  bsm_secded_dec u_dec_b (
      .code_i         (code_b_i),
      .data_o         (data_b),
      .corrected_o    (b_corrected_o),
      .uncorrectable_o(b_uncorrectable_o)
  );

  // Pick the copy that decodes
  always_comb begin
    disagree_o  = 1'b0;
    bad_o       = 1'b0;
    corrected_o = 1'b0;
    value_o     = data_a;
    if (!a_uncorrectable_o && !b_uncorrectable_o) begin
      disagree_o  = data_a != data_b;
      bad_o       = disagree_o;
      corrected_o = !disagree_o && (a_corrected_o || b_corrected_o);
    end else if (!a_uncorrectable_o) begin
      corrected_o = 1'b1;
    end else if (!b_uncorrectable_o) begin
      corrected_o = 1'b1;
      value_o     = data_b;
    end else begin
      bad_o = 1'b1;
    end
  end

endmodule
