// Home engine testbench, two migration pushes of one line

module tb_home_push_twice;

  tb_home #(
      .PushTwice(1'b1)
  ) u_tb_home ();

endmodule
