// One-read one-write RAM wrapper

module rl_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned MaskWidth = 1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [MaskWidth-1:0] wmask_i
);

  localparam int unsigned MaskGranule = Width / MaskWidth;

`ifdef RL_MACROS
  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (Depth * Width > MacroThresholdBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_behavioral
    localparam int unsigned Words = 2 ** AddrWidth;

    logic [Width-1:0] memory[Depth];
    logic [Width-1:0] rdata;

    // Write the enabled granules
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        for (int granule = 0; granule < MaskWidth; granule++) begin
          if (wmask_i[granule]) begin
            memory[waddr_i][granule*MaskGranule+:MaskGranule] <=
                wdata_i[granule*MaskGranule+:MaskGranule];
          end
        end
      end
    end

    // Read the old word. An array whose depth is not a power of two is padded with zero words,
    // so that no read indexes past it; a full array is read directly, because a padded copy of
    // a deep array costs the simulators a copy of every word in every cycle.
    if (Depth == Words) begin : g_read_full
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rdata <= memory[raddr_i];
        end
      end
    end else begin : g_read_padded
      logic [Width-1:0] readable[Words];

      for (genvar word = 0; word < Words; word++) begin : g_readable
        if (word < Depth) begin : g_word
          assign readable[word] = memory[word];
        end else begin : g_past_end
          assign readable[word] = '0;
        end
      end

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rdata <= readable[raddr_i];
        end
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
    logic [Width-1:0] bit_mask;

    // Widen the mask to one bit per data bit
    for (genvar bit_index = 0; bit_index < Width; bit_index++) begin : g_bit_mask
      assign bit_mask[bit_index] = wmask_i[bit_index/MaskGranule];
    end

    rl_ram_tiles #(
        .Depth  (Depth),
        .Width  (Width),
        .OnePort(1'b0)
    ) u_tiles (
        .clk_i  (clk_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wbits_i(bit_mask),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end

`ifndef SYNTHESIS
  // Mask granules must divide the word
  initial begin
    assert (MaskWidth >= 1 && Width % MaskWidth == 0)
    else $fatal(1, "rl_ram_1r1w: mask width %0d does not divide width %0d", MaskWidth, Width);
  end

  // Stay inside the array
  assert property (@(posedge clk_i) re_i |-> int'(raddr_i) < Depth)
  else $error("rl_ram_1r1w: read address %0d past depth %0d", raddr_i, Depth);
  assert property (@(posedge clk_i) we_i |-> int'(waddr_i) < Depth)
  else $error("rl_ram_1r1w: write address %0d past depth %0d", waddr_i, Depth);
`endif

endmodule
