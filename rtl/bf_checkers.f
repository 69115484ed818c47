rtl/bf_acl_chk.sv
rtl/bf_build_acl_chk.sv
rtl/bf_build_acl_rows_chk.sv
rtl/bf_build_replay_chk.sv
rtl/bf_build_chk.sv
rtl/bf_build_cuckoo_chk.sv
rtl/bf_build_tree_chk.sv
rtl/bf_build_tree_fresh_chk.sv
rtl/bf_build_tree_path_chk.sv
rtl/bf_build_tree_shift_chk.sv
rtl/bf_build_tree_slot_chk.sv
rtl/bf_build_tree_wq_chk.sv
rtl/bf_csr_chk.sv
rtl/bf_csr_frame_chk.sv
rtl/bf_fifo_chk.sv
rtl/bf_host_chk.sv
rtl/bf_key_chk.sv
rtl/bf_mem_chk.sv
rtl/bf_mem_pool_chk.sv
rtl/bf_nh_chk.sv
rtl/bf_row_scrub_chk.sv
rtl/bf_sort_array_chk.sv
rtl/bf_sort_chk.sv
rtl/bf_tpc_chk.sv
rtl/bf_tpc_link_chk.sv
rtl/bf_tree_chk.sv
