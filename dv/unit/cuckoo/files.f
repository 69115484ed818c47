rtl/bf_pkg.sv
rtl/bf_build_cuckoo.sv
rtl/bf_build_cuckoo_chk.sv
