module bf_build_tree_quiet (
  input logic clk,
  input logic rst_n,
  input logic batch_begin,
  input logic op_valid,
  input logic quiet
);

  bf_build_tree_first_op u_first_op (
    .clk,
    .rst_n,
    .batch_begin,
    .op_valid
  );

  // from a reset through the cycle of the first batch begin
  always_comb begin
    if (!u_first_op.begun_q) assert (quiet);
  end

endmodule

// states by their encodings, because the enum names cannot be reached from here (ST_IDLE, W_IDLE and the
// idle states of the units are 0)
bind bf_build_tree bf_build_tree_quiet u_quiet (
  .clk(clk),
  .rst_n(rst_n),
  .batch_begin(batch_begin),
  .op_valid(op_valid),
  .quiet((u_seq.state_q == 5'd0) && (u_seq.pass_q == 2'd0) && !u_seq.draining_q && !u_seq.event_pending_q
      && !u_seq.run_open_q && u_seq.queue_empty
      && !path_seq_fail && !split_seq_fail && !shift_seq_fail
      && (u_path.walk_state_q == 3'd0) && (u_path.probe_state_q == 3'd0) && (u_path.cow_state_q == 2'd0)
      && (u_slot.state_q == 3'd0) && (u_sep.state_q == 4'd0) && (u_split.state_q == 5'd0)
      && (u_shift.state_q == 4'd0) && (u_join.state_q == 4'd0))
);
