// Register file testbench

module tb_regs;
  import rl_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic small_done;
  logic large_done;

  regs_bench #(
      .Cfg (RlCfgSmall),
      .Name("small")
  ) u_small (
      .clk_i (clk),
      .done_o(small_done)
  );

  regs_bench #(
      .Cfg (RlCfgLarge),
      .Name("large")
  ) u_large (
      .clk_i (clk),
      .done_o(large_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // Wait for both builds and judge them
  initial begin
    wait (small_done === 1'b1 && large_done === 1'b1);
    if (u_small.errors + u_large.errors != 0) begin
      $fatal(1, "regs: %0d errors", u_small.errors + u_large.errors);
    end
    $display("PASS tb_regs, both builds");
    $finish;
  end

endmodule
