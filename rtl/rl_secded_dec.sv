// SECDED decoder

module rl_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = rl_secded_pkg::secded_check_width(DataWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic [ DataWidth-1:0] data_o,
    output logic                  single_error_o,
    output logic                  double_error_o
);

  localparam rl_secded_pkg::column_matrix_t Columns = rl_secded_pkg::secded_columns(DataWidth);

  logic [CheckWidth-1:0] expected_check;
  logic [CheckWidth-1:0] syndrome;
  logic [ DataWidth-1:0] flip;
  logic                  check_bit_error;

  // Recompute the check bits
  rl_secded_enc #(
      .DataWidth(DataWidth)
  ) u_encode (
      .data_i (data_i),
      .check_o(expected_check)
  );

  assign syndrome = expected_check ^ check_i;

  // Match the syndrome against every data column
  for (genvar data_index = 0; data_index < DataWidth; data_index++) begin : g_match
    localparam logic [CheckWidth-1:0] Column = CheckWidth'(Columns[data_index]);

    assign flip[data_index] = (syndrome == Column);
  end

  // A syndrome of weight one is an error in a check bit
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign data_o = data_i ^ flip;
  assign single_error_o = (flip != '0) || check_bit_error;

  // Any other nonzero syndrome is uncorrectable. Every double error lands here, and so does an
  // odd-weight syndrome that matches no column, which only three or more flips can give.
  assign double_error_o = (syndrome != '0) && !single_error_o;

endmodule
