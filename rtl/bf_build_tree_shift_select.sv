module bf_build_tree_shift_select
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic op_load,
  input  logic family,
  input  logic under,
  input  node_t ret_word,
  input  wide_node_t over,
  input  wide_node_t path_node,
  output wide_node_t sibling,
  output wide_node_t donor_source,
  output wide_node_t base_source
);

  // Every key place and every slot has its own copy of the join flag and the family, which holds
  // through the op because it comes from the engine's op register. The keep stops synthesis from
  // joining the copies again. The header fields read the first copy.
  localparam int PLACES = WIDE_KEYS + WIDE_SLOTS;

  typedef struct packed {
    logic family;
    logic under;
  } place_ctl_t;

  (* keep *) place_ctl_t [PLACES-1:0] place_ctl_q;

  always_ff @(posedge clk) begin
    for (int g = 0; g < PLACES; g++) begin
      if (op_load) begin
        place_ctl_q[g].family <= family;
        place_ctl_q[g].under <= under;
      end
    end
  end

  // sibling, each place unpacked under its own family copy
  always_comb begin
    wide_node_t word;
    sibling = '0;
    for (int i = 0; i < WIDE_KEYS; i++) begin
      word = unpack_node(ret_word, place_ctl_q[i].family);
      sibling.key[i] = word.key[i];
      if (i == 0) begin
        sibling.leaf = word.leaf;
        sibling.height = word.height;
        sibling.count = word.count;
      end
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      word = unpack_node(ret_word, place_ctl_q[WIDE_KEYS+i].family);
      sibling.child[i] = word.child[i];
      sibling.result[i] = word.result[i];
    end
  end

  // the donor and the node that takes the entries, swapped for a join
  always_comb begin
    donor_source = over;
    base_source = sibling;
    if (place_ctl_q[0].under) begin
      donor_source.leaf = sibling.leaf;
      donor_source.height = sibling.height;
      donor_source.count = sibling.count;
      base_source.leaf = path_node.leaf;
      base_source.height = path_node.height;
      base_source.count = path_node.count;
    end
    for (int i = 0; i < WIDE_KEYS; i++) begin
      if (place_ctl_q[i].under) begin
        donor_source.key[i] = sibling.key[i];
        base_source.key[i] = path_node.key[i];
      end
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (place_ctl_q[WIDE_KEYS+i].under) begin
        donor_source.child[i] = sibling.child[i];
        donor_source.result[i] = sibling.result[i];
        base_source.child[i] = path_node.child[i];
        base_source.result[i] = path_node.result[i];
      end
    end
  end

endmodule
