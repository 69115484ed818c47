rtl/bf_pkg.sv
rtl/bf_secded_enc.sv
rtl/bf_secded_dec.sv
rtl/bf_ram_sp.sv
rtl/bf_mem_array_pkg.sv
rtl/bf_mem_array.sv
rtl/bf_host_hash.sv
rtl/bf_row_scrub.sv
rtl/bf_host_table.sv
rtl/bf_host_errors.sv
rtl/bf_host.sv
rtl/bf_host_chk.sv
rtl/bf_row_scrub_chk.sv
