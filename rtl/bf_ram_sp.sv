module bf_ram_sp #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     enable,
  input  logic                     write,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [WIDTH-1:0]         wdata,
  output logic [WIDTH-1:0]         rdata
);

  /* verilator lint_off UNUSEDPARAM */
  localparam bit FLOPS = WIDTH * DEPTH <= 4096;
  /* verilator lint_on UNUSEDPARAM */

  // macro choice
  // Words over 64 bits tile 256-bit macros 64 or 256 deep, and from 2,048 words the 2048x39 one,
  // which keeps the row select short. Narrow tables take 2048x39 when deep, else 128x64 or 256x32.
  localparam int KIND_64X256 = 0;
  localparam int KIND_256X256 = 1;
  localparam int KIND_128X64 = 2;
  localparam int KIND_256X32 = 3;
  localparam int KIND_2048X39 = 4;
  localparam int KIND = (WIDTH > 64) ? ((DEPTH <= 64) ? KIND_64X256 :
                                        (DEPTH >= 2048) ? KIND_2048X39 : KIND_256X256) :
                        (WIDTH <= 39 && DEPTH > 256) ? KIND_2048X39 :
                        (DEPTH <= 128) ? KIND_128X64 : KIND_256X32;

  localparam int MACRO_DEPTH = (KIND == KIND_64X256) ? 64 :
                               (KIND == KIND_128X64) ? 128 :
                               (KIND == KIND_2048X39) ? 2048 : 256;
  localparam int MACRO_WIDTH = (KIND == KIND_128X64) ? 64 :
                               (KIND == KIND_256X32) ? 32 :
                               (KIND == KIND_2048X39) ? 39 : 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Synthesis always maps large arrays to macros. Simulation runs the same tiling on the
  // behavioural macro models only when BF_RAM_MACRO_SIM is defined.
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
`endif

  if (!TILED) begin : g_array
`ifdef SYNTHESIS
    logic [WIDTH-1:0] mem_q [DEPTH];
`endif
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (enable && write) begin
        mem_q[addr] <= wdata;
      end
      if (enable && !write) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end else begin : g_tiled
    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_rdata;
    logic [2**ROW_W-1:0][COLUMNS*MACRO_WIDTH-1:0] row_padded;

    assign wdata_wide = (COLUMNS * MACRO_WIDTH)'(wdata);
    assign macro_addr = MACRO_ADDR_W'(addr);
    if (ROWS > 1) begin : g_row_sel
      assign row = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // read row, held until the next read
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;
      assign ce = enable && (row == ROW_W'(r));

      // every column of the row is written, so writes are whole words
      for (genvar c = 0; c < COLUMNS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;
        assign wd = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (KIND == KIND_64X256) begin : g_m
          fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
          );
        end else if (KIND == KIND_256X256) begin : g_m
          fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
          );
        end else if (KIND == KIND_128X64) begin : g_m
          fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
          );
        end else if (KIND == KIND_256X32) begin : g_m
          fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
          );
        end else begin : g_m
          fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wd),
            .rd_out(rd)
          );
        end
      end
    end

    // Rows past the last one repeat it, so the select is defined for every row_q and a single
    // row needs no gate after the macro outputs.
    for (genvar r = 0; r < 2**ROW_W; r++) begin : g_pad
      assign row_padded[r] = row_rdata[(r < ROWS) ? r : ROWS - 1];
    end

    // The row select adds a mux after the macro outputs in deep tables. At the reduced
    // sizes it is 2:1 at most.
    assign rdata = row_padded[row_q][WIDTH-1:0];
  end

endmodule
