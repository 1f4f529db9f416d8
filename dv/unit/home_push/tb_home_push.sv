// Home engine testbench, migration pushes around the order check

module tb_home_push;

  tb_home #(
      .PushOnly(1'b1)
  ) u_tb_home ();

endmodule
