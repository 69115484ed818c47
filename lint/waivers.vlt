`verilator_config

// the package holds constants for every build and for software, so each build leaves some unread
lint_off -rule UNUSEDPARAM -file "*/bf_pkg.sv"

// the registered request and the port-range match vectors feed the host tables and the acl stage, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*/bf_top.sv" -match "*key_req_c1*"
lint_off -rule UNUSEDSIGNAL -file "*/bf_top.sv" -match "*key_acl_*_match_c2*"
