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

  // Per-macro cost added to its area, for the halo and pin access
  localparam int unsigned MacroOverhead = 100;
  localparam int unsigned MacroKinds = 3;

`ifdef RL_MACROS
  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (Depth * Width > MacroThresholdBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Register-file macros of the platform, each with a read port, a write port and a bit mask.
  // A 1R1W array is never banked over one-port macros, so a read and a write in one cycle never
  // meet on one macro port.
  //
  //   kind  macro                words  bits  area (um2)
  //   0     fakeregfile_128x64     128    64  275
  //   1     fakeregfile_64x64       64    64  229
  //   2     fakeregfile_32x46       32    46   82
  //
  // The wrapper takes the kind whose tiling costs the least area plus overhead.
  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0, 1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 275;
      1: return 229;
      default: return 82;
    endcase
  endfunction

  function automatic int unsigned tiling_cost(int unsigned kind);
    int unsigned rows = (Depth + macro_words(kind) - 1) / macro_words(kind);
    int unsigned columns = (Width + macro_bits(kind) - 1) / macro_bits(kind);
    return rows * columns * (macro_area(kind) + MacroOverhead);
  endfunction

  function automatic int unsigned cheapest_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < MacroKinds; kind++) begin
      if (tiling_cost(kind) < tiling_cost(best)) best = kind;
    end
    return best;
  endfunction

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
    localparam int unsigned Kind = cheapest_kind();
    localparam int unsigned MacroWords = macro_words(Kind);
    localparam int unsigned MacroBits = macro_bits(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
    localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = MacroAddrWidth + ((Rows > 1) ? RowWidth : 0);
    localparam int unsigned PaddedWidth = Columns * MacroBits;

    logic [FullAddrWidth-1:0] full_raddr;
    logic [FullAddrWidth-1:0] full_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] last_read_row;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] padded_mask;
    logic [Width-1:0] bit_mask;

    // Widen the mask to one bit per data bit
    for (genvar bit_index = 0; bit_index < Width; bit_index++) begin : g_bit_mask
      assign bit_mask[bit_index] = wmask_i[bit_index/MaskGranule];
    end

    // Unused pad bits of the last column are left unread
    // verilator lint_off UNUSEDSIGNAL
    logic [PaddedWidth-1:0] tile_rdata[2**RowWidth];
    // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
    // Reach the stored words through the macro models, for error injection in simulation
    event flip_start;
    event peek_start;
    logic [FullAddrWidth-1:0] probe_addr;
    logic [PaddedWidth-1:0] probe_mask;
    logic [MacroBits-1:0] probe_word[Rows][Columns];

    function automatic int unsigned probe_row(logic [FullAddrWidth-1:0] address);
      return (Rows > 1) ? int'(address >> MacroAddrWidth) : 0;
    endfunction
`endif

    // Split the addresses into macro row and word
    assign full_raddr   = FullAddrWidth'(raddr_i);
    assign full_waddr   = FullAddrWidth'(waddr_i);
    assign padded_wdata = PaddedWidth'(wdata_i);
    assign padded_mask  = PaddedWidth'(bit_mask);
    if (Rows > 1) begin : g_row
      assign read_row  = full_raddr[MacroAddrWidth+:RowWidth];
      assign write_row = full_waddr[MacroAddrWidth+:RowWidth];
    end else begin : g_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_tile_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = re_i && (read_row == RowWidth'(row_index));
      assign write_enable = we_i && (write_row == RowWidth'(row_index));

      for (genvar column = 0; column < Columns; column++) begin : g_tile
        case (Kind)
          0: begin : g_macro
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MacroAddrWidth-1:0]),
                .rdata_out(tile_rdata[row_index][column*MacroBits+:MacroBits]),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MacroAddrWidth-1:0]),
                .wdata_in (padded_wdata[column*MacroBits+:MacroBits]),
                .wmask_in (padded_mask[column*MacroBits+:MacroBits])
            );
          end
          1: begin : g_macro
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MacroAddrWidth-1:0]),
                .rdata_out(tile_rdata[row_index][column*MacroBits+:MacroBits]),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MacroAddrWidth-1:0]),
                .wdata_in (padded_wdata[column*MacroBits+:MacroBits]),
                .wmask_in (padded_mask[column*MacroBits+:MacroBits])
            );
          end
          default:
          begin : g_macro
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (full_raddr[MacroAddrWidth-1:0]),
                .rdata_out(tile_rdata[row_index][column*MacroBits+:MacroBits]),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (full_waddr[MacroAddrWidth-1:0]),
                .wdata_in (padded_wdata[column*MacroBits+:MacroBits]),
                .wmask_in (padded_mask[column*MacroBits+:MacroBits])
            );
          end
        endcase

`ifndef SYNTHESIS
`ifdef RL_MACROS
        // The macro models exist only when the macros are built
        always @(flip_start) begin
          if (probe_row(probe_addr) == row_index) begin
            g_macro.u_macro.u_model.flip_bits(probe_addr[MacroAddrWidth-1:0],
                                              probe_mask[column*MacroBits+:MacroBits]);
          end
        end

        always @(peek_start) begin
          probe_word[row_index][column] =
              g_macro.u_macro.u_model.peek(probe_addr[MacroAddrWidth-1:0]);
        end
`endif
`endif
      end
    end

    // Tie off the row numbers past the last tile row
    for (genvar row_index = Rows; row_index < 2 ** RowWidth; row_index++) begin : g_unused_row
      assign tile_rdata[row_index] = '0;
    end

    // Steer the output to the row last read. The macros hold their output while ren_in is low,
    // so the row register is the only state kept, and it is data steering without reset.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        last_read_row <= read_row;
      end
    end

    assign rdata_o = tile_rdata[last_read_row][Width-1:0];

`ifndef SYNTHESIS
    // Flip stored bits of one word, for error injection in simulation. The tiles act on the
    // event before the zero delay ends.
    task automatic flip_bits(input logic [AddrWidth-1:0] address, input logic [Width-1:0] mask);
      probe_addr = FullAddrWidth'(address);
      probe_mask = PaddedWidth'(mask);
      ->flip_start;
      #0;
    endtask

    task automatic peek(input logic [AddrWidth-1:0] address, output logic [Width-1:0] data);
      logic [PaddedWidth-1:0] word;
      probe_addr = FullAddrWidth'(address);
      ->peek_start;
      #0;
      for (int column = 0; column < Columns; column++) begin
        word[column*MacroBits+:MacroBits] = probe_word[probe_row(probe_addr)][column];
      end
      data = word[Width-1:0];
    endtask
`endif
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
