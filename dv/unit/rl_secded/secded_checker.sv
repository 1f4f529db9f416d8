// SECDED checker for one data width

module secded_checker #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned ExpectedCheckWidth = 8,
    parameter int unsigned Words = 8,
    parameter int unsigned Seed = 1
) (
    output logic done_o
);

  localparam int unsigned CheckWidth = rl_secded_pkg::secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CheckWidth-1:0] check_t;
  typedef logic [CodeWidth-1:0] code_t;

  data_t  encode_data;
  check_t encode_check;
  data_t  decode_data_in;
  check_t decode_check_in;
  data_t  decode_data_out;
  logic   single_error;
  logic   double_error;

  rl_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (encode_data),
      .check_o(encode_check)
  );

  rl_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .data_i        (decode_data_in),
      .check_i       (decode_check_in),
      .data_o        (decode_data_out),
      .single_error_o(single_error),
      .double_error_o(double_error)
  );

  // Draw a random data word
  function automatic data_t random_data();
    data_t value;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      value[bit_index] = 1'($urandom());
    end
    return value;
  endfunction

  // Encode a word through the design
  task automatic encode(input data_t data, output check_t check);
    encode_data = data;
    #1;
    check = encode_check;
  endtask

  // Decode a codeword and compare with the expected outcome
  task automatic decode_and_check(input code_t code, input data_t original,
                                  input int unsigned flips, input string what);
    logic expect_single;
    logic expect_double;
    {decode_check_in, decode_data_in} = code;
    #1;
    expect_single = (flips == 1);
    expect_double = (flips == 2);
    if (single_error !== expect_single || double_error !== expect_double) begin
      $fatal(1, "width %0d %s: flags single=%b double=%b, expected %b %b", DataWidth, what,
             single_error, double_error, expect_single, expect_double);
    end
    if (flips < 2 && decode_data_out !== original) begin
      $fatal(1, "width %0d %s: data %h, expected %h", DataWidth, what, decode_data_out, original);
    end
  endtask

  initial begin
    check_t columns[DataWidth];
    data_t data;
    check_t check;
    code_t code;
    int unsigned checked;

    done_o  = 1'b0;
    checked = 0;
    void'($urandom(Seed));

    // Compare the check width with the known Hsiao width
    if (CheckWidth != ExpectedCheckWidth) begin
      $fatal(1, "width %0d: %0d check bits, expected %0d", DataWidth, CheckWidth,
             ExpectedCheckWidth);
    end

    // Read each column back by encoding a unit vector
    for (int unsigned data_index = 0; data_index < DataWidth; data_index++) begin
      encode(data_t'(1) << data_index, columns[data_index]);
      if ($countones(columns[data_index]) < 3 || $countones(columns[data_index]) % 2 != 1) begin
        $fatal(1, "width %0d: column %0d is %b, not odd weight of three or more", DataWidth,
               data_index, columns[data_index]);
      end
      for (int unsigned other = 0; other < data_index; other++) begin
        if (columns[other] == columns[data_index]) begin
          $fatal(1, "width %0d: columns %0d and %0d are equal", DataWidth, other, data_index);
        end
      end
    end

    for (int unsigned word = 0; word < Words; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      encode(data, check);

      // Check linearity against the unit-vector columns
      begin
        check_t sum;
        sum = '0;
        for (int unsigned data_index = 0; data_index < DataWidth; data_index++) begin
          if (data[data_index]) sum ^= columns[data_index];
        end
        if (sum !== check) begin
          $fatal(1, "width %0d: check %b for %h, columns give %b", DataWidth, check, data, sum);
        end
      end

      code = {check, data};
      decode_and_check(code, data, 0, "clean word");
      checked++;

      // Flip every single bit
      for (int unsigned first = 0; first < CodeWidth; first++) begin
        decode_and_check(code ^ (code_t'(1) << first), data, 1, $sformatf("flip %0d", first));
        checked++;
      end

      // Flip every pair of bits
      for (int unsigned first = 0; first < CodeWidth; first++) begin
        for (int unsigned second = first + 1; second < CodeWidth; second++) begin
          decode_and_check(code ^ (code_t'(1) << first) ^ (code_t'(1) << second), data, 2,
                           $sformatf("flips %0d and %0d", first, second));
          checked++;
        end
      end
    end

    $display("secded width %0d: %0d check bits, %0d codewords checked", DataWidth, CheckWidth,
             checked);
    done_o = 1'b1;
  end

endmodule
