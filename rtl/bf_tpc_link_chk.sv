// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_tpc_link_chk import bf_pkg::*; (
  input logic   clk,
  input logic   rst_n,
  input logic   deliver_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input frame_t deliver_frame
  /* verilator lint_on UNUSEDSIGNAL */
);

`ifndef SYNTHESIS

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // last frame delivered from each peer
  logic [CARDS-1:0] seen_q;
  logic [CARDS-1:0][SEQ_W-1:0] last_seq_q;
  logic [CARDS-1:0][TIME_W-1:0] last_inc_q;

  logic [CARD_W-1:0] source;
  logic [SEQ_W-1:0] distance;
  logic same_incarnation;

  assign source = deliver_frame.header.src;
  assign distance = deliver_frame.header.seq - last_seq_q[source];
  assign same_incarnation = seen_q[source] && deliver_frame.incarnation == last_inc_q[source];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (deliver_valid) begin
      seen_q[source] <= 1'b1;
      last_seq_q[source] <= deliver_frame.header.seq;
      last_inc_q[source] <= deliver_frame.incarnation;
    end
  end

  // duplicate suppression: within one incarnation of a peer every delivery is newer than the last
  a_no_repeat: assert property (deliver_valid && same_incarnation |-> distance != '0 && !distance[SEQ_W-1])
    else $error("link delivered seq %0d from card %0d after seq %0d", deliver_frame.header.seq, source,
                last_seq_q[source]);
  a_no_older: assert property (deliver_valid && seen_q[source] |-> deliver_frame.incarnation >= last_inc_q[source])
    else $error("link delivered a frame of an older incarnation of card %0d", source);

`endif

endmodule

bind bf_tpc_link bf_tpc_link_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .deliver_valid(deliver_valid),
  .deliver_frame(deliver_frame)
);
