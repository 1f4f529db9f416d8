// 1R1W RAM checker for one size

module ram_1r1w_checker #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 16,
    parameter int unsigned MaskWidth = 1,
    parameter int unsigned Cycles = 3000,
    parameter int unsigned Seed = 1,
    parameter int unsigned MacroWords = 0,
    parameter int unsigned MacroBits = 0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned Granule = Width / MaskWidth;

  typedef logic [Width-1:0] word_t;

  logic                  re;
  logic  [AddrWidth-1:0] raddr;
  word_t                 rdata;
  logic                  we;
  logic  [AddrWidth-1:0] waddr;
  word_t                 wdata;
  logic  [MaskWidth-1:0] wmask;

  rl_ram_1r1w #(
      .Depth    (Depth),
      .Width    (Width),
      .MaskWidth(MaskWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
  );

`ifdef RL_MACROS
  // Check the macro that the wrapper picked
  if (MacroBits != 0) begin : g_macro_check
    initial begin
      if (u_ram.g_macros.u_tiles.MacroWords != MacroWords ||
          u_ram.g_macros.u_tiles.MacroBits != MacroBits) begin
        $fatal(1, "%0dx%0d: built from %0dx%0d macros, expected %0dx%0d", Depth, Width,
               u_ram.g_macros.u_tiles.MacroWords, u_ram.g_macros.u_tiles.MacroBits, MacroWords,
               MacroBits);
      end
      $display("ram_1r1w %0dx%0d: %0dx%0d macros", Depth, Width, MacroWords, MacroBits);
    end
  end
`endif

  word_t model[Depth];
  word_t known[Depth];

  // Draw a random word
  function automatic word_t random_word();
    logic [((Width+31)/32)*32-1:0] value;
    for (int unsigned chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      value[chunk*32+:32] = $urandom();
    end
    return word_t'(value);
  endfunction

  // Pick an address, mostly near a moving base so reads meet writes
  function automatic logic [AddrWidth-1:0] random_address(int unsigned base);
    int unsigned offset;
    offset = ($urandom_range(99) < 70) ? (base + $urandom_range(7)) : $urandom();
    return AddrWidth'(offset % Depth);
  endfunction

  // Widen a granule mask to bits
  function automatic word_t bit_mask(logic [MaskWidth-1:0] mask);
    word_t bits;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      bits[bit_index] = mask[bit_index/Granule];
    end
    return bits;
  endfunction

  initial begin
    word_t       expected;
    word_t       expected_known;
    word_t       mask_bits;
    int unsigned checked_reads;
    int unsigned collisions;
    int unsigned held_checks;
    int unsigned base;

    done_o = 1'b0;
    void'($urandom(Seed));
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    wmask = '0;
    expected = '0;
    expected_known = '0;
    checked_reads = 0;
    collisions = 0;
    held_checks = 0;
    base = 0;
    for (int unsigned word = 0; word < Depth; word++) known[word] = '0;
    @(posedge clk_i);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Drive a read and a write, sometimes of the same word
      #1;
      if (cycle % 64 == 0) base = $urandom();
      re    = ($urandom_range(99) < 55);
      we    = ($urandom_range(99) < 55);
      raddr = random_address(base);
      waddr = ($urandom_range(99) < 25) ? raddr : random_address(base);
      wdata = random_word();
      wmask = ($urandom_range(99) < 50) ? '1 : MaskWidth'($urandom());

      // Take the expected word before this cycle's write
      @(posedge clk_i);
      if (re) begin
        expected = model[raddr];
        expected_known = known[raddr];
        if (we && waddr == raddr) collisions++;
      end
      if (we) begin
        mask_bits = bit_mask(wmask);
        model[waddr] = (model[waddr] & ~mask_bits) | (wdata & mask_bits);
        known[waddr] |= mask_bits;
      end

      // Check the read the cycle after, and the same word while no read follows
      #1;
      if (re || checked_reads != 0) begin
        if ((rdata & expected_known) !== (expected & expected_known)) begin
          $fatal(1, "%0dx%0d cycle %0d: read %h, expected %h in known bits %h", Depth, Width,
                 cycle, rdata, expected, expected_known);
        end
        if (re) checked_reads++;
        else held_checks++;
      end
      re = 1'b0;
      we = 1'b0;
    end

    if (checked_reads == 0 || collisions == 0 || held_checks == 0) begin
      $fatal(1, "%0dx%0d: %0d reads, %0d same-word collisions, %0d holds checked", Depth, Width,
             checked_reads, collisions, held_checks);
    end
    $display("ram_1r1w %0dx%0d mask %0d: %0d reads (%0d same-word writes), %0d holds checked",
             Depth, Width, MaskWidth, checked_reads, collisions, held_checks);
    done_o = 1'b1;
  end

endmodule
