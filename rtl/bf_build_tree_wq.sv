module bf_build_tree_wq
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic seq_wq_family,
  input  logic [LEVELS-1:0] path_wq_push,
  input  logic [PTR_W-1:0] path_wq_root_addr,
  input  logic path_wq_family,
  input  wide_node_t path_units_node [LEVELS],
  input  logic [LEVELS-1:0][PTR_W-1:0] path_units_addr,
  input  node_push_t units_wq_push,
  output logic [LEVELS-1:0] wq_units_full,
  output logic [LEVELS-1:0] wq_units_near_full,
  output logic [LEVELS-1:0] wq_path_empty,
  output node_write_t [LEVELS-1:0] write,
  input  logic [LEVELS-1:0] write_done,
  input  probe_return_t [LEVELS-1:0] probe_return,
  output logic [LEVELS-1:0][WQ_DEPTH-1:0] wq_path_match,
  input  logic [LEVELS-1:0][WQ_DEPTH-1:0] path_wq_select,
  output node_t wq_path_word [LEVELS]
);

  // a node leaving the path takes its level's queue, otherwise the cached node goes
  // The unit's node is the same for every level, so it lands in one register that all levels share,
  // and the late level bits of the unit push reach only each level's push and landing select.
  logic [LEVELS-1:0] push;
  logic [LEVELS-1:0] push_unit;
  logic [LEVELS-1:0][PTR_W-1:0] path_addr;
  node_t path_word [LEVELS];
  logic [PTR_W-1:0] unit_addr_q;
  node_t unit_word_q;
  always_ff @(posedge clk) begin
    unit_addr_q <= units_wq_push.addr;
    unit_word_q <= pack_node(units_wq_push.node, seq_wq_family);
  end

  for (genvar j = 0; j < LEVELS; j++) begin : g_push
    assign push_unit[j] = units_wq_push.valid && (int'(units_wq_push.level) == j);
    assign push[j] = path_wq_push[j] || push_unit[j];
    assign path_addr[j] = (j == 0) ? path_wq_root_addr : path_units_addr[j];
    assign path_word[j] = pack_node(path_units_node[j], path_wq_family);
  end

  // A level writes only once every deeper level has written. A word in the banks then never points
  // to a node whose own word is still queued, which a probe would otherwise read unwritten.
  logic [LEVELS-1:0] deeper_pending;
  always_comb begin
    deeper_pending[LEVELS-1] = 1'b0;
    for (int j = LEVELS - 2; j >= 0; j--) deeper_pending[j] = deeper_pending[j+1] || !wq_path_empty[j+1];
  end

  for (genvar j = 0; j < LEVELS; j++) begin : g_level
    bf_build_tree_wq_level u_level (
      .clk(clk),
      .rst_n(rst_n),
      .hold(deeper_pending[j]),
      .push(push[j]),
      .push_unit(push_unit[j]),
      .path_addr(path_addr[j]),
      .path_word(path_word[j]),
      .unit_addr_q(unit_addr_q),
      .unit_word_q(unit_word_q),
      .full(wq_units_full[j]),
      .near_full(wq_units_near_full[j]),
      .empty(wq_path_empty[j]),
      .write(write[j]),
      .write_done(write_done[j]),
      .find_addr(probe_return[j].addr),
      .find_match(wq_path_match[j]),
      .find_select(path_wq_select[j]),
      .find_word(wq_path_word[j])
    );
  end

endmodule
