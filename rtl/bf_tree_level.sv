module bf_tree_level
  import bf_pkg::*;
  import bf_mem_array_pkg::*;
#(
    parameter int LEVEL = 0
) (
    input logic clk,
    input logic rst_n,

    input token_t level_token_s0,
    input route_t level_route_s0,
    input logic level_uncorrectable_s0,
    input logic [HEIGHT_W-1:0] level_height_s0,
    input logic [PTR_W-1:0] level_addr_s0,

    output logic level_mem_read_s0,
    output logic [PTR_W-1:0] level_mem_addr_s0,
    output logic level_mem_slot_s0,
    output logic level_mem_flagged_s0,
    input node_t mem_level_word_s2,
    input logic mem_level_uncorrectable_s2,
    output probe_return_t level_build_probe_return_s2,

    output token_t level_next_token_q,
    output route_t level_next_route_q,
    output logic level_next_uncorrectable_q,
    output logic [HEIGHT_W-1:0] level_next_height_q,
    output logic [PTR_W-1:0] level_next_addr_q,
    output logic [BANK_COPIES-1:0] level_next_mem_read_q,
    output logic [BANK_COPIES-1:0] level_next_mem_slot_q,
    output logic [BANK_COPIES-1:0][PTR_W-1:0] level_next_mem_addr_q
);

  typedef struct packed {
    logic valid;
    logic slot;
    logic probe;
    logic read;
  } control_t;

  typedef struct packed {
    logic epoch;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] key;
    logic [TAG_W-1:0] tag;
    logic [HASH_W-1:0] hash;
    route_t route;
    logic uncorrectable;
    logic [HEIGHT_W-1:0] height;
    logic [PTR_W-1:0] addr;
  } payload_t;

  control_t control_s0;
  control_t control_s1_q;
  control_t control_s2_q;
  control_t control_s3_q;
  logic valid_out_q;
  logic slot_out_q;
  logic probe_out_q;
  payload_t payload_s0;
  payload_t payload_s1_q;
  payload_t payload_s2_q;
  payload_t payload_s2_next;
  payload_t payload_s3_q;
  payload_t payload_s3_next;
  payload_t payload_out_q;

  // s0 address and read strobe
  logic active_s0;
  logic real_s0;

  // the build without IPv6 holds no IPv6 tree, so such a lookup reads nothing and misses
  assign active_s0 = (level_token_s0.valid | level_token_s0.probe) & (IPV6_EN | ~level_token_s0.family);

  if (LEVEL == 0) begin : g_root
    assign real_s0 = 1'b1;
  end else begin : g_pool
    assign real_s0 = level_height_s0 >= HEIGHT_W'(LEVELS - LEVEL);
  end

  assign control_s0 = '{
          valid: level_token_s0.valid,
          slot: level_token_s0.slot,
          probe: level_token_s0.probe,
          read: active_s0 & real_s0
      };

  assign payload_s0 = '{
          epoch: level_token_s0.epoch,
          vrf: level_token_s0.vrf,
          family: level_token_s0.family,
          key: level_token_s0.key,
          tag: level_token_s0.tag,
          hash: level_token_s0.hash,
          route: level_route_s0,
          uncorrectable: level_uncorrectable_s0,
          height: level_height_s0,
          addr: level_addr_s0
      };

  assign level_mem_read_s0 = control_s0.read;
  assign level_mem_addr_s0 = control_s0.read ? level_addr_s0 : '0;
  assign level_mem_slot_s0 = level_token_s0.slot;
  assign level_mem_flagged_s0 = control_s0.read & level_uncorrectable_s0;

  // s2 compares
  logic [COMPARATORS-1:0] less_s2;
  logic [COMPARATORS-1:0] equal_s2;

  for (genvar c = 0; c < COMPARATORS; c++) begin : g_cmp
    logic [HALF_W-1:0] stored;
    logic [HALF_W-1:0] search;

    if (!IPV6_EN) begin : g_v4
      assign stored = mem_level_word_s2.keys[KEY4_W*c+:KEY4_W];
      assign search = payload_s2_q.key[KEY4_W-1:0];
    end else begin : g_v6
      logic [HALF_W-1:0] stored_v6;
      logic [HALF_W-1:0] search_v6;

      if (c < KEYS6) begin : g_upper
        assign stored_v6 = mem_level_word_s2.keys[KEY6_W*c+LOW_W+:HALF_W];
        assign search_v6 = payload_s2_q.key[KEY6_W-1-:HALF_W];
      end else begin : g_lower
        assign stored_v6 = {1'b0, mem_level_word_s2.keys[KEY6_W*(c-KEYS6)+:LOW_W]};
        assign search_v6 = {1'b0, payload_s2_q.key[LOW_W-1:0]};
      end

      if (c < KEYS4) begin : g_shared
        assign stored = payload_s2_q.family ? stored_v6 : mem_level_word_s2.keys[KEY4_W*c+:KEY4_W];
        assign search = payload_s2_q.family ? search_v6 : payload_s2_q.key[KEY4_W-1:0];
      end else begin : g_only
        assign stored = stored_v6;
        assign search = search_v6;
      end
    end

    assign less_s2[c]  = stored < search;
    assign equal_s2[c] = stored == search;
  end

  always_comb begin
    payload_s2_next = payload_s2_q;
    if (control_s2_q.read) begin
      payload_s2_next.uncorrectable = payload_s2_q.uncorrectable | mem_level_uncorrectable_s2;
      if (LEVEL == 0) begin
        payload_s2_next.height = mem_level_word_s2.header.height;
      end
    end
  end

  assign level_build_probe_return_s2 = '{
          valid: control_s2_q.read & control_s2_q.probe,
          addr: payload_s2_q.addr,
          word: mem_level_word_s2,
          uncorrectable: mem_level_uncorrectable_s2
      };

  // node fields held for s3
  logic [COMPARATORS-1:0] less_s3_q;
  logic [COMPARATORS-1:0] equal_s3_q;
  logic [COUNT_W-1:0] count_s3_q;
  logic [FANOUT-1:0][PTR_W-1:0] child_s3_q;
  route_t [FANOUT-1:0] result_s3_q;

  always_ff @(posedge clk) begin
    if (control_s2_q.read) begin
      less_s3_q   <= less_s2;
      equal_s3_q  <= equal_s2;
      count_s3_q  <= mem_level_word_s2.header.count;
      child_s3_q  <= mem_level_word_s2.child;
      result_s3_q <= mem_level_word_s2.result;
    end
  end

  // s3 count and select
  logic [KEYS4-1:0] counted_s3;
  logic [COUNT_W-1:0] index_s3;
  logic [PTR_W-1:0] child_s3;
  route_t result_s3;

  for (genvar i = 0; i < KEYS4; i++) begin : g_key
    logic at_or_below_v4;
    logic at_or_below;

    assign at_or_below_v4 = less_s3_q[i] | equal_s3_q[i];

    if (IPV6_EN && i < KEYS6) begin : g_halves
      logic at_or_below_v6;
      assign at_or_below_v6 = less_s3_q[i] | (equal_s3_q[i] & (less_s3_q[i+KEYS6] | equal_s3_q[i+KEYS6]));
      assign at_or_below = payload_s3_q.family ? at_or_below_v6 : at_or_below_v4;
    end else if (IPV6_EN) begin : g_v4_only
      assign at_or_below = at_or_below_v4 & ~payload_s3_q.family;
    end else begin : g_v4
      assign at_or_below = at_or_below_v4;
    end

    assign counted_s3[i] = at_or_below & (COUNT_W'(i) < count_s3_q);
  end

  // population count as an adder tree, to keep s3 shallow
  function automatic logic [COUNT_W-1:0] count_ones(input logic [KEYS4-1:0] bits);
    logic [FANOUT-1:0] padded;
    logic [7:0][1:0] pair;
    logic [3:0][2:0] quad;
    logic [1:0][3:0] octet;
    padded = {1'b0, bits};
    for (int i = 0; i < 8; i++) begin
      pair[i] = 2'(padded[2*i]) + 2'(padded[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      quad[i] = 3'(pair[2*i]) + 3'(pair[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      octet[i] = 4'(quad[2*i]) + 4'(quad[2*i+1]);
    end
    return octet[0] + octet[1];
  endfunction

  assign index_s3  = count_ones(counted_s3);
  assign child_s3  = child_s3_q[index_s3];
  assign result_s3 = result_s3_q[index_s3];

  // keep the longest result along the path
  always_comb begin
    payload_s3_next = payload_s3_q;
    if (control_s3_q.read) begin
      payload_s3_next.addr = child_s3;
      if (result_s3.valid && (!payload_s3_q.route.valid || result_s3.length > payload_s3_q.route.length)) begin
        payload_s3_next.route = result_s3;
      end
    end
  end

  // stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s1_q <= '0;
      control_s2_q <= '0;
      control_s3_q <= '0;
      valid_out_q  <= 1'b0;
      slot_out_q   <= 1'b0;
      probe_out_q  <= 1'b0;
    end else begin
      control_s1_q <= control_s0;
      control_s2_q <= control_s1_q;
      control_s3_q <= control_s2_q;
      valid_out_q  <= control_s3_q.valid;
      slot_out_q   <= control_s3_q.slot;
      probe_out_q  <= control_s3_q.probe;
    end
  end

  always_ff @(posedge clk) begin
    if (control_s0.valid | control_s0.slot) begin
      payload_s1_q <= payload_s0;
    end
    if (control_s1_q.valid | control_s1_q.slot) begin
      payload_s2_q <= payload_s1_q;
    end
    if (control_s2_q.valid | control_s2_q.slot) begin
      payload_s3_q <= payload_s2_next;
    end
    if (control_s3_q.valid | control_s3_q.slot) begin
      payload_out_q <= payload_s3_next;
    end
  end

  // read strobe, slot and address of the next level, a copy for every group of its bank
  // Each copy is loaded together with the output registers and drives one group of macros,
  // because a single register cannot reach every macro of a large bank in a cycle. The keep stops
  // synthesis from joining the copies again.
  if (LEVEL < LEVELS - 1) begin : g_next_bank
    localparam int GROUPS = bank_groups(LEVEL + 1);
    logic next_read;
    (* keep *) logic [GROUPS-1:0] read_q;
    (* keep *) logic [GROUPS-1:0] slot_q;
    (* keep *) logic [GROUPS-1:0][PTR_W-1:0] addr_q;

    // A probe is always a slot token, so a token that reads loads the output registers, and the
    // copies can take the next fields without the hold. The address copies are read only with
    // their strobe, so they load without the gate to zero.
    assign next_read = (control_s3_q.valid | control_s3_q.probe) & (IPV6_EN | ~payload_s3_next.family) &
        (payload_s3_next.height >= HEIGHT_W'(LEVELS - LEVEL - 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= '0;
        slot_q <= '0;
      end else begin
        read_q <= {GROUPS{next_read}};
        slot_q <= {GROUPS{control_s3_q.slot}};
      end
    end

    always_ff @(posedge clk) begin
      addr_q <= {GROUPS{payload_s3_next.addr}};
    end

    assign level_next_mem_read_q = BANK_COPIES'(read_q);
    assign level_next_mem_slot_q = BANK_COPIES'(slot_q);
    assign level_next_mem_addr_q = (BANK_COPIES * PTR_W)'(addr_q);
  end else begin : g_last
    assign level_next_mem_read_q = '0;
    assign level_next_mem_slot_q = '0;
    assign level_next_mem_addr_q = '0;
  end

  assign level_next_token_q = '{
          valid: valid_out_q,
          slot: slot_out_q,
          probe: probe_out_q,
          epoch: payload_out_q.epoch,
          vrf: payload_out_q.vrf,
          family: payload_out_q.family,
          key: payload_out_q.key,
          tag: payload_out_q.tag,
          hash: payload_out_q.hash
      };

  assign level_next_route_q = payload_out_q.route;
  assign level_next_uncorrectable_q = payload_out_q.uncorrectable;
  assign level_next_height_q = payload_out_q.height;
  assign level_next_addr_q = payload_out_q.addr;

endmodule
