// RAM wrappers on macro models

module tb_rl_ram_macros;

  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic sp_done;
  logic dual_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ram_sp_suite u_sp_suite (
      .clk_i (clk),
      .done_o(sp_done)
  );

  ram_1r1w_suite u_1r1w_suite (
      .clk_i (clk),
      .done_o(dual_done)
  );

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    $display("ram_macros: checking both wrappers on macro models");
    wait (sp_done && dual_done);
    $display("PASS");
    $finish;
  end

endmodule
