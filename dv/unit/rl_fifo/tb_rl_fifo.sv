// FIFO testbench

module tb_rl_fifo;

  localparam int unsigned Checkers = 4;
  localparam int unsigned WatchdogCycles = 20000;

  logic                clk;
  logic [Checkers-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  fifo_checker #(
      .Depth(1),
      .Seed (21)
  ) u_depth_1 (
      .clk_i (clk),
      .done_o(done[0])
  );

  fifo_checker #(
      .Depth(3),
      .Seed (22)
  ) u_depth_3 (
      .clk_i (clk),
      .done_o(done[1])
  );

  fifo_checker #(
      .Depth(8),
      .Seed (23)
  ) u_depth_8 (
      .clk_i (clk),
      .done_o(done[2])
  );

  fifo_checker #(
      .Depth(16),
      .Seed (24)
  ) u_depth_16 (
      .clk_i (clk),
      .done_o(done[3])
  );

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles with done=%b", WatchdogCycles, done);
  end

  initial begin
    $display("fifo: checking %0d depths", Checkers);
    wait (&done);
    $display("PASS");
    $finish;
  end

endmodule
