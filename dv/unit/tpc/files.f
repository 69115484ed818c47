rtl/bf_pkg.sv
rtl/bf_tpc_link.sv
rtl/bf_tpc_part.sv
rtl/bf_tpc_coord.sv
rtl/bf_tpc.sv
rtl/bf_tpc_chk.sv
rtl/bf_tpc_link_chk.sv
