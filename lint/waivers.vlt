`verilator_config

// the package holds constants for every build and for software, so each build leaves some unread
lint_off -rule UNUSEDPARAM -file "*/bf_pkg.sv"

// the registered request and the port-range match vectors feed the host tables and the acl stage, which the minimal build leaves out
lint_off -rule UNUSEDSIGNAL -file "*/bf_top.sv" -match "*key_req_c1*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_top.sv" -match "*key_acl_*_match_c2*"

// the route engine's functions take whole node words and read only the fields each step needs
lint_off -rule UNUSEDSIGNAL -file "*/bf_build_tree_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build_tree_merge.sv" -match "*'right'*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build_tree_tri.sv" -match "*'right'*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build_tree_sep.sv" -match "*'leaf'*"

// level 0 has no pool, so the checker never reads bit 0 of the per-level vectors
lint_off -rule UNUSEDSIGNAL -file "*/bf_build_tree_chk.sv" -match "*[0]*"

// the checker's record of allocated nodes is an associative array, which the simulator writes only by blocking assignment
lint_off -rule BLKSEQ -file "*/bf_build_tree_chk.sv"

// level 0 has no pool, so no allocation of it is retired and no root slot return is looked up
lint_off -rule UNUSEDSIGNAL -file "*/bf_build_tree.sv" -match "*'retired_alloc*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build_tree.sv" -match "*'path_seq_ret_take'*"

// the bound checkers disable their assertions with the synchronized reset, which lint takes for a synchronous use
lint_off -rule SYNCASYNCNET -file "*/bf_rst_sync.sv" -match "*stage_q*"

// in the build without the acl stage the builder's acl outputs are tied off and its acl inputs unread
lint_off -rule UNUSEDSIGNAL -file "*/bf_top.sv" -match "*build_acl_reg_write*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_top.sv" -match "*build_acl_access*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build.sv" -match "*key_build_overlap_*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build.sv" -match "*acl_build_tuples*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build.sv" -match "*parse_acl_*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build.sv" -match "*acl_build_access_done*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_build.sv" -match "*acl_build_return*"
