module bf_build_tree_fresh
  import bf_pkg::*;
#(
  parameter int LEVEL = 1
) (
  input  logic clk,
  input  logic rst_n,
  input  logic batch_begin,
  input  logic lookup,
  input  logic [PTR_W-1:0] lookup_index,
  output logic fresh,
  input  logic set,
  input  logic [PTR_W-1:0] set_index,
  input  logic clear,
  input  logic [PTR_W-1:0] clear_index
);

  localparam int NODES = level_nodes(LEVEL);
  localparam int WORD_W = 32;
  localparam int BIT_W = 5;
  localparam int WORDS_USED = (NODES + WORD_W - 1) / WORD_W;
  localparam int WORDS = (WORDS_USED < 2) ? 2 : WORDS_USED;
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int SET_QUEUE_DEPTH = 8;

  typedef enum logic [1:0] {
    S_IDLE,
    S_MODIFY,
    S_WRITE
  } set_state_e;

  function automatic logic [WORD_ADDR_W-1:0] word_of(input logic [PTR_W-1:0] index);
    return WORD_ADDR_W'(index >> BIT_W);
  endfunction

  set_state_e state_q;
  logic lookup_q;
  logic [BIT_W-1:0] lookup_bit_q;
  logic fresh_q;
  logic [WORD_ADDR_W-1:0] set_addr_q;
  logic [WORD_W-1:0] set_mask_q;
  logic [WORD_W-1:0] set_word_q;

  // allocations wait here for the port
  logic queue_pop;
  logic queue_full;
  logic queue_empty;
  logic [PTR_W-1:0] queue_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SET_QUEUE_DEPTH):0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bf_fifo #(
    .WIDTH(PTR_W),
    .DEPTH(SET_QUEUE_DEPTH)
  ) u_sets (
    .clk(clk),
    .rst_n(rst_n),
    .push(set),
    .push_data(set_index),
    .full(queue_full),
    .pop(queue_pop),
    .pop_data(queue_head),
    .empty(queue_empty),
    .count(queue_count)
  );

  // port use, probe lookups first
  // A set is a read and a write of its word. Retirement clears whole words, because every bit
  // still set then belongs to the batch being retired.
  logic port_free;
  logic set_read;
  logic set_write;
  logic [WORD_W-1:0] set_data;
  logic ram_enable;
  logic ram_write;
  logic [WORD_ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  assign port_free = !lookup && !clear;
  assign set_read = (state_q == S_IDLE) && !queue_empty && port_free;
  assign set_write = (state_q != S_IDLE) && port_free;
  assign set_data = (state_q == S_MODIFY) ? (ram_rdata | set_mask_q) : set_word_q;
  assign queue_pop = set_read;

  always_comb begin
    ram_enable = lookup || clear || set_read || set_write;
    ram_write = !lookup && (clear || set_write);
    ram_addr = set_addr_q;
    ram_wdata = set_data;
    if (set_read) ram_addr = word_of(queue_head);
    if (clear) begin
      ram_addr = word_of(clear_index);
      ram_wdata = '0;
    end
    if (lookup) ram_addr = word_of(lookup_index);
  end

  bf_ram_sp #(
    .WIDTH(WORD_W),
    .DEPTH(WORDS)
  ) u_ram (
    .clk(clk),
    .enable(ram_enable),
    .write(ram_write),
    .addr(ram_addr),
    .wdata(ram_wdata),
    .rdata(ram_rdata)
  );

  // set sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else begin
      case (state_q)
        S_IDLE: if (set_read) state_q <= S_MODIFY;
        S_MODIFY: state_q <= set_write ? S_IDLE : S_WRITE;
        S_WRITE: if (set_write) state_q <= S_IDLE;
        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (set_read) begin
      set_addr_q <= word_of(queue_head);
      set_mask_q <= WORD_W'(1) << queue_head[BIT_W-1:0];
    end
    if (state_q == S_MODIFY) set_word_q <= ram_rdata | set_mask_q;
  end

  // lookup answer, two cycles after the return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      lookup_q <= lookup;
      if (batch_begin) fresh_q <= 1'b0;
      else if (lookup_q) fresh_q <= ram_rdata[lookup_bit_q];
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) lookup_bit_q <= lookup_index[BIT_W-1:0];
  end

  assign fresh = fresh_q;

endmodule
