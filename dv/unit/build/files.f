rtl/bf_pkg.sv
rtl/bf_acl_pkg.sv
rtl/bf_ram_sp.sv
rtl/bf_fifo.sv
rtl/bf_sort_array.sv
rtl/bf_sort.sv
rtl/bf_build_parse.sv
rtl/bf_build_replay.sv
rtl/bf_build_cuckoo.sv
rtl/bf_build_acl_rows.sv
rtl/bf_build_acl.sv
rtl/bf_build_host_log.sv
rtl/bf_build_host.sv
rtl/bf_build.sv
rtl/bf_sort_array_chk.sv
rtl/bf_sort_chk.sv
rtl/bf_build_chk.sv
rtl/bf_build_acl_chk.sv
rtl/bf_build_acl_rows_chk.sv
rtl/bf_build_cuckoo_chk.sv
rtl/bf_build_replay_chk.sv
