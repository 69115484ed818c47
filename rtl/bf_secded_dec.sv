module bf_secded_dec #(
  parameter int DATA_W = 64,
  localparam int CHECK_W = (DATA_W > 120) ? 8 : (DATA_W > 57) ? 7 : (DATA_W > 26) ? 6 : (DATA_W > 11) ? 5 : 4,
  localparam int CODE_W = DATA_W + CHECK_W + 1
) (
  input  logic [CODE_W-1:0] code,
  output logic [DATA_W-1:0] data,
  output logic              corrected,
  output logic              uncorrectable
);

  // hamming position of data bit i: step over every power of two at or below it
  function automatic int data_position(input int index);
    int position;
    position = index + 1;
    for (int j = 0; j < 8; j++) begin
      if ((1 << j) <= position) begin
        position++;
      end
    end
    return position;
  endfunction

  logic [CHECK_W-1:0] syndrome;
  logic overall;
  logic in_range;

  // syndrome and overall parity
  for (genvar j = 0; j < CHECK_W; j++) begin : g_syndrome
    logic parity;
    always_comb begin
      parity = 1'b0;
      for (int p = 1; p < CODE_W; p++) begin
        if (((p >> j) & 1) == 1) begin
          parity ^= code[p];
        end
      end
    end
    assign syndrome[j] = parity;
  end

  assign overall = ^code;
  assign in_range = syndrome <= CHECK_W'(CODE_W - 1);

  // syndrome predecoded in two parts
  // Each data bit then takes one line of each part, so no syndrome bit drives every data bit.
  localparam int LOW_W = 4;
  localparam int HIGH_W = CHECK_W - LOW_W;
  localparam int HIGH_LINES = 1 << HIGH_W;

  logic [(1<<LOW_W)-1:0] low_hit;
  logic [HIGH_LINES-1:0] high_hit;

  for (genvar v = 0; v < (1 << LOW_W); v++) begin : g_low
    assign low_hit[v] = syndrome[LOW_W-1:0] == LOW_W'(v);
  end

  if (HIGH_W > 0) begin : g_high
    for (genvar v = 0; v < HIGH_LINES; v++) begin : g_line
      assign high_hit[v] = syndrome[CHECK_W-1:LOW_W] == HIGH_W'(v);
    end
  end else begin : g_no_high
    assign high_hit = 1'b1;
  end

  // correct the data bit the syndrome points at
  // The overall parity is left out here to keep it off the data path. A syndrome with even
  // overall parity is a double error and is flagged uncorrectable, so its data does not matter.
  for (genvar i = 0; i < DATA_W; i++) begin : g_data
    localparam int POSITION = data_position(i);
    assign data[i] = code[POSITION] ^ (high_hit[POSITION>>LOW_W] & low_hit[POSITION%(1<<LOW_W)]);
  end

  assign corrected = overall && in_range;
  assign uncorrectable = overall ? !in_range : (syndrome != '0);

endmodule
