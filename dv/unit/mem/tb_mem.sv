module tb_mem;
  import bf_pkg::*;

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  logic mem_key_init_done;
  logic [LEVELS-1:0] tree_mem_read;
  logic [LEVELS-1:0][PTR_W-1:0] tree_mem_addr;
  logic [LEVELS-1:0] tree_mem_slot;
  logic [LEVELS-1:0] tree_mem_flagged;
  logic [LEVELS-1:0][bf_mem_array_pkg::BANK_COPIES-1:0] tree_mem_bank_read;
  logic [LEVELS-1:0][bf_mem_array_pkg::BANK_COPIES-1:0] tree_mem_bank_slot;
  logic [LEVELS-1:0][bf_mem_array_pkg::BANK_COPIES-1:0][PTR_W-1:0] tree_mem_bank_addr;
  node_t [LEVELS-1:0] mem_tree_word;
  logic [LEVELS-1:0] mem_tree_uncorrectable;
  node_write_t [LEVELS-1:0] build_mem_write;
  logic [LEVELS-1:0] mem_build_write_done;
  logic [LEVELS-1:0] build_mem_alloc;
  logic [LEVELS-1:0] mem_build_alloc_valid;
  logic [LEVELS-1:0] mem_build_alloc_ok;
  logic [LEVELS-1:0][PTR_W-1:0] mem_build_alloc_index;
  logic [LEVELS-1:0] build_mem_replace;
  logic [LEVELS-1:0][PTR_W-1:0] build_mem_replace_index;
  logic build_mem_batch_begin;
  logic build_mem_retire;
  logic build_mem_retire_commit;
  logic build_mem_retire_epoch;
  logic mem_build_retire_done;
  logic mem_build_log_overflow;
  logic key_mem_enter;
  logic key_mem_enter_epoch;
  logic nh_mem_exit;
  logic nh_mem_exit_epoch;
  logic [LEVELS-1:0][PTR_W:0] mem_csr_free_count;
  logic csr_mem_scrub_enable = 1'b1;
  logic [31:0] mem_csr_scrub_passes;
  mem_error_t mem_csr_corrected;
  logic [MEM_EVENTS_W-1:0] mem_csr_corrected_count;
  mem_error_t mem_csr_uncorrectable;
  logic [MEM_EVENTS_W-1:0] mem_csr_uncorrectable_count;

  // every group of a bank gets the same access, as from the tree's copies
  for (genvar level = 0; level < LEVELS; level++) begin : g_copy
    assign tree_mem_bank_read[level] = {bf_mem_array_pkg::BANK_COPIES{tree_mem_read[level]}};
    assign tree_mem_bank_slot[level] = {bf_mem_array_pkg::BANK_COPIES{tree_mem_slot[level]}};
    assign tree_mem_bank_addr[level] = {bf_mem_array_pkg::BANK_COPIES{tree_mem_addr[level]}};
  end

  bf_mem dut (
    .clk(clk),
    .rst_n(rst_n),
    .mem_key_init_done(mem_key_init_done),
    .tree_mem_read(tree_mem_read),
    .tree_mem_addr(tree_mem_addr),
    .tree_mem_slot(tree_mem_slot),
    .tree_mem_flagged(tree_mem_flagged),
    .tree_mem_bank_read(tree_mem_bank_read),
    .tree_mem_bank_slot(tree_mem_bank_slot),
    .tree_mem_bank_addr(tree_mem_bank_addr),
    .mem_tree_word(mem_tree_word),
    .mem_tree_uncorrectable(mem_tree_uncorrectable),
    .build_mem_write(build_mem_write),
    .mem_build_write_done(mem_build_write_done),
    .build_mem_alloc(build_mem_alloc),
    .mem_build_alloc_valid(mem_build_alloc_valid),
    .mem_build_alloc_ok(mem_build_alloc_ok),
    .mem_build_alloc_index(mem_build_alloc_index),
    .build_mem_replace(build_mem_replace),
    .build_mem_replace_index(build_mem_replace_index),
    .build_mem_batch_begin(build_mem_batch_begin),
    .build_mem_retire(build_mem_retire),
    .build_mem_retire_commit(build_mem_retire_commit),
    .build_mem_retire_epoch(build_mem_retire_epoch),
    .mem_build_retire_done(mem_build_retire_done),
    .mem_build_log_overflow(mem_build_log_overflow),
    .key_mem_enter(key_mem_enter),
    .key_mem_enter_epoch(key_mem_enter_epoch),
    .nh_mem_exit(nh_mem_exit),
    .nh_mem_exit_epoch(nh_mem_exit_epoch),
    .csr_mem_scrub_enable(csr_mem_scrub_enable),
    .mem_csr_scrub_passes(mem_csr_scrub_passes),
    .mem_csr_free_count(mem_csr_free_count),
    .mem_csr_corrected(mem_csr_corrected),
    .mem_csr_corrected_count(mem_csr_corrected_count),
    .mem_csr_uncorrectable(mem_csr_uncorrectable),
    .mem_csr_uncorrectable_count(mem_csr_uncorrectable_count)
  );

  always #5 clk = !clk;

  // watchdog, and an early end once errors pile up, so a broken design fails in minutes
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end
    if (errors > 200) begin
      $display("RESULT: FAIL tb_mem (%0d errors, stopped early)", errors);
      $finish;
    end
  end

  // reference code for one granule, written independently of the design
  function automatic logic [GRANULE_CODE_W-1:0] model_encode(input logic [GRANULE_DATA_W-1:0] data);
    logic [GRANULE_CODE_W-1:0] word;
    int next;
    int syndrome;
    word = '0;
    next = 0;
    for (int p = 1; p < GRANULE_CODE_W; p++) begin
      if ((p & (p - 1)) != 0) begin
        word[p] = data[next];
        next++;
      end
    end
    syndrome = 0;
    for (int p = 1; p < GRANULE_CODE_W; p++) begin
      if (word[p]) syndrome ^= p;
    end
    for (int j = 0; j < 7; j++) word[1<<j] = syndrome[j];
    word[0] = ^word;
    return word;
  endfunction

  function automatic logic [NODE_CODE_W-1:0] model_encode_node(input logic [NODE_DATA_W-1:0] data);
    logic [NODE_CODE_W-1:0] code;
    for (int g = 0; g < GRANULES; g++) begin
      code[g*GRANULE_CODE_W+:GRANULE_CODE_W] = model_encode(data[g*GRANULE_DATA_W+:GRANULE_DATA_W]);
    end
    return code;
  endfunction

  function automatic logic [NODE_DATA_W-1:0] random_node();
    logic [NODE_DATA_W-1:0] data;
    for (int i = 0; i < NODE_DATA_W; i += 32) data[i+:32] = $urandom;
    return data;
  endfunction

  // backdoor on the node banks
  task automatic backdoor_write(input int level, input int addr, input logic [NODE_CODE_W-1:0] code);
    case (level)
      0: dut.g_bank[0].u_ram.mem_q[addr] = code;
      1: dut.g_bank[1].u_ram.mem_q[addr] = code;
      2: dut.g_bank[2].u_ram.mem_q[addr] = code;
      3: dut.g_bank[3].u_ram.mem_q[addr] = code;
      4: dut.g_bank[4].u_ram.mem_q[addr] = code;
      default: dut.g_bank[5].u_ram.mem_q[addr] = code;
    endcase
  endtask

  function automatic logic [NODE_CODE_W-1:0] backdoor_read(input int level, input int addr);
    case (level)
      0: return dut.g_bank[0].u_ram.mem_q[addr];
      1: return dut.g_bank[1].u_ram.mem_q[addr];
      2: return dut.g_bank[2].u_ram.mem_q[addr];
      3: return dut.g_bank[3].u_ram.mem_q[addr];
      4: return dut.g_bank[4].u_ram.mem_q[addr];
      default: return dut.g_bank[5].u_ram.mem_q[addr];
    endcase
  endfunction

  // bank contents as the testbench expects them
  logic [NODE_DATA_W-1:0] model [LEVELS][L5_NODES];

  // ---------------------------------------------------------------- traffic
  bit traffic_on = 1'b0;
  int read_rate = 50;
  int write_rate = 50;
  int reads_checked = 0;
  int writes_done = 0;
  int slots_lost = 0;
  int slots_scrubbed = 0;
  int scrub_writes = 0;
  // frame mode: each bank's slot comes once in 16 cycles at its own offset, as the slot token
  // reaches s0 of the level, and a read in the slot is a probe
  bit frame_mode = 1'b0;
  int frame_pos = 0;
  int probe_rate = 0;
  int target_rate = 0;
  int target_addr [LEVELS];
  // cycle in which each builder request was raised; the bank writes it from the next cycle on
  int write_since [LEVELS];
  int last_drive_cycle = -1;
  // done seen before the edge that took the write
  bit write_taken [LEVELS];
  bit pending_read [2][LEVELS];
  int pending_addr [2][LEVELS];
  logic [NODE_DATA_W-1:0] pending_data [2][LEVELS];

  // one negedge process drives the tree and builder sides and checks the read pipe
  always @(negedge clk) begin
    if (traffic_on) begin
      for (int level = 0; level < LEVELS; level++) begin
        // s2 check of the read driven two cycles ago
        if (pending_read[1][level]) begin
          if (mem_tree_word[level] !== node_t'(pending_data[1][level])) begin
            $error("level %0d addr %0d: read word differs", level, pending_addr[1][level]);
            errors++;
          end
          if (mem_tree_uncorrectable[level] !== 1'b0) begin
            $error("level %0d addr %0d: uncorrectable on a clean word", level, pending_addr[1][level]);
            errors++;
          end
          reads_checked++;
        end
        pending_read[1][level] = pending_read[0][level];
        pending_addr[1][level] = pending_addr[0][level];
        pending_data[1][level] = pending_data[0][level];

        // builder write held until done
        if (build_mem_write[level].valid && write_taken[level]) begin
          model[level][build_mem_write[level].addr] = build_mem_write[level].word;
          build_mem_write[level].valid = 1'b0;
          writes_done++;
        end
        write_taken[level] = 1'b0;
        if (!build_mem_write[level].valid && $urandom_range(99) < write_rate) begin
          build_mem_write[level].valid = 1'b1;
          build_mem_write[level].addr = PTR_W'($urandom_range(level_nodes(level) - 1));
          if ($urandom_range(99) < target_rate) build_mem_write[level].addr = PTR_W'(target_addr[level]);
          build_mem_write[level].word = random_node();
          write_since[level] = cycle;
        end

        // lookup read and slot
        if (frame_mode) begin
          tree_mem_slot[level] = frame_pos == (4 * level) % FRAME_CYCLES;
          tree_mem_read[level] = $urandom_range(99) < (tree_mem_slot[level] ? probe_rate : read_rate);
        end else begin
          tree_mem_read[level] = $urandom_range(99) < read_rate;
          tree_mem_slot[level] = $urandom_range(3) == 0;
        end
        tree_mem_addr[level] = PTR_W'($urandom_range(level_nodes(level) - 1));
        pending_read[0][level] = tree_mem_read[level];
        pending_addr[0][level] = int'(tree_mem_addr[level]);
        pending_data[0][level] = model[level][tree_mem_addr[level]];
      end
      last_drive_cycle = cycle;
      #1;
      for (int level = 0; level < LEVELS; level++) begin
        if (mem_build_write_done[level] !== (tree_mem_slot[level] && !tree_mem_read[level] &&
                                             build_mem_write[level].valid && write_since[level] < cycle)) begin
          $error("level %0d: write_done %b with slot %b read %b write %b raised in cycle %0d of %0d", level,
                 mem_build_write_done[level], tree_mem_slot[level], tree_mem_read[level],
                 build_mem_write[level].valid, write_since[level], cycle);
          errors++;
        end
        if (tree_mem_slot[level] && tree_mem_read[level] && build_mem_write[level].valid) slots_lost++;
        write_taken[level] = build_mem_write[level].valid && mem_build_write_done[level];
      end
      frame_pos = (frame_pos + 1) % FRAME_CYCLES;
    end
  end

  // scrub activity, for the coverage checks at the end of each test step
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.scrub_read != '0) slots_scrubbed++;
      if (dut.scrub_write != '0) scrub_writes++;
    end
  end

  task automatic idle_inputs();
    tree_mem_read = '0;
    tree_mem_addr = '0;
    tree_mem_slot = '0;
    tree_mem_flagged = '0;
    for (int level = 0; level < LEVELS; level++) build_mem_write[level] = '0;
    build_mem_alloc = '0;
    build_mem_replace = '0;
    build_mem_replace_index = '0;
    build_mem_batch_begin = 1'b0;
    build_mem_retire = 1'b0;
    build_mem_retire_commit = 1'b0;
    build_mem_retire_epoch = 1'b0;
    key_mem_enter = 1'b0;
    key_mem_enter_epoch = 1'b0;
    nh_mem_exit = 1'b0;
    nh_mem_exit_epoch = 1'b0;
  endtask

  // ---------------------------------------------------------------- error reports
  // one entry per cycle with a report: the words counted and the one named
  typedef struct packed {
    logic [3:0] table_id;
    logic [27:0] addr;
    int count;
    int cycle;
  } report_t;

  report_t corrected_seen [$];
  report_t uncorrectable_seen [$];

  always @(negedge clk) begin
    if (rst_n && (mem_csr_corrected.valid || mem_csr_corrected_count != '0)) begin
      corrected_seen.push_back('{mem_csr_corrected.table_id, mem_csr_corrected.addr, int'(mem_csr_corrected_count),
                                 cycle});
      if (!mem_csr_corrected.valid || mem_csr_corrected_count == '0) begin
        $error("corrected report valid %b with count %0d", mem_csr_corrected.valid, mem_csr_corrected_count);
        errors++;
      end
    end
    if (rst_n && (mem_csr_uncorrectable.valid || mem_csr_uncorrectable_count != '0)) begin
      uncorrectable_seen.push_back('{mem_csr_uncorrectable.table_id, mem_csr_uncorrectable.addr,
                                     int'(mem_csr_uncorrectable_count), cycle});
      if (!mem_csr_uncorrectable.valid || mem_csr_uncorrectable_count == '0) begin
        $error("uncorrectable report valid %b with count %0d", mem_csr_uncorrectable.valid,
               mem_csr_uncorrectable_count);
        errors++;
      end
    end
  end

  function automatic int words_counted(input report_t reports [$]);
    int total;
    total = 0;
    foreach (reports[i]) total += reports[i].count;
    return total;
  endfunction

  // words read by a lookup or probe are reported three cycles after the read strobe
  localparam int REPORT_DELAY = 3;
  int last_read_cycle;

  // read one word through the lookup port, or as a probe in the slot, and return what came back
  // at s2; a flagged read belongs to a lookup that already met an uncorrectable word
  task automatic lookup_read(input int level, input int addr, output node_t word, output logic uncorrectable,
                             input bit probe = 1'b0, input bit flagged = 1'b0);
    @(negedge clk);
    tree_mem_read[level] = 1'b1;
    tree_mem_addr[level] = PTR_W'(addr);
    tree_mem_slot[level] = probe;
    tree_mem_flagged[level] = flagged;
    last_read_cycle = cycle;
    @(negedge clk);
    tree_mem_read[level] = 1'b0;
    tree_mem_slot[level] = 1'b0;
    tree_mem_flagged[level] = 1'b0;
    @(negedge clk);
    word = mem_tree_word[level];
    uncorrectable = mem_tree_uncorrectable[level];
  endtask

  task automatic check_errors(input int level, input int addr);
    node_t word;
    logic uncorrectable;
    logic [NODE_CODE_W-1:0] clean;
    logic [NODE_CODE_W-1:0] dirty;
    int granule;
    int bit_a;
    int bit_b;

    clean = backdoor_read(level, addr);

    // single-bit errors in one and in several granules are corrected
    for (int trial = 0; trial < 4; trial++) begin
      dirty = clean;
      for (int g = 0; g < (trial == 3 ? GRANULES : 1); g++) begin
        granule = (trial == 3) ? g : $urandom_range(GRANULES - 1);
        dirty[granule*GRANULE_CODE_W+$urandom_range(GRANULE_CODE_W - 1)] ^= 1'b1;
      end
      backdoor_write(level, addr, dirty);
      corrected_seen.delete();
      uncorrectable_seen.delete();
      lookup_read(level, addr, word, uncorrectable);
      if (word !== node_t'(model[level][addr]) || uncorrectable !== 1'b0) begin
        $error("level %0d addr %0d: single-bit error not corrected (trial %0d)", level, addr, trial);
        errors++;
      end
      repeat (8) @(negedge clk);
      if (corrected_seen.size() != 1 || uncorrectable_seen.size() != 0 || corrected_seen[0].count != 1) begin
        $error("level %0d addr %0d: %0d corrected and %0d uncorrectable reports for one corrected word", level, addr,
               words_counted(corrected_seen), words_counted(uncorrectable_seen));
        errors++;
      end else if (corrected_seen[0].table_id != 4'(level) || corrected_seen[0].addr != 28'(addr) ||
                   corrected_seen[0].cycle != last_read_cycle + REPORT_DELAY) begin
        $error("level %0d addr %0d: corrected report names table %0d addr %0d in cycle %0d, read in cycle %0d", level,
               addr, corrected_seen[0].table_id, corrected_seen[0].addr, corrected_seen[0].cycle, last_read_cycle);
        errors++;
      end
    end

    // a double-bit error in one granule is uncorrectable, for a lookup and for a probe in the slot
    for (int trial = 0; trial < 3; trial++) begin
      dirty = clean;
      granule = $urandom_range(GRANULES - 1);
      bit_a = $urandom_range(GRANULE_CODE_W - 1);
      bit_b = $urandom_range(GRANULE_CODE_W - 2);
      if (bit_b >= bit_a) bit_b++;
      dirty[granule*GRANULE_CODE_W+bit_a] ^= 1'b1;
      dirty[granule*GRANULE_CODE_W+bit_b] ^= 1'b1;
      // a single-bit error elsewhere does not hide it
      if (trial == 2 && GRANULES > 1) dirty[((granule + 1) % GRANULES)*GRANULE_CODE_W] ^= 1'b1;
      backdoor_write(level, addr, dirty);
      corrected_seen.delete();
      uncorrectable_seen.delete();
      lookup_read(level, addr, word, uncorrectable, trial == 1);
      if (uncorrectable !== 1'b1) begin
        $error("level %0d addr %0d: double-bit error not flagged (%s)", level, addr, trial == 1 ? "probe" : "lookup");
        errors++;
      end
      repeat (8) @(negedge clk);
      if (uncorrectable_seen.size() != 1 || corrected_seen.size() != 0 || uncorrectable_seen[0].count != 1) begin
        $error("level %0d addr %0d: %0d uncorrectable and %0d corrected reports for one bad word", level, addr,
               words_counted(uncorrectable_seen), words_counted(corrected_seen));
        errors++;
      end else if (uncorrectable_seen[0].table_id != 4'(level) || uncorrectable_seen[0].addr != 28'(addr) ||
                   uncorrectable_seen[0].cycle != last_read_cycle + REPORT_DELAY) begin
        $error("level %0d addr %0d: uncorrectable report names table %0d addr %0d in cycle %0d, read in cycle %0d",
               level, addr, uncorrectable_seen[0].table_id, uncorrectable_seen[0].addr, uncorrectable_seen[0].cycle,
               last_read_cycle);
        errors++;
      end

      // a read whose lookup already met an uncorrectable word is flagged and counted by no one
      corrected_seen.delete();
      uncorrectable_seen.delete();
      lookup_read(level, addr, word, uncorrectable, trial == 1, 1'b1);
      if (uncorrectable !== 1'b1) begin
        $error("level %0d addr %0d: double-bit error not flagged on a flagged read", level, addr);
        errors++;
      end
      dirty = clean;
      dirty ^= NODE_CODE_W'(1) << $urandom_range(NODE_CODE_W - 1);
      backdoor_write(level, addr, dirty);
      lookup_read(level, addr, word, uncorrectable, 1'b0, 1'b1);
      if (word !== node_t'(model[level][addr]) || uncorrectable !== 1'b0) begin
        $error("level %0d addr %0d: single-bit error not corrected on a flagged read", level, addr);
        errors++;
      end
      repeat (8) @(negedge clk);
      if (corrected_seen.size() != 0 || uncorrectable_seen.size() != 0) begin
        $error("level %0d addr %0d: %0d corrected and %0d uncorrectable reports for flagged reads", level, addr,
               words_counted(corrected_seen), words_counted(uncorrectable_seen));
        errors++;
      end
    end

    backdoor_write(level, addr, clean);
  endtask

  // ---------------------------------------------------------------- scrubber
  function automatic int total_words();
    int words;
    words = 0;
    for (int level = 0; level < LEVELS; level++) words += level_nodes(level);
    return words;
  endfunction

  // words whose stored codeword differs from the encoded model
  function automatic int dirty_words();
    int count;
    count = 0;
    for (int level = 0; level < LEVELS; level++) begin
      for (int addr = 0; addr < level_nodes(level); addr++) begin
        if (backdoor_read(level, addr) !== model_encode_node(model[level][addr])) count++;
      end
    end
    return count;
  endfunction

  task automatic flip_bit(input int level, input int addr);
    logic [NODE_CODE_W-1:0] code;
    code = backdoor_read(level, addr);
    code ^= NODE_CODE_W'(1) << $urandom_range(NODE_CODE_W - 1);
    backdoor_write(level, addr, code);
  endtask

  // stop the traffic after the cycle in flight and take its last builder writes into the model
  // If the traffic process has not driven at this negedge, its inputs of the last one would
  // stand for a second edge, where a held write could land unseen, so they are taken off now.
  task automatic stop_traffic();
    traffic_on = 1'b0;
    #2;
    if (last_drive_cycle == cycle) @(negedge clk);
    for (int level = 0; level < LEVELS; level++) begin
      if (build_mem_write[level].valid && write_taken[level]) begin
        model[level][build_mem_write[level].addr] = build_mem_write[level].word;
      end
      write_taken[level] = 1'b0;
    end
    idle_inputs();
    for (int level = 0; level < LEVELS; level++) begin
      pending_read[0][level] = 1'b0;
      pending_read[1][level] = 1'b0;
    end
    @(negedge clk);
  endtask

  task automatic start_frames(input int reads, input int writes, input int probes, input int targets);
    frame_mode = 1'b1;
    frame_pos = 0;
    read_rate = reads;
    write_rate = writes;
    probe_rate = probes;
    target_rate = targets;
    traffic_on = 1'b1;
  endtask

  // run frames until every word matches the model, at most the given number of frames
  task automatic wait_clean(input int frames, input string what);
    int waited;
    waited = 0;
    while (waited < frames && dirty_words() != 0) begin
      repeat (FRAME_CYCLES) @(negedge clk);
      waited++;
    end
    if (dirty_words() != 0) begin
      $error("%s: %0d words still differ from the model after %0d frames", what, dirty_words(), frames);
      errors++;
    end else begin
      $display("%s: clean after %0d frames (bound %0d)", what, waited, frames);
    end
  endtask

  // hold a builder write to one word until it is done, with the traffic running
  task automatic write_word(input int level, input int addr);
    int waited;
    while (build_mem_write[level].valid) @(negedge clk);
    build_mem_write[level].valid = 1'b1;
    build_mem_write[level].addr = PTR_W'(addr);
    build_mem_write[level].word = random_node();
    write_since[level] = cycle;
    waited = 0;
    while (build_mem_write[level].valid && waited < 64 * FRAME_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (build_mem_write[level].valid) begin
      $error("level %0d addr %0d: builder write not done", level, addr);
      errors++;
    end
  endtask

  // wait until the scrubber holds a corrected word of this level for its write-back
  task automatic wait_write_back(input int level, input int limit, output int addr);
    int waited;
    waited = 0;
    addr = -1;
    while (waited < limit) begin
      @(negedge clk);
      waited++;
      if (dut.scrub_q == dut.SCRUB_WRITE && int'(dut.scrub_level_q) == level) begin
        addr = int'(dut.scrub_addr_q);
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------- free lists
  int fresh_next [LEVELS];
  int fresh_begin [LEVELS];
  int returned_model [LEVELS][$];
  int free_model [LEVELS];
  int batch_allocs [LEVELS];
  int batch_replaced [LEVELS];
  int begin_margin [LEVELS];
  int new_log [LEVELS][$];
  int old_log [LEVELS][$];
  int live [LEVELS][$];
  bit retire_commit_model;

  // reserve per level as the interface specification lists it
  function automatic int reserve(input int level);
    int table_full [LEVELS] = '{0, 64, 256, 256, 256, 256};
    int table_reduced [LEVELS] = '{0, 4, 4, 8, 16, 16};
    return REDUCED ? table_reduced[level] : table_full[level];
  endfunction

  task automatic batch_begin();
    @(negedge clk);
    build_mem_batch_begin = 1'b1;
    for (int level = 1; level < LEVELS; level++) begin
      batch_allocs[level] = 0;
      batch_replaced[level] = 0;
      begin_margin[level] = (free_model[level] > reserve(level)) ? free_model[level] - reserve(level) : 0;
      fresh_begin[level] = fresh_next[level];
      new_log[level].delete();
      old_log[level].delete();
    end
    @(negedge clk);
    build_mem_batch_begin = 1'b0;
  endtask

  // one request, answer checked against the rule one cycle later
  task automatic allocate(input int level, output bit ok, output int index);
    bit expect_ok;
    int expect_index;
    expect_ok = free_model[level] > 0 && batch_allocs[level] + 1 <= batch_replaced[level] + begin_margin[level];
    expect_index = -1;
    if (expect_ok) begin
      if (fresh_next[level] < level_nodes(level)) begin
        expect_index = fresh_next[level];
        fresh_next[level]++;
      end else begin
        expect_index = returned_model[level].pop_front();
      end
      free_model[level]--;
      batch_allocs[level]++;
      new_log[level].push_back(expect_index);
      live[level].push_back(expect_index);
    end
    @(negedge clk);
    build_mem_alloc[level] = 1'b1;
    @(negedge clk);
    build_mem_alloc[level] = 1'b0;
    ok = mem_build_alloc_ok[level];
    index = int'(mem_build_alloc_index[level]);
    if (mem_build_alloc_valid[level] !== 1'b1 || ok !== expect_ok || (expect_ok && index != expect_index)) begin
      $error("level %0d alloc: valid %b ok %b index %0d, expected ok %b index %0d (free %0d, allocs %0d, replaced %0d, margin %0d)",
             level, mem_build_alloc_valid[level], ok, index, expect_ok, expect_index, free_model[level],
             batch_allocs[level], batch_replaced[level], begin_margin[level]);
      errors++;
    end
    if (mem_csr_free_count[level] != (PTR_W + 1)'(free_model[level])) begin
      $error("level %0d: free count %0d, expected %0d", level, mem_csr_free_count[level], free_model[level]);
      errors++;
    end
  endtask

  // replace a live node of the active tree
  task automatic replace(input int level, input int index);
    @(negedge clk);
    build_mem_replace[level] = 1'b1;
    build_mem_replace_index[level] = PTR_W'(index);
    @(negedge clk);
    build_mem_replace[level] = 1'b0;
    batch_replaced[level]++;
    old_log[level].push_back(index);
  endtask

  task automatic retire(input bit commit, input bit epoch);
    @(negedge clk);
    build_mem_retire = 1'b1;
    build_mem_retire_commit = commit;
    build_mem_retire_epoch = epoch;
    @(negedge clk);
    build_mem_retire = 1'b0;
    for (int level = 1; level < LEVELS; level++) begin
      int freed [$];
      if (commit) freed = old_log[level];
      else freed = new_log[level];
      // an abort hands the batch's fresh nodes back to the mark, and only reused ones return
      foreach (freed[i]) begin
        if (commit || freed[i] < fresh_begin[level]) returned_model[level].push_back(freed[i]);
        free_model[level]++;
        for (int j = 0; j < live[level].size(); j++) begin
          if (live[level][j] == freed[i]) begin
            live[level].delete(j);
            break;
          end
        end
      end
      new_log[level].delete();
      old_log[level].delete();
      if (!commit) fresh_next[level] = fresh_begin[level];
    end
  endtask

  task automatic wait_retire_done(input int limit);
    int waited;
    waited = 0;
    while (mem_build_retire_done !== 1'b1 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (mem_build_retire_done !== 1'b1) begin
      $error("retire done missing after %0d cycles", limit);
      errors++;
    end
  endtask

  // words the scrubber may read: every root slot and the pool nodes below the high-water mark
  function automatic int scrub_limit(input int level);
    return (level == 0) ? ROOT_SLOTS : fresh_next[level];
  endfunction

  // scrub reads per word since the last clear, and no read of a word never allocated
  int scrub_seen [LEVELS][L5_NODES];

  task automatic clear_scrub_seen();
    for (int level = 0; level < LEVELS; level++) begin
      for (int addr = 0; addr < L5_NODES; addr++) scrub_seen[level][addr] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && mem_key_init_done) begin
      for (int level = 0; level < LEVELS; level++) begin
        if (dut.scrub_read[level]) begin
          scrub_seen[level][int'(dut.scrub_addr_q)]++;
          if (int'(dut.scrub_addr_q) >= scrub_limit(level)) begin
            $error("scrub read of level %0d addr %0d at or above the mark %0d", level, dut.scrub_addr_q,
                   scrub_limit(level));
            errors++;
          end
        end
      end
    end
  end

  // run free slots until the scrubber has read every word below the marks and come back to
  // root slot 0, so it has passed once over every bank
  task automatic scrub_pass(input string what);
    int waited;
    int limit;
    bit done;
    limit = 4 * total_words() * FRAME_CYCLES;
    clear_scrub_seen();
    start_frames(0, 0, 0, 0);
    waited = 0;
    done = 1'b0;
    while (!done && waited < limit) begin
      @(negedge clk);
      waited++;
      done = scrub_seen[0][0] >= 2;
      for (int level = 0; level < LEVELS; level++) begin
        for (int addr = 0; addr < scrub_limit(level); addr++) begin
          if (scrub_seen[level][addr] == 0) done = 1'b0;
        end
      end
    end
    stop_traffic();
    repeat (12) @(negedge clk);
    if (!done) begin
      $error("%s: scrub pass not finished after %0d cycles", what, limit);
      errors++;
    end else begin
      $display("%s: scrub pass in %0d cycles", what, waited);
    end
  endtask

  // a word is a codeword when every granule re-encodes to itself
  function automatic bit model_valid(input logic [NODE_CODE_W-1:0] code);
    for (int g = 0; g < GRANULES; g++) begin
      logic [GRANULE_CODE_W-1:0] granule;
      logic [GRANULE_DATA_W-1:0] data;
      int next;
      granule = code[g*GRANULE_CODE_W+:GRANULE_CODE_W];
      next = 0;
      for (int p = 1; p < GRANULE_CODE_W; p++) begin
        if ((p & (p - 1)) != 0) begin
          data[next] = granule[p];
          next++;
        end
      end
      if (model_encode(data) !== granule) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [NODE_CODE_W-1:0] random_code();
    logic [NODE_CODE_W-1:0] code;
    for (int i = 0; i < NODE_CODE_W; i += 32) code[i+:32] = $urandom;
    return code;
  endfunction

  task automatic reset_free_model();
    for (int level = 0; level < LEVELS; level++) begin
      fresh_next[level] = 0;
      fresh_begin[level] = 0;
      free_model[level] = level_nodes(level);
      batch_allocs[level] = 0;
      batch_replaced[level] = 0;
      begin_margin[level] = level_nodes(level) - reserve(level);
      returned_model[level].delete();
      new_log[level].delete();
      old_log[level].delete();
      live[level].delete();
    end
  endtask

  // release reset and wait for the root sweep
  task automatic reset_and_sweep();
    int init_cycles;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!mem_key_init_done && init_cycles < 4 * ROOT_SLOTS + 100) begin
      @(negedge clk);
      init_cycles++;
    end
    if (init_cycles < ROOT_SLOTS || !mem_key_init_done) begin
      $error("init_done after %0d cycles for %0d root slots", init_cycles, ROOT_SLOTS);
      errors++;
    end
    for (int addr = 0; addr < ROOT_SLOTS; addr++) begin
      model[0][addr] = '0;
      if (backdoor_read(0, addr) !== '0) begin
        $error("root slot %0d not cleared", addr);
        errors++;
      end
    end
    check_free_counts();
  endtask

  task automatic check_free_counts();
    for (int level = 1; level < LEVELS; level++) begin
      if (mem_csr_free_count[level] != (PTR_W + 1)'(free_model[level])) begin
        $error("level %0d: free count %0d, expected %0d", level, mem_csr_free_count[level], free_model[level]);
        errors++;
      end
      // the checker's free map against the testbench's own list of live nodes
      for (int i = 0; i < live[level].size(); i++) begin
        if (dut.u_chk.free_map[level][live[level][i]] !== 1'b0) begin
          $error("level %0d: live node %0d is marked free", level, live[level][i]);
          errors++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------- sequence
  initial begin
    node_t word;
    logic uncorrectable;
    bit ok;
    int index;
    int granted;

    idle_inputs();
    reset_free_model();

    // power-up contents of the node banks
    // The simulator's random start state fills the banks when bf_mem is named for it. Without
    // that, the banks are filled with random words here.
    #1;
    begin
      int invalid;
      int words;
      invalid = 0;
      words = 0;
      for (int level = 1; level < LEVELS; level++) begin
        for (int addr = 0; addr < level_nodes(level); addr++) begin
          if (!$isunknown(backdoor_read(level, addr)) && !model_valid(backdoor_read(level, addr))) invalid++;
          words++;
        end
      end
      if (2 * invalid > words) begin
        $display("power-up: %0d of %0d pool words are not codewords", invalid, words);
      end else begin
        $display("power-up: %0d of %0d pool words are not codewords, banks filled with random words", invalid, words);
        for (int level = 0; level < LEVELS; level++) begin
          for (int addr = 0; addr < level_nodes(level); addr++) backdoor_write(level, addr, random_code());
        end
      end
    end
    reset_and_sweep();

    // with nothing allocated a whole pass reads only root slots and reports nothing
    corrected_seen.delete();
    uncorrectable_seen.delete();
    scrub_pass("power-up pass");
    if (corrected_seen.size() != 0 || uncorrectable_seen.size() != 0) begin
      $error("power-up pass: %0d corrected and %0d uncorrectable words with nothing allocated",
             words_counted(corrected_seen), words_counted(uncorrectable_seen));
      errors++;
    end

    // written nodes below the mark: single errors corrected and reported once, double errors
    // reported at every read; garbage above the mark is neither read nor written
    begin
      int count [LEVELS];
      int single_addr [LEVELS];
      int double_addr [LEVELS];
      int corrected_count [LEVELS][L5_NODES];
      int uncorrectable_count [LEVELS][L5_NODES];
      logic [NODE_CODE_W-1:0] stored [LEVELS][L5_NODES];

      batch_begin();
      start_frames(0, 0, 0, 0);
      for (int level = 1; level < LEVELS; level++) begin
        // two nodes of the margin stay for the split below
        count[level] = 2 + $urandom_range(2);
        if (count[level] > level_nodes(level) - reserve(level) - 2) count[level] = level_nodes(level) - reserve(level) - 2;
        for (int k = 0; k < count[level]; k++) begin
          allocate(level, ok, index);
          if (!ok) begin
            $error("level %0d: allocation %0d refused in an empty pool", level, k);
            errors++;
          end else begin
            write_word(level, index);
          end
        end
      end
      stop_traffic();
      retire(1'b1, 1'b0);
      wait_retire_done(2000);

      // errors in written words, and codewords with errors just above the mark
      for (int level = 0; level < LEVELS; level++) begin
        logic [NODE_CODE_W-1:0] code;
        int granule;
        int bit_a;
        single_addr[level] = $urandom_range(scrub_limit(level) - 1);
        double_addr[level] = $urandom_range(scrub_limit(level) - 2);
        if (double_addr[level] >= single_addr[level]) double_addr[level]++;
        flip_bit(level, single_addr[level]);
        code = backdoor_read(level, double_addr[level]);
        granule = $urandom_range(GRANULES - 1);
        bit_a = $urandom_range(GRANULE_CODE_W - 2);
        code[granule*GRANULE_CODE_W+bit_a+:2] ^= 2'b11;
        backdoor_write(level, double_addr[level], code);
        if (level > 0) begin
          code = model_encode_node(random_node());
          code ^= NODE_CODE_W'(1) << $urandom_range(NODE_CODE_W - 1);
          backdoor_write(level, scrub_limit(level), code);
          code = model_encode_node(random_node());
          code[bit_a+:2] ^= 2'b11;
          backdoor_write(level, scrub_limit(level) + 1, code);
        end
        for (int addr = 0; addr < level_nodes(level); addr++) begin
          stored[level][addr] = backdoor_read(level, addr);
          corrected_count[level][addr] = 0;
          uncorrectable_count[level][addr] = 0;
        end
      end

      corrected_seen.delete();
      uncorrectable_seen.delete();
      scrub_pass("pass over written nodes");
      foreach (corrected_seen[i]) begin
        if (corrected_seen[i].table_id >= 4'(LEVELS) || corrected_seen[i].addr >= 28'(L5_NODES)) begin
          $error("corrected report names table %0d addr %0d", corrected_seen[i].table_id, corrected_seen[i].addr);
          errors++;
        end else begin
          corrected_count[int'(corrected_seen[i].table_id)][int'(corrected_seen[i].addr)] += corrected_seen[i].count;
        end
      end
      foreach (uncorrectable_seen[i]) begin
        if (uncorrectable_seen[i].table_id >= 4'(LEVELS) || uncorrectable_seen[i].addr >= 28'(L5_NODES)) begin
          $error("uncorrectable report names table %0d addr %0d", uncorrectable_seen[i].table_id, uncorrectable_seen[i].addr);
          errors++;
        end else begin
          uncorrectable_count[int'(uncorrectable_seen[i].table_id)][int'(uncorrectable_seen[i].addr)] +=
              uncorrectable_seen[i].count;
        end
      end
      for (int level = 0; level < LEVELS; level++) begin
        for (int addr = 0; addr < level_nodes(level); addr++) begin
          int expect_corrected;
          int expect_uncorrectable;
          logic [NODE_CODE_W-1:0] expect_code;
          expect_corrected = (addr == single_addr[level]) ? 1 : 0;
          expect_uncorrectable = (addr == double_addr[level]) ? scrub_seen[level][addr] : 0;
          expect_code = (addr == single_addr[level]) ? model_encode_node(model[level][addr]) : stored[level][addr];
          if (addr < scrub_limit(level) && scrub_seen[level][addr] == 0) begin
            $error("level %0d addr %0d: written word not scrubbed", level, addr);
            errors++;
          end
          if (corrected_count[level][addr] != expect_corrected ||
              uncorrectable_count[level][addr] != expect_uncorrectable) begin
            $error("level %0d addr %0d: %0d corrected and %0d uncorrectable reports, expected %0d and %0d", level, addr,
                   corrected_count[level][addr], uncorrectable_count[level][addr], expect_corrected,
                   expect_uncorrectable);
            errors++;
          end
          if (backdoor_read(level, addr) !== expect_code) begin
            $error("level %0d addr %0d: stored word %s", level, addr,
                   (addr == single_addr[level]) ? "not written back" : "changed by the scrubber");
            errors++;
          end
        end
      end
      $display("pass over written nodes: %0d corrected and %0d uncorrectable words", words_counted(corrected_seen),
               words_counted(uncorrectable_seen));
      for (int level = 0; level < LEVELS; level++) begin
        backdoor_write(level, double_addr[level], model_encode_node(model[level][double_addr[level]]));
      end
    end

    // abort of a half-built split: a split that needs three new nodes at level 1 gets two and
    // is refused the third, after one of the two and one new node on each level below it have
    // been written; the abort takes the fresh nodes back, so the scrubber reads none of them
    begin
      int split [LEVELS][$];
      int earlier;
      batch_begin();
      start_frames(0, 0, 0, 0);
      earlier = begin_margin[1] - 2;
      for (int k = 0; k < earlier; k++) begin
        allocate(1, ok, index);
        if (ok) write_word(1, index);
      end
      for (int level = 1; level < LEVELS; level++) begin
        for (int k = 0; k < 2; k++) begin
          allocate(level, ok, index);
          if (!ok) begin
            $error("level %0d: split allocation %0d refused", level, k);
            errors++;
          end else begin
            split[level].push_back(index);
          end
        end
        if (split[level].size() > 0) write_word(level, split[level][0]);
      end
      allocate(1, ok, index);
      if (ok) begin
        $error("level 1: third split node granted beyond the margin");
        errors++;
      end
      stop_traffic();
      retire(1'b0, 1'b0);
      wait_retire_done(2000);
      check_free_counts();

      // unwritten nodes hold double-bit errors, written ones stay codewords
      for (int level = 1; level < LEVELS; level++) begin
        for (int i = 0; i < split[level].size(); i++) begin
          logic [NODE_CODE_W-1:0] code;
          if (split[level][i] < scrub_limit(level)) begin
            $error("level %0d: aborted node %0d still below the mark %0d", level, split[level][i], scrub_limit(level));
            errors++;
          end
          if (i > 0) begin
            code = model_encode_node(random_node());
            code[1+:2] ^= 2'b11;
            backdoor_write(level, split[level][i], code);
          end
        end
      end
      corrected_seen.delete();
      uncorrectable_seen.delete();
      scrub_pass("pass after an aborted split");
      if (corrected_seen.size() != 0 || uncorrectable_seen.size() != 0) begin
        $error("pass after an aborted split: %0d corrected and %0d uncorrectable words", words_counted(corrected_seen),
               words_counted(uncorrectable_seen));
        errors++;
      end

      // the next batch gets the same fresh nodes first and writes them
      batch_begin();
      start_frames(0, 0, 0, 0);
      for (int level = 1; level < LEVELS; level++) begin
        for (int k = 0; k < 2; k++) begin
          allocate(level, ok, index);
          if (ok) write_word(level, index);
        end
      end
      stop_traffic();
      retire(1'b1, 1'b0);
      wait_retire_done(2000);
      check_free_counts();
      corrected_seen.delete();
      uncorrectable_seen.delete();
      scrub_pass("pass after the split is built again");
      if (corrected_seen.size() != 0 || uncorrectable_seen.size() != 0) begin
        $error("pass after the split is built again: %0d corrected and %0d uncorrectable words",
               words_counted(corrected_seen), words_counted(uncorrectable_seen));
        errors++;
      end
    end

    // start again from reset, with codewords of random data in the node banks and garbage in
    // the root slots
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    reset_free_model();
    frame_mode = 1'b0;
    read_rate = 50;
    write_rate = 50;
    probe_rate = 0;
    target_rate = 0;
    reads_checked = 0;
    writes_done = 0;
    slots_lost = 0;
    for (int level = 0; level < LEVELS; level++) begin
      for (int addr = 0; addr < level_nodes(level); addr++) begin
        model[level][addr] = random_node();
        backdoor_write(level, addr, level == 0 ? ~model_encode_node(model[level][addr]) : model_encode_node(model[level][addr]));
      end
    end
    reset_and_sweep();

    // before the first batch begin the allocation margin is the reset one, and an abort returns the nodes
    for (int level = 1; level < LEVELS; level++) begin
      granted = 0;
      do begin
        allocate(level, ok, index);
        if (ok) granted++;
      end while (ok && granted <= level_nodes(level));
      if (granted != level_nodes(level) - reserve(level)) begin
        $error("level %0d: %0d nodes granted before the first batch begin, expected %0d", level, granted,
               level_nodes(level) - reserve(level));
        errors++;
      end
    end
    check_free_counts();
    retire(1'b0, 1'b0);
    wait_retire_done(2000);
    check_free_counts();

    // The abort took those nodes back above the mark. Allocate them again and commit, then free
    // them through a batch that replaces them all, so that every node below the reserve lies
    // below the mark for the scrubber and waits in the returned list.
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      do allocate(level, ok, index); while (ok);
    end
    retire(1'b1, 1'b0);
    wait_retire_done(2000);
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      int nodes [$];
      nodes = live[level];
      foreach (nodes[i]) replace(level, nodes[i]);
    end
    retire(1'b1, 1'b0);
    wait_retire_done(2000);
    check_free_counts();
    for (int level = 1; level < LEVELS; level++) begin
      if (scrub_limit(level) != level_nodes(level) - reserve(level)) begin
        $error("level %0d: mark at %0d after the refill, expected %0d", level, scrub_limit(level),
               level_nodes(level) - reserve(level));
        errors++;
      end
    end

    // slot schedule with random reads and writes on every bank
    traffic_on = 1'b1;
    repeat (3000) @(negedge clk);
    read_rate = 90;
    write_rate = 100;
    repeat (1000) @(negedge clk);
    read_rate = 10;
    repeat (1000) @(negedge clk);
    stop_traffic();
    repeat (3) @(negedge clk);
    if (reads_checked < 10000 || writes_done < 1000 || slots_lost == 0) begin
      $error("traffic too thin: %0d reads, %0d writes, %0d slots taken by reads", reads_checked, writes_done, slots_lost);
      errors++;
    end

    // written words land in the bank as codewords
    for (int level = 0; level < LEVELS; level++) begin
      for (int addr = 0; addr < level_nodes(level); addr++) begin
        if (backdoor_read(level, addr) !== model_encode_node(model[level][addr])) begin
          $error("level %0d addr %0d: stored codeword differs", level, addr);
          errors++;
        end
      end
    end


    // scrub: single-bit errors in two words of every bank are written back within one pass
    // of the banks, while lookups keep returning the model's words
    begin
      int injected;
      int writes_before;
      injected = 0;
      for (int level = 0; level < LEVELS; level++) begin
        int base;
        base = $urandom_range(scrub_limit(level) - 1);
        for (int k = 0; k < 2; k++) begin
          flip_bit(level, (base + k) % scrub_limit(level));
          injected++;
        end
      end
      writes_before = scrub_writes;
      start_frames(60, 0, 0, 0);
      wait_clean(total_words() + injected + 2, "scrub of injected errors");
      stop_traffic();
      if (scrub_writes - writes_before < injected) begin
        $error("%0d scrub write-backs for %0d injected errors", scrub_writes - writes_before, injected);
        errors++;
      end
    end

    // scrub: a builder write between the scrub read and its write-back keeps the builder's word
    begin
      int addr;
      int found;
      int base;
      found = 0;
      start_frames(40, 0, 20, 0);
      for (int level = 0; level < LEVELS; level++) begin
        // errors ahead of the scrubber's position in the bank, or anywhere if it is elsewhere
        base = 0;
        if (int'(dut.scrub_level_q) == level && int'(dut.scrub_addr_q) + 5 <= scrub_limit(level)) begin
          base = int'(dut.scrub_addr_q) + 1;
        end
        for (int a = base; a < scrub_limit(level) && a < base + 4; a++) flip_bit(level, a);
        wait_write_back(level, 2 * (total_words() + 8) * FRAME_CYCLES, addr);
        if (addr < 0) begin
          $error("level %0d: scrubber never held a write-back (scrubber at level %0d addr %0d state %0d, %0d dirty)", level, dut.scrub_level_q, dut.scrub_addr_q, dut.scrub_q, dirty_words());
          errors++;
        end else begin
          write_word(level, addr);
          found++;
        end
      end
      wait_clean(total_words() + 8, "scrub with builder writes over pending write-backs");
      stop_traffic();
      if (found != LEVELS) begin
        $error("builder writes raced %0d pending write-backs, expected %0d", found, LEVELS);
        errors++;
      end
    end

    // scrub: random builder writes aimed at words with errors, probes in the slots
    begin
      start_frames(50, 30, 30, 50);
      for (int round = 0; round < 60; round++) begin
        for (int level = 0; level < LEVELS; level++) begin
          // Flip only a word that holds no error yet. A second error in a word the scrubber has
          // not reached can fall in the same granule, and the word is then rightly uncorrectable.
          if ($urandom_range(2) == 0) begin
            target_addr[level] = $urandom_range(scrub_limit(level) - 1);
            if (backdoor_read(level, target_addr[level]) === model_encode_node(model[level][target_addr[level]])) begin
              flip_bit(level, target_addr[level]);
            end
          end
        end
        repeat (8 * FRAME_CYCLES) @(negedge clk);
      end
      start_frames(50, 0, 0, 0);
      wait_clean(total_words() + 2 * LEVELS + 2, "scrub under builder writes and probes");
      stop_traffic();
    end

    // scrub: an open batch stops the scrubber and drops a pending write-back
    begin
      int addr;
      int scrubbed_before;
      logic [NODE_CODE_W-1:0] dirty [LEVELS];
      start_frames(40, 0, 0, 0);
      for (int level = 0; level < LEVELS; level++) flip_bit(level, scrub_limit(level) - 1);
      wait_write_back(LEVELS - 1, (total_words() + 8) * FRAME_CYCLES, addr);
      if (addr < 0) begin
        $error("no write-back pending before the batch");
        errors++;
      end
      batch_begin();
      scrubbed_before = slots_scrubbed;
      for (int level = 0; level < LEVELS; level++) begin
        flip_bit(level, 0);
        dirty[level] = backdoor_read(level, 0);
      end
      // the builder writes the word whose write-back was pending
      if (addr >= 0) write_word(LEVELS - 1, addr);
      repeat ((total_words() + 8) * FRAME_CYCLES) @(negedge clk);
      stop_traffic();
      if (slots_scrubbed != scrubbed_before) begin
        $error("%0d scrub reads while a batch was open", slots_scrubbed - scrubbed_before);
        errors++;
      end
      for (int level = 0; level < LEVELS; level++) begin
        if (backdoor_read(level, 0) !== dirty[level]) begin
          $error("level %0d addr 0 changed while a batch was open", level);
          errors++;
        end
      end
      retire(1'b0, 1'b0);
      wait_retire_done(2000);
      start_frames(40, 0, 0, 0);
      wait_clean(total_words() + 2 * LEVELS + 2, "scrub after the batch retired");
      stop_traffic();
    end

    // scrub: the enable bit off stops the scrubber, and once it is on again the error is gone
    // within two passes
    begin
      int scrubbed_before;
      int passes_before;
      int waited;
      flip_bit(0, 0);
      flip_bit(LEVELS - 1, scrub_limit(LEVELS - 1) - 1);
      csr_mem_scrub_enable = 1'b0;
      scrubbed_before = slots_scrubbed;
      passes_before = int'(mem_csr_scrub_passes);
      start_frames(40, 0, 0, 0);
      repeat ((total_words() + 8) * FRAME_CYCLES) @(negedge clk);
      if (slots_scrubbed != scrubbed_before || int'(mem_csr_scrub_passes) != passes_before || dirty_words() != 2) begin
        $error("scrubber off: %0d reads, %0d passes, %0d words differ from the model", slots_scrubbed - scrubbed_before,
               int'(mem_csr_scrub_passes) - passes_before, dirty_words());
        errors++;
      end
      csr_mem_scrub_enable = 1'b1;
      waited = 0;
      while (int'(mem_csr_scrub_passes) < passes_before + 2 && waited < 3 * (total_words() + 8) * FRAME_CYCLES) begin
        @(negedge clk);
        waited++;
      end
      stop_traffic();
      if (int'(mem_csr_scrub_passes) < passes_before + 2 || dirty_words() != 0) begin
        $error("scrubber on again: %0d passes in %0d cycles, %0d words differ from the model",
               int'(mem_csr_scrub_passes) - passes_before, waited, dirty_words());
        errors++;
      end else begin
        $display("scrubber on again: two passes in %0d cycles", waited);
      end
    end

    // injected errors on every bank
    for (int level = 0; level < LEVELS; level++) begin
      check_errors(level, $urandom_range(level_nodes(level) - 1));
    end

    // simultaneous corrected errors on all banks are counted in one cycle, named by the highest level
    corrected_seen.delete();
    for (int level = 0; level < LEVELS; level++) begin
      logic [NODE_CODE_W-1:0] dirty;
      dirty = backdoor_read(level, 1);
      dirty[5] ^= 1'b1;
      backdoor_write(level, 1, dirty);
    end
    @(negedge clk);
    tree_mem_read = '1;
    for (int level = 0; level < LEVELS; level++) tree_mem_addr[level] = PTR_W'(1);
    @(negedge clk);
    tree_mem_read = '0;
    repeat (12) @(negedge clk);
    if (corrected_seen.size() != 1 || words_counted(corrected_seen) != LEVELS) begin
      $error("%0d corrected words in %0d reports for %0d banks in one cycle", words_counted(corrected_seen),
             corrected_seen.size(), LEVELS);
      errors++;
    end else if (corrected_seen[0].table_id != 4'(LEVELS - 1) || corrected_seen[0].addr != 28'd1) begin
      $error("report for %0d banks names table %0d addr %0d", LEVELS, corrected_seen[0].table_id, corrected_seen[0].addr);
      errors++;
    end
    for (int level = 0; level < LEVELS; level++) backdoor_write(level, 1, model_encode_node(model[level][1]));


    // exact counts under bursts: every bank reads words with single-bit, double-bit and no
    // errors in every cycle, some of the reads flagged, and every cycle's count and name are
    // checked against the reads three cycles before
    begin
      int addrs [LEVELS][5];
      logic [NODE_CODE_W-1:0] saved [LEVELS][5];
      report_t expect_corrected [int];
      report_t expect_uncorrectable [int];
      int read_kind [LEVELS][$];
      int read_addr [LEVELS][$];
      int total_corrected;
      int total_uncorrectable;
      for (int level = 0; level < LEVELS; level++) begin
        int base;
        base = $urandom_range(level_nodes(level) - 1);
        for (int k = 0; k < 5; k++) begin
          logic [NODE_CODE_W-1:0] code;
          int bit_a;
          addrs[level][k] = (base + k) % level_nodes(level);
          saved[level][k] = backdoor_read(level, addrs[level][k]);
          code = saved[level][k];
          bit_a = $urandom_range(GRANULE_CODE_W - 2);
          if (k < 3) code[k*GRANULE_CODE_W%NODE_CODE_W+bit_a] ^= 1'b1;
          if (k == 3) code[bit_a+:2] ^= 2'b11;
          backdoor_write(level, addrs[level][k], code);
        end
      end
      corrected_seen.delete();
      uncorrectable_seen.delete();
      total_corrected = 0;
      total_uncorrectable = 0;
      for (int t = 0; t < 82; t++) begin
        @(negedge clk);
        for (int level = 0; level < LEVELS; level++) begin
          // s2 of the read two cycles ago
          if (read_kind[level].size() == 2) begin
            int kind;
            int addr;
            kind = read_kind[level].pop_front();
            addr = read_addr[level].pop_front();
            if (mem_tree_uncorrectable[level] !== (kind == 3)) begin
              $error("level %0d addr %0d: uncorrectable %b in a burst", level, addr, mem_tree_uncorrectable[level]);
              errors++;
            end else if (kind != 3 && mem_tree_word[level] !== node_t'(model[level][addr])) begin
              $error("level %0d addr %0d: word differs in a burst", level, addr);
              errors++;
            end
          end
          if (t < 80) begin
            int k;
            k = $urandom_range(4);
            tree_mem_read[level] = 1'b1;
            tree_mem_addr[level] = PTR_W'(addrs[level][k]);
            tree_mem_flagged[level] = $urandom_range(4) == 0;
            read_kind[level].push_back(k);
            read_addr[level].push_back(addrs[level][k]);
            // levels go in rising order, so the last one counted in a cycle names it
            if (!tree_mem_flagged[level] && k < 4) begin
              int due;
              due = cycle + REPORT_DELAY;
              if (k < 3) begin
                if (!expect_corrected.exists(due)) expect_corrected[due] = '{0, 0, 0, due};
                expect_corrected[due].count++;
                expect_corrected[due].table_id = 4'(level);
                expect_corrected[due].addr = 28'(addrs[level][k]);
                total_corrected++;
              end else begin
                if (!expect_uncorrectable.exists(due)) expect_uncorrectable[due] = '{0, 0, 0, due};
                expect_uncorrectable[due].count++;
                expect_uncorrectable[due].table_id = 4'(level);
                expect_uncorrectable[due].addr = 28'(addrs[level][k]);
                total_uncorrectable++;
              end
            end
          end else begin
            tree_mem_read[level] = 1'b0;
            tree_mem_flagged[level] = 1'b0;
          end
        end
      end
      tree_mem_read = '0;
      tree_mem_flagged = '0;
      repeat (8) @(negedge clk);
      foreach (corrected_seen[i]) begin
        report_t want;
        want = expect_corrected.exists(corrected_seen[i].cycle) ? expect_corrected[corrected_seen[i].cycle] :
               '{0, 0, 0, corrected_seen[i].cycle};
        if (corrected_seen[i] != want) begin
          $error("cycle %0d: %0d corrected words named table %0d addr %0d, expected %0d named table %0d addr %0d",
                 corrected_seen[i].cycle, corrected_seen[i].count, corrected_seen[i].table_id, corrected_seen[i].addr,
                 want.count, want.table_id, want.addr);
          errors++;
        end
      end
      foreach (uncorrectable_seen[i]) begin
        report_t want;
        want = expect_uncorrectable.exists(uncorrectable_seen[i].cycle) ? expect_uncorrectable[uncorrectable_seen[i].cycle] :
               '{0, 0, 0, uncorrectable_seen[i].cycle};
        if (uncorrectable_seen[i] != want) begin
          $error("cycle %0d: %0d uncorrectable words named table %0d addr %0d, expected %0d named table %0d addr %0d",
                 uncorrectable_seen[i].cycle, uncorrectable_seen[i].count, uncorrectable_seen[i].table_id,
                 uncorrectable_seen[i].addr, want.count, want.table_id, want.addr);
          errors++;
        end
      end
      if (words_counted(corrected_seen) != total_corrected || words_counted(uncorrectable_seen) != total_uncorrectable) begin
        $error("burst: %0d corrected and %0d uncorrectable words counted, expected %0d and %0d",
               words_counted(corrected_seen), words_counted(uncorrectable_seen), total_corrected, total_uncorrectable);
        errors++;
      end
      for (int level = 0; level < LEVELS; level++) begin
        for (int k = 0; k < 5; k++) backdoor_write(level, addrs[level][k], saved[level][k]);
      end
      $display("burst: %0d corrected and %0d uncorrectable words in %0d and %0d cycles", words_counted(corrected_seen),
               words_counted(uncorrectable_seen), corrected_seen.size(), uncorrectable_seen.size());
    end

    // allocation up to the reserve at every level, in one batch
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      granted = 0;
      do begin
        allocate(level, ok, index);
        if (ok) granted++;
      end while (ok && granted <= level_nodes(level));
      if (granted != level_nodes(level) - reserve(level)) begin
        $error("level %0d: %0d nodes granted before the reserve, expected %0d", level, granted,
               level_nodes(level) - reserve(level));
        errors++;
      end
    end
    check_free_counts();
    retire(1'b1, 1'b0);
    wait_retire_done(2000);
    check_free_counts();

    // a batch that does not grow may use the reserve
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      allocate(level, ok, index);
      if (ok) begin
        $error("level %0d: allocation into the reserve without a replaced node", level);
        errors++;
      end
      for (int k = 0; k < 2; k++) replace(level, live[level][k]);
      for (int k = 0; k < 3; k++) allocate(level, ok, index);
    end
    check_free_counts();

    // retirement waits for the retired epoch's lookups to leave
    @(negedge clk);
    for (int k = 0; k < 5; k++) begin
      key_mem_enter = 1'b1;
      key_mem_enter_epoch = k[0];
      @(negedge clk);
    end
    key_mem_enter = 1'b0;
    retire(1'b1, 1'b0);
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      if (mem_build_retire_done) begin
        $error("retire done while lookups of its epoch are in flight");
        errors++;
      end
      // the other epoch's lookups leave first and do not release it
      nh_mem_exit = (k < 2);
      nh_mem_exit_epoch = 1'b1;
    end
    nh_mem_exit = 1'b0;
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      nh_mem_exit = 1'b1;
      nh_mem_exit_epoch = 1'b0;
    end
    @(negedge clk);
    nh_mem_exit = 1'b0;
    wait_retire_done(2000);
    check_free_counts();

    // returned nodes come back in the order they were freed, and abort frees the new nodes
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      replace(level, live[level][0]);
      allocate(level, ok, index);
      allocate(level, ok, index);
    end
    retire(1'b0, 1'b1);
    wait_retire_done(2000);
    check_free_counts();

    // exhaustion: enough replaced nodes to cover the whole reserve still stops at zero free
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      int covered;
      covered = (live[level].size() > reserve(level)) ? reserve(level) + 1 : live[level].size();
      for (int k = 0; k < covered; k++) replace(level, live[level][k]);
      for (int k = 0; k <= reserve(level) + 1; k++) allocate(level, ok, index);
      if (mem_csr_free_count[level] != '0) begin
        $error("level %0d: %0d nodes free after exhaustion", level, mem_csr_free_count[level]);
        errors++;
      end
    end
    if (mem_build_log_overflow) begin
      $error("log overflow without a full log");
      errors++;
    end
    retire(1'b1, 1'b0);
    wait_retire_done(2000);
    check_free_counts();

    // replaced-node log overflow at level 1, then abort
    batch_begin();
    for (int k = 0; k < level_nodes(1) + 1; k++) replace(1, live[1][k % live[1].size()]);
    @(negedge clk);
    if (!mem_build_log_overflow) begin
      $error("replaced-node log overflow not flagged");
      errors++;
    end
    retire(1'b0, 1'b0);
    wait_retire_done(2000);
    check_free_counts();
    batch_begin();
    @(negedge clk);
    if (mem_build_log_overflow) begin
      $error("log overflow not cleared by batch begin");
      errors++;
    end
    retire(1'b0, 1'b0);
    wait_retire_done(2000);
    check_free_counts();

    // reserve at the bound: fill every level to its reserve and commit, so the next batch has no margin
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      do allocate(level, ok, index); while (ok);
    end
    retire(1'b1, 1'b0);
    wait_retire_done(2000);
    check_free_counts();
    for (int level = 1; level < LEVELS; level++) begin
      if (int'(mem_csr_free_count[level]) != reserve(level)) begin
        $error("level %0d: %0d nodes free after the fill, expected the reserve of %0d", level,
               mem_csr_free_count[level], reserve(level));
        errors++;
      end
    end

    // the guaranteed delete batch: one copy for every reserve node, each after its replaced node
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      granted = 0;
      for (int k = 0; k < reserve(level); k++) begin
        replace(level, live[level][k]);
        allocate(level, ok, index);
        if (ok) granted++;
      end
      if (granted != reserve(level) || mem_csr_free_count[level] != '0) begin
        $error("level %0d: %0d of %0d copies granted with only the reserve free, %0d nodes left", level, granted,
               reserve(level), mem_csr_free_count[level]);
        errors++;
      end
    end
    retire(1'b1, 1'b0);
    wait_retire_done(2000);
    check_free_counts();

    // one copy more than the reserve, or one new node where the level has no further node in use, is
    // refused, and the abort returns every count
    batch_begin();
    for (int level = 1; level < LEVELS; level++) begin
      int in_use;
      in_use = live[level].size();
      granted = 0;
      for (int k = 0; k <= reserve(level); k++) begin
        if (k < in_use) replace(level, live[level][k]);
        allocate(level, ok, index);
        if (ok) granted++;
        if (k == reserve(level) && ok) begin
          $error("level %0d: allocation %0d granted beyond the reserve", level, k + 1);
          errors++;
        end
      end
      if (granted != reserve(level)) begin
        $error("level %0d: %0d allocations granted before the refusal, expected %0d", level, granted, reserve(level));
        errors++;
      end
    end
    retire(1'b0, 1'b0);
    wait_retire_done(2000);
    check_free_counts();
    for (int level = 1; level < LEVELS; level++) begin
      if (int'(mem_csr_free_count[level]) != reserve(level)) begin
        $error("level %0d: %0d nodes free after the refused batch, expected %0d", level, mem_csr_free_count[level],
               reserve(level));
        errors++;
      end
    end

    // reads still return the model after all of the above
    for (int level = 0; level < LEVELS; level++) begin
      int addr;
      addr = $urandom_range(level_nodes(level) - 1);
      lookup_read(level, addr, word, uncorrectable);
      if (word !== node_t'(model[level][addr]) || uncorrectable !== 1'b0) begin
        $error("level %0d addr %0d: final read differs", level, addr);
        errors++;
      end
    end

    // every stored word is the codeword of the model's word
    if (dirty_words() != 0) begin
      $error("%0d stored words differ from the model at the end", dirty_words());
      errors++;
    end
    $display("scrub: %0d reads, %0d write-backs", slots_scrubbed, scrub_writes);

    repeat (5) @(negedge clk);
    if (errors == 0) $display("RESULT: PASS tb_mem");
    else $display("RESULT: FAIL tb_mem (%0d errors)", errors);
    $finish;
  end

endmodule
