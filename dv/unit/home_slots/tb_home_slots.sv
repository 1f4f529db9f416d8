// Home engine testbench, held passes beside back-invalidation passes

module tb_home_slots;

  tb_home #(
      .SlotsOnly(1'b1)
  ) u_tb_home ();

endmodule
