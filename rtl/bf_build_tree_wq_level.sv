module bf_build_tree_wq_level
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic hold,
  input  logic push,
  input  logic push_unit,
  input  logic [PTR_W-1:0] path_addr,
  input  node_t path_word,
  input  logic [PTR_W-1:0] unit_addr_q,
  input  node_t unit_word_q,
  output logic full,
  output logic near_full,
  output logic empty,
  output node_write_t write,
  input  logic write_done,
  input  logic [PTR_W-1:0] find_addr,
  output logic [WQ_DEPTH-1:0] find_match,
  input  logic [WQ_DEPTH-1:0] find_select,
  output node_t find_word
);

  localparam int IDX_W = $clog2(WQ_DEPTH);

  logic [WQ_DEPTH-1:0] used_q;
  logic [WQ_DEPTH-1:0][PTR_W-1:0] addr_q;
  node_t [WQ_DEPTH-1:0] word_q;
  logic [IDX_W-1:0] head_q;
  logic [IDX_W-1:0] tail_q;
  logic [IDX_W:0] count_q;
  logic [IDX_W:0] taken_q;

  // A push is held a cycle in the landing registers before it reaches its entry, so the push inputs
  // drive only the landing slot, the landing select and the counts, not every bit of the entries.
  // The flags count the landing push (taken_q), so a pusher sees its own push of the cycle before.
  // A unit push lands from the queues' shared register (unit_addr_q, unit_word_q), which holds the
  // unit push of the cycle before.
  logic [WQ_DEPTH-1:0] land_q;
  logic land_valid_q;
  logic land_unit_q;
  logic [PTR_W-1:0] land_path_addr_q;
  node_t land_path_word_q;
  logic [PTR_W-1:0] land_addr;
  node_t land_word;
  logic accept;

  assign accept = push && !full;
  assign full = taken_q == (IDX_W + 1)'(WQ_DEPTH);
  assign near_full = taken_q >= (IDX_W + 1)'(WQ_DEPTH) - 1'b1;
  assign empty = taken_q == '0;

  // The head word is copied into a register of its own a cycle before it is offered, because the
  // head pointer cannot reach every bit of the word and the port within the part of the cycle that
  // the bank leaves. Each write therefore waits a cycle after the previous one or after it lands.
  logic front_valid_q;
  node_t front_q;
  always_ff @(posedge clk) front_q <= word_q[head_q];

  // a write may start only outside a hold, and once started it stays until the bank takes it
  logic started_q;
  logic done;
  assign write.valid = front_valid_q && (started_q || !hold);
  assign write.addr = addr_q[head_q];
  assign write.word = front_q;
  assign done = write_done && (count_q != '0);

  // count bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      taken_q <= '0;
      land_q <= '0;
      land_valid_q <= 1'b0;
      started_q <= 1'b0;
      front_valid_q <= 1'b0;
    end else begin
      started_q <= write.valid && !write_done;
      front_valid_q <= (count_q != '0) && !write_done;
      land_valid_q <= accept;
      for (int s = 0; s < WQ_DEPTH; s++) land_q[s] <= accept && (tail_q == IDX_W'(s));
      if (accept) tail_q <= tail_q + 1'b1;
      used_q <= (used_q | land_q) & ~(done ? (WQ_DEPTH'(1) << head_q) : '0);
      if (done) head_q <= head_q + 1'b1;
      count_q <= count_q + (IDX_W + 1)'(land_valid_q) - (IDX_W + 1)'(done);
      taken_q <= taken_q + (IDX_W + 1)'(accept) - (IDX_W + 1)'(done);
    end
  end

  // landing registers load every cycle, so only the valid bits wait for the push
  always_ff @(posedge clk) begin
    land_unit_q <= push_unit;
    land_path_addr_q <= path_addr;
    land_path_word_q <= path_word;
  end

  assign land_addr = land_unit_q ? unit_addr_q : land_path_addr_q;
  assign land_word = land_unit_q ? unit_word_q : land_path_word_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < WQ_DEPTH; s++) begin
      if (land_q[s]) begin
        addr_q[s] <= land_addr;
        word_q[s] <= land_word;
      end
    end
  end

  // Each entry records whether a later push has taken its address, so a probe compares every entry
  // alone and the head pointer, which also selects the write word, stays out of the compare.
  logic [WQ_DEPTH-1:0] newest_q;
  always_ff @(posedge clk) begin
    if (land_valid_q) begin
      for (int s = 0; s < WQ_DEPTH; s++) begin
        if (land_q[s]) newest_q[s] <= 1'b1;
        else if (addr_q[s] == land_addr) newest_q[s] <= 1'b0;
      end
    end
  end

  // The newest pending word for an address is marked here and read a cycle later. A landing push
  // is newer than every entry and is matched at the slot it lands in, where its word is by then.
  // A word stays in place until its entry is pushed again, which never happens while a probe is
  // being answered.
  logic land_hit;
  assign land_hit = land_valid_q && (land_addr == find_addr);
  always_comb begin
    for (int s = 0; s < WQ_DEPTH; s++) begin
      find_match[s] = land_hit ? land_q[s] : (used_q[s] && newest_q[s] && (addr_q[s] == find_addr));
    end
  end

  // The word is chosen by this level's own copy of the match, because the select input would have
  // to reach every bit of the word within the part of the cycle that the path leaves it. The path
  // reads the word only in the cycle after it registered the same match, so the two agree then.
  logic [WQ_DEPTH-1:0] found_q;
  always_ff @(posedge clk) found_q <= find_match;

  always_comb begin
    find_word = '0;
    for (int s = 0; s < WQ_DEPTH; s++) begin
      if (found_q[s]) find_word |= word_q[s];
    end
  end

endmodule
