// Round-robin arbiter

module rl_home_arbiter #(
    parameter int unsigned Count = 4,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Count-1:0] request_i,
    input  logic                  advance_i,
    output logic [     Count-1:0] grant_o,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  logic [Count-1:0] priority_mask;
  logic [Count-1:0] masked;
  logic [Count-1:0] candidates;

  // Prefer requests above the last winner, then wrap
  assign masked = request_i & priority_mask;
  assign candidates = (masked != '0) ? masked : request_i;
  assign grant_o = candidates & (~candidates + 1'b1);
  assign valid_o = (request_i != '0);

  always_comb begin
    index_o = '0;
    for (int i = 0; i < Count; i++) begin
      if (grant_o[i]) begin
        index_o = IndexWidth'(i);
      end
    end
  end

  // Move the mask past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask <= '1;
    end else if (advance_i && valid_o) begin
      priority_mask <= ~((grant_o << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Grant one requester at most, and only one that asks
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("rl_home_arbiter: more than one grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0)
  else $error("rl_home_arbiter: grant without a request");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
