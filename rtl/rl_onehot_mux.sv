// One-hot select

module rl_onehot_mux #(
    parameter int unsigned Count = 2,
    parameter type T = logic
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Count-1:0] select_i,
    input  T     [Count-1:0] data_i,
    output T                 data_o
);

  localparam int unsigned Width = $bits(T);

  logic [Width-1:0] selected;

  // AND each input with its select bit and OR the results, so that no input has priority
  always_comb begin
    selected = '0;
    for (int position = 0; position < Count; position++) begin
      selected |= {Width{select_i[position]}} & Width'(data_i[position]);
    end
  end

  assign data_o = T'(selected);

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Select one input at most
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select_i))
  else $error("rl_onehot_mux: select %b is not one-hot", select_i);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
