module bf_build_tree_key_quiet (
  input logic quiet
);

  always_comb assume (quiet);

endmodule

// Idle states are given by their encodings, because the enum names cannot be reached from here. The
// sanity variant lets the path's walk start, which must show a difference.
`ifdef KEY_STARTED
bind bf_build_tree_path bf_build_tree_key_quiet u_quiet (
  .quiet(walk_state_q == 3'd0)
);
`else
bind bf_build_tree_path bf_build_tree_key_quiet u_quiet (
  .quiet((walk_state_q == 3'd0) && !seq_path_walk_start)
);
`endif

bind bf_build_tree_slot bf_build_tree_key_quiet u_quiet (
  .quiet((state_q == 3'd0) && !seq_slot_start && !seq_slot_remove_start)
);

bind bf_build_tree_sep bf_build_tree_key_quiet u_quiet (
  .quiet((state_q == 4'd0) && !seq_sep_start)
);

bind bf_build_tree_split bf_build_tree_key_quiet u_quiet (
  .quiet((state_q == 5'd0) && !seq_split_start)
);
