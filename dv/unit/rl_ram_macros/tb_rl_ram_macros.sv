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

  // Flip a word's bits in a tile past the first row and column, then read it back twice
  task automatic check_flip();
    logic [39:0] sp_before;
    logic [39:0] sp_after;
    logic [99:0] dual_before;
    logic [99:0] dual_after;
    logic [39:0] sp_mask;
    logic [99:0] dual_mask;
    int errors;

    errors = 0;
    sp_mask = 40'h80_0000_0001;
    u_sp_suite.u_600x40.u_ram.g_macros.u_tiles.peek(10'd300, sp_before);
    u_sp_suite.u_600x40.u_ram.g_macros.u_tiles.flip_bits(10'd300, sp_mask);
    u_sp_suite.u_600x40.u_ram.g_macros.u_tiles.peek(10'd300, sp_after);
    if ($isunknown(sp_before) || sp_after !== (sp_before ^ sp_mask)) begin
      $error("one-port flip: %h became %h", sp_before, sp_after);
      errors++;
    end

    dual_mask = 100'h8_0000_0000_0000_0001_0000_0001;
    u_1r1w_suite.u_256x100.u_ram.g_macros.u_tiles.peek(8'd200, dual_before);
    u_1r1w_suite.u_256x100.u_ram.g_macros.u_tiles.flip_bits(8'd200, dual_mask);
    u_1r1w_suite.u_256x100.u_ram.g_macros.u_tiles.peek(8'd200, dual_after);
    if ($isunknown(dual_before) || dual_after !== (dual_before ^ dual_mask)) begin
      $error("register-file flip: %h became %h", dual_before, dual_after);
      errors++;
    end
    $display("ram_macros: bit flips through the wrappers, %0d errors", errors);
  endtask

  initial begin
    $display("ram_macros: checking both wrappers on macro models");
    wait (sp_done && dual_done);
    check_flip();
    $display("PASS");
    $finish;
  end

endmodule
