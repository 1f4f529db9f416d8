// RAM macro tiling

module rl_ram_tiles #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit OnePort = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    input  logic                 we_i,
    // One-port macros take raddr_i for writes too and have no write mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wbits_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Per-macro cost added to its area, for the halo and pin access
  localparam int unsigned MacroOverhead = 100;

  // Macros of the platform. Kinds 0 to 6 have one port and no write mask, kinds 7 to 9 have a
  // read port, a write port and a bit mask. A 1R1W array is never tiled with one-port macros,
  // so a read and a write in one cycle never meet on one macro port.
  //
  //   kind  macro                words  bits  area (um2)
  //   0     fakeram7_2048x39      2048    39  3354
  //   1     fakeram7_256x256       256   256  2752
  //   2     fakeram_256x128        256   128  1376
  //   3     fakeram_256x64         256    64   688
  //   4     fakeram7_128x64        128    64   344
  //   5     fakeram7_256x32        256    32   344
  //   6     fakeram7_64x256         64   256  1517
  //   7     fakeregfile_128x64     128    64   275
  //   8     fakeregfile_64x64       64    64   229
  //   9     fakeregfile_32x46       32    46    82
  //
  // The array takes the kind of its port type whose tiling (rows of words by columns of bits)
  // costs the least area plus overhead. Ties go to the lower kind.
  localparam int unsigned FirstKind = OnePort ? 0 : 7;
  localparam int unsigned LastKind = OnePort ? 6 : 9;

  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 2048;
      1, 2, 3, 5: return 256;
      4, 7: return 128;
      6, 8: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0: return 39;
      1, 6: return 256;
      2: return 128;
      3, 4, 7, 8: return 64;
      5: return 32;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 3354;
      1: return 2752;
      2: return 1376;
      3: return 688;
      4, 5: return 344;
      6: return 1517;
      7: return 275;
      8: return 229;
      default: return 82;
    endcase
  endfunction

  function automatic int unsigned tiling_cost(int unsigned kind);
    int unsigned rows = (Depth + macro_words(kind) - 1) / macro_words(kind);
    int unsigned columns = (Width + macro_bits(kind) - 1) / macro_bits(kind);
    return rows * columns * (macro_area(kind) + MacroOverhead);
  endfunction

  function automatic int unsigned cheapest_kind();
    int unsigned best = FirstKind;
    for (int unsigned kind = FirstKind + 1; kind <= LastKind; kind++) begin
      if (tiling_cost(kind) < tiling_cost(best)) best = kind;
    end
    return best;
  endfunction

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
  logic [RowWidth-1:0] read_row;
  logic [RowWidth-1:0] write_row;
  logic [RowWidth-1:0] last_read_row;
  logic [PaddedWidth-1:0] padded_wdata;

  // Unused pad bits of the last column are left unread, and one-port tiles take neither the
  // write address nor the mask
  // verilator lint_off UNUSEDSIGNAL
  logic [PaddedWidth-1:0] tile_rdata[2**RowWidth];
  logic [FullAddrWidth-1:0] full_waddr;
  logic [PaddedWidth-1:0] padded_mask;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Reach the stored words through the macro models, for error injection in simulation
  event flip_start;
  event peek_start;
  logic [FullAddrWidth-1:0] probe_addr;
  logic [PaddedWidth-1:0] probe_mask;
  logic [MacroBits-1:0] probe_word[Rows][Columns];

  function automatic int unsigned probe_row(logic [FullAddrWidth-1:0] address);
    int unsigned value = 32'(address);
    return value >> MacroAddrWidth;
  endfunction
`endif

  // Split the addresses into macro row and word
  assign full_raddr   = FullAddrWidth'(raddr_i);
  assign full_waddr   = OnePort ? full_raddr : FullAddrWidth'(waddr_i);
  assign padded_wdata = PaddedWidth'(wdata_i);
  assign padded_mask  = PaddedWidth'(wbits_i);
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
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (read_enable || write_enable),
              .we_in  (write_enable),
              .addr_in(full_raddr[MacroAddrWidth-1:0]),
              .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
              .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
          );
        end
        1: begin : g_macro
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (read_enable || write_enable),
              .we_in  (write_enable),
              .addr_in(full_raddr[MacroAddrWidth-1:0]),
              .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
              .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
          );
        end
        2: begin : g_macro
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (read_enable || write_enable),
              .we_in  (write_enable),
              .addr_in(full_raddr[MacroAddrWidth-1:0]),
              .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
              .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
          );
        end
        3: begin : g_macro
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (read_enable || write_enable),
              .we_in  (write_enable),
              .addr_in(full_raddr[MacroAddrWidth-1:0]),
              .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
              .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
          );
        end
        4: begin : g_macro
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (read_enable || write_enable),
              .we_in  (write_enable),
              .addr_in(full_raddr[MacroAddrWidth-1:0]),
              .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
              .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
          );
        end
        5: begin : g_macro
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (read_enable || write_enable),
              .we_in  (write_enable),
              .addr_in(full_raddr[MacroAddrWidth-1:0]),
              .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
              .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
          );
        end
        6: begin : g_macro
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (read_enable || write_enable),
              .we_in  (write_enable),
              .addr_in(full_raddr[MacroAddrWidth-1:0]),
              .wd_in  (padded_wdata[column*MacroBits+:MacroBits]),
              .rd_out (tile_rdata[row_index][column*MacroBits+:MacroBits])
          );
        end
        7: begin : g_macro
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
        8: begin : g_macro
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
      // Flip and read the words of this tile's macro model. The models are compiled only with
      // RL_MACROS, and the linter reads this module without them.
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

  // Keep the row of the last read. It only steers data and is left without reset.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      last_read_row <= read_row;
    end
  end

  // Hold the last read word on one-port macros. Their output goes unknown after a write or an
  // idle cycle, while the register files keep it until the next read.
  if (OnePort) begin : g_hold
    logic read;
    logic [Width-1:0] held_rdata;

    always_ff @(posedge clk_i) begin
      read <= re_i;
      if (read) begin
        held_rdata <= tile_rdata[last_read_row][Width-1:0];
      end
    end

    assign rdata_o = read ? tile_rdata[last_read_row][Width-1:0] : held_rdata;
  end else begin : g_direct
    assign rdata_o = tile_rdata[last_read_row][Width-1:0];
  end

`ifndef SYNTHESIS
  // Flip stored bits of one word, for error injection in simulation. The tiles act on the event
  // before the zero delay ends.
  task automatic flip_bits(input logic [AddrWidth-1:0] address, input logic [Width-1:0] mask);
    probe_addr = FullAddrWidth'(address);
    probe_mask = PaddedWidth'(mask);
    ->flip_start;
    #0;
  endtask

  task automatic peek(input logic [AddrWidth-1:0] address, output logic [Width-1:0] data);
    // verilator lint_off UNUSEDSIGNAL
    logic [PaddedWidth-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    probe_addr = FullAddrWidth'(address);
    ->peek_start;
    #0;
    for (int column = 0; column < Columns; column++) begin
      word[column*MacroBits+:MacroBits] = probe_word[probe_row(probe_addr)][column];
    end
    data = word[Width-1:0];
  endtask
`endif

endmodule
