package bf_mem_array_pkg;
  import bf_pkg::*;

  // Every group of macros takes its own copy of the address, strobes and write data, so no
  // register bit drives more than GROUP_MACROS macro pins.
  localparam int GROUP_MACROS = 32;

  localparam int KIND_64X256 = 0;
  localparam int KIND_256X256 = 1;
  localparam int KIND_128X64 = 2;
  localparam int KIND_256X32 = 3;
  localparam int KIND_2048X39 = 4;

  // macro choice, as in bf_ram_sp
  function automatic int array_kind(input int width, input int depth);
    if (width > 64) begin
      return (depth <= 64) ? KIND_64X256 : (depth >= 2048) ? KIND_2048X39 : KIND_256X256;
    end
    if (width <= 39 && depth > 256) begin
      return KIND_2048X39;
    end
    return (depth <= 128) ? KIND_128X64 : KIND_256X32;
  endfunction

  function automatic int macro_depth(input int width, input int depth);
    case (array_kind(width, depth))
      KIND_64X256: return 64;
      KIND_128X64: return 128;
      KIND_2048X39: return 2048;
      default: return 256;
    endcase
  endfunction

  function automatic int macro_width(input int width, input int depth);
    case (array_kind(width, depth))
      KIND_128X64: return 64;
      KIND_256X32: return 32;
      KIND_2048X39: return 39;
      default: return 256;
    endcase
  endfunction

  function automatic bit array_flops(input int width, input int depth);
    return width * depth <= 4096;
  endfunction

  function automatic int array_columns(input int width, input int depth);
    return (width + macro_width(width, depth) - 1) / macro_width(width, depth);
  endfunction

  function automatic int array_rows(input int width, input int depth);
    return (depth + macro_depth(width, depth) - 1) / macro_depth(width, depth);
  endfunction

  // groups of whole rows and columns, rows first, because a column of rows shares its write data
  function automatic int row_groups(input int width, input int depth);
    if (array_flops(width, depth)) begin
      return 1;
    end
    return (array_rows(width, depth) + GROUP_MACROS - 1) / GROUP_MACROS;
  endfunction

  function automatic int group_rows(input int width, input int depth);
    return (array_rows(width, depth) + row_groups(width, depth) - 1) / row_groups(width, depth);
  endfunction

  function automatic int group_columns(input int width, input int depth);
    int columns;
    columns = GROUP_MACROS / group_rows(width, depth);
    return (columns < 1) ? 1 : columns;
  endfunction

  function automatic int column_groups(input int width, input int depth);
    if (array_flops(width, depth)) begin
      return 1;
    end
    return (array_columns(width, depth) + group_columns(width, depth) - 1) / group_columns(width, depth);
  endfunction

  function automatic int array_groups(input int width, input int depth);
    return row_groups(width, depth) * column_groups(width, depth);
  endfunction

  // node banks of the tree, and the most groups of any bank
  function automatic int bank_groups(input int level);
    return array_groups(NODE_CODE_W, level_nodes(level));
  endfunction

  function automatic int most_bank_groups();
    int most;
    most = 1;
    for (int level = 0; level < LEVELS; level++) begin
      most = (bank_groups(level) > most) ? bank_groups(level) : most;
    end
    return most;
  endfunction

  /* verilator lint_off UNUSEDPARAM */
  localparam int BANK_COPIES = most_bank_groups();
  /* verilator lint_on UNUSEDPARAM */

endpackage
