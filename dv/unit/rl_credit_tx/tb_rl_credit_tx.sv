// Credit sender testbench

module tb_rl_credit_tx;

  localparam int unsigned MaxCredits = 6;
  localparam int unsigned CountWidth = $clog2(MaxCredits + 1);
  localparam int unsigned Cycles = 5000;
  localparam int unsigned WatchdogCycles = 20000;

  logic                  clk;
  logic                  rst_n;
  logic                  credit;
  logic                  send;
  logic                  available;
  logic [CountWidth-1:0] count;

  rl_credit_tx #(
      .MaxCredits(MaxCredits)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .credit_i   (credit),
      .send_i     (send),
      .available_o(available),
      .count_o    (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  // Compare with the credits held by the model receiver
  task automatic compare(input int unsigned cycle, input int held);
    if (count !== CountWidth'(held) || available !== (held != 0)) begin
      $fatal(1, "cycle %0d: count %0d available %b, model holds %0d", cycle, count, available,
             held);
    end
  endtask

  initial begin
    int held;
    int at_receiver;
    int unsigned sends;
    int unsigned full_cycles;

    void'($urandom(31));
    rst_n = 1'b0;
    credit = 1'b0;
    send = 1'b0;
    held = 0;
    sends = 0;
    full_cycles = 0;
    at_receiver = MaxCredits;
    $display("credit_tx: %0d cycles with %0d credits", Cycles, MaxCredits);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    compare(0, 0);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Reset in mid-traffic and start again with every credit at the receiver
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        held = 0;
        at_receiver = MaxCredits;
        #1 compare(cycle, held);
        @(posedge clk);
        #1 rst_n = 1'b1;
        $display("credit_tx: reset at cycle %0d", cycle);
      end

      // Return credits the receiver still has, send only with one in hand
      credit = (at_receiver > 0) && ($urandom_range(99) < 45);
      send   = (held > 0) && ($urandom_range(99) < 50);
      #1 compare(cycle, held);
      @(posedge clk);
      held = held + int'(credit) - int'(send);
      at_receiver = at_receiver - int'(credit) + int'(send);
      sends += int'(send);
      full_cycles += int'(held == MaxCredits);
      #1;
      credit = 1'b0;
      send   = 1'b0;
      compare(cycle, held);
    end

    if (full_cycles == 0) $fatal(1, "the count never reached %0d", MaxCredits);
    $display("credit_tx: %0d sends checked, %0d cycles at the limit", sends, full_cycles);
    $display("PASS");
    $finish;
  end

endmodule
