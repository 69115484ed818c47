// One card as its own Verilator block, so the five cards share one model. The testbench cannot
// reach inside the block by hierarchical reference, so the table backdoor is exported through DPI
// and each card registers its scope under the card index read from its instance path.
module bf_tb_card
  import bf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic s_req_tvalid,
  output logic s_req_tready,
  input  logic [REQ_W-1:0] s_req_tdata,
  output logic m_res_tvalid,
  output logic [RES_W-1:0] m_res_tdata,
  output logic m_fab_tvalid,
  input  logic m_fab_tready,
  output logic [FRAME_W-1:0] m_fab_tdata,
  output logic m_fab_tlast,
  input  logic s_fab_tvalid,
  output logic s_fab_tready,
  input  logic [FRAME_W-1:0] s_fab_tdata,
  input  logic s_fab_tlast,
  input  logic [TIME_W-1:0] chassis_time,
  input  logic s_axil_awvalid,
  output logic s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic [2:0] s_axil_awprot,
  input  logic s_axil_wvalid,
  output logic s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  output logic s_axil_bvalid,
  input  logic s_axil_bready,
  output logic [1:0] s_axil_bresp,
  input  logic s_axil_arvalid,
  output logic s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic [2:0] s_axil_arprot,
  output logic s_axil_rvalid,
  input  logic s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0] s_axil_rresp,
  output logic irq
);
  /*verilator hier_block*/

  bf_top u_top (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_tvalid(s_req_tvalid),
    .s_req_tready(s_req_tready),
    .s_req_tdata(s_req_tdata),
    .m_res_tvalid(m_res_tvalid),
    .m_res_tdata(m_res_tdata),
    .m_fab_tvalid(m_fab_tvalid),
    .m_fab_tready(m_fab_tready),
    .m_fab_tdata(m_fab_tdata),
    .m_fab_tlast(m_fab_tlast),
    .s_fab_tvalid(s_fab_tvalid),
    .s_fab_tready(s_fab_tready),
    .s_fab_tdata(s_fab_tdata),
    .s_fab_tlast(s_fab_tlast),
    .chassis_time(chassis_time),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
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
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq)
  );

  import "DPI-C" context function void bf_tb_card_register(input string path);
  export "DPI-C" function bf_tb_card_node;
  export "DPI-C" function bf_tb_card_group;
  export "DPI-C" function bf_tb_card_nh;
  export "DPI-C" function bf_tb_card_is_free;
  export "DPI-C" function bf_tb_card_acl_row;
  export "DPI-C" function bf_tb_card_host;

`define BF_TB_RAM(RAM) \
  if (write) RAM.mem_q[addr] = code; else code = RAM.mem_q[addr];
`define BF_TB_NODE(L) \
  L: begin `BF_TB_RAM(u_top.u_mem.g_bank[L].u_ram) end
`define BF_TB_ACL(T, W) \
  if (tuple == T && way == W) begin `BF_TB_RAM(u_top.g_acl.u_acl.g_tuple[T].u_tuple.g_way[W].u_ram) end
`define BF_TB_ACL_TUPLE(T) `BF_TB_ACL(T, 0) `BF_TB_ACL(T, 1)

  function automatic void bf_tb_card_node(input int level, input int addr, input bit write,
                                          inout bit [NODE_CODE_W-1:0] code);
    case (level)
      `BF_TB_NODE(0)
      `BF_TB_NODE(1)
      `BF_TB_NODE(2)
      `BF_TB_NODE(3)
      `BF_TB_NODE(4)
      `BF_TB_NODE(5)
      default: ;
    endcase
  endfunction

  function automatic void bf_tb_card_group(input int addr, input bit write, inout bit [GROUP_WORD_W-1:0] code);
    `BF_TB_RAM(u_top.u_nh.u_group_ram)
  endfunction

  function automatic void bf_tb_card_nh(input int addr, input bit write, inout bit [NH_CODE_W-1:0] code);
    `BF_TB_RAM(u_top.u_nh.u_nh_ram)
  endfunction

  function automatic bit bf_tb_card_is_free(input int level, input int index);
    return u_top.u_mem.u_chk.free_map[level][index];
  endfunction

  // acl and host rows travel as 4096-bit words, zero above the row
  function automatic void bf_tb_card_acl_row(input int tuple, input int way, input int addr, input bit write,
                                             inout bit [4095:0] code);
`ifndef BF_MINIMAL
`ifndef BF_NO_ACL
    `BF_TB_ACL_TUPLE(0) `BF_TB_ACL_TUPLE(1) `BF_TB_ACL_TUPLE(2) `BF_TB_ACL_TUPLE(3)
    `BF_TB_ACL_TUPLE(4) `BF_TB_ACL_TUPLE(5) `BF_TB_ACL_TUPLE(6) `BF_TB_ACL_TUPLE(7)
    `BF_TB_ACL_TUPLE(8) `BF_TB_ACL_TUPLE(9) `BF_TB_ACL_TUPLE(10) `BF_TB_ACL_TUPLE(11)
    `BF_TB_ACL_TUPLE(12) `BF_TB_ACL_TUPLE(13) `BF_TB_ACL_TUPLE(14) `BF_TB_ACL_TUPLE(15)
`endif
`endif
  endfunction

  function automatic void bf_tb_card_host(input bit table_b, input int way, input int addr, input bit write,
                                          inout bit [4095:0] code);
`ifndef BF_MINIMAL
`ifndef BF_NO_IPV6
    case ({table_b, way[0]})
      2'b00: begin `BF_TB_RAM(u_top.g_host.u_host.u_table_a.g_way[0].u_ram) end
      2'b01: begin `BF_TB_RAM(u_top.g_host.u_host.u_table_a.g_way[1].u_ram) end
      2'b10: begin `BF_TB_RAM(u_top.g_host.u_host.u_table_b.g_way[0].u_ram) end
      default: begin `BF_TB_RAM(u_top.g_host.u_host.u_table_b.g_way[1].u_ram) end
    endcase
`endif
`endif
  endfunction

  initial bf_tb_card_register($sformatf("%m"));

endmodule
