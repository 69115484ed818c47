interface bf_card_if (
  input logic clk
);
  import bf_pkg::*;

  logic rst_n;
  logic s_req_tvalid;
  logic s_req_tready;
  logic [REQ_W-1:0] s_req_tdata;
  logic m_res_tvalid;
  logic [RES_W-1:0] m_res_tdata;
  logic m_fab_tvalid;
  logic m_fab_tready;
  logic [FRAME_W-1:0] m_fab_tdata;
  logic m_fab_tlast;
  logic s_fab_tvalid;
  logic s_fab_tready;
  logic [FRAME_W-1:0] s_fab_tdata;
  logic s_fab_tlast;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
endinterface
