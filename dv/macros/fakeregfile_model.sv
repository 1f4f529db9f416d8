// Register-file macro model

module fakeregfile_model #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [     Bits-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [     Bits-1:0] wmask_in
);

  logic [Bits-1:0] memory[Words];

  // Write the bits whose mask bit is high
  // Plain always, because the error-injection task writes the array too
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the old word when the same word is written in the cycle, and hold it while ren_in is low
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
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
