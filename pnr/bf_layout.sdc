# times in ps, the unit of the ASAP7 libraries
set period 1739

create_clock -name clk -period $period [get_ports clk]

# Port budgets are measured from the clock at the neighbouring registers, which share the clock
# tree, so they go on a virtual clock of the same period. Units with pnr/cts_repair.tcl move them
# onto register clock pins after the tree is built.
create_clock -name clk_io -period $period

# port budgets
# A unit's port leaves 30% of the cycle to the logic beyond it, as in synthesis. A port that the
# whole block joins straight to a register of another unit leaves only 10%, the clock to output
# or the setup time and the wire across the block. rst_n comes from the reset synchronizer.
# The ACL stage is laid out as its top, a tuple group and a tuple, and bf_acl joins the inputs
# named for them straight to a register of the neighbouring unit.
# The route engine is laid out part by part, and bf_build_tree joins some inputs of a part straight
# to a register of another part or to its own op register (op_q), so those take 10% as well. The
# path cache's leaf view, leaf level and routes under each level's index are selects behind its
# registers, so its views are named one by one and those stay at 30%.
set far_share 0.30
set registered_share 0.10

set registered_inputs {
  bf_key {build_key_overlap_index*}
  bf_tree {key_tree_token_c1* mem_tree_word* mem_tree_uncorrectable*}
  bf_host {key_host_token_c1* key_host_req_c1*}
  bf_nh {tree_nh_result_c25* host_nh_result_c25* acl_nh_result_c25*}
  bf_tpc {csr_tpc_* build_tpc_batch* build_tpc_reason* frame_tpc_rx*}
  bf_mem {build_mem_batch_begin build_mem_retire build_mem_retire_commit csr_mem_scrub_enable}
  bf_build {tpc_build_epoch}
  bf_acl_stage {key_tree_token_c1* key_req_c1* key_acl_src_match_c2* key_acl_dst_match_c2* csr_acl_scrub_enable
    group_*}
  bf_acl_group {valid_c4 possible_c4* hash_c4* raw_c5* epoch_c5 labels_c5* tuples* scrub_code_q*
    read_c6* addr_c6* hit_c7* half_c7*}
  bf_acl_tuple {ram_write* ram_wdata* lookup_c6 epoch_c6 slot_read_c6*}
  bf_build_tree_path {seq_path_vrf* seq_path_family join_path_touched seq_path_ret_fresh*}
  bf_build_tree_slot {seq_slot_remove seq_slot_family seq_slot_low* seq_slot_high* seq_slot_result*
    seq_slot_cover* path_units_height* path_slot_*}
  bf_build_tree_sep {seq_sep_family path_units_ret_valid* path_units_ret_addr* path_units_ret_edge_*
    path_units_height* path_units_idx*}
  bf_build_tree_split {seq_split_family path_units_height* path_split_* seq_units_ret_fresh*
    shift_units_sibling* shift_units_right shift_units_separator* shift_units_path_span_result*}
  bf_build_tree_shift {seq_shift_family split_shift_level* split_shift_over* join_shift_level*
    path_shift_node* path_shift_addr* path_shift_lo* path_shift_hi* path_shift_parent*
    path_shift_ret_* seq_units_ret_fresh*}
  bf_build_tree_join {seq_join_family path_units_height* path_join_root_* path_join_count*
    path_join_child* shift_units_sibling* shift_units_right shift_units_separator*
    shift_units_path_span_result* shift_join_*}
  bf_build_tree_wq {seq_wq_family path_wq_family path_units_node* path_units_addr*}
}
# bf_build_tree joins the write queues' probe match straight to match_q of bf_build_tree_path,
# which loads it under the probe return's valid.
set registered_outputs {
  bf_key {key_build_overlap_src* key_build_overlap_dst*}
  bf_build_tree_wq {wq_path_match*}
}

# The word and uncorrectable fields of bf_tree's probe returns are wires from the node words,
# which bf_mem drives from its read registers, to the builder and the route engine. The builder
# times that port as a far input, from 30% of the cycle and from 20 ps after the clock, and
# bf_tree has no register on the way to take up the difference. Its probe returns are therefore
# given those two figures as their own output delays, which leaves 20% of the cycle to the wire
# across bf_tree after the 10% of bf_mem's register.
set relayed_outputs {
  bf_tree {tree_build_probe_return*}
}

# Every unit takes rst_n at 10% of the cycle, so the synchronizer's output must arrive by then.
set reset_outputs {
  bf_rst_sync {rst_n_sync}
}

# A pattern that matches no port stops the run, because the port that it meant would keep the far
# budget, which is looser.
proc unit_ports {table} {
  set ports {}
  if {[dict exists $table $::env(DESIGN_NAME)]} {
    foreach pattern [dict get $table $::env(DESIGN_NAME)] {
      set matched [get_ports $pattern]
      if {[llength $matched] == 0} {
        error "no port of $::env(DESIGN_NAME) matches $pattern"
      }
      lappend ports {*}$matched
    }
  }
  return $ports
}

set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}

# inputs
set_input_delay -clock clk_io -max [expr {$far_share * $period}] $data_inputs
set_input_delay -clock clk_io -min 20 $data_inputs
set_input_delay -clock clk_io -max [expr {$registered_share * $period}] [get_ports rst_n]
set_input_delay -clock clk_io -min 20 [get_ports rst_n]
set inputs [unit_ports $registered_inputs]
if {[llength $inputs] > 0} {
  set_input_delay -clock clk_io -max [expr {$registered_share * $period}] $inputs
  set_input_delay -clock clk_io -min 20 $inputs
}

# outputs
# The receiving register needs no hold time past the clock edge.
set_output_delay -clock clk_io -max [expr {$far_share * $period}] [all_outputs]
set_output_delay -clock clk_io -min 0 [all_outputs]
set outputs [unit_ports $registered_outputs]
if {[llength $outputs] > 0} {
  set_output_delay -clock clk_io -max [expr {$registered_share * $period}] $outputs
  set_output_delay -clock clk_io -min 0 $outputs
}
set outputs [unit_ports $relayed_outputs]
if {[llength $outputs] > 0} {
  set_output_delay -clock clk_io -max [expr {(1 - $far_share) * $period}] $outputs
  set_output_delay -clock clk_io -min -20 $outputs
}
set outputs [unit_ports $reset_outputs]
if {[llength $outputs] > 0} {
  set_output_delay -clock clk_io -max [expr {(1 - $registered_share) * $period}] $outputs
  set_output_delay -clock clk_io -min 0 $outputs
}

# Recovery and removal are left out until the reset nets are buffered after placement, so the
# early steps time the data pins only. pnr/reset_timing.tcl takes this back before the clock tree.
set_false_path -to [all_registers -async_pins]
