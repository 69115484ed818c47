module bf_mem_array
  import bf_mem_array_pkg::*;
#(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256,
    localparam int GROUPS = array_groups(WIDTH, DEPTH),
    localparam int ROW_GROUPS = row_groups(WIDTH, DEPTH),
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [GROUPS-1:0]                   enable,
    input  logic [GROUPS-1:0]                   write,
    input  logic [GROUPS-1:0][ADDR_W-1:0]       addr,
    input  logic [ROW_GROUPS-1:0][WIDTH-1:0]    wdata,
    output logic [WIDTH-1:0]                    rdata
);

  /* verilator lint_off UNUSEDPARAM */
  localparam bit FLOPS = array_flops(WIDTH, DEPTH);
  /* verilator lint_on UNUSEDPARAM */
  localparam int KIND = array_kind(WIDTH, DEPTH);
  localparam int MACRO_WIDTH = macro_width(WIDTH, DEPTH);
  localparam int MACRO_DEPTH = macro_depth(WIDTH, DEPTH);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = array_columns(WIDTH, DEPTH);
  localparam int ROWS = array_rows(WIDTH, DEPTH);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int GROUP_ROWS = group_rows(WIDTH, DEPTH);
  localparam int GROUP_COLUMNS = group_columns(WIDTH, DEPTH);
  localparam int COLUMN_GROUPS = column_groups(WIDTH, DEPTH);

`ifdef SYNTHESIS
  localparam bit TILED = !FLOPS;
`elsif BF_RAM_MACRO_SIM
  localparam bit TILED = !FLOPS;
`else
  localparam bit TILED = 1'b0;
`endif

`ifndef SYNTHESIS
  // backdoor array, also declared when the tiling is simulated
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem_q [DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  // The copies are loaded alike, so every group must see the access of group 0 once reset has
  // set them. Only this check reads the reset.
  always_ff @(posedge clk) begin
    for (int g = 1; g < GROUPS && rst_n; g++) begin
      if (enable[g] !== enable[0] || (enable[0] && (write[g] !== write[0] || addr[g] !== addr[0]))) begin
        $error("bf_mem_array: group %0d access differs from group 0", g);
      end
    end
    for (int g = 1; g < ROW_GROUPS && rst_n; g++) begin
      if (enable[0] && write[0] && wdata[g] !== wdata[0]) begin
        $error("bf_mem_array: write data of row group %0d differs from row group 0", g);
      end
    end
  end
`endif

  if (!TILED) begin : g_array
`ifdef SYNTHESIS
    logic [WIDTH-1:0] mem_q [DEPTH];
`endif
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (enable[0] && write[0]) begin
        mem_q[addr[0]] <= wdata[0];
      end
      if (enable[0] && !write[0]) begin
        rdata_q <= mem_q[addr[0]];
      end
    end

    assign rdata = rdata_q;
  end else begin : g_tiled
    logic [ROW_W-1:0] row_q;
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_rdata;
    logic [2**ROW_W-1:0][COLUMNS*MACRO_WIDTH-1:0] row_padded;

    // read row, held until the next read
    always_ff @(posedge clk) begin
      if (enable[0] && !write[0]) begin
        row_q <= (ROWS > 1) ? ROW_W'(addr[0] >> MACRO_ADDR_W) : '0;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int ROW_GROUP = r / GROUP_ROWS;
      logic [ROW_GROUPS-1:0][COLUMNS*MACRO_WIDTH-1:0] wdata_wide;

      for (genvar w = 0; w < ROW_GROUPS; w++) begin : g_wide
        assign wdata_wide[w] = (COLUMNS * MACRO_WIDTH)'(wdata[w]);
      end

      for (genvar c = 0; c < COLUMNS; c++) begin : g_col
        localparam int GROUP = ROW_GROUP * COLUMN_GROUPS + c / GROUP_COLUMNS;
        logic ce;
        logic [MACRO_ADDR_W-1:0] macro_addr;
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;

        if (ROWS > 1) begin : g_row_sel
          assign ce = enable[GROUP] && ROW_W'(addr[GROUP] >> MACRO_ADDR_W) == ROW_W'(r);
        end else begin : g_one_row
          assign ce = enable[GROUP];
        end
        assign macro_addr = MACRO_ADDR_W'(addr[GROUP]);
        assign wd = wdata_wide[ROW_GROUP][c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (KIND == KIND_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(write[GROUP]),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (KIND == KIND_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(write[GROUP]),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (KIND == KIND_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(write[GROUP]),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (KIND == KIND_256X32) begin : g_m
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(write[GROUP]),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else begin : g_m
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(write[GROUP]),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
      end
    end

    // rows past the last one repeat it, so the select is defined for every row_q
    for (genvar r = 0; r < 2**ROW_W; r++) begin : g_pad
      assign row_padded[r] = row_rdata[(r < ROWS) ? r : ROWS - 1];
    end

    assign rdata = row_padded[row_q][WIDTH-1:0];
  end

endmodule
