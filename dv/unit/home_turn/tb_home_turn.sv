// Home engine testbench, pass held by its own domain

module tb_home_turn;

  tb_home #(
      .TurnOnly(1'b1)
  ) u_tb_home ();

endmodule
