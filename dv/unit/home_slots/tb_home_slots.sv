// Home engine testbench, slots between grants of one kind

module tb_home_slots;

  tb_home #(
      .SlotsOnly(1'b1)
  ) u_tb_home ();

endmodule
