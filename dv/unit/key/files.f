rtl/bf_pkg.sv
rtl/bf_key.sv
rtl/bf_key_chk.sv
