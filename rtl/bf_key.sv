module bf_key
  import bf_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     mem_key_init_done,
    input  logic                     tpc_key_epoch,
    input  logic                     s_req_tvalid,
    output logic                     s_req_tready,
    input  logic         [REQ_W-1:0] s_req_tdata,
    input  probe_t                   build_key_probe,
    output logic                     key_build_probe_taken,
    input  range_write_t             build_key_range_write,
    input  logic         [      4:0] build_key_overlap_index,
    output logic         [     31:0] key_build_overlap_src,
    output logic         [     31:0] key_build_overlap_dst,
    output token_t                   key_tree_token_c1,
    output request_t                 key_req_c1,
    output logic         [     31:0] key_acl_src_match_c2,
    output logic         [     31:0] key_acl_dst_match_c2,
    output logic                     key_mem_enter,
    output logic                     key_mem_enter_epoch
);

  localparam int RANGES = 32;
  localparam int FRAME_COUNT_W = $clog2(FRAME_CYCLES);

  request_t request;
  logic [FRAME_COUNT_W-1:0] frame_count_q;
  logic slot_cycle;
  logic accept;
  logic probe_take;
  logic [KEY_W-1:0] request_key;

  logic token_valid_q;
  logic token_slot_q;
  logic token_probe_q;
  logic token_epoch_q;
  logic [VRF_W-1:0] token_vrf_q;
  logic token_family_q;
  logic [KEY_W-1:0] token_key_q;
  logic [TAG_W-1:0] token_tag_q;
  logic [HASH_W-1:0] token_hash_q;
  request_t request_q;

  logic [1:0][1:0][RANGES-1:0][L4PORT_W-1:0] range_low_q;
  logic [1:0][1:0][RANGES-1:0][L4PORT_W-1:0] range_high_q;
  logic [RANGES-1:0] src_match_q;
  logic [RANGES-1:0] dst_match_q;

  assign request = request_t'(s_req_tdata);

  // frame counter and ready pattern
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
    end else begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  assign slot_cycle = frame_count_q == FRAME_COUNT_W'(SLOT_CYCLE);
  assign s_req_tready = mem_key_init_done && !slot_cycle;
  assign accept = s_req_tvalid && s_req_tready;

  // probes wait for the root sweep, because no root slot holds a valid word before it ends
  assign probe_take = slot_cycle && mem_key_init_done && build_key_probe.valid;

  // key build
  // without IPv6 a family 1 request keeps its family, so it reads its own root slot, which the
  // builder never fills in that build, and it takes an IPv4 key for the comparators
  always_comb begin
    if (IPV6_EN && request.family) begin
      request_key = {1'b0, request.dst_addr[127:64]};
    end else begin
      request_key = KEY_W'({1'b0, request.dst_addr[31:0]});
    end
  end

  // token register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_slot_q  <= 1'b0;
      token_probe_q <= 1'b0;
    end else begin
      token_valid_q <= accept;
      token_slot_q  <= slot_cycle;
      token_probe_q <= probe_take;
    end
  end

  // The payload is taken in every cycle outside the slot, accepted or not, so that TVALID
  // does not drive the enables of some 600 flops. token_valid_q tells whether it is a lookup.
  always_ff @(posedge clk) begin
    if (!slot_cycle) begin
      token_epoch_q  <= tpc_key_epoch;
      token_vrf_q    <= request.vrf;
      token_family_q <= request.family;
      token_key_q    <= request_key;
      token_tag_q    <= request.tag;
      token_hash_q   <= request.flow_hash;
      request_q      <= request;
    end else if (probe_take) begin
      token_epoch_q  <= build_key_probe.epoch;
      token_vrf_q    <= build_key_probe.vrf;
      token_family_q <= build_key_probe.family;
      token_key_q    <= build_key_probe.key;
      token_tag_q    <= '0;
      token_hash_q   <= '0;
    end
  end

  always_comb begin
    key_tree_token_c1.valid = token_valid_q;
    key_tree_token_c1.slot = token_slot_q;
    key_tree_token_c1.probe = token_probe_q;
    key_tree_token_c1.epoch = token_epoch_q;
    key_tree_token_c1.vrf = token_vrf_q;
    key_tree_token_c1.family = token_family_q;
    key_tree_token_c1.key = token_key_q;
    key_tree_token_c1.tag = token_tag_q;
    key_tree_token_c1.hash = token_hash_q;
  end

  assign key_req_c1 = request_q;
  assign key_build_probe_taken = token_probe_q;
  assign key_mem_enter = token_valid_q || token_probe_q;
  assign key_mem_enter_epoch = token_epoch_q;

  // range comparators, one copy per epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_low_q  <= {(2 * 2 * RANGES) {L4PORT_W'(1)}};
      range_high_q <= '0;
    end else if (build_key_range_write.copy) begin
      range_low_q[build_key_range_write.epoch]  <= range_low_q[!build_key_range_write.epoch];
      range_high_q[build_key_range_write.epoch] <= range_high_q[!build_key_range_write.epoch];
    end else if (build_key_range_write.valid) begin
      range_low_q[build_key_range_write.epoch][build_key_range_write.dst][build_key_range_write.index] <=
          build_key_range_write.low;
      range_high_q[build_key_range_write.epoch][build_key_range_write.dst][build_key_range_write.index] <=
          build_key_range_write.high;
    end
  end

  // match vectors in cycle 1
  always_ff @(posedge clk) begin
    for (int i = 0; i < RANGES; i++) begin
      src_match_q[i] <= range_low_q[token_epoch_q][0][i] <= request_q.src_port &&
          request_q.src_port <= range_high_q[token_epoch_q][0][i];
      dst_match_q[i] <= range_low_q[token_epoch_q][1][i] <= request_q.dst_port &&
          request_q.dst_port <= range_high_q[token_epoch_q][1][i];
    end
  end

  assign key_acl_src_match_c2 = src_match_q;
  assign key_acl_dst_match_c2 = dst_match_q;

  // overlaps of one shadow range with the others of its port, for the builder's batch-end check
  always_comb begin
    logic [1:0][L4PORT_W-1:0] low;
    logic [1:0][L4PORT_W-1:0] high;
    logic [1:0][RANGES-1:0] overlap;
    for (int d = 0; d < 2; d++) begin
      low[d]  = range_low_q[!tpc_key_epoch][d][build_key_overlap_index];
      high[d] = range_high_q[!tpc_key_epoch][d][build_key_overlap_index];
      for (int i = 0; i < RANGES; i++) begin
        overlap[d][i] = i != int'(build_key_overlap_index) && low[d] <= high[d] &&
            range_low_q[!tpc_key_epoch][d][i] <= range_high_q[!tpc_key_epoch][d][i] &&
            low[d] <= range_high_q[!tpc_key_epoch][d][i] && range_low_q[!tpc_key_epoch][d][i] <= high[d];
      end
    end
    key_build_overlap_src = overlap[0];
    key_build_overlap_dst = overlap[1];
  end

endmodule
