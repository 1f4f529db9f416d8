// SECDED encoder

module rl_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = rl_secded_pkg::secded_check_width(DataWidth)
) (
    input  logic [ DataWidth-1:0] data_i,
    output logic [CheckWidth-1:0] check_o
);

  localparam rl_secded_pkg::column_matrix_t Columns = rl_secded_pkg::secded_columns(DataWidth);

  logic [CheckWidth-1:0][DataWidth-1:0] terms;

  // Gather the data bits of each check bit
  for (genvar data_index = 0; data_index < DataWidth; data_index++) begin : g_column
    localparam logic [CheckWidth-1:0] Column = CheckWidth'(Columns[data_index]);

    for (genvar check_index = 0; check_index < CheckWidth; check_index++) begin : g_term
      assign terms[check_index][data_index] = Column[check_index] & data_i[data_index];
    end
  end

  // Refuse widths past the matrix size
  if (DataWidth > rl_secded_pkg::MaxDataWidth) begin : g_width_check
    $error("SECDED data width %0d is over %0d", DataWidth, rl_secded_pkg::MaxDataWidth);
  end

  // Reduce each row
  for (genvar check_index = 0; check_index < CheckWidth; check_index++) begin : g_check
    assign check_o[check_index] = ^terms[check_index];
  end

endmodule
