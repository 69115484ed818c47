`ifndef SYNTHESIS
// verilator lint_off SYNCASYNCNET
module bf_csr_frame_chk
  import bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tpc_frame_tx_valid,
    input frame_t tpc_frame_tx,
    input logic frame_tpc_tx_ready,
    input logic m_fab_tvalid,
    input logic m_fab_tready,
    input logic [FRAME_W-1:0] m_fab_tdata,
    input logic m_fab_tlast,
    input logic s_fab_tvalid,
    input logic s_fab_tready,
    input logic [FRAME_W-1:0] s_fab_tdata,
    input logic s_fab_tlast,
    input logic frame_tpc_rx_valid,
    input logic frame_csr_crc_error
);

  logic [2:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_q <= '0;
    else if (m_fab_tvalid && m_fab_tready) beat_q <= m_fab_tlast ? 3'd0 : beat_q + 3'd1;
  end

  // reset
  // a design started from random state settles at the first edge, so that edge is not judged
  bit primed;
  initial primed = 1'b0;
  always @(posedge clk) primed <= 1'b1;

  always @(posedge clk) begin
    if (primed && !rst_n) begin
      a_reset_quiet :
      assert (!m_fab_tvalid && !s_fab_tready && !frame_tpc_tx_ready && !frame_tpc_rx_valid);
    end
  end

  // transmit
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_fab_tvalid && !m_fab_tready |=> m_fab_tvalid && $stable(
      m_fab_tdata
  ) && $stable(
      m_fab_tlast
  ));
  a_tx_last_sixth :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_fab_tvalid |-> m_fab_tlast == (beat_q == 3'(FRAME_BEATS)));
  a_tx_crc_upper :
  assert property (@(posedge clk) disable iff (!rst_n) m_fab_tvalid && m_fab_tlast |-> m_fab_tdata[63:32] == '0);
  a_frame_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tpc_frame_tx_valid && !frame_tpc_tx_ready |=> tpc_frame_tx_valid && $stable(
      tpc_frame_tx
  ));

  // receive
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_fab_tvalid && !s_fab_tready |=> s_fab_tvalid && $stable(
      s_fab_tdata
  ) && $stable(
      s_fab_tlast
  ));
  // six beats a frame, so the commit unit's four-cycle handling keeps up
  a_rx_frame_rate :
  assert property (@(posedge clk) disable iff (!rst_n) frame_tpc_rx_valid |=> !frame_tpc_rx_valid [* 5]);
  a_rx_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_tpc_rx_valid && frame_csr_crc_error));

endmodule

bind bf_csr_frame bf_csr_frame_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tpc_frame_tx_valid(tpc_frame_tx_valid),
    .tpc_frame_tx(tpc_frame_tx),
    .frame_tpc_tx_ready(frame_tpc_tx_ready),
    .m_fab_tvalid(m_fab_tvalid),
    .m_fab_tready(m_fab_tready),
    .m_fab_tdata(m_fab_tdata),
    .m_fab_tlast(m_fab_tlast),
    .s_fab_tvalid(s_fab_tvalid),
    .s_fab_tready(s_fab_tready),
    .s_fab_tdata(s_fab_tdata),
    .s_fab_tlast(s_fab_tlast),
    .frame_tpc_rx_valid(frame_tpc_rx_valid),
    .frame_csr_crc_error(frame_csr_crc_error)
);
`endif
