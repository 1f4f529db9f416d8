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

  // Per-macro cost added to its area, for the halo and pin access
  localparam int unsigned MacroOverhead = 100;
  localparam int unsigned MacroKinds = 7;

`ifdef RL_MACROS
  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (Depth * Width > MacroThresholdBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // One-port macros of the platform, none with a write mask
  //
  //   kind  macro              words  bits  area (um2)
  //   0     fakeram7_2048x39    2048    39  3354
  //   1     fakeram7_256x256     256   256  2752
  //   2     fakeram_256x128      256   128  1376
  //   3     fakeram_256x64       256    64   688
  //   4     fakeram7_128x64      128    64   344
  //   5     fakeram7_256x32      256    32   344
  //   6     fakeram7_64x256       64   256  1517
  //
  // The wrapper takes the kind whose tiling (rows of words by columns of bits) costs the least
  // area plus overhead. Ties go to the lower kind.
  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 2048;
      1, 2, 3, 5: return 256;
      4: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0: return 39;
      1, 6: return 256;
      2: return 128;
      3, 4: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 3354;
      1: return 2752;
      2: return 1376;
      3: return 688;
      4, 5: return 344;
      default: return 1517;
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
    localparam int unsigned Kind = cheapest_kind();
    localparam int unsigned MacroWords = macro_words(Kind);
    localparam int unsigned MacroBits = macro_bits(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
    localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = MacroAddrWidth + ((Rows > 1) ? RowWidth : 0);
    localparam int unsigned PaddedWidth = Columns * MacroBits;

    logic [FullAddrWidth-1:0] full_addr;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [PaddedWidth-1:0] padded_wdata;
    logic read;
    logic [RowWidth-1:0] read_row;
    logic [Width-1:0] held_rdata;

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

    // Split the address into macro row and word
    assign full_addr = FullAddrWidth'(addr_i);
    assign macro_addr = full_addr[MacroAddrWidth-1:0];
    assign padded_wdata = PaddedWidth'(wdata_i);
    if (Rows > 1) begin : g_row
      assign row = full_addr[MacroAddrWidth+:RowWidth];
    end else begin : g_single_row
      assign row = '0;
    end

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_tile_row
      logic enable;

      assign enable = req_i && (row == RowWidth'(row_index));

      for (genvar column = 0; column < Columns; column++) begin : g_tile
        case (Kind)
          0: begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
                .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
            );
          end
          1: begin : g_macro
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
                .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
            );
          end
          2: begin : g_macro
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
                .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
            );
          end
          3: begin : g_macro
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
                .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
            );
          end
          4: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
                .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
            );
          end
          5: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
                .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
            );
          end
          default:
          begin : g_macro
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
                .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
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

    // Keep the last read word across writes and idle cycles. A macro drives its output again on
    // every enabled cycle, writes included, so the wrapper holds the word itself. The read flag
    // and row only steer data and are left without reset.
    always_ff @(posedge clk_i) begin
      read <= req_i && !we_i;
      if (req_i && !we_i) begin
        read_row <= row;
      end
      if (read) begin
        held_rdata <= tile_rdata[read_row][Width-1:0];
      end
    end

    assign rdata_o = read ? tile_rdata[read_row][Width-1:0] : held_rdata;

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
  // Stay inside the array
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < Depth)
  else $error("rl_ram_sp: address %0d past depth %0d", addr_i, Depth);
`endif

endmodule
