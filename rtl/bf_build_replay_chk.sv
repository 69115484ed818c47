// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_build_replay_chk #(
    parameter int ROOT_INDEX_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    root_touched,
    input logic                    table_valid,
    input logic                    candidate_valid,
    input logic                    candidate_is_root,
    input logic [ROOT_INDEX_W-1:0] candidate_root,
    input logic                    root_seen_hit,
    input logic                    set_lost
);

`ifndef SYNTHESIS
  // Start clears the seen words in one cycle, which is exact only while no entry is on its way.
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !root_touched && !table_valid && !candidate_valid);

  // The route engine changes its root only between operations, so the waiting seen words never
  // run out. The design still fails the batch if they do.
  a_set_room :
  assert property (@(posedge clk) disable iff (!rst_n) !set_lost);

  // roots seen since the last start, checked while no seen word was lost
  logic [2**ROOT_INDEX_W-1:0] model_seen_q;
  logic lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_seen_q <= '0;
      lost_q <= 1'b0;
    end else if (start) begin
      model_seen_q <= '0;
      lost_q <= 1'b0;
    end else begin
      if (candidate_is_root) begin
        model_seen_q[candidate_root] <= 1'b1;
      end
      if (set_lost) begin
        lost_q <= 1'b1;
      end
    end
  end

  // The word also holds the candidate of the cycle before, which the flop map used to leave to
  // the recent entries, so a root in two adjacent cycles is a hit here.
  a_seen_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_is_root && !lost_q |-> root_seen_hit == model_seen_q[candidate_root]);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */

bind bf_build_replay bf_build_replay_chk #(
    .ROOT_INDEX_W(ROOT_INDEX_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .root_touched(root_touched),
    .table_valid(table_valid),
    .candidate_valid(candidate_valid_q),
    .candidate_is_root(candidate_is_root),
    .candidate_root(candidate_root),
    .root_seen_hit(root_seen_hit),
    .set_lost(set_lost)
);
