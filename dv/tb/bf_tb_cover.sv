package bf_tb_cover_pkg;

  // codes of the interface specification
  localparam int SPEC_IRQS = 11;
  localparam int SPEC_REASONS = 8;
  localparam int SPEC_TABLE_CODES = 11;
  localparam int SPEC_POOL_LEVELS = 5;
  localparam int SPEC_RECORD_KINDS = 10;

  // record kinds in header order, the batch end last
  localparam int RECORD_CODES[SPEC_RECORD_KINDS] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 15};

  // result and route sources: 1 tree, 2 host table A, 3 host table B, and the ACL stage as 4
  localparam int SOURCE_TREE = 1;
  localparam int SOURCE_HOST_A = 2;
  localparam int SOURCE_HOST_B = 3;
  localparam int SOURCE_ACL = 4;

  // corner cases of the requirements, the kick bound once for each kind of table
  typedef enum int {
    CORNER_DEFAULT_WITH_MAX_HOST = 0,
    CORNER_DELETE_ACROSS_LEAF_BOUNDARY = 1,
    CORNER_COMMIT_AFTER_ACTIVATION = 2,
    CORNER_LOOKUP_BEFORE_TICK = 3,
    CORNER_KICK_BOUND_HOST = 4,
    CORNER_KICK_BOUND_ACL = 5,
    CORNER_COUNT = 6
  } corner_e;

  // route tree changes seen between two walks of one tree
  typedef enum int {
    SHAPE_SPLIT = 0,
    SHAPE_JOIN = 1,
    SHAPE_ROOT_RAISED = 2,
    SHAPE_ROOT_LOWERED = 3,
    SHAPE_COUNT = 4
  } shape_e;

  // route engine events
  typedef enum int {
    ENGINE_SPLIT = 0,
    ENGINE_THREE_WAY_SPLIT = 1,
    ENGINE_SHIFT = 2,
    ENGINE_REBALANCE = 3,
    ENGINE_JOIN = 4,
    ENGINE_SEPARATOR = 5,
    ENGINE_ROOT_LOWERED = 6,
    ENGINE_COUNT = 7
  } engine_e;

  // the separator level is the only level the engine events carry
  localparam int SEPARATOR_LEVELS = 5;

  class bf_coverage;
    int unsigned record_hits[SPEC_RECORD_KINDS];
    int unsigned route_hits[2][4][2];
    int unsigned result_hits[5][2];
    int unsigned reason_hits[SPEC_REASONS + 1];
    int unsigned irq_hits[SPEC_IRQS];
    int unsigned ecc_hits[3][SPEC_TABLE_CODES];
    int unsigned corner_hits[CORNER_COUNT];
    int unsigned shape_hits[SHAPE_COUNT][SPEC_POOL_LEVELS + 1];
    int unsigned engine_hits[ENGINE_COUNT];
    int unsigned separator_hits[SEPARATOR_LEVELS];

    // last walk of every tree, by card, vrf and family
    int last_height[string];
    int last_nodes[string][SPEC_POOL_LEVELS + 1];

    covergroup record_cg with function sample(int kind);
      kind_cp: coverpoint kind {
        bins route_add = {1};
        bins route_delete = {2};
        bins nh_set = {3};
        bins group_set = {4};
        bins acl_add = {5};
        bins acl_delete = {6};
        bins range_set = {7};
        bins tuple_set = {8};
        bins default_set = {9};
        bins batch_end = {15};
      }
    endgroup

    // host table B holds IPv6 routes only, so its IPv4 bin is left out of the combined point
    covergroup route_cg with function sample(bit remove, int source, bit family);
      remove_cp: coverpoint remove {
        bins add = {0};
        bins delete = {1};
      }
      place_cp: coverpoint (source * 2 + int'(family)) {
        bins tree_v4 = {2};
        bins tree_v6 = {3};
        bins host_a_v4 = {4};
        bins host_a_v6 = {5};
        bins host_b_v6 = {7};
      }
      remove_place_cross: cross remove_cp, place_cp;
    endgroup

    covergroup result_cg with function sample(int source, bit family);
      place_cp: coverpoint (source * 2 + int'(family)) {
        bins tree_v4 = {2};
        bins tree_v6 = {3};
        bins host_a_v4 = {4};
        bins host_a_v6 = {5};
        bins host_b_v6 = {7};
        bins acl_v4 = {8};
        bins acl_v6 = {9};
      }
    endgroup

    covergroup reason_cg with function sample(int reason);
      reason_cp: coverpoint reason {
        bins pool = {1};
        bins height = {2};
        bins malformed = {3};
        bins count = {4};
        bins log_overflow = {5};
        bins uncorrectable = {6};
        bins search_bound = {7};
        bins host_b_full = {8};
      }
    endgroup

    covergroup irq_cg with function sample(int number);
      irq_cp: coverpoint number {
        bins irq[] = {[0:SPEC_IRQS-1]};
      }
    endgroup

    covergroup ecc_cg with function sample(int bits, int table_code);
      bits_cp: coverpoint bits {
        bins single = {1};
        bins double = {2};
      }
      table_cp: coverpoint table_code {
        bins table_code[] = {[0:SPEC_TABLE_CODES-1]};
      }
      bits_table_cross: cross bits_cp, table_cp;
    endgroup

    covergroup corner_cg with function sample(int corner);
      corner_cp: coverpoint corner {
        bins default_with_max_host = {CORNER_DEFAULT_WITH_MAX_HOST};
        bins delete_across_leaf_boundary = {CORNER_DELETE_ACROSS_LEAF_BOUNDARY};
        bins commit_after_activation = {CORNER_COMMIT_AFTER_ACTIVATION};
        bins lookup_before_tick = {CORNER_LOOKUP_BEFORE_TICK};
        bins kick_bound_host = {CORNER_KICK_BOUND_HOST};
        bins kick_bound_acl = {CORNER_KICK_BOUND_ACL};
      }
    endgroup

    covergroup shape_cg with function sample(int change, int level);
      change_cp: coverpoint change {
        bins split = {SHAPE_SPLIT};
        bins joined = {SHAPE_JOIN};
        bins root_raised = {SHAPE_ROOT_RAISED};
        bins root_lowered = {SHAPE_ROOT_LOWERED};
      }
      level_cp: coverpoint level {
        bins level[] = {[1:SPEC_POOL_LEVELS]};
      }
      change_level_cross: cross change_cp, level_cp;
    endgroup

    covergroup engine_cg with function sample(int event_code);
      event_cp: coverpoint event_code {
        bins split = {ENGINE_SPLIT};
        bins three_way_split = {ENGINE_THREE_WAY_SPLIT};
        bins shift = {ENGINE_SHIFT};
        bins rebalance = {ENGINE_REBALANCE};
        bins joined = {ENGINE_JOIN};
        bins separator = {ENGINE_SEPARATOR};
        bins root_lowered = {ENGINE_ROOT_LOWERED};
      }
    endgroup

    covergroup separator_cg with function sample(int level);
      level_cp: coverpoint level {
        bins level[] = {[0:SEPARATOR_LEVELS-1]};
      }
    endgroup

    function new();
      record_cg = new();
      route_cg = new();
      result_cg = new();
      reason_cg = new();
      irq_cg = new();
      ecc_cg = new();
      corner_cg = new();
      shape_cg = new();
      engine_cg = new();
      separator_cg = new();
    endfunction

    // change records written through the change queue
    function void sample_record(int kind, bit family, int source);
      for (int i = 0; i < SPEC_RECORD_KINDS; i++) begin
        if (RECORD_CODES[i] == kind) begin
          record_cg.sample(kind);
          record_hits[i]++;
        end
      end
      if ((kind == 1 || kind == 2) && source >= SOURCE_TREE && source <= SOURCE_HOST_B) begin
        route_cg.sample(kind == 2, source, family);
        route_hits[kind - 1][source][family]++;
      end
    endfunction

    // expected results, from the model
    function void sample_result(bit family, bit route_hit, int source, bit acl_hit);
      if (route_hit && source >= SOURCE_TREE && source <= SOURCE_HOST_B) begin
        result_cg.sample(source, family);
        result_hits[source][family]++;
      end
      if (acl_hit) begin
        result_cg.sample(SOURCE_ACL, family);
        result_hits[SOURCE_ACL][family]++;
      end
    endfunction

    // BATCH_STATUS read as failed
    function void sample_reason(int reason);
      if (reason < 1 || reason > SPEC_REASONS) return;
      reason_cg.sample(reason);
      reason_hits[reason]++;
    endfunction

    // IRQ_STATUS read with bits set
    function void sample_irqs(bit [31:0] status);
      for (int i = 0; i < SPEC_IRQS; i++) begin
        if (status[i]) begin
          irq_cg.sample(i);
          irq_hits[i]++;
        end
      end
    endfunction

    // a damaged word met by a lookup, a probe or the scrubber
    function void sample_ecc(int bits, int table_code);
      if (bits < 1 || bits > 2 || table_code < 0 || table_code >= SPEC_TABLE_CODES) return;
      ecc_cg.sample(bits, table_code);
      ecc_hits[bits][table_code]++;
    endfunction

    function void sample_corner(corner_e corner);
      corner_cg.sample(int'(corner));
      corner_hits[corner]++;
    endfunction

    function void sample_shape(shape_e change, int level);
      if (level < 1 || level > SPEC_POOL_LEVELS) return;
      shape_cg.sample(int'(change), level);
      shape_hits[change][level]++;
    endfunction

    // node counts per pool level and height of one tree of the active epoch, against its last walk
    function void sample_tree(int card, int vrf, bit family, int height, int nodes[SPEC_POOL_LEVELS + 1]);
      string tree;
      tree = $sformatf("%0d.%0d.%0d", card, vrf, family);
      if (last_height.exists(tree)) begin
        if (height > last_height[tree]) sample_shape(SHAPE_ROOT_RAISED, height);
        if (height < last_height[tree]) sample_shape(SHAPE_ROOT_LOWERED, last_height[tree]);
        for (int l = 1; l <= SPEC_POOL_LEVELS; l++) begin
          if (nodes[l] > last_nodes[tree][l] && last_nodes[tree][SPEC_POOL_LEVELS] > 0) sample_shape(SHAPE_SPLIT, l);
          if (nodes[l] < last_nodes[tree][l] && nodes[SPEC_POOL_LEVELS] > 0) sample_shape(SHAPE_JOIN, l);
        end
      end
      last_height[tree] = height;
      for (int l = 0; l <= SPEC_POOL_LEVELS; l++) last_nodes[tree][l] = nodes[l];
    endfunction

    // a card's trees start empty after its reset
    function void forget_card(int card);
      string prefix;
      string names[$];
      prefix = $sformatf("%0d.", card);
      foreach (last_height[tree]) if (tree.substr(0, prefix.len() - 1) == prefix) names.push_back(tree);
      foreach (names[i]) begin
        last_height.delete(names[i]);
        last_nodes.delete(names[i]);
      end
    endfunction

    function void sample_engine(engine_e event_code);
      engine_cg.sample(int'(event_code));
      engine_hits[event_code]++;
    endfunction

    function void sample_separator(int level);
      sample_engine(ENGINE_SEPARATOR);
      if (level < 0 || level >= SEPARATOR_LEVELS) return;
      separator_cg.sample(level);
      separator_hits[level]++;
    endfunction

    // every bin with its count, hit or not, then a closing count
    function void report();
      string kind_names[SPEC_RECORD_KINDS] = '{"route_add", "route_delete", "nh_set", "group_set", "acl_add",
                                               "acl_delete", "range_set", "tuple_set", "default_set", "batch_end"};
      string source_names[5] = '{"", "tree", "host_a", "host_b", "acl"};
      string family_names[2] = '{"v4", "v6"};
      string remove_names[2] = '{"add", "delete"};
      string bits_names[3] = '{"", "single", "double"};
      string reason_names[SPEC_REASONS + 1] = '{"", "pool", "height", "malformed", "count", "log_overflow",
                                                "uncorrectable", "search_bound", "host_b_full"};
      string corner_names[CORNER_COUNT] = '{"default_with_max_host", "delete_across_leaf_boundary",
                                            "commit_after_activation", "lookup_before_tick", "kick_bound_host",
                                            "kick_bound_acl"};
      string shape_names[SHAPE_COUNT] = '{"split", "join", "root_raised", "root_lowered"};
      string engine_names[ENGINE_COUNT] = '{"split", "three_way_split", "shift", "rebalance", "join", "separator",
                                            "root_lowered"};
      int defined;
      int hit;
      defined = 0;
      hit = 0;

      foreach (record_hits[i]) show($sformatf("record.%s", kind_names[i]), record_hits[i], defined, hit);
      for (int r = 0; r < 2; r++)
        for (int s = SOURCE_TREE; s <= SOURCE_HOST_B; s++)
          for (int f = 0; f < 2; f++)
            if (s != SOURCE_HOST_B || f == 1)
              show($sformatf("route.%s.%s_%s", remove_names[r], source_names[s], family_names[f]), route_hits[r][s][f],
                   defined, hit);
      for (int s = SOURCE_TREE; s <= SOURCE_ACL; s++)
        for (int f = 0; f < 2; f++)
          if (s != SOURCE_HOST_B || f == 1)
            show($sformatf("result.%s_%s", source_names[s], family_names[f]), result_hits[s][f], defined, hit);
      for (int r = 1; r <= SPEC_REASONS; r++) show($sformatf("reason.%0d_%s", r, reason_names[r]), reason_hits[r], defined, hit);
      for (int i = 0; i < SPEC_IRQS; i++) show($sformatf("irq.%0d", i), irq_hits[i], defined, hit);
      for (int b = 1; b <= 2; b++)
        for (int t = 0; t < SPEC_TABLE_CODES; t++)
          show($sformatf("ecc.%s.table_%0d", bits_names[b], t), ecc_hits[b][t], defined, hit);
      foreach (corner_hits[i]) show($sformatf("corner.%s", corner_names[i]), corner_hits[i], defined, hit);
      for (int c = 0; c < SHAPE_COUNT; c++)
        for (int l = 1; l <= SPEC_POOL_LEVELS; l++)
          show($sformatf("shape.%s.level_%0d", shape_names[c], l), shape_hits[c][l], defined, hit);
      foreach (engine_hits[i]) show($sformatf("engine.%s", engine_names[i]), engine_hits[i], defined, hit);
      foreach (separator_hits[l]) show($sformatf("engine.separator.level_%0d", l), separator_hits[l], defined, hit);
      $display("BINS %0d defined, %0d hit", defined, hit);
    endfunction

    local function void show(string name, int unsigned count, ref int defined, ref int hit);
      $display("BIN %s %0d", name, count);
      defined++;
      if (count > 0) hit++;
    endfunction
  endclass

  bf_coverage coverage_handle;

  function automatic bf_coverage coverage();
    if (coverage_handle == null) coverage_handle = new();
    return coverage_handle;
  endfunction

endpackage
