// 1R1W RAM testbench

module tb_rl_ram_1r1w;

  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ram_1r1w_suite u_suite (
      .clk_i (clk),
      .done_o(done)
  );

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    $display("ram_1r1w: checking six sizes");
    wait (done);
    $display("PASS");
    $finish;
  end

endmodule
