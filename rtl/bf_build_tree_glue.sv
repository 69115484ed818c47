module bf_build_tree_glue
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  // path cache writes
  input  path_write_t merge_path_entry,
  input  path_write_t slot_path_write,
  input  path_write_t split_path_entry,
  input  path_write_t shift_path_entry,
  input  path_write_t join_path_entry,
  input  path_write_t sep_path_entry,
  output path_write_t units_path_entry,
  input  path_parent_t split_path_parent,
  input  path_parent_t shift_path_parent,
  input  path_parent_t join_path_parent,
  output path_parent_t units_path_parent,

  // node pushes to the write queues
  input  node_push_t split_wq_push,
  input  node_push_t shift_wq_push,
  output node_push_t units_wq_push,

  // probes of the shift and the separator removal
  input  logic seq_sep_active,
  input  logic shift_path_probe,
  input  logic shift_path_drain,
  input  logic [KEY_W-1:0] shift_path_probe_key,
  input  logic sep_path_probe,
  input  logic sep_path_drain,
  input  logic [KEY_W-1:0] sep_path_probe_key,
  output logic units_path_probe,
  output logic units_path_drain,
  output logic [KEY_W-1:0] units_path_probe_key,

  // pool requests
  input  logic [LEVELS-1:0] path_seq_alloc,
  input  logic [LEVELS-1:0] split_seq_alloc,
  input  logic [LEVELS-1:0] shift_seq_alloc,
  output logic [LEVELS-1:0] alloc,
  input  logic [LEVELS-1:0] path_seq_replace,
  input  logic [LEVELS-1:0][PTR_W-1:0] path_seq_replace_index,
  input  logic [LEVELS-1:0] split_seq_replace,
  input  logic [LEVELS-1:0][PTR_W-1:0] split_seq_replace_index,
  input  logic [LEVELS-1:0] shift_seq_replace,
  input  logic [LEVELS-1:0][PTR_W-1:0] shift_seq_replace_index,
  input  logic [LEVELS-1:0] join_seq_replace,
  input  logic [LEVELS-1:0][PTR_W-1:0] join_seq_replace_index,
  output logic [LEVELS-1:0] replace,
  output logic [LEVELS-1:0][PTR_W-1:0] replace_index,

  // allocations into the fresh records
  input  logic [LEVELS-1:1] alloc_valid,
  input  logic [LEVELS-1:1] alloc_ok,
  output logic [LEVELS-1:1] fresh_set
);

  // at most one unit writes the cache or pushes a node in a cycle
  always_comb begin
    units_path_entry = slot_path_write;
    if (merge_path_entry.valid) units_path_entry = merge_path_entry;
    if (split_path_entry.valid) units_path_entry = split_path_entry;
    if (shift_path_entry.valid) units_path_entry = shift_path_entry;
    if (join_path_entry.valid) units_path_entry = join_path_entry;
    if (sep_path_entry.valid) units_path_entry = sep_path_entry;
    units_path_parent = split_path_parent;
    if (shift_path_parent.valid) units_path_parent = shift_path_parent;
    if (join_path_parent.valid) units_path_parent = join_path_parent;
    units_wq_push = split_wq_push;
    if (shift_wq_push.valid) units_wq_push = shift_wq_push;
  end

  assign units_path_probe = shift_path_probe || sep_path_probe;
  assign units_path_drain = shift_path_drain || sep_path_drain;
  assign units_path_probe_key = seq_sep_active ? sep_path_probe_key : shift_path_probe_key;

  assign alloc = path_seq_alloc | split_seq_alloc | shift_seq_alloc;
  assign replace = path_seq_replace | split_seq_replace | shift_seq_replace | join_seq_replace;
  always_comb begin
    for (int j = 0; j < LEVELS; j++) begin
      replace_index[j] = ({PTR_W{path_seq_replace[j]}} & path_seq_replace_index[j])
          | ({PTR_W{split_seq_replace[j]}} & split_seq_replace_index[j])
          | ({PTR_W{shift_seq_replace[j]}} & shift_seq_replace_index[j])
          | ({PTR_W{join_seq_replace[j]}} & join_seq_replace_index[j]);
    end
  end

  assign fresh_set = alloc_valid & alloc_ok;

endmodule
