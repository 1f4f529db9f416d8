// Credit receiver testbench

module tb_rl_credit_rx;

  localparam int unsigned Credits = 5;
  localparam int unsigned Cycles = 5000;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  logic ready;
  logic free;
  logic credit;

  rl_credit_rx #(
      .Credits(Credits)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ready_i (ready),
      .free_i  (free),
      .credit_o(credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // Watch credit_o in reset
  always @(posedge clk) begin
    if (!rst_n && credit !== 1'b0) $fatal(1, "credit while in reset");
  end

  // Bring the receiver up, check the start-up credits, then run random frees
  task automatic run_phase(input string name, input int unsigned ready_delay,
                           input int unsigned cycles);
    int sender_holds;
    int in_queue;
    int unsigned granted;
    sender_holds = 0;
    in_queue = 0;
    granted = 0;

    // Hold ready low and expect silence
    ready = 1'b0;
    repeat (ready_delay) begin
      @(posedge clk);
      #1 if (credit !== 1'b0) $fatal(1, "%s: credit before ready", name);
    end

    // Expect every credit one a cycle, starting one cycle after ready
    ready = 1'b1;
    @(posedge clk);
    for (int unsigned index = 0; index < Credits; index++) begin
      #1 if (credit !== 1'b1) $fatal(1, "%s: start-up credit %0d missing", name, index);
      @(posedge clk);
    end
    #1 if (credit !== 1'b0) $fatal(1, "%s: more than %0d start-up credits", name, Credits);
    sender_holds = Credits;

    // Send, queue and free entries at random
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      logic send;
      send = (sender_holds > 0) && ($urandom_range(99) < 60);
      free = (in_queue > 0) && ($urandom_range(99) < 40);
      @(posedge clk);
      sender_holds -= int'(send);
      in_queue += int'(send) - int'(free);
      #1;
      free = 1'b0;
      sender_holds += int'(credit);
      granted += int'(credit);
      if (sender_holds + in_queue > Credits) begin
        $fatal(1, "%s cycle %0d: %0d credits out of %0d", name, cycle, sender_holds + in_queue,
               Credits);
      end
    end

    // Drain the queue and expect every credit back
    while (in_queue > 0) begin
      free = 1'b1;
      @(posedge clk);
      in_queue--;
      #1;
      free = 1'b0;
      sender_holds += int'(credit);
      granted += int'(credit);
    end
    repeat (Credits + 2) begin
      @(posedge clk);
      #1;
      sender_holds += int'(credit);
      granted += int'(credit);
    end
    if (sender_holds != Credits) begin
      $fatal(1, "%s: %0d credits returned after drain, expected %0d", name, sender_holds, Credits);
    end
    $display("credit_rx %s: %0d credits returned, every credit back after drain", name, granted);
  endtask

  initial begin
    void'($urandom(41));
    rst_n = 1'b0;
    ready = 1'b0;
    free  = 1'b0;
    $display("credit_rx: %0d credits", Credits);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    run_phase("first", 7, Cycles / 2);

    // Reset with credits outstanding and ready still high
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    run_phase("after reset", 3, Cycles / 2);

    $display("PASS");
    $finish;
  end

endmodule
