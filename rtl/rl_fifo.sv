// Flop-based FIFO

module rl_fifo #(
    parameter int unsigned Depth = 4,
    parameter type T = logic,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  T                      data_i,
    input  logic                  pop_i,
    output T                      data_o,
    output logic                  full_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  T                        entries       [Depth];
  logic [PointerWidth-1:0] read_pointer;
  logic [PointerWidth-1:0] write_pointer;
  logic [  CountWidth-1:0] count;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer  <= '0;
      write_pointer <= '0;
      count         <= '0;
    end else begin
      if (push_i) begin
        write_pointer <= (write_pointer == LastEntry) ? '0 : write_pointer + 1'b1;
      end
      if (pop_i) begin
        read_pointer <= (read_pointer == LastEntry) ? '0 : read_pointer + 1'b1;
      end
      if (push_i && !pop_i) begin
        count <= count + 1'b1;
      end else if (pop_i && !push_i) begin
        count <= count - 1'b1;
      end
    end
  end

  // Write entry
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries[write_pointer] <= data_i;
    end
  end

  assign data_o  = entries[read_pointer];
  assign full_o  = (count == FullCount);
  assign empty_o = (count == '0);
  assign count_o = count;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Depth at least one
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "rl_fifo depth must be at least one");
  end

  // Push only with room, pop only with data
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || pop_i)
  else $error("rl_fifo: push while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("rl_fifo: pop while empty");

  // Keep the count in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count) <= Depth)
  else $error("rl_fifo: count %0d over depth", count);

  // Keep pointers consistent with the count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (count == '0 || count == FullCount) |-> read_pointer == write_pointer)
  else $error("rl_fifo: pointers disagree with count");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
