rtl/bf_pkg.sv
rtl/bf_secded_enc.sv
rtl/bf_secded_dec.sv
