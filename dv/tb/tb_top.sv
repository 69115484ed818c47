module tb_top;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_pkg::*;
  import bf_test_pkg::*;
  import bf_update_test_pkg::*;
  import bf_recovery_pkg::*;
  import bf_table_test_pkg::*;
  import bf_sorted_test_pkg::*;
  import bf_mixed_test_pkg::*;
  import bf_protocol_test_pkg::*;
  import bf_pool_test_pkg::*;
  import bf_participant_test_pkg::*;

  // one card builds faster for the lookup tests
`ifdef BF_TB_ONE_CARD
  localparam int CARD_COUNT = 1;
`else
  localparam int CARD_COUNT = 5;
`endif
  localparam int SUPERVISOR = 0;

  logic clk;
  logic [TIME_W-1:0] chassis_time;
  longint edges;

  initial clk = 1'b0;
  always #2 clk = ~clk;

  // chassis time, one value for every card
  initial begin
    int unsigned offset;
    if (!$value$plusargs("time_offset=%d", offset)) offset = $urandom_range(1 << 30);
    time_base = 64'd1_000_000_000_000 + 64'(offset);
    edges = 0;
    chassis_time = chassis_time_at(0);
    forever begin
      @(posedge clk);
      edges++;
      @(negedge clk);
      chassis_time = chassis_time_at(edges);
    end
  end

  // cards
  for (genvar c = 0; c < CARD_COUNT; c++) begin : g_card
    bf_card_if cif (.clk(clk));

`ifdef BF_TB_CARD_BLOCK
    bf_tb_card dut (
`else
    bf_top dut (
`endif
      .clk(clk),
      .rst_n(cif.rst_n),
      .s_req_tvalid(cif.s_req_tvalid),
      .s_req_tready(cif.s_req_tready),
      .s_req_tdata(cif.s_req_tdata),
      .m_res_tvalid(cif.m_res_tvalid),
      .m_res_tdata(cif.m_res_tdata),
      .m_fab_tvalid(cif.m_fab_tvalid),
      .m_fab_tready(cif.m_fab_tready),
      .m_fab_tdata(cif.m_fab_tdata),
      .m_fab_tlast(cif.m_fab_tlast),
      .s_fab_tvalid(cif.s_fab_tvalid),
      .s_fab_tready(cif.s_fab_tready),
      .s_fab_tdata(cif.s_fab_tdata),
      .s_fab_tlast(cif.s_fab_tlast),
      .chassis_time(chassis_time),
      .s_axil_awvalid(cif.s_axil_awvalid),
      .s_axil_awready(cif.s_axil_awready),
      .s_axil_awaddr(cif.s_axil_awaddr),
      .s_axil_awprot(cif.s_axil_awprot),
      .s_axil_wvalid(cif.s_axil_wvalid),
      .s_axil_wready(cif.s_axil_wready),
      .s_axil_wdata(cif.s_axil_wdata),
      .s_axil_wstrb(cif.s_axil_wstrb),
      .s_axil_bvalid(cif.s_axil_bvalid),
      .s_axil_bready(cif.s_axil_bready),
      .s_axil_bresp(cif.s_axil_bresp),
      .s_axil_arvalid(cif.s_axil_arvalid),
      .s_axil_arready(cif.s_axil_arready),
      .s_axil_araddr(cif.s_axil_araddr),
      .s_axil_arprot(cif.s_axil_arprot),
      .s_axil_rvalid(cif.s_axil_rvalid),
      .s_axil_rready(cif.s_axil_rready),
      .s_axil_rdata(cif.s_axil_rdata),
      .s_axil_rresp(cif.s_axil_rresp),
      .irq(cif.irq)
    );

    // Control outputs are known from the first reset on. A netlist that starts from X shows
    // here whether reset reaches every register they depend on.
    bit reset_seen = 1'b0;

    always @(negedge clk) begin
      if (!cif.rst_n) reset_seen <= 1'b1;
      if (reset_seen && $isunknown({cif.s_req_tready, cif.m_res_tvalid, cif.m_fab_tvalid, cif.s_fab_tready,
                                    cif.s_axil_awready, cif.s_axil_wready, cif.s_axil_bvalid, cif.s_axil_arready,
                                    cif.s_axil_rvalid, cif.irq})) begin
        $error("card %0d: a control output is unknown", c);
      end
    end
  end

  bf_card_agent agents[$];
  bf_fabric fabric;
  bf_participant_tests tests;

`ifdef BF_TB_CARD_BLOCK
  // backdoor through the functions that each card block exports
  import "DPI-C" context function int bf_tb_node(input int card, input int level, input int addr, input bit write,
                                                 inout bit [NODE_CODE_W-1:0] code);
  import "DPI-C" context function int bf_tb_group(input int card, input int addr, input bit write,
                                                  inout bit [GROUP_WORD_W-1:0] code);
  import "DPI-C" context function int bf_tb_nh(input int card, input int addr, input bit write,
                                               inout bit [NH_CODE_W-1:0] code);
  import "DPI-C" context function int bf_tb_is_free(input int card, input int level, input int index,
                                                    output bit result);
  import "DPI-C" context function int bf_tb_acl_row(input int card, input int tuple, input int way, input int addr,
                                                    input bit write, inout bit [4095:0] code);
  import "DPI-C" context function int bf_tb_host(input int card, input bit table_b, input int way, input int addr,
                                                 input bit write, inout bit [4095:0] code);

  class tb_backdoor extends bf_backdoor;
    static function void found(int missing, int card);
      if (missing != 0) $fatal(1, "backdoor: no card %0d", card);
    endfunction

    virtual function void node(int card, int level, int addr, bit write, inout bit [NODE_CODE_W-1:0] code);
      found(bf_tb_node(card, level, addr, write, code), card);
    endfunction

    virtual function void group(int card, int addr, bit write, inout bit [GROUP_WORD_W-1:0] code);
      found(bf_tb_group(card, addr, write, code), card);
    endfunction

    virtual function void nh(int card, int addr, bit write, inout bit [NH_CODE_W-1:0] code);
      found(bf_tb_nh(card, addr, write, code), card);
    endfunction

    virtual function bit is_free(int card, int level, int index);
      bit result;
      result = 1'b0;
`ifndef BF_TB_NO_FREE_MAP
      found(bf_tb_is_free(card, level, index, result), card);
`endif
      return result;
    endfunction

    virtual function void acl_row(int card, int tuple, int way, int bucket, bit write, inout bit [4095:0] code);
      if (card == 0) found(bf_tb_acl_row(card, tuple, way, bucket, write, code), card);
    endfunction

    virtual function int acl_row_width();
      return ACL_EN ? ACL_ROW_CODE_W : 0;
    endfunction

    virtual function void host(int card, bit table_b, int way, int bucket, bit write,
                               inout bit [HOST_CODE_W-1:0] code);
      bit [4095:0] word;
      word = 4096'(code);
      found(bf_tb_host(card, table_b, way, bucket, write, word), card);
      code = word[HOST_CODE_W-1:0];
    endfunction
  endclass
`else
`ifndef BF_TB_NETLIST
  // backdoor into the tables
`define BF_NODE_RAM(C, L) g_card[C].dut.u_mem.g_bank[L].u_ram.mem_q
`define BF_NODE_LEVEL(C, L) \
      L: if (write) `BF_NODE_RAM(C, L)[addr] = code; else code = `BF_NODE_RAM(C, L)[addr];
`define BF_NODE_CARD(C) \
    C: case (level) \
      `BF_NODE_LEVEL(C, 0) \
      `BF_NODE_LEVEL(C, 1) \
      `BF_NODE_LEVEL(C, 2) \
      `BF_NODE_LEVEL(C, 3) \
      `BF_NODE_LEVEL(C, 4) \
      `BF_NODE_LEVEL(C, 5) \
      default: ; \
    endcase
`define BF_TABLE_CARD(C, RAM) \
    C: if (write) g_card[C].dut.u_nh.RAM.mem_q[addr] = code; else code = g_card[C].dut.u_nh.RAM.mem_q[addr];
`define BF_ACL_ROW(T, W) \
    if (tuple == T && way == W) begin \
      if (write) g_card[0].dut.g_acl.u_acl.g_tuple[T].u_tuple.g_way[W].u_ram.mem_q[bucket] = code[ACL_ROW_CODE_W-1:0]; \
      else code = 4096'(g_card[0].dut.g_acl.u_acl.g_tuple[T].u_tuple.g_way[W].u_ram.mem_q[bucket]); \
    end
`define BF_ACL_TUPLE(T) `BF_ACL_ROW(T, 0) `BF_ACL_ROW(T, 1)
`define BF_HOST_WAY(C, TABLE, W) \
    if (write) g_card[C].dut.g_host.u_host.TABLE.g_way[W].u_ram.mem_q[bucket] = code; \
    else code = HOST_CODE_W'(g_card[C].dut.g_host.u_host.TABLE.g_way[W].u_ram.mem_q[bucket]);
`define BF_HOST_CARD(C) \
    C: case ({table_b, way[0]}) \
      2'b00: begin `BF_HOST_WAY(C, u_table_a, 0) end \
      2'b01: begin `BF_HOST_WAY(C, u_table_a, 1) end \
      2'b10: begin `BF_HOST_WAY(C, u_table_b, 0) end \
      default: begin `BF_HOST_WAY(C, u_table_b, 1) end \
    endcase
`define BF_FREE_CARD(C) \
    C: result = g_card[C].dut.u_mem.u_chk.free_map[level][index];

  class tb_backdoor extends bf_backdoor;
    virtual function void node(int card, int level, int addr, bit write, inout bit [NODE_CODE_W-1:0] code);
      case (card)
        `BF_NODE_CARD(0)
`ifndef BF_TB_ONE_CARD
        `BF_NODE_CARD(1)
        `BF_NODE_CARD(2)
        `BF_NODE_CARD(3)
        `BF_NODE_CARD(4)
`endif
        default: ;
      endcase
    endfunction

    virtual function void group(int card, int addr, bit write, inout bit [GROUP_WORD_W-1:0] code);
      case (card)
        `BF_TABLE_CARD(0, u_group_ram)
`ifndef BF_TB_ONE_CARD
        `BF_TABLE_CARD(1, u_group_ram)
        `BF_TABLE_CARD(2, u_group_ram)
        `BF_TABLE_CARD(3, u_group_ram)
        `BF_TABLE_CARD(4, u_group_ram)
`endif
        default: ;
      endcase
    endfunction

    virtual function void nh(int card, int addr, bit write, inout bit [NH_CODE_W-1:0] code);
      case (card)
        `BF_TABLE_CARD(0, u_nh_ram)
`ifndef BF_TB_ONE_CARD
        `BF_TABLE_CARD(1, u_nh_ram)
        `BF_TABLE_CARD(2, u_nh_ram)
        `BF_TABLE_CARD(3, u_nh_ram)
        `BF_TABLE_CARD(4, u_nh_ram)
`endif
        default: ;
      endcase
    endfunction

    virtual function bit is_free(int card, int level, int index);
      bit result;
      result = 1'b0;
`ifndef BF_TB_NO_FREE_MAP
      case (card)
        `BF_FREE_CARD(0)
`ifndef BF_TB_ONE_CARD
        `BF_FREE_CARD(1)
        `BF_FREE_CARD(2)
        `BF_FREE_CARD(3)
        `BF_FREE_CARD(4)
`endif
        default: ;
      endcase
`endif
      return result;
    endfunction

    // acl rows of the supervisor
    virtual function void acl_row(int card, int tuple, int way, int bucket, bit write, inout bit [4095:0] code);
`ifndef BF_MINIMAL
`ifndef BF_NO_ACL
      if (card != 0) return;
      `BF_ACL_TUPLE(0) `BF_ACL_TUPLE(1) `BF_ACL_TUPLE(2) `BF_ACL_TUPLE(3)
      `BF_ACL_TUPLE(4) `BF_ACL_TUPLE(5) `BF_ACL_TUPLE(6) `BF_ACL_TUPLE(7)
      `BF_ACL_TUPLE(8) `BF_ACL_TUPLE(9) `BF_ACL_TUPLE(10) `BF_ACL_TUPLE(11)
      `BF_ACL_TUPLE(12) `BF_ACL_TUPLE(13) `BF_ACL_TUPLE(14) `BF_ACL_TUPLE(15)
`endif
`endif
    endfunction

    virtual function int acl_row_width();
      return ACL_EN ? ACL_ROW_CODE_W : 0;
    endfunction
    virtual function void host(int card, bit table_b, int way, int bucket, bit write,
                               inout bit [HOST_CODE_W-1:0] code);
`ifndef BF_MINIMAL
`ifndef BF_NO_IPV6
      case (card)
        `BF_HOST_CARD(0)
`ifndef BF_TB_ONE_CARD
        `BF_HOST_CARD(1)
        `BF_HOST_CARD(2)
        `BF_HOST_CARD(3)
        `BF_HOST_CARD(4)
`endif
        default: ;
      endcase
`endif
`endif
    endfunction
  endclass
`else
  // backdoor into the RAM macros of the synthesized netlist, card 0 at the reduced size
  // Node and group words lie across 256-bit macros of 64 words, and level 5 across two rows of
  // 256 words. Host rows take four such macros a way. The next hops fill one 2048 x 39 macro.
  class tb_backdoor extends bf_backdoor;
    static function void tile(int key, int addr, bit write, inout bit [255:0] data);
      case (key)
        0: if (write) g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        1: if (write) g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        2: if (write) g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        3: if (write) g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        4: if (write) g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr];
        5: if (write) g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[0].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr];
        100: if (write) g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        101: if (write) g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        102: if (write) g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        103: if (write) g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        104: if (write) g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr];
        105: if (write) g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[1].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr];
        200: if (write) g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        201: if (write) g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        202: if (write) g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        203: if (write) g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        204: if (write) g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr];
        205: if (write) g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[2].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr];
        300: if (write) g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        301: if (write) g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        302: if (write) g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        303: if (write) g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        304: if (write) g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr];
        305: if (write) g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[3].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr];
        400: if (write) g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        401: if (write) g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        402: if (write) g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        403: if (write) g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        404: if (write) g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr];
        405: if (write) g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[4].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr];
        500: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        501: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        502: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        503: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        504: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr];
        505: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr];
        510: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[0].g_m.u_macro .mem_q[addr];
        511: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[1].g_m.u_macro .mem_q[addr];
        512: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[2].g_m.u_macro .mem_q[addr];
        513: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[3].g_m.u_macro .mem_q[addr];
        514: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[4].g_m.u_macro .mem_q[addr];
        515: if (write) g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_mem.g_bank[5].u_ram.g_tiled.g_row[1].g_col[5].g_m.u_macro .mem_q[addr];
        600: if (write) g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        601: if (write) g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        602: if (write) g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        603: if (write) g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        604: if (write) g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[4].g_m.u_macro .mem_q[addr];
        605: if (write) g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\u_nh.u_group_ram.g_tiled.g_row[0].g_col[5].g_m.u_macro .mem_q[addr];
        700: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        701: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        702: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        703: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[0].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        710: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        711: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        712: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        713: if (write) g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_a.g_way[1].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        720: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        721: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        722: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        723: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[0].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        730: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
        731: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[1].g_m.u_macro .mem_q[addr];
        732: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[2].g_m.u_macro .mem_q[addr];
        733: if (write) g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr] = data; else data = g_card[0].dut.\g_host.u_host.u_table_b.g_way[1].u_ram.g_tiled.g_row[0].g_col[3].g_m.u_macro .mem_q[addr];
        default: $fatal(1, "netlist backdoor: no macro %0d", key);
      endcase
    endfunction

    virtual function void node(int card, int level, int addr, bit write, inout bit [NODE_CODE_W-1:0] code);
      bit [6*256-1:0] wide;
      bit [255:0] data;
      int row;
      if (card != 0) $fatal(1, "netlist backdoor: card %0d", card);
      row = (level == 5) ? addr / 256 : 0;
      wide = (6 * 256)'(code);
      for (int c = 0; c < 6; c++) begin
        data = wide[c*256+:256];
        tile(level * 100 + row * 10 + c, addr % ((level == 5) ? 256 : 64), write, data);
        wide[c*256+:256] = data;
      end
      code = wide[NODE_CODE_W-1:0];
    endfunction

    virtual function void group(int card, int addr, bit write, inout bit [GROUP_WORD_W-1:0] code);
      bit [6*256-1:0] wide;
      bit [255:0] data;
      if (card != 0) $fatal(1, "netlist backdoor: card %0d", card);
      wide = (6 * 256)'(code);
      for (int c = 0; c < 6; c++) begin
        data = wide[c*256+:256];
        tile(600 + c, addr, write, data);
        wide[c*256+:256] = data;
      end
      code = wide[GROUP_WORD_W-1:0];
    endfunction

    virtual function void nh(int card, int addr, bit write, inout bit [NH_CODE_W-1:0] code);
      if (card != 0) $fatal(1, "netlist backdoor: card %0d", card);
      if (write) g_card[0].dut.\u_nh.u_nh_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr] = code;
      else code = g_card[0].dut.\u_nh.u_nh_ram.g_tiled.g_row[0].g_col[0].g_m.u_macro .mem_q[addr];
    endfunction

    virtual function void host(int card, bit table_b, int way, int bucket, bit write,
                               inout bit [HOST_CODE_W-1:0] code);
      bit [4*256-1:0] wide;
      bit [255:0] data;
      if (card != 0) $fatal(1, "netlist backdoor: card %0d", card);
      wide = (4 * 256)'(code);
      for (int c = 0; c < 4; c++) begin
        data = wide[c*256+:256];
        tile(700 + 20 * table_b + 10 * way + c, bucket, write, data);
        wide[c*256+:256] = data;
      end
      code = wide[HOST_CODE_W-1:0];
    endfunction

    // the checkers are not bound to a netlist, so no node is known to be free
    virtual function bit is_free(int card, int level, int index);
      return 1'b0;
    endfunction
  endclass
`endif
`endif

  function automatic void add_agent(int index, virtual bf_card_if card_if);
    bf_card_agent agent;
    agent = new(index, card_if);
    agents.push_back(agent);
  endfunction

  initial begin
    longint limit;
    tb_backdoor tables;
    add_agent(0, g_card[0].cif);
`ifndef BF_TB_ONE_CARD
    add_agent(1, g_card[1].cif);
    add_agent(2, g_card[2].cif);
    add_agent(3, g_card[3].cif);
    add_agent(4, g_card[4].cif);
`endif
    fabric = new();
    foreach (agents[c]) begin
      agents[c].drive_idle();
      agents[c].vif.rst_n = 1'b1;
      fabric.cards.push_back(agents[c]);
    end

    #1;
    foreach (agents[c]) agents[c].vif.rst_n = 1'b0;
    tables = new();
    tests = new(agents, fabric, tables, "lookup_random");
    if (!$value$plusargs("test=%s", tests.test_name)) tests.test_name = "lookup_random";
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3_000_000;
    tests.run(limit);
  end

endmodule
