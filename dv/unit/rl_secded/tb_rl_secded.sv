// SECDED testbench

module tb_rl_secded;

  localparam int unsigned Widths = 8;

  logic [Widths-1:0] done;

  // Check widths of the (72,64) word, tags, filter entries and edge cases
  secded_checker #(
      .DataWidth(64),
      .ExpectedCheckWidth(8),
      .Words(24),
      .Seed(11)
  ) u_width_64 (
      .done_o(done[0])
  );

  secded_checker #(
      .DataWidth(40),
      .ExpectedCheckWidth(7),
      .Words(8),
      .Seed(12)
  ) u_width_40 (
      .done_o(done[1])
  );

  secded_checker #(
      .DataWidth(72),
      .ExpectedCheckWidth(8),
      .Words(8),
      .Seed(13)
  ) u_width_72 (
      .done_o(done[2])
  );

  secded_checker #(
      .DataWidth(32),
      .ExpectedCheckWidth(7),
      .Words(8),
      .Seed(14)
  ) u_width_32 (
      .done_o(done[3])
  );

  secded_checker #(
      .DataWidth(26),
      .ExpectedCheckWidth(6),
      .Words(8),
      .Seed(15)
  ) u_width_26 (
      .done_o(done[4])
  );

  secded_checker #(
      .DataWidth(11),
      .ExpectedCheckWidth(5),
      .Words(8),
      .Seed(16)
  ) u_width_11 (
      .done_o(done[5])
  );

  secded_checker #(
      .DataWidth(8),
      .ExpectedCheckWidth(5),
      .Words(8),
      .Seed(17)
  ) u_width_8 (
      .done_o(done[6])
  );

  secded_checker #(
      .DataWidth(128),
      .ExpectedCheckWidth(9),
      .Words(2),
      .Seed(18)
  ) u_width_128 (
      .done_o(done[7])
  );

  // Stop a hung run
  initial begin
    #50ms;
    $fatal(1, "watchdog expired with done=%b", done);
  end

  initial begin
    $display("secded: checking %0d data widths", Widths);
    wait (&done);
    $display("PASS");
    $finish;
  end

endmodule
