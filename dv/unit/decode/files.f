rtl/bsm_pkg.sv
rtl/bsm_decode.sv
dv/unit/decode/tb_decode.sv
