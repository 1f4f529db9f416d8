// One-port macro model

module fakeram_model #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [     Bits-1:0] wd_in,
    output logic [     Bits-1:0] rd_out
);

  logic [Bits-1:0] memory[Words];

  // Drive the output only after a read. It goes unknown after a write or an idle cycle, so a
  // wrapper that needs the old word must keep it. The block is a plain always, because the
  // error-injection task writes the array too.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // Flip stored bits of one word, for error injection
  task automatic flip_bits(input logic [AddrWidth-1:0] address, input logic [Bits-1:0] mask);
    memory[address] = memory[address] ^ mask;
  endtask

  function automatic logic [Bits-1:0] peek(input logic [AddrWidth-1:0] address);
    return memory[address];
  endfunction

endmodule
