// Single-port RAM checker for one size

module ram_sp_checker #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned Cycles = 3000,
    parameter int unsigned Seed = 1,
    parameter int unsigned MacroWords = 0,
    parameter int unsigned MacroBits = 0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    output logic done_o
);

  typedef logic [Width-1:0] word_t;

  logic                  req;
  logic                  we;
  logic  [AddrWidth-1:0] addr;
  word_t                 wdata;
  word_t                 rdata;

  rl_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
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
      $display("ram_sp %0dx%0d: %0dx%0d macros", Depth, Width, MacroWords, MacroBits);
    end
  end
`endif

  word_t model[Depth];
  bit    written[Depth];

  // Draw a random word
  function automatic word_t random_word();
    logic [((Width+31)/32)*32-1:0] value;
    for (int unsigned chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      value[chunk*32+:32] = $urandom();
    end
    return word_t'(value);
  endfunction

  // Pick an address, mostly near a moving base so reads find earlier writes
  function automatic logic [AddrWidth-1:0] random_address(int unsigned base);
    int unsigned offset;
    offset = ($urandom_range(99) < 70) ? (base + $urandom_range(15)) : $urandom();
    return AddrWidth'(offset % Depth);
  endfunction

  initial begin
    word_t       expected;
    bit          expected_known;
    int unsigned reads;
    int unsigned checked_reads;
    int unsigned held_checks;
    int unsigned base;
    int unsigned roll;

    done_o = 1'b0;
    void'($urandom(Seed));
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected = '0;
    expected_known = 1'b0;
    reads = 0;
    checked_reads = 0;
    held_checks = 0;
    base = 0;
    @(posedge clk_i);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Drive a write, a read or nothing
      #1;
      if (cycle % 64 == 0) base = $urandom();
      roll  = $urandom_range(99);
      req   = (roll < 80);
      we    = (roll < 40);
      addr  = random_address(base);
      wdata = random_word();

      @(posedge clk_i);
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end

      // Check the read the cycle after, and the same word while no read follows
      if (req && !we) begin
        expected = model[addr];
        expected_known = written[addr];
        reads++;
        #1;
        if (expected_known) begin
          if (rdata !== expected) begin
            $fatal(1, "%0dx%0d cycle %0d: read %0d gave %h, expected %h", Depth, Width, cycle,
                   addr, rdata, expected);
          end
          checked_reads++;
        end
      end else begin
        #1;
        if (reads != 0 && expected_known) begin
          if (rdata !== expected) begin
            $fatal(1, "%0dx%0d cycle %0d: read data changed to %h without a read, held %h", Depth,
                   Width, cycle, rdata, expected);
          end
          held_checks++;
        end
      end
      req = 1'b0;
      #0;
    end

    if (checked_reads == 0 || held_checks == 0) begin
      $fatal(1, "%0dx%0d: only %0d reads and %0d holds checked", Depth, Width, checked_reads,
             held_checks);
    end
    $display("ram_sp %0dx%0d: %0d reads and %0d held words checked", Depth, Width, checked_reads,
             held_checks);
    done_o = 1'b1;
  end

endmodule
