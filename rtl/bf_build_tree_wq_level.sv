module bf_build_tree_wq_level
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic hold,
  input  logic push,
  input  logic [PTR_W-1:0] push_addr,
  input  node_t push_word,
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

  assign full = count_q == (IDX_W + 1)'(WQ_DEPTH);
  assign near_full = count_q >= (IDX_W + 1)'(WQ_DEPTH - 1);
  assign empty = count_q == '0;

  // The head word is copied into a register of its own a cycle before it is offered, because the
  // head pointer cannot reach every bit of the word and the port within the part of the cycle that
  // the bank leaves. Each write therefore waits a cycle after the previous one or after its push.
  logic front_valid_q;
  node_t front_q;
  always_ff @(posedge clk) front_q <= word_q[head_q];

  // a write may start only outside a hold, and once started it stays until the bank takes it
  logic started_q;
  assign write.valid = front_valid_q && (started_q || !hold);
  assign write.addr = addr_q[head_q];
  assign write.word = front_q;

  // count bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      started_q <= 1'b0;
      front_valid_q <= 1'b0;
    end else begin
      started_q <= write.valid && !write_done;
      front_valid_q <= !empty && !write_done;
      if (push && !full) begin
        used_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (write_done && !empty) begin
        used_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (IDX_W + 1)'(push && !full) - (IDX_W + 1)'(write_done && !empty);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !full) begin
      addr_q[tail_q] <= push_addr;
      word_q[tail_q] <= push_word;
    end
  end

  // Each entry records whether a later push has taken its address, so a probe compares every entry
  // alone and the head pointer, which also selects the write word, stays out of the compare.
  logic [WQ_DEPTH-1:0] newest_q;
  always_ff @(posedge clk) begin
    if (push && !full) begin
      for (int s = 0; s < WQ_DEPTH; s++) begin
        if (addr_q[s] == push_addr) newest_q[s] <= 1'b0;
      end
      newest_q[tail_q] <= 1'b1;
    end
  end

  // The newest pending word for an address is marked here and read a cycle later. A word stays in
  // place until its entry is pushed again, which never happens while a probe is being answered.
  always_comb begin
    for (int s = 0; s < WQ_DEPTH; s++) find_match[s] = used_q[s] && newest_q[s] && (addr_q[s] == find_addr);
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
