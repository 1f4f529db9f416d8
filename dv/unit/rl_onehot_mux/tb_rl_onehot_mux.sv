// One-hot select testbench

module tb_rl_onehot_mux;
  import rl_onehot_pkg::*;

  localparam int unsigned WideCount = 48;
  localparam int unsigned NarrowCount = 5;
  localparam int unsigned Cycles = 4000;

  typedef enum logic [1:0] {
    OpNone  = 2'd0,
    OpRead  = 2'd1,
    OpWrite = 2'd2
  } op_e;

  typedef struct packed {
    op_e         op;
    logic [40:0] addr;
    logic        poison;
  } fields_t;

  logic                               clk;
  logic                               rst_n;
  logic    [WideCount-1:0]            wide_select;
  fields_t [WideCount-1:0]            wide_data;
  fields_t                            wide_out;
  logic    [NarrowCount-1:0]          narrow_select;
  logic    [NarrowCount-1:0][6:0]     narrow_data;
  logic    [6:0]                      narrow_out;
  logic                               single_select;
  logic                               single_data;
  logic                               single_out;

  rl_onehot_mux #(
      .Count(WideCount),
      .T    (fields_t)
  ) u_wide (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .select_i(wide_select),
      .data_i  (wide_data),
      .data_o  (wide_out)
  );

  rl_onehot_mux #(
      .Count(NarrowCount),
      .T    (logic [6:0])
  ) u_narrow (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .select_i(narrow_select),
      .data_i  (narrow_data),
      .data_o  (narrow_out)
  );

  rl_onehot_mux #(
      .Count(1),
      .T    (logic)
  ) u_single (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .select_i(single_select),
      .data_i  (single_data),
      .data_o  (single_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw a select with no bit set about one time in eight
  function automatic logic [WideCount-1:0] draw_select(int unsigned count);
    logic [WideCount-1:0] select;
    select = '0;
    if ($urandom_range(7) != 0) begin
      select[$urandom_range(count - 1)] = 1'b1;
    end
    return select;
  endfunction

  // Draw a vector that is often sparse, so that the lowest bit lands anywhere
  function automatic logic [WideCount-1:0] draw_bits();
    logic [WideCount-1:0] bits;
    bits = {$urandom, $urandom};
    if ($urandom_range(1) != 0) begin
      bits &= {$urandom, $urandom};
      bits &= {$urandom, $urandom};
    end
    if ($urandom_range(15) == 0) begin
      bits = '0;
    end
    return bits;
  endfunction

  // Check the package functions against a plain scan from bit 0
  task automatic check_wide_functions(logic [WideCount-1:0] bits);
    logic [WideCount-1:0] lowest;
    logic [WideCount-1:0] above;
    int lowest_position;
    lowest = '0;
    above = '0;
    lowest_position = -1;
    for (int position = 0; position < WideCount; position++) begin
      if (lowest_position >= 0) begin
        above[position] = 1'b1;
      end else if (bits[position]) begin
        lowest_position = position;
        lowest[position] = 1'b1;
      end
    end
    if (rl_onehot#(WideCount)::lowest(bits) !== lowest) begin
      $fatal(1, "lowest of %h is %h, expected %h", bits, rl_onehot#(WideCount)::lowest(bits),
             lowest);
    end
    if (rl_onehot#(WideCount)::above(bits) !== above) begin
      $fatal(1, "above of %h is %h, expected %h", bits, rl_onehot#(WideCount)::above(bits),
             above);
    end
    if (lowest_position >= 0 && rl_onehot#(WideCount)::index(lowest) !== 6'(lowest_position)) begin
      $fatal(1, "index of %h is %0d, expected %0d", lowest, rl_onehot#(WideCount)::index(lowest),
             lowest_position);
    end
  endtask

  task automatic check_narrow_functions(logic [NarrowCount-1:0] bits);
    logic [NarrowCount-1:0] lowest;
    int lowest_position;
    lowest = '0;
    lowest_position = -1;
    for (int position = 0; position < NarrowCount; position++) begin
      if (lowest_position < 0 && bits[position]) begin
        lowest_position = position;
        lowest[position] = 1'b1;
      end
    end
    if (rl_onehot#(NarrowCount)::lowest(bits) !== lowest) begin
      $fatal(1, "lowest of %b is %b, expected %b", bits, rl_onehot#(NarrowCount)::lowest(bits),
             lowest);
    end
    if (lowest_position >= 0 &&
        rl_onehot#(NarrowCount)::index(lowest) !== 3'(lowest_position)) begin
      $fatal(1, "index of %b is %0d, expected %0d", lowest,
             rl_onehot#(NarrowCount)::index(lowest), lowest_position);
    end
  endtask

  initial begin
    int unsigned selected;
    int unsigned empty;
    fields_t expected_wide;
    logic [6:0] expected_narrow;

    void'($urandom(17));
    rst_n = 1'b0;
    wide_select = '0;
    wide_data = '0;
    narrow_select = '0;
    narrow_data = '0;
    single_select = 1'b0;
    single_data = 1'b0;
    selected = 0;
    empty = 0;
    $display("onehot_mux: %0d cycles at widths %0d, %0d and 1", Cycles, WideCount, NarrowCount);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Drive new inputs
      wide_select = draw_select(WideCount);
      narrow_select = NarrowCount'(draw_select(NarrowCount));
      single_select = 1'($urandom_range(1));
      for (int position = 0; position < WideCount; position++) begin
        wide_data[position] = '{
            op: op_e'($urandom_range(2)),
            addr: {$urandom, $urandom},
            poison: 1'($urandom)
        };
      end
      for (int position = 0; position < NarrowCount; position++) begin
        narrow_data[position] = 7'($urandom);
      end
      single_data = 1'($urandom);
      #1;

      // Pick the expected values by index
      expected_wide = '0;
      expected_narrow = '0;
      for (int position = 0; position < WideCount; position++) begin
        if (wide_select[position]) expected_wide = wide_data[position];
      end
      for (int position = 0; position < NarrowCount; position++) begin
        if (narrow_select[position]) expected_narrow = narrow_data[position];
      end
      if (wide_out !== expected_wide) begin
        $fatal(1, "cycle %0d: select %h gave %h, expected %h", cycle, wide_select, wide_out,
               expected_wide);
      end
      if (narrow_out !== expected_narrow) begin
        $fatal(1, "cycle %0d: select %b gave %h, expected %h", cycle, narrow_select, narrow_out,
               expected_narrow);
      end
      if (single_out !== (single_select && single_data)) begin
        $fatal(1, "cycle %0d: single select %b data %b gave %b", cycle, single_select,
               single_data, single_out);
      end
      selected += int'(wide_select != '0);
      empty += int'(wide_select == '0);

      // Check the priority helpers on fresh vectors
      check_wide_functions(draw_bits());
      check_narrow_functions(NarrowCount'(draw_bits()));
      @(posedge clk);
    end

    if (empty == 0 || selected == 0) $fatal(1, "the selects never covered both cases");
    $display("onehot_mux: %0d selects and %0d empty selects checked", selected, empty);
    $display("PASS");
    $finish;
  end

endmodule
