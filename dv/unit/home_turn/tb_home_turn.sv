// Home engine testbench, held pass and its round-robin turn

module tb_home_turn;

  tb_home #(
      .TurnOnly(1'b1)
  ) u_tb_home ();

endmodule
