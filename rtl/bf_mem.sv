module bf_mem import bf_pkg::*; import bf_mem_array_pkg::*; #(
  parameter int LOG_LIMIT = 4096
) (
  input  logic                             clk,
  input  logic                             rst_n,
  output logic                             mem_key_init_done,
  // lookup and probe reads
  input  logic [LEVELS-1:0]                tree_mem_read,
  input  logic [LEVELS-1:0][PTR_W-1:0]     tree_mem_addr,
  input  logic [LEVELS-1:0]                tree_mem_slot,
  input  logic [LEVELS-1:0]                tree_mem_flagged,
  input  logic [LEVELS-1:0][BANK_COPIES-1:0] tree_mem_bank_read,
  input  logic [LEVELS-1:0][BANK_COPIES-1:0] tree_mem_bank_slot,
  input  logic [LEVELS-1:0][BANK_COPIES-1:0][PTR_W-1:0] tree_mem_bank_addr,
  output node_t [LEVELS-1:0]               mem_tree_word,
  output logic [LEVELS-1:0]                mem_tree_uncorrectable,
  // builder writes
  input  node_write_t [LEVELS-1:0]         build_mem_write,
  output logic [LEVELS-1:0]                mem_build_write_done,
  // node allocation, levels 1 to 5
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [LEVELS-1:0]                build_mem_alloc,
  output logic [LEVELS-1:0]                mem_build_alloc_valid,
  output logic [LEVELS-1:0]                mem_build_alloc_ok,
  output logic [LEVELS-1:0][PTR_W-1:0]     mem_build_alloc_index,
  input  logic [LEVELS-1:0]                build_mem_replace,
  input  logic [LEVELS-1:0][PTR_W-1:0]     build_mem_replace_index,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [LEVELS-1:0]                mem_build_retired_alloc,
  output logic [LEVELS-1:0][PTR_W-1:0]     mem_build_retired_alloc_index,
  input  logic                             build_mem_batch_begin,
  // retirement
  input  logic                             build_mem_retire,
  input  logic                             build_mem_retire_commit,
  input  logic                             build_mem_retire_epoch,
  output logic                             mem_build_retire_done,
  output logic                             mem_build_log_overflow,
  // in-flight accounting
  input  logic                             key_mem_enter,
  input  logic                             key_mem_enter_epoch,
  input  logic                             nh_mem_exit,
  input  logic                             nh_mem_exit_epoch,
  // scrubber control and status
  input  logic                             csr_mem_scrub_enable,
  output logic [31:0]                      mem_csr_scrub_passes,
  output logic [LEVELS-1:0][PTR_W:0]       mem_csr_free_count,
  output mem_error_t                       mem_csr_corrected,
  output logic [MEM_EVENTS_W-1:0]          mem_csr_corrected_count,
  output mem_error_t                       mem_csr_uncorrectable,
  output logic [MEM_EVENTS_W-1:0]          mem_csr_uncorrectable_count
);

  localparam int ROOT_W = level_addr_w(0);
  localparam int FLIGHT_W = 8;
  localparam int LEVEL_W = 3;

  typedef enum logic [1:0] {
    RETIRE_IDLE,
    RETIRE_WAIT,
    RETIRE_DRAIN
  } retire_state_e;

  typedef enum logic [1:0] {
    SCRUB_READ,
    SCRUB_CHECK,
    SCRUB_COPY,
    SCRUB_WRITE
  } scrub_state_e;

  // root slot sweep after reset
  logic [ROOT_W-1:0] sweep_q;
  logic init_done_q;
  logic sweep_write;
  logic [ROOT_W-1:0] sweep_d;
  logic init_done_d;

  // A lookup or probe read at level 0 delays the sweep by a cycle.
  assign sweep_write = !init_done_q && !tree_mem_read[0];
  assign sweep_d = sweep_write ? sweep_q + 1'b1 : sweep_q;
  assign init_done_d = init_done_q || (sweep_write && sweep_q == ROOT_W'(ROOT_SLOTS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      sweep_q <= sweep_d;
      init_done_q <= init_done_d;
    end
  end

  assign mem_key_init_done = init_done_q;

  // scrubber state, shared by the banks
  scrub_state_e scrub_q;
  logic [LEVEL_W-1:0] scrub_level_q;
  logic [LEVELS-1:0] scrub_bank_q;
  logic [PTR_W-1:0] scrub_addr_q;
  logic [PTR_W-1:0] scrub_addr_d;
  logic [NODE_CODE_W-1:0] scrub_code_q;
  logic [NODE_CODE_W-1:0] scrub_code_d;
  logic scrub_inside_q;
  logic scrub_outside_q;
  logic [LEVELS-1:0][PTR_W:0] scrub_mark;
  logic batch_open_q;
  logic scrub_on;
  logic [LEVELS-1:0] scrub_read;
  logic [LEVELS-1:0] scrub_write;
  logic [LEVELS-1:0] slot_write;
  logic [LEVELS-1:0] scrub_hit;
  logic [LEVELS-1:0] write_held_q;
  logic [LEVELS-1:0][PTR_W-1:0] write_addr_q;

  // node banks
  logic [LEVELS-1:0] read_s1;
  logic [LEVELS-1:0] scrub_s1;
  logic [LEVELS-1:0] flagged_s1;
  logic [LEVELS-1:0] flagged_s2;
  logic [LEVELS-1:0][PTR_W-1:0] addr_s1;
  logic [LEVELS-1:0][PTR_W-1:0] addr_s2;
  logic [LEVELS-1:0][GRANULES-1:0] granule_corrected_s2;
  logic [LEVELS-1:0][GRANULES-1:0] granule_uncorrectable_s2;
  logic [LEVELS-1:0] corrected_s2;
  logic [LEVELS-1:0] uncorrectable_s2;

  for (genvar level = 0; level < LEVELS; level++) begin : g_bank
    localparam int DEPTH = level_nodes(level);
    localparam int BANK_ADDR_W = level_addr_w(level);
    localparam int GROUPS = bank_groups(level);
    localparam int ROW_GROUPS = row_groups(NODE_CODE_W, DEPTH);

    logic slot_free;
    logic held_d;
    logic scrub_read_ready;
    logic scrub_write_ready;
    logic [BANK_ADDR_W-1:0] addr;
    logic [BANK_ADDR_W-1:0] slot_addr_d;
    logic [NODE_CODE_W-1:0] slot_code_d;
    logic [NODE_CODE_W-1:0] build_code;
    logic [GROUPS-1:0] group_enable;
    logic [GROUPS-1:0] group_write;
    logic [GROUPS-1:0][BANK_ADDR_W-1:0] group_addr;
    logic [ROW_GROUPS-1:0][NODE_CODE_W-1:0] group_wdata;
    logic [NODE_CODE_W-1:0] rdata;
    logic [NODE_DATA_W-1:0] read_data;
    logic [GRANULES-1:0] granule_corrected;
    logic [GRANULES-1:0] granule_uncorrectable;

    // Every group of macros takes its own copy of the slot access, loaded with the codeword and
    // address that the slot would use in the next cycle, because one register cannot drive the
    // pins of a whole bank in a cycle. The keep stops synthesis from joining the copies again.
    (* keep *) logic [GROUPS-1:0] held_q;
    (* keep *) logic [GROUPS-1:0][BANK_ADDR_W-1:0] slot_addr_q;
    (* keep *) logic [ROW_GROUPS-1:0][NODE_CODE_W-1:0] slot_code_q;

    // slot schedule: a probe read wins, then a pending builder write, then the scrubber
    assign slot_free = tree_mem_slot[level] && !tree_mem_read[level] && !write_held_q[level];
    assign scrub_read_ready = scrub_on && scrub_bank_q[level] && scrub_q == SCRUB_READ && scrub_inside_q;
    assign scrub_write_ready = scrub_on && scrub_bank_q[level] && scrub_q == SCRUB_WRITE;
    assign scrub_read[level] = slot_free && scrub_read_ready;
    assign scrub_write[level] = slot_free && scrub_write_ready;

    // builder request, registered and encoded
    // A request is written only once it has been held for a cycle, from the codeword taken in
    // that cycle, so only a select from registers lies between the builder and the RAM. The
    // builder keeps a request unchanged until it is done, and a request withdrawn in the slot
    // cycle leaves the slot unused.
    for (genvar g = 0; g < GRANULES; g++) begin : g_enc
      bf_secded_enc #(
        .DATA_W(GRANULE_DATA_W)
      ) u_enc (
        .data(build_mem_write[level].word[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
        .code(build_code[g*GRANULE_CODE_W+:GRANULE_CODE_W])
      );
    end

    assign held_d = build_mem_write[level].valid && !slot_write[level];
    assign slot_code_d = held_d ? build_code : scrub_code_d;
    if (level == 0) begin : g_root_addr
      assign slot_addr_d = !init_done_d ? sweep_d : held_d ? BANK_ADDR_W'(build_mem_write[0].addr) :
                           BANK_ADDR_W'(scrub_addr_d);
    end else begin : g_pool_addr
      assign slot_addr_d = held_d ? BANK_ADDR_W'(build_mem_write[level].addr) : BANK_ADDR_W'(scrub_addr_d);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_held_q[level] <= 1'b0;
        held_q <= '0;
        slot_addr_q <= '0;
      end else begin
        write_held_q[level] <= held_d;
        held_q <= {GROUPS{held_d}};
        slot_addr_q <= {GROUPS{slot_addr_d}};
      end
    end

    always_ff @(posedge clk) begin
      write_addr_q[level] <= build_mem_write[level].addr;
      slot_code_q <= {ROW_GROUPS{slot_code_d}};
    end

    assign scrub_hit[level] = scrub_bank_q[level] && write_addr_q[level] == scrub_addr_q;

    // The lookup address and the slot access meet in one mux in front of the RAM. Everything
    // else on the way to the macro pins is settled before the read strobe arrives.
    if (level == 0) begin : g_root
      assign slot_write[0] = tree_mem_slot[0] && !tree_mem_read[0] && write_held_q[0] && build_mem_write[0].valid &&
                             init_done_q;
    end else begin : g_pool_bank
      assign slot_write[level] = tree_mem_slot[level] && !tree_mem_read[level] && write_held_q[level] &&
                                 build_mem_write[level].valid;
    end

    assign addr = tree_mem_read[level] ? BANK_ADDR_W'(tree_mem_addr[level]) : slot_addr_q[0];
    assign mem_build_write_done[level] = slot_write[level];

    // the same schedule on each group's own copies
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic read;
      logic free;
      logic slot_write_here;

      assign read = tree_mem_bank_read[level][g];
      assign free = tree_mem_bank_slot[level][g] && !read;
      if (level == 0) begin : g_root
        assign slot_write_here = free && held_q[g] && build_mem_write[0].valid && init_done_q;
        assign group_write[g] = slot_write_here || (free && !held_q[g] && scrub_write_ready) ||
                                (!init_done_q && !read);
      end else begin : g_pool
        assign slot_write_here = free && held_q[g] && build_mem_write[level].valid;
        assign group_write[g] = slot_write_here || (free && !held_q[g] && scrub_write_ready);
      end
      assign group_enable[g] = read || group_write[g] || (free && !held_q[g] && scrub_read_ready);
      assign group_addr[g] = read ? BANK_ADDR_W'(tree_mem_bank_addr[level][g]) : slot_addr_q[g];
    end

    for (genvar r = 0; r < ROW_GROUPS; r++) begin : g_wdata
      if (level == 0) begin : g_root
        assign group_wdata[r] = init_done_q ? slot_code_q[r] : '0;
      end else begin : g_pool
        assign group_wdata[r] = slot_code_q[r];
      end
    end

    bf_mem_array #(
      .WIDTH(NODE_CODE_W),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .enable(group_enable),
      .write(group_write),
      .addr(group_addr),
      .wdata(group_wdata),
      .rdata(rdata)
    );

    // decode every granule in s1
    for (genvar g = 0; g < GRANULES; g++) begin : g_dec
      bf_secded_dec #(
        .DATA_W(GRANULE_DATA_W)
      ) u_dec (
        .code(rdata[g*GRANULE_CODE_W+:GRANULE_CODE_W]),
        .data(read_data[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
        .corrected(granule_corrected[g]),
        .uncorrectable(granule_uncorrectable[g])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_s1[level] <= 1'b0;
        scrub_s1[level] <= 1'b0;
        flagged_s1[level] <= 1'b0;
        flagged_s2[level] <= 1'b0;
        mem_tree_uncorrectable[level] <= 1'b0;
        granule_corrected_s2[level] <= '0;
        granule_uncorrectable_s2[level] <= '0;
      end else begin
        read_s1[level] <= tree_mem_read[level];
        scrub_s1[level] <= scrub_read[level];
        flagged_s1[level] <= tree_mem_read[level] && tree_mem_flagged[level];
        flagged_s2[level] <= flagged_s1[level];
        if (read_s1[level]) begin
          mem_tree_uncorrectable[level] <= |granule_uncorrectable;
        end
        granule_corrected_s2[level] <= (read_s1[level] || scrub_s1[level]) ? granule_corrected : '0;
        granule_uncorrectable_s2[level] <= (read_s1[level] || scrub_s1[level]) ? granule_uncorrectable : '0;
      end
    end

    // A scrub read also loads the word register. The tree has no read of its own at s2 in
    // that cycle, so it ignores the word, and the scrubber copies it from there.
    // The word register takes no enable, to keep a select off the read-and-correct path. The
    // RAM holds its output between reads, so the word only changes after a read.
    always_ff @(posedge clk) begin
      addr_s1[level] <= PTR_W'(addr);
      mem_tree_word[level] <= node_t'(read_data);
      if (read_s1[level] || scrub_s1[level]) begin
        addr_s2[level] <= addr_s1[level];
      end
    end

    assign uncorrectable_s2[level] = |granule_uncorrectable_s2[level];
    assign corrected_s2[level] = |granule_corrected_s2[level] && !uncorrectable_s2[level];
  end

  // scrubber
  // Between batches every written word is read in a free slot of its bank, and a word with a
  // corrected error is written back in a later free slot. A builder write to the word in
  // between drops the write-back, and a batch begin stops the scrubber, which then reads the
  // same word again once the batch has retired.
  // Pool words at or above a level's high-water mark were never written after power-up and are
  // skipped, because they would be reported as uncorrectable.
  logic scrub_cancel;
  logic scrub_fix;
  logic scrub_next;
  logic scrub_skip;
  logic scrub_move;
  logic [PTR_W:0] scrub_limit;

  // A scrub access in the cycle of a batch begin is still safe, because the batch has written
  // nothing yet, so only registers enable the banks.
  // A node allocated in a batch holds a stale word until the builder writes it, which happens
  // while the scrubber is stopped. An abort can end a batch before some of its nodes are written,
  // so the pool takes the batch's fresh nodes back below the mark and returns only reused ones.
  assign scrub_on = init_done_q && !batch_open_q && csr_mem_scrub_enable;
  assign scrub_cancel = |(slot_write & scrub_hit);
  assign scrub_fix = |(corrected_s2 & scrub_bank_q);

  // written words per level, every root slot after the sweep
  assign scrub_mark[0] = (PTR_W + 1)'(ROOT_SLOTS);

  always_comb begin
    scrub_limit = '0;
    for (int level = 0; level < LEVELS; level++) begin
      scrub_limit |= scrub_bank_q[level] ? scrub_mark[level] : '0;
    end
  end

  // The marks only grow, so the flags may be a cycle old. Both are cleared for the cycle after
  // the scrubber moves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_inside_q <= 1'b0;
      scrub_outside_q <= 1'b0;
    end else if (scrub_move) begin
      scrub_inside_q <= 1'b0;
      scrub_outside_q <= 1'b0;
    end else begin
      scrub_inside_q <= {1'b0, scrub_addr_q} < scrub_limit;
      scrub_outside_q <= {1'b0, scrub_addr_q} >= scrub_limit;
    end
  end

  always_comb begin
    case (scrub_q)
      SCRUB_CHECK: scrub_next = scrub_cancel;
      SCRUB_COPY: scrub_next = scrub_cancel || !scrub_fix;
      SCRUB_WRITE: scrub_next = scrub_cancel || |scrub_write;
      default: scrub_next = 1'b0;
    endcase
  end

  assign scrub_skip = scrub_q == SCRUB_READ && scrub_outside_q;
  assign scrub_move = scrub_on && !build_mem_batch_begin && (scrub_next || scrub_skip);

  always_comb begin
    scrub_addr_d = scrub_addr_q;
    if (scrub_on && !build_mem_batch_begin) begin
      if (scrub_skip) begin
        scrub_addr_d = '0;
      end else if (scrub_next) begin
        scrub_addr_d = scrub_addr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_open_q <= 1'b0;
    end else if (build_mem_batch_begin) begin
      batch_open_q <= 1'b1;
    end else if (mem_build_retire_done) begin
      batch_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= SCRUB_READ;
      scrub_level_q <= '0;
      scrub_addr_q <= '0;
      scrub_bank_q <= LEVELS'(1);
    end else if (!scrub_on || build_mem_batch_begin) begin
      scrub_q <= SCRUB_READ;
    end else begin
      case (scrub_q)
        SCRUB_READ: begin
          if (|scrub_read) begin
            scrub_q <= SCRUB_CHECK;
          end
        end
        SCRUB_CHECK: begin
          scrub_q <= scrub_next ? SCRUB_READ : SCRUB_COPY;
        end
        SCRUB_COPY: begin
          scrub_q <= scrub_next ? SCRUB_READ : SCRUB_WRITE;
        end
        default: begin
          if (scrub_next) begin
            scrub_q <= SCRUB_READ;
          end
        end
      endcase

      // next word, or the next level once past the mark
      scrub_addr_q <= scrub_addr_d;
      if (scrub_skip) begin
        scrub_level_q <= (scrub_level_q == LEVEL_W'(LEVELS - 1)) ? '0 : scrub_level_q + 1'b1;
        scrub_bank_q <= {scrub_bank_q[LEVELS-2:0], scrub_bank_q[LEVELS-1]};
      end
    end
  end

  // the corrected word, encoded again for its write-back
  logic [NODE_DATA_W-1:0] scrub_word;
  logic [NODE_CODE_W-1:0] scrub_code;

  always_comb begin
    scrub_word = '0;
    for (int level = 0; level < LEVELS; level++) begin
      scrub_word |= scrub_bank_q[level] ? NODE_DATA_W'(mem_tree_word[level]) : '0;
    end
  end

  for (genvar g = 0; g < GRANULES; g++) begin : g_scrub_enc
    bf_secded_enc #(
      .DATA_W(GRANULE_DATA_W)
    ) u_enc (
      .data(scrub_word[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
      .code(scrub_code[g*GRANULE_CODE_W+:GRANULE_CODE_W])
    );
  end

  assign scrub_code_d = (scrub_q == SCRUB_COPY) ? scrub_code : scrub_code_q;

  always_ff @(posedge clk) begin
    scrub_code_q <= scrub_code_d;
  end

  // a pass ends when the scrubber leaves level 5 for the first root slot
  logic [31:0] scrub_passes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_passes_q <= '0;
    end else if (scrub_on && !build_mem_batch_begin && scrub_skip && scrub_level_q == LEVEL_W'(LEVELS - 1)) begin
      scrub_passes_q <= scrub_passes_q + 1'b1;
    end
  end

  assign mem_csr_scrub_passes = scrub_passes_q;

  // error reports
  // Every word read with an error is counted in the cycle after its correction, all levels in
  // parallel. A read by a lookup or probe that has already met an uncorrectable word is not
  // counted, because its address came from that word. The report names the highest level.
  logic [LEVELS-1:0] corrected_report;
  logic [LEVELS-1:0] uncorrectable_report;
  mem_error_t corrected_next;
  mem_error_t uncorrectable_next;

  assign corrected_report = corrected_s2 & ~flagged_s2;
  assign uncorrectable_report = uncorrectable_s2 & ~flagged_s2;

  function automatic logic [MEM_EVENTS_W-1:0] count_ones(input logic [LEVELS-1:0] bits);
    logic [MEM_EVENTS_W-1:0] count;
    count = '0;
    for (int level = 0; level < LEVELS; level++) begin
      count += MEM_EVENTS_W'(bits[level]);
    end
    return count;
  endfunction

  always_comb begin
    corrected_next = '0;
    uncorrectable_next = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (corrected_report[level]) begin
        corrected_next = '{valid: 1'b1, table_id: 4'(level), addr: 28'(addr_s2[level])};
      end
      if (uncorrectable_report[level]) begin
        uncorrectable_next = '{valid: 1'b1, table_id: 4'(level), addr: 28'(addr_s2[level])};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_csr_corrected <= '0;
      mem_csr_corrected_count <= '0;
      mem_csr_uncorrectable <= '0;
      mem_csr_uncorrectable_count <= '0;
    end else begin
      mem_csr_corrected <= corrected_next;
      mem_csr_corrected_count <= count_ones(corrected_report);
      mem_csr_uncorrectable <= uncorrectable_next;
      mem_csr_uncorrectable_count <= count_ones(uncorrectable_report);
    end
  end

  // lookups and probes in flight per epoch
  logic [1:0][FLIGHT_W-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        if (key_mem_enter && key_mem_enter_epoch == epoch[0] && !(nh_mem_exit && nh_mem_exit_epoch == epoch[0])) begin
          flight_q[epoch] <= flight_q[epoch] + 1'b1;
        end else if (nh_mem_exit && nh_mem_exit_epoch == epoch[0] &&
                     !(key_mem_enter && key_mem_enter_epoch == epoch[0])) begin
          flight_q[epoch] <= flight_q[epoch] - 1'b1;
        end
      end
    end
  end

  // retirement
  retire_state_e retire_q;
  logic retire_commit_q;
  logic retire_epoch_q;
  logic drain;
  logic [LEVELS-1:0] drained;
  logic [LEVELS-1:0] log_overflow;

  assign drain = retire_q == RETIRE_DRAIN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= RETIRE_IDLE;
      retire_commit_q <= 1'b0;
      retire_epoch_q <= 1'b0;
      mem_build_retire_done <= 1'b0;
    end else begin
      mem_build_retire_done <= 1'b0;
      case (retire_q)
        RETIRE_IDLE: begin
          if (build_mem_retire) begin
            retire_q <= RETIRE_WAIT;
            retire_commit_q <= build_mem_retire_commit;
            retire_epoch_q <= build_mem_retire_epoch;
          end
        end
        RETIRE_WAIT: begin
          if (flight_q[retire_epoch_q] == '0) begin
            retire_q <= RETIRE_DRAIN;
          end
        end
        RETIRE_DRAIN: begin
          if (&drained) begin
            retire_q <= RETIRE_IDLE;
            mem_build_retire_done <= 1'b1;
          end
        end
        default: retire_q <= RETIRE_IDLE;
      endcase
    end
  end

  // free lists, levels 1 to 5
  // free_push and free_index feed only the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS-1:0] free_push;
  logic [LEVELS-1:0][PTR_W-1:0] free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mem_build_alloc_valid[0] = 1'b0;
  assign mem_build_alloc_ok[0] = 1'b0;
  assign mem_build_alloc_index[0] = '0;
  assign mem_build_retired_alloc[0] = 1'b0;
  assign mem_build_retired_alloc_index[0] = '0;
  assign mem_csr_free_count[0] = '0;
  assign drained[0] = 1'b1;
  assign log_overflow[0] = 1'b0;
  assign free_push[0] = 1'b0;
  assign free_index[0] = '0;

  for (genvar level = 1; level < LEVELS; level++) begin : g_pool
    bf_mem_pool #(
      .LEVEL(level),
      .LOG_LIMIT(LOG_LIMIT)
    ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(build_mem_alloc[level]),
      .alloc_valid(mem_build_alloc_valid[level]),
      .alloc_ok(mem_build_alloc_ok[level]),
      .alloc_index(mem_build_alloc_index[level]),
      .replace(build_mem_replace[level]),
      .replace_index(build_mem_replace_index[level]),
      .batch_begin(build_mem_batch_begin),
      .drain(drain),
      .drain_commit(retire_commit_q),
      .drained(drained[level]),
      .log_overflow(log_overflow[level]),
      .retired_alloc(mem_build_retired_alloc[level]),
      .retired_alloc_index(mem_build_retired_alloc_index[level]),
      .free_count(mem_csr_free_count[level]),
      .free_push(free_push[level]),
      .free_index(free_index[level]),
      .fresh_mark(scrub_mark[level])
    );
  end

  assign mem_build_log_overflow = |log_overflow;

endmodule
