rtl/bf_pkg.sv
rtl/bf_acl_pkg.sv
rtl/bf_secded_enc.sv
rtl/bf_secded_dec.sv
rtl/bf_ram_sp.sv
rtl/bf_key.sv
rtl/bf_key_chk.sv
rtl/bf_acl_tuple.sv
rtl/bf_row_scrub.sv
rtl/bf_acl_group.sv
rtl/bf_acl_reduce.sv
rtl/bf_acl_stage.sv
rtl/bf_acl.sv
rtl/bf_acl_chk.sv
rtl/bf_row_scrub_chk.sv
rtl/bf_build_cuckoo.sv
rtl/bf_build_cuckoo_chk.sv
rtl/bf_build_acl_rows.sv
rtl/bf_build_acl.sv
rtl/bf_build_acl_rows_chk.sv
rtl/bf_build_acl_chk.sv
