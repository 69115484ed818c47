module tb_build_tree;

  import bf_pkg::*;
  import bf_tb_cover_pkg::*;

  localparam longint WATCHDOG_CYCLES = 64'd4000000;
  localparam int RESERVE = 2;

  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] low;
    logic [KEY_W-1:0] high;
    logic [PLEN_W-1:0] length;
    route_t result;
  } prefix_t;

  logic clk;
  logic rst_n;

  logic op_valid;
  route_op_t op;
  logic op_high;
  logic op_ready;
  logic op_done;
  fail_reason_e op_fail;
  logic shadow_epoch;
  logic batch_begin;
  logic engine_idle;
  probe_t probe;
  logic probe_taken;
  probe_return_t [LEVELS-1:0] probe_return;
  node_write_t [LEVELS-1:0] write;
  logic [LEVELS-1:0] write_done;
  logic [LEVELS-1:0] alloc;
  logic [LEVELS-1:0] alloc_valid;
  logic [LEVELS-1:0] alloc_ok;
  logic [LEVELS-1:0][PTR_W-1:0] alloc_index;
  logic [LEVELS-1:0] retired_alloc;
  logic [LEVELS-1:0][PTR_W-1:0] retired_alloc_index;
  logic [LEVELS-1:0] replace;
  logic [LEVELS-1:0][PTR_W-1:0] replace_index;
  logic root_touched;
  logic [VRF_W-1:0] root_touched_vrf;
  logic root_touched_family;

  bf_build_tree u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid(op_valid),
    .op(op),
    .op_high(op_high),
    .op_ready(op_ready),
    .op_done(op_done),
    .op_fail(op_fail),
    .shadow_epoch(shadow_epoch),
    .batch_begin(batch_begin),
    .engine_idle(engine_idle),
    .probe(probe),
    .probe_taken(probe_taken),
    .probe_return(probe_return),
    .write(write),
    .write_done(write_done),
    .alloc(alloc),
    .alloc_valid(alloc_valid),
    .alloc_ok(alloc_ok),
    .alloc_index(alloc_index),
    .retired_alloc(retired_alloc),
    .retired_alloc_index(retired_alloc_index),
    .replace(replace),
    .replace_index(replace_index),
    .root_touched(root_touched),
    .root_touched_vrf(root_touched_vrf),
    .root_touched_family(root_touched_family)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // node banks and pool state
  node_t bank [LEVELS][int];
  bit used [LEVELS][int];
  bit fresh [LEVELS][int];
  bit active_reach [LEVELS][int];
  node_t active_image [LEVELS][int];
  int high_water [LEVELS];
  int free_list [LEVELS][$];
  int used_count [LEVELS];
  int limit [LEVELS];
  int free_at_begin [LEVELS];
  int batch_allocs [LEVELS];
  int batch_replaced [LEVELS];
  int replaced_list [LEVELS][$];
  int alloc_list [LEVELS][$];
  int preloaded [LEVELS][$];
  bit active_epoch;
  bit touched_vrf [int];

  // reference route tables
  prefix_t table_q[$];
  prefix_t saved_q[$];

  longint cycle;
  longint watchdog_at;
  int ops_failed;
  bit batch_failed;
  int errors;
  int checks;
  int unc_level;
  int unc_addr;
  int count_refused;
  int count_refused_in_run;
  int refused_level;

  function automatic int root_address(input bit epoch, input int vrf, input bit family);
    return (int'(epoch) << (VRF_IDX_W + 1)) | ((vrf & ((1 << VRF_IDX_W) - 1)) << 1) | int'(family);
  endfunction

  function automatic node_t read_node(input int level, input int addr);
    if (bank[level].exists(addr)) return bank[level][addr];
    return '0;
  endfunction

  function automatic bit fam6(input bit family);
    return IPV6_EN && family;
  endfunction

  function automatic int width_of(input bit family);
    return fam6(family) ? 64 : 32;
  endfunction

  function automatic logic [KEY_W-1:0] node_key(input node_t n, input int i, input bit family);
    logic [KEY_FIELD_W-1:0] shifted;
    if (fam6(family)) begin
      shifted = n.keys >> (KEY6_W * i);
      return shifted[KEY6_W-1:0];
    end
    shifted = n.keys >> (KEY4_W * i);
    return {{(KEY_W - KEY4_W) {1'b0}}, shifted[KEY4_W-1:0]};
  endfunction

  function automatic node_t set_node_key(input node_t n, input int i, input bit family, input logic [KEY_W-1:0] k);
    node_t r;
    logic [KEY_FIELD_W-1:0] mask;
    logic [KEY_FIELD_W-1:0] value;
    r = n;
    if (fam6(family)) begin
      mask = {{(KEY_FIELD_W - KEY6_W) {1'b0}}, {KEY6_W{1'b1}}} << (KEY6_W * i);
      value = {{(KEY_FIELD_W - KEY6_W) {1'b0}}, k} << (KEY6_W * i);
    end else begin
      mask = {{(KEY_FIELD_W - KEY4_W) {1'b0}}, {KEY4_W{1'b1}}} << (KEY4_W * i);
      value = {{(KEY_FIELD_W - KEY4_W) {1'b0}}, k[KEY4_W-1:0]} << (KEY4_W * i);
    end
    r.keys = (r.keys & ~mask) | value;
    return r;
  endfunction

  function automatic int child_index(input node_t n, input logic [KEY_W-1:0] k, input bit family);
    int c;
    c = 0;
    for (int i = 0; i < int'(n.header.count); i++) if (node_key(n, i, family) <= k) c++;
    return c;
  endfunction

  function automatic route_t longer(input route_t a, input route_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return (b.length > a.length) ? b : a;
  endfunction

  // longest result along the path in the bank image
  function automatic route_t tree_lookup(input bit epoch, input int vrf, input bit family, input logic [KEY_W-1:0] k);
    node_t n;
    route_t best;
    int level;
    int height;
    int idx;
    best = '0;
    n = read_node(0, root_address(epoch, vrf, family));
    height = int'(n.header.height);
    level = 0;
    for (int step = 0; step < LEVELS; step++) begin
      idx = child_index(n, k, family);
      best = longer(best, n.result[idx]);
      if (n.header.leaf || (level == 0 && height == 0)) break;
      level = (level == 0) ? LEVELS - height : level + 1;
      n = read_node(level, int'(n.child[idx]));
    end
    return best;
  endfunction

  function automatic route_t ref_lookup(input int vrf, input bit family, input logic [KEY_W-1:0] k);
    route_t best;
    best = '0;
    foreach (table_q[i]) begin
      if (int'(table_q[i].vrf) == vrf && table_q[i].family == family && table_q[i].low <= k && k < table_q[i].high)
        best = longer(best, table_q[i].result);
    end
    return best;
  endfunction

  function automatic bit same_route(input route_t a, input route_t b);
    if (!a.valid && !b.valid) return 1'b1;
    return a == b;
  endfunction

  task automatic check_key(input int vrf, input bit family, input logic [KEY_W-1:0] k, input string where);
    /*verilator no_inline_task*/
    route_t got;
    route_t want;
    logic [KEY_W-1:0] top;
    top = fam6(family) ? {1'b1, 64'h0} : {32'h0, 1'b1, 32'h0};
    if (k >= top) return;
    got = tree_lookup(!active_epoch, vrf, family, k);
    want = ref_lookup(vrf, family, k);
    checks++;
    if (!same_route(got, want)) begin
      errors++;
      $error("%s: vrf %0d family %0d key %h: tree %0d/%h/%0d want %0d/%h/%0d", where, vrf, family, k, got.valid,
             got.index, got.length, want.valid, want.index, want.length);
    end
  endtask

  // span common prefix length, -1 when no prefix covers the span
  function automatic int span_cpl(input logic [KEY_W:0] lo, input logic [KEY_W:0] hi, input bit family);
    logic [KEY_W:0] last;
    int w;
    if (hi[KEY_W]) return -1;
    last = hi - 1;
    w = width_of(family);
    if (lo[KEY_W-1:0] > last[KEY_W-1:0]) return -1;
    for (int i = 0; i < w; i++) begin
      if (lo[w-1-i] != last[w-1-i]) return i;
    end
    return w;
  endfunction

  // structure, placement rule and reachability of one tree
  task automatic check_tree(input bit epoch, input int vrf, input bit family, input bit shadow, input string where);
    /*verilator no_inline_task*/
    int stack_level[$];
    int stack_addr[$];
    logic [KEY_W:0] stack_lo[$];
    logic [KEY_W:0] stack_hi[$];
    node_t root;
    int height;
    int maxk;
    maxk = fam6(family) ? KEYS6 : KEYS4;
    root = read_node(0, root_address(epoch, vrf, family));
    height = int'(root.header.height);
    if (height > MAX_HEIGHT || (height != 0 && root.header.leaf)) begin
      errors++;
      $error("%s: root header leaf %0d height %0d", where, root.header.leaf, height);
      return;
    end
    stack_level.push_back(0);
    stack_addr.push_back(root_address(epoch, vrf, family));
    stack_lo.push_back('0);
    stack_hi.push_back({1'b1, {KEY_W{1'b0}}});
    while (stack_level.size() > 0) begin
      int level;
      int addr;
      logic [KEY_W:0] lo;
      logic [KEY_W:0] hi;
      node_t n;
      int count;
      int node_cpl;
      // a broken tree can fan out without end in zero time, where the cycle watchdog never fires
      if (errors > 200) $fatal(1, "%s: more than 200 errors, stopping", where);
      level = stack_level.pop_back();
      addr = stack_addr.pop_back();
      lo = stack_lo.pop_back();
      hi = stack_hi.pop_back();
      if (level >= LEVELS) begin
        errors++;
        $error("%s: path deeper than level 5", where);
        continue;
      end
      n = read_node(level, addr);
      count = int'(n.header.count);
      if (level > 0) begin
        if (!used[level].exists(addr)) begin
          errors++;
          $error("%s: level %0d node %0d reachable but free", where, level, addr);
        end
        if (shadow && !active_reach[level].exists(addr) && !fresh[level].exists(addr)) begin
          errors++;
          $error("%s: level %0d node %0d neither active nor new", where, level, addr);
        end
        if (int'(n.header.height) != LEVELS - 1 - level || n.header.leaf != (level == LEVELS - 1)) begin
          errors++;
          $error("%s: level %0d node %0d header leaf %0d height %0d", where, level, addr, n.header.leaf,
                 n.header.height);
        end
      end
      if (count > maxk) begin
        errors++;
        $error("%s: level %0d node %0d count %0d", where, level, addr, count);
        continue;
      end
      node_cpl = span_cpl(lo, hi, family);
      for (int i = 0; i <= count; i++) begin
        logic [KEY_W:0] slo;
        logic [KEY_W:0] shi;
        route_t r;
        slo = (i == 0) ? lo : {1'b0, node_key(n, i - 1, family)};
        shi = (i == count) ? hi : {1'b0, node_key(n, i, family)};
        if (slo >= shi) begin
          errors++;
          $error("%s: level %0d node %0d slot %0d span %h..%h out of order", where, level, addr, i, slo, shi);
        end
        r = n.result[i];
        if (r.valid) begin
          if (span_cpl(slo, shi, family) < int'(r.length) || node_cpl >= int'(r.length)) begin
            errors++;
            $error("%s: level %0d node %0d slot %0d holds /%0d against the rule (slot %0d node %0d)", where, level,
                   addr, i, r.length, span_cpl(slo, shi, family), node_cpl);
          end
        end
        if ((level == 0) ? (height != 0) : !n.header.leaf) begin
          stack_level.push_back((level == 0) ? LEVELS - height : level + 1);
          stack_addr.push_back(int'(n.child[i]));
          stack_lo.push_back(slo);
          stack_hi.push_back(shi);
        end
      end
    end
  endtask

  // nodes reachable from every active root, with their words
  task automatic snapshot_active();
    /*verilator no_inline_task*/
    node_t roots [int];
    for (int l = 0; l < LEVELS; l++) begin
      active_reach[l].delete();
      active_image[l].delete();
    end
    roots = bank[0];
    foreach (roots[addr]) begin
      if (((addr >> (VRF_IDX_W + 1)) & 1) == int'(active_epoch)) begin
        int stack_level[$];
        int stack_addr[$];
        node_t root;
        int height;
        root = roots[addr];
        active_image[0][addr] = root;
        height = int'(root.header.height);
        if (height == 0) continue;
        for (int i = 0; i <= int'(root.header.count); i++) begin
          stack_level.push_back(LEVELS - height);
          stack_addr.push_back(int'(root.child[i]));
        end
        while (stack_level.size() > 0) begin
          int level;
          int a;
          node_t n;
          level = stack_level.pop_back();
          a = stack_addr.pop_back();
          // a leaf whose header says otherwise would lead the walk past the last level without end
          if (level >= LEVELS) begin
            errors++;
            $error("active tree of root %0d deeper than level 5", addr);
            continue;
          end
          if (active_reach[level].exists(a)) continue;
          n = read_node(level, a);
          active_reach[level][a] = 1'b1;
          active_image[level][a] = n;
          if (!n.header.leaf) begin
            for (int i = 0; i <= int'(n.header.count); i++) begin
              stack_level.push_back(level + 1);
              stack_addr.push_back(int'(n.child[i]));
            end
          end
        end
      end
    end
  endtask

  task automatic check_active_unchanged(input string where);
    /*verilator no_inline_task*/
    for (int l = 0; l < LEVELS; l++) begin
      node_t image [int];
      image = active_image[l];
      foreach (image[a]) begin
        if (read_node(l, a) != image[a]) begin
          errors++;
          $error("%s: active level %0d node %0d changed", where, l, a);
        end
      end
    end
  endtask

  // memory, probe path and allocation model
  int probe_stage;
  longint probe_t0;
  probe_t probe_hold;
  int probe_addr;
  int probe_height;
  logic [LEVELS-1:0] probe_reads;
  longint write_hold_until [LEVELS];
  node_t ret_word [LEVELS];
  int ret_addr [LEVELS];
  longint ret_time [LEVELS];
  bit ret_pending [LEVELS];
  bit ret_unwritten [LEVELS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      probe_taken <= 1'b0;
      probe_return <= '0;
      write_done <= '0;
      alloc_valid <= '0;
      alloc_ok <= '0;
      alloc_index <= '0;
      probe_stage = 0;
      probe_reads = '0;
      for (int l = 0; l < LEVELS; l++) begin
        ret_pending[l] = 1'b0;
        write_hold_until[l] = 0;
      end
    end else begin
      int pos;
      cycle <= cycle + 1;
      pos = int'(cycle % 16);
      probe_taken <= 1'b0;
      write_done <= '0;
      alloc_valid <= '0;
      for (int l = 0; l < LEVELS; l++) probe_return[l] <= '0;

      // probe reads and bank writes in each bank's slot cycle
      for (int l = 0; l < LEVELS; l++) begin
        if (pos == (4 * l) % 16) begin
          if (probe_stage != 0 && cycle == probe_t0 + 1 + 4 * l && (l == 0 || probe_reads[l])) begin
            node_t w;
            int a;
            a = (l == 0) ? root_address(probe_hold.epoch, int'(probe_hold.vrf), probe_hold.family) : probe_addr;
            w = read_node(l, a);
            // A pool node that was never written holds whatever the macro powered up with, which the bank
            // decodes as uncorrectable, so the model answers it that way and the read itself is an error.
            ret_unwritten[l] = (l != 0) && !bank[l].exists(a);
            if (ret_unwritten[l]) begin
              errors++;
              $error("probe read of level %0d node %0d, which was never written", l, a);
            end
            ret_word[l] = w;
            ret_addr[l] = a;
            ret_time[l] = cycle + 2;
            ret_pending[l] = 1'b1;
            if (l == 0) begin
              probe_height = int'(w.header.height);
              probe_reads = '0;
              for (int m = 1; m < LEVELS; m++) probe_reads[m] = (probe_height != 0) && (m >= LEVELS - probe_height);
            end
            if (!w.header.leaf && !(l == 0 && probe_height == 0)) probe_addr = int'(w.child[child_index(w, probe_hold.key, probe_hold.family)]);
            if (l == LEVELS - 1 || (l == 0 && probe_height == 0)) probe_stage = 0;
          end else if (write[l].valid && (cycle >= write_hold_until[l])) begin
            int a;
            a = int'(write[l].addr);
            if (l == 0) begin
              if (((a >> (VRF_IDX_W + 1)) & 1) == int'(active_epoch)) begin
                errors++;
                $error("write to active root slot %0d", a);
              end
              touched_vrf[a] = 1'b1;
            end else begin
              if (active_reach[l].exists(a)) begin
                errors++;
                $error("write to active level %0d node %0d", l, a);
              end
              if (!fresh[l].exists(a)) begin
                errors++;
                $error("write to level %0d node %0d not allocated in this batch", l, a);
              end
            end
            bank[l][a] = write[l].word;
            write_done[l] <= 1'b1;
          end
        end
      end

      for (int l = 0; l < LEVELS; l++) begin
        if (ret_pending[l] && cycle == ret_time[l]) begin
          probe_return_t r;
          r.valid = 1'b1;
          r.addr = PTR_W'(ret_addr[l]);
          r.word = ret_word[l];
          r.uncorrectable = ((unc_level == l) && (unc_addr == ret_addr[l])) || ret_unwritten[l];
          probe_return[l] <= r;
          ret_pending[l] = 1'b0;
        end
      end

      // the slot token takes a waiting probe in frame cycle 15
      if (pos == 15 && probe.valid && probe_stage == 0) begin
        probe_taken <= 1'b1;
        probe_stage = 1;
        probe_t0 = cycle;
        probe_hold = probe;
        if (probe.epoch != !active_epoch) begin
          errors++;
          $error("probe of the active epoch");
        end
      end

      // allocation with a reserve per level
      for (int l = 1; l < LEVELS; l++) begin
        if (alloc[l]) begin
          int free_now;
          int above;
          bit ok;
          int idx;
          free_now = limit[l] - used_count[l];
          above = free_at_begin[l] - RESERVE;
          if (above < 0) above = 0;
          ok = (free_now > 0) && ((free_now - 1 >= RESERVE) || (batch_replaced[l] + above >= batch_allocs[l] + 1));
          if (!ok) begin
            count_refused++;
            refused_level = l;
            if (u_dut.u_seq.run_open_q || u_dut.u_seq.run_pass_q) count_refused_in_run++;
          end
          idx = 0;
          if (ok) begin
            if (free_list[l].size() > 0) idx = free_list[l].pop_front();
            else begin
              idx = high_water[l];
              high_water[l]++;
            end
            used[l][idx] = 1'b1;
            fresh[l][idx] = 1'b1;
            used_count[l]++;
            batch_allocs[l]++;
            alloc_list[l].push_back(idx);
          end
          alloc_valid[l] <= 1'b1;
          alloc_ok[l] <= ok;
          alloc_index[l] <= PTR_W'(idx);
        end
        if (replace[l]) begin
          int a;
          a = int'(replace_index[l]);
          if (!active_reach[l].exists(a) && !fresh[l].exists(a)) begin
            errors++;
            $error("replace of level %0d node %0d that is neither active nor new", l, a);
          end
          for (int i = 0; i < replaced_list[l].size(); i++) begin
            if (replaced_list[l][i] == a) begin
              errors++;
              $error("level %0d node %0d replaced twice", l, a);
            end
          end
          batch_replaced[l]++;
          replaced_list[l].push_back(a);
        end
      end

      if (cycle > watchdog_at) begin
        $error("watchdog");
        $finish;
      end
    end
  end

  // ops answered, probes taken and leaves allocated, for the leaf-run checks
  int count_done;
  int count_done_failed;
  int count_probe;
  int count_leaf_alloc;
  int count_merge;
  int count_run;
  fail_reason_e first_fail;
  int count_other_fail;
  always @(posedge clk) begin
    if (rst_n) begin
      if (op_done) count_done++;
      if (op_done && op_fail != FAIL_NONE) begin
        count_done_failed++;
        if (first_fail == FAIL_NONE) first_fail = op_fail;
        else if (op_fail != first_fail) count_other_fail++;
      end
      if (probe.valid && probe_taken) count_probe++;
      if (alloc[LEVELS-1]) count_leaf_alloc++;
      if (u_dut.u_seq.merge_write_q) count_merge++;
      if (u_dut.u_seq.state_q == u_dut.u_seq.ST_RUN_OPEN) count_run++;
    end
  end

  // events seen in the engine, for the summary
  int count_split;
  int count_tri;
  int count_shift;
  int count_rebalance;
  int count_join;
  int count_separator;
  int count_lower;
  int separator_level;
  int count_separator_drain;
  int count_separator_stale;
  bit lower_last;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_sep.top_write) begin
        count_separator++;
        separator_level = int'(u_dut.u_sep.sep_level_q);
        coverage().sample_separator(separator_level);
      end
      if (u_dut.u_join.lower_go) begin
        count_lower++;
        coverage().sample_engine(ENGINE_ROOT_LOWERED);
      end
      if (u_dut.u_sep.sep_path_drain) count_separator_drain++;
      if (u_dut.u_sep.sep_seq_done && u_dut.u_sep.drained_q && (|u_dut.u_sep.stale_q)) count_separator_stale++;
      if (u_dut.u_split.link_push) begin
        count_split++;
        coverage().sample_engine(ENGINE_SPLIT);
      end
      if (u_dut.u_split.tri_push && (u_dut.u_split.tri_out == u_dut.u_split.tri_out_second_q)) begin
        count_tri++;
        coverage().sample_engine(ENGINE_THREE_WAY_SPLIT);
      end
      if (u_dut.u_shift.link_go && !u_dut.u_shift.underflow_q) begin
        count_shift++;
        coverage().sample_engine(ENGINE_SHIFT);
      end
      if (u_dut.u_shift.link_go && u_dut.u_shift.underflow_q) begin
        count_rebalance++;
        coverage().sample_engine(ENGINE_REBALANCE);
      end
      if (u_dut.join_seq_replace_abandon && !lower_last) begin
        count_join++;
        coverage().sample_engine(ENGINE_JOIN);
      end
      lower_last = u_dut.u_join.lower_go;
    end
  end

  // batches
  task automatic begin_batch();
    /*verilator no_inline_task*/
    while (!engine_idle) @(posedge clk);
    retire_allocs();
    snapshot_active();
    for (int l = 0; l < LEVELS; l++) begin
      fresh[l].delete();
      replaced_list[l].delete();
      free_at_begin[l] = limit[l] - used_count[l];
      batch_allocs[l] = 0;
      batch_replaced[l] = 0;
    end
    saved_q = table_q;
    batch_failed = 1'b0;
    shadow_epoch <= !active_epoch;
    batch_begin <= 1'b1;
    @(posedge clk);
    batch_begin <= 1'b0;
    @(posedge clk);
  endtask

  // replay copies every active root slot into the shadow copy
  task automatic replay_roots();
    /*verilator no_inline_task*/
    node_t roots [int];
    roots = bank[0];
    foreach (roots[addr]) begin
      int twin;
      twin = addr ^ (1 << (VRF_IDX_W + 1));
      if (((addr >> (VRF_IDX_W + 1)) & 1) == int'(active_epoch)) bank[0][twin] = roots[addr];
      else if (!roots.exists(twin)) bank[0][addr] = '0;
    end
  endtask

  // The pool gives up the batch's allocation log after a commit or an abort, one node a cycle per
  // level. Nodes that a test placed in the banks directly are given up as if an earlier batch had
  // allocated them.
  task automatic retire_allocs();
    /*verilator no_inline_task*/
    int list [LEVELS][$];
    int most;
    most = 0;
    for (int l = 1; l < LEVELS; l++) begin
      list[l] = alloc_list[l];
      for (int i = 0; i < preloaded[l].size(); i++) list[l].push_back(preloaded[l][i]);
      if (list[l].size() > most) most = list[l].size();
    end
    for (int i = 0; i < most; i++) begin
      for (int l = 1; l < LEVELS; l++) begin
        retired_alloc[l] <= i < list[l].size();
        retired_alloc_index[l] <= (i < list[l].size()) ? PTR_W'(list[l][i]) : '0;
      end
      @(posedge clk);
    end
    retired_alloc <= '0;
    for (int l = 0; l < LEVELS; l++) begin
      alloc_list[l].delete();
      preloaded[l].delete();
    end
    @(posedge clk);
  endtask

  task automatic end_batch(input bit commit, input string where);
    /*verilator no_inline_task*/
    while (!engine_idle) @(posedge clk);
    repeat (2) @(posedge clk);
    check_active_unchanged(where);
    if (commit && !batch_failed) begin
      active_epoch = !active_epoch;
      for (int l = 1; l < LEVELS; l++) begin
        int list[$];
        list = replaced_list[l];
        foreach (list[i]) begin
          int a;
          a = list[i];
          if (used[l].exists(a)) begin
            used[l].delete(a);
            used_count[l]--;
            free_list[l].push_back(a);
          end
        end
      end
    end else begin
      for (int l = 1; l < LEVELS; l++) begin
        int list[$];
        list = alloc_list[l];
        foreach (list[i]) begin
          int a;
          a = list[i];
          if (used[l].exists(a)) begin
            used[l].delete(a);
            used_count[l]--;
            free_list[l].push_back(a);
          end
        end
      end
      table_q = saved_q;
    end
    retire_allocs();
    replay_roots();
    snapshot_active();
    for (int l = 0; l < LEVELS; l++) fresh[l].delete();
  endtask

  function automatic prefix_t make_prefix(input int vrf, input bit family, input logic [63:0] addr, input int length,
                                          input logic [NH_W-1:0] index);
    prefix_t p;
    int w;
    logic [KEY_W-1:0] size;
    w = width_of(family);
    p = '0;
    p.vrf = VRF_W'(vrf);
    p.family = family;
    p.length = PLEN_W'(length);
    size = KEY_W'(1) << (w - length);
    if (w == 32) addr = addr & 64'h0000_0000_ffff_ffff;
    p.low = {1'b0, addr} & ~(size - 1);
    p.high = p.low + size;
    p.result.valid = 1'b1;
    p.result.ecmp = index[0];
    p.result.index = index;
    p.result.length = PLEN_W'(length);
    return p;
  endfunction

  function automatic bit contains(input prefix_t outer, input prefix_t inner);
    return outer.vrf == inner.vrf && outer.family == inner.family && outer.low <= inner.low
        && inner.high <= outer.high;
  endfunction

  function automatic route_t cover_of(input prefix_t p);
    route_t best;
    best = '0;
    foreach (table_q[i]) begin
      if (contains(table_q[i], p) && table_q[i].length < p.length) best = longer(best, table_q[i].result);
    end
    return best;
  endfunction

  function automatic int find_prefix(input prefix_t p);
    foreach (table_q[i]) begin
      if (table_q[i].vrf == p.vrf && table_q[i].family == p.family && table_q[i].low == p.low
          && table_q[i].length == p.length)
        return i;
    end
    return -1;
  endfunction

  task automatic check_around(input prefix_t p, input string where);
    /*verilator no_inline_task*/
    check_key(int'(p.vrf), p.family, p.low, where);
    if (p.low != 0) check_key(int'(p.vrf), p.family, p.low - 1, where);
    check_key(int'(p.vrf), p.family, p.low + 1, where);
    check_key(int'(p.vrf), p.family, p.high, where);
    check_key(int'(p.vrf), p.family, p.high - 1, where);
    check_key(int'(p.vrf), p.family, p.high + 1, where);
    check_key(int'(p.vrf), p.family, p.low + ((p.high - p.low) >> 1), where);
  endtask

  function automatic logic [KEY_W-1:0] random_key(input bit family);
    logic [63:0] r;
    r = {$urandom(), $urandom()};
    if (fam6(family)) return {1'b0, r};
    return {33'h0, r[31:0]};
  endfunction

  // every endpoint neighbourhood and random keys of one tree
  task automatic check_all(input int vrf, input bit family, input int random_keys, input string where);
    /*verilator no_inline_task*/
    foreach (table_q[i]) begin
      if (int'(table_q[i].vrf) == vrf && table_q[i].family == family) check_around(table_q[i], where);
    end
    for (int i = 0; i < random_keys; i++) check_key(vrf, family, random_key(family), where);
    check_tree(!active_epoch, vrf, family, 1'b1, where);
  endtask

  function automatic route_op_t route_op(input prefix_t p, input bit remove, input route_t cover_route);
    route_op_t o;
    o = '0;
    o.remove = remove;
    o.vrf = p.vrf;
    o.family = p.family;
    o.low = p.low;
    o.high = p.high;
    o.result = p.result;
    o.cover_result = cover_route;
    if (remove) begin
      o.result.valid = 1'b1;
      o.result.length = p.length;
    end
    return o;
  endfunction

  // one endpoint event offered until the engine takes it
  task automatic offer(input route_op_t o, input bit high);
    /*verilator no_inline_task*/
    // op_ready is sampled at the falling edge before the edge that takes the event, so the event is offered
    // exactly once; a caller that returns from a falling edge must not wait for the next one
    if (clk) @(negedge clk);
    op <= o;
    op_high <= high;
    op_valid <= 1'b1;
    while (!op_ready) @(negedge clk);
    @(posedge clk);
    op_valid <= 1'b0;
  endtask

  // one op through the engine as its low and high endpoint events; returns its fail reason
  task automatic apply(input prefix_t p, input bit remove, input route_t cover_route, output fail_reason_e fail);
    /*verilator no_inline_task*/
    route_op_t o;
    o = route_op(p, remove, cover_route);
    offer(o, 1'b0);
    offer(o, 1'b1);
    forever begin
      @(negedge clk);
      if (op_done) break;
    end
    fail = op_fail;
    if (fail != FAIL_NONE) batch_failed = 1'b1;
  endtask


  // routes sent as the sorter sends them, every endpoint event back to back in key order, with arrival
  // order breaking ties; returns the number of failed ops
  task automatic apply_mixed(input prefix_t routes[$], input bit removes[$], output int failed);
    /*verilator no_inline_task*/
    int order[$];
    int done_at_start;
    int failed_at_start;
    route_op_t ops[$];
    prefix_t saved[$];
    saved = table_q;
    foreach (routes[i]) begin
      int at;
      at = find_prefix(routes[i]);
      if (removes[i]) begin
        if (at >= 0) table_q.delete(at);
      end else if (at >= 0) begin
        table_q[at] = routes[i];
      end else begin
        table_q.push_back(routes[i]);
      end
    end
    foreach (routes[i]) ops.push_back(route_op(routes[i], removes[i], removes[i] ? cover_of(routes[i]) : '0));
    for (int e = 0; e < 2 * routes.size(); e++) begin
      int at;
      at = order.size();
      for (int j = 0; j < order.size(); j++) begin
        prefix_t a;
        prefix_t b;
        logic [KEY_W-1:0] ka;
        logic [KEY_W-1:0] kb;
        a = routes[e / 2];
        b = routes[order[j] / 2];
        ka = (e % 2) ? a.high : a.low;
        kb = (order[j] % 2) ? b.high : b.low;
        if ({a.vrf, a.family, ka} < {b.vrf, b.family, kb}) begin
          at = j;
          break;
        end
      end
      order.insert(at, e);
    end
    done_at_start = count_done;
    failed_at_start = count_done_failed;
    foreach (order[i]) offer(ops[order[i] / 2], 1'(order[i] % 2));
    while (count_done < done_at_start + routes.size()) @(posedge clk);
    failed = count_done_failed - failed_at_start;
    if (failed != 0) begin
      batch_failed = 1'b1;
      table_q = saved;
    end
  endtask

  task automatic apply_sorted(input prefix_t routes[$], output int failed);
    /*verilator no_inline_task*/
    bit removes[$];
    foreach (routes[i]) removes.push_back(1'b0);
    apply_mixed(routes, removes, failed);
  endtask

  // add or replace a route, with the reference updated on success
  task automatic add_route(input prefix_t p, input fail_reason_e expect_fail, input bit check);
    /*verilator no_inline_task*/
    fail_reason_e fail;
    int at;
    apply(p, 1'b0, '0, fail);
    if (fail != expect_fail) begin
      errors++;
      $error("add %h/%0d vrf %0d: fail %s, expected %s", p.low, p.length, p.vrf, fail.name(), expect_fail.name());
    end
    if (fail != FAIL_NONE) begin
      ops_failed++;
      return;
    end
    at = find_prefix(p);
    if (at >= 0) table_q[at] = p;
    else table_q.push_back(p);
    if (check) begin
      while (!engine_idle) @(posedge clk);
      check_around(p, "add");
      for (int i = 0; i < 8; i++) check_key(int'(p.vrf), p.family, random_key(p.family), "add");
      check_tree(!active_epoch, int'(p.vrf), p.family, 1'b1, "add");
    end
  endtask

  task automatic delete_route(input prefix_t p, input fail_reason_e expect_fail, input bit check);
    /*verilator no_inline_task*/
    fail_reason_e fail;
    int at;
    route_t cover_route;
    at = find_prefix(p);
    if (at >= 0) table_q.delete(at);
    cover_route = cover_of(p);
    apply(p, 1'b1, cover_route, fail);
    if (fail != expect_fail) begin
      errors++;
      $error("delete %h/%0d vrf %0d: fail %s, expected %s", p.low, p.length, p.vrf, fail.name(),
             expect_fail.name());
    end
    if (fail != FAIL_NONE) begin
      ops_failed++;
      if (at >= 0) table_q.push_back(p);
      return;
    end
    if (check) begin
      while (!engine_idle) @(posedge clk);
      check_around(p, "delete");
      for (int i = 0; i < 8; i++) check_key(int'(p.vrf), p.family, random_key(p.family), "delete");
      check_tree(!active_epoch, int'(p.vrf), p.family, 1'b1, "delete");
    end
  endtask

  function automatic prefix_t v4(input int vrf, input logic [31:0] addr, input int length, input int nh);
    return make_prefix(vrf, 1'b0, {32'h0, addr}, length, NH_W'(nh));
  endfunction

  // world reset between test groups
  task automatic clear_world();
    /*verilator no_inline_task*/
    while (!engine_idle) @(posedge clk);
    retire_allocs();
    for (int l = 0; l < LEVELS; l++) begin
      bank[l].delete();
      used[l].delete();
      fresh[l].delete();
      free_list[l].delete();
      high_water[l] = 0;
      used_count[l] = 0;
      limit[l] = level_nodes(l);
    end
    table_q.delete();
    saved_q.delete();
    snapshot_active();
  endtask

  // a leaf of the given IPv4 keys with no results
  function automatic int preload_leaf(input logic [31:0] keys[$]);
    node_t n;
    int a;
    n = '0;
    n.header.leaf = 1'b1;
    n.header.count = COUNT_W'(keys.size());
    foreach (keys[i]) n = set_node_key(n, i, 1'b0, {33'h0, keys[i]});
    a = high_water[LEVELS-1];
    high_water[LEVELS-1]++;
    used[LEVELS-1][a] = 1'b1;
    used_count[LEVELS-1]++;
    preloaded[LEVELS-1].push_back(a);
    bank[LEVELS-1][a] = n;
    return a;
  endfunction

  // review case: two full leaves split into three, and the middle one lies inside a /8 that no slot holds
  task automatic test_review();
    /*verilator no_inline_task*/
    prefix_t a;
    prefix_t b;
    prefix_t c;
    node_t root;
    logic [31:0] left_keys[$];
    logic [31:0] right_keys[$];
    logic [31:0] ends[$];
    clear_world();
    a = v4(1, 32'h0a00_0000, 8, 100);
    b = v4(1, 32'h0a00_0000, 9, 101);
    c = v4(1, 32'h0a80_0000, 9, 102);
    left_keys = '{32'h0910_0000, 32'h0911_0000, 32'h0920_0000, 32'h0921_0000, 32'h0930_0000, 32'h0931_0000,
                  32'h0940_0000, 32'h0941_0000, 32'h0950_0000, 32'h0a00_0000, 32'h0a10_0000, 32'h0a11_0000,
                  32'h0a20_0000, 32'h0a21_0000, 32'h0a80_0000};
    right_keys = '{32'h0aa1_0000, 32'h0ab0_0000, 32'h0ab1_0000, 32'h0ac0_0000, 32'h0b00_0000, 32'h0c00_0000,
                   32'h0c01_0000, 32'h0c10_0000, 32'h0c11_0000, 32'h0c20_0000, 32'h0c21_0000, 32'h0c30_0000,
                   32'h0c31_0000, 32'h0c40_0000, 32'h0c41_0000};
    root = '0;
    root.header.height = 3'd1;
    root.header.count = 4'd1;
    root = set_node_key(root, 0, 1'b0, {33'h0, 32'h0aa0_0000});
    root.child[0] = PTR_W'(preload_leaf(left_keys));
    root.child[1] = PTR_W'(preload_leaf(right_keys));
    bank[0][root_address(active_epoch, 1, 1'b0)] = root;
    bank[0][root_address(!active_epoch, 1, 1'b0)] = root;
    snapshot_active();
    // every endpoint below is already a key, so nothing moves until the last add
    begin_batch();
    add_route(a, FAIL_NONE, 1'b1);
    add_route(b, FAIL_NONE, 1'b1);
    add_route(c, FAIL_NONE, 1'b1);
    ends = '{32'h0910_0000, 32'h0920_0000, 32'h0930_0000, 32'h0940_0000, 32'h0a10_0000, 32'h0a20_0000, 32'h0aa0_0000,
             32'h0ab0_0000, 32'h0c00_0000, 32'h0c10_0000, 32'h0c20_0000, 32'h0c30_0000, 32'h0c40_0000};
    foreach (ends[i]) add_route(v4(1, ends[i], 16, 200 + i), FAIL_NONE, 1'b1);
    add_route(v4(1, 32'h0ac0_0000, 10, 220), FAIL_NONE, 1'b1);
    end_batch(1'b1, "review");
    begin_batch();
    add_route(v4(1, 32'h0950_0000, 16, 221), FAIL_NONE, 1'b1);
    root = read_node(0, root_address(!active_epoch, 1, 1'b0));
    if (root.header.height != 1 || root.header.count != 2 || node_key(root, 0, 1'b0) != {33'h0, 32'h0a00_0000}
        || node_key(root, 1, 1'b0) != {33'h0, 32'h0b00_0000}) begin
      errors++;
      $error("review: the leaves did not split into three at 10.0.0.0 and 11.0.0.0 (height %0d, count %0d)",
             root.header.height, root.header.count);
    end
    end_batch(1'b1, "review");
    check_all(1, 1'b0, 256, "review");
    begin_batch();
    delete_route(b, FAIL_NONE, 1'b1);
    check_key(1, 1'b0, {33'h0, 32'h0a40_0001}, "review");
    check_key(1, 1'b0, {33'h0, 32'h0a50_0001}, "review");
    end_batch(1'b1, "review");
    check_all(1, 1'b0, 256, "review");
    begin_batch();
    delete_route(c, FAIL_NONE, 1'b1);
    delete_route(a, FAIL_NONE, 1'b1);
    end_batch(1'b1, "review");
    check_all(1, 1'b0, 256, "review");
  endtask

  // equal results on adjacent equal-length routes
  task automatic test_adjacent();
    /*verilator no_inline_task*/
    prefix_t p1;
    prefix_t p2;
    prefix_t inner;
    clear_world();
    begin_batch();
    p1 = v4(2, 32'h0a00_0100, 24, 5);
    p2 = v4(2, 32'h0a00_0200, 24, 5);
    add_route(p1, FAIL_NONE, 1'b1);
    add_route(p2, FAIL_NONE, 1'b1);
    end_batch(1'b1, "adjacent");
    begin_batch();
    delete_route(p2, FAIL_NONE, 1'b1);
    check_key(2, 1'b0, {33'h0, 32'h0a00_0209}, "adjacent");
    end_batch(1'b1, "adjacent");
    begin_batch();
    add_route(p2, FAIL_NONE, 1'b1);
    delete_route(p1, FAIL_NONE, 1'b1);
    check_key(2, 1'b0, {33'h0, 32'h0a00_0109}, "adjacent");
    end_batch(1'b1, "adjacent");
    // a delete that ends at the shared endpoint must keep it
    begin_batch();
    add_route(p1, FAIL_NONE, 1'b1);
    inner = v4(2, 32'h0a00_0200, 25, 7);
    add_route(inner, FAIL_NONE, 1'b1);
    end_batch(1'b1, "adjacent");
    begin_batch();
    delete_route(inner, FAIL_NONE, 1'b1);
    end_batch(1'b1, "adjacent");
    begin_batch();
    delete_route(p2, FAIL_NONE, 1'b1);
    check_key(2, 1'b0, {33'h0, 32'h0a00_0209}, "adjacent");
    end_batch(1'b1, "adjacent");
    check_all(2, 1'b0, 64, "adjacent");
  endtask

  // default route and the top address
  task automatic test_edges();
    /*verilator no_inline_task*/
    prefix_t d;
    prefix_t top;
    clear_world();
    begin_batch();
    d = v4(3, 32'h0, 0, 7);
    top = v4(3, 32'hffff_ffff, 32, 8);
    add_route(d, FAIL_NONE, 1'b1);
    add_route(top, FAIL_NONE, 1'b1);
    add_route(v4(3, 32'h0, 32, 9), FAIL_NONE, 1'b1);
    add_route(v4(3, 32'h8000_0000, 1, 10), FAIL_NONE, 1'b1);
    end_batch(1'b1, "edges");
    check_all(3, 1'b0, 64, "edges");
    begin_batch();
    delete_route(d, FAIL_NONE, 1'b1);
    delete_route(top, FAIL_NONE, 1'b1);
    end_batch(1'b1, "edges");
    check_all(3, 1'b0, 64, "edges");
    begin_batch();
    add_route(d, FAIL_NONE, 1'b1);
    end_batch(1'b1, "edges");
    check_all(3, 1'b0, 64, "edges");
  endtask

  // deletes that join neighbouring ranges across leaf boundaries
  task automatic test_leaf_boundary();
    /*verilator no_inline_task*/
    prefix_t outer;
    prefix_t run [$];
    int joins_before;
    clear_world();
    outer = v4(5, 32'h0b00_0000, 16, 60);
    begin_batch();
    add_route(outer, FAIL_NONE, 1'b1);
    for (int i = 0; i < 40; i++) begin
      run.push_back(v4(5, 32'h0b00_0000 + 32'(i) * 32'h100, 24, 61 + i % 2));
      add_route(run[i], FAIL_NONE, 1'b1);
    end
    end_batch(1'b1, "leaf boundary");
    check_all(5, 1'b0, 128, "leaf boundary");
    joins_before = count_join;
    for (int i = 0; i < 40; i++) begin
      begin_batch();
      delete_route(run[i], FAIL_NONE, 1'b1);
      end_batch(1'b1, "leaf boundary");
      check_all(5, 1'b0, 32, "leaf boundary");
    end
    if (count_join == joins_before) begin
      errors++;
      $error("leaf boundary: no leaf was joined");
    end else begin
      coverage().sample_corner(CORNER_DELETE_ACROSS_LEAF_BOUNDARY);
    end
  endtask

  // nested adds and deletes across splits
  task automatic test_nested();
    /*verilator no_inline_task*/
    prefix_t outer;
    prefix_t inner [$];
    clear_world();
    outer = v4(4, 32'h0a00_0000, 8, 50);
    begin_batch();
    add_route(outer, FAIL_NONE, 1'b1);
    for (int i = 0; i < 40; i++) begin
      prefix_t p;
      p = v4(4, 32'h0a00_0000 + ($urandom() & 32'h00ff_ff00), 16 + ($urandom() % 9), 1000 + i);
      if (find_prefix(p) < 0) begin
        inner.push_back(p);
        add_route(p, FAIL_NONE, 1'b1);
      end
    end
    end_batch(1'b1, "nested");
    check_all(4, 1'b0, 128, "nested");
    begin_batch();
    for (int i = 0; i < inner.size(); i += 3) delete_route(inner[i], FAIL_NONE, 1'b1);
    end_batch(1'b1, "nested");
    check_all(4, 1'b0, 128, "nested");
    begin_batch();
    delete_route(outer, FAIL_NONE, 1'b1);
    end_batch(1'b1, "nested");
    check_all(4, 1'b0, 128, "nested");
    begin_batch();
    add_route(outer, FAIL_NONE, 1'b1);
    for (int i = 1; i < inner.size(); i += 3) delete_route(inner[i], FAIL_NONE, 1'b1);
    end_batch(1'b1, "nested");
    check_all(4, 1'b0, 128, "nested");
  endtask

  // A leaf made in one batch is touched in each of the following batches, first to copy it and then
  // again after a route of another VRF has emptied the path cache, so that the second touch finds
  // the copy through a probe return. Every batch must allocate exactly one leaf. Freed leaves come
  // back through the pool in later batches, and every fourth batch is aborted.
  localparam int FRESH_BATCHES = 40;

  int count_fresh_walk;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_path.walk_load && u_dut.u_path.walk_ret_fresh && (int'(u_dut.u_path.walk_q) == LEVELS - 1))
      count_fresh_walk++;
  end

  task automatic test_fresh();
    /*verilator no_inline_task*/
    int walks;
    clear_world();
    begin_batch();
    for (int i = 0; i < 12; i++) add_route(v4(2, 32'h0a00_0000 + (i << 9), 24, 600 + i), FAIL_NONE, 1'b1);
    end_batch(1'b1, "fresh base");
    if (read_node(0, root_address(active_epoch, 2, 1'b0)).header.height != 1) begin
      errors++;
      $error("fresh: the base tree has height %0d, expected 1",
             read_node(0, root_address(active_epoch, 2, 1'b0)).header.height);
    end
    walks = count_fresh_walk;
    for (int b = 0; b < FRESH_BATCHES; b++) begin
      prefix_t x;
      prefix_t y;
      bit commit;
      commit = (b % 4) != 3;
      x = v4(2, 32'h0a00_0100, 25, 700 + b);
      y = v4(3, 32'h1400_0000 + (b << 8), 24, 800 + b);
      begin_batch();
      add_route(x, FAIL_NONE, 1'b1);
      add_route(y, FAIL_NONE, 1'b1);
      delete_route(x, FAIL_NONE, 1'b1);
      delete_route(y, FAIL_NONE, 1'b1);
      if (batch_allocs[LEVELS-1] != 1 || batch_replaced[LEVELS-1] != 1) begin
        errors++;
        $error("fresh batch %0d: %0d leaves allocated and %0d replaced, expected one each", b,
               batch_allocs[LEVELS-1], batch_replaced[LEVELS-1]);
      end
      for (int l = 1; l < LEVELS - 1; l++) begin
        if (batch_allocs[l] != 0) begin
          errors++;
          $error("fresh batch %0d: %0d nodes allocated at level %0d", b, batch_allocs[l], l);
        end
      end
      end_batch(commit, "fresh");
      check_all(2, 1'b0, 64, "fresh");
    end
    if (count_fresh_walk - walks < FRESH_BATCHES) begin
      errors++;
      $error("fresh: %0d leaves of this batch reached through probe returns in %0d batches",
             count_fresh_walk - walks, FRESH_BATCHES);
    end
    $display("fresh: %0d batches, %0d leaves of the open batch reached through probe returns", FRESH_BATCHES,
             count_fresh_walk - walks);
  endtask

  // adjacent routes back to back in one batch, checked only at the end
  task automatic test_back_to_back();
    /*verilator no_inline_task*/
    clear_world();
    begin_batch();
    for (int i = 0; i < 64; i++) begin
      add_route(v4(5, 32'h0a01_0000 + (i << 16), 16, 400 + i), FAIL_NONE, 1'b0);
      add_route(v4(5, 32'h1e01_0000 + (i << 16), 16, 500 + i), FAIL_NONE, 1'b0);
    end
    end_batch(1'b1, "back to back");
    check_all(5, 1'b0, 256, "back to back");
    begin_batch();
    for (int i = 0; i < 64; i += 2) begin
      delete_route(v4(5, 32'h0a01_0000 + (i << 16), 16, 400 + i), FAIL_NONE, 1'b0);
      delete_route(v4(5, 32'h1e01_0000 + (i << 16), 16, 500 + i), FAIL_NONE, 1'b0);
    end
    end_batch(1'b1, "back to back");
    check_all(5, 1'b0, 256, "back to back");
  endtask

  // random batches; a batch never touches a prefix twice nor one that holds a prefix it deleted
  task automatic test_random(input int batches, input int ops_per_batch, input int vrfs, input bit check_each,
                            input bit dense);
    /*verilator no_inline_task*/
    clear_world();
    for (int b = 0; b < batches; b++) begin
      prefix_t deleted[$];
      prefix_t touched[$];
      begin_batch();
      for (int i = 0; i < ops_per_batch; i++) begin
        prefix_t p;
        bit family;
        bit remove;
        bit ok;
        int vrf;
        int length;
        logic [63:0] addr;
        int pick;
        vrf = $urandom() % vrfs;
        family = IPV6_EN ? ($urandom() % 4 == 0) : 1'b0;
        remove = (table_q.size() > 8) && ($urandom() % 3 == 0);
        if (remove) begin
          pick = $urandom() % table_q.size();
          p = table_q[pick];
        end else begin
          length = family ? ($urandom() % 65) : ($urandom() % 33);
          if ($urandom() % 16 == 0) length = $urandom() % 9;
          if (family) addr = {16'h2001, 8'($urandom() % 4), 8'h0, $urandom()};
          else if (dense) addr = {32'h0, 12'h0a0, 4'($urandom() % 2), 16'($urandom())};
          else addr = {32'h0, 8'(10 + $urandom() % 3), 24'($urandom())};
          if (dense && length < 12) length = 12 + $urandom() % 21;
          p = make_prefix(vrf, family, addr, length, NH_W'(dense ? $urandom() % 3 : $urandom()));
        end
        ok = 1'b1;
        foreach (touched[j]) if (touched[j].low == p.low && touched[j].length == p.length && touched[j].vrf == p.vrf
                                 && touched[j].family == p.family) ok = 1'b0;
        foreach (deleted[j]) if (contains(p, deleted[j])) ok = 1'b0;
        if (!ok) continue;
        touched.push_back(p);
        if (remove) begin
          deleted.push_back(p);
          delete_route(p, FAIL_NONE, check_each);
        end else begin
          add_route(p, FAIL_NONE, check_each);
        end
      end
      end_batch(1'b1, "random");
      for (int v = 0; v < vrfs; v++) begin
        check_all(v, 1'b0, 64, "random");
        if (IPV6_EN) check_all(v, 1'b1, 64, "random");
      end
    end
  endtask

  // exhaust the leaf level one committed add at a time, then deletes must pass through the reserve
  task automatic test_pool();
    /*verilator no_inline_task*/
    prefix_t added[$];
    int k;
    bit full;
    clear_world();
    limit[LEVELS-1] = 12;
    full = 1'b0;
    k = 0;
    while (!full && k < 400) begin
      prefix_t p;
      fail_reason_e fail;
      p = v4(6, 32'h0a00_0000 + (k << 12), 20, 600 + k);
      begin_batch();
      apply(p, 1'b0, '0, fail);
      if (fail == FAIL_POOL) begin
        full = 1'b1;
        end_batch(1'b0, "pool abort");
      end else begin
        if (fail != FAIL_NONE) begin
          errors++;
          $error("pool: fail %s", fail.name());
        end
        table_q.push_back(p);
        added.push_back(p);
        end_batch(1'b1, "pool");
      end
      k++;
    end
    if (!full) begin
      errors++;
      $error("pool: the leaf level never ran out");
    end
    $display("pool: %0d routes, level 5 holds %0d of %0d nodes", added.size(), used_count[LEVELS-1],
             limit[LEVELS-1]);
    check_all(6, 1'b0, 128, "pool full");
    // a batch may copy as many nodes as the reserve holds, so each delete commits on its own
    for (int i = 0; i < added.size(); i += 2) begin
      begin_batch();
      delete_route(added[i], FAIL_NONE, 1'b1);
      end_batch(1'b1, "pool deletes");
    end
    check_all(6, 1'b0, 128, "pool deletes");
  endtask

  // A sorted run that needs more leaves than the pool holds. The batch must fail with the pool reason,
  // answer every op, and leave the active tree, the pool and the shadow tree as they were.
  task automatic test_pool_run();
    prefix_t base[$];
    prefix_t run[$];
    int free_before[LEVELS];
    int failed;
    int refused;
    int refused_in_run;
    int done;
    fail_reason_e expect_fail;
    clear_world();
    begin_batch();
    for (int i = 0; i < 10; i++) begin
      base.push_back(v4(15, 32'h0a00_0000 + 32'(i) * 32'h1_0000, 16, 1700 + i));
      add_route(base[i], FAIL_NONE, 1'b0);
    end
    end_batch(1'b1, "pool run base");
    check_all(15, 1'b0, 64, "pool run base");

    // two leaves above the reserve
    limit[LEVELS-1] = used_count[LEVELS-1] + RESERVE + 2;
    for (int l = 0; l < LEVELS; l++) free_before[l] = limit[l] - used_count[l];
    for (int i = 0; i < 48; i++) run.push_back(v4(15, 32'h0a00_1000 + 32'(i) * 32'h20, 28, 1800 + i));
    begin_batch();
    refused = count_refused;
    refused_in_run = count_refused_in_run;
    done = count_done;
    first_fail = FAIL_NONE;
    count_other_fail = 0;
    apply_sorted(run, failed);
    while (!engine_idle) @(posedge clk);
    expect_fail = (count_refused != refused) ? FAIL_POOL : FAIL_NONE;
    if (count_refused_in_run == refused_in_run) begin
      errors++;
      $error("pool run: no allocation was refused while a leaf run was open (%0d refused in all)",
             count_refused - refused);
    end
    if (expect_fail == FAIL_NONE || failed == 0 || first_fail != expect_fail || count_other_fail != 0) begin
      errors++;
      $error("pool run: %0d of %0d ops failed, first reason %s and %0d other reasons, expected %s", failed,
             count_done - done, first_fail.name(), count_other_fail, expect_fail.name());
    end
    end_batch(1'b0, "pool run abort");
    check_free_counts(free_before, "pool run abort");
    check_all(15, 1'b0, 128, "pool run abort");

    // the same run once the level has room
    limit[LEVELS-1] = level_nodes(LEVELS-1);
    begin_batch();
    apply_sorted(run, failed);
    if (failed != 0) begin
      errors++;
      $error("pool run retry: %0d ops failed", failed);
    end
    end_batch(1'b1, "pool run retry");
    check_all(15, 1'b0, 128, "pool run retry");

    // Host routes in sorted chunks fill one batch until the level above the leaves runs out. Most
    // nodes it takes on the way were never written before.
    clear_world();
    limit[LEVELS-2] = 24;
    for (int l = 0; l < LEVELS; l++) free_before[l] = limit[l] - used_count[l];
    begin_batch();
    refused = count_refused;
    refused_in_run = count_refused_in_run;
    first_fail = FAIL_NONE;
    count_other_fail = 0;
    failed = 0;
    begin
      logic [31:0] key;
      int added;
      key = 32'h4000_0000;
      added = 0;
      while (failed == 0 && added < 4000) begin
        run.delete();
        for (int k = 0; k < 32; k++) begin
          key += 32'($urandom_range(1000, 2));
          run.push_back(v4(16, key, 32, 1900 + k));
        end
        apply_sorted(run, failed);
        added += run.size();
      end
      while (!engine_idle) @(posedge clk);
      expect_fail = (count_refused != refused) ? FAIL_POOL : FAIL_NONE;
      $display("pool run: batch failed after %0d host routes, level %0d refused last", added, refused_level);
    end
    if (count_refused_in_run == refused_in_run || expect_fail == FAIL_NONE || first_fail != expect_fail
        || count_other_fail != 0) begin
      errors++;
      $error("pool host run: %0d allocations refused, %0d in a run, first reason %s and %0d other reasons, expected %s",
             count_refused - refused, count_refused_in_run - refused_in_run, first_fail.name(), count_other_fail,
             expect_fail.name());
    end
    end_batch(1'b0, "pool host run abort");
    check_free_counts(free_before, "pool host run abort");
    check_all(16, 1'b0, 128, "pool host run abort");
  endtask

  // probe that meets an uncorrectable word
  task automatic test_uncorrectable();
    /*verilator no_inline_task*/
    fail_reason_e fail;
    prefix_t p;
    clear_world();
    begin_batch();
    for (int i = 0; i < 40; i++) add_route(v4(7, 32'h0a00_0000 + (i << 16), 16, 800 + i), FAIL_NONE, 1'b0);
    end_batch(1'b1, "uncorrectable");
    begin_batch();
    unc_level = 0;
    unc_addr = root_address(!active_epoch, 7, 1'b0);
    p = v4(7, 32'h0c00_0000, 16, 900);
    apply(p, 1'b0, '0, fail);
    if (fail != FAIL_UNCORRECTABLE) begin
      errors++;
      $error("uncorrectable: fail %s", fail.name());
    end
    unc_level = -1;
    end_batch(1'b0, "uncorrectable");
    check_all(7, 1'b0, 64, "uncorrectable");
  endtask

  // a chain of empty nodes from a level down to a leaf
  function automatic int empty_chain(input int top_level);
    int prev;
    prev = -1;
    for (int m = LEVELS - 1; m >= top_level; m--) begin
      node_t e;
      int a;
      e = '0;
      e.header.leaf = (m == LEVELS - 1);
      e.header.height = HEIGHT_W'(LEVELS - 1 - m);
      if (prev >= 0) e.child[0] = PTR_W'(prev);
      a = high_water[m];
      high_water[m]++;
      used[m][a] = 1'b1;
      used_count[m]++;
      preloaded[m].push_back(a);
      bank[m][a] = e;
      prev = a;
    end
    return prev;
  endfunction

  // a full node with keys lo + step, lo + 2 step, ... and empty subtrees
  function automatic int full_node(input int level, input logic [KEY_W-1:0] lo, input logic [KEY_W-1:0] step);
    node_t n;
    int a;
    n = '0;
    n.header.leaf = (level == LEVELS - 1);
    n.header.height = HEIGHT_W'(LEVELS - 1 - level);
    n.header.count = COUNT_W'(KEYS4);
    for (int i = 0; i < KEYS4; i++) n = set_node_key(n, i, 1'b0, lo + step * KEY_W'(i + 1));
    if (!n.header.leaf) begin
      for (int i = 0; i <= KEYS4; i++) n.child[i] = PTR_W'(empty_chain(level + 1));
    end
    a = high_water[level];
    high_water[level]++;
    used[level][a] = 1'b1;
    used_count[level]++;
    preloaded[level].push_back(a);
    bank[level][a] = n;
    return a;
  endfunction

  // a hand-built tree with one full path from the root to a leaf, and a full right neighbour at every level
  int preload_count;
  task automatic preload_path(input int vrf, input int height, input logic [31:0] base);
    /*verilator no_inline_task*/
    int addr [LEVELS];
    int maxk;
    logic [KEY_W-1:0] step;
    node_t root;
    maxk = KEYS4;
    step = KEY_W'(1) << 24;
    for (int level = 0; level < LEVELS; level++) addr[level] = -1;
    for (int level = LEVELS - height; level < LEVELS; level++) begin
      addr[level] = high_water[level];
      high_water[level]++;
      used[level][addr[level]] = 1'b1;
      used_count[level]++;
      preloaded[level].push_back(addr[level]);
    end
    // every node on the path is full, with keys spread further apart going up
    for (int level = LEVELS - 1; level >= LEVELS - height - 1; level--) begin
      node_t n;
      int l;
      logic [KEY_W-1:0] gap;
      l = (level < LEVELS - height) ? 0 : level;
      n = '0;
      n.header.leaf = (l == LEVELS - 1) || (height == 0);
      n.header.height = (l == 0) ? HEIGHT_W'(height) : HEIGHT_W'(LEVELS - 1 - l);
      n.header.count = COUNT_W'(maxk);
      gap = KEY_W'(1) << (4 + 4 * (LEVELS - 1 - (l == 0 ? LEVELS - height - 1 : l)));
      for (int i = 0; i < maxk; i++) begin
        logic [KEY_W-1:0] k;
        if (i < maxk / 2) k = {33'h0, base} - gap * KEY_W'(maxk / 2 - i);
        else k = {33'h0, base} + gap * KEY_W'(i - maxk / 2 + 1);
        n = set_node_key(n, i, 1'b0, k);
      end
      if (!n.header.leaf) begin
        for (int i = 0; i <= maxk; i++) begin
          int child_level;
          child_level = (l == 0) ? LEVELS - height : l + 1;
          if (i == maxk / 2) n.child[i] = PTR_W'(addr[child_level]);
          else if (i == maxk / 2 + 1) n.child[i] = PTR_W'(full_node(child_level, {33'h0, base} + gap, gap >> 4));
          else begin
            // an empty chain down to a leaf
            int prev;
            prev = -1;
            for (int m = LEVELS - 1; m >= child_level; m--) begin
              node_t e;
              int a;
              e = '0;
              e.header.leaf = (m == LEVELS - 1);
              e.header.height = HEIGHT_W'(LEVELS - 1 - m);
              if (prev >= 0) e.child[0] = PTR_W'(prev);
              a = high_water[m];
              high_water[m]++;
              used[m][a] = 1'b1;
              used_count[m]++;
              preloaded[m].push_back(a);
              bank[m][a] = e;
              prev = a;
            end
            n.child[i] = PTR_W'(prev);
          end
        end
      end
      if (l == 0) begin
        bank[0][root_address(active_epoch, vrf, 1'b0)] = n;
        bank[0][root_address(!active_epoch, vrf, 1'b0)] = n;
        break;
      end
      bank[level][addr[level]] = n;
    end
    preload_count++;
  endtask

  // growth to height 5, then past it
  task automatic test_height();
    /*verilator no_inline_task*/
    clear_world();
    preload_path(8, 4, 32'h4000_0000);
    snapshot_active();
    begin_batch();
    check_tree(!active_epoch, 8, 1'b0, 1'b1, "height preload");
    add_route(v4(8, 32'h4000_0000 + 32'h4, 30, 1), FAIL_NONE, 1'b1);
    if (int'(read_node(0, root_address(!active_epoch, 8, 1'b0)).header.height) != 5) begin
      errors++;
      $error("height: the tree did not grow to 5");
    end
    end_batch(1'b1, "height");
    check_all(8, 1'b0, 128, "height");
    clear_world();
    preload_path(9, 5, 32'h4000_0000);
    snapshot_active();
    begin_batch();
    add_route(v4(9, 32'h4000_0000 + 32'h4, 30, 2), FAIL_HEIGHT, 1'b0);
    end_batch(1'b0, "height past 5");
    check_all(9, 1'b0, 64, "height past 5");
  endtask

  // leaf count and fill of one tree
  task automatic report_fill(input int vrf, input bit family, input string where);
    /*verilator no_inline_task*/
    int stack_level[$];
    int stack_addr[$];
    node_t root;
    int height;
    int leaves;
    int keys;
    int nodes;
    root = read_node(0, root_address(!active_epoch, vrf, family));
    height = int'(root.header.height);
    leaves = 0;
    keys = 0;
    nodes = 0;
    if (height != 0) begin
      for (int i = 0; i <= int'(root.header.count); i++) begin
        stack_level.push_back(LEVELS - height);
        stack_addr.push_back(int'(root.child[i]));
      end
    end
    while (stack_level.size() > 0) begin
      int level;
      node_t n;
      level = stack_level.pop_back();
      n = read_node(level, stack_addr.pop_back());
      nodes++;
      if (level == LEVELS - 1) begin
        leaves++;
        keys += int'(n.header.count);
      end else begin
        for (int i = 0; i <= int'(n.header.count); i++) begin
          stack_level.push_back(level + 1);
          stack_addr.push_back(int'(n.child[i]));
        end
      end
    end
    if (leaves > 0)
      $display("%s: height %0d, %0d pool nodes, %0d leaves, %0d keys in leaves, leaf fill %0d%%", where, height, nodes,
               leaves, keys, (100 * keys) / (leaves * (fam6(family) ? KEYS6 : KEYS4)));
  endtask

  // many routes under one cover, removed in batches and added back
  task automatic test_churn();
    /*verilator no_inline_task*/
    prefix_t outer;
    prefix_t inner [$];
    clear_world();
    outer = v4(11, 32'h0a00_0000, 8, 70);
    begin_batch();
    add_route(outer, FAIL_NONE, 1'b0);
    for (int i = 0; i < 160; i++) begin
      prefix_t p;
      p = v4(11, 32'h0a00_0000 + ($urandom() & 32'h00ff_fff0), 12 + ($urandom() % 17), 2000 + ($urandom() % 4));
      if (find_prefix(p) < 0) begin
        inner.push_back(p);
        add_route(p, FAIL_NONE, 1'b0);
      end
    end
    end_batch(1'b1, "churn");
    check_all(11, 1'b0, 256, "churn");
    for (int round = 0; round < 4; round++) begin
      begin_batch();
      for (int i = round; i < inner.size(); i += 4) delete_route(inner[i], FAIL_NONE, 1'b1);
      end_batch(1'b1, "churn");
      check_all(11, 1'b0, 128, "churn");
      report_fill(11, 1'b0, "churn");
    end
    begin_batch();
    delete_route(outer, FAIL_NONE, 1'b1);
    for (int i = 0; i < inner.size(); i += 2) add_route(inner[i], FAIL_NONE, 1'b1);
    end_batch(1'b1, "churn");
    check_all(11, 1'b0, 256, "churn");
  endtask

  // whether any node of the shadow tree holds the key
  function automatic bit tree_has_key(input int vrf, input bit family, input logic [KEY_W-1:0] k);
    int stack_level[$];
    int stack_addr[$];
    int height;
    height = int'(read_node(0, root_address(!active_epoch, vrf, family)).header.height);
    stack_level.push_back(0);
    stack_addr.push_back(root_address(!active_epoch, vrf, family));
    while (stack_level.size() > 0) begin
      int level;
      node_t n;
      level = stack_level.pop_back();
      if (level >= LEVELS) begin
        void'(stack_addr.pop_back());
        continue;
      end
      n = read_node(level, stack_addr.pop_back());
      for (int i = 0; i < int'(n.header.count); i++) if (node_key(n, i, family) == k) return 1'b1;
      if ((level == 0) ? (height != 0) : !n.header.leaf) begin
        for (int i = 0; i <= int'(n.header.count); i++) begin
          stack_level.push_back((level == 0) ? LEVELS - height : level + 1);
          stack_addr.push_back(int'(n.child[i]));
        end
      end
    end
    return 1'b0;
  endfunction

  // an internal node of the given IPv4 keys and children, with no results
  function automatic int preload_node(input int level, input logic [31:0] keys[$], input int children[$]);
    node_t n;
    int a;
    n = '0;
    n.header.height = HEIGHT_W'(LEVELS - 1 - level);
    n.header.count = COUNT_W'(keys.size());
    foreach (keys[i]) n = set_node_key(n, i, 1'b0, {33'h0, keys[i]});
    foreach (children[i]) n.child[i] = PTR_W'(children[i]);
    a = high_water[level];
    high_water[level]++;
    used[level][a] = 1'b1;
    used_count[level]++;
    preloaded[level].push_back(a);
    bank[level][a] = n;
    return a;
  endfunction

  // a level-4 node over one leaf per key run, separated by the given keys
  function automatic int preload_twig(input logic [31:0] keys[$], input logic [31:0] leaf_keys[$][$]);
    int leaves[$];
    foreach (leaf_keys[i]) leaves.push_back(preload_leaf(leaf_keys[i]));
    return preload_node(LEVELS - 2, keys, leaves);
  endfunction

  // A hand-built tree of height 4 holds 128.0.0.0 as the only key of a level-2 node. The /4 that starts
  // there is deleted under a default route, so both sides of the key hold the default route.
  task automatic test_separator();
    /*verilator no_inline_task*/
    prefix_t whole;
    prefix_t inner;
    node_t root;
    logic [31:0] none[$];
    logic [31:0] one[$];
    int chain[$];
    int left[$];
    int right[$];
    int sides[$];
    int separators_before;
    int lowers_before;
    clear_world();
    none.delete();
    chain = '{preload_twig(none, '{'{32'h1000_0000, 32'h2000_0000}})};
    chain = '{preload_node(3, none, chain)};
    sides.push_back(preload_node(2, none, chain));
    left = '{preload_twig(none, '{'{32'h5000_0000, 32'h5800_0000}}),
             preload_twig(none, '{'{32'h7000_0000, 32'h7800_0000}})};
    one = '{32'h9000_0000};
    right = '{preload_twig(one, '{'{32'h8800_0000}, '{32'h9800_0000}}), preload_twig(none, '{'{32'hb000_0000}})};
    one = '{32'h6000_0000};
    chain = '{preload_node(3, one, left)};
    one = '{32'ha000_0000};
    chain.push_back(preload_node(3, one, right));
    one = '{32'h8000_0000};
    sides.push_back(preload_node(2, one, chain));
    root = '0;
    root.header.height = 3'd4;
    root.header.count = 4'd1;
    root = set_node_key(root, 0, 1'b0, {33'h0, 32'h4000_0000});
    root.child[0] = PTR_W'(sides[0]);
    root.child[1] = PTR_W'(sides[1]);
    bank[0][root_address(active_epoch, 13, 1'b0)] = root;
    bank[0][root_address(!active_epoch, 13, 1'b0)] = root;
    snapshot_active();
    whole = v4(13, 32'h0, 0, 30);
    inner = v4(13, 32'h8000_0000, 4, 31);
    begin_batch();
    check_tree(!active_epoch, 13, 1'b0, 1'b1, "separator preload");
    add_route(whole, FAIL_NONE, 1'b1);
    add_route(inner, FAIL_NONE, 1'b1);
    end_batch(1'b1, "separator");
    check_all(13, 1'b0, 128, "separator");
    separators_before = count_separator;
    lowers_before = count_lower;
    begin_batch();
    delete_route(inner, FAIL_NONE, 1'b1);
    end_batch(1'b1, "separator");
    check_all(13, 1'b0, 128, "separator");
    if (count_separator == separators_before || separator_level != 2) begin
      errors++;
      $error("separator: no separator was removed at level 2 (%0d removed, last at level %0d)",
             count_separator - separators_before, separator_level);
    end
    if (tree_has_key(13, 1'b0, {33'h0, 32'h8000_0000}) || tree_has_key(13, 1'b0, {33'h0, 32'h9000_0000})) begin
      errors++;
      $error("separator: an endpoint of the deleted /4 is still a key");
    end
    // the joins below the removed key run up to a root with one child
    root = read_node(0, root_address(!active_epoch, 13, 1'b0));
    if (count_lower == lowers_before || root.header.height != 3) begin
      errors++;
      $error("separator: the root was not lowered to height 3 (height %0d)", root.header.height);
    end
  endtask

  task automatic check_free_counts(input int free_before[LEVELS], input string where);
    /*verilator no_inline_task*/
    for (int l = 1; l < LEVELS; l++) begin
      if (limit[l] - used_count[l] != free_before[l]) begin
        errors++;
        $error("%s: level %0d has %0d free nodes, %0d before", where, l, limit[l] - used_count[l], free_before[l]);
      end
    end
  endtask

  // deletes that leave the root with one child, whose word then moves into the root slot
  task automatic test_lower();
    /*verilator no_inline_task*/
    prefix_t routes[$];
    int free_before[LEVELS];
    int lowers_before;
    node_t root;
    clear_world();
    for (int l = 0; l < LEVELS; l++) free_before[l] = limit[l] - used_count[l];
    begin_batch();
    for (int i = 0; i < 10; i++) begin
      routes.push_back(v4(14, 32'h0a00_0000 + 32'(i) * 32'h0001_0000, 24, 40 + i));
      add_route(routes[i], FAIL_NONE, 1'b1);
    end
    end_batch(1'b1, "lower");
    root = read_node(0, root_address(!active_epoch, 14, 1'b0));
    if (root.header.height != 1) begin
      errors++;
      $error("lower: 20 endpoints left the root at height %0d", root.header.height);
    end
    lowers_before = count_lower;
    begin_batch();
    for (int i = 0; i < 9; i++) begin
      delete_route(routes[i], FAIL_NONE, 1'b1);
      root = read_node(0, root_address(!active_epoch, 14, 1'b0));
      if (root.header.height == 0 && count_lower == lowers_before) begin
        errors++;
        $error("lower: height 0 reached without a lowering");
      end
    end
    end_batch(1'b1, "lower");
    check_all(14, 1'b0, 128, "lower");
    root = read_node(0, root_address(!active_epoch, 14, 1'b0));
    if (count_lower == lowers_before || root.header.height != 0) begin
      errors++;
      $error("lower: one route left at height %0d after %0d lowerings", root.header.height,
             count_lower - lowers_before);
    end
    check_free_counts(free_before, "lower");
  endtask

  // a tree grown to height 3 and deleted down to one route ends as one node in its root slot
  task automatic test_shrink();
    /*verilator no_inline_task*/
    prefix_t routes[$];
    int free_before[LEVELS];
    int grown;
    node_t root;
    clear_world();
    for (int l = 0; l < LEVELS; l++) free_before[l] = limit[l] - used_count[l];
    grown = 0;
    while (grown < 3 && routes.size() < 4000) begin
      begin_batch();
      for (int i = 0; i < 64; i++) begin
        prefix_t p;
        p = make_prefix(15, 1'b0, {32'h0, $urandom()}, 16 + ($urandom() % 17), NH_W'($urandom()));
        if (find_prefix(p) >= 0) continue;
        routes.push_back(p);
        add_route(p, FAIL_NONE, 1'b0);
      end
      end_batch(1'b1, "shrink");
      grown = int'(read_node(0, root_address(!active_epoch, 15, 1'b0)).header.height);
    end
    report_fill(15, 1'b0, "shrink grown");
    check_all(15, 1'b0, 256, "shrink grown");
    if (grown < 3) begin
      errors++;
      $error("shrink: %0d routes grew the tree to height %0d only", routes.size(), grown);
    end
    routes.shuffle();
    while (routes.size() > 1) begin
      prefix_t deleted[$];
      prefix_t later[$];
      begin_batch();
      while (routes.size() > 1 && deleted.size() < 48) begin
        prefix_t p;
        bit ok;
        p = routes.pop_back();
        ok = 1'b1;
        foreach (deleted[j]) if (contains(p, deleted[j])) ok = 1'b0;
        if (!ok) begin
          later.push_back(p);
          continue;
        end
        deleted.push_back(p);
        delete_route(p, FAIL_NONE, 1'b0);
      end
      end_batch(1'b1, "shrink");
      foreach (later[j]) routes.push_back(later[j]);
      check_all(15, 1'b0, 32, "shrink");
    end
    root = read_node(0, root_address(!active_epoch, 15, 1'b0));
    $display("shrink: grown to height %0d, one route left at height %0d with %0d keys", grown, root.header.height,
             root.header.count);
    if (root.header.height != 0) begin
      errors++;
      $error("shrink: one route left at height %0d", root.header.height);
    end
    check_free_counts(free_before, "shrink");
  endtask

  // split events of the directed cases below
  int count_split_below;
  int count_split_refused;
  int count_tri_copy_refused;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_split.link_push && (u_dut.u_split.split_level_q != '0)) count_split_below++;
      if ((u_dut.u_split.state_q == u_dut.u_split.I_SPLIT_ANSWER) && u_dut.u_split.half_alloc_valid
          && !u_dut.u_split.half_alloc_ok)
        count_split_refused++;
      if ((u_dut.u_split.state_q == u_dut.u_split.I_TRI_COPY) && u_dut.u_split.level_alloc_valid
          && !u_dut.u_split.level_alloc_ok)
        count_tri_copy_refused++;
    end
  end

  // a full leaf of IPv4 keys from 10.0.0.0 in steps of 1M, or from 12.0.0.0 in steps of 16M
  function automatic node_t full_leaf(input bit right);
    node_t n;
    n = '0;
    n.header.leaf = 1'b1;
    n.header.count = COUNT_W'(KEYS4);
    for (int i = 0; i < KEYS4; i++)
      n = set_node_key(n, i, 1'b0, {33'h0, right ? 32'h0c00_0000 + 32'(i) * 32'h0100_0000
                                                 : 32'h0a00_0000 + 32'(i) * 32'h0010_0000});
    return n;
  endfunction

  function automatic int preload_word(input node_t n);
    int a;
    a = high_water[LEVELS-1];
    high_water[LEVELS-1]++;
    used[LEVELS-1][a] = 1'b1;
    used_count[LEVELS-1]++;
    preloaded[LEVELS-1].push_back(a);
    bank[LEVELS-1][a] = n;
    return a;
  endfunction

  task automatic place_root(input int vrf, input node_t root);
    bank[0][root_address(active_epoch, vrf, 1'b0)] = root;
    bank[0][root_address(!active_epoch, vrf, 1'b0)] = root;
  endtask

  // Splits that the grown trees of the other cases do not reach: a root leaf refused its new
  // leaf, a leaf under a parent with no key, which has no sibling to shift into and so splits in
  // two below the root, and two full leaves whose three-way split is refused the copy of the
  // sibling once the first new node has taken the last free leaf.
  task automatic test_split_directed();
    /*verilator no_inline_task*/
    node_t root;
    int free_before[LEVELS];
    int seen;
    prefix_t grown;

    // root leaf, refused and then granted its split
    clear_world();
    place_root(4, full_leaf(1'b0));
    snapshot_active();
    grown = v4(4, 32'h0a08_0000, 16, 2100);
    limit[LEVELS-1] = used_count[LEVELS-1];
    for (int l = 0; l < LEVELS; l++) free_before[l] = limit[l] - used_count[l];
    seen = count_split_refused;
    begin_batch();
    add_route(grown, FAIL_POOL, 1'b0);
    end_batch(1'b0, "root split refused");
    check_free_counts(free_before, "root split refused");
    check_all(4, 1'b0, 64, "root split refused");
    if (count_split_refused == seen) begin
      errors++;
      $error("root split refused: the split was not refused its new leaf");
    end
    limit[LEVELS-1] = level_nodes(LEVELS - 1);
    begin_batch();
    add_route(grown, FAIL_NONE, 1'b1);
    end_batch(1'b1, "root split");
    check_all(4, 1'b0, 128, "root split");
    if (int'(read_node(0, root_address(active_epoch, 4, 1'b0)).header.height) != 1) begin
      errors++;
      $error("root split: the root leaf did not split into a tree of height 1");
    end

    // leaf under a root with no key
    clear_world();
    root = '0;
    root.header.height = 3'd1;
    root.child[0] = PTR_W'(preload_word(full_leaf(1'b0)));
    place_root(5, root);
    snapshot_active();
    check_tree(active_epoch, 5, 1'b0, 1'b0, "split below an empty root");
    seen = count_split_below;
    begin_batch();
    add_route(v4(5, 32'h0a08_0000, 16, 2101), FAIL_NONE, 1'b1);
    add_route(v4(5, 32'h0a0c_0000, 14, 2102), FAIL_NONE, 1'b1);
    end_batch(1'b1, "split below an empty root");
    check_all(5, 1'b0, 128, "split below an empty root");
    root = read_node(0, root_address(active_epoch, 5, 1'b0));
    if (count_split_below == seen || root.header.height != 1 || root.header.count != 1) begin
      errors++;
      $error("split below an empty root: %0d splits below the root, root height %0d count %0d",
             count_split_below - seen, root.header.height, root.header.count);
    end

    // three-way split refused the sibling copy
    clear_world();
    root = '0;
    root.header.height = 3'd1;
    root.header.count = 4'd1;
    root = set_node_key(root, 0, 1'b0, {33'h0, 32'h0b00_0000});
    root.child[0] = PTR_W'(preload_word(full_leaf(1'b0)));
    root.child[1] = PTR_W'(preload_word(full_leaf(1'b1)));
    place_root(6, root);
    root = '0;
    root.header.height = 3'd1;
    root.child[0] = PTR_W'(preload_leaf('{32'h0c00_0000, 32'h0d00_0000}));
    place_root(7, root);
    snapshot_active();
    check_tree(active_epoch, 6, 1'b0, 1'b0, "three-way split refused");

    // The first copy takes one leaf above the reserve, the second and the first new node of the
    // split take the reserve on the credit of their replaced nodes, and the sibling copy then
    // finds the level empty.
    limit[LEVELS-1] = used_count[LEVELS-1] + RESERVE + 1;
    for (int l = 0; l < LEVELS; l++) free_before[l] = limit[l] - used_count[l];
    seen = count_tri_copy_refused;
    begin_batch();
    add_route(v4(7, 32'h0c80_0000, 9, 2103), FAIL_NONE, 1'b0);
    add_route(v4(6, 32'h0a08_0000, 16, 2104), FAIL_POOL, 1'b0);
    end_batch(1'b0, "three-way split refused");
    check_free_counts(free_before, "three-way split refused");
    check_all(6, 1'b0, 64, "three-way split refused");
    check_all(7, 1'b0, 64, "three-way split refused");
    if (count_tri_copy_refused == seen) begin
      errors++;
      $error("three-way split refused: the copy of the sibling was not refused");
    end
    limit[LEVELS-1] = level_nodes(LEVELS - 1);
    begin_batch();
    add_route(v4(6, 32'h0a08_0000, 16, 2104), FAIL_NONE, 1'b1);
    end_batch(1'b1, "three-way split");
    check_all(6, 1'b0, 128, "three-way split");
  endtask

  // split waits on a write queue one entry from full
  int count_split_wait;
  int count_tri_wait;
  always @(posedge clk) begin
    if (rst_n) begin
      int half;
      int level;
      half = int'(u_dut.u_split.half_level_q);
      level = int'(u_dut.u_split.split_level_q);
      if (half > LEVELS - 1) half = LEVELS - 1;
      if (level > LEVELS - 1) level = LEVELS - 1;
      if ((u_dut.u_split.state_q == u_dut.u_split.I_SPLIT_LINK) && u_dut.u_split.half_wq_near_full
          && u_dut.wq_units_near_full[half] && !u_dut.wq_units_full[half])
        count_split_wait++;
      if (((u_dut.u_split.state_q == u_dut.u_split.I_TRI_LINK) || (u_dut.u_split.state_q == u_dut.u_split.I_TRI_PUSH))
          && u_dut.u_split.level_wq_near_full && u_dut.wq_units_near_full[level] && !u_dut.wq_units_full[level])
        count_tri_wait++;
    end
  end

  // One round of the write queue case. The leaf bank refuses writes for a while, and small leaves
  // of other trees are changed first, so the leaf queue holds about as many words as there were
  // such changes when a split or a three-way split pushes.
  task automatic wq_round(input int fill, input bit three);
    /*verilator no_inline_task*/
    node_t root;
    int vrf;
    vrf = three ? 6 : 5;
    clear_world();
    root = '0;
    root.header.height = 3'd1;
    if (three) begin
      root.header.count = 4'd1;
      root = set_node_key(root, 0, 1'b0, {33'h0, 32'h0b00_0000});
      root.child[0] = PTR_W'(preload_word(full_leaf(1'b0)));
      root.child[1] = PTR_W'(preload_word(full_leaf(1'b1)));
    end else begin
      root.child[0] = PTR_W'(preload_word(full_leaf(1'b0)));
    end
    place_root(vrf, root);
    for (int v = 0; v < 4; v++) begin
      root = '0;
      root.header.height = 3'd1;
      root.child[0] = PTR_W'(preload_leaf('{32'h0c00_0000, 32'h0d00_0000}));
      place_root(v, root);
    end
    snapshot_active();
    begin_batch();
    write_hold_until[LEVELS-1] = cycle + 3000;
    for (int i = 0; i < fill; i++)
      add_route(v4(i % 4, 32'h0c80_0000 + 32'(i / 4) * 32'h0001_0000, 16, 2200 + i), FAIL_NONE, 1'b0);
    add_route(v4(vrf, 32'h0a08_0000, 16, 2210), FAIL_NONE, 1'b0);
    add_route(v4(vrf, 32'h0a0c_0000, 14, 2211), FAIL_NONE, 1'b0);
    end_batch(1'b1, three ? "write queue near full, three-way split" : "write queue near full, split");
    check_all(vrf, 1'b0, 128, "write queue near full");
    check_tree(active_epoch, vrf, 1'b0, 1'b0, "write queue near full");
    for (int v = 0; v < 4; v++) check_all(v, 1'b0, 32, "write queue near full");
  endtask

  // Splits and three-way splits that meet the leaf queue one entry from full, for every fill up to
  // past the depth, so that one round of each meets exactly that state.
  task automatic test_wq_near_full();
    /*verilator no_inline_task*/
    int split_seen;
    int tri_seen;
    int split_before;
    int tri_before;
    split_seen = count_split_wait;
    tri_seen = count_tri_wait;
    split_before = count_split;
    tri_before = count_tri;
    for (int fill = 0; fill <= bf_build_tree_pkg::WQ_DEPTH + 2; fill++) begin
      wq_round(fill, 1'b0);
      wq_round(fill, 1'b1);
    end
    $display("write queue near full: %0d split and %0d three-way split cycles waiting one entry from full",
             count_split_wait - split_seen, count_tri_wait - tri_seen);
    if (count_split == split_before || count_tri == tri_before) begin
      errors++;
      $error("write queue near full: %0d splits and %0d three-way splits", count_split - split_before,
             count_tri - tri_before);
    end
    if (count_split_wait == split_seen) begin
      errors++;
      $error("write queue near full: no split waited on a queue one entry from full");
    end
    if (count_tri_wait == tri_seen) begin
      errors++;
      $error("write queue near full: no three-way split waited on a queue one entry from full");
    end
  endtask

  // Ops of one batch sent back to back as the sorter sends them, each into the same full leaf and
  // its sibling, so that every op walks nodes that the op before it changed and the path cache
  // still holds. Adds shift into the sibling and then split, deletes join and rebalance.
  task automatic test_same_nodes();
    /*verilator no_inline_task*/
    node_t root;
    prefix_t routes[$];
    bit removes[$];
    int failed;
    int shift_before;
    int split_before;
    int shrink_before;
    clear_world();
    root = '0;
    root.header.height = 3'd1;
    root.header.count = 4'd1;
    root = set_node_key(root, 0, 1'b0, {33'h0, 32'h0b00_0000});
    root.child[0] = PTR_W'(preload_word(full_leaf(1'b0)));
    root.child[1] = PTR_W'(preload_leaf('{32'h0c00_0000, 32'h0d00_0000}));
    place_root(3, root);
    snapshot_active();
    check_tree(active_epoch, 3, 1'b0, 1'b0, "same nodes");
    shift_before = count_shift;
    split_before = count_split + count_tri;

    for (int i = 0; i < 12; i++) routes.push_back(v4(3, 32'h0a08_0000 + 32'(i) * 32'h0010_0000, 16, 2300 + i));
    begin_batch();
    apply_sorted(routes, failed);
    end_batch(1'b1, "same nodes, adds");
    if (failed != 0) begin
      errors++;
      $error("same nodes: %0d adds failed", failed);
    end
    check_all(3, 1'b0, 256, "same nodes, adds");
    check_tree(active_epoch, 3, 1'b0, 1'b0, "same nodes, adds");
    if (count_shift == shift_before || count_split + count_tri == split_before) begin
      errors++;
      $error("same nodes: %0d shifts and %0d splits", count_shift - shift_before,
             count_split + count_tri - split_before);
    end

    shrink_before = count_rebalance + count_join;
    foreach (routes[i]) removes.push_back(1'b1);
    begin_batch();
    apply_mixed(routes, removes, failed);
    end_batch(1'b1, "same nodes, deletes");
    if (failed != 0) begin
      errors++;
      $error("same nodes: %0d deletes failed", failed);
    end
    check_all(3, 1'b0, 256, "same nodes, deletes");
    check_tree(active_epoch, 3, 1'b0, 1'b0, "same nodes, deletes");
    if (count_rebalance + count_join == shrink_before) begin
      errors++;
      $error("same nodes: the deletes neither rebalanced nor joined a leaf");
    end
  endtask

  // The fresh record of the leaf level on its own, with lookups two cycles after a set, which take
  // the port while the set waits to write its word. No case of the engine above was seen to do
  // this. Every lookup is checked against a model, and every bit once the sets have drained.
  logic port_lookup;
  logic [PTR_W-1:0] port_lookup_index;
  logic port_fresh;
  logic port_set;
  logic [PTR_W-1:0] port_set_index;
  logic port_clear;
  logic [PTR_W-1:0] port_clear_index;
  initial begin
    port_lookup = 1'b0;
    port_lookup_index = '0;
    port_set = 1'b0;
    port_set_index = '0;
    port_clear = 1'b0;
    port_clear_index = '0;
  end

  bf_build_tree_fresh #(
    .LEVEL(LEVELS - 1)
  ) u_fresh_port (
    .clk(clk),
    .rst_n(rst_n),
    .batch_begin(1'b0),
    .lookup(port_lookup),
    .lookup_index(port_lookup_index),
    .fresh(port_fresh),
    .set(port_set),
    .set_index(port_set_index),
    .clear(port_clear),
    .clear_index(port_clear_index)
  );

  localparam int PORT_NODES = level_nodes(LEVELS - 1);

  task automatic test_fresh_port(input int cycles);
    /*verilator no_inline_task*/
    bit model [PORT_NODES];
    bit pending [int];
    bit expect_bit [$];
    int expect_index [$];
    bit asked [$];
    int deferred;
    int lookups;
    int since_set;

    // the RAM is not reset, so every word is cleared first
    @(negedge clk);
    for (int w = 0; w < (PORT_NODES + 31) / 32; w++) begin
      port_clear = 1'b1;
      port_clear_index = PTR_W'(w * 32);
      @(negedge clk);
    end
    port_clear = 1'b0;
    for (int i = 0; i < PORT_NODES; i++) model[i] = 1'b0;

    deferred = 0;
    lookups = 0;
    since_set = 99;
    for (int t = 0; t < cycles + 64 + PORT_NODES; t++) begin
      bit look;
      int index;
      if (asked.size() == 2) begin
        bit was_asked;
        bit want;
        int at;
        was_asked = asked.pop_front();
        want = expect_bit.pop_front();
        at = expect_index.pop_front();
        if (was_asked) begin
          checks++;
          if (port_fresh !== want) begin
            errors++;
            $error("fresh port: node %0d reads %b, expected %b", at, port_fresh, want);
          end
        end
      end
      if ((u_fresh_port.state_q == u_fresh_port.S_IDLE) && u_fresh_port.queue_empty) pending.delete();
      if (u_fresh_port.state_q == u_fresh_port.S_WRITE) deferred++;

      // random sets and lookups, then every node once
      port_set = 1'b0;
      look = 1'b0;
      index = 0;
      if (t < cycles) begin
        if (($urandom % 6 == 0) && (u_fresh_port.queue_count < 6)) begin
          int node;
          node = int'($urandom % PORT_NODES);
          port_set = 1'b1;
          port_set_index = PTR_W'(node);
          model[node] = 1'b1;
          pending[node] = 1'b1;
          since_set = 0;
        end else begin
          since_set++;
        end
        index = int'($urandom % PORT_NODES);
        look = ((since_set == 2) || ($urandom % 3 == 0)) && !pending.exists(index);
      end else if (t >= cycles + 64) begin
        index = t - cycles - 64;
        look = 1'b1;
      end
      port_lookup = look;
      port_lookup_index = PTR_W'(index);
      if (look) lookups++;
      asked.push_back(look);
      expect_bit.push_back(model[index]);
      expect_index.push_back(index);
      @(negedge clk);
    end
    port_lookup = 1'b0;
    port_set = 1'b0;
    repeat (2) @(negedge clk);
    if (deferred == 0) begin
      errors++;
      $error("fresh port: no set waited to write its word in %0d lookups", lookups);
    end
    $display("fresh port: %0d lookups, %0d cycles of a set waiting to write its word", lookups, deferred);
  endtask

  // sorted runs of endpoints merged into their leaves
  task automatic test_leaf_run();
    /*verilator no_inline_task*/
    prefix_t base [$];
    prefix_t run [$];
    node_t root;
    logic [31:0] separator;
    int failed;
    int probes;
    int allocs;
    int merges;
    int runs;
    int reshapes;
    clear_world();
    begin_batch();
    for (int i = 0; i < 10; i++) begin
      base.push_back(v4(12, 32'h0a00_0000 + 32'(2 * i) * 32'h1_0000, 16, 1200 + i));
      add_route(base[i], FAIL_NONE, 1'b0);
    end
    end_batch(1'b1, "leaf run");
    check_all(12, 1'b0, 64, "leaf run");
    root = read_node(0, root_address(active_epoch, 12, 1'b0));
    if (root.header.height != 1 || root.header.count != 1) begin
      errors++;
      $error("leaf run: base tree has height %0d and %0d root keys, expected 1 and 1", root.header.height,
             root.header.count);
    end
    separator = 32'(node_key(root, 0, 1'b0));

    // /24s on both sides of the separator, none across it, make two runs, one in each leaf
    begin_batch();
    for (int i = -3; i < 3; i++) begin
      if (i != -1) run.push_back(v4(12, separator + 32'(i * 256), 24, 1500 + i + 3));
    end
    probes = count_probe;
    runs = count_run;
    apply_sorted(run, failed);
    while (!engine_idle) @(posedge clk);
    if (failed != 0 || count_run - runs != 2 || count_probe - probes != 2) begin
      errors++;
      $error("leaf run straddle: %0d failed, %0d runs, %0d probes, expected 0, 2, 2", failed, count_run - runs,
             count_probe - probes);
    end
    end_batch(1'b1, "leaf run straddle");
    check_all(12, 1'b0, 128, "leaf run straddle");

    // three /24s whose four new endpoints all lie in the first leaf
    begin_batch();
    run.delete();
    for (int i = 1; i <= 3; i++) run.push_back(v4(12, 32'h0a00_0000 + 32'(i) * 32'h100, 24, 1300 + i));
    probes = count_probe;
    allocs = count_leaf_alloc;
    merges = count_merge;
    runs = count_run;
    apply_sorted(run, failed);
    while (!engine_idle) @(posedge clk);
    if (failed != 0 || count_probe - probes != 1 || count_leaf_alloc - allocs != 1 || count_merge - merges != 3
        || count_run - runs != 1) begin
      errors++;
      $error("leaf run: %0d failed, %0d probes, %0d leaf copies, %0d merged keys, %0d runs, expected 0, 1, 1, 3, 1",
             failed, count_probe - probes, count_leaf_alloc - allocs, count_merge - merges, count_run - runs);
    end
    end_batch(1'b1, "leaf run");
    check_all(12, 1'b0, 64, "leaf run");

    // twelve adjacent /24s overflow the first leaf, which must split or shift
    begin_batch();
    run.delete();
    for (int i = 0; i < 12; i++) run.push_back(v4(12, 32'h0a02_1000 + 32'(i) * 32'h100, 24, 1400 + i));
    reshapes = count_split + count_shift + count_tri;
    merges = count_merge;
    apply_sorted(run, failed);
    while (!engine_idle) @(posedge clk);
    if (failed != 0 || count_split + count_shift + count_tri == reshapes || count_merge == merges) begin
      errors++;
      $error("leaf run overflow: %0d failed, %0d splits or shifts, %0d merged keys", failed,
             count_split + count_shift + count_tri - reshapes, count_merge - merges);
    end
    end_batch(1'b1, "leaf run overflow");
    check_all(12, 1'b0, 128, "leaf run overflow");

    // A delete removes the endpoint that an add later in the same run has already merged, so the add
    // must insert it again.
    begin_batch();
    add_route(v4(12, 32'h0a00_4000, 24, 1600), FAIL_NONE, 1'b0);
    end_batch(1'b1, "leaf run shared");
    begin_batch();
    run.delete();
    run.push_back(v4(12, 32'h0a00_4000, 24, 1600));
    run.push_back(v4(12, 32'h0a00_4100, 24, 1601));
    apply_mixed(run, '{1'b1, 1'b0}, failed);
    while (!engine_idle) @(posedge clk);
    if (failed != 0) begin
      errors++;
      $error("leaf run shared: %0d failed", failed);
    end
    end_batch(1'b1, "leaf run shared");
    check_all(12, 1'b0, 128, "leaf run shared");
    check_around(run[0], "leaf run shared");
    check_around(run[1], "leaf run shared");
  endtask

  // Every endpoint of a live route is a key, and an endpoint of a deleted route that no live route shares
  // is not.
  task automatic check_endpoint_keys(input prefix_t gone[$], input string where);
    /*verilator no_inline_task*/
    foreach (gone[i]) begin
      logic [KEY_W-1:0] ends[2];
      ends[0] = gone[i].low;
      ends[1] = gone[i].high;
      foreach (ends[e]) begin
        bit shared;
        shared = 1'b0;
        foreach (table_q[j]) begin
          if (table_q[j].vrf == gone[i].vrf && table_q[j].family == gone[i].family
              && (table_q[j].low == ends[e] || table_q[j].high == ends[e]))
            shared = 1'b1;
        end
        if (!shared && tree_has_key(int'(gone[i].vrf), gone[i].family, ends[e])) begin
          errors++;
          $error("%s: vrf %0d keeps %h, an endpoint of the deleted %h/%0d that no live route has", where,
                 gone[i].vrf, ends[e], gone[i].low, gone[i].length);
        end
      end
    end
    foreach (table_q[j]) begin
      foreach (gone[i]) begin
        if (table_q[j].vrf == gone[i].vrf && table_q[j].family == gone[i].family) begin
          if (table_q[j].low != '0 && !tree_has_key(int'(table_q[j].vrf), table_q[j].family, table_q[j].low)) begin
            errors++;
            $error("%s: vrf %0d lost %h, the first address of %h/%0d", where, table_q[j].vrf, table_q[j].low,
                   table_q[j].low, table_q[j].length);
          end
          if (!tree_has_key(int'(table_q[j].vrf), table_q[j].family, table_q[j].high)) begin
            errors++;
            $error("%s: vrf %0d lost %h, the end of %h/%0d", where, table_q[j].vrf, table_q[j].high,
                   table_q[j].low, table_q[j].length);
          end
          break;
        end
      end
    end
  endtask

  // routes added in one batch, then the changes of the next batch in one sorted chunk
  task automatic nested_case(input prefix_t first[$], input prefix_t second[$], input bit removes[$],
                             input string where);
    /*verilator no_inline_task*/
    prefix_t gone[$];
    bit families[2];
    int failed;
    begin_batch();
    apply_sorted(first, failed);
    end_batch(1'b1, where);
    begin_batch();
    apply_mixed(second, removes, failed);
    if (failed != 0) begin
      errors++;
      $error("%s: %0d ops failed", where, failed);
    end
    end_batch(1'b1, where);
    foreach (second[i]) begin
      if (removes[i]) gone.push_back(second[i]);
      families[second[i].family] = 1'b1;
    end
    foreach (families[f]) if (families[f]) check_all(int'(second[0].vrf), f[0], 64, where);
    check_endpoint_keys(gone, where);
  endtask

  // routes deleted in the batch that deletes a prefix containing them, or that adds or changes their cover
  task automatic test_nested_delete();
    /*verilator no_inline_task*/
    prefix_t routes[$];
    prefix_t changes[$];
    bit removes[$];
    clear_world();

    routes = '{v4(1, 32'h0, 0, 1), v4(1, 32'h0a00_0000, 8, 2)};
    nested_case(routes, routes, '{1'b1, 1'b1}, "nested /0 and /8");
    routes = '{v4(2, 32'h0a00_0000, 8, 1), v4(2, 32'h0a01_0000, 16, 2)};
    nested_case(routes, routes, '{1'b1, 1'b1}, "nested /8 and /16");
    routes = '{v4(3, 32'h0, 1, 1), v4(3, 32'h0a00_0000, 8, 2)};
    nested_case(routes, routes, '{1'b1, 1'b1}, "nested /1 and /8");
    routes = '{v4(4, 32'h0, 0, 1), v4(4, 32'h0, 24, 2), v4(4, 32'hffff_ff00, 24, 3)};
    nested_case(routes, routes, '{1'b1, 1'b1, 1'b1}, "nested /0 and /24s");
    routes = '{v4(5, 32'h0, 0, 1), v4(5, 32'h0a00_0000, 8, 2), v4(5, 32'h0a01_0000, 16, 3)};
    nested_case(routes, routes, '{1'b1, 1'b1, 1'b1}, "nested /0, /8 and /16");

    // the inner delete runs before the add of its cover, or before the cover's new result
    routes = '{v4(6, 32'h0a00_0000, 8, 2)};
    changes = '{v4(6, 32'h0, 0, 1), v4(6, 32'h0a00_0000, 8, 2)};
    nested_case(routes, changes, '{1'b0, 1'b1}, "cover added");
    routes = '{v4(7, 32'h0, 0, 1), v4(7, 32'h0a00_0000, 8, 2)};
    changes = '{v4(7, 32'h0, 0, 9), v4(7, 32'h0a00_0000, 8, 2)};
    nested_case(routes, changes, '{1'b0, 1'b1}, "cover changed");

    // the outer route alone goes, and the inner one keeps its endpoints
    routes = '{v4(8, 32'h0, 0, 1), v4(8, 32'h0a00_0000, 8, 2), v4(8, 32'h0a01_0000, 16, 3)};
    changes = '{v4(8, 32'h0a00_0000, 8, 2)};
    nested_case(routes, changes, '{1'b1}, "outer deleted");

    // extreme routes of both families, all deleted in one batch
    routes = '{v4(9, 32'h0, 0, 1), v4(9, 32'h0, 31, 2), v4(9, 32'h0a00_0000, 8, 3), v4(9, 32'h7fff_fffe, 31, 4),
               v4(9, 32'hffff_ff00, 24, 5), v4(9, 32'hffff_fffe, 31, 6), v4(9, 32'h8000_0000, 1, 7)};
    if (IPV6_EN) begin
      routes.push_back(make_prefix(9, 1'b1, 64'h0, 0, 11));
      routes.push_back(make_prefix(9, 1'b1, 64'h0000_0000_0001_0000, 48, 12));
      routes.push_back(make_prefix(9, 1'b1, 64'h0000_0000_ffff_fffe, 63, 13));
      routes.push_back(make_prefix(9, 1'b1, 64'hffff_ffff_ffff_ffff, 64, 14));
      routes.push_back(make_prefix(9, 1'b1, 64'h0a00_0000_0000_0000, 8, 15));
    end
    removes.delete();
    foreach (routes[i]) removes.push_back(1'b1);
    nested_case(routes, routes, removes, "extremes");
  endtask

  // update rate: random routes into one VRF while the slot schedule runs
  task automatic test_rate(input int routes);
    /*verilator no_inline_task*/
    longint start;
    longint stop;
    clear_world();
    begin_batch();
    start = cycle;
    for (int i = 0; i < routes; i++) begin
      prefix_t p;
      p = make_prefix(10, 1'b0, {32'h0, $urandom()}, 16 + ($urandom() % 17), NH_W'(i));
      if (find_prefix(p) >= 0) continue;
      add_route(p, FAIL_NONE, 1'b0);
    end
    while (!engine_idle) @(posedge clk);
    stop = cycle;
    $display("rate: %0d routes in %0d cycles, %0d cycles a route", table_q.size(), stop - start,
             (stop - start) / table_q.size());
    end_batch(1'b1, "rate");
    report_fill(10, 1'b0, "rate");
    check_all(10, 1'b0, 1024, "rate");
  endtask

  // capacity: an independent longest-match model of the routes, keyed by prefix
  typedef bit [VRF_W+1+PLEN_W+KEY_W-1:0] model_key_t;
  typedef bit [VRF_W+1+KEY_W-1:0] endpoint_key_t;
  route_t capacity_model [model_key_t];
  int endpoint_refs [endpoint_key_t];
  prefix_t capacity_routes [$];
  int capacity_batch;
  int capacity_vrfs;
  bit capacity_stop;

  function automatic logic [KEY_W-1:0] prefix_mask(input bit family, input int length);
    return ~((KEY_W'(1) << (width_of(family) - length)) - KEY_W'(1));
  endfunction

  function automatic model_key_t model_key(input int vrf, input bit family, input int length,
                                           input logic [KEY_W-1:0] key);
    return {VRF_W'(vrf), family, PLEN_W'(length), key & prefix_mask(family, length)};
  endfunction

  function automatic route_t model_lookup(input int vrf, input bit family, input logic [KEY_W-1:0] k);
    for (int length = width_of(family); length >= 0; length--) begin
      model_key_t mk;
      mk = model_key(vrf, family, length, k);
      if (capacity_model.exists(mk)) return capacity_model[mk];
    end
    return '0;
  endfunction

  // longest route strictly shorter than p that contains it
  function automatic route_t model_cover(input prefix_t p);
    for (int length = int'(p.length) - 1; length >= 0; length--) begin
      model_key_t mk;
      mk = model_key(int'(p.vrf), p.family, length, p.low);
      if (capacity_model.exists(mk)) return capacity_model[mk];
    end
    return '0;
  endfunction

  function automatic bit model_holds(input prefix_t p);
    return capacity_model.exists(model_key(int'(p.vrf), p.family, int'(p.length), p.low));
  endfunction

  function automatic void count_endpoint(input prefix_t p, input logic [KEY_W-1:0] k, input int step);
    endpoint_key_t e;
    e = {p.vrf, p.family, k};
    if (!endpoint_refs.exists(e)) endpoint_refs[e] = 0;
    endpoint_refs[e] += step;
    if (endpoint_refs[e] == 0) endpoint_refs.delete(e);
  endfunction

  function automatic void model_add(input prefix_t p);
    capacity_model[model_key(int'(p.vrf), p.family, int'(p.length), p.low)] = p.result;
    count_endpoint(p, p.low, 1);
    count_endpoint(p, p.high, 1);
  endfunction

  function automatic void model_remove(input prefix_t p);
    capacity_model.delete(model_key(int'(p.vrf), p.family, int'(p.length), p.low));
    count_endpoint(p, p.low, -1);
    count_endpoint(p, p.high, -1);
  endfunction

  // lengths /20 to /32 and /32 to /64 keep shared endpoints rare, so nearly every route adds two keys
  function automatic prefix_t capacity_prefix(input int vrf, input bit family);
    prefix_t p;
    do begin
      int length;
      logic [63:0] addr;
      length = family ? 32 + $urandom() % 33 : 20 + $urandom() % 13;
      addr = {$urandom(), $urandom()};
      p = make_prefix(vrf, family, addr, length, NH_W'($urandom()));
    end while (model_holds(p));
    return p;
  endfunction

  task automatic capacity_op(input prefix_t p, input bit remove, input route_t cover_route,
                             output fail_reason_e fail);
    /*verilator no_inline_task*/
    apply(p, remove, cover_route, fail);
    watchdog_at = cycle + 64'd1000000;
  endtask

  // one committed batch of new routes; a failed op aborts it and stops the case
  task automatic capacity_adds(input prefix_t routes[$], input string where);
    /*verilator no_inline_task*/
    fail_reason_e fail;
    begin_batch();
    foreach (routes[i]) model_add(routes[i]);
    foreach (routes[i]) begin
      capacity_op(routes[i], 1'b0, '0, fail);
      if (fail != FAIL_NONE) begin
        errors++;
        $error("%s: add %0d of %0d (vrf %0d family %0d %h/%0d) failed with %s, %0d routes held", where, i + 1,
               routes.size(), routes[i].vrf, routes[i].family, routes[i].low, routes[i].length, fail.name(),
               capacity_routes.size());
        foreach (routes[j]) model_remove(routes[j]);
        end_batch(1'b0, where);
        capacity_stop = 1'b1;
        return;
      end
    end
    end_batch(1'b1, where);
    foreach (routes[i]) capacity_routes.push_back(routes[i]);
  endtask

  // one committed batch of deletes, each with its cover in the batch's final state
  task automatic capacity_deletes(input prefix_t routes[$], input string where);
    /*verilator no_inline_task*/
    fail_reason_e fail;
    route_t covers[$];
    begin_batch();
    foreach (routes[i]) model_remove(routes[i]);
    foreach (routes[i]) covers.push_back(model_cover(routes[i]));
    foreach (routes[i]) begin
      capacity_op(routes[i], 1'b1, covers[i], fail);
      if (fail != FAIL_NONE) begin
        errors++;
        $error("%s: delete %0d of %0d (vrf %0d family %0d %h/%0d) failed with %s", where, i + 1, routes.size(),
               routes[i].vrf, routes[i].family, routes[i].low, routes[i].length, fail.name());
        foreach (routes[j]) model_add(routes[j]);
        foreach (routes[j]) capacity_routes.push_back(routes[j]);
        end_batch(1'b0, where);
        capacity_stop = 1'b1;
        return;
      end
    end
    end_batch(1'b1, where);
  endtask

  // the deletes of a round take routes of one region and its adds go to the other: the upper or lower half of
  // the VRFs, or of the address space when there is one VRF
  function automatic int capacity_region(input prefix_t p);
    if (capacity_vrfs > 1) return int'(p.vrf) >= capacity_vrfs / 2;
    return int'(p.low[width_of(p.family)-1]);
  endfunction

  function automatic prefix_t capacity_new(input bit family, input int region);
    prefix_t p;
    do begin
      int vrf;
      vrf = (capacity_vrfs == 1) ? 0 : int'($urandom() % capacity_vrfs);
      p = capacity_prefix(vrf, family);
    end while (region >= 0 && capacity_region(p) != region);
    return p;
  endfunction

  // new routes up to the given counts, in batches
  task automatic capacity_fill(input int target4, input int target6, input int region, input string where);
    /*verilator no_inline_task*/
    int have4;
    int have6;
    have4 = 0;
    have6 = 0;
    foreach (capacity_routes[i]) if (capacity_routes[i].family) have6++; else have4++;
    while (!capacity_stop && (have4 < target4 || have6 < target6)) begin
      prefix_t routes[$];
      while (routes.size() < capacity_batch && (have4 < target4 || have6 < target6)) begin
        bit family;
        prefix_t p;
        if (have4 >= target4) family = 1'b1;
        else if (have6 >= target6) family = 1'b0;
        else family = ($urandom() % (target4 - have4 + target6 - have6)) >= (target4 - have4);
        p = capacity_new(family, region);
        model_add(p);
        routes.push_back(p);
        if (family) have6++; else have4++;
      end
      foreach (routes[i]) model_remove(routes[i]);
      capacity_adds(routes, where);
    end
  endtask

  // random routes of one region out, in batches
  task automatic capacity_remove(input int count, input int region, input string where);
    /*verilator no_inline_task*/
    int candidates[$];
    foreach (capacity_routes[i]) if (capacity_region(capacity_routes[i]) == region) candidates.push_back(i);
    candidates.shuffle();
    if (candidates.size() < count) count = candidates.size();
    candidates = candidates[0:count-1];
    candidates.rsort();
    while (!capacity_stop && candidates.size() > 0) begin
      prefix_t routes[$];
      while (routes.size() < capacity_batch && candidates.size() > 0) begin
        int at;
        at = candidates.pop_front();
        routes.push_back(capacity_routes[at]);
        capacity_routes[at] = capacity_routes[capacity_routes.size() - 1];
        void'(capacity_routes.pop_back());
      end
      capacity_deletes(routes, where);
    end
  endtask

  task automatic capacity_key(input int vrf, input bit family, input logic [KEY_W-1:0] k, input string where);
    /*verilator no_inline_task*/
    route_t got;
    route_t want;
    if (k >= (KEY_W'(1) << width_of(family))) return;
    got = tree_lookup(active_epoch, vrf, family, k);
    want = model_lookup(vrf, family, k);
    checks++;
    if (!same_route(got, want)) begin
      errors++;
      $error("%s: vrf %0d family %0d key %h: tree %0d/%h/%0d, model %0d/%h/%0d", where, vrf, family, k, got.valid,
             got.index, got.length, want.valid, want.index, want.length);
      if (errors > 200) $fatal(1, "%s: more than 200 errors, stopping", where);
    end
  endtask

  // every route at both ends and just outside them, random keys, then a walk of every tree from both epochs
  task automatic capacity_census(input string where, input int random_keys);
    /*verilator no_inline_task*/
    int reached [LEVELS];
    int leaves [2];
    int keys [2];
    int trees [2];
    int heights [2][MAX_HEIGHT+1];
    bit seen [LEVELS][int];
    node_t roots [int];
    int tree_vrf[$];
    bit tree_family[$];

    foreach (capacity_routes[i]) begin
      prefix_t p;
      p = capacity_routes[i];
      capacity_key(int'(p.vrf), p.family, p.low, where);
      capacity_key(int'(p.vrf), p.family, p.high - 1, where);
      if (p.low != 0) capacity_key(int'(p.vrf), p.family, p.low - 1, where);
      capacity_key(int'(p.vrf), p.family, p.high, where);
    end

    for (int l = 0; l < LEVELS; l++) reached[l] = 0;
    for (int f = 0; f < 2; f++) begin
      leaves[f] = 0;
      keys[f] = 0;
      trees[f] = 0;
      for (int h = 0; h <= MAX_HEIGHT; h++) heights[f][h] = 0;
    end
    roots = bank[0];
    foreach (roots[addr]) begin
      int stack_level[$];
      int stack_addr[$];
      bit epoch;
      bit family;
      int vrf;
      int height;
      bit seen_here [LEVELS][int];
      for (int l = 0; l < LEVELS; l++) seen_here[l].delete();
      epoch = ((addr >> (VRF_IDX_W + 1)) & 1) != 0;
      family = (addr & 1) != 0;
      vrf = (addr >> 1) & ((1 << VRF_IDX_W) - 1);
      if (roots[addr] != read_node(0, addr ^ (1 << (VRF_IDX_W + 1)))) begin
        errors++;
        $error("%s: the two root slots of vrf %0d family %0d differ after the replay", where, vrf, family);
      end
      height = int'(roots[addr].header.height);
      if (epoch == active_epoch && (height != 0 || roots[addr].header.count != 0)) begin
        trees[family]++;
        if (height <= MAX_HEIGHT) heights[family][height]++;
        tree_vrf.push_back(vrf);
        tree_family.push_back(family);
      end
      if (height == 0) continue;
      for (int i = 0; i <= int'(roots[addr].header.count); i++) begin
        stack_level.push_back(LEVELS - height);
        stack_addr.push_back(int'(roots[addr].child[i]));
      end
      while (stack_level.size() > 0) begin
        int level;
        int a;
        node_t n;
        level = stack_level.pop_back();
        a = stack_addr.pop_back();
        if (level >= LEVELS) continue;
        if (seen_here[level].exists(a)) begin
          errors++;
          $error("%s: level %0d node %0d reached twice from epoch %0d", where, level, a, epoch);
          continue;
        end
        seen_here[level][a] = 1'b1;
        if (!used[level].exists(a)) begin
          errors++;
          $error("%s: level %0d node %0d reachable from vrf %0d family %0d but free", where, level, a, vrf, family);
        end
        n = read_node(level, a);
        if (epoch == active_epoch && level == LEVELS - 1) begin
          leaves[family]++;
          keys[family] += int'(n.header.count);
        end
        if (!seen[level].exists(a)) begin
          seen[level][a] = 1'b1;
          reached[level]++;
        end
        if (level < LEVELS - 1) begin
          for (int i = 0; i <= int'(n.header.count); i++) begin
            stack_level.push_back(level + 1);
            stack_addr.push_back(int'(n.child[i]));
          end
        end
      end
    end

    // a node in use that no root reaches is lost to the pool
    for (int l = 1; l < LEVELS; l++) begin
      if (reached[l] != used_count[l]) begin
        errors++;
        $error("%s: level %0d has %0d nodes in use and %0d reachable", where, l, used_count[l], reached[l]);
      end
    end
    foreach (tree_vrf[i]) check_tree(active_epoch, tree_vrf[i], tree_family[i], 1'b0, where);
    for (int i = 0; i < random_keys && tree_vrf.size() > 0; i++) begin
      int t;
      t = $urandom() % tree_vrf.size();
      capacity_key(tree_vrf[t], tree_family[t], random_key(tree_family[t]), where);
    end

    begin
      int count4;
      count4 = 0;
      foreach (capacity_routes[i]) if (!capacity_routes[i].family) count4++;
      $display("MEASURE capacity %s: %0d IPv4 and %0d IPv6 routes, %0d distinct endpoints, %0d trees", where, count4,
               capacity_routes.size() - count4, endpoint_refs.num(), trees[0] + trees[1]);
    end
    $display("MEASURE capacity %s: pool use level 1 %0d/%0d, level 2 %0d/%0d, level 3 %0d/%0d, level 4 %0d/%0d, level 5 %0d/%0d (%0d%%)",
             where, used_count[1], limit[1], used_count[2], limit[2], used_count[3], limit[3], used_count[4], limit[4],
             used_count[5], limit[5], (100 * used_count[5]) / limit[5]);
    for (int f = 0; f < 2; f++) begin
      if (trees[f] == 0) continue;
      $display("MEASURE capacity %s: %s %0d trees, %0d leaves, %0d keys in leaves, leaf fill %0d%%, heights 0 to 5: %0d %0d %0d %0d %0d %0d",
               where, f ? "IPv6" : "IPv4", trees[f], leaves[f], keys[f],
               leaves[f] == 0 ? 0 : (100 * keys[f]) / (leaves[f] * (f ? KEYS6 : KEYS4)), heights[f][0], heights[f][1],
               heights[f][2], heights[f][3], heights[f][4], heights[f][5]);
    end
  endtask

  // load to the rating, then delete a share of the routes and add new ones back to the rating
  task automatic test_capacity(input string name);
    /*verilator no_inline_task*/
    int routes4;
    int routes6;
    int rounds;
    int percent;
    if (REDUCED) $fatal(1, "the capacity test runs at the full table size only");
    if (name == "tall" || name == "tall_height") begin
      test_tall(name == "tall_height");
      return;
    end
    case (name)
      "vrfs": begin
        routes4 = 262144;
        routes6 = 65536;
        capacity_vrfs = 4096;
      end
      "one4": begin
        routes4 = 262144;
        routes6 = 0;
        capacity_vrfs = 1;
      end
      "one6": begin
        routes4 = 0;
        routes6 = 65536;
        capacity_vrfs = 1;
      end
      default: $fatal(1, "unknown capacity case %s", name);
    endcase
    if (!$value$plusargs("capacity_batch=%d", capacity_batch)) capacity_batch = 1024;
    if (!$value$plusargs("capacity_rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("capacity_percent=%d", percent)) percent = 33;
    begin
      int divisor;
      if ($value$plusargs("capacity_divisor=%d", divisor)) begin
        routes4 /= divisor;
        routes6 /= divisor;
      end
    end
    clear_world();
    capacity_stop = 1'b0;
    watchdog_at = cycle + 64'd1000000;

    capacity_fill(routes4, routes6, -1, $sformatf("%s load", name));
    capacity_census($sformatf("%s loaded", name), 65536);
    for (int round = 0; round < rounds && !capacity_stop; round++) begin
      capacity_remove((capacity_routes.size() * percent) / 100, round % 2, $sformatf("%s round %0d deletes", name,
                                                                                     round));
      capacity_census($sformatf("%s round %0d after deletes", name, round), 16384);
      capacity_fill(routes4, routes6, 1 - round % 2, $sformatf("%s round %0d adds", name, round));
      capacity_census($sformatf("%s round %0d at the rating", name, round), 65536);
    end
    $display("MEASURE capacity %s: %0d cycles", name, cycle);
  endtask

  // tall tree: one IPv6 tree grown in key order to height 5, then past it or deleted down again
  localparam logic [63:0] TALL_BASE = 64'h2001_0db8_0000_0000;
  localparam int TALL_VRF = 1;
  localparam int TALL_ROUTE_LIMIT = 400000;

  int tall_height;
  int tall_nodes [LEVELS];
  logic [KEY_W-1:0] tall_level1_keys [$];
  prefix_t tall_covers [$];
  int tall_next;

  // node count per level and height of the active tree, sampled into the shape bins
  task automatic tall_walk(input string where);
    /*verilator no_inline_task*/
    int stack_level[$];
    int stack_addr[$];
    node_t root;
    root = read_node(0, root_address(active_epoch, TALL_VRF, 1'b1));
    tall_height = int'(root.header.height);
    for (int l = 0; l < LEVELS; l++) tall_nodes[l] = 0;
    tall_nodes[0] = 1;
    tall_level1_keys.delete();
    if (tall_height != 0) begin
      for (int i = 0; i <= int'(root.header.count); i++) begin
        stack_level.push_back(LEVELS - tall_height);
        stack_addr.push_back(int'(root.child[i]));
      end
    end
    while (stack_level.size() > 0) begin
      int level;
      int addr;
      node_t n;
      level = stack_level.pop_back();
      addr = stack_addr.pop_back();
      if (level >= LEVELS) begin
        errors++;
        $error("%s: tall tree deeper than level 5", where);
        continue;
      end
      n = read_node(level, addr);
      tall_nodes[level]++;
      if (level == 1) for (int i = 0; i < int'(n.header.count); i++) tall_level1_keys.push_back(node_key(n, i, 1'b1));
      if (level < LEVELS - 1) begin
        for (int i = 0; i <= int'(n.header.count); i++) begin
          stack_level.push_back(level + 1);
          stack_addr.push_back(int'(n.child[i]));
        end
      end
    end
    coverage().sample_tree(0, TALL_VRF, 1'b1, tall_height, tall_nodes);
  endtask

  function automatic prefix_t tall_cover(input int block, input int length);
    return make_prefix(TALL_VRF, 1'b1, TALL_BASE + (64'(block) << (64 - length)), length, NH_W'($urandom()));
  endfunction

  // Route i is a /57 to /64 at the start of its own 256 keys, so every route adds two endpoints at the
  // right end of the tree. The /32 over the run and the /48 and /44 over every finished block share
  // their endpoints with the routes and hold span results high in the tree.
  task automatic tall_batch(output prefix_t routes[$]);
    /*verilator no_inline_task*/
    routes.delete();
    while (routes.size() < capacity_batch) begin
      routes.push_back(make_prefix(TALL_VRF, 1'b1, TALL_BASE + 64'(tall_next) * 64'd256, 57 + $urandom() % 8,
                                   NH_W'($urandom())));
      if (tall_next == 0) tall_covers.push_back(tall_cover(0, 32));
      if (tall_next > 0 && tall_next % 256 == 0) tall_covers.push_back(tall_cover(tall_next / 256 - 1, 48));
      if (tall_next > 0 && tall_next % 4096 == 0) tall_covers.push_back(tall_cover(tall_next / 4096 - 1, 44));
      if (tall_next == 0 || tall_next % 256 == 0) routes.push_back(tall_covers[tall_covers.size() - 1]);
      if (tall_next > 0 && tall_next % 4096 == 0) routes.push_back(tall_covers[tall_covers.size() - 2]);
      tall_next++;
    end
  endtask

  // One batch of adds that may fail only for height, and only on a full root of height 5. Every later
  // op of the batch must be refused for the same reason, and the abort must leave the tree and every
  // pool count as they were.
  task automatic tall_adds(input prefix_t routes[$], input string where, output bit refused);
    /*verilator no_inline_task*/
    fail_reason_e fail;
    fail_reason_e first;
    int failed_at;
    int free_before[LEVELS];
    int nodes_before[LEVELS];
    int height_before;
    node_t root;
    refused = 1'b0;
    for (int l = 0; l < LEVELS; l++) begin
      free_before[l] = limit[l] - used_count[l];
      nodes_before[l] = tall_nodes[l];
    end
    height_before = tall_height;
    root = read_node(0, root_address(active_epoch, TALL_VRF, 1'b1));
    begin_batch();
    foreach (routes[i]) model_add(routes[i]);
    failed_at = -1;
    first = FAIL_NONE;
    foreach (routes[i]) begin
      capacity_op(routes[i], 1'b0, '0, fail);
      if (failed_at < 0 && fail != FAIL_NONE) begin
        failed_at = i;
        first = fail;
        $display("MEASURE tall %s: add %0d of %0d (%h/%0d) failed with %s, %0d routes held", where, i + 1,
                 routes.size(), routes[i].low, routes[i].length, fail.name(), capacity_routes.size());
        if (fail != FAIL_HEIGHT) begin
          errors++;
          $error("%s: add %0d of %0d (%h/%0d) failed with %s", where, i + 1, routes.size(), routes[i].low,
                 routes[i].length, fail.name());
        end else if (int'(root.header.height) != MAX_HEIGHT || int'(root.header.count) != KEYS6) begin
          errors++;
          $error("%s: failed for height on a root of height %0d with %0d keys", where, root.header.height,
                 root.header.count);
        end
      end else if (failed_at >= 0 && fail != first) begin
        errors++;
        $error("%s: add %0d after the failure answered %s, not %s", where, i + 1, fail.name(), first.name());
      end
    end
    if (failed_at < 0) begin
      end_batch(1'b1, where);
      foreach (routes[i]) capacity_routes.push_back(routes[i]);
      tall_walk(where);
      return;
    end

    refused = 1'b1;
    if (first == FAIL_HEIGHT) coverage().sample_reason(int'(FAIL_HEIGHT));
    foreach (routes[i]) model_remove(routes[i]);
    end_batch(1'b0, where);
    check_free_counts(free_before, where);
    tall_walk(where);
    if (tall_height != height_before) begin
      errors++;
      $error("%s: height %0d after the abort, %0d before", where, tall_height, height_before);
    end
    for (int l = 1; l < LEVELS; l++) begin
      if (tall_nodes[l] != nodes_before[l]) begin
        errors++;
        $error("%s: level %0d holds %0d nodes of the tree after the abort, %0d before", where, l, tall_nodes[l],
               nodes_before[l]);
      end
    end
  endtask

  task automatic test_tall(input bit past_height);
    /*verilator no_inline_task*/
    int free_start[LEVELS];
    int reached_at[MAX_HEIGHT+1];
    bit lowered_from[MAX_HEIGHT+1];
    bit refused;
    prefix_t routes[$];
    prefix_t contents[$];
    prefix_t first[$];
    int separators_before;
    int batches;
    string name;
    name = past_height ? "tall_height" : "tall";
    if (!$value$plusargs("capacity_batch=%d", capacity_batch)) capacity_batch = 1024;
    clear_world();
    capacity_stop = 1'b0;
    watchdog_at = cycle + 64'd1000000;
    tall_next = 0;
    tall_covers.delete();
    for (int l = 0; l < LEVELS; l++) free_start[l] = limit[l] - used_count[l];
    for (int h = 0; h <= MAX_HEIGHT; h++) begin
      reached_at[h] = -1;
      lowered_from[h] = 1'b0;
    end
    tall_walk("start");
    reached_at[0] = 0;
    batches = 0;

    // grow in key order
    refused = 1'b0;
    while (!capacity_stop && !refused && (past_height || tall_height < MAX_HEIGHT)) begin
      int height_before;
      height_before = tall_height;
      if (tall_next >= TALL_ROUTE_LIMIT) begin
        errors++;
        $error("%s: %0d routes added without a failure for height", name, capacity_routes.size());
        break;
      end
      tall_batch(routes);
      tall_adds(routes, $sformatf("%s grow", name), refused);
      if (tall_height > height_before) begin
        reached_at[tall_height] = capacity_routes.size();
        $display("MEASURE tall %s: height %0d at %0d routes (levels 1 to 5: %0d %0d %0d %0d %0d)", name, tall_height,
                 capacity_routes.size(), tall_nodes[1], tall_nodes[2], tall_nodes[3], tall_nodes[4], tall_nodes[5]);
      end
      // past height 5 every route is checked at each change of height and every 16 batches only,
      // because a check of the whole table after each batch would take most of the run
      batches++;
      if (!past_height || tall_height != height_before || batches % 16 == 0)
        capacity_census($sformatf("%s grow", name), 1024);
    end
    if (!refused && tall_height != MAX_HEIGHT) begin
      errors++;
      $error("%s: the tree stopped at height %0d", name, tall_height);
    end
    if (past_height) begin
      if (!refused) begin
        errors++;
        $error("%s: no batch failed for height", name);
      end
      capacity_census($sformatf("%s after the failed batch", name), 65536);
      return;
    end

    // endpoints that are keys of level-1 nodes go first, so a separator is removed at that level
    foreach (capacity_routes[i]) begin
      bit separator;
      separator = 1'b0;
      foreach (tall_level1_keys[k])
        if (capacity_routes[i].low == tall_level1_keys[k] || capacity_routes[i].high == tall_level1_keys[k])
          separator = 1'b1;
      if (int'(capacity_routes[i].length) < 57) continue;
      if (separator) first.push_back(capacity_routes[i]);
      else contents.push_back(capacity_routes[i]);
    end
    separators_before = coverage().separator_hits[1];
    capacity_deletes(first, $sformatf("%s level-1 separators", name));
    tall_walk("level-1 separators");
    capacity_routes = contents;
    foreach (tall_covers[i]) capacity_routes.push_back(tall_covers[i]);
    capacity_census($sformatf("%s level-1 separators", name), 16384);
    if (coverage().separator_hits[1] == separators_before) begin
      errors++;
      $error("%s: deleting %0d routes at level-1 keys removed no separator at level 1", name, first.size());
    end

    // then the rest in random order, in batches that shrink with the tree, the covers last
    contents.shuffle();
    while (!capacity_stop && (contents.size() > 0 || tall_covers.size() > 0)) begin
      int height_before;
      int size;
      height_before = tall_height;
      routes.delete();
      if (contents.size() > 0) begin
        size = contents.size() / 4;
        if (size < 64) size = 64;
        if (size > capacity_batch) size = capacity_batch;
        while (routes.size() < size && contents.size() > 0) routes.push_back(contents.pop_back());
      end else begin
        routes = tall_covers;
        tall_covers.delete();
      end
      capacity_routes = contents;
      foreach (tall_covers[i]) capacity_routes.push_back(tall_covers[i]);
      capacity_deletes(routes, $sformatf("%s shrink", name));
      tall_walk("shrink");
      if (tall_height < height_before) begin
        lowered_from[height_before] = 1'b1;
        $display("MEASURE tall %s: height %0d lowered to %0d at %0d routes (levels 1 to 5: %0d %0d %0d %0d %0d)", name,
                 height_before, tall_height, capacity_routes.size(), tall_nodes[1], tall_nodes[2], tall_nodes[3],
                 tall_nodes[4], tall_nodes[5]);
      end
      capacity_census($sformatf("%s shrink", name), 1024);
    end

    if (tall_height != 0 || tall_nodes[5] != 0) begin
      errors++;
      $error("%s: the empty tree has height %0d and %0d leaves", name, tall_height, tall_nodes[5]);
    end
    check_free_counts(free_start, $sformatf("%s emptied", name));
    $display("MEASURE tall %s: heights reached at %0d %0d %0d %0d %0d routes, root lowered from 5 %0d, from 4 %0d",
             name, reached_at[1], reached_at[2], reached_at[3], reached_at[4], reached_at[5], lowered_from[5],
             lowered_from[4]);
    $display("MEASURE tall %s: %0d level-1 separators removed, %0d cycles", name,
             coverage().separator_hits[1] - separators_before, cycle);
  endtask

  string capacity_name;
  int reserve_worlds;

  // the same with the routes sorted in chunks of 64, as the sorter hands them over
  task automatic test_rate_sorted(input int routes);
    /*verilator no_inline_task*/
    longint start;
    longint stop;
    prefix_t chunk [$];
    int failed;
    clear_world();
    begin_batch();
    start = cycle;
    for (int i = 0; i < routes; i++) begin
      prefix_t p;
      bit fresh;
      p = make_prefix(10, 1'b0, {32'h0, $urandom()}, 16 + ($urandom() % 17), NH_W'(i));
      fresh = find_prefix(p) < 0;
      foreach (chunk[j]) if (chunk[j].low == p.low && chunk[j].length == p.length) fresh = 1'b0;
      if (fresh) chunk.push_back(p);
      if (chunk.size() == 64 || (i == routes - 1 && chunk.size() != 0)) begin
        apply_sorted(chunk, failed);
        if (failed != 0) begin
          errors++;
          $error("sorted rate: %0d ops failed", failed);
        end
        chunk.delete();
      end
    end
    while (!engine_idle) @(posedge clk);
    stop = cycle;
    $display("sorted rate: %0d routes in %0d cycles, %0d cycles a route", table_q.size(), stop - start,
             (stop - start) / table_q.size());
    end_batch(1'b1, "sorted rate");
    report_fill(10, 1'b0, "sorted rate");
    check_all(10, 1'b0, 1024, "sorted rate");
  endtask

  // pool requests of the open batch, counted per level at the pool interface
  bit search_on;
  int search_allocs [LEVELS];
  int search_replaced [LEVELS];
  int search_uncredited [LEVELS];
  always @(posedge clk) begin
    if (rst_n && search_on) begin
      for (int l = 1; l < LEVELS; l++) begin
        // a replaced node counts from the cycle after its log, because the copy must be asked for after it
        if (alloc[l]) begin
          search_allocs[l]++;
          if (search_allocs[l] > search_replaced[l]) search_uncredited[l]++;
        end
        if (replace[l]) search_replaced[l]++;
      end
    end
  end

  // reserve search: random trees cut down by batches of route deletes
  typedef struct {
    int vrf;
    bit family;
    logic [63:0] base;
    int window;
  } search_tree_t;

  search_tree_t search_trees [$];
  int search_worst_allocs [LEVELS];
  int search_worst_deletes [LEVELS];
  int search_total_allocs [LEVELS];
  int search_at_bound [LEVELS];
  int search_batches_of_size [5];
  int search_batches_at_height [LEVELS];
  int search_deletes;
  int search_refills;
  int search_thinned;
  int search_failed_grows;
  int search_world;
  int search_batch;

  function automatic int search_max_length(input bit family);
    if (fam6(family)) return 64;
    return HOST_EN ? 31 : 32;
  endfunction

  function automatic int search_height(input int vrf, input bit family);
    node_t root;
    root = read_node(0, root_address(!active_epoch, vrf, family));
    return int'(root.header.height);
  endfunction

  function automatic int search_count(input int vrf, input bit family);
    int n;
    n = 0;
    foreach (table_q[i]) if (int'(table_q[i].vrf) == vrf && table_q[i].family == family) n++;
    return n;
  endfunction

  function automatic string search_text(input prefix_t p);
    return $sformatf("vrf %0d family %0d %h/%0d", p.vrf, p.family, p.low, p.length);
  endfunction

  // new route: free, adjacent to a held one, inside it or around it
  function automatic prefix_t search_route(input search_tree_t t, input prefix_t taken[$]);
    prefix_t p;
    prefix_t held[$];
    int w;
    int most;
    w = width_of(t.family);
    most = search_max_length(t.family);
    foreach (table_q[i]) if (int'(table_q[i].vrf) == t.vrf && table_q[i].family == t.family) held.push_back(table_q[i]);
    for (int attempt = 0; attempt < 16; attempt++) begin
      int kind;
      int length;
      logic [63:0] addr;
      logic [63:0] span;
      prefix_t q;
      bit clash;
      kind = (held.size() == 0) ? 0 : $urandom() % 8;
      if (kind > 2) q = held[$urandom() % held.size()];
      case (kind)
        3: begin
          length = int'(q.length);
          addr = 64'(q.high);
          if (q.high[w]) continue;
        end
        4: begin
          if (int'(q.length) >= most) continue;
          length = int'(q.length) + 1 + $urandom() % (most - int'(q.length));
          addr = 64'(q.low);
        end
        5: begin
          if (int'(q.length) >= most) continue;
          length = int'(q.length) + 1 + $urandom() % (most - int'(q.length));
          addr = 64'(q.high - (KEY_W'(1) << (w - length)));
        end
        6: begin
          if (int'(q.length) >= most) continue;
          length = int'(q.length) + 1 + $urandom() % (most - int'(q.length));
          span = 64'(q.high - q.low);
          addr = 64'(q.low) + ({$urandom(), $urandom()} & (span - 1));
        end
        7: begin
          if (q.length == 0) continue;
          length = int'(q.length) - 1 - $urandom() % 4;
          if (length < 0) length = 0;
          addr = 64'(q.low);
        end
        default: begin
          length = t.window + $urandom() % (most - t.window + 1);
          span = (t.window == 0) ? '1 : ((64'd1 << (w - t.window)) - 1);
          addr = (t.base & ~span) | ({$urandom(), $urandom()} & span);
        end
      endcase
      p = make_prefix(t.vrf, t.family, addr, length, NH_W'($urandom()));
      clash = find_prefix(p) >= 0;
      foreach (taken[j]) if (taken[j].low == p.low && taken[j].length == p.length) clash = 1'b1;
      if (!clash) return p;
    end
    p = '0;
    return p;
  endfunction

  // grow a tree to a height
  task automatic search_grow(input search_tree_t t, input int height, input int extra);
    /*verilator no_inline_task*/
    int failed;
    int chunks;
    chunks = 0;
    while (chunks < (fam6(t.family) ? 48 : 96)) begin
      prefix_t routes[$];
      int size;
      size = (search_height(t.vrf, t.family) + 1 < height) ? 64 : 8 + $urandom() % 57;
      for (int i = 0; i < size; i++) begin
        prefix_t p;
        p = search_route(t, routes);
        if (p.result.valid) routes.push_back(p);
      end
      watchdog_at = cycle + 64'd1000000;
      begin_batch();
      apply_sorted(routes, failed);
      end_batch(1'b1, "reserve search grow");
      chunks++;
      if (failed != 0) begin
        search_failed_grows++;
        break;
      end
      if (search_height(t.vrf, t.family) >= height) begin
        if (extra == 0 || search_height(t.vrf, t.family) >= 3) break;
        extra--;
      end
    end
  endtask

  // level of the internal node that holds the key on its path, or -1 when only a leaf or nothing holds it
  function automatic int search_separator_level(input int vrf, input bit family, input logic [KEY_W-1:0] k);
    node_t n;
    int level;
    int height;
    n = read_node(0, root_address(!active_epoch, vrf, family));
    height = int'(n.header.height);
    if (height == 0) return -1;
    level = 0;
    while (level < LEVELS - 1) begin
      int idx;
      for (int i = 0; i < int'(n.header.count); i++) if (node_key(n, i, family) == k) return level;
      idx = child_index(n, k, family);
      level = (level == 0) ? LEVELS - height : level + 1;
      n = read_node(level, int'(n.child[idx]));
    end
    return -1;
  endfunction

  function automatic int search_leaf(input int vrf, input bit family, input logic [KEY_W-1:0] k);
    node_t n;
    int level;
    int addr;
    int height;
    n = read_node(0, root_address(!active_epoch, vrf, family));
    height = int'(n.header.height);
    if (height == 0) return -1;
    level = 0;
    addr = -1;
    while (level < LEVELS - 1) begin
      level = (level == 0) ? LEVELS - height : level + 1;
      addr = int'(n.child[child_index(n, k, family)]);
      n = read_node(level, addr);
    end
    return addr;
  endfunction

  // A delete walks two paths when its ends lie in different leaves, and an end that no other route shares is removed,
  // which in a leaf at half fill or less takes a join or a rebalance. Such routes are sought out from a sample.
  function automatic int search_score(input prefix_t p, const ref int ends[endpoint_key_t]);
    logic [KEY_W-1:0] keys[2];
    int leaves[2];
    int score;
    int vrf;
    int half;
    vrf = int'(p.vrf);
    half = ((fam6(p.family) ? KEYS6 : KEYS4) + 1) / 2;
    keys[0] = p.low;
    keys[1] = p.high;
    score = 0;
    foreach (keys[e]) begin
      leaves[e] = search_leaf(vrf, p.family, keys[e]);
      if (ends[{p.vrf, p.family, keys[e]}] == 1) begin
        score += 2;
        if (leaves[e] >= 0 && int'(read_node(LEVELS - 1, leaves[e]).header.count) <= half) score += 2;
      end
    end
    if (leaves[0] != leaves[1]) score += 3;
    if (search_separator_level(vrf, p.family, p.high) >= 0) score += 1;
    return score;
  endfunction

  // routes of one delete batch
  function automatic void search_pick(input int size, output prefix_t picks[$]);
    prefix_t pool[$];
    search_tree_t t;
    int kind;
    kind = $urandom() % 6;
    t = search_trees[$urandom() % search_trees.size()];
    foreach (table_q[i]) begin
      if (kind == 0 || (int'(table_q[i].vrf) == t.vrf && table_q[i].family == t.family)) pool.push_back(table_q[i]);
    end
    if (pool.size() == 0) pool = table_q;
    case (kind)
      1: begin
        int start;
        pool.sort(x) with ({x.low, x.high});
        start = $urandom() % pool.size();
        for (int i = start; i < pool.size() && picks.size() < size; i++) picks.push_back(pool[i]);
      end
      2: begin
        prefix_t seed;
        seed = pool[$urandom() % pool.size()];
        picks.push_back(seed);
        pool.shuffle();
        foreach (pool[i]) begin
          if (picks.size() >= size) break;
          if (pool[i] != seed && (contains(pool[i], seed) || contains(seed, pool[i]))) picks.push_back(pool[i]);
        end
      end
      4, 5: begin
        prefix_t sample[$];
        int scores[$];
        int ends [endpoint_key_t];
        foreach (table_q[i]) begin
          ends[{table_q[i].vrf, table_q[i].family, table_q[i].low}]++;
          ends[{table_q[i].vrf, table_q[i].family, table_q[i].high}]++;
        end
        pool.shuffle();
        for (int i = 0; i < pool.size() && i < 48; i++) sample.push_back(pool[i]);
        foreach (sample[i]) scores.push_back(search_score(sample[i], ends));
        for (int best = 12; best >= 0 && picks.size() < size; best--) begin
          foreach (sample[i]) if (scores[i] == best && picks.size() < size) picks.push_back(sample[i]);
        end
      end
      default: begin
        pool.shuffle();
        for (int i = 0; i < pool.size() && picks.size() < size; i++) picks.push_back(pool[i]);
      end
    endcase
  endfunction

  // one delete batch against the copy bound
  task automatic search_delete_batch(input prefix_t picks[$], input bit single);
    /*verilator no_inline_task*/
    int used_at_begin [LEVELS];
    int failed;
    int tallest;
    string batch_text;
    tallest = 0;
    batch_text = "";
    foreach (picks[i]) begin
      int h;
      h = search_height(int'(picks[i].vrf), picks[i].family);
      if (h > tallest) tallest = h;
      batch_text = {batch_text, (i == 0) ? "" : ", ", search_text(picks[i]),
                    $sformatf(" (tree of %0d routes, height %0d)", search_count(int'(picks[i].vrf), picks[i].family), h)};
    end
    watchdog_at = cycle + 64'd1000000;
    begin_batch();
    for (int l = 0; l < LEVELS; l++) begin
      used_at_begin[l] = used_count[l];
      search_allocs[l] = 0;
      search_replaced[l] = 0;
      search_uncredited[l] = 0;
    end
    search_on = 1'b1;
    if (single) begin
      delete_route(picks[0], FAIL_NONE, 1'b0);
    end else begin
      bit removes[$];
      foreach (picks[i]) removes.push_back(1'b1);
      apply_mixed(picks, removes, failed);
      if (failed != 0) begin
        errors++;
        $error("reserve search world %0d batch %0d: %0d of %0d deletes failed: %s", search_world, search_batch, failed,
               picks.size(), batch_text);
      end
    end
    while (!engine_idle) @(posedge clk);
    search_on = 1'b0;

    for (int l = 1; l < LEVELS; l++) begin
      if (search_allocs[l] > 4 * picks.size() || search_allocs[l] > used_at_begin[l] || search_uncredited[l] != 0) begin
        errors++;
        $error("%s%s", $sformatf("reserve search world %0d batch %0d level %0d: %0d allocations (%0d before their ",
                                 search_world, search_batch, l, search_allocs[l], search_uncredited[l]),
               $sformatf("replaced node) and %0d replaced for %0d route deletes with %0d nodes in use: %s",
                         search_replaced[l], picks.size(), used_at_begin[l], batch_text));
      end
      if (search_worst_deletes[l] == 0 || search_allocs[l] * search_worst_deletes[l] > search_worst_allocs[l] * picks.size()) begin
        search_worst_allocs[l] = search_allocs[l];
        search_worst_deletes[l] = picks.size();
      end
      search_total_allocs[l] += search_allocs[l];
      if (search_allocs[l] == 4 * picks.size()) search_at_bound[l]++;
    end
    search_batches_of_size[picks.size()]++;
    search_batches_at_height[tallest]++;
    search_deletes += picks.size();
    search_batch++;

    end_batch(1'b1, "reserve search");
    foreach (picks[i]) begin
      check_around(picks[i], "reserve search");
      check_tree(!active_epoch, int'(picks[i].vrf), picks[i].family, 1'b1, "reserve search");
    end
  endtask

  task automatic search_thin(input int size);
    /*verilator no_inline_task*/
    prefix_t picks[$];
    bit removes[$];
    int failed;
    picks = table_q;
    picks.shuffle();
    while (picks.size() > size) void'(picks.pop_back());
    foreach (picks[i]) removes.push_back(1'b1);
    watchdog_at = cycle + 64'd1000000;
    begin_batch();
    apply_mixed(picks, removes, failed);
    if (failed != 0) begin
      errors++;
      $error("reserve search world %0d: %0d of %0d deletes of a thinning batch failed", search_world, failed, size);
    end
    end_batch(1'b1, "reserve search thinning");
    search_thinned++;
  endtask

  // reserve search
  task automatic test_reserve_search(input int worlds);
    /*verilator no_inline_task*/
    for (int l = 0; l < LEVELS; l++) begin
      search_worst_allocs[l] = 0;
      search_worst_deletes[l] = 0;
      search_total_allocs[l] = 0;
      search_at_bound[l] = 0;
      search_batches_at_height[l] = 0;
    end
    foreach (search_batches_of_size[i]) search_batches_of_size[i] = 0;
    search_deletes = 0;
    search_refills = 0;
    search_thinned = 0;
    search_failed_grows = 0;
    search_batch = 0;
    for (search_world = 0; search_world < worlds; search_world++) begin
      int trees;
      int refills;
      int grown;
      clear_world();
      search_trees.delete();
      trees = 1 + $urandom() % 2;
      for (int i = 0; i < trees; i++) begin
        search_tree_t t;
        int height;
        t.vrf = (search_world + 3 * i) % (1 << VRF_IDX_W);
        t.family = IPV6_EN ? ((search_world + i) % 2 == 1) : 1'b0;
        t.base = {$urandom(), $urandom()};
        t.window = fam6(t.family) ? 8 + $urandom() % 40 : 4 + $urandom() % 16;
        if ($urandom() % 8 == 0) t.window = 0;
        search_trees.push_back(t);
        height = 1 + (search_world / 2 + i) % 3;
        search_grow(t, height, $urandom() % 3);
        $display("reserve search world %0d: vrf %0d family %0d, %0d routes, height %0d", search_world, t.vrf, t.family,
                 search_count(t.vrf, t.family), search_height(t.vrf, t.family));
      end
      foreach (search_trees[i]) check_all(search_trees[i].vrf, search_trees[i].family, 64, "reserve search grown");

      refills = 0;
      grown = table_q.size();
      while (table_q.size() > 0) begin
        prefix_t picks[$];
        bit single;
        int size;
        if (refills < 3 && $urandom() % 64 == 0) begin
          search_tree_t t;
          t = search_trees[$urandom() % search_trees.size()];
          search_grow(t, 0, 0);
          refills++;
          search_refills++;
          continue;
        end
        // Large trees are thinned by unjudged batches of 24 deletes down to 60 percent of their routes, so that the
        // judged batches meet leaves at half fill while the tree is still tall.
        if (table_q.size() > 400 && 10 * table_q.size() > 6 * grown && $urandom() % 2 == 0) begin
          search_thin(24);
          continue;
        end
        single = $urandom() % 3 == 0;
        size = single ? 1 : 1 + $urandom() % GUARANTEED_DELETES;
        search_pick(size, picks);
        search_delete_batch(picks, single);
        if (errors > 50) break;
      end
      foreach (search_trees[i]) check_all(search_trees[i].vrf, search_trees[i].family, 64, "reserve search emptied");
      if (errors > 50) break;
    end

    $display("reserve search: %0d worlds, %0d delete batches (%0d, %0d, %0d and %0d of 1 to 4 deletes), %0d deletes, %0d refills",
             search_world, search_batch, search_batches_of_size[1], search_batches_of_size[2], search_batches_of_size[3],
             search_batches_of_size[4], search_deletes, search_refills);
    $display("reserve search: %0d thinning batches of 24 deletes", search_thinned);
    $display("reserve search: delete batches by tallest tree touched: %0d at height 0, %0d at 1, %0d at 2, %0d at 3, %0d at 4",
             search_batches_at_height[0], search_batches_at_height[1], search_batches_at_height[2],
             search_batches_at_height[3], search_batches_at_height[4]);
    $display("reserve search: engine events over the run: %0d rebalances, %0d joins, %0d separators removed above leaves, %0d roots lowered",
             count_rebalance, count_join, count_separator, count_lower);
    $display("reserve search: %0d cycles", cycle);
    if (search_failed_grows != 0) $display("reserve search: %0d add batches refused while growing", search_failed_grows);
    for (int l = 1; l < LEVELS; l++) begin
      $display("MEASURE reserve search level %0d: worst %0d allocations for %0d deletes (%0d.%02d a delete), %s", l,
               search_worst_allocs[l], search_worst_deletes[l],
               (search_worst_deletes[l] == 0) ? 0 : search_worst_allocs[l] / search_worst_deletes[l],
               (search_worst_deletes[l] == 0) ? 0 : (100 * search_worst_allocs[l] / search_worst_deletes[l]) % 100,
               $sformatf("%0d batches at 4 a delete, %0d allocations in all", search_at_bound[l], search_total_allocs[l]));
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    unc_level = -1;
    unc_addr = -1;
    active_epoch = 1'b0;
    preload_count = 0;
    count_split = 0;
    count_split_wait = 0;
    count_tri_wait = 0;
    count_tri = 0;
    count_shift = 0;
    count_rebalance = 0;
    count_join = 0;
    count_separator = 0;
    count_lower = 0;
    separator_level = -1;
    count_separator_drain = 0;
    count_separator_stale = 0;
    count_fresh_walk = 0;
    lower_last = 1'b0;
    count_refused = 0;
    count_refused_in_run = 0;
    first_fail = FAIL_NONE;
    count_other_fail = 0;
    ops_failed = 0;
    rst_n = 1'b0;
    op_valid = 1'b0;
    op_high = 1'b0;
    op = '0;
    batch_begin = 1'b0;
    retired_alloc = '0;
    retired_alloc_index = '0;
    shadow_epoch = 1'b1;
    for (int l = 0; l < LEVELS; l++) begin
      limit[l] = level_nodes(l);
      high_water[l] = 0;
      used_count[l] = 0;
    end
    watchdog_at = WATCHDOG_CYCLES;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if ($value$plusargs("reserve_worlds=%d", reserve_worlds)) begin
      test_reserve_search(reserve_worlds);
      $display("%0d keys checked, %0d errors", checks, errors);
      coverage().report();
      if (errors == 0) $display("RESULT: PASS tb_build_tree reserve search");
      else $display("RESULT: FAIL tb_build_tree reserve search");
      $finish;
    end

    if ($value$plusargs("capacity=%s", capacity_name)) begin
      test_capacity(capacity_name);
      $display("%0d keys checked, %0d errors", checks, errors);
      coverage().report();
      if (errors == 0) $display("RESULT: PASS tb_build_tree capacity %s", capacity_name);
      else $display("RESULT: FAIL tb_build_tree capacity %s", capacity_name);
      $finish;
    end

    test_adjacent();
    $display("adjacent done, %0d errors", errors);
    test_edges();
    $display("edges done, %0d errors", errors);
    test_review();
    $display("review done, %0d errors", errors);
    test_nested();
    $display("nested done, %0d errors", errors);
    test_leaf_boundary();
    $display("leaf boundary done, %0d errors", errors);
    test_back_to_back();
    $display("back to back done, %0d errors", errors);
    test_fresh();
    $display("fresh done, %0d errors", errors);
    test_leaf_run();
    $display("leaf run done, %0d errors", errors);
    test_nested_delete();
    $display("nested delete done, %0d errors", errors);
    test_random(12, 40, 3, 1'b1, 1'b0);
    $display("random done, %0d errors", errors);
    test_random(10, 60, 1, 1'b1, 1'b1);
    $display("dense random done, %0d errors", errors);
    test_churn();
    $display("churn done, %0d errors", errors);
    test_pool();
    $display("pool done, %0d errors", errors);
    test_pool_run();
    $display("pool run done, %0d errors", errors);
    test_uncorrectable();
    $display("uncorrectable done, %0d errors", errors);
    test_separator();
    $display("separator done, %0d errors", errors);
    test_lower();
    $display("lower done, %0d errors", errors);
    test_shrink();
    $display("shrink done, %0d errors, cycle %0d", errors, cycle);
    test_split_directed();
    $display("directed splits done, %0d errors", errors);
    test_wq_near_full();
    $display("write queue near full done, %0d errors", errors);
    test_same_nodes();
    $display("same nodes done, %0d errors", errors);
    test_fresh_port(4000);
    $display("fresh port done, %0d errors", errors);
    if (!REDUCED) begin
      test_height();
      $display("height done, %0d errors", errors);
    end else begin
      $display("height: not run in the reduced build, whose levels 1 and 2 hold 8 nodes");
    end
    test_rate(1024);
    test_rate_sorted(1024);

    $display("engine events: %0d splits, %0d splits of two into three, %0d shifts on insert, %0d rebalances, %0d joins",
             count_split, count_tri, count_shift, count_rebalance, count_join);
    $display("engine events: %0d separators removed above leaves, %0d left probes repeated, %0d kept on a stale one",
             count_separator, count_separator_drain, count_separator_stale);
    $display("engine events: %0d roots lowered", count_lower);
    $display("%0d keys checked, %0d errors", checks, errors);
    coverage().report();
    if (errors == 0) $display("RESULT: PASS tb_build_tree");
    else $display("RESULT: FAIL tb_build_tree");
    $finish;
  end

endmodule
