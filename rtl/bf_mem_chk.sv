/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module bf_mem_chk import bf_pkg::*; (
  input logic                         clk,
  input logic                         rst_n,
  input logic                         init_done,
  input logic                         sweep_write,
  input logic [LEVELS-1:0]            tree_mem_read,
  input logic [LEVELS-1:0]            tree_mem_slot,
  input logic [LEVELS-1:0]            tree_mem_flagged,
  input node_write_t [LEVELS-1:0]     build_mem_write,
  input logic [LEVELS-1:0]            write_done,
  input logic [LEVELS-1:0]            alloc,
  input logic [LEVELS-1:0]            alloc_valid,
  input logic [LEVELS-1:0]            alloc_ok,
  input logic [LEVELS-1:0][PTR_W-1:0] alloc_index,
  input logic [LEVELS-1:0]            replace,
  input logic [LEVELS-1:0]            free_push,
  input logic [LEVELS-1:0][PTR_W-1:0] free_index,
  input logic [LEVELS-1:0][PTR_W:0]   free_count,
  input logic                         batch_begin,
  input logic                         retire,
  input logic                         retire_commit,
  input logic                         retire_done,
  input logic                         retire_idle,
  input logic                         retire_drain,
  input logic                         retire_epoch,
  input logic [1:0][7:0]              flight,
  input logic                         enter,
  input logic                         enter_epoch,
  input logic                         exit_valid,
  input logic                         exit_epoch,
  input logic [LEVELS-1:0]            scrub_read,
  input logic [LEVELS-1:0]            scrub_write,
  input logic [2:0]                   scrub_level,
  input logic [LEVELS-1:0]            scrub_bank,
  input logic [PTR_W-1:0]             scrub_addr,
  input logic                         batch_open,
  input mem_error_t                   corrected,
  input logic [MEM_EVENTS_W-1:0]      corrected_count,
  input mem_error_t                   uncorrectable,
  input logic [MEM_EVENTS_W-1:0]      uncorrectable_count
);

`ifndef SYNTHESIS
  // 1 = the node is free or was never allocated, read by top-level tests
  bit free_map [LEVELS][L5_NODES];
  int free_model [LEVELS];
  int alloc_mark [LEVELS];
  int begin_mark [LEVELS];
  bit abort_pending;
  int sweep_count;

  // a design started from random state settles at the first edge, so that edge only resets the model
  bit primed;
  initial primed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !primed) begin
      primed <= 1'b1;
      for (int level = 0; level < LEVELS; level++) begin
        for (int i = 0; i < L5_NODES; i++) free_map[level][i] = 1'b1;
        free_model[level] = (level == 0) ? 0 : level_nodes(level);
        alloc_mark[level] = 0;
        begin_mark[level] = 0;
      end
      abort_pending = 1'b0;
      sweep_count = 0;
    end else begin
      // an abort takes back the batch's fresh nodes, so they count as never allocated
      if (retire) abort_pending = !retire_commit;
      if (retire_drain && abort_pending) begin
        abort_pending = 1'b0;
        for (int level = 1; level < LEVELS; level++) alloc_mark[level] = begin_mark[level];
      end

      for (int level = 1; level < LEVELS; level++) begin
        if (alloc_valid[level] && alloc_ok[level]) begin
          if (alloc_index[level] >= PTR_W'(level_nodes(level))) begin
            $error("level %0d allocated index %0d beyond the level", level, alloc_index[level]);
          end else if (!free_map[level][int'(alloc_index[level])]) begin
            $error("level %0d allocated node %0d that is not free", level, alloc_index[level]);
          end
          free_map[level][int'(alloc_index[level])] = 1'b0;
          free_model[level]--;
          if (int'(alloc_index[level]) >= alloc_mark[level]) alloc_mark[level] = int'(alloc_index[level]) + 1;
        end
        // the scrubber reads only nodes that have been allocated since reset
        if (scrub_read[level] && int'(scrub_addr) >= alloc_mark[level]) begin
          $error("scrub read of level %0d node %0d, never allocated below %0d", level, scrub_addr, alloc_mark[level]);
        end
        // the count register already holds last cycle's allocation but not this cycle's free
        if (free_count[level] != (PTR_W + 1)'(free_model[level])) begin
          $error("level %0d free count %0d, checker counts %0d", level, free_count[level], free_model[level]);
        end
        if (free_push[level]) begin
          if (free_index[level] >= PTR_W'(level_nodes(level))) begin
            $error("level %0d freed index %0d beyond the level", level, free_index[level]);
          end else if (free_map[level][int'(free_index[level])]) begin
            $error("level %0d freed node %0d that is already free", level, free_index[level]);
          end
          free_map[level][int'(free_index[level])] = 1'b1;
          free_model[level]++;
        end
      end
      if (sweep_write) sweep_count++;
      // an allocation answered in the cycle of a batch begin was granted before it
      if (batch_begin) begin
        for (int level = 1; level < LEVELS; level++) begin_mark[level] = alloc_mark[level];
      end
    end
  end

  // reset sweep
  a_sweep_done: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(init_done) |-> sweep_count == ROOT_SLOTS)
    else $error("init_done after %0d root slot writes", sweep_count);
  a_init_stays: assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    // slot writes: a request held since the cycle before is written in the next free slot
    logic held_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_q <= 1'b0;
      else held_q <= build_mem_write[level].valid && !write_done[level];
    end
    a_write_slot: assert property (@(posedge clk) disable iff (!rst_n)
      write_done[level] |-> tree_mem_slot[level] && !tree_mem_read[level] && build_mem_write[level].valid && held_q);
    a_write_pending: assert property (@(posedge clk) disable iff (!rst_n)
      tree_mem_slot[level] && !tree_mem_read[level] && build_mem_write[level].valid && held_q &&
      (level != 0 || init_done) |-> write_done[level]);
    a_write_held: assert property (@(posedge clk) disable iff (!rst_n)
      build_mem_write[level].valid && !write_done[level] |=>
      !build_mem_write[level].valid || $stable(build_mem_write[level]))
      else $error("level %0d builder write request changed before it was done", level);
    a_flagged_read: assert property (@(posedge clk) disable iff (!rst_n)
      tree_mem_flagged[level] |-> tree_mem_read[level]);

    if (level > 0) begin : g_pool
      // allocation answers exactly one cycle after the request
      a_alloc_answer: assert property (@(posedge clk) disable iff (!rst_n) alloc[level] |=> alloc_valid[level]);
      a_alloc_request: assert property (@(posedge clk) disable iff (!rst_n)
        ##1 alloc_valid[level] |-> $past(alloc[level]));
      a_ok_valid: assert property (@(posedge clk) disable iff (!rst_n) alloc_ok[level] |-> alloc_valid[level]);
      a_free_range: assert property (@(posedge clk) disable iff (!rst_n)
        free_count[level] <= (PTR_W + 1)'(level_nodes(level)));
      // no allocation or replacement while retiring
      a_alloc_retire: assert property (@(posedge clk) disable iff (!rst_n) alloc[level] |-> retire_idle);
      a_replace_retire: assert property (@(posedge clk) disable iff (!rst_n) replace[level] |-> retire_idle);
      a_free_drain: assert property (@(posedge clk) disable iff (!rst_n) free_push[level] |-> retire_drain);
    end
  end

  // scrubber
  // The checker keeps the word the scrubber last read and whether the builder wrote it since.
  int scrub_read_level;
  int scrub_read_addr;
  bit scrub_overwritten;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_level = -1;
      scrub_read_addr = -1;
      scrub_overwritten = 1'b0;
    end else begin
      for (int level = 0; level < LEVELS; level++) begin
        if (scrub_write[level]) begin
          if (level != scrub_read_level || int'(scrub_addr) != scrub_read_addr) begin
            $error("scrub write-back to level %0d addr %0d, last read level %0d addr %0d", level, scrub_addr,
                   scrub_read_level, scrub_read_addr);
          end else if (scrub_overwritten) begin
            $error("scrub write-back over a builder write at level %0d addr %0d", level, scrub_addr);
          end
        end
        if (write_done[level] && level == scrub_read_level && int'(build_mem_write[level].addr) == scrub_read_addr) begin
          scrub_overwritten = 1'b1;
        end
        if (scrub_read[level]) begin
          scrub_read_level = level;
          scrub_read_addr = int'(scrub_addr);
          scrub_overwritten = 1'b0;
        end
      end
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_scrub
    a_scrub_slot: assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read[level] || scrub_write[level] |->
      tree_mem_slot[level] && !tree_mem_read[level] && !(build_mem_write[level].valid && g_level[level].held_q) &&
      init_done)
      else $error("scrub access at level %0d outside a free slot", level);
    a_scrub_batch: assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read[level] || scrub_write[level] |-> !batch_open)
      else $error("scrub access at level %0d while a batch is open", level);
    a_scrub_level: assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read[level] || scrub_write[level] |-> scrub_level == 3'(level) &&
      scrub_addr < PTR_W'(level_nodes(level)));
  end
  a_scrub_bank: assert property (@(posedge clk) disable iff (!rst_n) $onehot(scrub_bank) && scrub_bank[scrub_level]);
  a_scrub_one: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(scrub_read | scrub_write));

  // error reports
  a_corrected_count: assert property (@(posedge clk) disable iff (!rst_n)
    corrected.valid == (corrected_count != '0) && corrected_count <= MEM_EVENTS_W'(LEVELS) &&
    (!corrected.valid || corrected.table_id < 4'(LEVELS)));
  a_uncorrectable_count: assert property (@(posedge clk) disable iff (!rst_n)
    uncorrectable.valid == (uncorrectable_count != '0) && uncorrectable_count <= MEM_EVENTS_W'(LEVELS) &&
    (!uncorrectable.valid || uncorrectable.table_id < 4'(LEVELS)));

  // batches and retirement
  a_begin_idle: assert property (@(posedge clk) disable iff (!rst_n) batch_begin |-> retire_idle);
  a_retire_idle: assert property (@(posedge clk) disable iff (!rst_n) retire |-> retire_idle);
  logic epoch_empty;
  assign epoch_empty = retire_epoch ? flight[1] == '0 : flight[0] == '0;
  a_drain_epoch: assert property (@(posedge clk) disable iff (!rst_n) $rose(retire_drain) |-> $past(epoch_empty));
  a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n) retire_done |=> !retire_done);

  // in-flight accounting
  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch
    a_exit_underflow: assert property (@(posedge clk) disable iff (!rst_n)
      exit_valid && exit_epoch == 1'(epoch) && !(enter && enter_epoch == 1'(epoch)) |-> flight[epoch] != '0)
      else $error("exit with no lookup of epoch %0d in flight", epoch);
    a_enter_overflow: assert property (@(posedge clk) disable iff (!rst_n) flight[epoch] != 8'hff);
  end
`endif

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */

bind bf_mem bf_mem_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .init_done(mem_key_init_done),
  .sweep_write(sweep_write),
  .tree_mem_read(tree_mem_read),
  .tree_mem_slot(tree_mem_slot),
  .tree_mem_flagged(tree_mem_flagged),
  .build_mem_write(build_mem_write),
  .write_done(mem_build_write_done),
  .alloc(build_mem_alloc),
  .alloc_valid(mem_build_alloc_valid),
  .alloc_ok(mem_build_alloc_ok),
  .alloc_index(mem_build_alloc_index),
  .replace(build_mem_replace),
  .free_push(free_push),
  .free_index(free_index),
  .free_count(mem_csr_free_count),
  .batch_begin(build_mem_batch_begin),
  .retire(build_mem_retire),
  .retire_commit(build_mem_retire_commit),
  .retire_done(mem_build_retire_done),
  .retire_idle(retire_q == RETIRE_IDLE),
  .retire_drain(drain),
  .retire_epoch(retire_epoch_q),
  .flight(flight_q),
  .enter(key_mem_enter),
  .enter_epoch(key_mem_enter_epoch),
  .exit_valid(nh_mem_exit),
  .exit_epoch(nh_mem_exit_epoch),
  .scrub_read(scrub_read),
  .scrub_write(scrub_write),
  .scrub_level(scrub_level_q),
  .scrub_bank(scrub_bank_q),
  .scrub_addr(scrub_addr_q),
  .batch_open(batch_open_q),
  .corrected(mem_csr_corrected),
  .corrected_count(mem_csr_corrected_count),
  .uncorrectable(mem_csr_uncorrectable),
  .uncorrectable_count(mem_csr_uncorrectable_count)
);
