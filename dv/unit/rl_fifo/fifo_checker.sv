// FIFO checker for one depth

module fifo_checker #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned Cycles = 4000,
    parameter int unsigned Seed   = 1
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef struct packed {
    logic [15:0] serial;
    logic [6:0]  payload;
  } entry_t;

  logic                    rst_n;
  logic                    push;
  entry_t                  push_data;
  logic                    pop;
  entry_t                  head;
  logic                    full;
  logic                    empty;
  logic   [CountWidth-1:0] count;

  rl_fifo #(
      .Depth(Depth),
      .T    (entry_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (push),
      .data_i (push_data),
      .pop_i  (pop),
      .data_o (head),
      .full_o (full),
      .empty_o(empty),
      .count_o(count)
  );

  entry_t model[$];

  // Compare the outputs with the model queue
  task automatic compare(input int unsigned cycle);
    if (count !== CountWidth'(model.size())) begin
      $fatal(1, "depth %0d cycle %0d: count %0d, model %0d", Depth, cycle, count, model.size());
    end
    if (full !== (model.size() == Depth) || empty !== (model.size() == 0)) begin
      $fatal(1, "depth %0d cycle %0d: full=%b empty=%b with %0d entries", Depth, cycle, full,
             empty, model.size());
    end
    if (model.size() != 0 && head !== model[0]) begin
      $fatal(1, "depth %0d cycle %0d: head %h, model %h", Depth, cycle, head, model[0]);
    end
  endtask

  initial begin
    int unsigned serial;
    int unsigned pushes;
    int unsigned pops;
    int unsigned push_percent;

    done_o = 1'b0;
    void'($urandom(Seed));
    serial = 0;
    pushes = 0;
    pops = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(posedge clk_i);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Vary the push rate so the queue fills and drains
      push_percent = ((cycle / 200) % 2 == 0) ? 70 : 30;

      // Reset once in mid-traffic
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        model.delete();
        #1 compare(cycle);
        @(posedge clk_i);
        #1 rst_n = 1'b1;
        compare(cycle);
      end

      // Drive a legal push and pop
      pop = (model.size() != 0) && ($urandom_range(99) < 50);
      push = ((model.size() < Depth) || pop) && ($urandom_range(99) < push_percent);
      push_data = '{serial: 16'(serial), payload: 7'($urandom())};
      #1 compare(cycle);

      @(posedge clk_i);
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        serial++;
        pushes++;
      end
      #1;
      push = 1'b0;
      pop  = 1'b0;
      compare(cycle);
    end

    $display("fifo depth %0d: %0d pushes, %0d pops checked", Depth, pushes, pops);
    done_o = 1'b1;
  end

endmodule
