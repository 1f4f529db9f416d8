// Single-port RAM wrapper

module rl_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef RL_MACROS
  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (Depth * Width > MacroThresholdBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_behavioral
    logic [Width-1:0] memory[Depth];
    logic [Width-1:0] rdata;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata <= memory[addr_i];
      end
    end

    assign rdata_o = rdata;

`ifndef SYNTHESIS
    // Flip stored bits of one word, for error injection in simulation
    task automatic flip_bits(input logic [AddrWidth-1:0] address, input logic [Width-1:0] mask);
      memory[address] = memory[address] ^ mask;
    endtask

    task automatic peek(input logic [AddrWidth-1:0] address, output logic [Width-1:0] data);
      data = memory[address];
    endtask
`endif

  end else begin : g_macros
    rl_ram_tiles #(
        .Depth  (Depth),
        .Width  (Width),
        .OnePort(1'b1)
    ) u_tiles (
        .clk_i  (clk_i),
        .re_i   (req_i && !we_i),
        .raddr_i(addr_i),
        .we_i   (req_i && we_i),
        .waddr_i(addr_i),
        .wbits_i('1),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end

`ifndef SYNTHESIS
  // Stay inside the array
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < Depth)
  else $error("rl_ram_sp: address %0d past depth %0d", addr_i, Depth);
`endif

endmodule
