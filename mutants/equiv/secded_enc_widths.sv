module secded_enc_widths (
  input  logic [63:0] data_64,
  input  logic [31:0] data_32,
  input  logic [15:0] data_16,
  input  logic [7:0] data_8,
  output logic [71:0] code_64,
  output logic [38:0] code_32,
  output logic [21:0] code_16,
  output logic [12:0] code_8
);

  bf_secded_enc #(
    .DATA_W(64)
  ) u_enc_64 (
    .data(data_64),
    .code(code_64)
  );

  bf_secded_enc #(
    .DATA_W(32)
  ) u_enc_32 (
    .data(data_32),
    .code(code_32)
  );

  bf_secded_enc #(
    .DATA_W(16)
  ) u_enc_16 (
    .data(data_16),
    .code(code_16)
  );

  bf_secded_enc #(
    .DATA_W(8)
  ) u_enc_8 (
    .data(data_8),
    .code(code_8)
  );

endmodule
