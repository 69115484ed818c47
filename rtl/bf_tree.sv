module bf_tree
  import bf_pkg::*;
  import bf_mem_array_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input token_t key_tree_token_c1,
    output logic [LEVELS-1:0] tree_mem_read,
    output logic [LEVELS-1:0][PTR_W-1:0] tree_mem_addr,
    output logic [LEVELS-1:0] tree_mem_slot,
    output logic [LEVELS-1:0] tree_mem_flagged,
    output logic [LEVELS-1:0][BANK_COPIES-1:0] tree_mem_bank_read,
    output logic [LEVELS-1:0][BANK_COPIES-1:0] tree_mem_bank_slot,
    output logic [LEVELS-1:0][BANK_COPIES-1:0][PTR_W-1:0] tree_mem_bank_addr,
    input node_t [LEVELS-1:0] mem_tree_word,
    input logic [LEVELS-1:0] mem_tree_uncorrectable,
    output tree_result_t tree_nh_result_c25,
    output probe_return_t [LEVELS-1:0] tree_build_probe_return
);

  token_t [LEVELS:0] level_token;
  route_t [LEVELS:0] level_route;
  logic [LEVELS:0] level_uncorrectable;
  logic [LEVELS:0][HEIGHT_W-1:0] level_height;
  logic [LEVELS:0][PTR_W-1:0] level_addr;

  // root slot {epoch, vrf, family}
  assign level_token[0] = key_tree_token_c1;
  assign level_route[0] = '0;
  assign level_uncorrectable[0] = 1'b0;
  assign level_height[0] = '0;
  assign level_addr[0] = PTR_W'({
    key_tree_token_c1.epoch, key_tree_token_c1.vrf[VRF_IDX_W-1:0], key_tree_token_c1.family
  });

  // The root bank's copies are the key unit's registers, handed on unchanged.
  assign tree_mem_bank_read[0] = {BANK_COPIES{tree_mem_read[0]}};
  assign tree_mem_bank_slot[0] = {BANK_COPIES{tree_mem_slot[0]}};
  assign tree_mem_bank_addr[0] = {BANK_COPIES{tree_mem_addr[0]}};

  // copies of level L's bank come out of level L - 1
  logic [LEVELS:1][BANK_COPIES-1:0] copy_read;
  logic [LEVELS:1][BANK_COPIES-1:0] copy_slot;
  logic [LEVELS:1][BANK_COPIES-1:0][PTR_W-1:0] copy_addr;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    bf_tree_level #(
        .LEVEL(level)
    ) u_level (
        .clk(clk),
        .rst_n(rst_n),
        .level_token_s0(level_token[level]),
        .level_route_s0(level_route[level]),
        .level_uncorrectable_s0(level_uncorrectable[level]),
        .level_height_s0(level_height[level]),
        .level_addr_s0(level_addr[level]),
        .level_mem_read_s0(tree_mem_read[level]),
        .level_mem_addr_s0(tree_mem_addr[level]),
        .level_mem_slot_s0(tree_mem_slot[level]),
        .level_mem_flagged_s0(tree_mem_flagged[level]),
        .mem_level_word_s2(mem_tree_word[level]),
        .mem_level_uncorrectable_s2(mem_tree_uncorrectable[level]),
        .level_build_probe_return_s2(tree_build_probe_return[level]),
        .level_next_token_q(level_token[level+1]),
        .level_next_route_q(level_route[level+1]),
        .level_next_uncorrectable_q(level_uncorrectable[level+1]),
        .level_next_height_q(level_height[level+1]),
        .level_next_addr_q(level_addr[level+1]),
        .level_next_mem_read_q(copy_read[level+1]),
        .level_next_mem_slot_q(copy_slot[level+1]),
        .level_next_mem_addr_q(copy_addr[level+1])
    );
  end

  for (genvar level = 1; level < LEVELS; level++) begin : g_copy
    assign tree_mem_bank_read[level] = copy_read[level];
    assign tree_mem_bank_slot[level] = copy_slot[level];
    assign tree_mem_bank_addr[level] = copy_addr[level];
  end

  // the last level's child pointer, height and copies go nowhere
  logic unused_last_level;
  assign unused_last_level = ^{level_height[LEVELS], level_addr[LEVELS], copy_read[LEVELS], copy_slot[LEVELS], copy_addr[LEVELS]};

  // cycle 25
  assign tree_nh_result_c25 = '{
          valid: level_token[LEVELS].valid,
          slot: level_token[LEVELS].slot,
          probe: level_token[LEVELS].probe,
          epoch: level_token[LEVELS].epoch,
          tag: level_token[LEVELS].tag,
          hash: level_token[LEVELS].hash,
          route: level_route[LEVELS],
          uncorrectable: level_uncorrectable[LEVELS]
      };

endmodule
