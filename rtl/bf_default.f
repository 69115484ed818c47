rtl/bf_pkg.sv
rtl/bf_build_tree_pkg.sv
rtl/bf_acl_pkg.sv
rtl/bf_rst_sync.sv
rtl/bf_secded_enc.sv
rtl/bf_secded_dec.sv
rtl/bf_ram_sp.sv
rtl/bf_mem_array_pkg.sv
rtl/bf_mem_array.sv
rtl/bf_fifo.sv
rtl/bf_row_scrub.sv
rtl/bf_key.sv
rtl/bf_acl_tuple.sv
rtl/bf_acl_group.sv
rtl/bf_acl_reduce.sv
rtl/bf_acl_stage.sv
rtl/bf_acl.sv
rtl/bf_tree_level.sv
rtl/bf_tree.sv
rtl/bf_mem_pool.sv
rtl/bf_mem.sv
rtl/bf_nh.sv
rtl/bf_host_hash.sv
rtl/bf_host_table.sv
rtl/bf_host_errors.sv
rtl/bf_host.sv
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
rtl/bf_build_tree_wq_level.sv
rtl/bf_build_tree_wq.sv
rtl/bf_build_tree_path.sv
rtl/bf_build_tree_slot.sv
rtl/bf_build_tree_tri.sv
rtl/bf_build_tree_split.sv
rtl/bf_build_tree_shift_select.sv
rtl/bf_build_tree_shift_rotate.sv
rtl/bf_build_tree_shift.sv
rtl/bf_build_tree_merge.sv
rtl/bf_build_tree_sep.sv
rtl/bf_build_tree_join.sv
rtl/bf_build_tree_fresh.sv
rtl/bf_build_tree_seq.sv
rtl/bf_build_tree_glue.sv
rtl/bf_build_tree.sv
rtl/bf_tpc_link.sv
rtl/bf_tpc_part.sv
rtl/bf_tpc_coord.sv
rtl/bf_tpc.sv
rtl/bf_crc32.sv
rtl/bf_csr_frame.sv
rtl/bf_csr.sv
rtl/bf_scrub_passes.sv
rtl/bf_top_glue.sv
rtl/bf_top.sv
