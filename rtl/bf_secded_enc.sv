module bf_secded_enc #(
  parameter int DATA_W = 64,
  localparam int CHECK_W = (DATA_W > 120) ? 8 : (DATA_W > 57) ? 7 : (DATA_W > 26) ? 6 : (DATA_W > 11) ? 5 : 4,
  localparam int CODE_W = DATA_W + CHECK_W + 1
) (
  input  logic [DATA_W-1:0] data,
  output logic [CODE_W-1:0] code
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

  logic [CODE_W-1:1] hamming;

  // data bits
  for (genvar i = 0; i < DATA_W; i++) begin : g_data
    assign hamming[data_position(i)] = data[i];
  end

  // check bits
  for (genvar j = 0; j < CHECK_W; j++) begin : g_check
    logic parity;
    always_comb begin
      parity = 1'b0;
      for (int i = 0; i < DATA_W; i++) begin
        if (((data_position(i) >> j) & 1) == 1) begin
          parity ^= data[i];
        end
      end
    end
    assign hamming[1<<j] = parity;
  end

  // overall parity in bit 0
  assign code = {hamming, ^hamming};

endmodule
