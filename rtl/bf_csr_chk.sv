`ifndef SYNTHESIS
// verilator lint_off SYNCASYNCNET
module bf_csr_chk
  import bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic irq,
    input logic csr_build_word_valid,
    input logic [31:0] csr_build_word,
    input logic build_csr_word_pop,
    input logic write_fire,
    input logic [AXIL_ADDR_W-1:0] aw_addr_q,
    input logic cq_push,
    input logic cq_full,
    input logic cq_empty,
    input logic [$clog2(CQ_DEPTH):0] cq_count,
    input logic [IRQ_W-1:0] irq_event,
    input logic [IRQ_W-1:0] irq_status_q,
    input logic [IRQ_W-1:0] irq_enable_q
);

  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [15:0] ADDR_CQ_WINDOW = 16'h0020;

  // nothing is taken or answered in reset
  // a design started from random state settles at the first edge, so that edge is not judged
  bit primed;
  initial primed = 1'b0;
  always @(posedge clk) primed <= 1'b1;

  always @(posedge clk) begin
    if (primed && !rst_n) begin
      a_reset_quiet :
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq);
    end
  end

  // master side
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // responses
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axil_bvalid ##1 s_axil_bvalid |-> $past(
      write_fire
  ));
  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!s_axil_bvalid || s_axil_bresp[0] == 1'b0) && (!s_axil_rvalid || s_axil_rresp[0] == 1'b0));

  // change queue
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> !cq_full);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) build_csr_word_pop |-> csr_build_word_valid);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) cq_count <= ($clog2(
      CQ_DEPTH
  ) + 1)'(CQ_DEPTH));
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) (cq_empty || cq_count != '0) && csr_build_word_valid == !cq_empty);
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) cq_full == (cq_count == ($clog2(
      CQ_DEPTH
  ) + 1)'(CQ_DEPTH)));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cq_count == $past(
      cq_count
  ) + ($clog2(
      CQ_DEPTH
  ) + 1)'($past(
      cq_push
  )) - ($clog2(
      CQ_DEPTH
  ) + 1)'($past(
      build_csr_word_pop
  )));
  a_full_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && aw_addr_q == ADDR_CQ_WINDOW && cq_full |-> !cq_push ##1 s_axil_bvalid && s_axil_bresp == RESP_SLVERR);
  a_word_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_build_word_valid && !build_csr_word_pop |=> csr_build_word_valid && $stable(
      csr_build_word
  ));

  // interrupts
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));
  a_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) |irq_event |=> (irq_status_q & $past(
      irq_event
  )) == $past(
      irq_event
  ));

endmodule

bind bf_csr bf_csr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .csr_build_word_valid(csr_build_word_valid),
    .csr_build_word(csr_build_word),
    .build_csr_word_pop(build_csr_word_pop),
    .write_fire(write_fire),
    .aw_addr_q(aw_addr_q),
    .cq_push(cq_push),
    .cq_full(cq_full),
    .cq_empty(cq_empty),
    .cq_count(cq_count),
    .irq_event(irq_event),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q)
);
`endif
