module bf_crc32
  import bf_pkg::*;
(
    input logic [31:0] crc,
    input logic [FRAME_W-1:0] data,
    output logic [31:0] crc_next
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam int INPUTS = 32 + FRAME_W;

  // The update is linear, so each output bit is the parity of a fixed set of state and data bits.
  // The loops below run only while the matrix constant is elaborated.
  function automatic logic [31:0][INPUTS-1:0] update_matrix();
    logic [31:0][INPUTS-1:0] matrix;
    logic [INPUTS-1:0] unit;
    logic [31:0] state;
    logic feedback;
    matrix = '0;
    for (int column = 0; column < INPUTS; column++) begin
      unit = '0;
      unit[column] = 1'b1;
      state = unit[31:0];
      for (int position = 0; position < FRAME_W; position++) begin
        feedback = state[0] ^ unit[32+position];
        state = state >> 1;
        if (feedback) state = state ^ POLY;
      end
      for (int row = 0; row < 32; row++) matrix[row][column] = state[row];
    end
    return matrix;
  endfunction

  localparam logic [31:0][INPUTS-1:0] MATRIX = update_matrix();

  always_comb begin
    for (int row = 0; row < 32; row++) crc_next[row] = ^(MATRIX[row] &{data, crc});
  end

endmodule
