package bf_tb_stim_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;

  typedef class bf_stimulus;

  // one route, the address filled in from an anchor after the draw
  class bf_route_item;
    rand bit family;
    rand int unsigned vrf_pick;
    rand int len;
    rand bit ecmp;
    rand int unsigned index;
    rand int unsigned anchor;
    rand int unsigned keep;

    bit allow_v6;
    bit fixed_family;
    bit wanted_family;
    int vrf_count;
    int groups_set;
    int nh_entries;
    int v4_anchors;
    int v6_anchors;
    bf_stimulus owner;
    bit [127:0] addr;

    constraint c_family {
      !allow_v6 -> family == 1'b0;
      fixed_family -> family == wanted_family;
    }

    constraint c_vrf {
      vrf_pick < vrf_count;
    }

    constraint c_length {
      if (family) len dist {0 := 2, 64 := 8, [1:63] :/ 90};
      else len dist {0 := 2, 32 := 8, [1:7] :/ 10, [8:31] :/ 80};
    }

    // a dist is taken as a hard constraint by Verilator, so every dist below is guarded by the condition
    // under which all of its values are legal
    constraint c_result {
      if (groups_set > 0) ecmp dist {1'b1 := 1, 1'b0 := 3};
      else !ecmp;
      ecmp -> index < groups_set;
      !ecmp -> index < nh_entries;
    }

    // the leading bits kept from the anchor, so that routes nest and share endpoints; the anchor
    // counts are two scalars because Verilator's solver cannot index an array by a rand field
    constraint c_anchor {
      anchor < (family ? v6_anchors : v4_anchors);
      keep <= ((len > 4) ? len - 4 : 0);
    }

    function void post_randomize();
      bit [127:0] noise;
      addr = owner.anchors[family][anchor];
      noise = bf_stimulus::random_address();
      if (family) begin
        for (int b = 0; b < 64; b++) if (63 - b >= keep) addr[64 + b] = noise[64 + b];
      end else begin
        for (int b = 0; b < 32; b++) if (31 - b >= keep) addr[b] = noise[b];
      end
      addr = prefix_clean(family, addr, len);
    endfunction

    function prefix_s prefix(bit [VRF_W-1:0] vrf);
      prefix_s p;
      p.vrf = vrf;
      p.family = family;
      p.len = len;
      p.addr = addr;
      p.ecmp = ecmp;
      p.index = NH_W'(index);
      return p;
    endfunction
  endclass

  typedef enum int {
    CHANGE_DELETE,
    CHANGE_RESULT,
    CHANGE_NEW
  } change_e;

  // one change of a random batch: a delete or a new result of a live route, or a new route, now and
  // then followed by a next-hop or group record
  class bf_change_item extends bf_route_item;
    rand change_e change;
    rand int unsigned pick;
    rand bit next_hop;
    rand bit group;
    rand int unsigned group_pick;

    int live_count;

    constraint c_change {
      if (live_count > 0) {
        change dist {CHANGE_DELETE := 25, CHANGE_RESULT := 15, CHANGE_NEW := 60};
        pick < live_count;
      } else {
        change == CHANGE_NEW;
      }
    }

    constraint c_extra {
      next_hop dist {1'b1 := 1, 1'b0 := 49};
      if (groups_set > 0) {
        group dist {1'b1 := 1, 1'b0 := 99};
        group_pick < groups_set;
      } else {
        !group;
      }
    }
  endclass

  // group size, members filled in after the draw
  class bf_group_item;
    rand int size;
    int nh_entries;
    members_t members;

    constraint c_size {
      size dist {1 := 11, [2:63] :/ 79, 64 := 10};
    }

    function void post_randomize();
      for (int m = 0; m < MEMBERS; m++) members[m] = 16'($urandom_range(nh_entries - 1));
    endfunction
  endclass

  // records and batches through the items above, lookup keys and requests by plain draws
  class bf_stimulus;
    bit [127:0] anchors[2][$];
    int nh_entries;
    int group_entries;
    bit [15:0] next_tag;
    bf_route_item route_item;
    bf_change_item change_item;
    bf_group_item group_item;

    function new(int anchor_count = 6);
      for (int f = 0; f < 2; f++)
        for (int i = 0; i < anchor_count; i++) anchors[f].push_back(random_address());
      anchors[0].push_back(128'h0);
      anchors[0].push_back(128'hFFFF_FFFF);
      anchors[1].push_back(128'h0);
      anchors[1].push_back({64'hFFFF_FFFF_FFFF_FFFF, 64'h0});
      nh_entries = (NH_ENTRIES < 512) ? NH_ENTRIES : 512;
      group_entries = (GROUP_ENTRIES < 32) ? GROUP_ENTRIES : 32;
      next_tag = 16'h0;
      route_item = new_route_item();
      change_item = new_change_item();
      group_item = new();
    endfunction

    // derived stimuli give their own length profile here
    virtual function bf_route_item new_route_item();
      bf_route_item item;
      item = new();
      return item;
    endfunction

    virtual function bf_change_item new_change_item();
      bf_change_item item;
      item = new();
      return item;
    endfunction

    static function bit [127:0] random_address();
      return {$urandom, $urandom, $urandom, $urandom};
    endfunction

    virtual function void setup_item(bf_route_item item, int vrf_count, bit allow_v6, int groups_set);
      item.owner = this;
      item.fixed_family = 1'b0;
      item.allow_v6 = allow_v6;
      item.vrf_count = vrf_count;
      item.groups_set = groups_set;
      item.nh_entries = nh_entries;
      item.v4_anchors = anchors[0].size();
      item.v6_anchors = anchors[1].size();
    endfunction

    virtual function prefix_s random_prefix(bit [VRF_W-1:0] vrf, bit family, int groups_set);
      setup_item(route_item, 1, 1'b1, groups_set);
      route_item.fixed_family = 1'b1;
      route_item.wanted_family = family;
      if (!route_item.randomize())
        check(1'b0, "stimulus: no route fits the constraints");
      return route_item.prefix(vrf);
    endfunction

    virtual function bit [127:0] random_key(bf_tables t, bit [VRF_W-1:0] vrf, bit family);
      int roll;
      bit [65:0] key;
      bit [127:0] noise;
      int candidates[$];
      roll = $urandom_range(99);
      noise = random_address();
      foreach (t.prefixes[i])
        if (t.prefixes[i].vrf == (vrf & VRF_MASK) && t.prefixes[i].family == family) candidates.push_back(i);
      if (candidates.size() == 0 || roll < 15) return noise;
      begin
        prefix_s p;
        bit [65:0] low;
        bit [65:0] high;
        bit [65:0] span;
        int pick;
        pick = $urandom_range(candidates.size() - 1);
        p = t.prefixes[candidates[pick]];
        low = prefix_low(p);
        high = prefix_high(p);
        span = high - low;
        if (roll < 25) key = low;
        else if (roll < 35) key = high - 1;
        else if (roll < 42) key = high;
        else if (roll < 50) key = low - 1;
        else key = low + ({$urandom, $urandom, $urandom} % span);
        if (family) key &= {2'b0, 64'hFFFF_FFFF_FFFF_FFFF};
        else key &= {34'b0, 32'hFFFF_FFFF};
        if (family) return {key[63:0], noise[63:0]};
        return {noise[127:32], key[31:0]};
      end
    endfunction

    function request_t random_request(bf_tables t, int vrfs[$], bit allow_v6);
      request_t q;
      bit [127:0] raw;
      int pick;
      raw = random_address();
      q = request_t'({raw, raw, raw});
      q.tag = next_tag;
      next_tag++;
      pick = $urandom_range(vrfs.size() - 1);
      q.vrf = VRF_W'(vrfs[pick]);
      q.family = allow_v6 ? 1'($urandom_range(1)) : 1'b0;
      q.protocol = 8'($urandom);
      q.src_port = 16'($urandom);
      q.dst_port = 16'($urandom);
      q.flow_hash = $urandom;
      q.src_addr = random_address();
      q.dst_addr = random_key(t, q.vrf, q.family);
      return q;
    endfunction

    function void fill_next_hops(bf_batch b, int count);
      for (int i = 0; i < count; i++) begin
        bf_record r;
        r = new(REC_NH_SET);
        r.nh_index = NH_W'(i);
        r.nh_data = $urandom;
        b.records.push_back(r);
      end
    endfunction

    function bf_record random_group(int group);
      bf_record r;
      group_item.nh_entries = nh_entries;
      if (!group_item.randomize()) check(1'b0, "stimulus: no group fits the constraints");
      r = new(REC_GROUP_SET);
      r.group = GROUP_W'(group);
      r.size = group_item.size;
      r.members = group_item.members;
      return r;
    endfunction

    function void fill_groups(bf_batch b, int count);
      for (int g = 0; g < count; g++) b.records.push_back(random_group(g));
    endfunction

    function bf_record route_add(prefix_s p);
      bf_record r;
      r = new(REC_ROUTE_ADD);
      r.vrf = p.vrf;
      r.family = p.family;
      r.addr = p.addr;
      r.len = p.len;
      r.ecmp = p.ecmp;
      r.index = p.index;
      return r;
    endfunction

    function bf_record route_delete(prefix_s p);
      bf_record r;
      r = new(REC_ROUTE_DEL);
      r.vrf = p.vrf;
      r.family = p.family;
      r.addr = p.addr;
      r.len = p.len;
      return r;
    endfunction

    // adds, deletes and changed results against the shadow state
    function bf_batch random_batch(bf_tables shadow, int vrfs[$], int routes, int groups_set, bit allow_v6,
                                   bit [BATCH_W-1:0] number);
      bf_batch b;
      bf_tables state;
      b = new(number);
      state = shadow.copy();
      setup_item(change_item, vrfs.size(), allow_v6, groups_set);
      for (int i = 0; i < routes; i++) begin
        bf_change_item c;
        prefix_s p;
        c = change_item;
        c.live_count = state.prefixes.size();
        if (!c.randomize()) begin
          check(1'b0, "stimulus: no change fits the constraints");
          break;
        end
        case (c.change)
          CHANGE_DELETE: begin
            p = state.prefixes[c.pick];
            b.records.push_back(route_delete(p));
            state.remove(p.vrf, p.family, p.addr, p.len);
          end
          CHANGE_RESULT: begin
            p = state.prefixes[c.pick];
            p.ecmp = c.ecmp;
            p.index = NH_W'(c.index);
            b.records.push_back(route_add(p));
            state.add(p);
          end
          default: begin
            p = c.prefix(VRF_W'(vrfs[c.vrf_pick]));
            b.records.push_back(route_add(p));
            state.add(p);
          end
        endcase
        if (c.next_hop) begin
          bf_record r;
          r = new(REC_NH_SET);
          r.nh_index = NH_W'($urandom_range(nh_entries - 1));
          r.nh_data = $urandom;
          b.records.push_back(r);
          state.nh[r.nh_index & NH_MASK] = r.nh_data;
        end
        if (c.group) b.records.push_back(random_group(c.group_pick));
      end
      b.fill_covers(shadow);
      return b;
    endfunction
  endclass

endpackage
