`ifndef SYNTHESIS
module bf_tree_chk
  import bf_pkg::*;
  import bf_mem_array_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input token_t key_tree_token_c1,
    input logic [LEVELS-1:0] tree_mem_read,
    input logic [LEVELS-1:0][PTR_W-1:0] tree_mem_addr,
    input logic [LEVELS-1:0] tree_mem_slot,
    input logic [LEVELS-1:0][BANK_COPIES-1:0] tree_mem_bank_read,
    input logic [LEVELS-1:0][BANK_COPIES-1:0] tree_mem_bank_slot,
    input logic [LEVELS-1:0][BANK_COPIES-1:0][PTR_W-1:0] tree_mem_bank_addr,
    input node_t [LEVELS-1:0] mem_tree_word,
    input logic [LEVELS-1:0] mem_tree_uncorrectable,
    input tree_result_t tree_nh_result_c25,
    input probe_return_t [LEVELS-1:0] tree_build_probe_return
);

  localparam int DEPTH = LEVELS * LEVEL_CYCLES;

  // the checker samples the asynchronous reset synchronously in disable iff, which is intended
  /* verilator lint_off SYNCASYNCNET */

  logic lookup_c1;
  logic slot_c1;
  logic probe_c1;
  logic reader_c1;
  logic [PTR_W-1:0] root_addr_c1;

  assign lookup_c1 = key_tree_token_c1.valid;
  assign slot_c1 = key_tree_token_c1.slot;
  assign probe_c1 = key_tree_token_c1.probe;
  assign reader_c1 = (lookup_c1 | probe_c1) & (IPV6_EN | ~key_tree_token_c1.family);
  assign root_addr_c1 = PTR_W'({
    key_tree_token_c1.epoch, key_tree_token_c1.vrf[VRF_IDX_W-1:0], key_tree_token_c1.family
  });

  // token history, where entry d-1 entered d cycles ago and reset empties it with the pipeline
  typedef struct packed {
    logic lookup;
    logic slot;
    logic probe;
    logic reader;
    logic epoch;
    logic [TAG_W-1:0] tag;
    logic [HASH_W-1:0] hash;
  } entry_t;

  entry_t entry_c1;
  logic unused_key;
  entry_t [DEPTH-1:0] history_q;

  assign entry_c1 = '{
          lookup: lookup_c1,
          slot: slot_c1,
          probe: probe_c1,
          reader: reader_c1,
          epoch: key_tree_token_c1.epoch,
          tag: key_tree_token_c1.tag,
          hash: key_tree_token_c1.hash
      };

  assign unused_key = ^key_tree_token_c1.key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[DEPTH-2:0], entry_c1};
    end
  end

  // token kinds from the key stage
  a_token_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lookup_c1 && slot_c1) && (!probe_c1 || slot_c1));

  // one slot token every frame once the first has passed
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_c1 |=> !slot_c1 [* (FRAME_CYCLES - 1)] ##1 slot_c1);

  // fixed latency and pass-through of the token fields
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_c1 |-> ##DEPTH tree_nh_result_c25.valid);

  a_lookup_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_nh_result_c25.valid || tree_nh_result_c25.probe |-> tree_nh_result_c25.tag == history_q[DEPTH-1].tag
      && tree_nh_result_c25.hash == history_q[DEPTH-1].hash
      && tree_nh_result_c25.epoch == history_q[DEPTH-1].epoch);

  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_c1 |-> ##DEPTH (tree_nh_result_c25.slot && !tree_nh_result_c25.valid));

  a_probe_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_nh_result_c25.probe == history_q[DEPTH-1].probe);

  a_result_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_nh_result_c25.valid |-> history_q[DEPTH-1].lookup);

  a_result_slot_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_nh_result_c25.slot |-> history_q[DEPTH-1].slot);

  a_result_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tree_nh_result_c25.valid && tree_nh_result_c25.slot)
      && (!tree_nh_result_c25.probe || tree_nh_result_c25.slot));

  // only a lookup or a probe that read something can be uncorrectable
  a_uncorrectable_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_nh_result_c25.uncorrectable && (tree_nh_result_c25.valid || tree_nh_result_c25.slot)
      |-> history_q[DEPTH-1].reader);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tree_mem_read,
        tree_mem_slot,
        tree_nh_result_c25.valid,
        tree_nh_result_c25.slot,
        tree_nh_result_c25.probe
      }
  ));

  a_known_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_nh_result_c25.valid || tree_nh_result_c25.probe
      |-> !$isunknown(
      {tree_nh_result_c25.route, tree_nh_result_c25.uncorrectable}
  ));

  // the root is read by every lookup and probe, at its own slot address
  a_root_read :
  assert property (@(posedge clk) disable iff (!rst_n) tree_mem_read[0] == reader_c1);

  a_root_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_mem_read[0] |-> tree_mem_addr[0] == root_addr_c1);

  a_root_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tree_mem_slot[0] == slot_c1);

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int S0 = LEVEL_CYCLES * level;
    localparam int S2 = S0 + 2;

    // a real level of a lookup or probe is read once, in its s0
    a_read_known :
    assert property (@(posedge clk) disable iff (!rst_n) tree_mem_read[level] |-> !$isunknown(
        tree_mem_addr[level]
    ));

    a_addr_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !tree_mem_read[level] |-> tree_mem_addr[level] == '0);

    // a probe read returns its word two cycles later, and nothing else returns
    a_probe_return :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_mem_read[level] && tree_mem_slot[level] |-> ##2 (tree_build_probe_return[level].valid
        && tree_build_probe_return[level].addr == $past(
        tree_mem_addr[level], 2
    )));

    a_probe_return_source :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_build_probe_return[level].valid |-> $past(
        tree_mem_read[level] && tree_mem_slot[level], 2
    ));

    a_probe_return_probe :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_build_probe_return[level].valid |-> history_q[S2-1].probe);

    a_probe_return_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_build_probe_return[level].valid |-> tree_build_probe_return[level].word == mem_tree_word[level]
        && tree_build_probe_return[level].uncorrectable == mem_tree_uncorrectable[level]);

    a_probe_return_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        tree_build_probe_return[level].valid
    ));

    // an uncorrectable word on a real level marks the result
    a_uncorrectable_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_build_probe_return[level].valid && tree_build_probe_return[level].uncorrectable
        |-> ##(DEPTH - S2) tree_nh_result_c25.uncorrectable);

    if (level == 0) begin : g_root
      a_plain_slot_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_slot[0] && !probe_c1 |-> !tree_mem_read[0]);

      a_uncorrectable_root :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_read[0] ##2 mem_tree_uncorrectable[0] |-> ##(DEPTH - S2) tree_nh_result_c25.uncorrectable);
    end else begin : g_pool
      a_slot_follows :
      assert property (@(posedge clk) disable iff (!rst_n) slot_c1 |-> ##S0 tree_mem_slot[level]);

      a_slot_source :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_slot[level] |-> history_q[S0-1].slot);

      a_plain_slot_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_slot[level] && !history_q[S0-1].probe |-> !tree_mem_read[level]);

      a_read_source :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_read[level] |-> history_q[S0-1].reader);

      a_uncorrectable_pool :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_read[level] ##2 mem_tree_uncorrectable[level] |-> ##(DEPTH - S2) tree_nh_result_c25.uncorrectable);
    end

    // every group of the bank sees the same access
    for (genvar g = 0; g < bank_groups(level); g++) begin : g_copy
      a_copy_read :
      assert property (@(posedge clk) disable iff (!rst_n) tree_mem_bank_read[level][g] == tree_mem_read[level]);

      a_copy_slot :
      assert property (@(posedge clk) disable iff (!rst_n) tree_mem_bank_slot[level][g] == tree_mem_slot[level]);

      a_copy_addr :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_read[level] |-> tree_mem_bank_addr[level][g] == tree_mem_addr[level]);
    end

    // levels below the first real one are all real, down to the leaves
    if (level >= 1 && level < LEVELS - 1) begin : g_contiguous
      a_real_contiguous :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_mem_read[level] |-> ##LEVEL_CYCLES tree_mem_read[level+1]);
    end
  end

endmodule

bind bf_tree bf_tree_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .key_tree_token_c1(key_tree_token_c1),
    .tree_mem_read(tree_mem_read),
    .tree_mem_addr(tree_mem_addr),
    .tree_mem_slot(tree_mem_slot),
    .tree_mem_bank_read(tree_mem_bank_read),
    .tree_mem_bank_slot(tree_mem_bank_slot),
    .tree_mem_bank_addr(tree_mem_bank_addr),
    .mem_tree_word(mem_tree_word),
    .mem_tree_uncorrectable(mem_tree_uncorrectable),
    .tree_nh_result_c25(tree_nh_result_c25),
    .tree_build_probe_return(tree_build_probe_return)
);
`endif
